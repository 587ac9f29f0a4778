`include "dkd_defs.vh"

module dkd_alu (
    input  wire [`DKD_OP_W-1:0] op,
    input  wire [`DKD_XLEN-1:0] a,
    input  wire [`DKD_XLEN-1:0] b,
    output reg  [`DKD_XLEN-1:0] result
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer HalfW = XLen / 2;
  localparam [XLen-1:0] Max32 = 32'h7FFF_FFFF;
  localparam [XLen-1:0] Min32 = 32'h8000_0000;
  localparam [HalfW-1:0] Max16 = 16'h7FFF;
  localparam [HalfW-1:0] Min16 = 16'h8000;

  wire [4:0] shamt = b[4:0];

  // add and subtract, one extra bit for saturation
  wire [XLen:0] sum_ext = {a[XLen-1], a} + {b[XLen-1], b};
  wire [XLen:0] diff_ext = {a[XLen-1], a} - {b[XLen-1], b};
  wire [XLen-1:0] sum = sum_ext[XLen-1:0];
  wire [XLen-1:0] diff = diff_ext[XLen-1:0];

  // compares
  wire less_signed = $signed(a) < $signed(b);
  wire less_unsigned = a < b;

  // shifts
  wire [XLen-1:0] shift_left = a << shamt;
  wire [XLen-1:0] shift_right = a >> shamt;
  wire [XLen-1:0] shift_arith = $signed(a) >>> shamt;

  // saturating add and subtract
  wire sum_over = sum_ext[XLen] != sum_ext[XLen-1];
  wire diff_over = diff_ext[XLen] != diff_ext[XLen-1];
  wire [XLen-1:0] sat_sum = sum_over ? (sum_ext[XLen] ? Min32 : Max32) : sum;
  wire [XLen-1:0] sat_diff = diff_over ? (diff_ext[XLen] ? Min32 : Max32) : diff;

  // halfword saturating add and subtract
  wire [HalfW:0] sum_lo = {a[HalfW-1], a[HalfW-1:0]} + {b[HalfW-1], b[HalfW-1:0]};
  wire [HalfW:0] sum_hi = {a[XLen-1], a[XLen-1:HalfW]} + {b[XLen-1], b[XLen-1:HalfW]};
  wire [HalfW:0] diff_lo = {a[HalfW-1], a[HalfW-1:0]} - {b[HalfW-1], b[HalfW-1:0]};
  wire [HalfW:0] diff_hi = {a[XLen-1], a[XLen-1:HalfW]} - {b[XLen-1], b[XLen-1:HalfW]};
  wire [HalfW-1:0] sat_sum_lo = (sum_lo[HalfW] != sum_lo[HalfW-1]) ?
      (sum_lo[HalfW] ? Min16 : Max16) : sum_lo[HalfW-1:0];
  wire [HalfW-1:0] sat_sum_hi = (sum_hi[HalfW] != sum_hi[HalfW-1]) ?
      (sum_hi[HalfW] ? Min16 : Max16) : sum_hi[HalfW-1:0];
  wire [HalfW-1:0] sat_diff_lo = (diff_lo[HalfW] != diff_lo[HalfW-1]) ?
      (diff_lo[HalfW] ? Min16 : Max16) : diff_lo[HalfW-1:0];
  wire [HalfW-1:0] sat_diff_hi = (diff_hi[HalfW] != diff_hi[HalfW-1]) ?
      (diff_hi[HalfW] ? Min16 : Max16) : diff_hi[HalfW-1:0];

  // rounding right shift: adding half an lsb before the shift equals adding the last bit shifted out
  wire round_bit = (shamt != 5'd0) & a[shamt-5'd1];
  wire [XLen-1:0] round_shift = shift_arith + {{(XLen - 1) {1'b0}}, round_bit};

  // saturating left shift fits when the top shamt+1 bits all equal the sign
  wire [XLen-1:0] lead = a ^ {XLen{a[XLen-1]}};
  wire [XLen-1:0] lead_top = lead >> (~shamt);
  wire [XLen-1:0] sat_shift = (lead_top == {XLen{1'b0}}) ? shift_left : (a[XLen-1] ? Min32 : Max32);

  // clamp to 16 bits
  wire fits16 = (a[XLen-1:HalfW-1] == {(HalfW + 1) {1'b0}}) | (a[XLen-1:HalfW-1] == {(HalfW + 1) {1'b1}});
  wire [XLen-1:0] sat_half = fits16 ? a : (a[XLen-1] ? {{HalfW{1'b1}}, Min16} : {{HalfW{1'b0}}, Max16});

  // saturating absolute value
  wire [XLen-1:0] negated = {XLen{1'b0}} - a;
  wire [XLen-1:0] abs_sat = (a == Min32) ? Max32 : (a[XLen-1] ? negated : a);

  always @(*) begin
    case (op)
      `DKD_ALU_ADD:   result = sum;
      `DKD_ALU_SUB:   result = diff;
      `DKD_ALU_SLL:   result = shift_left;
      `DKD_ALU_SLT:   result = {{(XLen - 1) {1'b0}}, less_signed};
      `DKD_ALU_SLTU:  result = {{(XLen - 1) {1'b0}}, less_unsigned};
      `DKD_ALU_XOR:   result = a ^ b;
      `DKD_ALU_SRL:   result = shift_right;
      `DKD_ALU_SRA:   result = shift_arith;
      `DKD_ALU_OR:    result = a | b;
      `DKD_ALU_AND:   result = a & b;
      `DKD_ALU_PASSB: result = b;
      `DKD_ALU_SADD:  result = sat_sum;
      `DKD_ALU_SSUB:  result = sat_diff;
      `DKD_ALU_SADDH: result = {sat_sum_hi, sat_sum_lo};
      `DKD_ALU_SSUBH: result = {sat_diff_hi, sat_diff_lo};
      `DKD_ALU_SRAR:  result = round_shift;
      `DKD_ALU_SLLS:  result = sat_shift;
      `DKD_ALU_SAT16: result = sat_half;
      `DKD_ALU_ABSS:  result = abs_sat;
      default:        result = {XLen{1'b0}};
    endcase
  end

endmodule
