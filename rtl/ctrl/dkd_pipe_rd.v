`include "dkd_defs.vh"

module dkd_pipe_rd (
    input wire clk,
    input wire rst_n,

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
    input wire [                      `DKD_XLEN-1:0] is_pred_pc,
    input wire [                    `DKD_PRED_W-1:0] is_pred_info,
    input wire [`DKD_NCTX*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop,

    // flush
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,

    // register bank writes
    input wire [          `DKD_NCTX*`DKD_NSLOT-1:0] bank_we,
    input wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] bank_waddr,
    input wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] bank_wdata,

    // debug read of a halted context on its port 0
    input  wire                  dbg_rd_valid,
    input  wire [`DKD_CTX_W-1:0] dbg_rd_ctx,
    input  wire [           4:0] dbg_rd_addr,
    output wire [ `DKD_XLEN-1:0] dbg_rd_data,

    // forwarding sources
    input wire [                               1:0] ex2_fwd_valid,
    input wire [                  2*`DKD_CTX_W-1:0] ex2_fwd_ctx,
    input wire [                           2*5-1:0] ex2_fwd_rd,
    input wire [                  2*`DKD_SEQ_W-1:0] ex2_fwd_seq,
    input wire [                   2*`DKD_XLEN-1:0] ex2_fwd_data,
    input wire [                    `DKD_NSLOT-1:0] wb_fwd_valid,
    input wire [         `DKD_NSLOT*`DKD_CTX_W-1:0] wb_fwd_ctx,
    input wire [                  `DKD_NSLOT*5-1:0] wb_fwd_rd,
    input wire [         `DKD_NSLOT*`DKD_SEQ_W-1:0] wb_fwd_seq,
    input wire [          `DKD_NSLOT*`DKD_XLEN-1:0] wb_fwd_data,
    input wire [          `DKD_NCTX*`DKD_NSLOT-1:0] hold_valid,
    input wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] hold_rd,
    input wire [          `DKD_NCTX*`DKD_SEQ_W-1:0] hold_seq,
    input wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] hold_data,

    // rd stage
    output wire [           `DKD_NSLOT-1:0] rd_valid,
    output wire [`DKD_NSLOT*`DKD_CTX_W-1:0] rd_ctx,
    output wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] rd_seq,

    // ex1 stage with forwarded operands
    output wire [           `DKD_NSLOT-1:0] ex1_valid,
    output wire [`DKD_NSLOT*`DKD_CTX_W-1:0] ex1_ctx,
    output wire [         `DKD_NSLOT*2-1:0] ex1_pos,
    output wire [`DKD_NSLOT*`DKD_UOP_W-1:0] ex1_uop,
    output wire [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_pc,
    output wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] ex1_seq,
    output wire [           `DKD_NSLOT-1:0] ex1_last,
    output wire [         `DKD_NSLOT*3-1:0] ex1_npos,
    output wire [            `DKD_XLEN-1:0] ex1_pred_pc,
    output wire [          `DKD_PRED_W-1:0] ex1_pred_info,
    output wire [            `DKD_XLEN-1:0] ex1_br_target,
    output reg  [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_rs1,
    output reg  [ `DKD_NSLOT*`DKD_XLEN-1:0] ex1_rs2
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer UopW = `DKD_UOP_W;
  localparam integer PredW = `DKD_PRED_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer NPort = 2 * NSlot;
  localparam integer LsSlot = 3;
  localparam [XLen-1:0] BranchOffset = 32'd12;

  `include "dkd_seq.vh"
  `include "dkd_seq_kill.vh"

  // source register of a uop, x0 when it is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [RegW-1:0] head_src;
    input [UopW-1:0] uop;
    input second;
    begin
      if (!uop[`DKD_UOP_V]) begin
        head_src = {RegW{1'b0}};
      end else if (second) begin
        head_src = uop[`DKD_UOP_RS2_RE] ? uop[`DKD_UOP_RS2] : {RegW{1'b0}};
      end else begin
        head_src = uop[`DKD_UOP_RS1_RE] ? uop[`DKD_UOP_RS1] : {RegW{1'b0}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers
  reg [NSlot-1:0] rd_valid_reg;
  reg [NSlot*CtxW-1:0] rd_ctx_reg;
  reg [NSlot*PosW-1:0] rd_pos_reg;
  reg [NSlot*UopW-1:0] rd_uop_reg;
  reg [NSlot*XLen-1:0] rd_pc_reg;
  reg [NSlot*SeqW-1:0] rd_seq_reg;
  reg [NSlot-1:0] rd_first_reg;
  reg [NSlot-1:0] rd_last_reg;
  reg [NSlot*NposW-1:0] rd_npos_reg;
  reg [XLen-1:0] rd_pred_pc_reg;
  reg [PredW-1:0] rd_pred_info_reg;
  reg [NCtx-1:0] rd_cap_reg;
  reg [NCtx*SeqW-1:0] rd_cap_seq_reg;
  reg [NCtx*NPort*RegW-1:0] rd_cap_src_reg;

  reg [NSlot-1:0] ex1_valid_reg;
  reg [NSlot*CtxW-1:0] ex1_ctx_reg;
  reg [NSlot*PosW-1:0] ex1_pos_reg;
  reg [NSlot*UopW-1:0] ex1_uop_reg;
  reg [NSlot*XLen-1:0] ex1_pc_reg;
  reg [NSlot*SeqW-1:0] ex1_seq_reg;
  reg [NSlot-1:0] ex1_first_reg;
  reg [NSlot-1:0] ex1_last_reg;
  reg [NSlot*NposW-1:0] ex1_npos_reg;
  reg [NSlot*XLen-1:0] ex1_rs1_reg;
  reg [NSlot*XLen-1:0] ex1_rs2_reg;
  reg [XLen-1:0] ex1_pred_pc_reg;
  reg [PredW-1:0] ex1_pred_info_reg;
  reg [XLen-1:0] ex1_br_target_reg;
  reg [NCtx-1:0] ex1_cap_reg;
  reg [NCtx*SeqW-1:0] ex1_cap_seq_reg;
  reg [NCtx*NPort*RegW-1:0] ex1_cap_src_reg;
  reg [NCtx*NPort*XLen-1:0] ex1_cap_val_reg;

  // mg to rd
  integer mg_slot;
  integer mg_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {NSlot{1'b0}};
      rd_cap_reg   <= {NCtx{1'b0}};
    end else begin
      for (mg_slot = 0; mg_slot < NSlot; mg_slot = mg_slot + 1) begin
        rd_valid_reg[mg_slot] <= is_valid[mg_slot] && !killed(
            is_ctx[mg_slot*CtxW+:CtxW],
            is_seq[mg_slot*SeqW+:SeqW],
            fl_kill_all,
            fl_kill_young,
            fl_seq
        );
      end
      for (mg_ctx = 0; mg_ctx < NCtx; mg_ctx = mg_ctx + 1) begin
        rd_cap_reg[mg_ctx] <= 1'b0;
        for (mg_slot = 0; mg_slot < NSlot; mg_slot = mg_slot + 1) begin
          if (is_valid[mg_slot] && (is_ctx[mg_slot*CtxW+:CtxW] == mg_ctx[CtxW-1:0]) && is_first[mg_slot]
              && !is_last[mg_slot]) begin
            rd_cap_reg[mg_ctx] <= 1'b1;
          end
        end
      end
    end
  end

  integer head_slot;
  integer head_ctx;
  integer head_pos;

  always @(posedge clk) begin
    rd_ctx_reg <= is_ctx;
    rd_pos_reg <= is_pos;
    rd_uop_reg <= is_uop;
    rd_pc_reg <= is_pc;
    rd_seq_reg <= is_seq;
    rd_first_reg <= is_first;
    rd_last_reg <= is_last;
    rd_npos_reg <= is_npos;
    rd_pred_pc_reg <= is_pred_pc;
    rd_pred_info_reg <= is_pred_info;
    for (head_ctx = 0; head_ctx < NCtx; head_ctx = head_ctx + 1) begin
      for (head_slot = 0; head_slot < NSlot; head_slot = head_slot + 1) begin
        if (is_valid[head_slot] && (is_ctx[head_slot*CtxW+:CtxW] == head_ctx[CtxW-1:0]) && is_first[head_slot]) begin
          rd_cap_seq_reg[head_ctx*SeqW+:SeqW] <= is_seq[head_slot*SeqW+:SeqW];
        end
      end
      for (head_pos = 0; head_pos < NSlot; head_pos = head_pos + 1) begin
        rd_cap_src_reg[(head_ctx*NPort+2*head_pos)*RegW+:RegW] <= head_src(
            fe_head_uop[(head_ctx*NSlot+head_pos)*UopW+:UopW], 1'b0
        );
        rd_cap_src_reg[(head_ctx*NPort+2*head_pos+1)*RegW+:RegW] <= head_src(
            fe_head_uop[(head_ctx*NSlot+head_pos)*UopW+:UopW], 1'b1
        );
      end
    end
  end

  // read addresses per bank port, the whole packet when capturing
  reg [NCtx*NPort*RegW-1:0] bank_raddr;
  wire [NCtx*NPort*XLen-1:0] bank_rdata;

  integer addr_slot;
  integer addr_ctx;

  always @(*) begin
    addr_slot  = 0;
    bank_raddr = {NCtx * NPort * RegW{1'b0}};
    for (addr_ctx = 0; addr_ctx < NCtx; addr_ctx = addr_ctx + 1) begin
      if (rd_cap_reg[addr_ctx]) begin
        bank_raddr[addr_ctx*NPort*RegW+:NPort*RegW] = rd_cap_src_reg[addr_ctx*NPort*RegW+:NPort*RegW];
      end else begin
        for (addr_slot = 0; addr_slot < NSlot; addr_slot = addr_slot + 1) begin
          if (rd_valid_reg[addr_slot] && (rd_ctx_reg[addr_slot*CtxW+:CtxW] == addr_ctx[CtxW-1:0])) begin
            bank_raddr[(addr_ctx*NPort+2*rd_pos_reg[addr_slot*PosW+:PosW])*RegW+:RegW] =
                head_src(rd_uop_reg[addr_slot*UopW+:UopW], 1'b0);
            bank_raddr[(addr_ctx*NPort+2*rd_pos_reg[addr_slot*PosW+:PosW]+1)*RegW+:RegW] =
                head_src(rd_uop_reg[addr_slot*UopW+:UopW], 1'b1);
          end
        end
      end
      if (dbg_rd_valid && (dbg_rd_ctx == addr_ctx[CtxW-1:0])) begin
        bank_raddr[addr_ctx*NPort*RegW+:RegW] = dbg_rd_addr;
      end
    end
  end

  assign dbg_rd_data = bank_rdata[{dbg_rd_ctx, {$clog2(NPort) {1'b0}}}*XLen+:XLen];

  genvar bank;
  generate
    for (bank = 0; bank < NCtx; bank = bank + 1) begin : g_bank
      dkd_regbank u_regbank (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_addr(bank_raddr[bank*NPort*RegW+:NPort*RegW]),
          .rd_data(bank_rdata[bank*NPort*XLen+:NPort*XLen]),
          .wr_en  (bank_we[bank*NSlot+:NSlot]),
          .wr_addr(bank_waddr[bank*NSlot*RegW+:NSlot*RegW]),
          .wr_data(bank_wdata[bank*NSlot*XLen+:NSlot*XLen])
      );
    end
  endgenerate

  // operand values by slot
  reg [NSlot*XLen-1:0] rd_rs1;
  reg [NSlot*XLen-1:0] rd_rs2;

  integer read_slot;

  always @(*) begin
    for (read_slot = 0; read_slot < NSlot; read_slot = read_slot + 1) begin
      rd_rs1[read_slot*XLen+:XLen] = bank_rdata[{rd_ctx_reg[read_slot*CtxW+:CtxW],
                                            rd_pos_reg[read_slot*PosW+:PosW], 1'b0}*XLen+:XLen];
      rd_rs2[read_slot*XLen+:XLen] = bank_rdata[{rd_ctx_reg[read_slot*CtxW+:CtxW],
                                            rd_pos_reg[read_slot*PosW+:PosW], 1'b1}*XLen+:XLen];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // a stage reads only some fields of the uop
  wire [UopW-1:0] rd_uop3 = rd_uop_reg[LsSlot*UopW+:UopW];
  /* verilator lint_on UNUSEDSIGNAL */

  // rd to ex1
  integer rd_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_valid_reg <= {NSlot{1'b0}};
      ex1_cap_reg   <= {NCtx{1'b0}};
    end else begin
      for (rd_slot = 0; rd_slot < NSlot; rd_slot = rd_slot + 1) begin
        ex1_valid_reg[rd_slot] <= rd_valid_reg[rd_slot] && !killed(
            rd_ctx_reg[rd_slot*CtxW+:CtxW],
            rd_seq_reg[rd_slot*SeqW+:SeqW],
            fl_kill_all,
            fl_kill_young,
            fl_seq
        );
      end
      ex1_cap_reg <= rd_cap_reg & ~fl_kill_all;
    end
  end

  always @(posedge clk) begin
    ex1_ctx_reg <= rd_ctx_reg;
    ex1_pos_reg <= rd_pos_reg;
    ex1_uop_reg <= rd_uop_reg;
    ex1_pc_reg <= rd_pc_reg;
    ex1_seq_reg <= rd_seq_reg;
    ex1_first_reg <= rd_first_reg;
    ex1_last_reg <= rd_last_reg;
    ex1_npos_reg <= rd_npos_reg;
    ex1_rs1_reg <= rd_rs1;
    ex1_rs2_reg <= rd_rs2;
    ex1_pred_pc_reg <= rd_pred_pc_reg;
    ex1_pred_info_reg <= rd_pred_info_reg;
    ex1_br_target_reg <= rd_pc_reg[LsSlot*XLen+:XLen] + BranchOffset + rd_uop3[`DKD_UOP_IMM];
    ex1_cap_seq_reg <= rd_cap_seq_reg;
    ex1_cap_src_reg <= rd_cap_src_reg;
    ex1_cap_val_reg <= bank_rdata;
  end

  // ex1 forwarding
  reg [NPort*CtxW-1:0] byp_ctx;
  reg [NPort*RegW-1:0] byp_reg;
  reg [NPort*SeqW-1:0] byp_seq;
  reg [NPort*XLen-1:0] byp_base;
  wire [NPort*XLen-1:0] byp_data;
  reg [NCtx*NPort*CtxW-1:0] cap_byp_ctx;
  reg [NCtx*NPort*SeqW-1:0] cap_byp_seq;
  wire [NCtx*NPort*XLen-1:0] cap_byp_data;

  integer fwd_slot;
  integer fwd_ctx;
  integer fwd_port;

  always @(*) begin
    for (fwd_slot = 0; fwd_slot < NSlot; fwd_slot = fwd_slot + 1) begin
      byp_ctx[(2*fwd_slot)*CtxW+:CtxW] = ex1_ctx_reg[fwd_slot*CtxW+:CtxW];
      byp_ctx[(2*fwd_slot+1)*CtxW+:CtxW] = ex1_ctx_reg[fwd_slot*CtxW+:CtxW];
      byp_reg[(2*fwd_slot)*RegW+:RegW] = head_src(ex1_uop_reg[fwd_slot*UopW+:UopW], 1'b0);
      byp_reg[(2*fwd_slot+1)*RegW+:RegW] = head_src(ex1_uop_reg[fwd_slot*UopW+:UopW], 1'b1);
      byp_seq[(2*fwd_slot)*SeqW+:SeqW] = ex1_seq_reg[fwd_slot*SeqW+:SeqW];
      byp_seq[(2*fwd_slot+1)*SeqW+:SeqW] = ex1_seq_reg[fwd_slot*SeqW+:SeqW];
      byp_base[(2*fwd_slot)*XLen+:XLen] = ex1_rs1_reg[fwd_slot*XLen+:XLen];
      byp_base[(2*fwd_slot+1)*XLen+:XLen] = ex1_rs2_reg[fwd_slot*XLen+:XLen];
    end
    for (fwd_ctx = 0; fwd_ctx < NCtx; fwd_ctx = fwd_ctx + 1) begin
      for (fwd_port = 0; fwd_port < NPort; fwd_port = fwd_port + 1) begin
        cap_byp_ctx[(fwd_ctx*NPort+fwd_port)*CtxW+:CtxW] = fwd_ctx[CtxW-1:0];
        cap_byp_seq[(fwd_ctx*NPort+fwd_port)*SeqW+:SeqW] = ex1_cap_seq_reg[fwd_ctx*SeqW+:SeqW];
      end
    end
  end

  dkd_bypass #(
      .NOPS(NPort)
  ) u_bypass (
      .op_ctx    (byp_ctx),
      .op_reg    (byp_reg),
      .op_seq    (byp_seq),
      .op_base   (byp_base),
      .op_data   (byp_data),
      .ex2_valid (ex2_fwd_valid),
      .ex2_ctx   (ex2_fwd_ctx),
      .ex2_rd    (ex2_fwd_rd),
      .ex2_seq   (ex2_fwd_seq),
      .ex2_data  (ex2_fwd_data),
      .wb_valid  (wb_fwd_valid),
      .wb_ctx    (wb_fwd_ctx),
      .wb_rd     (wb_fwd_rd),
      .wb_seq    (wb_fwd_seq),
      .wb_data   (wb_fwd_data),
      .hold_valid(hold_valid),
      .hold_rd   (hold_rd),
      .hold_seq  (hold_seq),
      .hold_data (hold_data)
  );

  dkd_bypass #(
      .NOPS(NCtx * NPort)
  ) u_cap_bypass (
      .op_ctx    (cap_byp_ctx),
      .op_reg    (ex1_cap_src_reg),
      .op_seq    (cap_byp_seq),
      .op_base   (ex1_cap_val_reg),
      .op_data   (cap_byp_data),
      .ex2_valid (ex2_fwd_valid),
      .ex2_ctx   (ex2_fwd_ctx),
      .ex2_rd    (ex2_fwd_rd),
      .ex2_seq   (ex2_fwd_seq),
      .ex2_data  (ex2_fwd_data),
      .wb_valid  (wb_fwd_valid),
      .wb_ctx    (wb_fwd_ctx),
      .wb_rd     (wb_fwd_rd),
      .wb_seq    (wb_fwd_seq),
      .wb_data   (wb_fwd_data),
      .hold_valid(hold_valid),
      .hold_rd   (hold_rd),
      .hold_seq  (hold_seq),
      .hold_data (hold_data)
  );

  // later operations of a split packet read the captured values
  wire [NSlot*XLen-1:0] cap_rs1;
  wire [NSlot*XLen-1:0] cap_rs2;

  dkd_opcap u_opcap (
      .clk      (clk),
      .cap_we   (ex1_cap_reg),
      .cap_wdata(cap_byp_data),
      .rd_ctx   (ex1_ctx_reg),
      .rd_pos   (ex1_pos_reg),
      .rd_rs1   (cap_rs1),
      .rd_rs2   (cap_rs2)
  );

  integer operand_slot;

  always @(*) begin
    for (operand_slot = 0; operand_slot < NSlot; operand_slot = operand_slot + 1) begin
      ex1_rs1[operand_slot*XLen+:XLen] = ex1_first_reg[operand_slot] ? byp_data[(2*operand_slot)*XLen+:XLen]
          : cap_rs1[operand_slot*XLen+:XLen];
      ex1_rs2[operand_slot*XLen+:XLen] = ex1_first_reg[operand_slot] ? byp_data[(2*operand_slot+1)*XLen+:XLen]
          : cap_rs2[operand_slot*XLen+:XLen];
    end
  end

  assign rd_valid = rd_valid_reg;
  assign rd_ctx = rd_ctx_reg;
  assign rd_seq = rd_seq_reg;
  assign ex1_valid = ex1_valid_reg;
  assign ex1_ctx = ex1_ctx_reg;
  assign ex1_pos = ex1_pos_reg;
  assign ex1_uop = ex1_uop_reg;
  assign ex1_pc = ex1_pc_reg;
  assign ex1_seq = ex1_seq_reg;
  assign ex1_last = ex1_last_reg;
  assign ex1_npos = ex1_npos_reg;
  assign ex1_pred_pc = ex1_pred_pc_reg;
  assign ex1_pred_info = ex1_pred_info_reg;
  assign ex1_br_target = ex1_br_target_reg;

endmodule
