  // bus plusargs and their checks

  int writeback_error_ctx = -1;
  int writeback_errors = 0;
  int read_ids_required = 0;
  int read_ids_most = 0;
  longint read_ids_most_at = -1;
  bit [7:0] read_ids_most_mask = 0;
  longint read_ids_required_cycles = 0;

  function automatic bit window_plusarg(string name, output bit [31:0] lo, output bit [31:0] hi);
    string text;
    if (!$value$plusargs({name, "=%s"}, text)) return 0;
    if ($sscanf(text, "%h,%h", lo, hi) == 2) return 1;
    dkd_tb_pkg::fail($sformatf("+%s=%s, expected lo,hi", name, text));
    return 0;
  endfunction

  initial begin
    bit [31:0] lo;
    bit [31:0] hi;
    string text;
    int id;
    int cycles;
    wait (iss != null);
    if (window_plusarg("axi_read_error", lo, hi)) begin
      u_mem.add_error(lo, hi, RESP_SLVERR, 2'b01);
      iss.add_err_window(lo, hi, RESP_SLVERR, 2'b01);
    end
    if (window_plusarg("axi_write_error", lo, hi)) begin
      u_mem.add_error(lo, hi, RESP_SLVERR, 2'b10);
      iss.add_err_window(lo, hi, RESP_SLVERR, 2'b10);
    end
    if ($value$plusargs("steady_read=%s", text)) begin
      if ($sscanf(text, "%d,%d", id, cycles) == 2) u_mem.steady_reads(id, cycles);
      else dkd_tb_pkg::fail($sformatf("+steady_read=%s, expected id,cycles", text));
    end
    void'($value$plusargs("writeback_error_ctx=%d", writeback_error_ctx));
    void'($value$plusargs("read_ids_seen=%d", read_ids_required));
  end

  // the address of each write burst, by id, until its response
  bit [31:0] write_addrs[8][$];

  always @(posedge clk) begin
    bit [31:0] addr;
    if (!rst_n) foreach (write_addrs[i]) write_addrs[i].delete();
    else begin
      if (m_axi_bvalid && m_axi_bready && write_addrs[m_axi_bid].size() != 0) begin
        addr = write_addrs[m_axi_bid].pop_front();
        if (m_axi_bid >= 3'd4 && m_axi_bresp != RESP_OKAY && writeback_error_ctx >= 0) begin
          writeback_errors++;
          $display("write-back of %08x answered %0d at cycle %0d", addr, m_axi_bresp, dkd_tb_pkg::cycle);
          iss.writeback_error(writeback_error_ctx, addr);
        end
      end
      if (m_axi_awvalid && m_axi_awready) write_addrs[m_axi_awid].push_back(m_axi_awaddr);
    end
  end

  // read_ids_open is counted by tb_top at every edge, this takes its peak over a run
  always @(posedge clk) begin
    if (rst_n && read_ids_required > 0 && read_ids_open >= read_ids_required) read_ids_required_cycles++;
    if (rst_n && read_ids_open > read_ids_most) begin
      read_ids_most = read_ids_open;
      read_ids_most_at = dkd_tb_pkg::cycle;
      foreach (reads_open[id]) read_ids_most_mask[id] = reads_open[id] > 0;
    end
  end

  // checked where a run with secondaries ends, so the primary's run alone is left out
  always @(posedge end_seen) begin
    bit secondaries;
    secondaries = 0;
    if (iss != null) for (int c = 1; c < NCTX; c++) if (iss.state[c] != ST_FREE) secondaries = 1;
    if (writeback_error_ctx >= 0) begin
      $display("write-back errors: %0d, charged to context %0d", writeback_errors, writeback_error_ctx);
      if (writeback_errors == 0) dkd_tb_pkg::fail("no write-back was answered with an error");
    end
    if (read_ids_required > 0 && secondaries) begin
      $display("read ids outstanding at once: at most %0d, first at cycle %0d with ids %08b open, %0d cycles with %0d or more (required %0d)",
               read_ids_most, read_ids_most_at, read_ids_most_mask, read_ids_required_cycles, read_ids_required,
               read_ids_required);
      if (read_ids_most < read_ids_required)
        dkd_tb_pkg::fail($sformatf("at most %0d read ids were outstanding at once, %0d required", read_ids_most,
                                   read_ids_required));
    end
  end
