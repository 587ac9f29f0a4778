`include "dkd_defs.vh"

module dkd_trap (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`DKD_XLEN-1:0] boot_addr,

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
    input  wire [             `DKD_NCTX-1:0] ls_wb_done,
    input  wire [   `DKD_NCTX*`DKD_XLEN-1:0] ls_wb_rdata,
    input  wire [             `DKD_NCTX-1:0] ls_wb_fault,
    input  wire [`DKD_NCTX*`DKD_CAUSE_W-1:0] ls_wb_cause,
    input  wire [   `DKD_NCTX*`DKD_XLEN-1:0] ls_wb_tval,
    input  wire [             `DKD_NCTX-1:0] ls_wb_irrevocable,
    output wire [             `DKD_NCTX-1:0] ls_wb_go,
    input  wire                              ls_wb_retry,
    output wire [             `DKD_NCTX-1:0] cm_valid,
    output wire [  `DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,

    // divide results
    input  wire [          `DKD_NCTX-1:0] res_valid,
    input  wire [`DKD_NCTX*`DKD_XLEN-1:0] res_data,
    input  wire [        `DKD_NCTX*5-1:0] res_rd,
    output wire [          `DKD_NCTX-1:0] res_ack,

    // interrupts
    input  wire [            `DKD_NCTX-1:0] irq_req,
    input  wire [          `DKD_NCTX*7-1:0] irq_code,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio,
    input  wire [            `DKD_NCTX-1:0] loc_buserr,
    input  wire [            `DKD_NCTX-1:0] loc_sched,
    output wire [            `DKD_NCTX-1:0] irq_ack,
    output wire [            `DKD_NCTX-1:0] irq_entry,
    output wire [            `DKD_NCTX-1:0] irq_hold,

    // scheduler
    input  wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [           `DKD_NCTX-1:0] halt_req,
    input  wire [           `DKD_NCTX-1:0] wake,
    input  wire [           `DKD_NCTX-1:0] sched_start_valid,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    input  wire [           `DKD_NCTX-1:0] sched_start_thread,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] sched_start_arg,
    input  wire [           `DKD_NCTX-1:0] thr_done,
    input  wire [`DKD_NCTX*`DKD_TID_W-1:0] thr_result,
    input  wire [           `DKD_NCTX-1:0] div_cancel,
    output wire [           `DKD_NCTX-1:0] thr_req,
    output wire [           `DKD_NCTX-1:0] irq_ready,
    input  wire [          `DKD_CTX_W-1:0] primary_ctx,
    input  wire                            primary_valid,
    output wire [           `DKD_NCTX-1:0] halt_done,
    output wire [           `DKD_NCTX-1:0] wfi_sleep,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,

    // csr file
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mepc,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mtvec,
    input  wire [            `DKD_NCTX-1:0] mstatus_mie,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mie,
    input  wire [          `DKD_NCTX*2-1:0] priv,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    output reg                              csr_we,
    output reg  [           `DKD_CTX_W-1:0] csr_wctx,
    output reg  [                     11:0] csr_waddr,
    output reg  [            `DKD_XLEN-1:0] csr_wdata,
    output reg                              trap_valid,
    output reg  [           `DKD_CTX_W-1:0] trap_ctx,
    output reg  [         `DKD_CAUSE_W-1:0] trap_cause,
    output reg  [            `DKD_XLEN-1:0] trap_epc,
    output reg  [            `DKD_XLEN-1:0] trap_tval,
    output reg  [          `DKD_PRIO_W-1:0] trap_irq_level,
    output reg                              mret_valid,
    output reg  [           `DKD_CTX_W-1:0] mret_ctx,

    // register and accumulator writes
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] bank_we,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] bank_waddr,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] bank_wdata,
    output wire [                     `DKD_NCTX-1:0] acc_we,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] acc_waddr,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] acc_wdata,

    // hold registers
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] hold_valid,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] hold_rd,
    output wire [          `DKD_NCTX*`DKD_SEQ_W-1:0] hold_seq,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] hold_data,
    output wire [                     `DKD_NCTX-1:0] hold_acc_valid,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] hold_acc,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] hold_acc_data,

    // flush and redirect
    output wire [           `DKD_NCTX-1:0] fl_kill_all,
    output wire [           `DKD_NCTX-1:0] fl_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    output wire [           `DKD_NCTX-1:0] fe_redirect_valid,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] fe_redirect_pc,
    output wire [           `DKD_NCTX-1:0] wb_kill_all,
    output wire [           `DKD_NCTX-1:0] wb_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] wb_kill_seq,
    output reg  [           `DKD_NCTX-1:0] mg_kill_all,
    output reg  [           `DKD_NCTX-1:0] mg_kill_young,
    output reg  [`DKD_NCTX*`DKD_SEQ_W-1:0] mg_kill_seq,
    output reg  [           `DKD_NCTX-1:0] mg_redirect,

    // busy
    output wire [`DKD_NCTX*32-1:0] wb_busy,
    output wire [   `DKD_NCTX-1:0] trap_busy,
    output wire [   `DKD_NCTX-1:0] csr_pend,

    // debug
    input  wire [           `DKD_NCTX-1:0] stage_busy,
    input  wire [           `DKD_NCTX-1:0] fe_head_valid,
    input  wire [           `DKD_NCTX-1:0] fe_head_bp,
    input  wire [           `DKD_NCTX-1:0] dbg_step,
    input  wire [           `DKD_NCTX-1:0] dbg_cfg_ebreak,
    input  wire [           `DKD_NCTX-1:0] dbg_cfg_stepie,
    output wire [           `DKD_NCTX-1:0] halt_event,
    output wire [         `DKD_NCTX*3-1:0] halt_code,
    output wire [           `DKD_NCTX-1:0] ctx_quiet,
    output wire [           `DKD_NCTX-1:0] trig_skip,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] trig_skip_seq,

    // counters
    output wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    output wire [`DKD_NCTX*3-1:0] cnt_retire_ops,

    // retire probe
    output wire [                     `DKD_NCTX-1:0] rt_valid,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_pc,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_next_pc,
    output wire [                     `DKD_NCTX-1:0] rt_trap,
    output wire [        `DKD_NCTX*`DKD_CAUSE_W-1:0] rt_cause,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_tval,
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] rt_we,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] rt_rd,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] rt_wdata,
    output wire [                     `DKD_NCTX-1:0] rt_acc_we,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] rt_acc,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] rt_acc_data,
    output wire [                     `DKD_NCTX-1:0] rt_irq,
    output wire [                     `DKD_NCTX-1:0] rt_div_we,
    output wire [                   `DKD_NCTX*5-1:0] rt_div_rd,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_div_data,

    // fence.i or iinvalall committed
    output wire ic_inval
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer CstW = `DKD_CST_W;
  localparam integer TidW = `DKD_TID_W;
  localparam integer RegW = 5;
  localparam integer NposW = 3;
  localparam integer CodeW = 7;
  localparam integer NReg = 32;
  localparam integer CsrNumW = 12;

  // per-context results gathered for the shared csr ports
  wire [NCtx-1:0] trap_req_new;
  wire [NCtx*CauseW-1:0] trap_req_cause;
  wire [NCtx*XLen-1:0] trap_req_epc;
  wire [NCtx*XLen-1:0] trap_req_tval;
  wire [NCtx*PrioW-1:0] trap_req_level;
  wire [NCtx-1:0] csrw_req_new;
  wire [NCtx*CsrNumW-1:0] csrw_req_addr;
  wire [NCtx*XLen-1:0] csrw_req_data;
  wire [NCtx-1:0] mret_req_new;

  reg [NCtx-1:0] trap_pend_reg;
  reg [CauseW-1:0] trap_pend_cause_reg[0:NCtx-1];
  reg [XLen-1:0] trap_pend_epc_reg[0:NCtx-1];
  reg [XLen-1:0] trap_pend_tval_reg[0:NCtx-1];
  reg [PrioW-1:0] trap_pend_level_reg[0:NCtx-1];
  reg [NCtx-1:0] csrw_pend_reg;
  reg [CsrNumW-1:0] csrw_pend_addr_reg[0:NCtx-1];
  reg [XLen-1:0] csrw_pend_data_reg[0:NCtx-1];
  reg [NCtx-1:0] mret_pend_reg;

  wire [NCtx-1:0] csr_pend_any = trap_pend_reg | csrw_pend_reg | mret_pend_reg;
  wire [NCtx-1:0] fencei_commit;

  assign ic_inval = |fencei_commit;

  // The merge unit sees the flush a cycle late, to keep the event decision out of its
  // arbiters. Ops it issues in the flush cycle are dropped at RD and by the per-context
  // issue tracking.
  always @(posedge clk) begin
    if (!rst_n) begin
      mg_kill_all   <= {NCtx{1'b0}};
      mg_kill_young <= {NCtx{1'b0}};
      mg_kill_seq   <= {NCtx * SeqW{1'b0}};
      mg_redirect   <= {NCtx{1'b0}};
    end else begin
      mg_kill_all   <= fl_kill_all;
      mg_kill_young <= fl_kill_young;
      mg_kill_seq   <= fl_seq;
      mg_redirect   <= fe_redirect_valid;
    end
  end

  genvar ctx;
  generate
    for (ctx = 0; ctx < NCtx; ctx = ctx + 1) begin : g_ctx
      dkd_trap_ctx #(
          .CTX_ID(ctx)
      ) u_ctx (
          .clk(clk),
          .rst_n(rst_n),
          .reset_pc((ctx == 0) ? boot_addr : {XLen{1'b0}}),
          .is_valid(is_valid),
          .is_ctx(is_ctx),
          .is_seq(is_seq),
          .is_first(is_first),
          .is_last(is_last),
          .is_div_valid(is_div_valid),
          .is_div_rd(is_div_rd),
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
          .wb_cause(wb_cause),
          .wb_tval(wb_tval),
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
          .br_valid(br_valid),
          .br_ctx(br_ctx),
          .br_seq(br_seq),
          .br_mispredict(br_mispredict),
          .br_next_pc(br_next_pc),
          .ls_wb_done(ls_wb_done[ctx]),
          .ls_wb_rdata(ls_wb_rdata[ctx*XLen+:XLen]),
          .ls_wb_fault(ls_wb_fault[ctx]),
          .ls_wb_cause(ls_wb_cause[ctx*CauseW+:CauseW]),
          .ls_wb_tval(ls_wb_tval[ctx*XLen+:XLen]),
          .ls_wb_irrevocable(ls_wb_irrevocable[ctx]),
          .ls_wb_go(ls_wb_go[ctx]),
          .ls_wb_retry(ls_wb_retry),
          .cm_valid(cm_valid[ctx]),
          .cm_seq(cm_seq[ctx*SeqW+:SeqW]),
          .res_valid(res_valid[ctx]),
          .res_data(res_data[ctx*XLen+:XLen]),
          .res_rd(res_rd[ctx*RegW+:RegW]),
          .res_ack(res_ack[ctx]),
          .irq_req(irq_req[ctx]),
          .irq_code(irq_code[ctx*CodeW+:CodeW]),
          .irq_prio(irq_prio[ctx*PrioW+:PrioW]),
          .loc_buserr(loc_buserr[ctx]),
          .loc_sched(loc_sched[ctx]),
          .irq_ack(irq_ack[ctx]),
          .irq_hold(irq_hold[ctx]),
          .ctx_state(ctx_state[ctx*CstW+:CstW]),
          .halt_req(halt_req[ctx]),
          .wake(wake[ctx]),
          .sched_start_valid(sched_start_valid[ctx]),
          .sched_start_pc(sched_start_pc[ctx*XLen+:XLen]),
          .sched_start_thread(sched_start_thread[ctx]),
          .sched_start_arg(sched_start_arg[ctx*XLen+:XLen]),
          .thr_done(thr_done[ctx]),
          .thr_result(thr_result[ctx*TidW+:TidW]),
          .div_cancel(div_cancel[ctx]),
          .thr_req(thr_req[ctx]),
          .irq_ready(irq_ready[ctx]),
          .halt_done(halt_done[ctx]),
          .wfi_sleep(wfi_sleep[ctx]),
          .ctx_pc(ctx_pc[ctx*XLen+:XLen]),
          .mepc(mepc[ctx*XLen+:XLen]),
          .mtvec(mtvec[ctx*XLen+:XLen]),
          .mie(mie[ctx*XLen+:XLen]),
          .mstatus_mie(mstatus_mie[ctx]),
          .priv(priv[ctx*2+:2]),
          .ctx_level(ctx_level[ctx*PrioW+:PrioW]),
          .csr_pend(csr_pend_any[ctx]),
          .stage_busy(stage_busy[ctx]),
          .head_valid(fe_head_valid[ctx]),
          .head_bp(fe_head_bp[ctx]),
          .dbg_step(dbg_step[ctx]),
          .dbg_cfg_ebreak(dbg_cfg_ebreak[ctx]),
          .dbg_cfg_stepie(dbg_cfg_stepie[ctx]),
          .halt_event(halt_event[ctx]),
          .halt_code(halt_code[ctx*3+:3]),
          .ctx_quiet(ctx_quiet[ctx]),
          .trig_skip(trig_skip[ctx]),
          .trig_skip_seq(trig_skip_seq[ctx*SeqW+:SeqW]),
          .trap_req_new(trap_req_new[ctx]),
          .trap_req_cause(trap_req_cause[ctx*CauseW+:CauseW]),
          .trap_req_epc(trap_req_epc[ctx*XLen+:XLen]),
          .trap_req_tval(trap_req_tval[ctx*XLen+:XLen]),
          .trap_req_level(trap_req_level[ctx*PrioW+:PrioW]),
          .csrw_req_new(csrw_req_new[ctx]),
          .csrw_req_addr(csrw_req_addr[ctx*CsrNumW+:CsrNumW]),
          .csrw_req_data(csrw_req_data[ctx*XLen+:XLen]),
          .mret_req_new(mret_req_new[ctx]),
          .bank_we(bank_we[ctx*NSlot+:NSlot]),
          .bank_waddr(bank_waddr[ctx*NSlot*RegW+:NSlot*RegW]),
          .bank_wdata(bank_wdata[ctx*NSlot*XLen+:NSlot*XLen]),
          .acc_we(acc_we[ctx]),
          .acc_waddr(acc_waddr[ctx*AccIdxW+:AccIdxW]),
          .acc_wdata(acc_wdata[ctx*AccW+:AccW]),
          .hold_valid(hold_valid[ctx*NSlot+:NSlot]),
          .hold_rd(hold_rd[ctx*NSlot*RegW+:NSlot*RegW]),
          .hold_seq(hold_seq[ctx*SeqW+:SeqW]),
          .hold_data(hold_data[ctx*NSlot*XLen+:NSlot*XLen]),
          .hold_acc_valid(hold_acc_valid[ctx]),
          .hold_acc(hold_acc[ctx*AccIdxW+:AccIdxW]),
          .hold_acc_data(hold_acc_data[ctx*AccW+:AccW]),
          .fl_kill_all(fl_kill_all[ctx]),
          .fl_kill_young(fl_kill_young[ctx]),
          .fl_seq(fl_seq[ctx*SeqW+:SeqW]),
          .fe_redirect_valid(fe_redirect_valid[ctx]),
          .fe_redirect_pc(fe_redirect_pc[ctx*XLen+:XLen]),
          .wb_kill_all(wb_kill_all[ctx]),
          .wb_kill_young(wb_kill_young[ctx]),
          .wb_kill_seq(wb_kill_seq[ctx*SeqW+:SeqW]),
          .wb_busy(wb_busy[ctx*NReg+:NReg]),
          .trap_busy(trap_busy[ctx]),
          .cnt_retire_pkt(cnt_retire_pkt[ctx]),
          .cnt_retire_ops(cnt_retire_ops[ctx*NposW+:NposW]),
          .rt_valid(rt_valid[ctx]),
          .rt_pc(rt_pc[ctx*XLen+:XLen]),
          .rt_next_pc(rt_next_pc[ctx*XLen+:XLen]),
          .rt_trap(rt_trap[ctx]),
          .rt_cause(rt_cause[ctx*CauseW+:CauseW]),
          .rt_tval(rt_tval[ctx*XLen+:XLen]),
          .rt_we(rt_we[ctx*NSlot+:NSlot]),
          .rt_rd(rt_rd[ctx*NSlot*RegW+:NSlot*RegW]),
          .rt_wdata(rt_wdata[ctx*NSlot*XLen+:NSlot*XLen]),
          .rt_acc_we(rt_acc_we[ctx]),
          .rt_acc(rt_acc[ctx*AccIdxW+:AccIdxW]),
          .rt_acc_data(rt_acc_data[ctx*AccW+:AccW]),
          .rt_irq(rt_irq[ctx]),
          .rt_div_we(rt_div_we[ctx]),
          .rt_div_rd(rt_div_rd[ctx*RegW+:RegW]),
          .rt_div_data(rt_div_data[ctx*XLen+:XLen]),
          .fencei_commit(fencei_commit[ctx])
      );

      // every interrupt entry, local ones included, for the merge boost
      assign irq_entry[ctx] = trap_req_new[ctx] & |(trap_req_cause[ctx*CauseW+:CauseW] & `DKD_IRQ_FLAG);
    end
  endgenerate

  assign csr_pend = csr_pend_any;

  // shared csr ports, the primary first and then the lowest context
  wire [NCtx-1:0] trap_req = trap_req_new | trap_pend_reg;
  wire [NCtx-1:0] csrw_req = csrw_req_new | csrw_pend_reg;
  wire [NCtx-1:0] mret_req = mret_req_new | mret_pend_reg;

  function automatic [NCtx-1:0] grant_one;
    input [NCtx-1:0] req;
    input [CtxW-1:0] prim;
    input prim_valid;
    integer index;
    reg found;
    begin
      grant_one = {NCtx{1'b0}};
      found = 1'b0;
      if (prim_valid && req[prim]) begin
        grant_one[prim] = 1'b1;
        found = 1'b1;
      end
      for (index = 0; index < NCtx; index = index + 1) begin
        if (!found && req[index]) begin
          grant_one[index] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [NCtx-1:0] trap_grant = grant_one(trap_req, primary_ctx, primary_valid);
  wire [NCtx-1:0] csrw_grant = grant_one(csrw_req, primary_ctx, primary_valid);
  wire [NCtx-1:0] mret_grant = grant_one(mret_req, primary_ctx, primary_valid);

  integer sel;

  always @(*) begin
    trap_valid = 1'b0;
    trap_ctx = {CtxW{1'b0}};
    trap_cause = {CauseW{1'b0}};
    trap_epc = {XLen{1'b0}};
    trap_tval = {XLen{1'b0}};
    trap_irq_level = {PrioW{1'b0}};
    csr_we = 1'b0;
    csr_wctx = {CtxW{1'b0}};
    csr_waddr = {CsrNumW{1'b0}};
    csr_wdata = {XLen{1'b0}};
    mret_valid = 1'b0;
    mret_ctx = {CtxW{1'b0}};
    for (sel = 0; sel < NCtx; sel = sel + 1) begin
      if (trap_grant[sel]) begin
        trap_valid = 1'b1;
        trap_ctx   = sel[CtxW-1:0];
        if (trap_pend_reg[sel]) begin
          trap_cause = trap_pend_cause_reg[sel];
          trap_epc = trap_pend_epc_reg[sel];
          trap_tval = trap_pend_tval_reg[sel];
          trap_irq_level = trap_pend_level_reg[sel];
        end else begin
          trap_cause = trap_req_cause[sel*CauseW+:CauseW];
          trap_epc = trap_req_epc[sel*XLen+:XLen];
          trap_tval = trap_req_tval[sel*XLen+:XLen];
          trap_irq_level = trap_req_level[sel*PrioW+:PrioW];
        end
      end
      if (csrw_grant[sel]) begin
        csr_we = 1'b1;
        csr_wctx = sel[CtxW-1:0];
        csr_waddr = csrw_pend_reg[sel] ? csrw_pend_addr_reg[sel] : csrw_req_addr[sel*CsrNumW+:CsrNumW];
        csr_wdata = csrw_pend_reg[sel] ? csrw_pend_data_reg[sel] : csrw_req_data[sel*XLen+:XLen];
      end
      if (mret_grant[sel]) begin
        mret_valid = 1'b1;
        mret_ctx   = sel[CtxW-1:0];
      end
    end
  end

  // requests that lose wait in their context's pending registers
  always @(posedge clk) begin
    if (!rst_n) begin
      trap_pend_reg <= {NCtx{1'b0}};
      csrw_pend_reg <= {NCtx{1'b0}};
      mret_pend_reg <= {NCtx{1'b0}};
    end else begin
      trap_pend_reg <= trap_req & ~trap_grant;
      csrw_pend_reg <= csrw_req & ~csrw_grant;
      mret_pend_reg <= mret_req & ~mret_grant;
    end
  end

  integer queued;

  always @(posedge clk) begin
    for (queued = 0; queued < NCtx; queued = queued + 1) begin
      if (trap_req_new[queued] && !trap_pend_reg[queued]) begin
        trap_pend_cause_reg[queued] <= trap_req_cause[queued*CauseW+:CauseW];
        trap_pend_epc_reg[queued]   <= trap_req_epc[queued*XLen+:XLen];
        trap_pend_tval_reg[queued]  <= trap_req_tval[queued*XLen+:XLen];
        trap_pend_level_reg[queued] <= trap_req_level[queued*PrioW+:PrioW];
      end
      if (csrw_req_new[queued] && !csrw_pend_reg[queued]) begin
        csrw_pend_addr_reg[queued] <= csrw_req_addr[queued*CsrNumW+:CsrNumW];
        csrw_pend_data_reg[queued] <= csrw_req_data[queued*XLen+:XLen];
      end
    end
  end

endmodule
