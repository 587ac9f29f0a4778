module dkd_sched_chk #(
    parameter int NCTX = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              csr_primary_we,
    input logic [       1:0] csr_primary_wdata,
    input logic              apb_primary_we,
    input logic [       1:0] apb_primary_wdata,
    input logic [  NCTX-1:0] dbg_halt_req,
    input logic [  NCTX-1:0] halt_done,
    input logic [NCTX*3-1:0] ctx_state,
    input logic [  NCTX-1:0] ctx_fetch_en,
    input logic [  NCTX-1:0] ctx_issue_en,
    input logic [       1:0] primary_ctx,
    input logic              primary_valid,
    input logic [  NCTX-1:0] sched_start_valid,
    input logic [  NCTX-1:0] halt_req,
    input logic [  NCTX-1:0] wake,
    input logic [  NCTX-1:0] loc_sched
);

  localparam logic [2:0] StRun = 3'd1;
  localparam logic [2:0] StWfi = 3'd3;
  localparam logic [2:0] StHalt = 3'd4;

  // primary select, the csr write wins
  a_primary_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary_valid == (ctx_state[primary_ctx*3+:3] == StRun));
  a_primary_csr :
  assert property (@(posedge clk) disable iff (!rst_n) csr_primary_we |=> primary_ctx == $past(
      csr_primary_wdata
  ));
  a_primary_apb :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_primary_we && !csr_primary_we |=> primary_ctx == $past(
      apb_primary_wdata
  ));
  a_primary_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_primary_we && !csr_primary_we |=> $stable(
      primary_ctx
  ));

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_state[c*3+:3] <= StHalt);
    a_enables :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_fetch_en[c] == (ctx_state[c*3+:3] == StRun) && ctx_issue_en[c] == ctx_fetch_en[c]);
    a_start_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_start_valid[c] |-> ctx_state[c*3+:3] == StRun);
    a_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_start_valid[c] |=> !sched_start_valid[c]);
    a_halt_req :
    assert property (@(posedge clk) disable iff (!rst_n) halt_req[c] |-> dbg_halt_req[c]);
    a_halt_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        halt_done[c] && (ctx_state[c*3+:3] == StRun || ctx_state[c*3+:3] == StWfi)
        |=> ctx_state[c*3+:3] == StHalt);
    a_wake_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        wake[c] |-> ctx_state[c*3+:3] == StWfi ##1 ctx_state[c*3+:3] == StRun);
    a_loc_sched :
    assert property (@(posedge clk) disable iff (!rst_n) !loc_sched[c]);
  end

endmodule

bind dkd_sched dkd_sched_chk #(
    .NCTX(NCtx)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_primary_we(csr_primary_we),
    .csr_primary_wdata(csr_primary_wdata),
    .apb_primary_we(apb_primary_we),
    .apb_primary_wdata(apb_primary_wdata),
    .dbg_halt_req(dbg_halt_req),
    .halt_done(halt_done),
    .ctx_state(ctx_state),
    .ctx_fetch_en(ctx_fetch_en),
    .ctx_issue_en(ctx_issue_en),
    .primary_ctx(primary_ctx),
    .primary_valid(primary_valid),
    .sched_start_valid(sched_start_valid),
    .halt_req(halt_req),
    .wake(wake),
    .loc_sched(loc_sched)
);
