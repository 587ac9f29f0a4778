`include "dkd_defs.vh"

module dkd_pipe_ex2 (
    input wire clk,
    input wire rst_n,

    // ex2 stage
    input wire [           `DKD_NSLOT-1:0] ex2_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] ex2_ctx,
    input wire [         `DKD_NSLOT*2-1:0] ex2_pos,
    input wire [`DKD_NSLOT*`DKD_UOP_W-1:0] ex2_uop,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex2_pc,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] ex2_seq,
    input wire [           `DKD_NSLOT-1:0] ex2_last,
    input wire [         `DKD_NSLOT*3-1:0] ex2_npos,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex2_result,
    input wire [            `DKD_XLEN-1:0] ex2_arg,
    input wire                             ex2_br_misalign,
    input wire [            `DKD_XLEN-1:0] ex2_br_next_pc,

    // flush
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,

    // mac
    input  wire [ `DKD_XLEN-1:0] mac_rd_data,
    input  wire [`DKD_ACC_W-1:0] mac_acc_data,
    output wire [`DKD_ACC_W-1:0] mac_acc_in,

    // lsu response
    input wire                    ls_ex2_done,
    input wire [   `DKD_XLEN-1:0] ls_ex2_rdata,
    input wire                    ls_ex2_wait,
    input wire                    ls_ex2_fault,
    input wire [`DKD_CAUSE_W-1:0] ls_ex2_cause,
    input wire [   `DKD_XLEN-1:0] ls_ex2_tval,

    // csr read
    input  wire [`DKD_NCTX*2-1:0] priv,
    output wire [ `DKD_CTX_W-1:0] csr_rd_ctx,
    output wire [           11:0] csr_rd_addr,
    output wire [            1:0] csr_rd_priv,
    output wire                   csr_rd_write,
    input  wire [  `DKD_XLEN-1:0] csr_rdata,
    input  wire                   csr_illegal,

    // accumulator writes and hold registers
    input  wire [                  `DKD_NCTX-1:0] acc_we,
    input  wire [`DKD_NCTX*$clog2(`DKD_NACC)-1:0] acc_waddr,
    input  wire [       `DKD_NCTX*`DKD_ACC_W-1:0] acc_wdata,
    input  wire [          $clog2(`DKD_NACC)-1:0] dbg_acc_index,
    output wire [       `DKD_NCTX*`DKD_ACC_W-1:0] dbg_acc_data,
    input  wire [                  `DKD_NCTX-1:0] hold_acc_valid,
    input  wire [`DKD_NCTX*$clog2(`DKD_NACC)-1:0] hold_acc,
    input  wire [       `DKD_NCTX*`DKD_ACC_W-1:0] hold_acc_data,

    // wb stage
    output wire [           `DKD_NSLOT-1:0] wb_valid,
    output wire [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    output wire [         `DKD_NSLOT*2-1:0] wb_pos,
    output wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    output wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    output wire [           `DKD_NSLOT-1:0] wb_last,
    output wire [         `DKD_NSLOT*3-1:0] wb_npos,
    output wire [         `DKD_NSLOT*5-1:0] wb_rd,
    output wire [           `DKD_NSLOT-1:0] wb_rd_we,
    output wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_data,
    output wire                             wb_acc_we,
    output wire [    $clog2(`DKD_NACC)-1:0] wb_acc,
    output wire [           `DKD_ACC_W-1:0] wb_acc_data,
    output wire                             wb_exc,
    output wire [         `DKD_CAUSE_W-1:0] wb_cause,
    output wire [            `DKD_XLEN-1:0] wb_tval,
    output wire                             wb_wait,
    output wire [                      4:0] wb_wait_rd,
    output wire                             wb_wait_we,
    output wire [            `DKD_XLEN-1:0] wb_next_pc,
    output wire                             wb_mret,
    output wire                             wb_wfi,
    output wire                             wb_fencei,
    output wire                             wb_csr_we,
    output wire [                     11:0] wb_csr_addr,
    output wire [            `DKD_XLEN-1:0] wb_csr_wdata,
    output wire                             wb_thr,
    output wire [            `DKD_OP_W-1:0] wb_thr_op,
    output wire [            `DKD_XLEN-1:0] wb_thr_arg,
    output wire [          `DKD_PRIO_W-1:0] wb_thr_prio
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer UopW = `DKD_UOP_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer OpW = `DKD_OP_W;
  localparam integer FuW = `DKD_FU_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer CsrNumW = 12;
  localparam integer ZimmLsb = 12;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer AlignW = $clog2(`DKD_PKT_BYTES);
  localparam integer MacSlot = 2;
  localparam integer LsSlot = 3;

  `include "dkd_seq.vh"

  // kill by the flush of this cycle
  `include "dkd_seq_kill.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  // each helper reads one field of the uop
  function automatic [RegW-1:0] uop_rd;
    input [UopW-1:0] uop;
    begin
      uop_rd = uop[`DKD_UOP_RD];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers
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
  reg wb_thr_reg;
  reg [OpW-1:0] wb_thr_op_reg;
  reg [XLen-1:0] wb_thr_arg_reg;
  reg [PrioW-1:0] wb_thr_prio_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] ex2_uop2 = ex2_uop[MacSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CtxW-1:0] ex2_ctx2 = ex2_ctx[MacSlot*CtxW+:CtxW];
  wire [AccIdxW-1:0] ex2_acc = ex2_uop2[`DKD_UOP_ACC];
  wire [FuW-1:0] ex2_fu2 = ex2_uop2[`DKD_UOP_FU];
  wire [NCtx*AccW-1:0] acc_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < NCtx; bank = bank + 1) begin : g_acc
      dkd_accbank u_accbank (
          .clk      (clk),
          .rst_n    (rst_n),
          .rd_index (ex2_acc),
          .rd_data  (acc_rdata[bank*AccW+:AccW]),
          .wr_en    (acc_we[bank]),
          .wr_index (acc_waddr[bank*AccIdxW+:AccIdxW]),
          .wr_data  (acc_wdata[bank*AccW+:AccW]),
          .dbg_index(dbg_acc_index),
          .dbg_data (dbg_acc_data[bank*AccW+:AccW])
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
  wire [UopW-1:0] ex2_uop3 = ex2_uop[LsSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FuW-1:0] ex2_fu3 = ex2_uop3[`DKD_UOP_FU];
  wire [OpW-1:0] ex2_op3 = ex2_uop3[`DKD_UOP_OP];
  wire [CtxW-1:0] ex2_ctx3 = ex2_ctx[LsSlot*CtxW+:CtxW];
  wire [XLen-1:0] ex2_imm3 = ex2_uop3[`DKD_UOP_IMM];
  wire [1:0] ex2_priv = priv[ex2_ctx3*2+:2];
  wire [XLen-1:0] csr_src_reg = ex2_result[LsSlot*XLen+:XLen];
  wire ex2_csr = ex2_fu3 == `DKD_FU_CSR;
  wire csr_set_clear = (ex2_op3 != `DKD_CSR_RW) && (ex2_op3 != `DKD_CSR_RWI);
  wire csr_src_zero = (ex2_op3 >= `DKD_CSR_RWI) ? (ex2_imm3[ZimmLsb+:RegW] == {RegW{1'b0}})
      : (ex2_uop3[`DKD_UOP_RS1] == {RegW{1'b0}});
  wire csr_write = ex2_csr && !(csr_set_clear && csr_src_zero);
  reg [XLen-1:0] csr_new;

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
        `DKD_FU_THR: begin
          exc3   = (ex2_op3 == `DKD_THR_CREATE) && (csr_src_reg[AlignW-1:0] != {AlignW{1'b0}});
          cause3 = `DKD_EXC_INSN_MISALIGN;
          tval3  = csr_src_reg;
        end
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
          exc3   = ex2_br_misalign;
          cause3 = `DKD_EXC_INSN_MISALIGN;
          tval3  = ex2_br_next_pc;
        end
        `DKD_FU_LSU: begin
          exc3   = ls_ex2_fault;
          cause3 = ls_ex2_cause;
          tval3  = ls_ex2_tval;
        end
        // the whole-cache operations are for m mode, the others are checked as stores
        `DKD_FU_CMO: begin
          exc3   = (user_mode && (ex2_op3 >= `DKD_CMO_ALL_FIRST)) || ls_ex2_fault;
          cause3 = ls_ex2_fault ? ls_ex2_cause : `DKD_EXC_ILLEGAL;
          tval3  = ls_ex2_fault ? ls_ex2_tval : {XLen{1'b0}};
        end
        default: exc3 = 1'b0;
      endcase
    end
  end

  wire ex2_sys = (ex2_fu3 == `DKD_FU_SYS) && !ex2_uop3[`DKD_UOP_ILL];
  wire ex2_thr = (ex2_fu3 == `DKD_FU_THR) && !ex2_uop3[`DKD_UOP_ILL] && !exc3;
  wire ex2_load_wait = ((ex2_fu3 == `DKD_FU_LSU) || (ex2_fu3 == `DKD_FU_CMO)) && ls_ex2_wait &&
      !ls_ex2_fault;

  // wb stage results
  reg [NSlot*XLen-1:0] ex2_wb_data;
  reg [NSlot-1:0] ex2_wb_we;

  integer result_slot;

  always @(*) begin
    for (result_slot = 0; result_slot < NSlot; result_slot = result_slot + 1) begin
      ex2_wb_data[result_slot*XLen+:XLen] = ex2_result[result_slot*XLen+:XLen];
      ex2_wb_we[result_slot] = ex2_uop[result_slot*UopW+`DKD_UOP_RD_WE];
    end
    ex2_wb_data[MacSlot*XLen+:XLen] = mac_rd_data;
    ex2_wb_we[MacSlot] = ex2_uop2[`DKD_UOP_RD_WE] && (ex2_fu2 != `DKD_FU_DIV);
    case (ex2_fu3)
      `DKD_FU_LSU: begin
        ex2_wb_data[LsSlot*XLen+:XLen] = ls_ex2_rdata;
        ex2_wb_we[LsSlot] = ex2_uop3[`DKD_UOP_RD_WE] && ls_ex2_done && !ls_ex2_wait;
      end
      `DKD_FU_CSR: ex2_wb_data[LsSlot*XLen+:XLen] = csr_rdata;
      `DKD_FU_BRU: ex2_wb_data[LsSlot*XLen+:XLen] = ex2_result[LsSlot*XLen+:XLen];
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
        wb_valid_reg[ex2_slot] <= ex2_valid[ex2_slot] && !killed(
            ex2_ctx[ex2_slot*CtxW+:CtxW],
            ex2_seq[ex2_slot*SeqW+:SeqW],
            fl_kill_all,
            fl_kill_young,
            fl_seq
        );
      end
    end
  end

  integer wb_slot;

  always @(posedge clk) begin
    wb_ctx_reg  <= ex2_ctx;
    wb_pos_reg  <= ex2_pos;
    wb_seq_reg  <= ex2_seq;
    wb_pc_reg   <= ex2_pc;
    wb_last_reg <= ex2_last;
    wb_npos_reg <= ex2_npos;
    for (wb_slot = 0; wb_slot < NSlot; wb_slot = wb_slot + 1) begin
      wb_rd_reg[wb_slot*RegW+:RegW] <= uop_rd(ex2_uop[wb_slot*UopW+:UopW]);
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
    wb_next_pc_reg <= ex2_br_next_pc;
    wb_mret_reg <= ex2_sys && (ex2_op3 == `DKD_SYS_MRET);
    wb_wfi_reg <= ex2_sys && (ex2_op3 == `DKD_SYS_WFI);
    wb_fencei_reg <= (ex2_sys && (ex2_op3 == `DKD_SYS_FENCEI)) ||
        ((ex2_fu3 == `DKD_FU_CMO) && !ex2_uop3[`DKD_UOP_ILL] && (ex2_op3 == `DKD_CMO_IINVALALL));
    wb_csr_we_reg <= csr_write && !csr_illegal;
    wb_csr_addr_reg <= ex2_imm3[CsrNumW-1:0];
    wb_csr_wdata_reg <= csr_new;
    wb_thr_reg <= ex2_thr;
    wb_thr_op_reg <= ex2_op3;
    wb_thr_arg_reg <= ex2_arg;
    wb_thr_prio_reg <= ex2_imm3[PrioW-1:0];
  end

  assign csr_rd_ctx = ex2_ctx3;
  assign csr_rd_addr = ex2_imm3[CsrNumW-1:0];
  assign csr_rd_priv = ex2_priv;
  assign csr_rd_write = csr_write;

  assign wb_valid = wb_valid_reg;
  assign wb_ctx = wb_ctx_reg;
  assign wb_pos = wb_pos_reg;
  assign wb_seq = wb_seq_reg;
  assign wb_pc = wb_pc_reg;
  assign wb_last = wb_last_reg;
  assign wb_npos = wb_npos_reg;
  assign wb_rd = wb_rd_reg;
  assign wb_rd_we = wb_rd_we_reg;
  assign wb_data = wb_data_reg;
  assign wb_acc_we = wb_acc_we_reg;
  assign wb_acc = wb_acc_reg;
  assign wb_acc_data = wb_acc_data_reg;
  assign wb_exc = wb_exc_reg;
  assign wb_cause = wb_cause_reg;
  assign wb_tval = wb_tval_reg;
  assign wb_wait = wb_wait_reg;
  assign wb_wait_rd = wb_wait_rd_reg;
  assign wb_wait_we = wb_wait_we_reg;
  assign wb_next_pc = wb_next_pc_reg;
  assign wb_mret = wb_mret_reg;
  assign wb_wfi = wb_wfi_reg;
  assign wb_fencei = wb_fencei_reg;
  assign wb_csr_we = wb_csr_we_reg;
  assign wb_csr_addr = wb_csr_addr_reg;
  assign wb_csr_wdata = wb_csr_wdata_reg;
  assign wb_thr = wb_thr_reg;
  assign wb_thr_op = wb_thr_op_reg;
  assign wb_thr_arg = wb_thr_arg_reg;
  assign wb_thr_prio = wb_thr_prio_reg;

endmodule
