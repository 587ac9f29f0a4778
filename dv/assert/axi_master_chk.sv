module axi_master_chk #(
    parameter int ID_W = 4,
    parameter int DATA_W = 64,
    parameter string NAME = "axi",
    // the slave behind carries out a size above the bus width as the bus width
    parameter bit WIDE_SIZES = 0
) (
    input logic                clk,
    input logic                rst_n,
    input logic [    ID_W-1:0] awid,
    input logic [        31:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] arid,
    input logic [        31:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int BUS_BYTES = DATA_W / 8;

  // a synchronous reset clears outputs at its first edge, so checks start one cycle in
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;
  wire in_reset = !rst_n && reset_seen;

  function automatic bit burst_ok(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    int unsigned bytes = (WIDE_SIZES && (1 << size) > BUS_BYTES) ? BUS_BYTES : 1 << size;
    int unsigned start = (addr & 32'hFFF) / bytes * bytes;
    if (bytes > BUS_BYTES || burst == 2'b11) return 0;
    if (burst == 2'b10) return (len == 1 || len == 3 || len == 7 || len == 15) && (addr % bytes == 0);
    if (burst == 2'b00) return len <= 15;
    return start + (int'(len) + 1) * bytes <= 4096;
  endfunction

  // valids low in reset
  a_aw_reset: assert property (@(posedge clk) in_reset |-> !awvalid)
    else $error("%s: awvalid in reset", NAME);
  a_w_reset: assert property (@(posedge clk) in_reset |-> !wvalid)
    else $error("%s: wvalid in reset", NAME);
  a_ar_reset: assert property (@(posedge clk) in_reset |-> !arvalid)
    else $error("%s: arvalid in reset", NAME);

  // valid held until ready, payload stable
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
    else $error("%s: awvalid dropped before awready", NAME);
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> $stable({awid, awaddr, awlen, awsize, awburst}))
    else $error("%s: aw payload changed while waiting", NAME);
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
    else $error("%s: wvalid dropped before wready", NAME);
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> $stable({wdata, wstrb, wlast}))
    else $error("%s: w payload changed while waiting", NAME);
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
    else $error("%s: arvalid dropped before arready", NAME);
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> $stable({arid, araddr, arlen, arsize, arburst}))
    else $error("%s: ar payload changed while waiting", NAME);

  // legal bursts
  a_aw_burst: assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> burst_ok(awaddr, awlen, awsize, awburst))
    else $error("%s: illegal write burst addr %08x len %0d size %0d burst %0d", NAME, awaddr, awlen, awsize, awburst);
  a_ar_burst: assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> burst_ok(araddr, arlen, arsize, arburst))
    else $error("%s: illegal read burst addr %08x len %0d size %0d burst %0d", NAME, araddr, arlen, arsize, arburst);

  // wlast on the last beat, with write data allowed ahead of its address
  int aw_lengths[$];
  int w_bursts[$];
  int w_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_bursts.delete();
      w_beats = 0;
    end else begin
      if (awvalid && awready) aw_lengths.push_back(int'(awlen) + 1);
      if (wvalid && wready) begin
        w_beats++;
        if (wlast) begin
          w_bursts.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lengths.size() != 0 && w_bursts.size() != 0) begin
        a_wlast: assert (aw_lengths[0] == w_bursts[0])
        else $error("%s: write burst of %0d beats carried wlast after %0d", NAME, aw_lengths[0], w_bursts[0]);
        void'(aw_lengths.pop_front());
        void'(w_bursts.pop_front());
      end
      if (aw_lengths.size() != 0 && w_bursts.size() == 0) begin
        a_wlast_missing: assert (w_beats <= aw_lengths[0])
        else $error("%s: write burst of %0d beats without wlast", NAME, aw_lengths[0]);
      end
    end
  end

endmodule
