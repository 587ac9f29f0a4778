`include "dkd_defs.vh"

module dkd_bypass #(
    parameter integer NOPS = 8
) (
    input  wire [               NOPS*`DKD_CTX_W-1:0] op_ctx,
    input  wire [                        NOPS*5-1:0] op_reg,
    input  wire [               NOPS*`DKD_SEQ_W-1:0] op_seq,
    input  wire [                NOPS*`DKD_XLEN-1:0] op_base,
    output reg  [                NOPS*`DKD_XLEN-1:0] op_data,
    input  wire [                               1:0] ex2_valid,
    input  wire [                  2*`DKD_CTX_W-1:0] ex2_ctx,
    input  wire [                           2*5-1:0] ex2_rd,
    input  wire [                  2*`DKD_SEQ_W-1:0] ex2_seq,
    input  wire [                   2*`DKD_XLEN-1:0] ex2_data,
    input  wire [                    `DKD_NSLOT-1:0] wb_valid,
    input  wire [         `DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input  wire [                  `DKD_NSLOT*5-1:0] wb_rd,
    input  wire [         `DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    input  wire [          `DKD_NSLOT*`DKD_XLEN-1:0] wb_data,
    input  wire [          `DKD_NCTX*`DKD_NSLOT-1:0] hold_valid,
    input  wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] hold_rd,
    input  wire [          `DKD_NCTX*`DKD_SEQ_W-1:0] hold_seq,
    input  wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] hold_data
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NPos = `DKD_NSLOT;
  localparam integer NAlu = 2;
  localparam integer RegW = 5;

  integer op;
  integer src;
  integer ctx;
  reg [CtxW-1:0] cur_ctx;
  reg [RegW-1:0] cur_reg;
  reg [SeqW-1:0] cur_seq;

  // later matches override earlier ones, so sources are visited oldest first
  always @(*) begin
    src = 0;
    ctx = 0;
    op_data = op_base;
    for (op = 0; op < NOPS; op = op + 1) begin
      cur_ctx = op_ctx[op*CtxW+:CtxW];
      cur_reg = op_reg[op*RegW+:RegW];
      cur_seq = op_seq[op*SeqW+:SeqW];
      if (cur_reg != {RegW{1'b0}}) begin

        // hold registers of an older split packet
        for (ctx = 0; ctx < NCtx; ctx = ctx + 1) begin
          for (src = 0; src < NPos; src = src + 1) begin
            if (hold_valid[ctx*NPos+src] && (cur_ctx == ctx[CtxW-1:0])
                && (hold_rd[(ctx*NPos+src)*RegW+:RegW] == cur_reg)
                && (hold_seq[ctx*SeqW+:SeqW] != cur_seq)) begin
              op_data[op*XLen+:XLen] = hold_data[(ctx*NPos+src)*XLen+:XLen];
            end
          end
        end

        // wb stage
        for (src = 0; src < NPos; src = src + 1) begin
          if (wb_valid[src] && (wb_ctx[src*CtxW+:CtxW] == cur_ctx)
              && (wb_rd[src*RegW+:RegW] == cur_reg)
              && (wb_seq[src*SeqW+:SeqW] != cur_seq)) begin
            op_data[op*XLen+:XLen] = wb_data[src*XLen+:XLen];
          end
        end

        // ex2 alu results
        for (src = 0; src < NAlu; src = src + 1) begin
          if (ex2_valid[src] && (ex2_ctx[src*CtxW+:CtxW] == cur_ctx)
              && (ex2_rd[src*RegW+:RegW] == cur_reg)
              && (ex2_seq[src*SeqW+:SeqW] != cur_seq)) begin
            op_data[op*XLen+:XLen] = ex2_data[src*XLen+:XLen];
          end
        end
      end
    end
  end

endmodule
