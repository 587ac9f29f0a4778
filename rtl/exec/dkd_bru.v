`include "dkd_defs.vh"

module dkd_bru (
    input  wire [`DKD_OP_W-1:0] op,
    input  wire [`DKD_XLEN-1:0] rs1,
    input  wire [`DKD_XLEN-1:0] rs2,
    input  wire [`DKD_XLEN-1:0] pkt_pc,
    input  wire [`DKD_XLEN-1:0] imm,
    input  wire [`DKD_XLEN-1:0] pred_pc,
    output reg                  taken,
    output wire [`DKD_XLEN-1:0] next_pc,
    output wire [`DKD_XLEN-1:0] link,
    output wire                 mispredict,
    output wire                 misalign
);

  localparam integer XLen = `DKD_XLEN;
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [XLen-1:0] BranchOffset = 32'd12;

  wire equal = rs1 == rs2;
  wire less_signed = $signed(rs1) < $signed(rs2);
  wire less_unsigned = rs1 < rs2;

  always @(*) begin
    case (op)
      `DKD_BRU_BEQ:  taken = equal;
      `DKD_BRU_BNE:  taken = ~equal;
      `DKD_BRU_BLT:  taken = less_signed;
      `DKD_BRU_BGE:  taken = ~less_signed;
      `DKD_BRU_BLTU: taken = less_unsigned;
      `DKD_BRU_BGEU: taken = ~less_unsigned;
      `DKD_BRU_JAL:  taken = 1'b1;
      `DKD_BRU_JALR: taken = 1'b1;
      default:       taken = 1'b0;
    endcase
  end

  // targets
  wire [XLen-1:0] pc_target = (pkt_pc + BranchOffset) + imm;
  wire [XLen-1:0] reg_sum = rs1 + imm;
  wire [XLen-1:0] reg_target = reg_sum & ~{{(XLen - 1) {1'b0}}, 1'b1};
  wire [XLen-1:0] target = (op == `DKD_BRU_JALR) ? reg_target : pc_target;
  wire [XLen-1:0] fall_through = pkt_pc + PktBytes;

  assign next_pc = taken ? target : fall_through;
  assign link = fall_through;

  // both candidates compared in parallel, the late taken only selects
  assign mispredict = taken ? (target != pred_pc) : (fall_through != pred_pc);
  assign misalign = taken & (target[3:0] != 4'd0);

endmodule
