`include "dkd_defs.vh"

module dkd_decode (
    input  wire                   insn_valid,
    input  wire [           31:0] insn,
    output wire [ `DKD_UOP_W-1:0] uop,
    output wire [`DKD_KIND_W-1:0] kind,
    output wire                   illegal
);

  localparam [6:0] Funct7Zero = 7'b0000000;
  localparam [6:0] Funct7Alt = 7'b0100000;
  localparam [6:0] Funct7MulDiv = 7'b0000001;
  localparam [4:0] Funct5Lr = 5'b00010;
  localparam [4:0] Funct5Sc = 5'b00011;
  localparam [2:0] Funct3Word = 3'b010;
  localparam [31:0] InsnEcall = 32'h0000_0073;
  localparam [31:0] InsnEbreak = 32'h0010_0073;
  localparam [31:0] InsnMret = 32'h3020_0073;
  localparam [31:0] InsnWfi = 32'h1050_0073;

  // instruction fields
  wire [6:0] opcode = insn[6:0];
  wire [4:0] rd = insn[11:7];
  wire [2:0] funct3 = insn[14:12];
  wire [4:0] rs1 = insn[19:15];
  wire [4:0] rs2 = insn[24:20];
  wire [6:0] funct7 = insn[31:25];

  wire rd_zero = (rd == 5'd0);
  wire rs1_zero = (rs1 == 5'd0);
  wire rs2_zero = (rs2 == 5'd0);

  // immediates
  wire [31:0] imm_i = {{20{insn[31]}}, insn[31:20]};
  wire [31:0] imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  wire [31:0] imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  wire [31:0] imm_u = {insn[31:12], 12'd0};
  wire [31:0] imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
  wire [31:0] imm_shamt = {27'd0, rs2};
  wire [31:0] imm_csr = {15'd0, rs1, insn[31:20]};

  reg bad;
  reg [`DKD_KIND_W-1:0] kind_dec;
  reg [`DKD_FU_W-1:0] fu;
  reg [`DKD_OP_W-1:0] op;
  reg rd_used;
  reg rs1_used;
  reg rs2_used;
  reg [31:0] imm;
  reg imm_sel;
  reg pc_sel;
  reg [1:0] acc;
  reg acc_re;
  reg acc_we;
  reg serial;

  always @(*) begin
    bad = 1'b0;
    kind_dec = `DKD_KIND_LS;
    fu = `DKD_FU_ALU;
    op = 5'd0;
    rd_used = 1'b0;
    rs1_used = 1'b0;
    rs2_used = 1'b0;
    imm = 32'd0;
    imm_sel = 1'b0;
    pc_sel = 1'b0;
    acc = 2'd0;
    acc_re = 1'b0;
    acc_we = 1'b0;
    serial = 1'b0;

    case (opcode)
      `DKD_OPC_LUI: begin
        kind_dec = `DKD_KIND_ALU;
        op = `DKD_ALU_PASSB;
        rd_used = 1'b1;
        imm = imm_u;
        imm_sel = 1'b1;
      end

      `DKD_OPC_AUIPC: begin
        kind_dec = `DKD_KIND_ALU;
        op = `DKD_ALU_ADD;
        rd_used = 1'b1;
        imm = imm_u;
        imm_sel = 1'b1;
        pc_sel = 1'b1;
      end

      `DKD_OPC_OP_IMM: begin
        kind_dec = `DKD_KIND_ALU;
        rd_used = 1'b1;
        rs1_used = 1'b1;
        imm = imm_i;
        imm_sel = 1'b1;
        case (funct3)
          3'b000: op = `DKD_ALU_ADD;
          3'b010: op = `DKD_ALU_SLT;
          3'b011: op = `DKD_ALU_SLTU;
          3'b100: op = `DKD_ALU_XOR;
          3'b110: op = `DKD_ALU_OR;
          3'b111: op = `DKD_ALU_AND;
          3'b001: begin
            op  = `DKD_ALU_SLL;
            imm = imm_shamt;
            bad = (funct7 != Funct7Zero);
          end
          default: begin
            imm = imm_shamt;
            if (funct7 == Funct7Zero) begin
              op = `DKD_ALU_SRL;
            end else if (funct7 == Funct7Alt) begin
              op = `DKD_ALU_SRA;
            end else begin
              bad = 1'b1;
            end
          end
        endcase
      end

      `DKD_OPC_OP: begin
        rd_used  = 1'b1;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
        case (funct7)
          Funct7Zero: begin
            kind_dec = `DKD_KIND_ALU;
            case (funct3)
              3'b000:  op = `DKD_ALU_ADD;
              3'b001:  op = `DKD_ALU_SLL;
              3'b010:  op = `DKD_ALU_SLT;
              3'b011:  op = `DKD_ALU_SLTU;
              3'b100:  op = `DKD_ALU_XOR;
              3'b101:  op = `DKD_ALU_SRL;
              3'b110:  op = `DKD_ALU_OR;
              default: op = `DKD_ALU_AND;
            endcase
          end
          Funct7Alt: begin
            kind_dec = `DKD_KIND_ALU;
            if (funct3 == 3'b000) begin
              op = `DKD_ALU_SUB;
            end else if (funct3 == 3'b101) begin
              op = `DKD_ALU_SRA;
            end else begin
              bad = 1'b1;
            end
          end
          Funct7MulDiv: begin
            kind_dec = `DKD_KIND_MAC;
            fu = funct3[2] ? `DKD_FU_DIV : `DKD_FU_MUL;
            op = {3'd0, funct3[1:0]};
          end
          default: bad = 1'b1;
        endcase
      end

      `DKD_OPC_CUSTOM0: begin
        kind_dec = `DKD_KIND_ALU;
        rd_used  = 1'b1;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
        case (funct3)
          `DKD_F3_SADD:  op = `DKD_ALU_SADD;
          `DKD_F3_SSUB:  op = `DKD_ALU_SSUB;
          `DKD_F3_SADDH: op = `DKD_ALU_SADDH;
          `DKD_F3_SSUBH: op = `DKD_ALU_SSUBH;
          `DKD_F3_SRAR:  op = `DKD_ALU_SRAR;
          `DKD_F3_SLLS:  op = `DKD_ALU_SLLS;
          `DKD_F3_SAT16: begin
            op = `DKD_ALU_SAT16;
            rs2_used = 1'b0;
          end
          default: begin
            op = `DKD_ALU_ABSS;
            rs2_used = 1'b0;
          end
        endcase
        bad = (funct7 != Funct7Zero) | (~rs2_used & ~rs2_zero);
      end

      `DKD_OPC_CUSTOM1: begin
        kind_dec = `DKD_KIND_ALU;
        rd_used = 1'b1;
        rs1_used = 1'b1;
        imm = imm_shamt;
        imm_sel = 1'b1;
        if (funct3 == `DKD_F3_SRARI) begin
          op = `DKD_ALU_SRAR;
        end else if (funct3 == `DKD_F3_SLLSI) begin
          op = `DKD_ALU_SLLS;
        end else begin
          bad = 1'b1;
        end
        if (funct7 != Funct7Zero) begin
          bad = 1'b1;
        end
      end

      `DKD_OPC_CUSTOM2: begin
        kind_dec = `DKD_KIND_MAC;
        fu = `DKD_FU_MAC;
        acc = funct7[`DKD_F7_ACC];
        case (funct3)
          `DKD_F3_DMAC: begin
            op = `DKD_MAC_DMAC | {funct7[`DKD_F7_UNS], funct7[`DKD_F7_SUB], 3'd0};
            rs1_used = 1'b1;
            rs2_used = 1'b1;
            acc_re = 1'b1;
            acc_we = 1'b1;
            bad = ~rd_zero;
          end
          `DKD_F3_DMUL: begin
            op = `DKD_MAC_DMUL | {funct7[`DKD_F7_UNS], funct7[`DKD_F7_SUB], 3'd0};
            rs1_used = 1'b1;
            rs2_used = 1'b1;
            acc_we = 1'b1;
            bad = ~rd_zero;
          end
          `DKD_F3_ACCCLR: begin
            op = `DKD_MAC_ACCCLR;
            acc_we = 1'b1;
            bad = ~rd_zero | ~rs1_zero | ~rs2_zero | (funct7[3:2] != 2'd0);
          end
          `DKD_F3_ACCW: begin
            op = `DKD_MAC_ACCW;
            rs1_used = 1'b1;
            acc_we = 1'b1;
            bad = ~rd_zero | ~rs2_zero | (funct7[3:2] != 2'd0);
          end
          `DKD_F3_ACCWH: begin
            op = `DKD_MAC_ACCWH;
            rs1_used = 1'b1;
            acc_re = 1'b1;
            acc_we = 1'b1;
            bad = ~rd_zero | ~rs2_zero | (funct7[3:2] != 2'd0);
          end
          `DKD_F3_ACCR: begin
            op = `DKD_MAC_ACCR;
            rd_used = 1'b1;
            acc_re = 1'b1;
            bad = ~rs1_zero | ~rs2_zero | (funct7[3:2] != 2'd0);
          end
          `DKD_F3_ACCRH: begin
            op = `DKD_MAC_ACCRH;
            rd_used = 1'b1;
            acc_re = 1'b1;
            bad = ~rs1_zero | ~rs2_zero | (funct7[3:2] != 2'd0);
          end
          default: begin
            op = `DKD_MAC_ACCEXT | {1'b0, funct7[`DKD_F7_SUB], 3'd0};
            rd_used = 1'b1;
            acc_re = 1'b1;
            imm = imm_shamt;
            bad = ~rs1_zero | funct7[`DKD_F7_UNS];
          end
        endcase
        if (funct7[6:4] != 3'd0) begin
          bad = 1'b1;
        end
      end

      `DKD_OPC_CUSTOM3: begin
        serial = 1'b1;
        case (funct3)
          `DKD_F3_TCREATE: begin
            fu = `DKD_FU_THR;
            op = `DKD_THR_CREATE;
            rd_used = 1'b1;
            rs1_used = 1'b1;
            rs2_used = 1'b1;
            imm = {28'd0, funct7[3:0]};
            bad = (funct7[6:4] != 3'd0);
          end
          `DKD_F3_TJOIN: begin
            fu = `DKD_FU_THR;
            op = `DKD_THR_JOIN;
            rs1_used = 1'b1;
            bad = ~rd_zero | ~rs2_zero | (funct7 != Funct7Zero);
          end
          `DKD_F3_TEXIT: begin
            fu  = `DKD_FU_THR;
            op  = `DKD_THR_EXIT;
            bad = ~rd_zero | ~rs1_zero | ~rs2_zero | (funct7 != Funct7Zero);
          end
          `DKD_F3_CMO: begin
            fu  = `DKD_FU_CMO;
            op  = funct7[4:0];
            bad = ~rd_zero | ~rs2_zero;
            case (funct7)
              `DKD_F7_DCLEAN, `DKD_F7_DINVAL, `DKD_F7_DFLUSH: rs1_used = 1'b1;
              `DKD_F7_DCLEANALL, `DKD_F7_DINVALALL, `DKD_F7_DFLUSHALL, `DKD_F7_IINVALALL: begin
                if (!rs1_zero) begin
                  bad = 1'b1;
                end
              end
              default: bad = 1'b1;
            endcase
          end
          default: bad = 1'b1;
        endcase
      end

      `DKD_OPC_LOAD: begin
        fu = `DKD_FU_LSU;
        op = {2'd0, funct3};
        rd_used = 1'b1;
        rs1_used = 1'b1;
        imm = imm_i;
        bad = (funct3 == 3'b011) | (funct3 == 3'b110) | (funct3 == 3'b111);
      end

      `DKD_OPC_STORE: begin
        fu = `DKD_FU_LSU;
        op = {3'b010, funct3[1:0]};
        rs1_used = 1'b1;
        rs2_used = 1'b1;
        imm = imm_s;
        bad = funct3[2] | (funct3[1:0] == 2'b11);
      end

      `DKD_OPC_BRANCH: begin
        fu = `DKD_FU_BRU;
        op = {2'd0, funct3};
        rs1_used = 1'b1;
        rs2_used = 1'b1;
        imm = imm_b;
        bad = (funct3[2:1] == 2'b01);
      end

      `DKD_OPC_JAL: begin
        fu = `DKD_FU_BRU;
        op = `DKD_BRU_JAL;
        rd_used = 1'b1;
        imm = imm_j;
      end

      `DKD_OPC_JALR: begin
        fu = `DKD_FU_BRU;
        op = `DKD_BRU_JALR;
        rd_used = 1'b1;
        rs1_used = 1'b1;
        imm = imm_i;
        bad = (funct3 != 3'd0);
      end

      // reserved fence fields are ignored, as the base isa asks
      `DKD_OPC_MISC_MEM: begin
        serial = 1'b1;
        if (funct3 == 3'b000) begin
          fu = `DKD_FU_LSU;
          op = `DKD_LSU_FENCE;
        end else if (funct3 == 3'b001) begin
          fu = `DKD_FU_SYS;
          op = `DKD_SYS_FENCEI;
        end else begin
          bad = 1'b1;
        end
      end

      `DKD_OPC_AMO: begin
        fu = `DKD_FU_LSU;
        serial = 1'b1;
        rd_used = 1'b1;
        rs1_used = 1'b1;
        if (insn[31:27] == Funct5Lr) begin
          op  = `DKD_LSU_LR;
          bad = ~rs2_zero;
        end else if (insn[31:27] == Funct5Sc) begin
          op = `DKD_LSU_SC;
          rs2_used = 1'b1;
        end else begin
          bad = 1'b1;
        end
        if (funct3 != Funct3Word) begin
          bad = 1'b1;
        end
      end

      `DKD_OPC_SYSTEM: begin
        serial = 1'b1;
        if (funct3 == 3'b000) begin
          fu = `DKD_FU_SYS;
          case (insn)
            InsnEcall: op = `DKD_SYS_ECALL;
            InsnEbreak: op = `DKD_SYS_EBREAK;
            InsnMret: op = `DKD_SYS_MRET;
            InsnWfi: op = `DKD_SYS_WFI;
            default: bad = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          bad = 1'b1;
        end else begin
          fu = `DKD_FU_CSR;
          op = {2'd0, funct3};
          rd_used = 1'b1;
          rs1_used = ~funct3[2];
          imm = imm_csr;
        end
      end

      default: bad = 1'b1;
    endcase
  end

  // uop assembly, an illegal operation keeps only V and ILL
  wire keep = insn_valid & ~bad;

  assign uop[`DKD_UOP_V] = insn_valid;
  assign uop[`DKD_UOP_ILL] = insn_valid & bad;
  assign uop[`DKD_UOP_FU] = keep ? fu : `DKD_FU_ALU;
  assign uop[`DKD_UOP_OP] = keep ? op : 5'd0;
  assign uop[`DKD_UOP_RD] = (keep & rd_used) ? rd : 5'd0;
  assign uop[`DKD_UOP_RD_WE] = keep & rd_used & ~rd_zero;
  assign uop[`DKD_UOP_RS1] = (keep & rs1_used) ? rs1 : 5'd0;
  assign uop[`DKD_UOP_RS1_RE] = keep & rs1_used;
  assign uop[`DKD_UOP_RS2] = (keep & rs2_used) ? rs2 : 5'd0;
  assign uop[`DKD_UOP_RS2_RE] = keep & rs2_used;
  assign uop[`DKD_UOP_IMM] = keep ? imm : 32'd0;
  assign uop[`DKD_UOP_IMM_SEL] = keep & imm_sel;
  assign uop[`DKD_UOP_PC_SEL] = keep & pc_sel;
  assign uop[`DKD_UOP_ACC] = keep ? acc : 2'd0;
  assign uop[`DKD_UOP_ACC_RE] = keep & acc_re;
  assign uop[`DKD_UOP_ACC_WE] = keep & acc_we;
  assign uop[`DKD_UOP_SERIAL] = keep & serial;

  assign kind = kind_dec;
  assign illegal = insn_valid & bad;

endmodule
