`include "dkd_defs.vh"

module dkd_mac (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  ex1_valid,
    input  wire                  ex1_fu_mul,
    input  wire [ `DKD_OP_W-1:0] ex1_op,
    input  wire [ `DKD_XLEN-1:0] ex1_a,
    input  wire [ `DKD_XLEN-1:0] ex1_b,
    input  wire [           4:0] ex1_shamt,
    input  wire [`DKD_ACC_W-1:0] ex2_acc_in,
    output reg  [ `DKD_XLEN-1:0] ex2_rd_data,
    output reg  [`DKD_ACC_W-1:0] ex2_acc_data
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer HalfW = XLen / 2;
  localparam integer PartW = 2 * (HalfW + 1);
  localparam integer ProdW = 2 * XLen;
  localparam integer ExtW = AccW + 1;
  localparam [XLen-1:0] Max32 = 32'h7FFF_FFFF;
  localparam [XLen-1:0] Min32 = 32'h8000_0000;
  localparam [XLen-1:0] Max16 = 32'h0000_7FFF;
  localparam [XLen-1:0] Min16 = 32'hFFFF_8000;

  // ex1 operand signs
  wire mac_signed = ~ex1_op[`DKD_MAC_OPUNS];
  wire mul_a_signed = (ex1_op == `DKD_MUL_MULH) | (ex1_op == `DKD_MUL_MULHSU);
  wire mul_b_signed = (ex1_op == `DKD_MUL_MULH);
  wire a_lo_ext = ~ex1_fu_mul & mac_signed & ex1_a[HalfW-1];
  wire b_lo_ext = ~ex1_fu_mul & mac_signed & ex1_b[HalfW-1];
  wire a_hi_ext = (ex1_fu_mul ? mul_a_signed : mac_signed) & ex1_a[XLen-1];
  wire b_hi_ext = (ex1_fu_mul ? mul_b_signed : mac_signed) & ex1_b[XLen-1];

  wire signed [HalfW:0] a_lo = {a_lo_ext, ex1_a[HalfW-1:0]};
  wire signed [HalfW:0] b_lo = {b_lo_ext, ex1_b[HalfW-1:0]};
  wire signed [HalfW:0] a_hi = {a_hi_ext, ex1_a[XLen-1:HalfW]};
  wire signed [HalfW:0] b_hi = {b_hi_ext, ex1_b[XLen-1:HalfW]};
  wire signed [HalfW:0] a_lo_mul = {1'b0, ex1_a[HalfW-1:0]};
  wire signed [HalfW:0] b_lo_mul = {1'b0, ex1_b[HalfW-1:0]};

  // ex1 partial products
  wire signed [PartW-1:0] part_ll = a_lo * b_lo;
  wire signed [PartW-1:0] part_hh = a_hi * b_hi;
  wire signed [PartW-1:0] part_hl = a_hi * b_lo_mul;
  wire signed [PartW-1:0] part_lh = a_lo_mul * b_hi;

  reg fu_mul_reg;
  reg [`DKD_OP_W-1:0] op_reg;
  reg [4:0] shamt_reg;
  reg [XLen-1:0] a_reg;
  reg [PartW-1:0] part_ll_reg;
  reg [PartW-1:0] part_hh_reg;
  reg [PartW-1:0] part_hl_reg;
  reg [PartW-1:0] part_lh_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fu_mul_reg <= 1'b0;
      op_reg     <= {`DKD_OP_W{1'b0}};
    end else begin
      if (ex1_valid) begin
        fu_mul_reg <= ex1_fu_mul;
        op_reg     <= ex1_op;
      end
    end
  end

  always @(posedge clk) begin
    if (ex1_valid) begin
      shamt_reg   <= ex1_shamt;
      a_reg       <= ex1_a;
      part_ll_reg <= part_ll;
      part_hh_reg <= part_hh;
    end
    if (ex1_valid & ex1_fu_mul) begin
      part_hl_reg <= part_hl;
      part_lh_reg <= part_lh;
    end
  end

  // ex2 32x32 product, mod 2^64
  wire [ProdW-1:0] ll_wide = {{(ProdW - PartW) {part_ll_reg[PartW-1]}}, part_ll_reg};
  wire [ProdW-1:0] hl_wide = {{(ProdW - PartW) {part_hl_reg[PartW-1]}}, part_hl_reg};
  wire [ProdW-1:0] lh_wide = {{(ProdW - PartW) {part_lh_reg[PartW-1]}}, part_lh_reg};
  wire [ProdW-1:0] hh_wide = {{(ProdW - PartW) {part_hh_reg[PartW-1]}}, part_hh_reg};
  wire [ProdW-1:0] product = ll_wide + (hl_wide << HalfW) + (lh_wide << HalfW) + (hh_wide << XLen);

  // ex2 dual multiply-accumulate, three-operand add so the sum and accumulate share one carry chain
  wire [`DKD_OP_W-1:0] base_op = {2'b00, op_reg[2:0]};
  wire subtract = op_reg[`DKD_MAC_OPSUB];
  wire [AccW-1:0] p0 = {{(AccW - PartW) {part_ll_reg[PartW-1]}}, part_ll_reg};
  wire [AccW-1:0] p1 = {{(AccW - PartW) {part_hh_reg[PartW-1]}}, part_hh_reg};
  wire [AccW-1:0] acc_base = (base_op == `DKD_MAC_DMUL) ? {AccW{1'b0}} : ex2_acc_in;
  wire [AccW-1:0] term0 = subtract ? ~p0 : p0;
  wire [AccW-1:0] term1 = subtract ? ~p1 : p1;
  wire [AccW-1:0] borrow = {{(AccW - 2) {1'b0}}, subtract, 1'b0};
  wire [AccW-1:0] acc_sum = acc_base + term0 + term1 + borrow;

  // ex2 extraction: the rounding add of half an lsb equals adding the last bit shifted out
  wire [ExtW-1:0] acc_signed = {ex2_acc_in[AccW-1], ex2_acc_in};
  wire [ExtW-1:0] acc_shifted = $signed(acc_signed) >>> shamt_reg;
  wire [5:0] round_index = {1'b0, shamt_reg} - 6'd1;
  wire round_bit = (shamt_reg != 5'd0) & ex2_acc_in[round_index];
  wire [ExtW-1:0] extract = acc_shifted + {{(ExtW - 1) {1'b0}}, round_bit};
  wire ext_pos = ~extract[ExtW-1];
  wire fits32 = (extract[ExtW-1:XLen-1] == {(ExtW - XLen + 1) {1'b0}}) |
      (extract[ExtW-1:XLen-1] == {(ExtW - XLen + 1) {1'b1}});
  wire fits16 = (extract[ExtW-1:HalfW-1] == {(ExtW - HalfW + 1) {1'b0}}) |
      (extract[ExtW-1:HalfW-1] == {(ExtW - HalfW + 1) {1'b1}});
  wire [XLen-1:0] sat32 = fits32 ? extract[XLen-1:0] : (ext_pos ? Max32 : Min32);
  wire [XLen-1:0] sat16 = fits16 ? extract[XLen-1:0] : (ext_pos ? Max16 : Min16);
  wire [XLen-1:0] extract_rd = op_reg[`DKD_MAC_OPHALF] ? sat16 : sat32;

  // result select
  always @(*) begin
    ex2_rd_data  = {XLen{1'b0}};
    ex2_acc_data = ex2_acc_in;
    if (fu_mul_reg) begin
      ex2_rd_data = (op_reg == `DKD_MUL_MUL) ? product[XLen-1:0] : product[ProdW-1:XLen];
    end else begin
      case (base_op)
        `DKD_MAC_DMAC: ex2_acc_data = acc_sum;
        `DKD_MAC_DMUL: ex2_acc_data = acc_sum;
        `DKD_MAC_ACCCLR: ex2_acc_data = {AccW{1'b0}};
        `DKD_MAC_ACCW: ex2_acc_data = {{(AccW - XLen) {a_reg[XLen-1]}}, a_reg};
        `DKD_MAC_ACCWH: ex2_acc_data = {a_reg[AccW-XLen-1:0], ex2_acc_in[XLen-1:0]};
        `DKD_MAC_ACCR: ex2_rd_data = ex2_acc_in[XLen-1:0];
        `DKD_MAC_ACCRH:
        ex2_rd_data = {{(2 * XLen - AccW) {ex2_acc_in[AccW-1]}}, ex2_acc_in[AccW-1:XLen]};
        `DKD_MAC_ACCEXT: ex2_rd_data = extract_rd;
        default: ex2_rd_data = {XLen{1'b0}};
      endcase
    end
  end

endmodule
