`include "dkd_defs.vh"

module tb_sched;

  localparam int NCtx = `DKD_NCTX;
  localparam int Depth = `DKD_RQ_DEPTH;
  localparam int PhaseCycles = 12000;
  localparam logic [2:0] StFree = 3'd0;
  localparam logic [2:0] StRun = 3'd1;
  localparam logic [2:0] StJoin = 3'd2;
  localparam logic [2:0] StWfi = 3'd3;
  localparam logic [2:0] StHalt = 3'd4;
  localparam logic [4:0] OpCreate = `DKD_THR_CREATE;
  localparam logic [4:0] OpJoin = `DKD_THR_JOIN;
  localparam logic [4:0] OpExit = `DKD_THR_EXIT;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [31:0] boot_addr;
  logic boot_run;
  logic csr_primary_we;
  logic [1:0] csr_primary_wdata;
  logic apb_primary_we;
  logic [1:0] apb_primary_wdata;
  logic [NCtx-1:0] dbg_halt_req;
  logic [NCtx-1:0] dbg_resume;
  logic [NCtx-1:0] dbg_pc_we;
  logic [31:0] dbg_pc_wdata;
  logic [NCtx-1:0] halt_done;
  logic [NCtx-1:0] wfi_sleep;
  logic [NCtx-1:0] irq_pending_any;
  logic [NCtx-1:0] irq_ready;
  logic [NCtx*32-1:0] ctx_pc;
  logic thr_valid;
  logic [1:0] thr_ctx;
  logic [4:0] thr_op;
  logic [31:0] thr_rs1;
  logic [31:0] thr_rs2;
  logic [3:0] thr_prio;
  logic [NCtx*2-1:0] priv;
  logic [NCtx-1:0] thr_req;
  logic [NCtx-1:0] ctx_drained;
  logic [NCtx-1:0] thr_done;
  logic [NCtx*8-1:0] thr_result;
  logic [NCtx-1:0] div_cancel;
  logic [NCtx*3-1:0] ctx_state;
  logic [NCtx-1:0] ctx_fetch_en;
  logic [NCtx-1:0] ctx_issue_en;
  logic [1:0] primary_ctx;
  logic primary_valid;
  logic [NCtx-1:0] sched_start_valid;
  logic [NCtx*32-1:0] sched_start_pc;
  logic [NCtx-1:0] sched_start_thread;
  logic [NCtx*32-1:0] sched_start_arg;
  logic [NCtx*4-1:0] sched_start_prio;
  logic [NCtx-1:0] sched_start_mmode;
  logic [NCtx*8-1:0] ctx_tid;
  logic [4:0] rq_count;
  logic [NCtx-1:0] halt_req;
  logic [NCtx-1:0] wake;
  logic [NCtx-1:0] loc_sched;

  dkd_sched u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .boot_addr         (boot_addr),
      .boot_run          (boot_run),
      .csr_primary_we    (csr_primary_we),
      .csr_primary_wdata (csr_primary_wdata),
      .apb_primary_we    (apb_primary_we),
      .apb_primary_wdata (apb_primary_wdata),
      .dbg_halt_req      (dbg_halt_req),
      .dbg_resume        (dbg_resume),
      .dbg_pc_we         (dbg_pc_we),
      .dbg_pc_wdata      (dbg_pc_wdata),
      .halt_done         (halt_done),
      .wfi_sleep         (wfi_sleep),
      .irq_pending_any   (irq_pending_any),
      .irq_ready         (irq_ready),
      .ctx_pc            (ctx_pc),
      .thr_valid         (thr_valid),
      .thr_ctx           (thr_ctx),
      .thr_op            (thr_op),
      .thr_rs1           (thr_rs1),
      .thr_rs2           (thr_rs2),
      .thr_prio          (thr_prio),
      .priv              (priv),
      .thr_req           (thr_req),
      .ctx_drained       (ctx_drained),
      .thr_done          (thr_done),
      .thr_result        (thr_result),
      .div_cancel        (div_cancel),
      .ctx_state         (ctx_state),
      .ctx_fetch_en      (ctx_fetch_en),
      .ctx_issue_en      (ctx_issue_en),
      .primary_ctx       (primary_ctx),
      .primary_valid     (primary_valid),
      .sched_start_valid (sched_start_valid),
      .sched_start_pc    (sched_start_pc),
      .sched_start_thread(sched_start_thread),
      .sched_start_arg   (sched_start_arg),
      .sched_start_prio  (sched_start_prio),
      .sched_start_mmode (sched_start_mmode),
      .ctx_tid           (ctx_tid),
      .rq_count          (rq_count),
      .halt_req          (halt_req),
      .wake              (wake),
      .loc_sched         (loc_sched)
  );

  // reference model, written from the thread scheduler rules of the design description

  typedef struct {
    logic [31:0] pc;
    logic [31:0] arg;
    logic [3:0]  prio;
    logic [7:0]  tid;
    logic        mmode;
  } thread_t;

  thread_t queue[$];
  logic [2:0] state[NCtx];
  logic [7:0] tid[NCtx];
  logic [7:0] join_on[NCtx];
  logic [7:0] last_id;
  logic [1:0] primary;
  logic [1:0] turn;

  // registered outputs the model expects in the current cycle
  logic done_due[NCtx];
  logic [7:0] result_due[NCtx];
  logic cancel_due[NCtx];
  logic start_due[NCtx];
  logic thread_due[NCtx];
  thread_t start_of[NCtx];
  logic exit_start_due[NCtx];
  thread_t exit_thread[NCtx];
  logic pc_written[NCtx];
  logic [31:0] written_pc[NCtx];

  // operands of the thread operation each context has waiting at wb
  logic [4:0] op_of[NCtx];
  logic [31:0] rs1_of[NCtx];
  logic [31:0] rs2_of[NCtx];
  logic [3:0] prio_of[NCtx];

  // the pipeline side that the testbench plays
  logic waiting[NCtx];
  logic irq_hold[NCtx];
  logic irq_take[NCtx];
  int halt_delay[NCtx];
  int create_pct;
  int join_pct;
  int exit_pct;
  int op_pct;

  int cycle;
  int errors;
  int n_create_ctx;
  int n_create_queue;
  int n_create_fail;
  int n_join_now;
  int n_join_sleep;
  int n_join_exit;
  int n_join_irq;
  int n_join_halt;
  int n_exit_fill;
  int n_exit_free;
  int n_loc_sched;
  int n_full;
  int n_contend;
  int n_resume;
  int n_wfi_wake;
  int n_multi_wake;
  int n_pull_back;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  function automatic bit held(input logic [7:0] id);
    for (int c = 0; c < NCtx; c++) if (tid[c] == id) return 1'b1;
    foreach (queue[i]) if (queue[i].tid == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit queued(input logic [7:0] id);
    foreach (queue[i]) if (queue[i].tid == id) return 1'b1;
    return 1'b0;
  endfunction

  // the next value after the last one issued, wrapping from 255 to 1, that nothing holds
  function automatic logic [7:0] next_id();
    logic [7:0] id = last_id;
    for (int n = 0; n < 255; n++) begin
      id = (id == 8'd255) ? 8'd1 : id + 8'd1;
      if (!held(id)) return id;
    end
    return 8'd0;
  endfunction

  // highest priority first, the oldest among equals
  function automatic int head_index();
    int best = 0;
    for (int i = 1; i < queue.size(); i++) if (queue[i].prio > queue[best].prio) best = i;
    return best;
  endfunction

  function automatic bit any_free();
    for (int c = 0; c < NCtx; c++) if (state[c] == StFree) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit expect_loc(input int c);
    if (queue.size() == 0 || any_free() || state[c] != StJoin) return 1'b0;
    for (int o = 0; o < NCtx; o++) if (o != int'(primary) && state[o] == StRun) return 1'b0;
    return queued(join_on[c]);
  endfunction

  function automatic bit expect_wake(input int c);
    return ((state[c] == StWfi && irq_pending_any[c]) || (state[c] == StJoin && irq_ready[c]))
        && !halt_done[c];
  endfunction

  function automatic void model_reset();
    queue.delete();
    for (int c = 0; c < NCtx; c++) begin
      state[c] = (c == 0) ? (boot_run ? StRun : StHalt) : StFree;
      tid[c] = (c == 0) ? 8'd1 : 8'd0;
      join_on[c] = 8'd0;
      done_due[c] = 1'b0;
      result_due[c] = 8'd0;
      cancel_due[c] = 1'b0;
      start_due[c] = (c == 0) && boot_run;
      thread_due[c] = 1'b0;
      start_of[c] = '{pc: boot_addr, arg: 0, prio: 0, tid: 0, mmode: 1'b1};
      exit_start_due[c] = 1'b0;
      pc_written[c] = (c == 0) && !boot_run;
      written_pc[c] = boot_addr;
      waiting[c] = 1'b0;
      irq_hold[c] = 1'b0;
      irq_take[c] = 1'b0;
      halt_delay[c] = -1;
    end
    last_id = 8'd1;
    primary = 2'd0;
    turn = 2'd0;
  endfunction

  task automatic check_outputs();
    if (rq_count !== 5'(queue.size()))
      fail($sformatf("rq_count %0d, expected %0d", rq_count, queue.size()));
    if (primary_ctx !== primary) fail($sformatf("primary %0d, expected %0d", primary_ctx, primary));
    if (primary_valid !== (state[primary] == StRun)) fail("primary_valid");
    for (int c = 0; c < NCtx; c++) begin
      if (ctx_state[c*3+:3] !== state[c])
        fail($sformatf("ctx %0d state %0d, expected %0d", c, ctx_state[c*3+:3], state[c]));
      if (ctx_tid[c*8+:8] !== tid[c])
        fail($sformatf("ctx %0d tid %0d, expected %0d", c, ctx_tid[c*8+:8], tid[c]));
      if (ctx_fetch_en[c] !== (state[c] == StRun) || ctx_issue_en[c] !== (state[c] == StRun))
        fail($sformatf("ctx %0d enables", c));
      if (thr_done[c] !== done_due[c])
        fail($sformatf("ctx %0d done %b, expected %b", c, thr_done[c], done_due[c]));
      if (done_due[c] && op_of[c] == OpCreate && thr_result[c*8+:8] !== result_due[c])
        fail($sformatf(
             "ctx %0d create returned %0d, expected %0d", c, thr_result[c*8+:8], result_due[c]));
      if (div_cancel[c] !== cancel_due[c]) fail($sformatf("ctx %0d divide cancel", c));
      if (sched_start_valid[c] !== start_due[c])
        fail($sformatf("ctx %0d start %b, expected %b", c, sched_start_valid[c], start_due[c]));
      if (sched_start_thread[c] !== thread_due[c])
        fail($sformatf(
             "ctx %0d thread start %b, expected %b", c, sched_start_thread[c], thread_due[c]));
      if (start_due[c] && sched_start_pc[c*32+:32] !== start_of[c].pc)
        fail($sformatf(
             "ctx %0d start pc %08x, expected %08x", c, sched_start_pc[c*32+:32], start_of[c].pc));
      if (thread_due[c] && (sched_start_arg[c*32+:32] !== start_of[c].arg
          || sched_start_prio[c*4+:4] !== start_of[c].prio
          || sched_start_mmode[c] !== start_of[c].mmode))
        fail($sformatf(
             "ctx %0d start values arg %08x prio %0d m %b, expected %08x %0d %b",
             c,
             sched_start_arg[c*32+:32],
             sched_start_prio[c*4+:4],
             sched_start_mmode[c],
             start_of[c].arg,
             start_of[c].prio,
             start_of[c].mmode
             ));
      if (halt_req[c] !== (dbg_halt_req[c] && state[c] inside {StRun, StWfi, StJoin}))
        fail($sformatf("ctx %0d halt_req", c));
      if (wake[c] !== expect_wake(c)) fail($sformatf("ctx %0d wake %b", c, wake[c]));
      if (loc_sched[c] !== expect_loc(c))
        fail($sformatf("ctx %0d scheduler interrupt %b", c, loc_sched[c]));
      if (loc_sched[c]) n_loc_sched++;
    end
    if (queue.size() == Depth) n_full++;
  endtask

  task automatic model_edge();
    logic elig[NCtx];
    int served;
    int eligible_count;
    int create_at;
    logic sleeps;
    logic exit_fill;
    logic joiner_done[NCtx];
    logic wake_now[NCtx];
    logic [2:0] next_state[NCtx];
    logic new_done[NCtx];
    logic new_cancel[NCtx];
    logic [7:0] exit_tid;
    thread_t fill;

    check_outputs();

    // one thread operation per cycle, the primary first, then the others in turn
    eligible_count = 0;
    for (int c = 0; c < NCtx; c++) begin
      elig[c] = thr_req[c] && state[c] == StRun && !done_due[c]
          && (op_of[c] == OpJoin || ctx_drained[c]);
      if (elig[c]) eligible_count++;
      wake_now[c] = expect_wake(c);
      joiner_done[c] = 1'b0;
      new_done[c] = 1'b0;
      new_cancel[c] = 1'b0;
    end
    if (eligible_count > 1) n_contend++;
    served = -1;
    if (elig[primary]) begin
      served = int'(primary);
    end else begin
      for (int k = 0; k < NCtx; k++) begin
        if (served < 0 && elig[(int'(turn)+k)%NCtx]) served = (int'(turn) + k) % NCtx;
      end
      if (served >= 0) turn = 2'((served + 1) % NCtx);
    end

    // the scheduler step
    create_at = -1;
    sleeps = 1'b0;
    exit_fill = 1'b0;
    exit_tid = 8'd0;
    if (served >= 0) begin
      case (op_of[served])
        OpCreate: begin
          thread_t t;
          t.pc = {rs1_of[served][31:4], 4'h0};
          t.arg = rs2_of[served];
          t.prio = prio_of[served];
          t.mmode = priv[served*2+:2] == 2'b11;
          t.tid = next_id();
          for (int c = NCtx - 1; c >= 0; c--) if (state[c] == StFree) create_at = c;
          if (create_at >= 0) begin
            start_of[create_at] = t;
            n_create_ctx++;
          end else if (queue.size() < Depth) begin
            queue.push_back(t);
            n_create_queue++;
          end else begin
            t.tid = 8'd0;
            n_create_fail++;
          end
          if (t.tid != 8'd0) last_id = t.tid;
          result_due[served] = t.tid;
          new_done[served]   = 1'b1;
          if (create_at >= 0) tid[create_at] = t.tid;
        end
        OpJoin: begin
          logic [31:0] target = rs1_of[served];
          sleeps = target < 256 && target != 0 && target[7:0] != tid[served] && held(target[7:0]);
          if (sleeps) begin
            join_on[served] = target[7:0];
            n_join_sleep++;
          end else begin
            new_done[served] = 1'b1;
            n_join_now++;
          end
        end
        OpExit: begin
          int woken = 0;
          exit_tid = tid[served];
          for (int j = 0; j < NCtx; j++) begin
            if (state[j] == StJoin && join_on[j] == exit_tid && exit_tid != 0 && !halt_done[j]
                && !wake_now[j]) begin
              joiner_done[j] = 1'b1;
              new_done[j] = 1'b1;
              woken++;
              n_join_exit++;
            end
          end
          if (woken > 1) n_multi_wake++;
          exit_fill = queue.size() != 0;
          if (exit_tid != 8'd0) begin
            logic [7:0] prepared = next_id();
            tid[served] = 8'd0;
            if (next_id() == exit_tid && prepared != exit_tid) n_pull_back++;
          end
          if (exit_fill) begin
            int h = head_index();
            fill = queue[h];
            queue.delete(h);
            tid[served] = fill.tid;
            n_exit_fill++;
          end else begin
            tid[served] = 8'd0;
            n_exit_free++;
          end
          new_done[served]   = 1'b1;
          new_cancel[served] = 1'b1;
        end
        default: fail($sformatf("ctx %0d served with operation %0d", served, op_of[served]));
      endcase
    end

    // state changes
    for (int c = 0; c < NCtx; c++) begin
      logic resumed;
      next_state[c] = state[c];
      resumed = 1'b0;
      case (state[c])
        StRun: begin
          if (halt_done[c]) next_state[c] = StHalt;
          else if (wfi_sleep[c]) next_state[c] = StWfi;
          else if (served == c && op_of[c] == OpExit) next_state[c] = exit_fill ? StRun : StFree;
          else if (served == c && sleeps) next_state[c] = StJoin;
        end
        StJoin: begin
          if (halt_done[c]) begin
            next_state[c] = StHalt;
            n_join_halt++;
          end else if (wake_now[c]) begin
            next_state[c] = StRun;
            n_join_irq++;
          end else if (joiner_done[c]) begin
            next_state[c] = StRun;
          end
        end
        StWfi: begin
          if (halt_done[c]) next_state[c] = StHalt;
          else if (irq_pending_any[c]) begin
            next_state[c] = StRun;
            n_wfi_wake++;
          end
        end
        StHalt: begin
          if (dbg_resume[c]) begin
            next_state[c] = StRun;
            resumed = 1'b1;
            n_resume++;
          end
        end
        StFree: begin
          if (create_at == c) next_state[c] = StRun;
          else if (dbg_halt_req[c]) next_state[c] = StHalt;
        end
        default: fail($sformatf("ctx %0d in state %0d", c, state[c]));
      endcase

      // starts of this edge: a resume, a created thread, or the thread an exit took last cycle
      start_due[c]  = resumed || create_at == c || exit_start_due[c];
      thread_due[c] = create_at == c || exit_start_due[c];
      if (resumed) begin
        start_of[c].pc = pc_written[c] ? written_pc[c] : ctx_pc[c*32+:32];
        pc_written[c]  = 1'b0;
      end else if (state[c] == StHalt && dbg_pc_we[c]) begin
        pc_written[c] = 1'b1;
        written_pc[c] = dbg_pc_wdata;
      end
      if (exit_start_due[c]) start_of[c] = exit_thread[c];
      exit_start_due[c] = served == c && exit_fill;
      if (served == c && exit_fill) exit_thread[c] = fill;
      done_due[c]   = new_done[c];
      cancel_due[c] = new_cancel[c];
    end
    for (int c = 0; c < NCtx; c++) state[c] = next_state[c];

    // the csr write wins a clash with apb
    if (csr_primary_we) primary = csr_primary_wdata;
    else if (apb_primary_we) primary = apb_primary_wdata;

    // pipeline side: a committed, killed or halted operation leaves wb, a new one arrives
    for (int c = 0; c < NCtx; c++) begin
      if (thr_done[c] || halt_done[c] || irq_take[c] || (wake[c] && ctx_state[c*3+:3] == StJoin))
        waiting[c] = 1'b0;
    end
    if (thr_valid) begin
      waiting[thr_ctx] = 1'b1;
      op_of[thr_ctx]   = thr_op;
      rs1_of[thr_ctx]  = thr_rs1;
      rs2_of[thr_ctx]  = thr_rs2;
      prio_of[thr_ctx] = thr_prio;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_edge();
  end

  // stimulus

  task automatic idle_inputs();
    csr_primary_we = 1'b0;
    csr_primary_wdata = '0;
    apb_primary_we = 1'b0;
    apb_primary_wdata = '0;
    dbg_resume = '0;
    dbg_pc_we = '0;
    dbg_pc_wdata = '0;
    halt_done = '0;
    wfi_sleep = '0;
    thr_valid = 1'b0;
    thr_ctx = '0;
    thr_op = '0;
    thr_rs1 = '0;
    thr_rs2 = '0;
    thr_prio = '0;
    thr_req = '0;
    for (int c = 0; c < NCtx; c++) irq_take[c] = 1'b0;
  endtask

  task automatic do_reset(input logic run, input logic [31:0] addr);
    idle_inputs();
    dbg_halt_req = '0;
    irq_pending_any = '0;
    irq_ready = '0;
    ctx_drained = '1;
    priv = '1;
    boot_run = run;
    boot_addr = addr;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // a join target: queued, running elsewhere, own, zero, stale or out of range
  function automatic logic [31:0] pick_target(input int c);
    int choice = $urandom_range(0, 99);
    if (choice < 35 && queue.size() != 0) return 32'(queue[$urandom_range(0, queue.size()-1)].tid);
    if (choice < 70) return 32'(tid[$urandom_range(0, NCtx-1)]);
    if (choice < 78) return 32'(tid[c]);
    if (choice < 84) return 32'd0;
    if (choice < 94) return 32'($urandom_range(1, 255));
    return $urandom() | 32'h100;
  endfunction

  task automatic drive_cycle();
    int candidates[$];

    // the pipeline side of each context
    for (int c = 0; c < NCtx; c++) begin
      logic busy_start = start_due[c] || exit_start_due[c];
      if (state[c] == StRun && !irq_hold[c] && $urandom_range(0, 99) < 2) irq_hold[c] = 1'b1;
      else if (irq_hold[c] && $urandom_range(0, 99) < 25) irq_hold[c] = 1'b0;
      if (state[c] != StRun) irq_hold[c] = 1'b0;

      // a halt or an interrupt held for the boundary withdraws the request
      thr_req[c] = waiting[c] && !irq_hold[c] && !halt_req[c];
      if (irq_hold[c] && waiting[c] && !thr_done[c] && !busy_start && $urandom_range(0, 99) < 20)
        irq_take[c] = 1'b1;

      if (halt_req[c] && !thr_done[c] && !busy_start) begin
        if (halt_delay[c] < 0) halt_delay[c] = $urandom_range(0, 6);
        if (halt_delay[c] == 0) begin
          halt_done[c]  = 1'b1;
          halt_delay[c] = -1;
        end else begin
          halt_delay[c]--;
        end
      end else if (!halt_req[c]) begin
        halt_delay[c] = -1;
      end

      if (state[c] == StRun && !waiting[c] && !thr_done[c] && !busy_start && !halt_req[c]
          && !halt_done[c]) begin
        if ($urandom_range(0, 999) < 4) wfi_sleep[c] = 1'b1;
        else candidates.push_back(c);
      end
      ctx_pc[c*32+:32] = $urandom() & ~32'hF;
      if ($urandom_range(0, 99) < 2) priv[c*2+:2] = ($urandom_range(0, 1) != 0) ? 2'b11 : 2'b00;
      ctx_drained[c] = $urandom_range(0, 99) < 70;
      irq_pending_any[c] = $urandom_range(0, 99) < 4;
      irq_ready[c] = loc_sched[c] ? ($urandom_range(0, 99) < 30) : ($urandom_range(0, 999) < 8);
    end

    // at most one thread operation reaches wb per cycle
    if (candidates.size() != 0 && $urandom_range(0, 99) < op_pct) begin
      int c = candidates[$urandom_range(0, candidates.size()-1)];
      int pick = $urandom_range(0, create_pct + join_pct + exit_pct - 1);
      thr_valid = 1'b1;
      thr_ctx   = 2'(c);
      thr_rs2   = $urandom();
      thr_prio  = ($urandom_range(0, 1) != 0) ? 4'($urandom_range(0, 3)) : 4'($urandom());
      if (pick < create_pct) begin
        thr_op  = OpCreate;
        thr_rs1 = $urandom() & ~32'hF;
      end else if (pick < create_pct + join_pct) begin
        thr_op  = OpJoin;
        thr_rs1 = pick_target(c);
      end else begin
        thr_op  = OpExit;
        thr_rs1 = 32'd0;
      end
    end
  endtask

  // without new halts the halted contexts are still resumed
  task automatic drive_debug(input bit halts);
    for (int c = 0; c < NCtx; c++) begin
      if (state[c] == StHalt) dbg_halt_req[c] = 1'b0;
      if (halts && $urandom_range(0, 999) < 3) dbg_halt_req[c] = 1'b1;
      if (state[c] == StHalt) begin
        if ($urandom_range(0, 99) < 8) dbg_pc_we[c] = 1'b1;
        else if ($urandom_range(0, 99) < 12) dbg_resume[c] = 1'b1;
      end
    end
    dbg_pc_wdata = $urandom() & ~32'hF;
    if ($urandom_range(0, 999) < 5) begin
      csr_primary_we = 1'b1;
      csr_primary_wdata = 2'($urandom());
    end
    if ($urandom_range(0, 999) < 5) begin
      apb_primary_we = 1'b1;
      apb_primary_wdata = 2'($urandom());
    end
  endtask

  task automatic run_phase(input int cycles, input int ops, input int creates, input int joins,
                           input int exits, input bit debug);
    op_pct = ops;
    create_pct = creates;
    join_pct = joins;
    exit_pct = exits;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #1;
      idle_inputs();
      drive_debug(debug);
      drive_cycle();
    end
  endtask

  // one operation from context c, served with the store buffer drained
  task automatic directed_op(input int c, input logic [4:0] op, input logic [31:0] rs1);
    int guard = 0;
    @(posedge clk);
    #1;
    idle_inputs();
    ctx_drained = '1;
    thr_valid = 1'b1;
    thr_ctx = 2'(c);
    thr_op = op;
    thr_rs1 = rs1;
    thr_rs2 = 32'h1000 + rs1;
    thr_prio = 4'd1;
    do begin
      @(posedge clk);
      #1;
      idle_inputs();
      for (int k = 0; k < NCtx; k++) thr_req[k] = waiting[k];
      guard++;
      if (guard > 20) $fatal(1, "directed operation of ctx %0d not served", c);
    end while (!thr_done[c]);
    repeat (2) begin
      @(posedge clk);
      #1;
      idle_inputs();
    end
  endtask

  // identifiers wrap past two long-lived threads, and one exit pulls the next identifier back
  task automatic directed_wrap();
    do_reset(1'b1, 32'h0000_0200);
    directed_op(0, OpCreate, 32'h0000_1000);
    directed_op(0, OpCreate, 32'h0000_2000);
    directed_op(0, OpCreate, 32'h0000_3000);
    for (int n = 0; n < 252; n++) begin
      directed_op(1, OpExit, 32'd0);
      directed_op(0, OpCreate, 32'h0000_4000 + 32'(n * 16));
    end
    if (tid[1] != 8'd2 || tid[2] != 8'd3 || tid[3] != 8'd4)
      fail($sformatf("wrap ended with identifiers %0d %0d %0d", tid[1], tid[2], tid[3]));
    directed_op(2, OpExit, 32'd0);
    directed_op(0, OpCreate, 32'h0000_5000);
    if (tid[2] != 8'd3) fail($sformatf("freed identifier 3 not reissued, got %0d", tid[2]));
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    dbg_halt_req = '0;
    irq_pending_any = '0;
    irq_ready = '0;
    ctx_pc = '0;
    ctx_drained = '1;
    priv = '1;
    boot_run = 1'b1;
    boot_addr = 32'h0;

    directed_wrap();

    // balanced traffic, then creates that fill the queue, then joins on queued threads
    for (int run = 0; run < 4; run++) begin
      do_reset(1'(run != 3), 32'h0000_0100 * run);
      if (run == 3) begin
        dbg_resume[0] = 1'b1;
        @(posedge clk);
        #1;
        dbg_resume[0] = 1'b0;
      end
      run_phase(PhaseCycles, 30, 25, 35, 40, run >= 2);
      run_phase(PhaseCycles / 2, 40, 80, 15, 5, run >= 2);
      run_phase(PhaseCycles, 30, 20, 40, 40, run >= 2);
      run_phase(PhaseCycles / 2, 30, 30, 60, 10, run >= 2);
      run_phase(PhaseCycles / 2, 60, 40, 30, 30, 1'b0);
    end

    // a full queue and exits while every other context sleeps in a join
    do_reset(1'b1, 32'h0000_0400);
    run_phase(PhaseCycles, 50, 90, 8, 2, 1'b0);
    run_phase(PhaseCycles, 50, 20, 70, 10, 1'b0);
    run_phase(PhaseCycles, 20, 30, 30, 40, 1'b1);

    $display(
        "sched: creates %0d started, %0d queued, %0d failed; joins %0d at once, %0d slept, %0d woken by exit, %0d by interrupt, %0d halted; exits %0d refilled, %0d freed",
        n_create_ctx, n_create_queue, n_create_fail, n_join_now, n_join_sleep, n_join_exit,
        n_join_irq, n_join_halt, n_exit_fill, n_exit_free);
    $display(
        "sched: %0d cycles with a full queue, %0d with the scheduler interrupt, %0d contended, %0d exits waking several joiners, %0d identifiers pulled back, %0d resumes, %0d wfi wakes",
        n_full, n_loc_sched, n_contend, n_multi_wake, n_pull_back, n_resume, n_wfi_wake);
    if (n_create_ctx < 100 || n_create_queue < 100 || n_create_fail < 20 || n_join_now < 100
        || n_join_sleep < 100 || n_join_exit < 50 || n_join_irq < 20 || n_join_halt < 5
        || n_exit_fill < 50 || n_exit_free < 50 || n_full < 200 || n_loc_sched < 20
        || n_contend < 100 || n_multi_wake < 3 || n_pull_back < 1 || n_resume < 20 || n_wfi_wake < 20)
      fail("random traffic too thin");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog");
  end

endmodule
