`include "dkd_defs.vh"

// the scheduler with two contexts, a ready queue of four entries and five-bit
// identifiers (dkd_sched_small.vh)
module dkd_sched_prove (
    input wire                            clk,
    input wire                            rst_n,
    input wire [           `DKD_XLEN-1:0] boot_addr,
    input wire                            boot_run,
    input wire                            csr_primary_we,
    input wire [          `DKD_CTX_W-1:0] csr_primary_wdata,
    input wire                            apb_primary_we,
    input wire [          `DKD_CTX_W-1:0] apb_primary_wdata,
    input wire [           `DKD_NCTX-1:0] dbg_halt_req,
    input wire [           `DKD_NCTX-1:0] dbg_resume,
    input wire [           `DKD_NCTX-1:0] dbg_pc_we,
    input wire [           `DKD_XLEN-1:0] dbg_pc_wdata,
    input wire [           `DKD_NCTX-1:0] halt_done,
    input wire [           `DKD_NCTX-1:0] wfi_sleep,
    input wire [           `DKD_NCTX-1:0] irq_pending_any,
    input wire [           `DKD_NCTX-1:0] irq_ready,
    input wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input wire                            thr_valid,
    input wire [          `DKD_CTX_W-1:0] thr_ctx,
    input wire [           `DKD_OP_W-1:0] thr_op,
    input wire [           `DKD_XLEN-1:0] thr_rs1,
    input wire [           `DKD_XLEN-1:0] thr_rs2,
    input wire [         `DKD_PRIO_W-1:0] thr_prio,
    input wire [         `DKD_NCTX*2-1:0] priv,
    input wire [           `DKD_NCTX-1:0] thr_req,
    input wire [           `DKD_NCTX-1:0] ctx_drained
);

  localparam integer NCtx = `DKD_NCTX;
  localparam integer TidW = `DKD_TID_W;
  localparam integer StW = `DKD_CST_W;
  localparam integer Depth = `DKD_RQ_DEPTH;
  localparam integer Holders = NCtx + Depth;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // the watched identifier, any nonzero value, fixed for the whole trace
  (* anyconst *) reg [TidW-1:0] watch_tid;
  always @(*) assume (watch_tid != {TidW{1'b0}});

  wire [NCtx-1:0] thr_done;
  wire [NCtx*TidW-1:0] thr_result;
  wire [NCtx-1:0] div_cancel;
  wire [NCtx*StW-1:0] ctx_state;
  wire [NCtx-1:0] ctx_fetch_en;
  wire [NCtx-1:0] ctx_issue_en;
  wire [`DKD_CTX_W-1:0] primary_ctx;
  wire primary_valid;
  wire [NCtx-1:0] sched_start_valid;
  wire [NCtx*`DKD_XLEN-1:0] sched_start_pc;
  wire [NCtx-1:0] sched_start_thread;
  wire [NCtx*`DKD_XLEN-1:0] sched_start_arg;
  wire [NCtx*`DKD_PRIO_W-1:0] sched_start_prio;
  wire [NCtx-1:0] sched_start_mmode;
  wire [NCtx*TidW-1:0] ctx_tid;
  wire [`DKD_RQ_CNT_W-1:0] rq_count;
  wire [NCtx-1:0] halt_req;
  wire [NCtx-1:0] wake;
  wire [NCtx-1:0] loc_sched;

  dkd_sched u_sched (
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

  // identifiers of the queued threads, connected by the script to the wires
  // rq_valid and rq_tid of the scheduler after flattening
  wire [Depth-1:0] rq_valid;
  wire [Depth*TidW-1:0] rq_tid;

  // every identifier held, contexts first
  reg [Holders-1:0] held_valid;
  reg [Holders*TidW-1:0] held_tid;
  integer h;

  always @(*) begin
    for (h = 0; h < NCtx; h = h + 1) begin
      held_valid[h] = ctx_tid[h*TidW+:TidW] != {TidW{1'b0}};
      held_tid[h*TidW+:TidW] = ctx_tid[h*TidW+:TidW];
    end
    for (h = 0; h < Depth; h = h + 1) begin
      held_valid[NCtx+h] = rq_valid[h];
      held_tid[(NCtx+h)*TidW+:TidW] = rq_tid[h*TidW+:TidW];
    end
  end

  function automatic is_held(input [TidW-1:0] id, input [Holders-1:0] valid,
                             input [Holders*TidW-1:0] ids);
    integer e;
    begin
      is_held = 1'b0;
      for (e = 0; e < Holders; e = e + 1) begin
        if (valid[e] && ids[e*TidW+:TidW] == id) is_held = 1'b1;
      end
    end
  endfunction

  // the thread operation at WB of each context, as the pipeline hands it over
  reg [NCtx-1:0] open_reg;
  reg [`DKD_OP_W-1:0] op_reg[0:NCtx-1];
  reg [`DKD_XLEN-1:0] rs1_reg[0:NCtx-1];
  integer c;
  integer k;
  integer m;
  integer w;
  integer j;
  integer v;

  always @(posedge clk) begin
    for (k = 0; k < NCtx; k = k + 1) begin
      if (!rst_n) begin
        open_reg[k] <= 1'b0;
      end else if (thr_valid && thr_ctx == k) begin
        open_reg[k] <= 1'b1;
        op_reg[k]   <= thr_op;
        rs1_reg[k]  <= thr_rs1;
      end else if (thr_done[k]) begin
        open_reg[k] <= 1'b0;
      end
    end
  end

  function automatic [StW-1:0] state_of(input integer n);
    state_of = ctx_state[n*StW+:StW];
  endfunction

  always @(*) begin
    c = 0;
    if (!init_reg && rst_n) begin
      // only the three thread operations reach the scheduler
      assume (thr_op == `DKD_THR_CREATE || thr_op == `DKD_THR_JOIN || thr_op == `DKD_THR_EXIT);
      // a thread operation reaches WB in a running context, and its request
      // rises from the next cycle
      if (thr_valid) assume (state_of(thr_ctx) == `DKD_CST_RUN && !thr_req[thr_ctx]);
      for (c = 0; c < NCtx; c = c + 1) begin
        // a request stands for the operation at WB until it is answered
        if (thr_req[c]) assume (open_reg[c] && !thr_done[c]);
        // a halt or WFI waits for the packet boundary with the request
        // withdrawn, and that boundary is not taken in the answer cycle
        if (halt_done[c] || wfi_sleep[c]) assume (!thr_req[c] && !thr_done[c]);
        // only a running context sleeps in WFI
        if (wfi_sleep[c]) assume (state_of(c) == `DKD_CST_RUN);
      end
    end
  end

  // history of the last cycle
  reg [NCtx*TidW-1:0] tid_prev;
  reg [NCtx*StW-1:0] state_prev;
  reg [NCtx-1:0] halt_prev;
  reg [NCtx-1:0] wake_prev;
  reg [NCtx-1:0] done_prev;
  reg first_reg;

  always @(posedge clk) begin
    first_reg  <= !rst_n;
    tid_prev   <= ctx_tid;
    state_prev <= ctx_state;
    halt_prev  <= halt_done;
    wake_prev  <= wake;
    done_prev  <= thr_done;
  end

  // answers of this cycle: threads made and threads that exited
  reg [NCtx-1:0] made;
  reg [NCtx-1:0] exited;
  always @(*) begin
    for (m = 0; m < NCtx; m = m + 1) begin
      made[m] = thr_done[m] && op_reg[m] == `DKD_THR_CREATE &&
          thr_result[m*TidW+:TidW] != {TidW{1'b0}};
      exited[m] = thr_done[m] && op_reg[m] == `DKD_THR_EXIT;
    end
  end

  // identifiers are distinct over contexts and queued threads
  reg twice;
  integer a;
  integer b;
  always @(*) begin
    twice = 1'b0;
    for (a = 0; a < Holders; a = a + 1) begin
      for (b = a + 1; b < Holders; b = b + 1) begin
        if (held_valid[a] && held_valid[b] && held_tid[a*TidW+:TidW] == held_tid[b*TidW+:TidW]) begin
          twice = 1'b1;
        end
      end
    end
  end

  // one watched identifier is live from its create to its exit, and is held
  // exactly while it is live
  reg live_reg;
  reg made_watch;
  reg exited_watch;
  always @(*) begin
    made_watch   = 1'b0;
    exited_watch = 1'b0;
    for (w = 0; w < NCtx; w = w + 1) begin
      if (made[w] && thr_result[w*TidW+:TidW] == watch_tid) made_watch = 1'b1;
      if (exited[w] && tid_prev[w*TidW+:TidW] == watch_tid) exited_watch = 1'b1;
    end
  end

  wire live_now = (live_reg || made_watch) && !exited_watch;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= watch_tid == `DKD_TID_BOOT;
    end else begin
      live_reg <= live_now;
    end
  end

  // a joiner sleeps on a held target and is answered exactly in the cycle that
  // its target's exit is answered, unless a halt or a wake took it first
  reg join_lost;
  reg join_missed;
  reg join_spurious;
  reg exit_of_target;
  integer e;
  always @(*) begin
    join_lost = 1'b0;
    join_missed = 1'b0;
    join_spurious = 1'b0;
    for (j = 0; j < NCtx; j = j + 1) begin
      exit_of_target = 1'b0;
      for (e = 0; e < NCtx; e = e + 1) begin
        if (exited[e] && tid_prev[e*TidW+:TidW] == rs1_reg[j][TidW-1:0]) exit_of_target = 1'b1;
      end
      if (state_of(j) == `DKD_CST_JOIN &&
          !is_held(rs1_reg[j][TidW-1:0], held_valid, held_tid)) begin
        join_lost = 1'b1;
      end
      if (!first_reg && state_prev[j*StW+:StW] == `DKD_CST_JOIN && !halt_prev[j] && !wake_prev[j]) begin
        if (exit_of_target && !thr_done[j]) join_missed = 1'b1;
        if (!exit_of_target && thr_done[j]) join_spurious = 1'b1;
      end
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (!twice);
      assert (live_now == is_held(watch_tid, held_valid, held_tid));
      assert (!(made_watch && live_reg));
      assert (!join_lost);
      assert (!join_missed && !join_spurious);
      if (!first_reg) assert ((thr_done & done_prev) == {NCtx{1'b0}});
    end
  end

`ifdef DKD_SCHED_COVER
  // a joiner answered by an exit that starts a queued thread, and a create
  // refused by a full queue
  reg [NCtx-1:0] joiner_woken;
  reg refused;
  reg refilled;
  always @(*) begin
    refused  = 1'b0;
    refilled = 1'b0;
    for (v = 0; v < NCtx; v = v + 1) begin
      if (exited[v] && ctx_tid[v*TidW+:TidW] != {TidW{1'b0}}) refilled = 1'b1;
      joiner_woken[v] = !first_reg && thr_done[v] && state_prev[v*StW+:StW] == `DKD_CST_JOIN;
      if (thr_done[v] && op_reg[v] == `DKD_THR_CREATE && thr_result[v*TidW+:TidW] == {TidW{1'b0}}) begin
        refused = 1'b1;
      end
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      cover (joiner_woken != {NCtx{1'b0}} && refilled);
      cover (refused);
    end
  end
`endif

endmodule
