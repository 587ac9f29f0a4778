`include "dkd_defs.vh"

module dkd_trap_ctx #(
    parameter integer CTX_ID = 0
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`DKD_XLEN-1:0] reset_pc,

    // issue bundle in mg
    input wire [           `DKD_NSLOT-1:0] is_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input wire [           `DKD_NSLOT-1:0] is_first,
    input wire [           `DKD_NSLOT-1:0] is_last,
    input wire                             is_div_valid,
    input wire [                      4:0] is_div_rd,

    // wb stage
    input wire [           `DKD_NSLOT-1:0] wb_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input wire [         `DKD_NSLOT*2-1:0] wb_pos,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    input wire [           `DKD_NSLOT-1:0] wb_last,
    input wire [         `DKD_NSLOT*3-1:0] wb_npos,
    input wire [         `DKD_NSLOT*5-1:0] wb_rd,
    input wire [           `DKD_NSLOT-1:0] wb_rd_we,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_data,
    input wire                             wb_acc_we,
    input wire [    $clog2(`DKD_NACC)-1:0] wb_acc,
    input wire [           `DKD_ACC_W-1:0] wb_acc_data,
    input wire                             wb_exc,
    input wire [         `DKD_CAUSE_W-1:0] wb_cause,
    input wire [            `DKD_XLEN-1:0] wb_tval,
    input wire                             wb_wait,
    input wire [                      4:0] wb_wait_rd,
    input wire                             wb_wait_we,
    input wire [            `DKD_XLEN-1:0] wb_next_pc,
    input wire                             wb_mret,
    input wire                             wb_wfi,
    input wire                             wb_fencei,
    input wire                             wb_csr_we,
    input wire [                     11:0] wb_csr_addr,
    input wire [            `DKD_XLEN-1:0] wb_csr_wdata,
    input wire                             wb_thr,

    // branch resolved in ex1
    input wire                  br_valid,
    input wire [`DKD_CTX_W-1:0] br_ctx,
    input wire [`DKD_SEQ_W-1:0] br_seq,
    input wire                  br_mispredict,
    input wire [ `DKD_XLEN-1:0] br_next_pc,

    // lsu completion and commit
    input  wire                    ls_wb_done,
    input  wire [   `DKD_XLEN-1:0] ls_wb_rdata,
    input  wire                    ls_wb_fault,
    input  wire [`DKD_CAUSE_W-1:0] ls_wb_cause,
    input  wire [   `DKD_XLEN-1:0] ls_wb_tval,
    input  wire                    ls_wb_irrevocable,
    output wire                    ls_wb_go,
    input  wire                    ls_wb_retry,
    output wire                    cm_valid,
    output wire [  `DKD_SEQ_W-1:0] cm_seq,

    // divide result
    input  wire                 res_valid,
    input  wire [`DKD_XLEN-1:0] res_data,
    input  wire [          4:0] res_rd,
    output wire                 res_ack,

    // interrupts
    input  wire                   irq_req,
    input  wire [            6:0] irq_code,
    input  wire [`DKD_PRIO_W-1:0] irq_prio,
    input  wire                   loc_buserr,
    input  wire                   loc_sched,
    output wire                   irq_ack,
    output wire                   irq_hold,

    // scheduler
    input  wire [`DKD_CST_W-1:0] ctx_state,
    input  wire                  halt_req,
    input  wire                  wake,
    input  wire                  sched_start_valid,
    input  wire [ `DKD_XLEN-1:0] sched_start_pc,
    input  wire                  sched_start_thread,
    input  wire [ `DKD_XLEN-1:0] sched_start_arg,
    input  wire                  thr_done,
    input  wire [`DKD_TID_W-1:0] thr_result,
    input  wire                  div_cancel,
    output wire                  thr_req,
    output wire                  irq_ready,
    output wire                  halt_done,
    output wire                  wfi_sleep,
    output wire [ `DKD_XLEN-1:0] ctx_pc,

    // csr state of this context
    /* verilator lint_off UNUSEDSIGNAL */
    // mepc and mtvec low bits read as zero, and only three mie bits are defined
    input wire [  `DKD_XLEN-1:0] mepc,
    input wire [  `DKD_XLEN-1:0] mtvec,
    input wire [  `DKD_XLEN-1:0] mie,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   mstatus_mie,
    input wire [            1:0] priv,
    input wire [`DKD_PRIO_W-1:0] ctx_level,
    input wire                   csr_pend,

    // debug
    input  wire                  stage_busy,
    input  wire                  head_valid,
    input  wire                  head_bp,
    input  wire                  dbg_step,
    input  wire                  dbg_cfg_ebreak,
    input  wire                  dbg_cfg_stepie,
    output wire                  halt_event,
    output wire [           2:0] halt_code,
    output wire                  ctx_quiet,
    output wire                  trig_skip,
    output wire [`DKD_SEQ_W-1:0] trig_skip_seq,

    // requests to the shared csr ports
    output wire                    trap_req_new,
    output wire [`DKD_CAUSE_W-1:0] trap_req_cause,
    output wire [   `DKD_XLEN-1:0] trap_req_epc,
    output wire [   `DKD_XLEN-1:0] trap_req_tval,
    output wire [ `DKD_PRIO_W-1:0] trap_req_level,
    output wire                    csrw_req_new,
    output wire [            11:0] csrw_req_addr,
    output wire [   `DKD_XLEN-1:0] csrw_req_data,
    output wire                    mret_req_new,

    // register and accumulator writes
    output wire [          `DKD_NSLOT-1:0] bank_we,
    output wire [        `DKD_NSLOT*5-1:0] bank_waddr,
    output wire [`DKD_NSLOT*`DKD_XLEN-1:0] bank_wdata,
    output wire                            acc_we,
    output wire [   $clog2(`DKD_NACC)-1:0] acc_waddr,
    output wire [          `DKD_ACC_W-1:0] acc_wdata,

    // hold registers
    output wire [          `DKD_NSLOT-1:0] hold_valid,
    output wire [        `DKD_NSLOT*5-1:0] hold_rd,
    output wire [          `DKD_SEQ_W-1:0] hold_seq,
    output wire [`DKD_NSLOT*`DKD_XLEN-1:0] hold_data,
    output wire                            hold_acc_valid,
    output wire [   $clog2(`DKD_NACC)-1:0] hold_acc,
    output wire [          `DKD_ACC_W-1:0] hold_acc_data,

    // flush and redirect
    output wire                  fl_kill_all,
    output wire                  fl_kill_young,
    output wire [`DKD_SEQ_W-1:0] fl_seq,
    output wire                  fe_redirect_valid,
    output wire [ `DKD_XLEN-1:0] fe_redirect_pc,
    output wire                  wb_kill_all,
    output wire                  wb_kill_young,
    output wire [`DKD_SEQ_W-1:0] wb_kill_seq,

    // busy
    output wire [31:0] wb_busy,
    output wire        trap_busy,

    // counters
    output wire       cnt_retire_pkt,
    output wire [2:0] cnt_retire_ops,

    // retire probe
    output wire                            rt_valid,
    output wire [           `DKD_XLEN-1:0] rt_pc,
    output wire [           `DKD_XLEN-1:0] rt_next_pc,
    output wire                            rt_trap,
    output wire [        `DKD_CAUSE_W-1:0] rt_cause,
    output wire [           `DKD_XLEN-1:0] rt_tval,
    output wire [          `DKD_NSLOT-1:0] rt_we,
    output wire [        `DKD_NSLOT*5-1:0] rt_rd,
    output wire [`DKD_NSLOT*`DKD_XLEN-1:0] rt_wdata,
    output wire                            rt_acc_we,
    output wire [   $clog2(`DKD_NACC)-1:0] rt_acc,
    output wire [          `DKD_ACC_W-1:0] rt_acc_data,
    output wire                            rt_irq,
    output wire                            rt_div_we,
    output wire [                     4:0] rt_div_rd,
    output wire [           `DKD_XLEN-1:0] rt_div_data,

    // fence.i or iinvalall committed
    output wire fencei_commit
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer RegW = 5;
  localparam integer NposW = 3;
  localparam integer CodeW = 7;
  localparam integer NReg = 32;
  localparam integer CsrNumW = 12;
  localparam integer AlignW = $clog2(`DKD_PKT_BYTES);
  localparam integer DivPort = 2;
  localparam [CtxW-1:0] CtxId = CTX_ID[CtxW-1:0];
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [CodeW-1:0] CodeSched = `DKD_IRQ_CODE_SCHED;
  localparam [CodeW-1:0] CodeBuserr = `DKD_IRQ_CODE_BUSERR;
  localparam integer ArgPort = 0;
  localparam [RegW-1:0] RegA0 = 5'd10;

  `include "dkd_seq.vh"

  reg [XLen-1:0] ctx_pc_reg;
  reg stopped_reg;
  reg take_reg;
  reg split_open_reg;
  reg [SeqW-1:0] split_seq_reg;
  reg div_valid_reg;
  reg div_committed_reg;
  reg [RegW-1:0] div_rd_reg;
  reg [SeqW-1:0] div_seq_reg;
  reg step_reg;
  reg step_issued_reg;
  reg step_done_reg;
  reg bp_skip_reg;
  reg trig_skip_reg;
  reg [SeqW-1:0] trig_skip_seq_reg;
  reg wake_reg;
  reg loc_sched_reg;

  // The wake and the scheduler interrupt are taken a cycle after the scheduler raises them,
  // to keep the ready queue out of the flush. The scheduler is already in RUN by then.
  always @(posedge clk) begin
    if (!rst_n) begin
      wake_reg <= 1'b0;
      loc_sched_reg <= 1'b0;
    end else begin
      wake_reg <= wake;
      loc_sched_reg <= loc_sched;
    end
  end


  // wb packet, hold registers and the packet to commit
  wire [SeqW-1:0] pkt_seq;
  wire [XLen-1:0] pkt_pc;
  wire exc_wb;
  wire exc_wait;
  wire wait_new;
  wire thr_fin;
  wire complete;
  wire [SeqW-1:0] cm_pkt_seq;
  wire [XLen-1:0] cm_pkt_pc;
  wire [NposW-1:0] cm_pkt_npos;
  wire eff_mret;
  wire eff_wfi;
  wire eff_fencei;
  wire eff_csr_we;
  wire [CsrNumW-1:0] eff_csr_addr;
  wire [XLen-1:0] eff_csr_wdata;
  wire eff_refetch;
  wire [XLen-1:0] eff_next_pc;
  wire [NSlot-1:0] commit_we;
  wire [NSlot*RegW-1:0] port_rd;
  wire [NSlot*XLen-1:0] port_data;
  wire cm_acc_we;
  wire [AccIdxW-1:0] cm_acc;
  wire [AccW-1:0] cm_acc_data;
  wire pkt_held;
  wire load_wait;
  wire [RegW-1:0] load_wait_rd;
  wire load_wait_we;
  wire thr_wait;
  wire kill_ctx;
  wire ev_commit;

  dkd_trap_commit #(
      .CTX_ID(CTX_ID)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .wb_valid(wb_valid),
      .wb_ctx(wb_ctx),
      .wb_pos(wb_pos),
      .wb_seq(wb_seq),
      .wb_pc(wb_pc),
      .wb_last(wb_last),
      .wb_npos(wb_npos),
      .wb_rd(wb_rd),
      .wb_rd_we(wb_rd_we),
      .wb_data(wb_data),
      .wb_acc_we(wb_acc_we),
      .wb_acc(wb_acc),
      .wb_acc_data(wb_acc_data),
      .wb_exc(wb_exc),
      .wb_wait(wb_wait),
      .wb_wait_rd(wb_wait_rd),
      .wb_wait_we(wb_wait_we),
      .wb_next_pc(wb_next_pc),
      .wb_mret(wb_mret),
      .wb_wfi(wb_wfi),
      .wb_fencei(wb_fencei),
      .wb_csr_we(wb_csr_we),
      .wb_csr_addr(wb_csr_addr),
      .wb_csr_wdata(wb_csr_wdata),
      .wb_thr(wb_thr),
      .ls_wb_done(ls_wb_done),
      .ls_wb_rdata(ls_wb_rdata),
      .ls_wb_fault(ls_wb_fault),
      .ls_wb_retry(ls_wb_retry),
      .thr_done(thr_done),
      .thr_result(thr_result),
      .kill_ctx(kill_ctx),
      .ev_commit(ev_commit),
      .pkt_seq(pkt_seq),
      .pkt_pc(pkt_pc),
      .exc_wb(exc_wb),
      .exc_wait(exc_wait),
      .wait_new(wait_new),
      .thr_fin(thr_fin),
      .complete(complete),
      .cm_pkt_seq(cm_pkt_seq),
      .cm_pkt_pc(cm_pkt_pc),
      .cm_pkt_npos(cm_pkt_npos),
      .eff_mret(eff_mret),
      .eff_wfi(eff_wfi),
      .eff_fencei(eff_fencei),
      .eff_csr_we(eff_csr_we),
      .eff_csr_addr(eff_csr_addr),
      .eff_csr_wdata(eff_csr_wdata),
      .eff_refetch(eff_refetch),
      .eff_next_pc(eff_next_pc),
      .commit_we(commit_we),
      .port_rd(port_rd),
      .port_data(port_data),
      .cm_acc_we(cm_acc_we),
      .cm_acc(cm_acc),
      .cm_acc_data(cm_acc_data),
      .pkt_held(pkt_held),
      .load_wait(load_wait),
      .load_wait_rd(load_wait_rd),
      .load_wait_we(load_wait_we),
      .thr_wait(thr_wait),
      .hold_valid(hold_valid),
      .hold_rd(hold_rd),
      .hold_seq(hold_seq),
      .hold_data(hold_data),
      .hold_acc_valid(hold_acc_valid),
      .hold_acc(hold_acc),
      .hold_acc_data(hold_acc_data)
  );

  // interrupt conditions
  wire global_en = (priv == `DKD_PRIV_U) || mstatus_mie;
  wire take_sched = loc_sched_reg && mie[`DKD_MIE_SCHED];
  wire take_buserr = loc_buserr && mie[`DKD_MIE_BUSERR];
  wire take_ext = irq_req && mie[`DKD_MIE_MEIE];
  // a step takes interrupts only with stepie, and none once it is over
  wire irq_masked = step_reg && (!dbg_cfg_stepie || step_done_reg);
  wire want_irq = global_en && (take_sched || take_buserr || take_ext) && !irq_masked;
  wire running = (ctx_state == `DKD_CST_RUN) && !stopped_reg;
  wire want_irq_run = want_irq && running;

  // a breakpoint holds its packet in mg until every older packet has left wb
  wire step_hold = step_reg && (step_issued_reg || step_done_reg);
  wire bp_hit = head_valid && head_bp && !bp_skip_reg && !split_open_reg && running && !step_hold;
  wire drained = !stage_busy && !pkt_held && !load_wait && !csr_pend;
  wire bp_halt = bp_hit && drained;

  // a context asleep in wfi or a join has nothing else in flight, so its halt is taken like a
  // running one
  wire not_stopped = (ctx_state == `DKD_CST_RUN) || (ctx_state == `DKD_CST_WFI)
      || (ctx_state == `DKD_CST_JOIN);
  wire want_halt = ((halt_req || step_done_reg) && not_stopped) || bp_halt;
  wire hold_req = want_irq_run || want_halt;
  wire local_irq = take_sched || take_buserr;
  wire [CodeW-1:0] code = take_sched ? CodeSched : take_buserr ? CodeBuserr : irq_code;
  wire [PrioW-1:0] irq_level = local_irq ? ctx_level : irq_prio;
  wire [CauseW-1:0] irq_cause = `DKD_IRQ_FLAG | {{(CauseW - CodeW) {1'b0}}, code};

  // vectors
  wire [XLen-1:0] vec_base = {mtvec[XLen-1:AlignW], {AlignW{1'b0}}};
  wire vector_mode = mtvec[1:0] == 2'b01;
  wire [XLen-1:0] irq_vector = vector_mode ?
      vec_base + ({{(XLen - CodeW) {1'b0}}, code} << `DKD_VEC_SHIFT) : vec_base;


  // irrevocable waits and pending csr updates hold off a boundary
  wire blocked = csr_pend || (load_wait && ls_wb_irrevocable) || thr_fin;
  wire take_now = take_reg && !blocked && (want_irq_run || want_halt);

  // wb events
  wire exc_now = exc_wb || exc_wait;

  wire [CauseW-1:0] exc_cause = exc_wb ? wb_cause : ls_wb_cause;
  wire [XLen-1:0] exc_tval = exc_wb ? wb_tval : ls_wb_tval;
  wire [XLen-1:0] exc_pc = cm_pkt_pc;

  // a watchpoint hit, or ebreak when debug takes it, halts instead of trapping
  wire exc_watch = exc_cause == `DKD_EXC_DBG_WATCH;
  wire dbg_exc = exc_watch || ((exc_cause == `DKD_EXC_BREAK) && dbg_cfg_ebreak);

  // a halt decided before the wake arrived is taken first, and the wake is dropped
  wire woken = wake_reg && !take_now;

  // one event per cycle, in this order
  wire ev_start = sched_start_valid;
  wire ev_irq = !ev_start && ((take_now && want_irq_run) || (woken && want_irq));
  wire ev_halt = !ev_start && take_now && !want_irq_run;
  wire ev_wake = !ev_start && woken && !want_irq;
  wire quiet = !ev_start && !take_now && !wake_reg;
  wire ev_trap = quiet && exc_now && !dbg_exc;
  // a context woken from wfi has nothing at wb, so wake is left out to keep halt_done off the wake path
  wire ev_dhalt = !ev_start && !take_now && exc_now && dbg_exc;
  assign ev_commit = quiet && complete;
  wire ev_wait = quiet && wait_new && !exc_now;
  assign kill_ctx = ev_start || ev_irq || ev_halt || ev_wake || ev_trap || ev_dhalt;

  wire [XLen-1:0] cm_next_pc = eff_mret ? {mepc[XLen-1:AlignW], {AlignW{1'b0}}} : eff_next_pc;

  // trap entry
  wire [XLen-1:0] entry_vector = ev_irq ? irq_vector : vec_base;


  // a finished divide takes port 2 only when the commit leaves it idle, and never after an exit
  wire div_write = res_valid && !commit_we[DivPort] && !div_cancel;
  wire arg_write = ev_start && sched_start_thread;

  reg [NSlot-1:0] bank_we_ctx;
  reg [NSlot*RegW-1:0] bank_waddr_ctx;
  reg [NSlot*XLen-1:0] bank_wdata_ctx;

  always @(*) begin
    bank_we_ctx = commit_we;
    bank_waddr_ctx = port_rd;
    bank_wdata_ctx = port_data;
    if (div_write) begin
      bank_we_ctx[DivPort] = 1'b1;
      bank_waddr_ctx[DivPort*RegW+:RegW] = res_rd;
      bank_wdata_ctx[DivPort*XLen+:XLen] = res_data;
    end
    if (arg_write) begin
      bank_we_ctx[ArgPort] = 1'b1;
      bank_waddr_ctx[ArgPort*RegW+:RegW] = RegA0;
      bank_wdata_ctx[ArgPort*XLen+:XLen] = sched_start_arg;
    end
  end

  assign bank_we = bank_we_ctx;
  assign bank_waddr = bank_waddr_ctx;
  assign bank_wdata = bank_wdata_ctx;
  assign acc_we = cm_acc_we;
  assign acc_waddr = cm_acc;
  assign acc_wdata = cm_acc_data;
  assign res_ack = div_write;

  // flush and redirect
  wire wb_young = ev_wait || (ev_commit && (eff_mret || eff_refetch));

  assign fencei_commit = ev_commit && eff_fencei;
  wire wb_flush = kill_ctx || wb_young;
  wire br_flush = !wb_flush && br_valid && (br_ctx == CtxId) && br_mispredict;
  reg [XLen-1:0] redirect_pc;

  always @(*) begin
    if (ev_start) begin
      redirect_pc = sched_start_pc;
    end else if (ev_irq || ev_trap) begin
      redirect_pc = entry_vector;
    end else if (ev_halt || ev_wake) begin
      redirect_pc = ctx_pc_reg;
    end else if (ev_dhalt) begin
      redirect_pc = exc_pc;
    end else if (ev_wait) begin
      redirect_pc = pkt_pc + PktBytes;
    end else if (ev_commit && eff_mret) begin
      redirect_pc = cm_next_pc;
    end else if (ev_commit && eff_refetch) begin
      redirect_pc = cm_pkt_pc + PktBytes;
    end else begin
      redirect_pc = br_next_pc;
    end
  end

  assign wb_kill_all = kill_ctx;
  assign wb_kill_young = wb_young;
  assign wb_kill_seq = ev_wait ? pkt_seq : cm_pkt_seq;
  assign fl_kill_all = kill_ctx;
  assign fl_kill_young = !kill_ctx && (wb_young || br_flush);
  assign fl_seq = wb_young ? wb_kill_seq : br_seq;
  assign fe_redirect_valid = wb_flush || br_flush;
  assign fe_redirect_pc = redirect_pc;

  wire kill_young_any = fl_kill_young;
  wire [SeqW-1:0] kill_seq = fl_seq;

  // csr port requests
  assign trap_req_new   = ev_irq || ev_trap;
  assign trap_req_cause = ev_irq ? irq_cause : exc_cause;
  assign trap_req_epc   = ev_irq ? ctx_pc_reg : exc_pc;
  assign trap_req_tval  = ev_irq ? {XLen{1'b0}} : exc_tval;
  assign trap_req_level = irq_level;
  assign csrw_req_new   = ev_commit && eff_csr_we;
  assign csrw_req_addr  = eff_csr_addr;
  assign csrw_req_data  = eff_csr_wdata;
  assign mret_req_new   = ev_commit && eff_mret;

  // split packet still issuing in mg
  reg issue_ctx;
  reg issue_first;
  reg issue_last;
  reg [SeqW-1:0] issue_seq;
  integer lane;

  always @(*) begin
    issue_ctx   = 1'b0;
    issue_first = 1'b0;
    issue_last  = 1'b0;
    issue_seq   = {SeqW{1'b0}};
    for (lane = 0; lane < NSlot; lane = lane + 1) begin
      if (is_valid[lane] && (is_ctx[lane*CtxW+:CtxW] == CtxId)) begin
        issue_ctx   = 1'b1;
        issue_first = issue_first | is_first[lane];
        issue_last  = issue_last | is_last[lane];
        issue_seq   = issue_seq | is_seq[lane*SeqW+:SeqW];
      end
    end
  end

  wire split_killed = kill_ctx || (kill_young_any && younger(split_seq_reg, kill_seq));
  wire issue_killed = kill_ctx || (kill_young_any && younger(issue_seq, kill_seq));

  // The boundary is decided one cycle ahead and checked again when taken. A partly issued
  // packet does not delay it, because the primary can hold the slot it needs for as long as
  // it runs. The entry kills that packet, which has committed nothing, and it issues again.
  wire decide = (want_irq_run || want_halt) && !blocked && !take_reg && !kill_ctx && !wb_young;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg <= 1'b0;
      split_open_reg <= 1'b0;
      split_seq_reg <= {SeqW{1'b0}};
      stopped_reg <= 1'b0;
      ctx_pc_reg <= reset_pc;
    end else begin
      take_reg <= decide;
      if (issue_ctx && !issue_killed) begin
        split_open_reg <= !issue_last;
        if (issue_first) begin
          split_seq_reg <= issue_seq;
        end
      end else if (split_killed) begin
        split_open_reg <= 1'b0;
      end
      if (ev_start || woken) begin
        stopped_reg <= 1'b0;
      end else if (ev_halt || ev_dhalt || (ev_commit && eff_wfi)) begin
        stopped_reg <= 1'b1;
      end
      if (ev_start) begin
        ctx_pc_reg <= sched_start_pc;
      end else if (ev_dhalt) begin
        ctx_pc_reg <= exc_pc;
      end else if (ev_irq || ev_trap) begin
        ctx_pc_reg <= entry_vector;
      end else if (ev_commit) begin
        ctx_pc_reg <= cm_next_pc;
      end
    end
  end

  // step: one packet issues, and the halt follows its commit, trap or the entry of an interrupt
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= 1'b0;
      step_issued_reg <= 1'b0;
      step_done_reg <= 1'b0;
    end else if (dbg_step) begin
      step_reg <= 1'b1;
      step_issued_reg <= 1'b0;
      step_done_reg <= 1'b0;
    end else if (ev_halt || ev_dhalt) begin
      step_reg <= 1'b0;
      step_issued_reg <= 1'b0;
      step_done_reg <= 1'b0;
    end else if (step_reg) begin
      if (issue_ctx && issue_last && !issue_killed) begin
        step_issued_reg <= 1'b1;
      end
      if (ev_commit || ev_trap || ev_irq) begin
        step_done_reg <= 1'b1;
      end
    end
  end

  // the first packet after a resume or step skips the triggers
  always @(posedge clk) begin
    if (!rst_n) begin
      bp_skip_reg <= 1'b0;
      trig_skip_reg <= 1'b0;
      trig_skip_seq_reg <= {SeqW{1'b0}};
    end else begin
      if (ev_start) begin
        bp_skip_reg <= 1'b1;
      end else if ((issue_ctx && !issue_killed) || kill_ctx) begin
        bp_skip_reg <= 1'b0;
      end
      if (kill_ctx || ev_commit) begin
        trig_skip_reg <= 1'b0;
      end else if (bp_skip_reg && issue_ctx && issue_first && !issue_killed) begin
        trig_skip_reg <= 1'b1;
        trig_skip_seq_reg <= issue_seq;
      end
    end
  end


  // divide destination, busy from issue until written
  wire div_cm = ev_commit && (cm_pkt_seq == div_seq_reg);
  wire div_killed = !div_committed_reg && !div_cm && (kill_ctx || (kill_young_any && younger(
      div_seq_reg, kill_seq
  )));
  wire div_issue = is_div_valid && (is_ctx[DivPort*CtxW+:CtxW] == CtxId) && !issue_killed;

  always @(posedge clk) begin
    if (!rst_n) begin
      div_valid_reg <= 1'b0;
      div_committed_reg <= 1'b0;
      div_rd_reg <= {RegW{1'b0}};
      div_seq_reg <= {SeqW{1'b0}};
    end else if (div_issue) begin
      div_valid_reg <= 1'b1;
      div_committed_reg <= 1'b0;
      div_rd_reg <= is_div_rd;
      div_seq_reg <= is_seq[DivPort*SeqW+:SeqW];
    end else if (div_write || div_killed || div_cancel) begin
      div_valid_reg <= 1'b0;
      div_committed_reg <= 1'b0;
    end else if (div_valid_reg && div_cm) begin
      div_committed_reg <= 1'b1;
    end
  end

  reg [NReg-1:0] busy_bits;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < NReg; bit_index = bit_index + 1) begin
      busy_bits[bit_index] =
          (div_valid_reg && (div_rd_reg == bit_index[RegW-1:0]))
          || (load_wait && load_wait_we && (load_wait_rd == bit_index[RegW-1:0]));
    end
    busy_bits[0] = 1'b0;
  end

  assign wb_busy = busy_bits;
  assign trap_busy = pkt_held || load_wait || csr_pend;


  // lsu, scheduler and interrupt controller
  assign ls_wb_go = load_wait && !hold_req;
  assign thr_req = thr_wait && !hold_req && !wake_reg;
  assign irq_ready = want_irq;
  assign cm_valid = ev_commit;
  assign cm_seq = cm_pkt_seq;
  assign irq_ack = ev_irq && !local_irq;
  assign irq_hold = hold_req || stopped_reg || load_wait || bp_hit || step_hold;
  assign halt_done = ev_halt || ev_dhalt;
  assign wfi_sleep = ev_commit && eff_wfi;
  assign ctx_pc = ctx_pc_reg;
  assign cnt_retire_pkt = ev_commit;
  assign cnt_retire_ops = ev_commit ? cm_pkt_npos : {NposW{1'b0}};

  // retire probe
  assign rt_valid = ev_commit || ev_trap || ev_irq;
  assign rt_pc = ev_irq ? ctx_pc_reg : cm_pkt_pc;
  assign rt_next_pc = ev_commit ? cm_next_pc : entry_vector;
  assign rt_trap = ev_trap || ev_irq;
  assign rt_cause = trap_req_cause;
  assign rt_tval = trap_req_tval;
  assign rt_we = commit_we;
  assign rt_rd = port_rd;
  assign rt_wdata = port_data;
  assign rt_acc_we = cm_acc_we;
  assign rt_acc = cm_acc;
  assign rt_acc_data = cm_acc_data;
  assign rt_irq = ev_irq;
  assign rt_div_we = div_write;
  assign rt_div_rd = res_rd;
  assign rt_div_data = res_data;

  // debug
  localparam [2:0] CodeReq = `DKD_DBG_CAUSE_REQ;
  localparam [2:0] CodeStep = `DKD_DBG_CAUSE_STEP;
  localparam [2:0] CodeBp = `DKD_DBG_CAUSE_BP;
  localparam [2:0] CodeWp = `DKD_DBG_CAUSE_WP;
  localparam [2:0] CodeEbreak = `DKD_DBG_CAUSE_EBREAK;

  assign halt_event = ev_halt || ev_dhalt;
  assign halt_code = ev_dhalt ? (exc_watch ? CodeWp : CodeEbreak)
                   : step_done_reg ? CodeStep : bp_halt ? CodeBp : CodeReq;
  assign ctx_quiet = !div_valid_reg && drained;
  assign trig_skip = trig_skip_reg;
  assign trig_skip_seq = trig_skip_seq_reg;

endmodule
