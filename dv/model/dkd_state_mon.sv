`include "dkd_defs.vh"

module dkd_state_mon (
    input logic                            clk,
    input logic                            rst_n,
    input logic [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state
);

  localparam int NCtx = `DKD_NCTX;
  localparam int StateW = `DKD_CST_W;

  logic [NCtx*StateW-1:0] state_prev;

  // the cycle a context enters or leaves a join is the design's choice
  always @(posedge clk) begin
    if (rst_n && dkd_tb_pkg::checking && dkd_tb_pkg::iss != null)
      for (int c = 0; c < NCtx; c++)
        if (ctx_state[c*StateW+:StateW] != state_prev[c*StateW+:StateW])
          dkd_tb_pkg::iss.state_seen(c, int'(ctx_state[c*StateW+:StateW]), dkd_tb_pkg::cycle);
    state_prev <= rst_n ? ctx_state : '0;
  end

  final
    if (dkd_tb_pkg::iss != null && dkd_tb_pkg::iss.scheds_timed != 0)
      $display("model: %0d scheduler interrupt entries timed to the cycle", dkd_tb_pkg::iss.scheds_timed);

endmodule

bind dkd_pipe dkd_state_mon u_state_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctx_state(ctx_state)
);
