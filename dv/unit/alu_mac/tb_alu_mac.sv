`include "dkd_defs.vh"

module tb_alu_mac;

  localparam int Watchdog = 2000000;
  localparam int RandomOps = 200000;
  localparam longint Max32 = 64'sh7FFF_FFFF;
  localparam longint Min32 = -64'sh8000_0000;
  localparam longint Max16 = 32767;
  localparam longint Min16 = -32768;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // alu
  logic [ 4:0] alu_op;
  logic [31:0] alu_a;
  logic [31:0] alu_b;
  logic [31:0] alu_result;

  dkd_alu u_alu (
      .op(alu_op),
      .a(alu_a),
      .b(alu_b),
      .result(alu_result)
  );

  // branch unit
  logic [4:0] bru_op;
  logic [31:0] bru_rs1;
  logic [31:0] bru_rs2;
  logic [31:0] bru_pc;
  logic [31:0] bru_imm;
  logic [31:0] bru_pred_pc;
  logic bru_taken;
  logic [31:0] bru_next_pc;
  logic [31:0] bru_link;
  logic bru_mispredict;
  logic bru_misalign;

  dkd_bru u_bru (
      .op(bru_op),
      .rs1(bru_rs1),
      .rs2(bru_rs2),
      .pkt_pc(bru_pc),
      .imm(bru_imm),
      .pred_pc(bru_pred_pc),
      .taken(bru_taken),
      .next_pc(bru_next_pc),
      .link(bru_link),
      .mispredict(bru_mispredict),
      .misalign(bru_misalign)
  );

  // mac
  logic ex1_valid;
  logic ex1_fu_mul;
  logic [4:0] ex1_op;
  logic [31:0] ex1_a;
  logic [31:0] ex1_b;
  logic [4:0] ex1_shamt;
  logic [39:0] ex2_acc_in;
  logic [31:0] ex2_rd_data;
  logic [39:0] ex2_acc_data;

  dkd_mac u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .ex1_valid(ex1_valid),
      .ex1_fu_mul(ex1_fu_mul),
      .ex1_op(ex1_op),
      .ex1_a(ex1_a),
      .ex1_b(ex1_b),
      .ex1_shamt(ex1_shamt),
      .ex2_acc_in(ex2_acc_in),
      .ex2_rd_data(ex2_rd_data),
      .ex2_acc_data(ex2_acc_data)
  );

  // reference model, exact arithmetic on 64-bit integers
  function automatic longint sat(input longint x, input longint lo, input longint hi);
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic longint sx32(input logic [31:0] x);
    return longint'($signed(x));
  endfunction

  function automatic longint sx16(input logic [15:0] x);
    return longint'($signed(x));
  endfunction

  function automatic longint sx40(input logic [39:0] x);
    return longint'($signed(x));
  endfunction

  // operand sources
  localparam logic [31:0] Corners[16] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h8000_0001,
      32'h0000_7FFF,
      32'h0000_8000,
      32'hFFFF_8000,
      32'hFFFF_7FFF,
      32'h7FFF_8000,
      32'h8000_7FFF,
      32'h8000_8000,
      32'h7FFF_7FFF,
      32'hFFFF_0000,
      32'h0001_0001
  };

  function automatic logic [31:0] pick_operand();
    case ($urandom_range(
        0, 5
    ))
      0: return Corners[$urandom_range(0, 15)];
      1: return $urandom_range(0, 40);
      2: return -$urandom_range(0, 40);
      3: return $urandom() >> $urandom_range(0, 31);
      4: return $signed($urandom()) >>> $urandom_range(0, 31);
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [39:0] pick_acc();
    case ($urandom_range(
        0, 4
    ))
      0: return 40'h7F_FFFF_FFFF - 40'($urandom_range(0, 3));
      1: return 40'h80_0000_0000 + 40'($urandom_range(0, 3));
      2: return 40'($signed(pick_operand()));
      3: return 40'(-$urandom_range(0, 3));
      default: return {8'($urandom()), 32'($urandom())};
    endcase
  endfunction

  function automatic logic [31:0] alu_model(input logic [4:0] op, input logic [31:0] a,
                                            input logic [31:0] b);
    int s;
    longint v;
    s = int'(b[4:0]);
    case (op)
      `DKD_ALU_ADD: return a + b;
      `DKD_ALU_SUB: return a - b;
      `DKD_ALU_SLL: return a << s;
      `DKD_ALU_SLT: return (sx32(a) < sx32(b)) ? 32'd1 : 32'd0;
      `DKD_ALU_SLTU: return (a < b) ? 32'd1 : 32'd0;
      `DKD_ALU_XOR: return a ^ b;
      `DKD_ALU_SRL: return a >> s;
      `DKD_ALU_SRA: return 32'(sx32(a) >>> s);
      `DKD_ALU_OR: return a | b;
      `DKD_ALU_AND: return a & b;
      `DKD_ALU_PASSB: return b;
      `DKD_ALU_SADD: return 32'(sat(sx32(a) + sx32(b), Min32, Max32));
      `DKD_ALU_SSUB: return 32'(sat(sx32(a) - sx32(b), Min32, Max32));
      `DKD_ALU_SADDH: begin
        return {
          16'(sat(sx16(a[31:16]) + sx16(b[31:16]), Min16, Max16)),
          16'(sat(sx16(a[15:0]) + sx16(b[15:0]), Min16, Max16))
        };
      end
      `DKD_ALU_SSUBH: begin
        return {
          16'(sat(sx16(a[31:16]) - sx16(b[31:16]), Min16, Max16)),
          16'(sat(sx16(a[15:0]) - sx16(b[15:0]), Min16, Max16))
        };
      end
      `DKD_ALU_SRAR: begin
        if (s == 0) return a;
        return 32'((sx32(a) + (64'sd1 <<< (s - 1))) >>> s);
      end
      `DKD_ALU_SLLS: begin
        v = sx32(a) * (64'sd1 <<< s);
        if (v > Max32) return 32'h7FFF_FFFF;
        if (v < Min32) return 32'h8000_0000;
        return 32'(v);
      end
      `DKD_ALU_SAT16: return 32'(sat(sx32(a), Min16, Max16));
      `DKD_ALU_ABSS: begin
        v = sx32(a);
        if (v < 0) v = -v;
        return 32'(sat(v, Min32, Max32));
      end
      default: return 32'd0;
    endcase
  endfunction

  task automatic check_bru(input logic [4:0] op, input logic [31:0] rs1, input logic [31:0] rs2,
                           input logic [31:0] pc, input logic [31:0] imm, input logic [31:0] pred);
    logic taken;
    logic [31:0] target;
    logic [31:0] next_pc;
    bru_op = op;
    bru_rs1 = rs1;
    bru_rs2 = rs2;
    bru_pc = pc;
    bru_imm = imm;
    bru_pred_pc = pred;
    #1;
    case (op)
      `DKD_BRU_BEQ: taken = rs1 == rs2;
      `DKD_BRU_BNE: taken = rs1 != rs2;
      `DKD_BRU_BLT: taken = sx32(rs1) < sx32(rs2);
      `DKD_BRU_BGE: taken = sx32(rs1) >= sx32(rs2);
      `DKD_BRU_BLTU: taken = rs1 < rs2;
      `DKD_BRU_BGEU: taken = rs1 >= rs2;
      default: taken = 1'b1;
    endcase
    target  = (op == `DKD_BRU_JALR) ? (rs1 + imm) & ~32'd1 : pc + 32'd12 + imm;
    next_pc = taken ? target : pc + 32'd16;
    if (bru_taken !== taken || bru_next_pc !== next_pc || bru_link !== pc + 32'd16 ||
        bru_mispredict !== (next_pc != pred) || bru_misalign !== (taken && target[3:0] != 0)) begin
      $fatal(1, "bru op %0d rs1 %h rs2 %h pc %h imm %h pred %h: %b %h %h %b %b", op, rs1, rs2, pc,
             imm, pred, bru_taken, bru_next_pc, bru_link, bru_mispredict, bru_misalign);
    end
  endtask

  task automatic bru_test();
    logic [4:0] ops[8];
    ops[0] = `DKD_BRU_BEQ;
    ops[1] = `DKD_BRU_BNE;
    ops[2] = `DKD_BRU_BLT;
    ops[3] = `DKD_BRU_BGE;
    ops[4] = `DKD_BRU_BLTU;
    ops[5] = `DKD_BRU_BGEU;
    ops[6] = `DKD_BRU_JAL;
    ops[7] = `DKD_BRU_JALR;
    foreach (ops[k]) begin
      foreach (Corners[i]) begin
        foreach (Corners[j]) begin
          check_bru(ops[k], Corners[i], Corners[j], {$urandom()} & ~32'hF, 32'd4, 32'h0);
        end
      end
    end
    repeat (RandomOps) begin
      logic [31:0] pc;
      logic [31:0] imm;
      logic [31:0] pred;
      pc  = $urandom() & ~32'hF;
      imm = 32'($signed($urandom()) >>> $urandom_range(0, 31));
      if ($urandom_range(0, 1) == 0) imm = (imm & ~32'hF) | 32'd4;
      case ($urandom_range(
          0, 2
      ))
        0: pred = pc + 32'd16;
        1: pred = pc + 32'd12 + imm;
        default: pred = $urandom();
      endcase
      check_bru(ops[$urandom_range(0, 7)], pick_operand(), pick_operand(), pc, imm, pred);
    end
  endtask

  typedef struct {
    logic rd_valid;
    logic [31:0] rd;
    logic acc_valid;
    logic [39:0] acc;
  } mac_result_t;

  function automatic mac_result_t mac_model(input logic fu_mul, input logic [4:0] op,
                                            input logic [31:0] a, input logic [31:0] b,
                                            input logic [4:0] shamt, input logic [39:0] acc);
    mac_result_t r;
    longint p0;
    longint p1;
    longint sum;
    longint v;
    logic [63:0] wide;
    logic uns;
    logic sub;
    int s;
    r.rd_valid = 1'b0;
    r.acc_valid = 1'b0;
    r.rd = '0;
    r.acc = '0;
    if (fu_mul) begin
      r.rd_valid = 1'b1;
      case (op)
        `DKD_MUL_MUL: wide = 64'(sx32(a) * sx32(b));
        `DKD_MUL_MULH: wide = 64'(sx32(a) * sx32(b));
        `DKD_MUL_MULHSU: wide = 64'(sx32(a) * longint'({32'd0, b}));
        default: wide = {32'd0, a} * {32'd0, b};
      endcase
      r.rd = (op == `DKD_MUL_MUL) ? wide[31:0] : wide[63:32];
      return r;
    end
    uns = op[4];
    sub = op[3];
    p0 = uns ? longint'({48'd0, a[15:0]}) * longint'({48'd0, b[15:0]}) :
        sx16(a[15:0]) * sx16(b[15:0]);
    p1 = uns ? longint'({48'd0, a[31:16]}) * longint'({48'd0, b[31:16]}) :
        sx16(a[31:16]) * sx16(b[31:16]);
    sum = p0 + p1;
    s = int'(shamt);
    case (op[2:0])
      3'd0: begin
        r.acc_valid = 1'b1;
        r.acc = 40'(sub ? sx40(acc) - sum : sx40(acc) + sum);
      end
      3'd1: begin
        r.acc_valid = 1'b1;
        r.acc = 40'(sub ? -sum : sum);
      end
      3'd2: begin
        r.acc_valid = 1'b1;
        r.acc = '0;
      end
      3'd3: begin
        r.acc_valid = 1'b1;
        r.acc = 40'(sx32(a));
      end
      3'd4: begin
        r.acc_valid = 1'b1;
        r.acc = {a[7:0], acc[31:0]};
      end
      3'd5: begin
        r.rd_valid = 1'b1;
        r.rd = acc[31:0];
      end
      3'd6: begin
        r.rd_valid = 1'b1;
        r.rd = 32'(sx40({acc[39:32], 32'd0}) >>> 32);
      end
      default: begin
        r.rd_valid = 1'b1;
        v = (s == 0) ? sx40(acc) : (sx40(acc) + (64'sd1 <<< (s - 1))) >>> s;
        r.rd = sub ? 32'(sat(v, Min16, Max16)) : 32'(sat(v, Min32, Max32));
      end
    endcase
    return r;
  endfunction

  int alu_checks = 0;
  int alu_hits[19];
  int mac_checks = 0;
  int mac_hits[2][32];

  task automatic check_alu(input logic [4:0] op, input logic [31:0] a, input logic [31:0] b);
    logic [31:0] expected;
    alu_op = op;
    alu_a  = a;
    alu_b  = b;
    #1;
    expected = alu_model(op, a, b);
    if (alu_result !== expected) begin
      $fatal(1, "alu op %0d a %h b %h: result %h, expected %h", op, a, b, alu_result, expected);
    end
    alu_checks++;
    alu_hits[op]++;
  endtask

  // every alu op on corner pairs, every shift, then at random
  task automatic alu_test();
    for (int op = 0; op <= 18; op++) begin
      foreach (Corners[i]) begin
        foreach (Corners[j]) check_alu(5'(op), Corners[i], Corners[j]);
      end
    end
    for (int s = 0; s < 32; s++) begin
      logic [31:0] half;
      half = (s == 0) ? 32'd0 : 32'd1 << (s - 1);
      foreach (Corners[i]) begin
        check_alu(`DKD_ALU_SRAR, Corners[i], 32'(s));
        check_alu(`DKD_ALU_SLLS, Corners[i], 32'(s));
      end

      // rounding at the half-lsb point and one below, both signs
      check_alu(`DKD_ALU_SRAR, half, 32'(s));
      check_alu(`DKD_ALU_SRAR, half - 1, 32'(s));
      check_alu(`DKD_ALU_SRAR, -half, 32'(s));
      check_alu(`DKD_ALU_SRAR, -half - 1, 32'(s));
      check_alu(`DKD_ALU_SRAR, (32'd5 << s) | half, 32'(s));
      check_alu(`DKD_ALU_SRAR, 32'h7FFF_FFFF, 32'(s) | 32'hFFFF_FFE0);

      // largest values that still fit after the shift, and one past them
      check_alu(`DKD_ALU_SLLS, 32'h7FFF_FFFF >> s, 32'(s));
      check_alu(`DKD_ALU_SLLS, (32'h7FFF_FFFF >> s) + 1, 32'(s));
      check_alu(`DKD_ALU_SLLS, 32'($signed(32'h8000_0000) >>> s), 32'(s));
      check_alu(`DKD_ALU_SLLS, 32'($signed(32'h8000_0000) >>> s) - 1, 32'(s));
    end
    for (int v = -32770; v <= -32766; v++) check_alu(`DKD_ALU_SAT16, 32'(v), 32'd0);
    for (int v = 32765; v <= 32769; v++) check_alu(`DKD_ALU_SAT16, 32'(v), 32'd0);
    repeat (RandomOps) begin
      check_alu(5'($urandom_range(0, 18)), pick_operand(), pick_operand());
    end
    for (int op = 0; op <= 18; op++) begin
      if (alu_hits[op] < 1000) $fatal(1, "alu op %0d checked %0d times", op, alu_hits[op]);
    end
  endtask

  // mac pipeline: ex1 inputs in one cycle, ex2 accumulator and results in the next
  logic [39:0] model_acc;
  mac_result_t pending_result;
  logic pending_valid;
  logic [39:0] pending_acc_in;
  logic pending_fu_mul;
  logic [4:0] pending_op;

  task automatic mac_issue(input logic valid, input logic fu_mul, input logic [4:0] op,
                           input logic [31:0] a, input logic [31:0] b, input logic [4:0] shamt,
                           input logic feed_acc, input logic [39:0] acc_direct);
    logic [39:0] acc_in;

    // the op in ex2 sees the accumulator as the pipe would forward it
    @(negedge clk);
    if (pending_valid) begin
      ex2_acc_in = pending_acc_in;
      #1;
      if (pending_result.rd_valid && ex2_rd_data !== pending_result.rd) begin
        $fatal(1, "mac fu_mul %0d op %0d: rd %h, expected %h", pending_fu_mul, pending_op,
               ex2_rd_data, pending_result.rd);
      end
      if (pending_result.acc_valid && ex2_acc_data !== pending_result.acc) begin
        $fatal(1, "mac op %0d: acc %h, expected %h", pending_op, ex2_acc_data, pending_result.acc);
      end
      if (pending_result.acc_valid) model_acc = pending_result.acc;
      mac_checks++;
      mac_hits[pending_fu_mul][pending_op]++;
    end else begin
      ex2_acc_in = 40'($urandom());
    end

    ex1_valid = valid;
    ex1_fu_mul = fu_mul;
    ex1_op = op;
    ex1_a = a;
    ex1_b = b;
    ex1_shamt = shamt;
    acc_in = feed_acc ? model_acc : acc_direct;
    pending_valid = valid;
    pending_acc_in = acc_in;
    pending_fu_mul = fu_mul;
    pending_op = op;
    if (valid) pending_result = mac_model(fu_mul, op, a, b, shamt, acc_in);
  endtask

  function automatic logic [4:0] pick_mac_op();
    logic [2:0] base;
    base = 3'($urandom_range(0, 7));
    if (base == 3'd0 || base == 3'd1) return {1'($urandom()), 1'($urandom()), base};
    if (base == 3'd7) return {1'b0, 1'($urandom()), base};
    return {2'b00, base};
  endfunction

  task automatic mac_test();
    pending_valid = 1'b0;
    model_acc = '0;

    // dmac and dmul on corner pairs, all four sign and subtract forms, at the wrap points
    foreach (Corners[i]) begin
      foreach (Corners[j]) begin
        for (int form = 0; form < 4; form++) begin
          mac_issue(1'b1, 1'b0, {2'(form), 3'd0}, Corners[i], Corners[j], 5'd0, 1'b0, pick_acc());
          mac_issue(1'b1, 1'b0, {2'(form), 3'd1}, Corners[i], Corners[j], 5'd0, 1'b0, pick_acc());
        end
        for (int op = 0; op < 4; op++) begin
          mac_issue(1'b1, 1'b1, 5'(op), Corners[i], Corners[j], 5'd0, 1'b0, '0);
        end
      end
    end

    // extraction at every shift: rounding points and saturation bounds of both widths
    for (int s = 0; s < 32; s++) begin
      longint targets[10];
      targets = '{Max32, Max32 + 1, Min32, Min32 - 1, Max16, Max16 + 1, Min16, Min16 - 1, 0, -1};
      foreach (targets[t]) begin
        for (int half = 0; half < 2; half++) begin
          longint base;
          base = targets[t] <<< s;
          if (base < -(64'sd1 <<< 39) || base >= (64'sd1 <<< 39)) continue;
          for (int delta = -1; delta <= 1; delta++) begin
            logic [39:0] point;
            point = 40'((s == 0) ? base + longint'(delta) : base - (64'sd1 <<< (s - 1)) + longint'(delta));
            mac_issue(1'b1, 1'b0, {1'b0, 1'(half), 3'd7}, '0, '0, 5'(s), 1'b0, point);
          end
        end
      end
      mac_issue(1'b1, 1'b0, 5'd7, '0, '0, 5'(s), 1'b0, 40'h7F_FFFF_FFFF);
      mac_issue(1'b1, 1'b0, 5'd7, '0, '0, 5'(s), 1'b0, 40'h80_0000_0000);
      mac_issue(1'b1, 1'b0, 5'd15, '0, '0, 5'(s), 1'b0, 40'h80_0000_0000);
    end

    // accumulator moves
    repeat (200) begin
      for (int base = 2; base <= 6; base++) begin
        mac_issue(1'b1, 1'b0, 5'(base), pick_operand(), '0, 5'd0, 1'b0, pick_acc());
      end
    end

    // back-to-back chains through one accumulator, with bubbles, and random multiplies
    repeat (RandomOps) begin
      if ($urandom_range(0, 9) == 0) begin
        mac_issue(1'b0, 1'($urandom()), 5'($urandom()), $urandom(), $urandom(), 5'($urandom()),
                  1'b1, '0);
      end else if ($urandom_range(0, 3) == 0) begin
        mac_issue(1'b1, 1'b1, 5'($urandom_range(0, 3)), pick_operand(), pick_operand(), 5'd0, 1'b1,
                  '0);
      end else begin
        mac_issue(1'b1, 1'b0, pick_mac_op(), pick_operand(), pick_operand(), 5'($urandom()),
                  $urandom_range(0, 7) != 0, pick_acc());
      end
    end
    mac_issue(1'b0, 1'b0, '0, '0, '0, '0, 1'b1, '0);

    for (int op = 0; op < 4; op++) begin
      if (mac_hits[1][op] < 1000) $fatal(1, "mul op %0d checked %0d times", op, mac_hits[1][op]);
    end
    for (int op = 0; op < 32; op++) begin
      if (op[2:0] <= 1 || (op[2:0] == 7 && op < 16) || op < 8) begin
        if (mac_hits[0][op] < 100) $fatal(1, "mac op %0d checked %0d times", op, mac_hits[0][op]);
      end
    end
  endtask

  initial begin
    ex1_valid = 1'b0;
    ex1_fu_mul = 1'b0;
    ex1_op = '0;
    ex1_a = '0;
    ex1_b = '0;
    ex1_shamt = '0;
    ex2_acc_in = '0;
    bru_op = '0;
    bru_rs1 = '0;
    bru_rs2 = '0;
    bru_pc = '0;
    bru_imm = '0;
    bru_pred_pc = '0;
    alu_op = '0;
    alu_a = '0;
    alu_b = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    alu_test();
    bru_test();
    mac_test();
    $display("alu checks %0d, mac checks %0d", alu_checks, mac_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
