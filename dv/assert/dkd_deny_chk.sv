`include "dkd_defs.vh"

module dkd_deny_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`DKD_AXI_AW-1:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic                   m_axi_awvalid,
    input logic [`DKD_AXI_AW-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic                   m_axi_arvalid
);

  localparam int MaxRanges = 8;

  typedef struct {
    longint lo;
    longint hi;
  } range_t;

  range_t read_ranges[$];
  range_t write_ranges[$];
  longint reads_checked = 0;
  longint writes_checked = 0;

  // +deny_read=<lo>,<hi>[,<lo>,<hi>...] in hex, inclusive, and the same for +deny_write
  function automatic void parse(string name, ref range_t ranges[$]);
    string text;
    string field;
    longint values[$];
    longint value;
    int start = 0;
    if (!$value$plusargs({name, "=%s"}, text)) return;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != ",") continue;
      field = text.substr(start, i - 1);
      if (field.len() == 0 || $sscanf(field, "%h", value) != 1) $fatal(1, "+%s: cannot read %s", name, text);
      values.push_back(value);
      start = i + 1;
    end
    if (values.size() % 2 != 0 || values.size() > 2 * MaxRanges) $fatal(1, "+%s: expected pairs of addresses", name);
    for (int i = 0; i < values.size(); i += 2) begin
      if (values[i] > values[i+1]) $fatal(1, "+%s: range %0d is empty", name, i / 2);
      ranges.push_back('{values[i], values[i+1]});
    end
  endfunction

  function automatic int hit(ref range_t ranges[$], input logic [`DKD_AXI_AW-1:0] addr, input logic [7:0] len,
                            input logic [2:0] size);
    longint first = longint'(addr);
    longint last = first + (longint'(len) + 1) * (longint'(1) << size) - 1;
    foreach (ranges[i]) if (first <= ranges[i].hi && last >= ranges[i].lo) return i;
    return -1;
  endfunction

  initial begin
    parse("deny_read", read_ranges);
    parse("deny_write", write_ranges);
  end

  // a request presented on a denied address already counts, as it cannot be withdrawn
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && read_ranges.size() != 0) begin
      reads_checked++;
      a_read_allowed :
      assert (hit(read_ranges, m_axi_araddr, m_axi_arlen, m_axi_arsize) < 0)
      else $error("read burst at %08x, length %0d, touches a denied range", m_axi_araddr, m_axi_arlen + 1);
    end
    if (rst_n && m_axi_awvalid && write_ranges.size() != 0) begin
      writes_checked++;
      a_write_allowed :
      assert (hit(write_ranges, m_axi_awaddr, m_axi_awlen, m_axi_awsize) < 0)
      else $error("write burst at %08x, length %0d, touches a denied range", m_axi_awaddr, m_axi_awlen + 1);
    end
  end

  // +mpu_buffered=<n>: every context with load or store faults of the mpu had
  // at least n of them behind committed stores of its own that had not drained
  final begin
    int needed;
    if (read_ranges.size() + write_ranges.size() != 0)
      $display("deny check: %0d read and %0d write request cycles against %0d and %0d denied ranges", reads_checked,
               writes_checked, read_ranges.size(), write_ranges.size());
    if ($value$plusargs("mpu_buffered=%d", needed))
      for (int c = 0; c < `DKD_NCTX; c++) begin
        if (dkd_tb_pkg::iss.mpu_faults[c] == 0) continue;
        $display("context %0d: %0d mpu faults, %0d of loads and stores behind buffered stores", c,
                 dkd_tb_pkg::iss.mpu_faults[c], dkd_tb_pkg::iss.mpu_faults_buffered[c]);
        if (dkd_tb_pkg::iss.mpu_faults_buffered[c] < needed)
          $fatal(1, "context %0d: %0d mpu faults behind buffered stores, at least %0d required", c,
                 dkd_tb_pkg::iss.mpu_faults_buffered[c], needed);
      end
  end

endmodule

bind dkd_top dkd_deny_chk u_deny_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arvalid(m_axi_arvalid)
);
