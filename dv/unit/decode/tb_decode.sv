`include "dkd_defs.vh"

module tb_decode;

  localparam int U = `DKD_UOP_W;
  localparam int S = `DKD_NSLOT;
  localparam int RandomPerEntry = 400;
  localparam int RandomWords = 200000;
  localparam int RandomPackets = 100000;
  localparam int WatchdogCycles = 2000000;

  typedef enum {
    IMM_NONE,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_SHAMT,
    IMM_CSR,
    IMM_PRIO
  } imm_kind_e;

  typedef struct {
    string     name;
    bit [31:0] mask;
    bit [31:0] match;
    bit [3:0]  fu;
    bit [4:0]  op;
    bit [1:0]  kind;
    bit        rd;
    bit        rs1;
    bit        rs2;
    imm_kind_e imm;
    bit        imm_sel;
    bit        pc_sel;
    bit        acc;
    bit        acc_re;
    bit        acc_we;
    bit        mac_mod;
    bit        serial;
  } entry_t;

  entry_t table_q[$];

  // clock and watchdog
  logic clk = 1'b0;
  int cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: decode test did not finish");
    end
  end

  // single operation decoder
  logic                   dut_valid;
  logic [           31:0] dut_insn;
  logic [          U-1:0] dut_uop;
  logic [`DKD_KIND_W-1:0] dut_kind;
  logic                   dut_illegal;

  dkd_decode u_decode (
      .insn_valid(dut_valid),
      .insn      (dut_insn),
      .uop       (dut_uop),
      .kind      (dut_kind),
      .illegal   (dut_illegal)
  );

  // packet decoder
  logic            pkt_fault;
  logic [    31:0] pkt_pc;
  logic [S*32-1:0] pkt_insn;
  logic [   S-1:0] pkt_valid;
  logic [ S*U-1:0] pkt_uop;
  logic            pkt_trap;

  dkd_pktdec u_pktdec (
      .pkt_fault     (pkt_fault),
      .pkt_pc        (pkt_pc),
      .pkt_insn      (pkt_insn),
      .pkt_insn_valid(pkt_valid),
      .pkt_uop       (pkt_uop),
      .pkt_trap      (pkt_trap)
  );

  // expected-value table, one row per operation and field rule
  function automatic void add(string name, bit [31:0] mask, bit [31:0] match, bit [3:0] fu,
                              bit [4:0] op, bit [1:0] kind, bit rd, bit rs1, bit rs2,
                              imm_kind_e imm, bit imm_sel = 0, bit pc_sel = 0, bit acc = 0,
                              bit acc_re = 0, bit acc_we = 0, bit mac_mod = 0, bit serial = 0);
    entry_t e;
    e.name = name;
    e.mask = mask;
    e.match = match;
    e.fu = fu;
    e.op = op;
    e.kind = kind;
    e.rd = rd;
    e.rs1 = rs1;
    e.rs2 = rs2;
    e.imm = imm;
    e.imm_sel = imm_sel;
    e.pc_sel = pc_sel;
    e.acc = acc;
    e.acc_re = acc_re;
    e.acc_we = acc_we;
    e.mac_mod = mac_mod;
    e.serial = serial;
    table_q.push_back(e);
  endfunction

  localparam bit [31:0] MaskOpc = 32'h0000_007F;
  localparam bit [31:0] MaskF3 = 32'h0000_7000;
  localparam bit [31:0] MaskF7 = 32'hFE00_0000;
  localparam bit [31:0] MaskRd = 32'h0000_0F80;
  localparam bit [31:0] MaskRs1 = 32'h000F_8000;
  localparam bit [31:0] MaskRs2 = 32'h01F0_0000;
  localparam bit [31:0] MaskF7Hi = 32'hE000_0000;
  localparam bit [31:0] MaskF7Mid = 32'h1800_0000;
  localparam bit [31:0] MaskAll = 32'hFFFF_FFFF;
  localparam bit [31:0] MaskOF3 = MaskOpc | MaskF3;
  localparam bit [31:0] MaskR = MaskOF3 | MaskF7;

  function automatic bit [31:0] f3(int value);
    return 32'(value) << 12;
  endfunction

  function automatic bit [31:0] f7(int value);
    return 32'(value) << 25;
  endfunction

  localparam bit [1:0] KAlu = `DKD_KIND_ALU;
  localparam bit [1:0] KMac = `DKD_KIND_MAC;
  localparam bit [1:0] KLs = `DKD_KIND_LS;

  function automatic void build_table();
    string alu_names[8] = '{"add", "sll", "slt", "sltu", "xor", "srl", "or", "and"};
    bit [4:0] alu_ops[8] = '{
        (`DKD_ALU_ADD),
        (`DKD_ALU_SLL),
        (`DKD_ALU_SLT),
        (`DKD_ALU_SLTU),
        (`DKD_ALU_XOR),
        (`DKD_ALU_SRL),
        (`DKD_ALU_OR),
        (`DKD_ALU_AND)
    };
    string c0_names[8] = '{"sadd", "ssub", "saddh", "ssubh", "srar", "slls", "sat16", "abss"};
    bit [4:0] c0_ops[8] = '{
        (`DKD_ALU_SADD),
        (`DKD_ALU_SSUB),
        (`DKD_ALU_SADDH),
        (`DKD_ALU_SSUBH),
        (`DKD_ALU_SRAR),
        (`DKD_ALU_SLLS),
        (`DKD_ALU_SAT16),
        (`DKD_ALU_ABSS)
    };
    int load_f3[5] = '{0, 1, 2, 4, 5};
    int branch_f3[6] = '{0, 1, 4, 5, 6, 7};
    int cmo_addr[3] = '{int'(`DKD_F7_DCLEAN), int'(`DKD_F7_DINVAL), int'(`DKD_F7_DFLUSH)};
    int cmo_all[4] = '{
        int'(`DKD_F7_DCLEANALL),
        int'(`DKD_F7_DINVALALL),
        int'(`DKD_F7_DFLUSHALL),
        int'(`DKD_F7_IINVALALL)
    };

    // rv32i upper immediates and jumps
    add("lui", MaskOpc, 32'h37, `DKD_FU_ALU, `DKD_ALU_PASSB, KAlu, 1, 0, 0, IMM_U, 1);
    add("auipc", MaskOpc, 32'h17, `DKD_FU_ALU, `DKD_ALU_ADD, KAlu, 1, 0, 0, IMM_U, 1, 1);
    add("jal", MaskOpc, 32'h6F, `DKD_FU_BRU, `DKD_BRU_JAL, KLs, 1, 0, 0, IMM_J);
    add("jalr", MaskOF3, 32'h67, `DKD_FU_BRU, `DKD_BRU_JALR, KLs, 1, 1, 0, IMM_I);

    // branches, loads, stores
    foreach (branch_f3[i]) begin
      add($sformatf("branch%0d", branch_f3[i]), MaskOF3, 32'h63 | f3(branch_f3[i]), `DKD_FU_BRU,
          5'(branch_f3[i]), KLs, 0, 1, 1, IMM_B);
    end
    foreach (load_f3[i]) begin
      add($sformatf("load%0d", load_f3[i]), MaskOF3, 32'h03 | f3(load_f3[i]), `DKD_FU_LSU,
          5'(load_f3[i]), KLs, 1, 1, 0, IMM_I);
    end
    add("sb", MaskOF3, 32'h23 | f3(0), `DKD_FU_LSU, `DKD_LSU_SB, KLs, 0, 1, 1, IMM_S);
    add("sh", MaskOF3, 32'h23 | f3(1), `DKD_FU_LSU, `DKD_LSU_SH, KLs, 0, 1, 1, IMM_S);
    add("sw", MaskOF3, 32'h23 | f3(2), `DKD_FU_LSU, `DKD_LSU_SW, KLs, 0, 1, 1, IMM_S);

    // op-imm
    add("addi", MaskOF3, 32'h13 | f3(0), `DKD_FU_ALU, `DKD_ALU_ADD, KAlu, 1, 1, 0, IMM_I, 1);
    add("slti", MaskOF3, 32'h13 | f3(2), `DKD_FU_ALU, `DKD_ALU_SLT, KAlu, 1, 1, 0, IMM_I, 1);
    add("sltiu", MaskOF3, 32'h13 | f3(3), `DKD_FU_ALU, `DKD_ALU_SLTU, KAlu, 1, 1, 0, IMM_I, 1);
    add("xori", MaskOF3, 32'h13 | f3(4), `DKD_FU_ALU, `DKD_ALU_XOR, KAlu, 1, 1, 0, IMM_I, 1);
    add("ori", MaskOF3, 32'h13 | f3(6), `DKD_FU_ALU, `DKD_ALU_OR, KAlu, 1, 1, 0, IMM_I, 1);
    add("andi", MaskOF3, 32'h13 | f3(7), `DKD_FU_ALU, `DKD_ALU_AND, KAlu, 1, 1, 0, IMM_I, 1);
    add("slli", MaskR, 32'h13 | f3(1), `DKD_FU_ALU, `DKD_ALU_SLL, KAlu, 1, 1, 0, IMM_SHAMT, 1);
    add("srli", MaskR, 32'h13 | f3(5), `DKD_FU_ALU, `DKD_ALU_SRL, KAlu, 1, 1, 0, IMM_SHAMT, 1);
    add("srai", MaskR, 32'h13 | f3(5) | f7(32), `DKD_FU_ALU, `DKD_ALU_SRA, KAlu, 1, 1, 0, IMM_SHAMT,
        1);

    // op and rv32m
    foreach (alu_names[i]) begin
      add(alu_names[i], MaskR, 32'h33 | f3(i), `DKD_FU_ALU, alu_ops[i], KAlu, 1, 1, 1, IMM_NONE);
    end
    add("sub", MaskR, 32'h33 | f7(32), `DKD_FU_ALU, `DKD_ALU_SUB, KAlu, 1, 1, 1, IMM_NONE);
    add("sra", MaskR, 32'h33 | f3(5) | f7(32), `DKD_FU_ALU, `DKD_ALU_SRA, KAlu, 1, 1, 1, IMM_NONE);
    add("mul", MaskR, 32'h33 | f3(0) | f7(1), `DKD_FU_MUL, `DKD_MUL_MUL, KMac, 1, 1, 1, IMM_NONE);
    add("mulh", MaskR, 32'h33 | f3(1) | f7(1), `DKD_FU_MUL, `DKD_MUL_MULH, KMac, 1, 1, 1, IMM_NONE);
    add("mulhsu", MaskR, 32'h33 | f3(2) | f7(1), `DKD_FU_MUL, `DKD_MUL_MULHSU, KMac, 1, 1, 1,
        IMM_NONE);
    add("mulhu", MaskR, 32'h33 | f3(3) | f7(1), `DKD_FU_MUL, `DKD_MUL_MULHU, KMac, 1, 1, 1,
        IMM_NONE);
    add("div", MaskR, 32'h33 | f3(4) | f7(1), `DKD_FU_DIV, `DKD_DIV_DIV, KMac, 1, 1, 1, IMM_NONE);
    add("divu", MaskR, 32'h33 | f3(5) | f7(1), `DKD_FU_DIV, `DKD_DIV_DIVU, KMac, 1, 1, 1, IMM_NONE);
    add("rem", MaskR, 32'h33 | f3(6) | f7(1), `DKD_FU_DIV, `DKD_DIV_REM, KMac, 1, 1, 1, IMM_NONE);
    add("remu", MaskR, 32'h33 | f3(7) | f7(1), `DKD_FU_DIV, `DKD_DIV_REMU, KMac, 1, 1, 1, IMM_NONE);

    // fences and system
    add("fence", MaskOF3, 32'h0F, `DKD_FU_LSU, `DKD_LSU_FENCE, KLs, 0, 0, 0, IMM_NONE, .serial(1));
    add("fence.i", MaskOF3, 32'h0F | f3(1), `DKD_FU_SYS, `DKD_SYS_FENCEI, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    add("ecall", MaskAll, 32'h0000_0073, `DKD_FU_SYS, `DKD_SYS_ECALL, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    add("ebreak", MaskAll, 32'h0010_0073, `DKD_FU_SYS, `DKD_SYS_EBREAK, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    add("mret", MaskAll, 32'h3020_0073, `DKD_FU_SYS, `DKD_SYS_MRET, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    add("wfi", MaskAll, 32'h1050_0073, `DKD_FU_SYS, `DKD_SYS_WFI, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    add("csrrw", MaskOF3, 32'h73 | f3(1), `DKD_FU_CSR, `DKD_CSR_RW, KLs, 1, 1, 0, IMM_CSR,
        .serial(1));
    add("csrrs", MaskOF3, 32'h73 | f3(2), `DKD_FU_CSR, `DKD_CSR_RS, KLs, 1, 1, 0, IMM_CSR,
        .serial(1));
    add("csrrc", MaskOF3, 32'h73 | f3(3), `DKD_FU_CSR, `DKD_CSR_RC, KLs, 1, 1, 0, IMM_CSR,
        .serial(1));
    add("csrrwi", MaskOF3, 32'h73 | f3(5), `DKD_FU_CSR, `DKD_CSR_RWI, KLs, 1, 0, 0, IMM_CSR,
        .serial(1));
    add("csrrsi", MaskOF3, 32'h73 | f3(6), `DKD_FU_CSR, `DKD_CSR_RSI, KLs, 1, 0, 0, IMM_CSR,
        .serial(1));
    add("csrrci", MaskOF3, 32'h73 | f3(7), `DKD_FU_CSR, `DKD_CSR_RCI, KLs, 1, 0, 0, IMM_CSR,
        .serial(1));

    // lr and sc, aq and rl free
    add("lr.w", 32'hF9F0_707F, 32'h1000_202F, `DKD_FU_LSU, `DKD_LSU_LR, KLs, 1, 1, 0, IMM_NONE,
        .serial(1));
    add("sc.w", 32'hF800_707F, 32'h1800_202F, `DKD_FU_LSU, `DKD_LSU_SC, KLs, 1, 1, 1, IMM_NONE,
        .serial(1));

    // custom-0 and custom-1
    foreach (c0_names[i]) begin
      if (i >= 6) begin
        add(c0_names[i], MaskR | MaskRs2, 32'h0B | f3(i), `DKD_FU_ALU, c0_ops[i], KAlu, 1, 1, 0,
            IMM_NONE);
      end else begin
        add(c0_names[i], MaskR, 32'h0B | f3(i), `DKD_FU_ALU, c0_ops[i], KAlu, 1, 1, 1, IMM_NONE);
      end
    end
    add("srari", MaskR, 32'h2B | f3(4), `DKD_FU_ALU, `DKD_ALU_SRAR, KAlu, 1, 1, 0, IMM_SHAMT, 1);
    add("sllsi", MaskR, 32'h2B | f3(5), `DKD_FU_ALU, `DKD_ALU_SLLS, KAlu, 1, 1, 0, IMM_SHAMT, 1);

    // custom-2, accumulator in funct7[1:0]
    add("dmac", MaskF7Hi | MaskOF3 | MaskRd, 32'h5B, `DKD_FU_MAC, `DKD_MAC_DMAC, KMac, 0, 1, 1,
        IMM_NONE, .acc(1), .acc_re(1), .acc_we(1), .mac_mod(1));
    add("dmul", MaskF7Hi | MaskOF3 | MaskRd, 32'h5B | f3(1), `DKD_FU_MAC, `DKD_MAC_DMUL, KMac, 0, 1,
        1, IMM_NONE, .acc(1), .acc_we(1), .mac_mod(1));
    add("accclr", MaskF7Hi | MaskF7Mid | MaskOF3 | MaskRd | MaskRs1 | MaskRs2, 32'h5B | f3(2),
        `DKD_FU_MAC, `DKD_MAC_ACCCLR, KMac, 0, 0, 0, IMM_NONE, .acc(1), .acc_we(1));
    add("accw", MaskF7Hi | MaskF7Mid | MaskOF3 | MaskRd | MaskRs2, 32'h5B | f3(3), `DKD_FU_MAC,
        `DKD_MAC_ACCW, KMac, 0, 1, 0, IMM_NONE, .acc(1), .acc_we(1));
    add("accwh", MaskF7Hi | MaskF7Mid | MaskOF3 | MaskRd | MaskRs2, 32'h5B | f3(4), `DKD_FU_MAC,
        `DKD_MAC_ACCWH, KMac, 0, 1, 0, IMM_NONE, .acc(1), .acc_re(1), .acc_we(1));
    add("accr", MaskF7Hi | MaskF7Mid | MaskOF3 | MaskRs1 | MaskRs2, 32'h5B | f3(5), `DKD_FU_MAC,
        `DKD_MAC_ACCR, KMac, 1, 0, 0, IMM_NONE, .acc(1), .acc_re(1));
    add("accrh", MaskF7Hi | MaskF7Mid | MaskOF3 | MaskRs1 | MaskRs2, 32'h5B | f3(6), `DKD_FU_MAC,
        `DKD_MAC_ACCRH, KMac, 1, 0, 0, IMM_NONE, .acc(1), .acc_re(1));
    add("accext", MaskF7Hi | 32'h1000_0000 | MaskOF3 | MaskRs1, 32'h5B | f3(7), `DKD_FU_MAC,
        `DKD_MAC_ACCEXT, KMac, 1, 0, 0, IMM_SHAMT, .acc(1), .acc_re(1), .mac_mod(1));

    // custom-3
    add("tcreate", MaskF7Hi | MaskOF3, 32'h7B, `DKD_FU_THR, `DKD_THR_CREATE, KLs, 1, 1, 1, IMM_PRIO,
        .serial(1));
    add("tjoin", MaskF7 | MaskOF3 | MaskRd | MaskRs2, 32'h7B | f3(1), `DKD_FU_THR, `DKD_THR_JOIN,
        KLs, 0, 1, 0, IMM_NONE, .serial(1));
    add("texit", MaskAll, 32'h7B | f3(2), `DKD_FU_THR, `DKD_THR_EXIT, KLs, 0, 0, 0, IMM_NONE,
        .serial(1));
    foreach (cmo_addr[i]) begin
      add($sformatf("cmo%0d", cmo_addr[i]), MaskF7 | MaskOF3 | MaskRd | MaskRs2, 32'h7B | f3(3
          ) | f7(cmo_addr[i]), `DKD_FU_CMO, 5'(cmo_addr[i]), KLs, 0, 1, 0, IMM_NONE, .serial(1));
    end
    foreach (cmo_all[i]) begin
      add($sformatf("cmo%0d", cmo_all[i]), MaskAll, 32'h7B | f3(3) | f7(cmo_all[i]), `DKD_FU_CMO,
          5'(cmo_all[i]), KLs, 0, 0, 0, IMM_NONE, .serial(1));
    end
  endfunction

  function automatic bit [31:0] form_imm(imm_kind_e kind, bit [31:0] w);
    case (kind)
      IMM_I: return {{20{w[31]}}, w[31:20]};
      IMM_S: return {{20{w[31]}}, w[31:25], w[11:7]};
      IMM_B: return {{20{w[31]}}, w[7], w[30:25], w[11:8], 1'b0};
      IMM_U: return {w[31:12], 12'h000};
      IMM_J: return {{12{w[31]}}, w[19:12], w[20], w[30:21], 1'b0};
      IMM_SHAMT: return {27'd0, w[24:20]};
      IMM_CSR: return {15'd0, w[19:15], w[31:20]};
      IMM_PRIO: return {28'd0, w[28:25]};
      default: return 32'd0;
    endcase
  endfunction

  // returns the matching row, or -1 for an undefined encoding
  function automatic int lookup(bit [31:0] w);
    int hit = -1;
    foreach (table_q[i]) begin
      if ((w & table_q[i].mask) == table_q[i].match) begin
        if (hit >= 0) begin
          $fatal(1, "table rows %s and %s overlap on %08h", table_q[hit].name, table_q[i].name, w);
        end
        hit = i;
      end
    end
    return hit;
  endfunction

  function automatic bit [U-1:0] model_uop(bit valid, bit [31:0] w, output bit illegal,
                                           output bit [1:0] kind);
    bit [U-1:0] u = '0;
    int row;
    entry_t e;
    illegal = 0;
    kind = KAlu;
    if (!valid) return u;
    u[`DKD_UOP_V] = 1'b1;
    row = lookup(w);
    if (row < 0) begin
      illegal = 1;
      u[`DKD_UOP_ILL] = 1'b1;
      return u;
    end
    e = table_q[row];
    kind = e.kind;
    u[`DKD_UOP_FU] = e.fu;
    u[`DKD_UOP_OP] = e.mac_mod ? (e.op | {w[28], w[27], 3'b000}) : e.op;
    if (e.rd) begin
      u[`DKD_UOP_RD] = w[11:7];
      u[`DKD_UOP_RD_WE] = (w[11:7] != 0);
    end
    if (e.rs1) begin
      u[`DKD_UOP_RS1] = w[19:15];
      u[`DKD_UOP_RS1_RE] = 1'b1;
    end
    if (e.rs2) begin
      u[`DKD_UOP_RS2] = w[24:20];
      u[`DKD_UOP_RS2_RE] = 1'b1;
    end
    u[`DKD_UOP_IMM] = form_imm(e.imm, w);
    u[`DKD_UOP_IMM_SEL] = e.imm_sel;
    u[`DKD_UOP_PC_SEL] = e.pc_sel;
    if (e.acc) u[`DKD_UOP_ACC] = w[26:25];
    u[`DKD_UOP_ACC_RE] = e.acc_re;
    u[`DKD_UOP_ACC_WE] = e.acc_we;
    u[`DKD_UOP_SERIAL] = e.serial;
    return u;
  endfunction

  // checks
  int checked = 0;
  int legal_seen = 0;
  int illegal_seen = 0;

  task automatic check_op(bit [31:0] w);
    bit [U-1:0] want;
    bit want_illegal;
    bit [1:0] want_kind;
    bit valid = (w != `DKD_NOP);
    want = model_uop(valid, w, want_illegal, want_kind);
    dut_valid = valid;
    dut_insn = w;
    #1;
    if (dut_uop !== want || dut_illegal !== want_illegal || (valid && !want_illegal && dut_kind !== want_kind)) begin
      $display("insn %08h valid %0d", w, valid);
      $display("  uop  got %h", dut_uop);
      $display("  uop want %h", want);
      $display("  illegal got %0d want %0d, kind got %0d want %0d", dut_illegal, want_illegal,
               dut_kind, want_kind);
      $fatal(1, "decode mismatch");
    end
    checked++;
    if (valid && want_illegal) illegal_seen++;
    if (valid && !want_illegal) legal_seen++;
  endtask

  function automatic bit [1:0] position_kind(int pos);
    return (pos < 2) ? KAlu : (pos == 2) ? KMac : KLs;
  endfunction

  task automatic check_packet(bit fault, bit [31:0] pc, bit [31:0] words[S], output bit trapped);
    bit [S*U-1:0] want = '0;
    bit [U-1:0] u[S];
    bit bad = fault;
    bit [1:0] kind;
    bit ill;
    for (int pos = 0; pos < S; pos++) begin
      u[pos] = model_uop(words[pos] != `DKD_NOP, words[pos], ill, kind);
      if (ill) bad = 1;
      if (u[pos][`DKD_UOP_V] && !ill && kind != position_kind(pos)) bad = 1;
    end
    for (int first = 0; first < S; first++) begin
      for (int second = first + 1; second < S; second++) begin
        if (u[first][`DKD_UOP_RD_WE] && u[second][`DKD_UOP_RD_WE] &&
            u[first][`DKD_UOP_RD] == u[second][`DKD_UOP_RD]) begin
          bad = 1;
        end
      end
    end
    if (bad) begin
      bit [U-1:0] trap = '0;
      trap[`DKD_UOP_V] = 1'b1;
      trap[`DKD_UOP_ILL] = 1'b1;
      trap[`DKD_UOP_FU] = `DKD_FU_SYS;
      trap[`DKD_UOP_OP] = fault ? 5'd1 : 5'd2;
      trap[`DKD_UOP_IMM] = fault ? pc : 32'd0;
      trap[`DKD_UOP_SERIAL] = 1'b1;
      want[3*U+:U] = trap;
    end else begin
      for (int pos = 0; pos < S; pos++) want[pos*U+:U] = u[pos];
    end
    pkt_fault = fault;
    pkt_pc = pc;
    for (int pos = 0; pos < S; pos++) begin
      pkt_insn[pos*32+:32] = words[pos];
      pkt_valid[pos] = (words[pos] != `DKD_NOP);
    end
    #1;
    if (pkt_uop !== want || pkt_trap !== bad) begin
      $display("packet %08h %08h %08h %08h fault %0d", words[0], words[1], words[2], words[3],
               fault);
      for (int pos = 0; pos < S; pos++) begin
        $display("  pos %0d got %h want %h", pos, pkt_uop[pos*U+:U], want[pos*U+:U]);
      end
      $fatal(1, "packet decode mismatch");
    end
    trapped = bad;
  endtask

  function automatic bit [31:0] sample_row(int row);
    return ($urandom & ~table_q[row].mask) | table_q[row].match;
  endfunction

  // a legal operation of the given kind, or a random word now and then
  function automatic bit [31:0] pick_op(bit [1:0] kind);
    int row;
    if ($urandom_range(0, 19) == 0) return $urandom;
    if ($urandom_range(0, 5) == 0) return `DKD_NOP;
    for (int tries = 0; tries < 10; tries++) begin
      row = $urandom_range(0, table_q.size() - 1);
      if (table_q[row].kind == kind) break;
    end
    return sample_row(row);
  endfunction

  initial begin
    automatic bit [31:0] words[S];
    automatic bit trapped;
    automatic int traps = 0;
    automatic int clean = 0;

    void'($urandom(32'h5eed_0001));
    build_table();
    dut_valid = 0;
    dut_insn  = 0;
    pkt_fault = 0;
    pkt_pc    = 0;
    pkt_insn  = '0;
    pkt_valid = '0;

    // canonical nop and x0 writers
    check_op(`DKD_NOP);
    check_op(32'h0000_0093);
    check_op(32'h0010_0013);
    check_op(32'h0000_0033);

    // every row, random fields around its fixed bits
    foreach (table_q[row]) begin
      for (int n = 0; n < RandomPerEntry; n++) check_op(sample_row(row));
      check_op(table_q[row].match);
      check_op(table_q[row].match | ~table_q[row].mask);
    end

    // every fixed bit of every row flipped, which hits the field rules
    foreach (table_q[row]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (table_q[row].mask[bit_index]) begin
          for (int n = 0; n < 8; n++) check_op(sample_row(row) ^ (32'd1 << bit_index));
        end
      end
    end

    // random words on the used major opcodes, then any word
    for (int n = 0; n < RandomWords; n++) begin
      automatic bit [6:0] opcode;
      automatic int choice = $urandom_range(0, 15);
      case (choice)
        0: opcode = `DKD_OPC_LOAD;
        1: opcode = `DKD_OPC_CUSTOM0;
        2: opcode = `DKD_OPC_MISC_MEM;
        3: opcode = `DKD_OPC_OP_IMM;
        4: opcode = `DKD_OPC_AUIPC;
        5: opcode = `DKD_OPC_STORE;
        6: opcode = `DKD_OPC_CUSTOM1;
        7: opcode = `DKD_OPC_AMO;
        8: opcode = `DKD_OPC_OP;
        9: opcode = `DKD_OPC_LUI;
        10: opcode = `DKD_OPC_CUSTOM2;
        11: opcode = `DKD_OPC_BRANCH;
        12: opcode = `DKD_OPC_JALR;
        13: opcode = `DKD_OPC_SYSTEM;
        14: opcode = `DKD_OPC_CUSTOM3;
        default: opcode = 7'($urandom);
      endcase
      check_op({$urandom} & 32'hFFFF_FF80 | {25'd0, opcode});
      check_op($urandom);
    end

    // packets, including wrong kinds, clashes and fetch faults
    for (int n = 0; n < RandomPackets; n++) begin
      for (int pos = 0; pos < S; pos++) words[pos] = pick_op(position_kind(pos));
      if ($urandom_range(0, 3) == 0) begin
        automatic int first = $urandom_range(0, 2);
        automatic int second = $urandom_range(first + 1, 3);
        words[second][11:7] = words[first][11:7];
      end
      if ($urandom_range(0, 7) == 0) begin
        automatic int first = $urandom_range(0, 3);
        automatic int second = $urandom_range(0, 3);
        automatic bit [31:0] held = words[first];
        words[first]  = words[second];
        words[second] = held;
      end
      check_packet($urandom_range(0, 15) == 0, {$urandom} & 32'hFFFF_FFF0, words, trapped);
      if (trapped) traps++;
      else clean++;
    end

    // a clean packet of each kind and two fixed illegal packets
    words = '{32'h0010_0093, 32'h0020_0113, 32'h0220_81B3, 32'h0000_A203};
    check_packet(0, 32'h100, words, trapped);
    if (trapped) $fatal(1, "legal packet trapped");
    words = '{32'h0010_0093, 32'h0020_0093, `DKD_NOP, `DKD_NOP};
    check_packet(0, 32'h110, words, trapped);
    if (!trapped) $fatal(1, "rd clash not trapped");
    words = '{32'h0220_81B3, `DKD_NOP, `DKD_NOP, `DKD_NOP};
    check_packet(0, 32'h120, words, trapped);
    if (!trapped) $fatal(1, "mul in an alu position not trapped");
    words = '{`DKD_NOP, `DKD_NOP, `DKD_NOP, `DKD_NOP};
    check_packet(1, 32'h0001_0000, words, trapped);
    if (!trapped) $fatal(1, "fetch fault not trapped");

    if (legal_seen < 10000 || illegal_seen < 10000 || traps < 1000 || clean < 1000) begin
      $fatal(1, "weak coverage: legal %0d illegal %0d traps %0d clean %0d", legal_seen,
             illegal_seen, traps, clean);
    end
    $display("checked %0d operations (%0d legal, %0d illegal) and %0d packets (%0d trapped)",
             checked, legal_seen, illegal_seen, traps + clean, traps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
