`include "dkd_defs.vh"

module dkd_sched (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [            `DKD_XLEN-1:0] boot_addr,
    input  wire                             boot_run,
    input  wire                             csr_primary_we,
    input  wire [           `DKD_CTX_W-1:0] csr_primary_wdata,
    input  wire                             apb_primary_we,
    input  wire [           `DKD_CTX_W-1:0] apb_primary_wdata,
    input  wire [            `DKD_NCTX-1:0] dbg_halt_req,
    input  wire [            `DKD_NCTX-1:0] dbg_resume,
    input  wire [            `DKD_NCTX-1:0] dbg_pc_we,
    input  wire [            `DKD_XLEN-1:0] dbg_pc_wdata,
    input  wire [            `DKD_NCTX-1:0] halt_done,
    input  wire [            `DKD_NCTX-1:0] wfi_sleep,
    input  wire [            `DKD_NCTX-1:0] irq_pending_any,
    input  wire [            `DKD_NCTX-1:0] irq_ready,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input  wire                             thr_valid,
    input  wire [           `DKD_CTX_W-1:0] thr_ctx,
    input  wire [            `DKD_OP_W-1:0] thr_op,
    input  wire [            `DKD_XLEN-1:0] thr_rs1,
    input  wire [            `DKD_XLEN-1:0] thr_rs2,
    input  wire [          `DKD_PRIO_W-1:0] thr_prio,
    input  wire [          `DKD_NCTX*2-1:0] priv,
    input  wire [            `DKD_NCTX-1:0] thr_req,
    input  wire [            `DKD_NCTX-1:0] ctx_drained,
    output wire [            `DKD_NCTX-1:0] thr_done,
    output wire [ `DKD_NCTX*`DKD_TID_W-1:0] thr_result,
    output wire [            `DKD_NCTX-1:0] div_cancel,
    output wire [ `DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    output wire [            `DKD_NCTX-1:0] ctx_fetch_en,
    output wire [            `DKD_NCTX-1:0] ctx_issue_en,
    output wire [           `DKD_CTX_W-1:0] primary_ctx,
    output wire                             primary_valid,
    output wire [            `DKD_NCTX-1:0] sched_start_valid,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    output wire [            `DKD_NCTX-1:0] sched_start_thread,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] sched_start_arg,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] sched_start_prio,
    output wire [            `DKD_NCTX-1:0] sched_start_mmode,
    output wire [ `DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,
    output wire [        `DKD_RQ_CNT_W-1:0] rq_count,
    output wire [            `DKD_NCTX-1:0] halt_req,
    output wire [            `DKD_NCTX-1:0] wake,
    output wire [            `DKD_NCTX-1:0] loc_sched
);

  localparam integer NCtx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer XLen = `DKD_XLEN;
  localparam integer PcW = XLen - 4;
  localparam integer OpW = `DKD_OP_W;
  localparam integer StW = `DKD_CST_W;
  localparam integer TidW = `DKD_TID_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer Depth = `DKD_RQ_DEPTH;
  localparam integer CandN = 20;
  localparam [TidW-1:0] BootTid = `DKD_TID_BOOT;
  localparam [TidW-1:0] TidMax = {TidW{1'b1}};

  // primary select, a csr write wins over apb in the same cycle
  reg [CtxW-1:0] primary_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      primary_reg <= {CtxW{1'b0}};
    end else if (csr_primary_we) begin
      primary_reg <= csr_primary_wdata;
    end else if (apb_primary_we) begin
      primary_reg <= apb_primary_wdata;
    end
  end

  assign primary_ctx   = primary_reg;
  assign primary_valid = ctx_state[primary_reg*StW+:StW] == `DKD_CST_RUN;

  // context state
  reg [StW-1:0] state_reg[0:NCtx-1];
  reg [TidW-1:0] tid_reg[0:NCtx-1];
  reg [TidW-1:0] join_tid_reg[0:NCtx-1];
  reg [NCtx-1:0] done_reg;
  reg [NCtx-1:0] cancel_reg;
  reg [TidW-1:0] result_reg[0:NCtx-1];

  // operands captured when a thread operation reaches wb
  reg [OpW-1:0] req_op_reg[0:NCtx-1];
  reg [XLen-1:0] req_rs1_reg[0:NCtx-1];
  reg [XLen-1:0] req_rs2_reg[0:NCtx-1];
  reg [PrioW-1:0] req_prio_reg[0:NCtx-1];

  integer cap;

  always @(posedge clk) begin
    for (cap = 0; cap < NCtx; cap = cap + 1) begin
      if (thr_valid && (thr_ctx == cap[CtxW-1:0])) begin
        req_op_reg[cap]   <= thr_op;
        req_rs1_reg[cap]  <= thr_rs1;
        req_rs2_reg[cap]  <= thr_rs2;
        req_prio_reg[cap] <= thr_prio;
      end
    end
  end

  // state decode
  reg [NCtx-1:0] is_free;
  reg [NCtx-1:0] is_run;
  reg [NCtx-1:0] is_join;
  reg [NCtx-1:0] is_wfi;
  reg [NCtx-1:0] is_halt;
  reg [NCtx-1:0] eligible;
  integer d;

  always @(*) begin
    for (d = 0; d < NCtx; d = d + 1) begin
      is_free[d] = state_reg[d] == `DKD_CST_FREE;
      is_run[d] = state_reg[d] == `DKD_CST_RUN;
      is_join[d] = state_reg[d] == `DKD_CST_JOIN;
      is_wfi[d] = state_reg[d] == `DKD_CST_WFI;
      is_halt[d] = state_reg[d] == `DKD_CST_HALT;
      eligible[d] = thr_req[d] && is_run[d] && !done_reg[d]
          && ((req_op_reg[d] == `DKD_THR_JOIN) || ctx_drained[d]);
    end
  end

  // one thread operation per cycle, the primary first and then round-robin
  reg [CtxW-1:0] rr_reg;
  reg [NCtx-1:0] grant;
  reg [CtxW-1:0] step_ctx;
  reg rr_found;
  reg [CtxW-1:0] rr_index;
  integer r;

  always @(*) begin
    grant = {NCtx{1'b0}};
    rr_found = 1'b0;
    rr_index = {CtxW{1'b0}};
    if (eligible[primary_reg]) begin
      grant[primary_reg] = 1'b1;
    end else begin
      for (r = 0; r < NCtx; r = r + 1) begin
        rr_index = rr_reg + r[CtxW-1:0];
        if (!rr_found && eligible[rr_index]) begin
          grant[rr_index] = 1'b1;
          rr_found = 1'b1;
        end
      end
    end
    step_ctx = {CtxW{1'b0}};
    for (r = 0; r < NCtx; r = r + 1) begin
      if (grant[r]) begin
        step_ctx = r[CtxW-1:0];
      end
    end
  end

  wire step = |grant;
  wire [OpW-1:0] step_op = req_op_reg[step_ctx];
  wire [XLen-1:0] step_rs1 = req_rs1_reg[step_ctx];
  wire [XLen-1:0] step_rs2 = req_rs2_reg[step_ctx];
  wire [PrioW-1:0] step_prio = req_prio_reg[step_ctx];
  wire [TidW-1:0] step_tid = tid_reg[step_ctx];
  wire step_mmode = priv[step_ctx*2+:2] == `DKD_PRIV_M;
  wire step_create = step && (step_op == `DKD_THR_CREATE);
  wire step_join = step && (step_op == `DKD_THR_JOIN);
  wire step_exit = step && (step_op == `DKD_THR_EXIT);

  // ready queue
  wire rq_head_valid;
  wire [PcW-1:0] rq_head_pc;
  wire [XLen-1:0] rq_head_arg;
  wire [PrioW-1:0] rq_head_prio;
  wire [TidW-1:0] rq_head_tid;
  wire rq_head_mmode;
  wire rq_full;
  wire [Depth-1:0] rq_valid;
  wire [Depth*TidW-1:0] rq_tid;
  reg [TidW-1:0] next_tid_reg;

  // lowest free context
  reg [NCtx-1:0] free_hot;
  reg free_found;
  integer fc;

  always @(*) begin
    free_hot   = {NCtx{1'b0}};
    free_found = 1'b0;
    for (fc = 0; fc < NCtx; fc = fc + 1) begin
      if (is_free[fc] && !free_found) begin
        free_hot[fc] = 1'b1;
        free_found   = 1'b1;
      end
    end
  end

  // create: start in a free context, else queue, else fail with 0
  wire create_made = step_create && (free_found || !rq_full);
  wire rq_push = step_create && !free_found && !rq_full;
  wire [NCtx-1:0] create_start = free_hot & {NCtx{step_create}};

  // join: sleep while the target is queued or holds a context
  wire [TidW-1:0] join_target = step_rs1[TidW-1:0];
  wire join_in_range = step_rs1[XLen-1:TidW] == {(XLen - TidW) {1'b0}};
  reg join_held;
  integer jh;

  always @(*) begin
    join_held = 1'b0;
    for (jh = 0; jh < NCtx; jh = jh + 1) begin
      if (tid_reg[jh] == join_target) begin
        join_held = 1'b1;
      end
    end
    for (jh = 0; jh < Depth; jh = jh + 1) begin
      if (rq_valid[jh] && (rq_tid[jh*TidW+:TidW] == join_target)) begin
        join_held = 1'b1;
      end
    end
  end

  wire join_sleep = step_join && join_in_range && (join_target != {TidW{1'b0}})
      && (join_target != step_tid) && join_held;

  // exit: joiners wake, the queue head takes the freed context
  wire exit_fill = step_exit && rq_head_valid;
  wire [NCtx-1:0] wake_now;
  reg [NCtx-1:0] joiner_done;
  integer jw;

  always @(*) begin
    for (jw = 0; jw < NCtx; jw = jw + 1) begin
      joiner_done[jw] = step_exit && is_join[jw] && (join_tid_reg[jw] == step_tid)
          && (step_tid != {TidW{1'b0}}) && !halt_done[jw] && !wake_now[jw];
    end
  end

  dkd_sched_rq u_rq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rq_push),
      .push_pc    (step_rs1[XLen-1:4]),
      .push_arg   (step_rs2),
      .push_prio  (step_prio),
      .push_tid   (next_tid_reg),
      .push_mmode (step_mmode),
      .pop        (exit_fill),
      .head_valid (rq_head_valid),
      .head_pc    (rq_head_pc),
      .head_arg   (rq_head_arg),
      .head_prio  (rq_head_prio),
      .head_tid   (rq_head_tid),
      .head_mmode (rq_head_mmode),
      .count      (rq_count),
      .full       (rq_full),
      .entry_valid(rq_valid),
      .entry_tid  (rq_tid)
  );

  // identifier allocation
  // The next identifier is kept ready in next_tid_reg. A create moves it to the first value
  // after it that nothing holds, and an exit pulls it back to the freed value when that value
  // lies between the last identifier issued and the prepared one.
  reg [TidW-1:0] last_tid_reg;
  reg [TidW-1:0] cand_tid[1:CandN];
  reg [CandN:1] cand_held;
  reg [TidW-1:0] after_next;
  reg after_found;
  reg [TidW:0] cand_sum;
  integer k;
  integer hc;

  always @(*) begin
    for (k = 1; k <= CandN; k = k + 1) begin
      cand_sum = {1'b0, next_tid_reg} + k[TidW:0];
      cand_tid[k] = (cand_sum > {1'b0, TidMax}) ? cand_sum[TidW-1:0] + 1'b1 : cand_sum[TidW-1:0];
      cand_held[k] = 1'b0;
      for (hc = 0; hc < NCtx; hc = hc + 1) begin
        if (tid_reg[hc] == cand_tid[k]) begin
          cand_held[k] = 1'b1;
        end
      end
      for (hc = 0; hc < Depth; hc = hc + 1) begin
        if (rq_valid[hc] && (rq_tid[hc*TidW+:TidW] == cand_tid[k])) begin
          cand_held[k] = 1'b1;
        end
      end
    end
    after_next  = next_tid_reg;
    after_found = 1'b0;
    for (k = 1; k <= CandN; k = k + 1) begin
      if (!after_found && !cand_held[k]) begin
        after_next  = cand_tid[k];
        after_found = 1'b1;
      end
    end
  end

  // distance after the last identifier issued, on the cycle 1..255
  function automatic [TidW:0] tid_distance;
    input [TidW-1:0] value;
    input [TidW-1:0] last;
    reg [TidW+1:0] raw;
    begin
      raw = {2'b00, value} + {2'b00, TidMax} - {2'b00, last} - 1'b1;
      tid_distance = (raw >= {2'b00, TidMax}) ? raw[TidW:0] - {1'b0, TidMax} : raw[TidW:0];
    end
  endfunction

  wire exit_pulls_back = step_exit && (step_tid != {TidW{1'b0}}) && (tid_distance(
      step_tid, last_tid_reg
  ) < tid_distance(
      next_tid_reg, last_tid_reg
  ));

  always @(posedge clk) begin
    if (!rst_n) begin
      last_tid_reg <= BootTid;
      next_tid_reg <= BootTid + 1'b1;
    end else if (create_made) begin
      last_tid_reg <= next_tid_reg;
      next_tid_reg <= after_next;
    end else if (exit_pulls_back) begin
      next_tid_reg <= step_tid;
    end
  end

  // round-robin pointer moves past a served secondary
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {CtxW{1'b0}};
    end else if (step && !eligible[primary_reg]) begin
      rr_reg <= step_ctx + 1'b1;
    end
  end

  // scheduler local interrupt
  reg others_idle;
  reg [NCtx-1:0] target_queued;
  integer lq;
  integer le;

  always @(*) begin
    others_idle = 1'b1;
    for (lq = 0; lq < NCtx; lq = lq + 1) begin
      if (is_run[lq] && (lq[CtxW-1:0] != primary_reg)) begin
        others_idle = 1'b0;
      end
      target_queued[lq] = 1'b0;
      for (le = 0; le < Depth; le = le + 1) begin
        if (rq_valid[le] && (rq_tid[le*TidW+:TidW] == join_tid_reg[lq])) begin
          target_queued[lq] = 1'b1;
        end
      end
    end
  end

  wire sched_irq = rq_head_valid && !(|is_free) && others_idle;

  // per-context state
  genvar c;
  generate
    for (c = 0; c < NCtx; c = c + 1) begin : g_ctx
      reg [StW-1:0] state_next;
      reg start_reg;
      reg start_thread_reg;
      reg exit_start_reg;
      reg [XLen-1:0] start_pc_reg;
      reg [XLen-1:0] start_arg_reg;
      reg [PrioW-1:0] start_prio_reg;
      reg start_mmode_reg;
      reg pc_set_reg;
      reg [XLen-1:0] pc_reg;

      wire resume = is_halt[c] & dbg_resume[c];
      wire [XLen-1:0] resume_pc = pc_set_reg ? pc_reg : ctx_pc[c*XLen+:XLen];
      wire served = grant[c];
      wire exit_here = served && step_exit;
      wire sleep_here = served && join_sleep;
      wire done_here = (served && !sleep_here) || joiner_done[c];

      always @(*) begin
        state_next = state_reg[c];
        case (state_reg[c])
          `DKD_CST_RUN: begin
            if (halt_done[c]) begin
              state_next = `DKD_CST_HALT;
            end else if (wfi_sleep[c]) begin
              state_next = `DKD_CST_WFI;
            end else if (exit_here) begin
              state_next = exit_fill ? `DKD_CST_RUN : `DKD_CST_FREE;
            end else if (sleep_here) begin
              state_next = `DKD_CST_JOIN;
            end
          end
          `DKD_CST_JOIN: begin
            if (halt_done[c]) begin
              state_next = `DKD_CST_HALT;
            end else if (wake_now[c] || joiner_done[c]) begin
              state_next = `DKD_CST_RUN;
            end
          end
          `DKD_CST_WFI: begin
            if (halt_done[c]) begin
              state_next = `DKD_CST_HALT;
            end else if (irq_pending_any[c]) begin
              state_next = `DKD_CST_RUN;
            end
          end
          `DKD_CST_HALT: begin
            if (dbg_resume[c]) begin
              state_next = `DKD_CST_RUN;
            end
          end
          // a started thread wins over a debug halt, which is then taken at its first packet
          `DKD_CST_FREE: begin
            if (create_start[c]) begin
              state_next = `DKD_CST_RUN;
            end else if (dbg_halt_req[c]) begin
              state_next = `DKD_CST_HALT;
            end
          end
          default: ;
        endcase
      end

      // context 0 boots at boot_addr, running or halted
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[c] <= (c == 0) ? (boot_run ? `DKD_CST_RUN : `DKD_CST_HALT) : `DKD_CST_FREE;
          tid_reg[c] <= (c == 0) ? BootTid : {TidW{1'b0}};
          join_tid_reg[c] <= {TidW{1'b0}};
          done_reg[c] <= 1'b0;
          cancel_reg[c] <= 1'b0;
          result_reg[c] <= {TidW{1'b0}};
          start_reg <= (c == 0) && boot_run;
          start_thread_reg <= 1'b0;
          exit_start_reg <= 1'b0;
          pc_set_reg <= (c == 0) && !boot_run;
          pc_reg <= (c == 0) ? boot_addr : {XLen{1'b0}};
        end else begin
          state_reg[c] <= state_next;
          if (create_start[c]) begin
            tid_reg[c] <= next_tid_reg;
          end else if (exit_here) begin
            tid_reg[c] <= exit_fill ? rq_head_tid : {TidW{1'b0}};
          end
          if (sleep_here) begin
            join_tid_reg[c] <= join_target;
          end
          done_reg[c]   <= done_here;
          cancel_reg[c] <= exit_here;
          if (served) begin
            result_reg[c] <= create_made ? next_tid_reg : {TidW{1'b0}};
          end
          start_reg <= resume || create_start[c] || exit_start_reg;
          start_thread_reg <= create_start[c] || exit_start_reg;
          exit_start_reg <= exit_here && exit_fill;
          if (resume) begin
            pc_set_reg <= 1'b0;
          end else if (is_halt[c] && dbg_pc_we[c]) begin
            pc_set_reg <= 1'b1;
            pc_reg     <= dbg_pc_wdata;
          end
        end
      end

      // start values of a resume or a thread
      always @(posedge clk) begin
        if (!rst_n) begin
          start_pc_reg <= (c == 0) ? boot_addr : {XLen{1'b0}};
          start_arg_reg <= {XLen{1'b0}};
          start_prio_reg <= {PrioW{1'b0}};
          start_mmode_reg <= 1'b1;
        end else if (resume) begin
          start_pc_reg <= resume_pc;
        end else if (create_start[c]) begin
          start_pc_reg <= {step_rs1[XLen-1:4], 4'b0000};
          start_arg_reg <= step_rs2;
          start_prio_reg <= step_prio;
          start_mmode_reg <= step_mmode;
        end else if (exit_here) begin
          start_pc_reg <= {rq_head_pc, 4'b0000};
          start_arg_reg <= rq_head_arg;
          start_prio_reg <= rq_head_prio;
          start_mmode_reg <= rq_head_mmode;
        end
      end

      assign ctx_state[c*StW+:StW] = state_reg[c];
      assign ctx_fetch_en[c] = is_run[c];
      assign ctx_issue_en[c] = is_run[c];
      assign sched_start_valid[c] = start_reg;
      assign sched_start_pc[c*XLen+:XLen] = start_pc_reg;
      assign sched_start_thread[c] = start_thread_reg;
      assign sched_start_arg[c*XLen+:XLen] = start_arg_reg;
      assign sched_start_prio[c*PrioW+:PrioW] = start_prio_reg;
      assign sched_start_mmode[c] = start_mmode_reg;
      assign ctx_tid[c*TidW+:TidW] = tid_reg[c];
      assign thr_done[c] = done_reg[c];
      assign thr_result[c*TidW+:TidW] = result_reg[c];
      assign div_cancel[c] = cancel_reg[c];
      assign halt_req[c] = dbg_halt_req[c] & (is_run[c] | is_wfi[c] | is_join[c]);
      assign wake_now[c] = ((is_wfi[c] & irq_pending_any[c]) | (is_join[c] & irq_ready[c]))
          & ~halt_done[c];
      assign wake[c] = wake_now[c];
      assign loc_sched[c] = sched_irq & is_join[c] & target_queued[c];
    end
  endgenerate

endmodule
