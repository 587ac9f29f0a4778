package dkd_asm_pkg;

  localparam bit [31:0] NOP = 32'h0000_0013;

  // formats
  function automatic bit [31:0] r_type(bit [6:0] funct7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] funct3,
                                       bit [4:0] rd, bit [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] i_type(int imm, bit [4:0] rs1, bit [2:0] funct3, bit [4:0] rd, bit [6:0] opcode);
    bit [31:0] v = imm;
    return {v[11:0], rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] s_type(int imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] funct3, bit [6:0] opcode);
    bit [31:0] v = imm;
    return {v[11:5], rs2, rs1, funct3, v[4:0], opcode};
  endfunction

  function automatic bit [31:0] b_type(int imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] funct3);
    bit [31:0] v = imm;
    return {v[12], v[10:5], rs2, rs1, funct3, v[4:1], v[11], 7'h63};
  endfunction

  function automatic bit [31:0] u_type(bit [19:0] imm, bit [4:0] rd, bit [6:0] opcode);
    return {imm, rd, opcode};
  endfunction

  function automatic bit [31:0] j_type(int imm, bit [4:0] rd);
    bit [31:0] v = imm;
    return {v[20], v[10:1], v[11], v[19:12], rd, 7'h6F};
  endfunction

  // rv32i
  function automatic bit [31:0] addi(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b000, rd, 7'h13);
  endfunction

  function automatic bit [31:0] andi(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b111, rd, 7'h13);
  endfunction

  function automatic bit [31:0] slli(bit [4:0] rd, bit [4:0] rs1, int shamt);
    return i_type(shamt & 31, rs1, 3'b001, rd, 7'h13);
  endfunction

  function automatic bit [31:0] srai(bit [4:0] rd, bit [4:0] rs1, int shamt);
    return i_type((shamt & 31) | 32'h400, rs1, 3'b101, rd, 7'h13);
  endfunction

  function automatic bit [31:0] add(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h00, rs2, rs1, 3'b000, rd, 7'h33);
  endfunction

  function automatic bit [31:0] sub(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h20, rs2, rs1, 3'b000, rd, 7'h33);
  endfunction

  function automatic bit [31:0] lui(bit [4:0] rd, bit [19:0] imm);
    return u_type(imm, rd, 7'h37);
  endfunction

  function automatic bit [31:0] auipc(bit [4:0] rd, bit [19:0] imm);
    return u_type(imm, rd, 7'h17);
  endfunction

  function automatic bit [31:0] lw(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b010, rd, 7'h03);
  endfunction

  function automatic bit [31:0] lh(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b001, rd, 7'h03);
  endfunction

  function automatic bit [31:0] lbu(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b100, rd, 7'h03);
  endfunction

  function automatic bit [31:0] sw(bit [4:0] rs2, bit [4:0] rs1, int imm);
    return s_type(imm, rs2, rs1, 3'b010, 7'h23);
  endfunction

  function automatic bit [31:0] sh(bit [4:0] rs2, bit [4:0] rs1, int imm);
    return s_type(imm, rs2, rs1, 3'b001, 7'h23);
  endfunction

  function automatic bit [31:0] sb(bit [4:0] rs2, bit [4:0] rs1, int imm);
    return s_type(imm, rs2, rs1, 3'b000, 7'h23);
  endfunction

  function automatic bit [31:0] beq(bit [4:0] rs1, bit [4:0] rs2, int imm);
    return b_type(imm, rs2, rs1, 3'b000);
  endfunction

  function automatic bit [31:0] bne(bit [4:0] rs1, bit [4:0] rs2, int imm);
    return b_type(imm, rs2, rs1, 3'b001);
  endfunction

  function automatic bit [31:0] blt(bit [4:0] rs1, bit [4:0] rs2, int imm);
    return b_type(imm, rs2, rs1, 3'b100);
  endfunction

  function automatic bit [31:0] jal(bit [4:0] rd, int imm);
    return j_type(imm, rd);
  endfunction

  function automatic bit [31:0] jalr(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b000, rd, 7'h67);
  endfunction

  function automatic bit [31:0] fence();
    return 32'h0FF0_000F;
  endfunction

  function automatic bit [31:0] lr_w(bit [4:0] rd, bit [4:0] rs1);
    return r_type(7'b0001000, 5'd0, rs1, 3'b010, rd, 7'h2F);
  endfunction

  function automatic bit [31:0] sc_w(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'b0001100, rs2, rs1, 3'b010, rd, 7'h2F);
  endfunction

  // system
  function automatic bit [31:0] csrrw(bit [4:0] rd, bit [11:0] csr, bit [4:0] rs1);
    return {csr, rs1, 3'b001, rd, 7'h73};
  endfunction

  function automatic bit [31:0] csrrs(bit [4:0] rd, bit [11:0] csr, bit [4:0] rs1);
    return {csr, rs1, 3'b010, rd, 7'h73};
  endfunction

  function automatic bit [31:0] csrrc(bit [4:0] rd, bit [11:0] csr, bit [4:0] rs1);
    return {csr, rs1, 3'b011, rd, 7'h73};
  endfunction

  function automatic bit [31:0] csrrwi(bit [4:0] rd, bit [11:0] csr, bit [4:0] zimm);
    return {csr, zimm, 3'b101, rd, 7'h73};
  endfunction

  function automatic bit [31:0] csrrsi(bit [4:0] rd, bit [11:0] csr, bit [4:0] zimm);
    return {csr, zimm, 3'b110, rd, 7'h73};
  endfunction

  function automatic bit [31:0] ecall();
    return 32'h0000_0073;
  endfunction

  function automatic bit [31:0] ebreak();
    return 32'h0010_0073;
  endfunction

  function automatic bit [31:0] mret();
    return 32'h3020_0073;
  endfunction

  function automatic bit [31:0] wfi();
    return 32'h1050_0073;
  endfunction

  // rv32m
  function automatic bit [31:0] mul(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b000, rd, 7'h33);
  endfunction

  function automatic bit [31:0] mulh(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b001, rd, 7'h33);
  endfunction

  function automatic bit [31:0] mulhsu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b010, rd, 7'h33);
  endfunction

  function automatic bit [31:0] mulhu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b011, rd, 7'h33);
  endfunction

  function automatic bit [31:0] div(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b100, rd, 7'h33);
  endfunction

  function automatic bit [31:0] divu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b101, rd, 7'h33);
  endfunction

  function automatic bit [31:0] rem(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b110, rd, 7'h33);
  endfunction

  function automatic bit [31:0] remu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h01, rs2, rs1, 3'b111, rd, 7'h33);
  endfunction

  // custom-0 and custom-1
  function automatic bit [31:0] alu_custom(bit [2:0] funct3, bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h00, rs2, rs1, funct3, rd, 7'h0B);
  endfunction

  function automatic bit [31:0] srari(bit [4:0] rd, bit [4:0] rs1, int shamt);
    return i_type(shamt & 31, rs1, 3'b100, rd, 7'h2B);
  endfunction

  function automatic bit [31:0] sllsi(bit [4:0] rd, bit [4:0] rs1, int shamt);
    return i_type(shamt & 31, rs1, 3'b101, rd, 7'h2B);
  endfunction

  // custom-2, funct7 = {3'b0, uns, sub or half, acc}
  function automatic bit [31:0] mac(bit [2:0] funct3, bit [1:0] acc, bit uns, bit sub_half, bit [4:0] rd,
                                    bit [4:0] rs1, bit [4:0] rs2);
    return r_type({3'b000, uns, sub_half, acc}, rs2, rs1, funct3, rd, 7'h5B);
  endfunction

  // custom-3
  function automatic bit [31:0] cmo(bit [6:0] funct7, bit [4:0] rs1);
    return r_type(funct7, 5'd0, rs1, 3'b011, 5'd0, 7'h7B);
  endfunction

  function automatic bit [31:0] tcreate(bit [4:0] rd, bit [4:0] entry, bit [4:0] arg, bit [3:0] base_prio);
    return r_type({3'b000, base_prio}, arg, entry, 3'b000, rd, 7'h7B);
  endfunction

  function automatic bit [31:0] tjoin(bit [4:0] rs1);
    return r_type(7'd0, 5'd0, rs1, 3'b001, 5'd0, 7'h7B);
  endfunction

  function automatic bit [31:0] texit();
    return r_type(7'd0, 5'd0, 5'd0, 3'b010, 5'd0, 7'h7B);
  endfunction

  // branch and jump offsets are taken from the operation at position 3
  function automatic int rel(bit [31:0] packet_pc, bit [31:0] target);
    return int'(target) - int'(packet_pc + 32'd12);
  endfunction

endpackage
