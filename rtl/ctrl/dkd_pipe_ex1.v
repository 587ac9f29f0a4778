`include "dkd_defs.vh"

module dkd_pipe_ex1 (
    input wire clk,
    input wire rst_n,

    // ex1 stage
    input  wire [           `DKD_NSLOT-1:0] ex1_valid,
    input  wire [`DKD_NSLOT*`DKD_CTX_W-1:0] ex1_ctx,
    input  wire [         `DKD_NSLOT*2-1:0] ex1_pos,
    input  wire [`DKD_NSLOT*`DKD_UOP_W-1:0] ex1_uop,
    input  wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_pc,
    input  wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] ex1_seq,
    input  wire [           `DKD_NSLOT-1:0] ex1_last,
    input  wire [         `DKD_NSLOT*3-1:0] ex1_npos,
    input  wire [            `DKD_XLEN-1:0] ex1_pred_pc,
    input  wire [          `DKD_PRED_W-1:0] ex1_pred_info,
    input  wire [            `DKD_XLEN-1:0] ex1_br_target,
    /* verilator lint_off UNUSEDSIGNAL */
    // slot 2 operands go to the mac and the divider in dkd_pipe
    input  wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_rs1,
    input  wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_rs2,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [           `DKD_NSLOT-1:0] ex1_live,

    // flushes
    input wire [           `DKD_NCTX-1:0] wb_kill_all,
    input wire [           `DKD_NCTX-1:0] wb_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] wb_kill_seq,
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input wire [          `DKD_CTX_W-1:0] primary_ctx,
    input wire                            primary_valid,

    // resolved branch
    output wire                   bp_upd_valid,
    output wire [ `DKD_CTX_W-1:0] bp_upd_ctx,
    output wire [  `DKD_XLEN-1:0] bp_upd_pc,
    output wire                   bp_upd_taken,
    output wire [  `DKD_XLEN-1:0] bp_upd_target,
    output wire                   bp_upd_is_call,
    output wire                   bp_upd_is_ret,
    output wire                   bp_upd_is_cond,
    output wire                   bp_upd_mispredict,
    output wire [`DKD_PRED_W-1:0] bp_upd_info,
    output wire [ `DKD_SEQ_W-1:0] br_seq,
    output wire                   br_redirect,
    output wire [  `DKD_XLEN-1:0] br_next_pc,

    // lsu request
    output wire                  ls_valid,
    output wire [`DKD_CTX_W-1:0] ls_ctx,
    output wire [`DKD_SEQ_W-1:0] ls_seq,
    output wire [ `DKD_OP_W-1:0] ls_op,
    output wire                  ls_cmo,
    output wire [ `DKD_XLEN-1:0] ls_base,
    output wire [ `DKD_XLEN-1:0] ls_imm,
    output wire [ `DKD_XLEN-1:0] ls_wdata,
    output wire                  ls_primary,

    // ex2 stage
    output wire [           `DKD_NSLOT-1:0] ex2_valid,
    output wire [`DKD_NSLOT*`DKD_CTX_W-1:0] ex2_ctx,
    output wire [         `DKD_NSLOT*2-1:0] ex2_pos,
    output wire [`DKD_NSLOT*`DKD_UOP_W-1:0] ex2_uop,
    output wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex2_pc,
    output wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] ex2_seq,
    output wire [           `DKD_NSLOT-1:0] ex2_last,
    output wire [         `DKD_NSLOT*3-1:0] ex2_npos,
    output wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex2_result,
    output wire [            `DKD_XLEN-1:0] ex2_arg,
    output wire                             ex2_br_misalign,
    output wire [            `DKD_XLEN-1:0] ex2_br_next_pc
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer UopW = `DKD_UOP_W;
  localparam integer PredW = `DKD_PRED_W;
  localparam integer FuW = `DKD_FU_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer NAlu = 2;
  localparam integer ZimmLsb = 12;
  localparam integer LsSlot = 3;
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [RegW-1:0] RegRa = 5'd1;
  localparam [RegW-1:0] RegT0 = 5'd5;

  `include "dkd_seq.vh"

  // kill by the flush of this cycle
  `include "dkd_seq_kill.vh"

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
  reg [XLen-1:0] ex2_arg_reg;
  reg ex2_br_misalign_reg;
  reg [XLen-1:0] ex2_br_next_pc_reg;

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

  // An operation younger than last cycle's mispredict is in EX1 while the flush
  // is raised, so it is dropped here before it reaches the lsu, divider or bru.
  wire br_flush = br_valid_reg && br_redirect_reg;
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
      wire [XLen-1:0] alu_a = uop[`DKD_UOP_PC_SEL] ? op_addr : ex1_rs1[lane*XLen+:XLen];
      wire [XLen-1:0] alu_b = uop[`DKD_UOP_IMM_SEL] ? uop[`DKD_UOP_IMM] : ex1_rs2[lane*XLen+:XLen];

      dkd_alu u_alu (
          .op    (uop[`DKD_UOP_OP]),
          .a     (alu_a),
          .b     (alu_b),
          .result(alu_result[lane*XLen+:XLen])
      );
    end
  endgenerate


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
  wire [XLen-1:0] bru_next_pc;
  wire [XLen-1:0] br_link;
  wire br_mispredict;
  wire br_misalign;

  dkd_bru u_bru (
      .op        (ex1_uop3[`DKD_UOP_OP]),
      .rs1       (ex1_rs1[LsSlot*XLen+:XLen]),
      .rs2       (ex1_rs2[LsSlot*XLen+:XLen]),
      .pkt_pc    (ex1_pc3),
      .imm       (ex1_uop3[`DKD_UOP_IMM]),
      .pred_pc   (ex1_pred_pc),
      .taken     (br_taken),
      .next_pc   (bru_next_pc),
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
    br_target_reg <= br_taken ? bru_next_pc : ex1_br_target;
    br_next_pc_reg <= bru_next_pc;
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

  // cache maintenance goes to the lsu with the loads and stores
  assign ls_valid = ex1_legal3 && ((ex1_fu3 == `DKD_FU_LSU) || (ex1_fu3 == `DKD_FU_CMO));
  assign ls_ctx = ex1_ctx3;
  assign ls_seq = ex1_seq[LsSlot*SeqW+:SeqW];
  assign ls_op = ex1_uop3[`DKD_UOP_OP];
  assign ls_cmo = (ex1_fu3 == `DKD_FU_CMO);
  assign ls_base = ex1_rs1[LsSlot*XLen+:XLen];
  assign ls_imm = ex1_uop3[`DKD_UOP_IMM];
  assign ls_wdata = ex1_rs2[LsSlot*XLen+:XLen];
  assign ls_primary = primary_valid && (primary_ctx == ex1_ctx3);

  // csr source operand, zimm for the immediate forms
  /* verilator lint_off UNUSEDSIGNAL */
  // zimm is the only part of the immediate used here
  wire [XLen-1:0] ex1_imm3 = ex1_uop3[`DKD_UOP_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire csr_imm_form = ex1_uop3[`DKD_UOP_OP] >= `DKD_CSR_RWI;
  wire [XLen-1:0] csr_src = csr_imm_form ? {{(XLen - RegW) {1'b0}}, ex1_imm3[ZimmLsb+:RegW]}
      : ex1_rs1[LsSlot*XLen+:XLen];

  reg [NSlot*XLen-1:0] ex1_result;

  always @(*) begin
    ex1_result = {NSlot * XLen{1'b0}};
    ex1_result[0+:NAlu*XLen] = alu_result;
    case (ex1_fu3)
      `DKD_FU_CSR: ex1_result[LsSlot*XLen+:XLen] = csr_src;
      `DKD_FU_THR: ex1_result[LsSlot*XLen+:XLen] = ex1_rs1[LsSlot*XLen+:XLen];
      default: ex1_result[LsSlot*XLen+:XLen] = br_link;
    endcase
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
    ex2_arg_reg <= ex1_rs2[LsSlot*XLen+:XLen];
    ex2_br_misalign_reg <= br_valid && br_misalign;
    ex2_br_next_pc_reg <= (ex1_fu3 == `DKD_FU_BRU) ? bru_next_pc : ex1_pc3 + PktBytes;
  end

  assign br_seq = br_seq_reg;
  assign br_redirect = br_redirect_reg;
  assign br_next_pc = br_next_pc_reg;

  assign ex2_valid = ex2_valid_reg;
  assign ex2_ctx = ex2_ctx_reg;
  assign ex2_pos = ex2_pos_reg;
  assign ex2_uop = ex2_uop_reg;
  assign ex2_pc = ex2_pc_reg;
  assign ex2_seq = ex2_seq_reg;
  assign ex2_last = ex2_last_reg;
  assign ex2_npos = ex2_npos_reg;
  assign ex2_result = ex2_result_reg;
  assign ex2_arg = ex2_arg_reg;
  assign ex2_br_misalign = ex2_br_misalign_reg;
  assign ex2_br_next_pc = ex2_br_next_pc_reg;

endmodule
