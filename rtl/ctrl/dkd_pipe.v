`include "dkd_defs.vh"

module dkd_pipe (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`DKD_XLEN-1:0] boot_addr,

    // issue bundle from the merge
    input wire [                     `DKD_NSLOT-1:0] is_valid,
    input wire [          `DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    input wire [                   `DKD_NSLOT*2-1:0] is_pos,
    input wire [          `DKD_NSLOT*`DKD_UOP_W-1:0] is_uop,
    input wire [           `DKD_NSLOT*`DKD_XLEN-1:0] is_pc,
    input wire [          `DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input wire [                     `DKD_NSLOT-1:0] is_first,
    input wire [                     `DKD_NSLOT-1:0] is_last,
    input wire [                   `DKD_NSLOT*3-1:0] is_npos,
    /* verilator lint_off UNUSEDSIGNAL */
    // prediction fields matter on slot 3 only, and a mispredict is judged from the predicted pc
    input wire [                     `DKD_NSLOT-1:0] is_pred_taken,
    input wire [           `DKD_NSLOT*`DKD_XLEN-1:0] is_pred_pc,
    input wire [         `DKD_NSLOT*`DKD_PRED_W-1:0] is_pred_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`DKD_NCTX*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop,

    // fetch control
    output wire [          `DKD_NCTX-1:0] fe_redirect_valid,
    output wire [`DKD_NCTX*`DKD_XLEN-1:0] fe_redirect_pc,
    output wire                           bp_upd_valid,
    output wire [         `DKD_CTX_W-1:0] bp_upd_ctx,
    output wire [          `DKD_XLEN-1:0] bp_upd_pc,
    output wire                           bp_upd_taken,
    output wire [          `DKD_XLEN-1:0] bp_upd_target,
    output wire                           bp_upd_is_call,
    output wire                           bp_upd_is_ret,
    output wire                           bp_upd_is_cond,
    output wire                           bp_upd_mispredict,
    output wire [        `DKD_PRED_W-1:0] bp_upd_info,

    // lsu request in ex1
    output wire                  ls_valid,
    output wire [`DKD_CTX_W-1:0] ls_ctx,
    output wire [`DKD_SEQ_W-1:0] ls_seq,
    output wire [ `DKD_OP_W-1:0] ls_op,
    output wire                  ls_cmo,
    output wire [ `DKD_XLEN-1:0] ls_base,
    output wire [ `DKD_XLEN-1:0] ls_imm,
    output wire [ `DKD_XLEN-1:0] ls_wdata,
    output wire                  ls_primary,

    // lsu response in ex2
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bound checker looks at the echo
    input wire                    ls_ex2_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    ls_ex2_done,
    input wire [   `DKD_XLEN-1:0] ls_ex2_rdata,
    input wire                    ls_ex2_wait,
    input wire                    ls_ex2_fault,
    input wire [`DKD_CAUSE_W-1:0] ls_ex2_cause,
    input wire [   `DKD_XLEN-1:0] ls_ex2_tval,

    // lsu waiting operations and commit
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

    // flush
    output wire [           `DKD_NCTX-1:0] fl_kill_all,
    output wire [           `DKD_NCTX-1:0] fl_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    output wire [           `DKD_NCTX-1:0] mg_kill_all,
    output wire [           `DKD_NCTX-1:0] mg_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] mg_kill_seq,
    output wire [           `DKD_NCTX-1:0] mg_redirect,

    // issue hazards
    output wire [`DKD_NCTX*32-1:0] wb_busy,
    output wire [   `DKD_NCTX-1:0] ctx_serial_busy,
    output wire [   `DKD_NCTX-1:0] irq_hold,
    output wire [   `DKD_NCTX-1:0] div_busy,

    // interrupts
    input  wire [            `DKD_NCTX-1:0] irq_req,
    input  wire [          `DKD_NCTX*7-1:0] irq_code,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio,
    output wire [            `DKD_NCTX-1:0] irq_ack,
    output wire [            `DKD_NCTX-1:0] irq_entry,
    input  wire [            `DKD_NCTX-1:0] loc_buserr,
    input  wire [            `DKD_NCTX-1:0] loc_sched,

    // scheduler
    input  wire [ `DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [            `DKD_NCTX-1:0] halt_req,
    input  wire [            `DKD_NCTX-1:0] wake,
    output wire [            `DKD_NCTX-1:0] halt_done,
    output wire [            `DKD_NCTX-1:0] wfi_sleep,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input  wire [            `DKD_NCTX-1:0] sched_start_valid,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    input  wire [            `DKD_NCTX-1:0] start_thread,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] start_arg,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] start_prio,
    input  wire [            `DKD_NCTX-1:0] start_mmode,
    input  wire [           `DKD_CTX_W-1:0] primary_ctx,
    input  wire                             primary_valid,

    // thread operations
    output wire                            thr_valid,
    output wire [          `DKD_CTX_W-1:0] thr_ctx,
    output wire [           `DKD_OP_W-1:0] thr_op,
    output wire [           `DKD_XLEN-1:0] thr_rs1,
    output wire [           `DKD_XLEN-1:0] thr_rs2,
    output wire [         `DKD_PRIO_W-1:0] thr_prio,
    output wire [           `DKD_NCTX-1:0] thr_req,
    output wire [           `DKD_NCTX-1:0] irq_ready,
    input  wire [           `DKD_NCTX-1:0] thr_done,
    input  wire [`DKD_NCTX*`DKD_TID_W-1:0] thr_result,
    input  wire [           `DKD_NCTX-1:0] div_cancel,

    // csr values used elsewhere
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] prio,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    output wire [            `DKD_NCTX-1:0] ctx_irq_en,
    output wire                             csr_primary_we,
    output wire [           `DKD_CTX_W-1:0] csr_primary_wdata,
    input  wire [ `DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,
    output wire [          `DKD_NCTX*2-1:0] ctx_priv,

    // counter events
    output wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    output wire [`DKD_NCTX*3-1:0] cnt_retire_ops,

    // mpu checks
    input  wire [`DKD_NCTX*`DKD_MPU_GRAN_W-1:0] mpu_fetch_addr,
    output wire [                `DKD_NCTX-1:0] mpu_fetch_fault,
    input  wire [                `DKD_MPU_ADDR] mpu_data_addr,
    output wire [                `DKD_NCTX-1:0] mpu_load_fault,
    output wire [                `DKD_NCTX-1:0] mpu_store_fault,
    output wire [                `DKD_NCTX-1:0] csr_pend,
    output wire [                `DKD_NCTX-1:0] trap_event,

    // debug run control and triggers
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

    // debug items of a halted context
    input  wire                  item_valid,
    input  wire [`DKD_CTX_W-1:0] item_ctx,
    input  wire [          15:0] item_sel,
    input  wire                  item_write,
    input  wire [ `DKD_XLEN-1:0] item_wdata,
    output wire [ `DKD_XLEN-1:0] item_rdata,
    output wire                  item_err,

    // fence.i or iinvalall committed
    output wire ic_inval
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer UopW = `DKD_UOP_W;
  localparam integer PredW = `DKD_PRED_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer FuW = `DKD_FU_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer NAlu = 2;
  localparam integer CsrNumW = 12;
  localparam integer ShamtW = 5;
  localparam integer MacSlot = 2;
  localparam integer LsSlot = 3;
  localparam [15:0] SelAcc = {4'd0, `DKD_DBG_SEL_ACC};
  localparam [15:0] SelCsr = `DKD_DBG_SEL_CSR;

  wire [NCtx-1:0] wb_kill_all;
  wire [NCtx-1:0] wb_kill_young;
  wire [NCtx*SeqW-1:0] wb_kill_seq;

  // rd and ex1 stages
  wire [NSlot-1:0] rd_valid;
  wire [NSlot*CtxW-1:0] rd_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bound checker reads the rd sequence numbers
  wire [NSlot*SeqW-1:0] rd_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NSlot-1:0] ex1_valid;
  wire [NSlot*CtxW-1:0] ex1_ctx;
  wire [NSlot*PosW-1:0] ex1_pos;
  wire [NSlot*UopW-1:0] ex1_uop;
  wire [NSlot*XLen-1:0] ex1_pc;
  wire [NSlot*SeqW-1:0] ex1_seq;
  wire [NSlot-1:0] ex1_last;
  wire [NSlot*NposW-1:0] ex1_npos;
  wire [XLen-1:0] ex1_pred_pc;
  wire [PredW-1:0] ex1_pred_info;
  wire [XLen-1:0] ex1_br_target;
  wire [NSlot*XLen-1:0] op_rs1;
  wire [NSlot*XLen-1:0] op_rs2;

  // ex2 and wb stages
  wire [NSlot-1:0] ex2_valid;
  wire [NSlot*CtxW-1:0] ex2_ctx;
  wire [NSlot*PosW-1:0] ex2_pos;
  wire [NSlot*UopW-1:0] ex2_uop;
  wire [NSlot*XLen-1:0] ex2_pc;
  wire [NSlot*SeqW-1:0] ex2_seq;
  wire [NSlot-1:0] ex2_last;
  wire [NSlot*NposW-1:0] ex2_npos;
  wire [NSlot*XLen-1:0] ex2_result;
  wire [XLen-1:0] ex2_arg;
  wire ex2_br_misalign;
  wire [XLen-1:0] ex2_br_next_pc;

  wire [NSlot-1:0] wb_valid;
  wire [NSlot*CtxW-1:0] wb_ctx;
  wire [NSlot*PosW-1:0] wb_pos;
  wire [NSlot*SeqW-1:0] wb_seq;
  wire [NSlot*XLen-1:0] wb_pc;
  wire [NSlot-1:0] wb_last;
  wire [NSlot*NposW-1:0] wb_npos;
  wire [NSlot*RegW-1:0] wb_rd;
  wire [NSlot-1:0] wb_rd_we;
  wire [NSlot*XLen-1:0] wb_data;
  wire wb_acc_we;
  wire [AccIdxW-1:0] wb_acc;
  wire [AccW-1:0] wb_acc_data;
  wire wb_exc;
  wire [CauseW-1:0] wb_cause;
  wire [XLen-1:0] wb_tval;
  wire wb_wait;
  wire [RegW-1:0] wb_wait_rd;
  wire wb_wait_we;
  wire [XLen-1:0] wb_next_pc;
  wire wb_mret;
  wire wb_wfi;
  wire wb_fencei;
  wire wb_csr_we;
  wire [CsrNumW-1:0] wb_csr_addr;
  wire [XLen-1:0] wb_csr_wdata;
  wire wb_thr;
  wire [XLen-1:0] wb_thr_arg;

  // resolved branch
  wire [SeqW-1:0] br_seq;
  wire br_redirect;
  wire [XLen-1:0] br_next_pc;

  // register bank writes, commits and the debug write of a halted context on port 0
  wire [NCtx*NSlot-1:0] commit_bank_we;
  wire [NCtx*NSlot*RegW-1:0] commit_bank_waddr;
  wire [NCtx*NSlot*XLen-1:0] commit_bank_wdata;
  reg [NCtx*NSlot-1:0] bank_we;
  reg [NCtx*NSlot*RegW-1:0] bank_waddr;
  reg [NCtx*NSlot*XLen-1:0] bank_wdata;

  // debug items: registers, accumulator words and csrs
  wire item_is_reg = item_sel[15:5] == 11'd0;
  wire item_is_acc = item_sel[15:3] == SelAcc[15:3];
  wire item_is_csr = item_sel[15:12] == SelCsr[15:12];
  wire [AccIdxW-1:0] item_acc = item_sel[AccIdxW:1];
  wire item_acc_high = item_sel[0];
  wire [XLen-1:0] dbg_reg_rdata;
  wire [NCtx*AccW-1:0] dbg_acc_all;
  wire [AccW-1:0] dbg_acc_rdata = dbg_acc_all[item_ctx*AccW+:AccW];
  wire [XLen-1:0] dbg_csr_rdata;
  wire dbg_csr_illegal;
  wire item_reg_we = item_write && item_is_reg;
  wire item_acc_we = item_write && item_is_acc;
  wire [AccW-1:0] item_acc_new = item_acc_high ? {item_wdata[AccW-XLen-1:0], dbg_acc_rdata[XLen-1:0]}
      : {dbg_acc_rdata[AccW-1:XLen], item_wdata};

  integer bank_index;

  always @(*) begin
    bank_we = commit_bank_we;
    bank_waddr = commit_bank_waddr;
    bank_wdata = commit_bank_wdata;
    for (bank_index = 0; bank_index < NCtx; bank_index = bank_index + 1) begin
      if (item_reg_we && (item_ctx == bank_index[CtxW-1:0])) begin
        bank_we[bank_index*NSlot] = 1'b1;
        bank_waddr[bank_index*NSlot*RegW+:RegW] = item_sel[RegW-1:0];
        bank_wdata[bank_index*NSlot*XLen+:XLen] = item_wdata;
      end
    end
  end

  assign item_rdata = item_is_reg ? dbg_reg_rdata
      : item_is_acc ? (item_acc_high ? {{(2 * XLen - AccW) {1'b0}}, dbg_acc_rdata[AccW-1:XLen]}
                                     : dbg_acc_rdata[XLen-1:0])
      : item_is_csr ? dbg_csr_rdata : {XLen{1'b0}};
  assign item_err = item_valid && !(item_is_reg || item_is_acc || (item_is_csr && !dbg_csr_illegal));

  // forwarding sources
  wire [NCtx*NSlot-1:0] hold_valid;
  wire [NCtx*NSlot*RegW-1:0] hold_rd;
  wire [NCtx*SeqW-1:0] hold_seq;
  wire [NCtx*NSlot*XLen-1:0] hold_data;
  wire [NCtx-1:0] hold_acc_valid;
  wire [NCtx*AccIdxW-1:0] hold_acc;
  wire [NCtx*AccW-1:0] hold_acc_data;
  reg [NAlu-1:0] ex2_fwd_valid;
  reg [NAlu*RegW-1:0] ex2_alu_rd;
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  reg [UopW-1:0] ex2_alu_uop;
  /* verilator lint_on UNUSEDSIGNAL */

  integer alu_slot;

  always @(*) begin
    for (alu_slot = 0; alu_slot < NAlu; alu_slot = alu_slot + 1) begin
      ex2_alu_uop = ex2_uop[alu_slot*UopW+:UopW];
      ex2_fwd_valid[alu_slot] = ex2_valid[alu_slot] && ex2_alu_uop[`DKD_UOP_RD_WE];
      ex2_alu_rd[alu_slot*RegW+:RegW] = ex2_alu_uop[`DKD_UOP_RD];
    end
  end

  dkd_pipe_rd u_pipe_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .is_valid     (is_valid),
      .is_ctx       (is_ctx),
      .is_pos       (is_pos),
      .is_uop       (is_uop),
      .is_pc        (is_pc),
      .is_seq       (is_seq),
      .is_first     (is_first),
      .is_last      (is_last),
      .is_npos      (is_npos),
      .is_pred_pc   (is_pred_pc[LsSlot*XLen+:XLen]),
      .is_pred_info (is_pred_info[LsSlot*PredW+:PredW]),
      .fe_head_uop  (fe_head_uop),
      .fl_kill_all  (fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq       (fl_seq),
      .bank_we      (bank_we),
      .bank_waddr   (bank_waddr),
      .bank_wdata   (bank_wdata),
      .dbg_rd_valid (item_valid && item_is_reg),
      .dbg_rd_ctx   (item_ctx),
      .dbg_rd_addr  (item_sel[RegW-1:0]),
      .dbg_rd_data  (dbg_reg_rdata),
      .ex2_fwd_valid(ex2_fwd_valid),
      .ex2_fwd_ctx  (ex2_ctx[0+:NAlu*CtxW]),
      .ex2_fwd_rd   (ex2_alu_rd),
      .ex2_fwd_seq  (ex2_seq[0+:NAlu*SeqW]),
      .ex2_fwd_data (ex2_result[0+:NAlu*XLen]),
      .wb_fwd_valid (wb_valid & wb_rd_we),
      .wb_fwd_ctx   (wb_ctx),
      .wb_fwd_rd    (wb_rd),
      .wb_fwd_seq   (wb_seq),
      .wb_fwd_data  (wb_data),
      .hold_valid   (hold_valid),
      .hold_rd      (hold_rd),
      .hold_seq     (hold_seq),
      .hold_data    (hold_data),
      .rd_valid     (rd_valid),
      .rd_ctx       (rd_ctx),
      .rd_seq       (rd_seq),
      .ex1_valid    (ex1_valid),
      .ex1_ctx      (ex1_ctx),
      .ex1_pos      (ex1_pos),
      .ex1_uop      (ex1_uop),
      .ex1_pc       (ex1_pc),
      .ex1_seq      (ex1_seq),
      .ex1_last     (ex1_last),
      .ex1_npos     (ex1_npos),
      .ex1_pred_pc  (ex1_pred_pc),
      .ex1_pred_info(ex1_pred_info),
      .ex1_br_target(ex1_br_target),
      .ex1_rs1      (op_rs1),
      .ex1_rs2      (op_rs2)
  );

  // ex1
  wire [NSlot-1:0] ex1_live;

  dkd_pipe_ex1 u_pipe_ex1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .ex1_valid        (ex1_valid),
      .ex1_ctx          (ex1_ctx),
      .ex1_pos          (ex1_pos),
      .ex1_uop          (ex1_uop),
      .ex1_pc           (ex1_pc),
      .ex1_seq          (ex1_seq),
      .ex1_last         (ex1_last),
      .ex1_npos         (ex1_npos),
      .ex1_pred_pc      (ex1_pred_pc),
      .ex1_pred_info    (ex1_pred_info),
      .ex1_br_target    (ex1_br_target),
      .ex1_rs1          (op_rs1),
      .ex1_rs2          (op_rs2),
      .ex1_live         (ex1_live),
      .wb_kill_all      (wb_kill_all),
      .wb_kill_young    (wb_kill_young),
      .wb_kill_seq      (wb_kill_seq),
      .fl_kill_all      (fl_kill_all),
      .fl_kill_young    (fl_kill_young),
      .fl_seq           (fl_seq),
      .primary_ctx      (primary_ctx),
      .primary_valid    (primary_valid),
      .bp_upd_valid     (bp_upd_valid),
      .bp_upd_ctx       (bp_upd_ctx),
      .bp_upd_pc        (bp_upd_pc),
      .bp_upd_taken     (bp_upd_taken),
      .bp_upd_target    (bp_upd_target),
      .bp_upd_is_call   (bp_upd_is_call),
      .bp_upd_is_ret    (bp_upd_is_ret),
      .bp_upd_is_cond   (bp_upd_is_cond),
      .bp_upd_mispredict(bp_upd_mispredict),
      .bp_upd_info      (bp_upd_info),
      .br_seq           (br_seq),
      .br_redirect      (br_redirect),
      .br_next_pc       (br_next_pc),
      .ls_valid         (ls_valid),
      .ls_ctx           (ls_ctx),
      .ls_seq           (ls_seq),
      .ls_op            (ls_op),
      .ls_cmo           (ls_cmo),
      .ls_base          (ls_base),
      .ls_imm           (ls_imm),
      .ls_wdata         (ls_wdata),
      .ls_primary       (ls_primary),
      .ex2_valid        (ex2_valid),
      .ex2_ctx          (ex2_ctx),
      .ex2_pos          (ex2_pos),
      .ex2_uop          (ex2_uop),
      .ex2_pc           (ex2_pc),
      .ex2_seq          (ex2_seq),
      .ex2_last         (ex2_last),
      .ex2_npos         (ex2_npos),
      .ex2_result       (ex2_result),
      .ex2_arg          (ex2_arg),
      .ex2_br_misalign  (ex2_br_misalign),
      .ex2_br_next_pc   (ex2_br_next_pc)
  );

  // mac stage 1 and divider start
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] ex1_uop2 = ex1_uop[MacSlot*UopW+:UopW];
  wire [FuW-1:0] ex1_fu2 = ex1_uop2[`DKD_UOP_FU];
  wire [CtxW-1:0] ex1_ctx2 = ex1_ctx[MacSlot*CtxW+:CtxW];
  wire [XLen-1:0] ex1_imm2 = ex1_uop2[`DKD_UOP_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire ex1_mac = ex1_live[MacSlot] && ((ex1_fu2 == `DKD_FU_MAC) || (ex1_fu2 == `DKD_FU_MUL));
  wire [XLen-1:0] mac_rd_data;
  wire [AccW-1:0] mac_acc_data;
  wire [AccW-1:0] mac_acc_in;

  dkd_mac u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .ex1_valid   (ex1_mac),
      .ex1_fu_mul  (ex1_fu2 == `DKD_FU_MUL),
      .ex1_op      (ex1_uop2[`DKD_UOP_OP]),
      .ex1_a       (op_rs1[MacSlot*XLen+:XLen]),
      .ex1_b       (op_rs2[MacSlot*XLen+:XLen]),
      .ex1_shamt   (ex1_imm2[ShamtW-1:0]),
      .ex2_acc_in  (mac_acc_in),
      .ex2_rd_data (mac_rd_data),
      .ex2_acc_data(mac_acc_data)
  );

  wire [NCtx-1:0] res_valid;
  wire [NCtx*XLen-1:0] res_data;
  wire [NCtx*RegW-1:0] res_rd;
  wire [NCtx-1:0] res_ack;

  // a divide into x0 has no effect, so it is not started
  wire div_start = ex1_live[MacSlot] && (ex1_fu2 == `DKD_FU_DIV) && ex1_uop2[`DKD_UOP_RD_WE];

  dkd_div u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (div_start),
      .start_ctx    (ex1_ctx2),
      .start_seq    (ex1_seq[MacSlot*SeqW+:SeqW]),
      .start_op     (ex1_uop2[`DKD_UOP_OP]),
      .start_a      (op_rs1[MacSlot*XLen+:XLen]),
      .start_b      (op_rs2[MacSlot*XLen+:XLen]),
      .start_rd     (ex1_uop2[`DKD_UOP_RD]),
      .start_primary(primary_valid && (primary_ctx == ex1_ctx2)),
      .fl_kill_all  (fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq       (fl_seq),
      .cm_valid     (cm_valid),
      .cm_seq       (cm_seq),
      .cancel       (div_cancel),
      .res_valid    (res_valid),
      .res_data     (res_data),
      .res_rd       (res_rd),
      .res_ack      (res_ack),
      .div_busy     (div_busy)
  );


  // ex2
  wire [NCtx*2-1:0] priv;
  wire [CtxW-1:0] csr_rd_ctx;
  wire [CsrNumW-1:0] csr_rd_addr;
  wire [1:0] csr_rd_priv;
  wire csr_rd_write;
  wire [XLen-1:0] csr_rdata;
  wire csr_illegal;
  wire [NCtx-1:0] commit_acc_we;
  wire [NCtx*AccIdxW-1:0] commit_acc_waddr;
  wire [NCtx*AccW-1:0] commit_acc_wdata;
  reg [NCtx-1:0] acc_we;
  reg [NCtx*AccIdxW-1:0] acc_waddr;
  reg [NCtx*AccW-1:0] acc_wdata;
  integer acc_index;

  always @(*) begin
    acc_we = commit_acc_we;
    acc_waddr = commit_acc_waddr;
    acc_wdata = commit_acc_wdata;
    for (acc_index = 0; acc_index < NCtx; acc_index = acc_index + 1) begin
      if (item_acc_we && (item_ctx == acc_index[CtxW-1:0])) begin
        acc_we[acc_index] = 1'b1;
        acc_waddr[acc_index*AccIdxW+:AccIdxW] = item_acc;
        acc_wdata[acc_index*AccW+:AccW] = item_acc_new;
      end
    end
  end

  dkd_pipe_ex2 u_pipe_ex2 (
      .clk(clk),
      .rst_n(rst_n),
      .ex2_valid(ex2_valid),
      .ex2_ctx(ex2_ctx),
      .ex2_pos(ex2_pos),
      .ex2_uop(ex2_uop),
      .ex2_pc(ex2_pc),
      .ex2_seq(ex2_seq),
      .ex2_last(ex2_last),
      .ex2_npos(ex2_npos),
      .ex2_result(ex2_result),
      .ex2_arg(ex2_arg),
      .ex2_br_misalign(ex2_br_misalign),
      .ex2_br_next_pc(ex2_br_next_pc),
      .fl_kill_all(fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq(fl_seq),
      .mac_rd_data(mac_rd_data),
      .mac_acc_data(mac_acc_data),
      .mac_acc_in(mac_acc_in),
      .ls_ex2_done(ls_ex2_done),
      .ls_ex2_rdata(ls_ex2_rdata),
      .ls_ex2_wait(ls_ex2_wait),
      .ls_ex2_fault(ls_ex2_fault),
      .ls_ex2_cause(ls_ex2_cause),
      .ls_ex2_tval(ls_ex2_tval),
      .priv(priv),
      .csr_rd_ctx(csr_rd_ctx),
      .csr_rd_addr(csr_rd_addr),
      .csr_rd_priv(csr_rd_priv),
      .csr_rd_write(csr_rd_write),
      .csr_rdata(csr_rdata),
      .csr_illegal(csr_illegal),
      .acc_we(acc_we),
      .acc_waddr(acc_waddr),
      .acc_wdata(acc_wdata),
      .dbg_acc_index(item_acc),
      .dbg_acc_data(dbg_acc_all),
      .hold_acc_valid(hold_acc_valid),
      .hold_acc(hold_acc),
      .hold_acc_data(hold_acc_data),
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
      .wb_thr_op(thr_op),
      .wb_thr_arg(wb_thr_arg),
      .wb_thr_prio(thr_prio)
  );

  // csr file
  wire [NCtx*XLen-1:0] mepc;
  wire [NCtx*XLen-1:0] mtvec;
  wire [NCtx-1:0] mstatus_mie;
  wire [NCtx*XLen-1:0] mie;
  wire csr_we;
  wire [CtxW-1:0] csr_wctx;
  wire [CsrNumW-1:0] csr_waddr;
  wire [XLen-1:0] csr_wdata;
  wire trap_valid;
  wire [CtxW-1:0] trap_ctx;
  wire [CauseW-1:0] trap_cause;
  wire [XLen-1:0] trap_epc;
  wire [XLen-1:0] trap_tval;
  wire [`DKD_PRIO_W-1:0] trap_irq_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // vectors are formed per context in dkd_trap, and the checker compares them with this one
  wire [XLen-1:0] trap_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mret_valid;
  wire [CtxW-1:0] mret_ctx;

  // trap entries and returns, per context
  genvar t;
  generate
    for (t = 0; t < NCtx; t = t + 1) begin : g_trap_event
      assign trap_event[t] = (trap_valid && (trap_ctx == t)) || (mret_valid && (mret_ctx == t));
    end
  endgenerate

  dkd_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_ctx           (csr_rd_ctx),
      .rd_addr          (csr_rd_addr),
      .rd_priv          (csr_rd_priv),
      .rd_write         (csr_rd_write),
      .rd_data          (csr_rdata),
      .rd_illegal       (csr_illegal),
      .we               (csr_we),
      .wctx             (csr_wctx),
      .waddr            (csr_waddr),
      .wdata            (csr_wdata),
      .trap_valid       (trap_valid),
      .trap_ctx         (trap_ctx),
      .trap_cause       (trap_cause),
      .trap_epc         (trap_epc),
      .trap_tval        (trap_tval),
      .trap_irq_level   (trap_irq_level),
      .vector           (trap_vector),
      .mret_valid       (mret_valid),
      .mret_ctx         (mret_ctx),
      .thread_start     (sched_start_valid & start_thread),
      .thread_prio      (start_prio),
      .thread_mmode     (start_mmode),
      .cnt_retire_pkt   (cnt_retire_pkt),
      .irq_req          (irq_req),
      .loc_sched        (loc_sched),
      .loc_buserr       (loc_buserr),
      .primary_ctx      (primary_ctx),
      .ctx_tid          (ctx_tid),
      .mepc             (mepc),
      .mtvec            (mtvec),
      .mstatus_mie      (mstatus_mie),
      .mie              (mie),
      .priv             (priv),
      .prio             (prio),
      .ctx_level        (ctx_level),
      .ctx_irq_en       (ctx_irq_en),
      .csr_primary_we   (csr_primary_we),
      .csr_primary_wdata(csr_primary_wdata),
      .dbg_valid        (item_valid && item_is_csr),
      .dbg_ctx          (item_ctx),
      .dbg_addr         (item_sel[CsrNumW-1:0]),
      .dbg_write        (item_write),
      .dbg_wdata        (item_wdata),
      .dbg_rdata        (dbg_csr_rdata),
      .dbg_illegal      (dbg_csr_illegal),
      .mpu_fetch_addr   (mpu_fetch_addr),
      .mpu_fetch_fault  (mpu_fetch_fault),
      .mpu_data_addr    (mpu_data_addr),
      .mpu_load_fault   (mpu_load_fault),
      .mpu_store_fault  (mpu_store_fault)
  );

  // thread operation at wb, its operands go to the scheduler
  assign thr_valid = wb_valid[LsSlot] && wb_thr;
  assign thr_ctx   = wb_ctx[LsSlot*CtxW+:CtxW];
  assign thr_rs1   = wb_data[LsSlot*XLen+:XLen];
  assign thr_rs2   = wb_thr_arg;
  assign ctx_priv  = priv;

  // wb
  /* verilator lint_off UNUSEDSIGNAL */
  // retire probe, read by name by the testbench monitor
  wire [NCtx-1:0] rt_valid;
  wire [NCtx*XLen-1:0] rt_pc;
  wire [NCtx*XLen-1:0] rt_next_pc;
  wire [NCtx-1:0] rt_trap;
  wire [NCtx*CauseW-1:0] rt_cause;
  wire [NCtx*XLen-1:0] rt_tval;
  wire [NCtx*NSlot-1:0] rt_we;
  wire [NCtx*NSlot*RegW-1:0] rt_rd;
  wire [NCtx*NSlot*XLen-1:0] rt_wdata;
  wire [NCtx-1:0] rt_acc_we;
  wire [NCtx*AccIdxW-1:0] rt_acc;
  wire [NCtx*AccW-1:0] rt_acc_data;
  wire [NCtx-1:0] rt_irq;
  wire [NCtx-1:0] rt_div_we;
  wire [NCtx*RegW-1:0] rt_div_rd;
  wire [NCtx*XLen-1:0] rt_div_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCtx-1:0] trap_busy;
  reg [NCtx-1:0] stage_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] is_uop2 = is_uop[MacSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */

  dkd_trap u_trap (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .is_valid(is_valid),
      .is_ctx(is_ctx),
      .is_seq(is_seq),
      .is_first(is_first),
      .is_last(is_last),
      .is_div_valid     (is_valid[MacSlot] && (is_uop2[`DKD_UOP_FU] == `DKD_FU_DIV)
                         && is_uop2[`DKD_UOP_RD_WE]),
      .is_div_rd(is_uop2[`DKD_UOP_RD]),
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
      .br_valid(bp_upd_valid),
      .br_ctx(bp_upd_ctx),
      .br_seq(br_seq),
      .br_mispredict(br_redirect),
      .br_next_pc(br_next_pc),
      .ls_wb_done(ls_wb_done),
      .ls_wb_rdata(ls_wb_rdata),
      .ls_wb_fault(ls_wb_fault),
      .ls_wb_cause(ls_wb_cause),
      .ls_wb_tval(ls_wb_tval),
      .ls_wb_irrevocable(ls_wb_irrevocable),
      .ls_wb_go(ls_wb_go),
      .ls_wb_retry(ls_wb_retry),
      .cm_valid(cm_valid),
      .cm_seq(cm_seq),
      .res_valid(res_valid),
      .res_data(res_data),
      .res_rd(res_rd),
      .res_ack(res_ack),
      .irq_req(irq_req),
      .irq_code(irq_code),
      .irq_prio(irq_prio),
      .loc_buserr(loc_buserr),
      .loc_sched(loc_sched),
      .irq_ack(irq_ack),
      .irq_entry(irq_entry),
      .irq_hold(irq_hold),
      .ctx_state(ctx_state),
      .halt_req(halt_req),
      .wake(wake),
      .sched_start_valid(sched_start_valid),
      .sched_start_pc(sched_start_pc),
      .sched_start_thread(start_thread),
      .sched_start_arg(start_arg),
      .thr_done(thr_done),
      .thr_result(thr_result),
      .div_cancel(div_cancel),
      .thr_req(thr_req),
      .irq_ready(irq_ready),
      .primary_ctx(primary_ctx),
      .primary_valid(primary_valid),
      .halt_done(halt_done),
      .wfi_sleep(wfi_sleep),
      .ctx_pc(ctx_pc),
      .mepc(mepc),
      .mtvec(mtvec),
      .mstatus_mie(mstatus_mie),
      .mie(mie),
      .priv(priv),
      .ctx_level(ctx_level),
      .csr_we(csr_we),
      .csr_wctx(csr_wctx),
      .csr_waddr(csr_waddr),
      .csr_wdata(csr_wdata),
      .trap_valid(trap_valid),
      .trap_ctx(trap_ctx),
      .trap_cause(trap_cause),
      .trap_epc(trap_epc),
      .trap_tval(trap_tval),
      .trap_irq_level(trap_irq_level),
      .mret_valid(mret_valid),
      .mret_ctx(mret_ctx),
      .bank_we(commit_bank_we),
      .bank_waddr(commit_bank_waddr),
      .bank_wdata(commit_bank_wdata),
      .acc_we(commit_acc_we),
      .acc_waddr(commit_acc_waddr),
      .acc_wdata(commit_acc_wdata),
      .hold_valid(hold_valid),
      .hold_rd(hold_rd),
      .hold_seq(hold_seq),
      .hold_data(hold_data),
      .hold_acc_valid(hold_acc_valid),
      .hold_acc(hold_acc),
      .hold_acc_data(hold_acc_data),
      .fl_kill_all(fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq(fl_seq),
      .fe_redirect_valid(fe_redirect_valid),
      .fe_redirect_pc(fe_redirect_pc),
      .wb_kill_all(wb_kill_all),
      .wb_kill_young(wb_kill_young),
      .wb_kill_seq(wb_kill_seq),
      .mg_kill_all(mg_kill_all),
      .mg_kill_young(mg_kill_young),
      .mg_kill_seq(mg_kill_seq),
      .mg_redirect(mg_redirect),
      .wb_busy(wb_busy),
      .trap_busy(trap_busy),
      .csr_pend(csr_pend),
      .stage_busy(stage_busy),
      .fe_head_valid(fe_head_valid),
      .fe_head_bp(fe_head_bp),
      .dbg_step(dbg_step),
      .dbg_cfg_ebreak(dbg_cfg_ebreak),
      .dbg_cfg_stepie(dbg_cfg_stepie),
      .halt_event(halt_event),
      .halt_code(halt_code),
      .ctx_quiet(ctx_quiet),
      .trig_skip(trig_skip),
      .trig_skip_seq(trig_skip_seq),
      .cnt_retire_pkt(cnt_retire_pkt),
      .cnt_retire_ops(cnt_retire_ops),
      .rt_valid(rt_valid),
      .rt_pc(rt_pc),
      .rt_next_pc(rt_next_pc),
      .rt_trap(rt_trap),
      .rt_cause(rt_cause),
      .rt_tval(rt_tval),
      .rt_we(rt_we),
      .rt_rd(rt_rd),
      .rt_wdata(rt_wdata),
      .rt_acc_we(rt_acc_we),
      .rt_acc(rt_acc),
      .rt_acc_data(rt_acc_data),
      .rt_irq(rt_irq),
      .rt_div_we(rt_div_we),
      .rt_div_rd(rt_div_rd),
      .rt_div_data(rt_div_data),
      .ic_inval(ic_inval)
  );

  // context has a packet between rd and wb, in hold, waiting or with a csr update queued

  integer busy_slot;

  always @(*) begin
    stage_busy = {NCtx{1'b0}};
    for (busy_slot = 0; busy_slot < NSlot; busy_slot = busy_slot + 1) begin
      if (rd_valid[busy_slot]) begin
        stage_busy[rd_ctx[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
      if (ex1_valid[busy_slot]) begin
        stage_busy[ex1_ctx[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
      if (ex2_valid[busy_slot]) begin
        stage_busy[ex2_ctx[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
      if (wb_valid[busy_slot]) begin
        stage_busy[wb_ctx[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
    end
  end

  assign ctx_serial_busy = stage_busy | trap_busy;

endmodule

