module dkd_sched_chk #(
    parameter int NCTX  = 4,
    parameter int DEPTH = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               csr_primary_we,
    input logic [        1:0] csr_primary_wdata,
    input logic               apb_primary_we,
    input logic [        1:0] apb_primary_wdata,
    input logic [   NCTX-1:0] dbg_halt_req,
    input logic [   NCTX-1:0] halt_done,
    input logic [   NCTX-1:0] wfi_sleep,
    input logic [ NCTX*3-1:0] ctx_state,
    input logic [   NCTX-1:0] ctx_fetch_en,
    input logic [   NCTX-1:0] ctx_issue_en,
    input logic [        1:0] primary_ctx,
    input logic               primary_valid,
    input logic [   NCTX-1:0] sched_start_valid,
    input logic [   NCTX-1:0] sched_start_thread,
    input logic [   NCTX-1:0] halt_req,
    input logic [   NCTX-1:0] wake,
    input logic [   NCTX-1:0] loc_sched,
    input logic [   NCTX-1:0] eligible,
    input logic [   NCTX-1:0] grant,
    input logic [   NCTX-1:0] thr_done,
    input logic [   NCTX-1:0] div_cancel,
    input logic [ NCTX*8-1:0] ctx_tid,
    input logic [        4:0] rq_count,
    input logic [  DEPTH-1:0] rq_valid,
    input logic [DEPTH*8-1:0] rq_tid,
    input logic [        7:0] next_tid_reg,
    input logic [  DEPTH-1:0] rq_head_hot,
    input logic               rq_full,
    input logic               step_create,
    input logic               create_made,
    input logic               step_exit,
    input logic [   NCTX-1:0] joiner_done,
    input logic [        7:0] step_tid,
    input logic [ NCTX*8-1:0] join_tid
);

  localparam logic [2:0] StFree = 3'd0;
  localparam logic [2:0] StRun = 3'd1;
  localparam logic [2:0] StJoin = 3'd2;
  localparam logic [2:0] StWfi = 3'd3;
  localparam logic [2:0] StHalt = 3'd4;

  // every identifier held by a context or a queued thread
  function automatic bit tids_unique(input logic [NCTX*8-1:0] ctx_ids,
                                     input logic [DEPTH-1:0] valid,
                                     input logic [DEPTH*8-1:0] queue_ids);
    logic [7:0] held[$];
    for (int c = 0; c < NCTX; c++) if (ctx_ids[c*8+:8] != 8'd0) held.push_back(ctx_ids[c*8+:8]);
    for (int e = 0; e < DEPTH; e++) if (valid[e]) held.push_back(queue_ids[e*8+:8]);
    for (int i = 0; i < held.size(); i++)
    for (int j = i + 1; j < held.size(); j++) if (held[i] == held[j]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit tid_held(input logic [7:0] id, input logic [NCTX*8-1:0] ctx_ids,
                                  input logic [DEPTH-1:0] valid,
                                  input logic [DEPTH*8-1:0] queue_ids);
    for (int c = 0; c < NCTX; c++) if (ctx_ids[c*8+:8] == id) return 1'b1;
    for (int e = 0; e < DEPTH; e++) if (valid[e] && queue_ids[e*8+:8] == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_free(input logic [NCTX*3-1:0] states);
    for (int c = 0; c < NCTX; c++) if (states[c*3+:3] == StFree) return 1'b1;
    return 1'b0;
  endfunction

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

  // thread operations
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_step_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~eligible) == '0);
  a_primary_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      eligible[primary_ctx] |-> grant[primary_ctx]);
  a_step_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible != '0) |-> (grant != '0));
  a_step_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (halt_done | wfi_sleep)) == '0);
  a_cancel_exit :
  assert property (@(posedge clk) disable iff (!rst_n) (div_cancel & ~thr_done) == '0);

  // ready queue and identifiers
  a_rq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rq_count) <= DEPTH && 32'(rq_count) == $countones(
      rq_valid
  ));
  a_rq_head :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rq_head_hot
  ) && ((rq_valid != '0) == (rq_head_hot != '0)) && (rq_head_hot & ~rq_valid) == '0);
  a_rq_no_free :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count != 0 |-> !any_free(ctx_state));
  a_tid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tids_unique(ctx_tid, rq_valid, rq_tid));
  a_next_tid :
  assert property (@(posedge clk) disable iff (!rst_n) next_tid_reg != 8'd0 && !tid_held(
      next_tid_reg, ctx_tid, rq_valid, rq_tid
  ));

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_state[c*3+:3] <= StHalt);
    a_free_tid :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[c*3+:3] == StFree |-> ctx_tid[c*8+:8] == 8'd0);
    a_enables :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_fetch_en[c] == (ctx_state[c*3+:3] == StRun) && ctx_issue_en[c] == ctx_fetch_en[c]);
    a_start_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_start_valid[c] |-> ctx_state[c*3+:3] == StRun);
    a_start_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_start_thread[c] |-> sched_start_valid[c] && ctx_tid[c*8+:8] != 8'd0);
    a_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_start_valid[c] |=> !sched_start_valid[c]);
    a_halt_req :
    assert property (@(posedge clk) disable iff (!rst_n) halt_req[c] |-> dbg_halt_req[c]);
    a_halt_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        halt_done[c] && (ctx_state[c*3+:3] inside {StRun, StWfi, StJoin})
        |=> ctx_state[c*3+:3] == StHalt);
    a_wake_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        wake[c] |-> (ctx_state[c*3+:3] inside {StWfi, StJoin}) ##1 ctx_state[c*3+:3] == StRun);
    a_loc_sched :
    assert property (@(posedge clk) disable iff (!rst_n)
        loc_sched[c] |-> ctx_state[c*3+:3] == StJoin && rq_count != 0);
  end

  // thread lifetime and joins, also proved in formal/sched
  function automatic int held_count(input logic [NCTX*8-1:0] ctx_ids, input logic [DEPTH-1:0] valid);
    held_count = $countones(valid);
    for (int c = 0; c < NCTX; c++) if (ctx_ids[c*8+:8] != 8'd0) held_count++;
  endfunction

  a_create_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      create_made |=> tid_held($past(next_tid_reg), ctx_tid, rq_valid, rq_tid));
  a_thread_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> held_count(ctx_tid, rq_valid) == $past(held_count(ctx_tid, rq_valid)) +
      int'($past(create_made)) - int'($past(step_exit && step_tid != 8'd0)));

  for (genvar c = 0; c < NCTX; c++) begin : g_join
    a_join_target_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[c*3+:3] == StJoin |-> tid_held(join_tid[c*8+:8], ctx_tid, rq_valid, rq_tid));
    a_join_woken :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_exit && step_tid != 8'd0 && ctx_state[c*3+:3] == StJoin && join_tid[c*8+:8] == step_tid &&
        !halt_done[c] && !wake[c] |-> joiner_done[c] ##1 (thr_done[c] && ctx_state[c*3+:3] == StRun));
    a_join_by_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        joiner_done[c] |-> step_exit && join_tid[c*8+:8] == step_tid);
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) thr_done[c] |=> !thr_done[c]);
  end

  // cover points of the test plan
  c_exit_joiner_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) step_exit && joiner_done != '0 && rq_full);
  c_queue_full_create_zero :
  cover property (@(posedge clk) disable iff (!rst_n) step_create && !create_made && rq_full);

endmodule

bind dkd_sched dkd_sched_chk #(
    .NCTX (NCtx),
    .DEPTH(Depth)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_primary_we(csr_primary_we),
    .csr_primary_wdata(csr_primary_wdata),
    .apb_primary_we(apb_primary_we),
    .apb_primary_wdata(apb_primary_wdata),
    .dbg_halt_req(dbg_halt_req),
    .halt_done(halt_done),
    .wfi_sleep(wfi_sleep),
    .ctx_state(ctx_state),
    .ctx_fetch_en(ctx_fetch_en),
    .ctx_issue_en(ctx_issue_en),
    .primary_ctx(primary_ctx),
    .primary_valid(primary_valid),
    .sched_start_valid(sched_start_valid),
    .sched_start_thread(sched_start_thread),
    .halt_req(halt_req),
    .wake(wake),
    .loc_sched(loc_sched),
    .eligible(eligible),
    .grant(grant),
    .thr_done(thr_done),
    .div_cancel(div_cancel),
    .ctx_tid(ctx_tid),
    .rq_count(rq_count),
    .rq_valid(rq_valid),
    .rq_tid(rq_tid),
    .next_tid_reg(next_tid_reg),
    .rq_head_hot(u_rq.head_hot),
    .rq_full(rq_full),
    .step_create(step_create),
    .create_made(create_made),
    .step_exit(step_exit),
    .joiner_done(joiner_done),
    .step_tid(step_tid),
    .join_tid({join_tid_reg[3], join_tid_reg[2], join_tid_reg[1], join_tid_reg[0]})
);

// ready queue order against the pushes, also proved in formal/sched
module dkd_sched_rq_chk #(
    parameter int DEPTH = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic [DEPTH-1:0] push_hot,
    input logic [      3:0] push_prio,
    input logic [DEPTH-1:0] pop_hot,
    input logic [DEPTH-1:0] valid_reg,
    input logic [DEPTH-1:0] head_hot,
    input logic [      3:0] head_prio
);

  logic [3:0] prio_seen[DEPTH];
  logic [DEPTH-1:0] pushed_before[DEPTH];

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (push_hot[e]) begin
        prio_seen[e] <= push_prio;
        for (int o = 0; o < DEPTH; o++) begin
          pushed_before[o][e] <= valid_reg[o] && !pop_hot[o];
          pushed_before[e][o] <= 1'b0;
        end
      end
    end
  end

  function automatic logic head_beaten(input logic [DEPTH-1:0] valid, input logic [DEPTH-1:0] hot);
    head_beaten = 1'b0;
    for (int h = 0; h < DEPTH; h++) begin
      if (hot[h]) begin
        for (int o = 0; o < DEPTH; o++) begin
          if (o != h && valid[o] && (prio_seen[o] > prio_seen[h] ||
                                     (prio_seen[o] == prio_seen[h] && pushed_before[o][h]))) begin
            head_beaten = 1'b1;
          end
        end
      end
    end
  endfunction

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg != '0 |-> !head_beaten(valid_reg, head_hot) && head_prio == prio_seen[$clog2(head_hot)]);

endmodule

bind dkd_sched_rq dkd_sched_rq_chk #(
    .DEPTH(Depth)
) u_sched_rq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_hot(push_hot),
    .push_prio(push_prio),
    .pop_hot(pop_hot),
    .valid_reg(valid_reg),
    .head_hot(head_hot),
    .head_prio(head_prio)
);
