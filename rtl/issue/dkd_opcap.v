`include "dkd_defs.vh"

module dkd_opcap (
    input  wire                                        clk,
    input  wire [                       `DKD_NCTX-1:0] cap_we,
    input  wire [`DKD_NCTX*2*`DKD_NSLOT*`DKD_XLEN-1:0] cap_wdata,
    input  wire [           `DKD_NSLOT*`DKD_CTX_W-1:0] rd_ctx,
    input  wire [                    `DKD_NSLOT*2-1:0] rd_pos,
    output wire [            `DKD_NSLOT*`DKD_XLEN-1:0] rd_rs1,
    output wire [            `DKD_NSLOT*`DKD_XLEN-1:0] rd_rs2
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer NPort = 2 * NSlot;
  localparam integer PosW = 2;

  // capture registers hold operand values only, so they are not reset
  reg [XLen-1:0] cap_reg[0:NCtx*NPort-1];

  integer ctx;
  integer port;

  always @(posedge clk) begin
    for (ctx = 0; ctx < NCtx; ctx = ctx + 1) begin
      if (cap_we[ctx]) begin
        for (port = 0; port < NPort; port = port + 1) begin
          cap_reg[ctx*NPort+port] <= cap_wdata[(ctx*NPort+port)*XLen+:XLen];
        end
      end
    end
  end

  // ports 2k and 2k+1 belong to position k
  genvar slot;
  generate
    for (slot = 0; slot < NSlot; slot = slot + 1) begin : g_read
      wire [CtxW-1:0] ctx_sel = rd_ctx[slot*CtxW+:CtxW];
      wire [PosW-1:0] pos_sel = rd_pos[slot*PosW+:PosW];
      assign rd_rs1[slot*XLen+:XLen] = cap_reg[{ctx_sel, pos_sel, 1'b0}];
      assign rd_rs2[slot*XLen+:XLen] = cap_reg[{ctx_sel, pos_sel, 1'b1}];
    end
  endgenerate

endmodule
