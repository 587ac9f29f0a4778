module axi_slave_chk #(
    parameter int ID_W = 4,
    parameter int DATA_W = 64,
    parameter string NAME = "axi"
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

  localparam int NID = 1 << ID_W;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;
  wire in_reset = !rst_n && reset_seen;

  // nothing accepted or answered in reset
  a_ready_reset: assert property (@(posedge clk) in_reset |-> !awready && !wready && !arready)
    else $error("%s: ready in reset", NAME);
  a_resp_reset: assert property (@(posedge clk) in_reset |-> !bvalid && !rvalid)
    else $error("%s: response valid in reset", NAME);

  // valid held until ready, payload stable
  a_b_hold: assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
    else $error("%s: bvalid dropped before bready", NAME);
  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}))
    else $error("%s: b payload changed while waiting", NAME);
  a_r_hold: assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
    else $error("%s: rvalid dropped before rready", NAME);
  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> $stable({rid, rdata, rresp, rlast}))
    else $error("%s: r payload changed while waiting", NAME);

  // responses only for requests, rlast on the last beat, in order within an id
  int aw_ids[$];
  int w_done;
  int writes_open[NID];
  int reads_open[NID][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ids.delete();
      w_done = 0;
      for (int i = 0; i < NID; i++) begin
        writes_open[i] = 0;
        reads_open[i].delete();
      end
    end else begin
      if (bvalid) begin
        a_b_request: assert (writes_open[bid] > 0)
        else $error("%s: write response for id %0d with no completed write", NAME, bid);
      end
      if (bvalid && bready && writes_open[bid] > 0) writes_open[bid]--;
      if (rvalid) begin
        a_r_request: assert (reads_open[rid].size() != 0)
        else $error("%s: read data for id %0d with no read outstanding", NAME, rid);
      end
      if (rvalid && rready && reads_open[rid].size() != 0) begin
        a_rlast: assert (rlast == (reads_open[rid][0] == 1))
        else $error("%s: id %0d rlast %0d with %0d beats left", NAME, rid, rlast, reads_open[rid][0]);
        reads_open[rid][0]--;
        if (reads_open[rid][0] == 0 || rlast) void'(reads_open[rid].pop_front());
      end

      // requests taken at this edge count from the next cycle
      if (awvalid && awready) aw_ids.push_back(int'(awid));
      if (wvalid && wready && wlast) w_done++;
      while (aw_ids.size() != 0 && w_done > 0) begin
        writes_open[aw_ids.pop_front()]++;
        w_done--;
      end
      if (arvalid && arready) reads_open[arid].push_back(int'(arlen) + 1);
    end
  end

endmodule
