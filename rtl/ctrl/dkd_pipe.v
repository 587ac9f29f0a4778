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
    output wire [             `DKD_NCTX-1:0] cm_valid,
    output wire [  `DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,

    // flush
    output wire [           `DKD_NCTX-1:0] fl_kill_all,
    output wire [           `DKD_NCTX-1:0] fl_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,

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
    input  wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [           `DKD_NCTX-1:0] halt_req,
    input  wire [           `DKD_NCTX-1:0] wake,
    output wire [           `DKD_NCTX-1:0] halt_done,
    output wire [           `DKD_NCTX-1:0] wfi_sleep,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input  wire [           `DKD_NCTX-1:0] sched_start_valid,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    input  wire [          `DKD_CTX_W-1:0] primary_ctx,
    input  wire                            primary_valid,

    // csr values used elsewhere
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] prio,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    output wire [            `DKD_NCTX-1:0] ctx_irq_en,
    output wire                             csr_primary_we,
    output wire [           `DKD_CTX_W-1:0] csr_primary_wdata,
    input  wire [ `DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,

    // counter events
    output wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    output wire [`DKD_NCTX*3-1:0] cnt_retire_ops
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
  localparam integer OpW = `DKD_OP_W;
  localparam integer FuW = `DKD_FU_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer NAlu = 2;
  localparam integer CsrNumW = 12;
  localparam integer ZimmLsb = 12;
  localparam integer ShamtW = 5;
  localparam integer MacSlot = 2;
  localparam integer LsSlot = 3;
  localparam [SeqW-1:0] YoungSpan = 4'd8;
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [RegW-1:0] RegRa = 5'd1;
  localparam [RegW-1:0] RegT0 = 5'd5;

  function automatic younger;
    input [SeqW-1:0] seq;
    input [SeqW-1:0] ref_seq;
    reg [SeqW-1:0] distance;
    begin
      distance = seq - ref_seq;
      younger  = (distance != {SeqW{1'b0}}) && (distance <= YoungSpan);
    end
  endfunction

  // kill by the flush of this cycle
  function automatic killed;
    input [CtxW-1:0] ctx;
    input [SeqW-1:0] seq;
    input [NCtx-1:0] kill_all;
    input [NCtx-1:0] kill_young;
    input [NCtx*SeqW-1:0] kill_seq;
    begin
      killed = kill_all[ctx] || (kill_young[ctx] && younger(seq, kill_seq[ctx*SeqW+:SeqW]));
    end
  endfunction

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

  // stage registers
  reg [NSlot-1:0] ex2_valid_reg;
  reg [NSlot*CtxW-1:0] ex2_ctx_reg;
  reg [NSlot*PosW-1:0] ex2_pos_reg;
  reg [NSlot*UopW-1:0] ex2_uop_reg;
  reg [NSlot*XLen-1:0] ex2_pc_reg;
  reg [NSlot*SeqW-1:0] ex2_seq_reg;
  reg [NSlot-1:0] ex2_last_reg;
  reg [NSlot*NposW-1:0] ex2_npos_reg;
  reg [NSlot*XLen-1:0] ex2_result_reg;
  reg ex2_br_misalign_reg;
  reg [XLen-1:0] ex2_br_next_pc_reg;

  reg [NSlot-1:0] wb_valid_reg;
  reg [NSlot*CtxW-1:0] wb_ctx_reg;
  reg [NSlot*PosW-1:0] wb_pos_reg;
  reg [NSlot*SeqW-1:0] wb_seq_reg;
  reg [NSlot*XLen-1:0] wb_pc_reg;
  reg [NSlot-1:0] wb_last_reg;
  reg [NSlot*NposW-1:0] wb_npos_reg;
  reg [NSlot*RegW-1:0] wb_rd_reg;
  reg [NSlot-1:0] wb_rd_we_reg;
  reg [NSlot*XLen-1:0] wb_data_reg;
  reg wb_acc_we_reg;
  reg [AccIdxW-1:0] wb_acc_reg;
  reg [AccW-1:0] wb_acc_data_reg;
  reg wb_exc_reg;
  reg [CauseW-1:0] wb_cause_reg;
  reg [XLen-1:0] wb_tval_reg;
  reg wb_wait_reg;
  reg [RegW-1:0] wb_wait_rd_reg;
  reg wb_wait_we_reg;
  reg [XLen-1:0] wb_next_pc_reg;
  reg wb_mret_reg;
  reg wb_wfi_reg;
  reg wb_fencei_reg;
  reg wb_csr_we_reg;
  reg [CsrNumW-1:0] wb_csr_addr_reg;
  reg [XLen-1:0] wb_csr_wdata_reg;

  reg br_valid_reg;
  reg [CtxW-1:0] br_ctx_reg;
  reg [SeqW-1:0] br_seq_reg;
  reg [XLen-1:0] br_pc_reg;
  reg br_taken_reg;
  reg [XLen-1:0] br_target_reg;
  reg [XLen-1:0] br_next_pc_reg;
  reg br_is_call_reg;
  reg br_is_ret_reg;
  reg br_is_cond_reg;
  reg br_mispredict_reg;
  reg br_redirect_reg;
  reg [PredW-1:0] br_info_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // each helper reads one field of the uop
  function automatic [RegW-1:0] uop_rd;
    input [UopW-1:0] uop;
    begin
      uop_rd = uop[`DKD_UOP_RD];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // register bank writes
  wire [NCtx*NSlot-1:0] bank_we;
  wire [NCtx*NSlot*RegW-1:0] bank_waddr;
  wire [NCtx*NSlot*XLen-1:0] bank_wdata;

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
      ex2_alu_uop = ex2_uop_reg[alu_slot*UopW+:UopW];
      ex2_fwd_valid[alu_slot] = ex2_valid_reg[alu_slot] && ex2_alu_uop[`DKD_UOP_RD_WE];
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
      .ex2_fwd_valid(ex2_fwd_valid),
      .ex2_fwd_ctx  (ex2_ctx_reg[0+:NAlu*CtxW]),
      .ex2_fwd_rd   (ex2_alu_rd),
      .ex2_fwd_seq  (ex2_seq_reg[0+:NAlu*SeqW]),
      .ex2_fwd_data (ex2_result_reg[0+:NAlu*XLen]),
      .wb_fwd_valid (wb_valid_reg & wb_rd_we_reg),
      .wb_fwd_ctx   (wb_ctx_reg),
      .wb_fwd_rd    (wb_rd_reg),
      .wb_fwd_seq   (wb_seq_reg),
      .wb_fwd_data  (wb_data_reg),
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
  // An operation younger than last cycle's mispredict is in EX1 while the flush
  // is raised, so it is dropped here before it reaches the lsu, divider or bru.
  wire br_flush = br_valid_reg && br_redirect_reg;
  reg [NSlot-1:0] ex1_live;
  reg [CtxW-1:0] live_ctx;
  reg [SeqW-1:0] live_seq;

  integer operand_slot;

  always @(*) begin
    for (operand_slot = 0; operand_slot < NSlot; operand_slot = operand_slot + 1) begin
      live_ctx = ex1_ctx[operand_slot*CtxW+:CtxW];
      live_seq = ex1_seq[operand_slot*SeqW+:SeqW];
      ex1_live[operand_slot] = ex1_valid[operand_slot] &&
          !killed(live_ctx, live_seq, wb_kill_all, wb_kill_young, wb_kill_seq) &&
          !(br_flush && (live_ctx == br_ctx_reg) && younger(live_seq, br_seq_reg));
    end
  end

  // alus
  wire [NAlu*XLen-1:0] alu_result;

  genvar lane;
  generate
    for (lane = 0; lane < NAlu; lane = lane + 1) begin : g_alu
      /* verilator lint_off UNUSEDSIGNAL */
      // a stage reads only some fields of the uop
      wire [UopW-1:0] uop = ex1_uop[lane*UopW+:UopW];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [XLen-1:0] op_addr = {ex1_pc[lane*XLen+4+:XLen-4], ex1_pos[lane*PosW+:PosW], 2'b00};
      wire [XLen-1:0] alu_a = uop[`DKD_UOP_PC_SEL] ? op_addr : op_rs1[lane*XLen+:XLen];
      wire [XLen-1:0] alu_b = uop[`DKD_UOP_IMM_SEL] ? uop[`DKD_UOP_IMM] : op_rs2[lane*XLen+:XLen];

      dkd_alu u_alu (
          .op    (uop[`DKD_UOP_OP]),
          .a     (alu_a),
          .b     (alu_b),
          .result(alu_result[lane*XLen+:XLen])
      );
    end
  endgenerate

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
      .res_valid    (res_valid),
      .res_data     (res_data),
      .res_rd       (res_rd),
      .res_ack      (res_ack),
      .div_busy     (div_busy)
  );

  // slot 3: branches and the lsu request
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] ex1_uop3 = ex1_uop[LsSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FuW-1:0] ex1_fu3 = ex1_uop3[`DKD_UOP_FU];
  wire [CtxW-1:0] ex1_ctx3 = ex1_ctx[LsSlot*CtxW+:CtxW];
  wire [XLen-1:0] ex1_pc3 = ex1_pc[LsSlot*XLen+:XLen];
  wire ex1_legal3 = ex1_live[LsSlot] && !ex1_uop3[`DKD_UOP_ILL];
  wire br_valid = ex1_legal3 && (ex1_fu3 == `DKD_FU_BRU);
  wire br_taken;
  wire [XLen-1:0] br_next_pc;
  wire [XLen-1:0] br_link;
  wire br_mispredict;
  wire br_misalign;

  dkd_bru u_bru (
      .op        (ex1_uop3[`DKD_UOP_OP]),
      .rs1       (op_rs1[LsSlot*XLen+:XLen]),
      .rs2       (op_rs2[LsSlot*XLen+:XLen]),
      .pkt_pc    (ex1_pc3),
      .imm       (ex1_uop3[`DKD_UOP_IMM]),
      .pred_pc   (ex1_pred_pc),
      .taken     (br_taken),
      .next_pc   (br_next_pc),
      .link      (br_link),
      .mispredict(br_mispredict),
      .misalign  (br_misalign)
  );

  wire br_jump = (ex1_uop3[`DKD_UOP_OP] == `DKD_BRU_JAL) || (ex1_uop3[`DKD_UOP_OP] == `DKD_BRU_JALR);
  wire [RegW-1:0] br_rd = ex1_uop3[`DKD_UOP_RD_WE] ? ex1_uop3[`DKD_UOP_RD] : {RegW{1'b0}};
  wire [RegW-1:0] br_rs1 = ex1_uop3[`DKD_UOP_RS1];
  wire br_rd_link = (br_rd == RegRa) || (br_rd == RegT0);
  wire br_rs1_link = (br_rs1 == RegRa) || (br_rs1 == RegT0);

  // resolved branch, registered
  // The flush and redirect of a mispredict leave one cycle after EX1 to keep the
  // bru compare off the kill path. The update goes with them, because fetch
  // repairs its history and return stack in the cycle of the redirect.
  always @(posedge clk) begin
    if (!rst_n) begin
      br_valid_reg <= 1'b0;
    end else begin
      br_valid_reg <= br_valid;
    end
  end

  always @(posedge clk) begin
    br_ctx_reg <= ex1_ctx3;
    br_seq_reg <= ex1_seq[LsSlot*SeqW+:SeqW];
    br_pc_reg <= ex1_pc3;
    br_taken_reg <= br_taken;
    br_target_reg <= br_taken ? br_next_pc : ex1_br_target;
    br_next_pc_reg <= br_next_pc;
    br_is_call_reg <= br_jump && br_rd_link;
    br_is_ret_reg <= (ex1_uop3[`DKD_UOP_OP] == `DKD_BRU_JALR) && br_rs1_link && !br_rd_link;
    br_is_cond_reg <= !br_jump;
    br_mispredict_reg <= br_mispredict;
    br_redirect_reg <= br_mispredict && !br_misalign;
    br_info_reg <= ex1_pred_info;
  end

  assign bp_upd_valid = br_valid_reg;
  assign bp_upd_ctx = br_ctx_reg;
  assign bp_upd_pc = br_pc_reg;
  assign bp_upd_taken = br_taken_reg;
  assign bp_upd_target = br_target_reg;
  assign bp_upd_is_call = br_is_call_reg;
  assign bp_upd_is_ret = br_is_ret_reg;
  assign bp_upd_is_cond = br_is_cond_reg;
  assign bp_upd_mispredict = br_mispredict_reg;
  assign bp_upd_info = br_info_reg;

  // cache maintenance completes here as a no-op, so only loads and stores reach the lsu
  assign ls_valid = ex1_legal3 && (ex1_fu3 == `DKD_FU_LSU);
  assign ls_ctx = ex1_ctx3;
  assign ls_seq = ex1_seq[LsSlot*SeqW+:SeqW];
  assign ls_op = ex1_uop3[`DKD_UOP_OP];
  assign ls_cmo = 1'b0;
  assign ls_base = op_rs1[LsSlot*XLen+:XLen];
  assign ls_imm = ex1_uop3[`DKD_UOP_IMM];
  assign ls_wdata = op_rs2[LsSlot*XLen+:XLen];
  assign ls_primary = primary_valid && (primary_ctx == ex1_ctx3);

  // csr source operand, zimm for the immediate forms
  /* verilator lint_off UNUSEDSIGNAL */
  // zimm is the only part of the immediate used here
  wire [XLen-1:0] ex1_imm3 = ex1_uop3[`DKD_UOP_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire csr_imm_form = ex1_uop3[`DKD_UOP_OP] >= `DKD_CSR_RWI;
  wire [XLen-1:0] csr_src = csr_imm_form ? {{(XLen - RegW) {1'b0}}, ex1_imm3[ZimmLsb+:RegW]}
      : op_rs1[LsSlot*XLen+:XLen];

  reg [NSlot*XLen-1:0] ex1_result;

  always @(*) begin
    ex1_result = {NSlot * XLen{1'b0}};
    ex1_result[0+:NAlu*XLen] = alu_result;
    ex1_result[LsSlot*XLen+:XLen] = (ex1_fu3 == `DKD_FU_CSR) ? csr_src : br_link;
  end

  integer ex1_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_valid_reg <= {NSlot{1'b0}};
    end else begin
      for (ex1_slot = 0; ex1_slot < NSlot; ex1_slot = ex1_slot + 1) begin
        ex2_valid_reg[ex1_slot] <= ex1_valid[ex1_slot] && !killed(
            ex1_ctx[ex1_slot*CtxW+:CtxW],
            ex1_seq[ex1_slot*SeqW+:SeqW],
            fl_kill_all,
            fl_kill_young,
            fl_seq
        );
      end
    end
  end

  always @(posedge clk) begin
    ex2_ctx_reg <= ex1_ctx;
    ex2_pos_reg <= ex1_pos;
    ex2_uop_reg <= ex1_uop;
    ex2_pc_reg <= ex1_pc;
    ex2_seq_reg <= ex1_seq;
    ex2_last_reg <= ex1_last;
    ex2_npos_reg <= ex1_npos;
    ex2_result_reg <= ex1_result;
    ex2_br_misalign_reg <= br_valid && br_misalign;
    ex2_br_next_pc_reg <= (ex1_fu3 == `DKD_FU_BRU) ? br_next_pc : ex1_pc3 + PktBytes;
  end

  // ex2
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] ex2_uop2 = ex2_uop_reg[MacSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CtxW-1:0] ex2_ctx2 = ex2_ctx_reg[MacSlot*CtxW+:CtxW];
  wire [AccIdxW-1:0] ex2_acc = ex2_uop2[`DKD_UOP_ACC];
  wire [FuW-1:0] ex2_fu2 = ex2_uop2[`DKD_UOP_FU];
  wire [NCtx*AccW-1:0] acc_rdata;
  wire [NCtx-1:0] acc_we;
  wire [NCtx*AccIdxW-1:0] acc_waddr;
  wire [NCtx*AccW-1:0] acc_wdata;

  genvar bank;
  generate
    for (bank = 0; bank < NCtx; bank = bank + 1) begin : g_acc
      dkd_accbank u_accbank (
          .clk     (clk),
          .rst_n   (rst_n),
          .rd_index(ex2_acc),
          .rd_data (acc_rdata[bank*AccW+:AccW]),
          .wr_en   (acc_we[bank]),
          .wr_index(acc_waddr[bank*AccIdxW+:AccIdxW]),
          .wr_data (acc_wdata[bank*AccW+:AccW])
      );
    end
  endgenerate

  // accumulator forwarding: wb stage, then hold, then the bank
  wire acc_from_wb = wb_valid_reg[MacSlot] && wb_acc_we_reg
      && (wb_ctx_reg[MacSlot*CtxW+:CtxW] == ex2_ctx2) && (wb_acc_reg == ex2_acc);
  wire acc_from_hold = hold_acc_valid[ex2_ctx2] && (hold_acc[ex2_ctx2*AccIdxW+:AccIdxW] == ex2_acc);

  assign mac_acc_in = acc_from_wb ? wb_acc_data_reg
      : acc_from_hold ? hold_acc_data[ex2_ctx2*AccW+:AccW] : acc_rdata[ex2_ctx2*AccW+:AccW];

  // csr read
  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] ex2_uop3 = ex2_uop_reg[LsSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FuW-1:0] ex2_fu3 = ex2_uop3[`DKD_UOP_FU];
  wire [OpW-1:0] ex2_op3 = ex2_uop3[`DKD_UOP_OP];
  wire [CtxW-1:0] ex2_ctx3 = ex2_ctx_reg[LsSlot*CtxW+:CtxW];
  wire [XLen-1:0] ex2_imm3 = ex2_uop3[`DKD_UOP_IMM];
  wire [1:0] ex2_priv;
  wire [NCtx*2-1:0] priv;
  wire [XLen-1:0] csr_src_reg = ex2_result_reg[LsSlot*XLen+:XLen];
  wire ex2_csr = ex2_fu3 == `DKD_FU_CSR;
  wire csr_set_clear = (ex2_op3 != `DKD_CSR_RW) && (ex2_op3 != `DKD_CSR_RWI);
  wire csr_src_zero = (ex2_op3 >= `DKD_CSR_RWI) ? (ex2_imm3[ZimmLsb+:RegW] == {RegW{1'b0}})
      : (ex2_uop3[`DKD_UOP_RS1] == {RegW{1'b0}});
  wire csr_write = ex2_csr && !(csr_set_clear && csr_src_zero);
  wire [XLen-1:0] csr_rdata;
  wire csr_illegal;
  reg [XLen-1:0] csr_new;

  assign ex2_priv = priv[ex2_ctx3*2+:2];

  always @(*) begin
    case (ex2_op3)
      `DKD_CSR_RS, `DKD_CSR_RSI: csr_new = csr_rdata | csr_src_reg;
      `DKD_CSR_RC, `DKD_CSR_RCI: csr_new = csr_rdata & ~csr_src_reg;
      default: csr_new = csr_src_reg;
    endcase
  end

  // slot 3 faults, checked in order of the instruction set
  reg exc3;
  reg [CauseW-1:0] cause3;
  reg [XLen-1:0] tval3;
  wire user_mode = ex2_priv == `DKD_PRIV_U;

  always @(*) begin
    exc3   = 1'b1;
    cause3 = `DKD_EXC_ILLEGAL;
    tval3  = {XLen{1'b0}};
    if (ex2_uop3[`DKD_UOP_ILL]) begin
      cause3 = {{(CauseW - OpW) {1'b0}}, ex2_op3};
      tval3  = ex2_imm3;
    end else begin
      case (ex2_fu3)
        `DKD_FU_THR: exc3 = 1'b1;
        `DKD_FU_CSR: exc3 = csr_illegal;
        `DKD_FU_SYS: begin
          case (ex2_op3)
            `DKD_SYS_ECALL: cause3 = user_mode ? `DKD_EXC_ECALL_U : `DKD_EXC_ECALL_M;
            `DKD_SYS_EBREAK: cause3 = `DKD_EXC_BREAK;
            `DKD_SYS_MRET, `DKD_SYS_WFI: exc3 = user_mode;
            default: exc3 = 1'b0;
          endcase
        end
        `DKD_FU_BRU: begin
          exc3   = ex2_br_misalign_reg;
          cause3 = `DKD_EXC_INSN_MISALIGN;
          tval3  = ex2_br_next_pc_reg;
        end
        `DKD_FU_LSU: begin
          exc3   = ls_ex2_fault;
          cause3 = ls_ex2_cause;
          tval3  = ls_ex2_tval;
        end
        default: exc3 = 1'b0;
      endcase
    end
  end

  wire ex2_sys = (ex2_fu3 == `DKD_FU_SYS) && !ex2_uop3[`DKD_UOP_ILL];
  wire ex2_load_wait = (ex2_fu3 == `DKD_FU_LSU) && ls_ex2_wait && !ls_ex2_fault;

  // wb stage results
  reg [NSlot*XLen-1:0] ex2_wb_data;
  reg [NSlot-1:0] ex2_wb_we;

  integer result_slot;

  always @(*) begin
    for (result_slot = 0; result_slot < NSlot; result_slot = result_slot + 1) begin
      ex2_wb_data[result_slot*XLen+:XLen] = ex2_result_reg[result_slot*XLen+:XLen];
      ex2_wb_we[result_slot] = ex2_uop_reg[result_slot*UopW+`DKD_UOP_RD_WE];
    end
    ex2_wb_data[MacSlot*XLen+:XLen] = mac_rd_data;
    ex2_wb_we[MacSlot] = ex2_uop2[`DKD_UOP_RD_WE] && (ex2_fu2 != `DKD_FU_DIV);
    case (ex2_fu3)
      `DKD_FU_LSU: begin
        ex2_wb_data[LsSlot*XLen+:XLen] = ls_ex2_rdata;
        ex2_wb_we[LsSlot] = ex2_uop3[`DKD_UOP_RD_WE] && ls_ex2_done && !ls_ex2_wait;
      end
      `DKD_FU_CSR: ex2_wb_data[LsSlot*XLen+:XLen] = csr_rdata;
      `DKD_FU_BRU: ex2_wb_data[LsSlot*XLen+:XLen] = ex2_result_reg[LsSlot*XLen+:XLen];
      default: ex2_wb_we[LsSlot] = 1'b0;
    endcase
    if (ex2_uop3[`DKD_UOP_ILL] || exc3) begin
      ex2_wb_we[LsSlot] = 1'b0;
    end
  end

  integer ex2_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= {NSlot{1'b0}};
    end else begin
      for (ex2_slot = 0; ex2_slot < NSlot; ex2_slot = ex2_slot + 1) begin
        wb_valid_reg[ex2_slot] <= ex2_valid_reg[ex2_slot] && !killed(
            ex2_ctx_reg[ex2_slot*CtxW+:CtxW],
            ex2_seq_reg[ex2_slot*SeqW+:SeqW],
            fl_kill_all,
            fl_kill_young,
            fl_seq
        );
      end
    end
  end

  integer wb_slot;

  always @(posedge clk) begin
    wb_ctx_reg  <= ex2_ctx_reg;
    wb_pos_reg  <= ex2_pos_reg;
    wb_seq_reg  <= ex2_seq_reg;
    wb_pc_reg   <= ex2_pc_reg;
    wb_last_reg <= ex2_last_reg;
    wb_npos_reg <= ex2_npos_reg;
    for (wb_slot = 0; wb_slot < NSlot; wb_slot = wb_slot + 1) begin
      wb_rd_reg[wb_slot*RegW+:RegW] <= uop_rd(ex2_uop_reg[wb_slot*UopW+:UopW]);
    end
    wb_rd_we_reg <= ex2_wb_we;
    wb_data_reg <= ex2_wb_data;
    wb_acc_we_reg <= (ex2_fu2 == `DKD_FU_MAC) && ex2_uop2[`DKD_UOP_ACC_WE];
    wb_acc_reg <= ex2_acc;
    wb_acc_data_reg <= mac_acc_data;
    wb_exc_reg <= exc3;
    wb_cause_reg <= cause3;
    wb_tval_reg <= tval3;
    wb_wait_reg <= ex2_load_wait;
    wb_wait_rd_reg <= ex2_uop3[`DKD_UOP_RD];
    wb_wait_we_reg <= ex2_uop3[`DKD_UOP_RD_WE];
    wb_next_pc_reg <= ex2_br_next_pc_reg;
    wb_mret_reg <= ex2_sys && (ex2_op3 == `DKD_SYS_MRET);
    wb_wfi_reg <= ex2_sys && (ex2_op3 == `DKD_SYS_WFI);
    wb_fencei_reg <= ex2_sys && (ex2_op3 == `DKD_SYS_FENCEI);
    wb_csr_we_reg <= csr_write && !csr_illegal;
    wb_csr_addr_reg <= ex2_imm3[CsrNumW-1:0];
    wb_csr_wdata_reg <= csr_new;
  end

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

  dkd_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_ctx           (ex2_ctx3),
      .rd_addr          (ex2_imm3[CsrNumW-1:0]),
      .rd_priv          (ex2_priv),
      .rd_write         (csr_write),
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
      .csr_primary_wdata(csr_primary_wdata)
  );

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
      .wb_valid(wb_valid_reg),
      .wb_ctx(wb_ctx_reg),
      .wb_pos(wb_pos_reg),
      .wb_seq(wb_seq_reg),
      .wb_pc(wb_pc_reg),
      .wb_last(wb_last_reg),
      .wb_npos(wb_npos_reg),
      .wb_rd(wb_rd_reg),
      .wb_rd_we(wb_rd_we_reg),
      .wb_data(wb_data_reg),
      .wb_acc_we(wb_acc_we_reg),
      .wb_acc(wb_acc_reg),
      .wb_acc_data(wb_acc_data_reg),
      .wb_exc(wb_exc_reg),
      .wb_cause(wb_cause_reg),
      .wb_tval(wb_tval_reg),
      .wb_wait(wb_wait_reg),
      .wb_wait_rd(wb_wait_rd_reg),
      .wb_wait_we(wb_wait_we_reg),
      .wb_next_pc(wb_next_pc_reg),
      .wb_mret(wb_mret_reg),
      .wb_wfi(wb_wfi_reg),
      .wb_fencei(wb_fencei_reg),
      .wb_csr_we(wb_csr_we_reg),
      .wb_csr_addr(wb_csr_addr_reg),
      .wb_csr_wdata(wb_csr_wdata_reg),
      .br_valid(br_valid_reg),
      .br_ctx(br_ctx_reg),
      .br_seq(br_seq_reg),
      .br_mispredict(br_redirect_reg),
      .br_next_pc(br_next_pc_reg),
      .ls_wb_done(ls_wb_done),
      .ls_wb_rdata(ls_wb_rdata),
      .ls_wb_fault(ls_wb_fault),
      .ls_wb_cause(ls_wb_cause),
      .ls_wb_tval(ls_wb_tval),
      .ls_wb_irrevocable(ls_wb_irrevocable),
      .ls_wb_go(ls_wb_go),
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
      .bank_we(bank_we),
      .bank_waddr(bank_waddr),
      .bank_wdata(bank_wdata),
      .acc_we(acc_we),
      .acc_waddr(acc_waddr),
      .acc_wdata(acc_wdata),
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
      .wb_busy(wb_busy),
      .trap_busy(trap_busy),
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
      .rt_div_data(rt_div_data)
  );

  // context has a packet between rd and wb, in hold, waiting or with a csr update queued
  reg [NCtx-1:0] stage_busy;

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
      if (ex2_valid_reg[busy_slot]) begin
        stage_busy[ex2_ctx_reg[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
      if (wb_valid_reg[busy_slot]) begin
        stage_busy[wb_ctx_reg[busy_slot*CtxW+:CtxW]] = 1'b1;
      end
    end
  end

  assign ctx_serial_busy = stage_busy | trap_busy;

endmodule
