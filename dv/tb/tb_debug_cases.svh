  // programs of the step and item tests
  localparam bit [31:0] STEP_LOOP0 = 32'h0000_0110;
  localparam bit [31:0] STEP_CODE1 = 32'h0000_0400;
  localparam bit [31:0] STEP_EMPTY1 = 32'h0000_0430;
  localparam bit [31:0] STEP_DEVICE1 = 32'h0000_0460;
  localparam bit [31:0] STEP_ECALL1 = 32'h0000_0470;
  localparam bit [31:0] STEP_EBREAK1 = 32'h0000_0490;
  localparam bit [31:0] STEP_TRAP = 32'h0000_1000;
  localparam bit [31:0] STEP_CODE2 = 32'h0000_0600;
  localparam bit [31:0] STEP_USER2 = 32'h0000_0640;
  localparam bit [31:0] STEP_DATA1 = 32'h0002_2000;
  localparam bit [31:0] STEP_DATA2 = 32'h0002_3000;
  localparam bit [31:0] STEP_DEVICE = 32'h4010_0000;
  localparam bit [19:0] STEP_COUNT_UPPER = 20'h8;

  // the primary alternates a slot 0 and 1 packet with a slot 2 and 3 packet, so a
  // four-operation secondary packet can only issue in two parts while it loops
  task automatic step_program(ref bit [31:0] words[bit [31:0]]);
    put_packet(words, 32'h0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0, 32'h0)));

    // context 0
    put_packet(words, 32'h100, lui(5, STEP_COUNT_UPPER), addi(6, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, STEP_LOOP0, addi(5, 5, -1), addi(6, 6, 1), OP_NOP, OP_NOP);
    put_packet(words, 32'h120, OP_NOP, OP_NOP, mul(7, 6, 6), bne(5, 0, rel(32'h120, STEP_LOOP0)));
    put_packet(words, 32'h130, lui(28, 20'h80000), addi(29, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, 32'h140, OP_NOP, OP_NOP, OP_NOP, sw(29, 28, -16));
    put_packet(words, 32'h150, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h150, 32'h150)));

    // context 1, full packets, an empty one, a device load, ecall and ebreak
    put_packet(words, STEP_CODE1, lui(8, 20'h22), addi(9, 0, 5), OP_NOP, OP_NOP);
    put_packet(words, 32'h410, addi(10, 10, 1), addi(11, 11, 2), mul(12, 10, 11), sw(9, 8, 0));
    put_packet(words, 32'h420, addi(9, 9, 3), slli(13, 10, 4), dkd_asm_pkg::mac(3'b000, 2'd1, 1'b0, 1'b0, 0, 10, 11),
               lw(14, 8, 0));
    put_packet(words, STEP_EMPTY1, OP_NOP, OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h440, dkd_asm_pkg::add(15, 14, 9), dkd_asm_pkg::sub(16, 14, 10),
               dkd_asm_pkg::mac(3'b101, 2'd1, 1'b0, 1'b0, 17, 0, 0), sw(15, 8, 4));
    put_packet(words, 32'h450, lui(18, 20'h40100), addi(19, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, STEP_DEVICE1, addi(22, 22, 1), OP_NOP, OP_NOP, lw(19, 18, 16));
    put_packet(words, STEP_ECALL1, addi(20, 19, 1), OP_NOP, OP_NOP, dkd_asm_pkg::ecall());
    put_packet(words, 32'h480, addi(21, 21, 1), addi(23, 23, -1), mul(24, 21, 23), lw(25, 8, 4));
    put_packet(words, STEP_EBREAK1, addi(26, 26, 1), OP_NOP, OP_NOP, ebreak());
    put_packet(words, 32'h4A0, OP_NOP, addi(27, 27, 2), OP_NOP, jal(0, rel(32'h4A0, 32'h410)));

    // handler shared by contexts 1 and 2, back to the packet after the trap
    put_packet(words, STEP_TRAP, OP_NOP, OP_NOP, OP_NOP, csrrs(3, CSR_MEPC, 0));
    put_packet(words, STEP_TRAP + 16, addi(3, 3, 16), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, STEP_TRAP + 32, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MEPC, 3));
    put_packet(words, STEP_TRAP + 48, addi(4, 4, 1), OP_NOP, OP_NOP, mret());

    // context 2, a loop with a vectored interrupt, and code run in u mode
    put_packet(words, STEP_CODE2, addi(5, 5, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h610, OP_NOP, addi(6, 6, 2), OP_NOP, jal(0, rel(32'h610, STEP_CODE2)));
    put_packet(words, 32'h620, OP_NOP, OP_NOP, OP_NOP, mret());
    put_packet(words, STEP_USER2, addi(7, 7, 1), OP_NOP, OP_NOP, lw(9, 8, 0));
    put_packet(words, 32'h650, addi(7, 7, 1), OP_NOP, OP_NOP, sw(7, 8, 4));
    put_packet(words, 32'h660, addi(7, 7, 1), OP_NOP, OP_NOP, jal(0, rel(32'h660, STEP_USER2)));
    put_packet(words, DBG_HANDLER2, addi(21, 21, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, DBG_HANDLER2 + 16, OP_NOP, OP_NOP, OP_NOP, mret());

    for (int i = 0; i < 8; i++) begin
      words[STEP_DATA1+4*i] = 32'h3000 + i;
      words[STEP_DATA2+4*i] = 32'h4000 + i;
    end
  endtask

  // a context halted with every register and accumulator written over debug, so the model knows them
  task automatic debug_park(int c, bit [31:0] pc);
    dbg_stop(c);
    for (int r = 1; r < 32; r++) dbg_item_write(c, 16'(r), next_random(rng));
    for (int a = 0; a < 8; a++) dbg_item_write(c, SEL_ACC + 16'(a), next_random(rng));
    dbg_set_pc(c, pc);
  endtask

  task automatic step_start();
    boot_addr = 32'h100;
    debug_words.delete();
    step_program(debug_words);
    reset_halted(8);
    load_words(debug_words);
    host_write(16'h1000 + 16'(4 * DBG_SOURCE2), 32'h0000_0233);
    dkd_tb_pkg::checking = 1;
    debug_park(0, boot_addr);
    debug_park(1, STEP_CODE1);
    debug_park(2, STEP_CODE2);
  endtask

  // only context 0 runs to the end, the others stay halted
  task automatic step_finish();
    for (int c = 1; c < NCTX; c++) dbg_stop(c);
    for (int i = 0; i < 4; i++) host_write(BP_BASE + 16'(8 * i) + 16'h4, 32'h0);
    for (int j = 0; j < 2; j++) host_write(WP_BASE + 16'(8 * j) + 16'h4, 32'h0);
    if (iss.state[0] == ST_HALT) dbg_resume(0);
    wait_end();
    halt_all();
    final_checks();
    $display("debug: %0d apb accesses, %0d halts checked, %0d steps", debug_accesses, debug_halts, debug_steps);
  endtask

  // one step, with the retired-packet counter of the context read on both sides
  task automatic counted_step(int c, output bit [31:0] packets);
    bit [31:0] start_count;
    bit [31:0] end_count;
    int events = iss.traps[c] + iss.irqs[c];
    host_read(16'h0120 + 16'(4 * c), start_count);
    dbg_step(c);
    host_read(16'h0120 + 16'(4 * c), end_count);
    packets = end_count - start_count;
    if (iss.traps[c] + iss.irqs[c] == events && packets != 1)
      dkd_tb_pkg::fail($sformatf("ctx %0d step at %08x retired %0d packets by CNT_RETPKT", c, iss.pc[c], packets));
  endtask

  // steps of the primary alone and of a secondary whose full packets split around the running primary
  task automatic test_debug_step();
    bit [31:0] data;
    bit [31:0] packets;
    bit [31:0] from;
    bit empty_seen = 0;
    bit device_seen = 0;
    bit trap_seen = 0;
    step_start();
    dbg_item_write(1, SEL_CSR + 16'(CSR_MTVEC), STEP_TRAP);

    // the primary stepped through its setup and first iterations
    for (int s = 0; s < 8; s++) begin
      counted_step(0, packets);
      dbg_expect_cause(0, HALT_STEP);
      host_check(dbg_reg(0, DBG_PC));
      host_check(dbg_reg(0, DBG_CAUSE));
      host_check(dbg_reg(0, DBG_STATUS));
      dbg_item_read(0, 16'd5, data);
      dbg_item_read(0, 16'd6, data);
      dbg_item_read(0, 16'd7, data);
    end

    // context 1 while the primary loops
    dbg_resume(0);
    repeat (20) tick();
    for (int s = 0; s < 48; s++) begin
      from = iss.pc[1];
      counted_step(1, packets);
      dbg_expect_cause(1, HALT_STEP);
      host_check(dbg_reg(1, DBG_PC));
      host_check(dbg_reg(1, DBG_CAUSE));
      if (from == STEP_EMPTY1 && iss.pc[1] != STEP_EMPTY1 + 32)
        dkd_tb_pkg::fail($sformatf("step from the empty packet at %08x halted at %08x", from, iss.pc[1]));
      if (from == STEP_EMPTY1 || (from == STEP_EMPTY1 - 16 && iss.pc[1] == STEP_EMPTY1 + 16)) empty_seen = 1;
      if (from == STEP_DEVICE1) device_seen = 1;
      if (from == STEP_ECALL1) begin
        trap_seen = 1;
        if (iss.pc[1] != STEP_TRAP)
          dkd_tb_pkg::fail($sformatf("step of the ecall halted at %08x, not at the handler", iss.pc[1]));
        dbg_item_read(1, SEL_CSR + 16'(CSR_MCAUSE), data);
        dbg_item_read(1, SEL_CSR + 16'(CSR_MEPC), data);
      end
      for (int r = 9; r < 28; r += 3) dbg_item_read(1, 16'(r), data);
      dbg_item_read(1, SEL_ACC + 16'd2, data);
      dbg_item_read(1, SEL_ACC + 16'd3, data);
    end
    if (!empty_seen || !device_seen || !trap_seen)
      dkd_tb_pkg::fail($sformatf("steps missed a case: empty %0d device %0d ecall %0d", empty_seen, device_seen,
                                 trap_seen));

    // ebreak halts context 1 at the packet only while its DBG_CFG.EBREAK is set
    dbg_set_pc(1, STEP_EBREAK1);
    host_write(dbg_reg(1, DBG_CFG), 32'h1);
    host_check(dbg_reg(1, DBG_CFG));
    dbg_step(1);
    dbg_expect_cause(1, HALT_EBREAK);
    if (iss.pc[1] != STEP_EBREAK1)
      dkd_tb_pkg::fail($sformatf("ebreak under DBG_CFG.EBREAK halted at %08x", iss.pc[1]));
    host_write(dbg_reg(1, DBG_CFG), 32'h0);
    dbg_step(1);
    dbg_expect_cause(1, HALT_STEP);
    if (iss.pc[1] != STEP_TRAP) dkd_tb_pkg::fail($sformatf("ebreak without DBG_CFG halted at %08x", iss.pc[1]));
    dbg_item_read(1, SEL_CSR + 16'(CSR_MCAUSE), data);
    for (int s = 0; s < 4; s++) dbg_step(1);

    // a running context refuses a step, the primary is halted by its own loop end
    dbg_step(0);
    step_finish();
  endtask

  // registers, accumulators, pc and csrs written over debug, each write seen in what the next steps retire
  task automatic test_debug_items();
    bit [31:0] data;
    bit [31:0] rdata;
    bit slverr;
    step_start();

    // every item of a halted context read, and the debug registers read back
    for (int c = 0; c < 3; c++) begin
      for (int r = 0; r < 32; r++) dbg_item_read(c, 16'(r), data);
      for (int a = 0; a < 8; a++) dbg_item_read(c, SEL_ACC + 16'(a), data);
      foreach (csr_list[i]) dbg_item_read(c, SEL_CSR + 16'(csr_list[i]), data);
      for (int n = 0; n < 16; n++) begin
        dbg_item_read(c, SEL_CSR + 16'(CSR_MPUADDR0) + 16'(n), data);
        dbg_item_read(c, SEL_CSR + 16'(CSR_MPUCFG0) + 16'(n), data);
      end
      foreach (debug_offsets[i]) host_check(dbg_reg(c, debug_offsets[i]));
    end

    // register map errors: holes, read-only registers, and the selector of a free context
    foreach (debug_holes[i]) begin
      host_read(debug_holes[i], data);
      host_write(debug_holes[i], 32'hFFFF_FFFF);
    end
    for (int c = 0; c < NCTX; c++) begin
      host_write(dbg_reg(c, DBG_STATUS), 32'h0);
      host_write(dbg_reg(c, DBG_CAUSE), 32'h3F);
      host_check(dbg_reg(c, DBG_CAUSE));
    end
    apb_access(1'b0, dbg_reg(3, DBG_SEL), 32'h0, 4'h0, 1'b1, rdata, slverr);
    apb_access(1'b1, dbg_reg(3, DBG_SEL), 32'h5, 4'hF, 1'b1, rdata, slverr);
    apb_access(1'b1, dbg_reg(3, DBG_DATA), 32'h5, 4'hF, 1'b1, rdata, slverr);

    // breakpoint and watchpoint registers keep only their fields
    for (int i = 0; i < 4; i++) begin
      host_write(BP_BASE + 16'(8 * i), 32'hFFFF_FFFF);
      host_write(BP_BASE + 16'(8 * i) + 16'h4, 32'hFFFF_FFF0 | 32'(i));
      host_check(BP_BASE + 16'(8 * i));
      host_check(BP_BASE + 16'(8 * i) + 16'h4);
    end
    for (int j = 0; j < 2; j++) begin
      host_write(WP_BASE + 16'(8 * j), 32'hFFFF_FFFF);
      host_write(WP_BASE + 16'(8 * j) + 16'h4, 32'hFFFF_FFFF);
      host_check(WP_BASE + 16'(8 * j));
      host_check(WP_BASE + 16'(8 * j) + 16'h4);
    end
    host_write(DBG_MEM_ADDR, 32'hFFFF_FFFF);
    host_check(DBG_MEM_ADDR);
    for (int c = 0; c < 3; c++) begin
      host_write(dbg_reg(c, DBG_SEL), 32'hFFFF_FFFF, 4'b0011);
      host_check(dbg_reg(c, DBG_SEL));
      host_write(dbg_reg(c, DBG_CFG), 32'hFFFF_FFFF);
      host_check(dbg_reg(c, DBG_CFG));
      host_write(dbg_reg(c, DBG_CFG), 32'h0);
    end

    // register writes of context 1 feed the packets it steps through
    dbg_item_write(1, 16'd8, STEP_DATA1 + 32'h40);
    dbg_item_write(1, 16'd9, 32'h0000_0123);
    dbg_item_write(1, 16'd10, 32'h7FFF_FFFF);
    dbg_item_write(1, 16'd11, 32'h0001_0002);
    dbg_set_pc(1, 32'h410);
    for (int s = 0; s < 3; s++) begin
      dbg_step(1);
      for (int r = 9; r < 18; r++) dbg_item_read(1, 16'(r), data);
    end

    // accumulator halves, each alone, then a dmac and an accr that use them
    dbg_item_write(1, SEL_ACC + 16'd2, 32'h8000_0001);
    dbg_item_write(1, SEL_ACC + 16'd3, 32'hFFFF_FF7E);
    dbg_item_read(1, SEL_ACC + 16'd2, data);
    dbg_item_read(1, SEL_ACC + 16'd3, data);
    dbg_item_write(1, SEL_ACC + 16'd3, 32'h0000_0001);
    dbg_item_read(1, SEL_ACC + 16'd2, data);
    dbg_set_pc(1, 32'h420);
    dbg_step(1);
    dbg_item_read(1, SEL_ACC + 16'd2, data);
    dbg_item_read(1, SEL_ACC + 16'd3, data);
    dbg_step(1);
    dbg_item_read(1, 16'd17, data);

    // x0 and read-only csrs ignore writes
    dbg_item_write(1, 16'd0, 32'h1234_5678);
    dbg_item_read(1, 16'd0, data);
    foreach (read_only_csrs[i]) begin
      dbg_item_write(1, SEL_CSR + 16'(read_only_csrs[i]), 32'hA5A5_A5A5);
      dbg_item_read(1, SEL_CSR + 16'(read_only_csrs[i]), data);
    end

    // mtvec and mepc written over debug decide where an ecall goes and where mret returns
    dbg_item_write(1, SEL_CSR + 16'(CSR_MTVEC), STEP_TRAP);
    dbg_item_read(1, SEL_CSR + 16'(CSR_MTVEC), data);
    dbg_item_write(1, 16'd18, STEP_DEVICE);
    dbg_set_pc(1, STEP_ECALL1);
    dbg_step(1);
    dbg_item_read(1, SEL_CSR + 16'(CSR_MEPC), data);
    dbg_item_write(1, SEL_CSR + 16'(CSR_MEPC), 32'h0000_0440);
    dbg_set_pc(1, STEP_TRAP + 48);
    dbg_step(1);
    if (iss.pc[1] != 32'h0000_0440)
      dkd_tb_pkg::fail($sformatf("mret after a debug write of mepc returned to %08x", iss.pc[1]));
    dbg_item_write(1, SEL_CSR + 16'(CSR_MSCRATCH), 32'h0BAD_CAFE);
    dbg_item_write(1, SEL_CSR + 16'(CSR_MINSTRET), 32'hFFFF_FFFE);
    dbg_item_write(1, SEL_CSR + 16'(CSR_MINSTRETH), 32'h0000_0007);
    for (int s = 0; s < 3; s++) dbg_step(1);
    foreach (csr_list[i]) dbg_item_read(1, SEL_CSR + 16'(csr_list[i]), data);

    // context 2 sent to u mode by a debug write of mstatus, under regions written over debug
    dbg_item_write(2, 16'd8, STEP_DATA2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MTVEC), STEP_TRAP);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUADDR0), STEP_USER2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0), STEP_USER2 | 32'h0000_000C);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUADDR0) + 16'd1, STEP_DATA2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0) + 16'd1, STEP_DATA2 | 32'h0000_0009);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MSTATUS), 32'h0000_0000);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MEPC), STEP_USER2);
    dbg_set_pc(2, 32'h620);
    for (int s = 0; s < 3; s++) begin
      dbg_step(2);
      dbg_item_read(2, 16'd7, data);
      dbg_item_read(2, 16'd9, data);
    end
    if (iss.pc[2] != STEP_TRAP)
      dkd_tb_pkg::fail($sformatf("u-mode store to a read-only region halted at %08x, not at the handler", iss.pc[2]));
    dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MTVAL), data);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MSTATUS), data);

    // a locked region ignores debug writes to both its csrs, as it does csr operations
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0) + 16'd1, STEP_DATA2 | 32'h0000_0019);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0) + 16'd1, STEP_DATA2 | 32'h0000_000B);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUADDR0) + 16'd1, 32'h0);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MPUCFG0) + 16'd1, data);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MPUADDR0) + 16'd1, data);
    dbg_set_pc(2, STEP_USER2 + 16);
    dbg_step(2);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
    if (iss.pc[2] != STEP_TRAP)
      dkd_tb_pkg::fail($sformatf("m-mode store to a locked read-only region halted at %08x", iss.pc[2]));

    // debug memory words are not checked by the mpu
    dbg_mem_read(STEP_DATA2 + 4, data);
    dbg_mem_write(STEP_DATA2 + 4, 32'h600D_0004);
    dbg_mem_read(STEP_DATA2 + 4, data);

    // item accesses to a free context, and to selectors that do not exist
    dbg_item_read(3, 16'd5, data);
    dbg_item_write(3, SEL_ACC, 32'h1);
    dbg_item_read(3, SEL_CSR + 16'(CSR_MSTATUS), data);
    dbg_item_read(1, 16'h0028, data);
    dbg_item_read(1, 16'h0FFF, data);
    dbg_item_read(1, SEL_CSR + 16'h7F0, data);
    dbg_item_write(1, 16'h2000, 32'h1);
    step_finish();
  endtask

  // debug memory words against the stores of a halted context. Debug accesses are not ordered against
  // buffered stores, so the test waits for the context's stores to drain before each debug access
  task automatic wait_drained(int c);
    for (int i = 0; i < 200 && iss.sb[c].size() != 0; i++) begin
      tick();
      dkd_tb_pkg::apply_drains();
    end
    if (iss.sb[c].size() != 0)
      dkd_tb_pkg::fail($sformatf("ctx %0d still holds %0d stores 200 cycles after its step", c, iss.sb[c].size()));
  endtask

  task automatic test_debug_mem_order();
    bit [31:0] data;
    step_start();
    dbg_item_write(1, 16'd8, STEP_DATA1 + 32'h40);
    for (int round = 0; round < 8; round++) begin
      dbg_set_pc(1, 32'h410);
      dbg_step(1);
      wait_drained(1);
      dbg_mem_read(STEP_DATA1 + 32'h40, data);
      dbg_mem_write(STEP_DATA1 + 32'h40, next_random(rng), 4'(random_below(15) + 1));
      dbg_step(1);
      dbg_item_read(1, 16'd14, data);
      dbg_step(1);
      wait_drained(1);
      dbg_mem_read(STEP_DATA1 + 32'h44, data);
      dbg_mem_write(STEP_DATA1 + 32'h44, next_random(rng), 4'(random_below(15) + 1));
      dbg_mem_read(STEP_DATA1 + 32'h44, data);
    end
    step_finish();
  endtask

  bit [15:0] debug_offsets[$] = '{DBG_STATUS, DBG_PC, DBG_CAUSE, DBG_SEL, DBG_CFG};
  bit [15:0] debug_holes[$] = '{16'h201C, 16'h20FC, 16'h211C, 16'h2380, 16'h23FC, 16'h2430, 16'h243C, 16'h2448,
                                16'h24FC, 16'h2800, 16'h3000, 16'hFFFC};
  int read_only_csrs[$] = '{CSR_MISA, CSR_MHARTID, CSR_CYCLE, CSR_INSTRET, CSR_TID};

  // a step that meets an interrupt of its context, with and without DBG_CFG.STEPIE. The source rises
  // before the step, at the step, or while the stepped device load waits on the bus
  task automatic test_debug_step_race();
    bit [31:0] data;
    int delay;
    u_mem.configure(dkd_tb_pkg::seed + 5, 100, 100, 20, 40, 0);
    step_start();
    dbg_item_write(2, SEL_CSR + 16'(CSR_MTVEC), DBG_MTVEC2 | 32'h1);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MIE), 32'h0000_0800);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MSTATUS), 32'h0000_0008);
    dbg_item_write(2, 16'd8, STEP_DEVICE);
    dbg_resume(0);
    for (int round = 0; round < 12; round++) begin
      bit stepie = round[0];
      int taken = iss.irqs[2];
      host_write(dbg_reg(2, DBG_CFG), {30'd0, stepie, 1'b0});
      dbg_set_pc(2, (round % 4 < 2) ? STEP_CODE2 : STEP_USER2);
      delay = (round < 4) ? -1 : int'(random_below(24));
      fork
        dbg_step(2);
        begin
          if (delay >= 0) repeat (delay) tick();
          u_irq.set_level(DBG_SOURCE2, 1'b1);
          repeat (2) tick();
          u_irq.set_level(DBG_SOURCE2, 1'b0);
        end
      join
      dbg_expect_cause(2, HALT_STEP);
      dbg_item_read(2, 16'd5, data);
      dbg_item_read(2, 16'd7, data);
      dbg_item_read(2, 16'd21, data);
      dbg_item_read(2, SEL_CSR + 16'(CSR_MEPC), data);
      if (!stepie && iss.irqs[2] != taken) dkd_tb_pkg::fail("interrupt entry during a step without STEPIE");

      // the pending entry is taken by the next step only with STEPIE, then the handler returns
      repeat (20) tick();
      dbg_step(2);
      if (stepie && iss.irqs[2] == taken) dkd_tb_pkg::fail("no interrupt entry in two steps with STEPIE");
      if (iss.pc[2] == DBG_HANDLER2) begin
        dbg_step(2);
        dbg_step(2);
      end
      host_write(dbg_reg(2, DBG_CFG), 32'h2);
      for (int s = 0; s < 4 && iss.irqs[2] == taken; s++) dbg_step(2);
      if (iss.irqs[2] != taken + 1)
        dkd_tb_pkg::fail($sformatf("round %0d: %0d interrupt entries, expected 1", round, iss.irqs[2] - taken));
      while (iss.pc[2] >= DBG_HANDLER2 && iss.pc[2] < DBG_HANDLER2 + 32) dbg_step(2);
    end
    step_finish();
  endtask

  // four breakpoints and two watchpoints at once, each with a context mask, on two secondaries that
  // run the same loop
  task automatic test_debug_points();
    bit [31:0] data;
    int c;
    debug_start(1);
    for (int k = 1; k < 4; k += 2) begin
      dbg_stop(k);
      for (int r = 1; r < 32; r++) dbg_item_write(k, 16'(r), next_random(rng));
      dbg_item_write(k, 16'd8, (k == 1) ? DBG_DATA1 : DBG_DATA1 + 32'h100);
      dbg_item_write(k, {11'd0, DBG_EXIT_REG}, 32'h0);
      dbg_set_pc(k, DBG_LOOP1);
    end

    // loop head for both, the load packet for context 3 only, the loop end for context 1 only
    dbg_set_break(0, DBG_LOOP1, 4'b1010);
    dbg_set_break(1, 32'h420, 4'b1000);
    dbg_set_break(2, 32'h430, 4'b0010);
    dbg_set_break(3, DBG_LOOP1, 4'b0101);
    for (int k = 1; k < 4; k += 2) dbg_resume(k);
    for (int pass = 0; pass < 12; pass++) begin
      c = (pass % 2 == 0) ? 1 : 3;
      dbg_wait_halted(c);
      dbg_expect_cause(c, HALT_BREAK);
      host_check(dbg_reg(c, DBG_PC));
      host_check(dbg_reg(c, DBG_CAUSE));
      dbg_item_read(c, 16'd5, data);
      if (pass < 10) dbg_resume(c);
    end

    // one word for both: stores of context 1 and loads of context 3 halt, the other accesses pass
    for (int i = 0; i < 4; i++) dbg_set_break(i, 32'h0, 4'b0000);
    dbg_item_write(3, 16'd8, DBG_DATA1);
    dbg_set_watch(0, DBG_DATA1 + 8, 4'b0010, 1'b0, 1'b1);
    dbg_set_watch(1, DBG_DATA1 + 8, 4'b1000, 1'b1, 1'b0);
    for (int k = 1; k < 4; k += 2) dbg_resume(k);
    for (int pass = 0; pass < 8; pass++) begin
      c = (pass % 2 == 0) ? 1 : 3;
      dbg_wait_halted(c);
      dbg_expect_cause(c, HALT_WATCH);
      if (iss.pc[c] != ((c == 1) ? DBG_LOOP1 : 32'h420))
        dkd_tb_pkg::fail($sformatf("watchpoint halted context %0d at %08x", c, iss.pc[c]));
      dbg_item_read(c, 16'd10, data);
      if (pass < 6) dbg_resume(c);
    end
    debug_finish();
  endtask

  // a watchpoint hit takes the place of the mpu fault of the same store
  task automatic test_debug_watch_mpu();
    bit [31:0] data;
    step_start();
    dbg_item_write(2, 16'd8, STEP_DATA2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MTVEC), STEP_TRAP);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUADDR0), STEP_USER2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0), (STEP_USER2 + 32'h20) | 32'h0000_000C);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUADDR0) + 16'd1, STEP_DATA2);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MPUCFG0) + 16'd1, STEP_DATA2 | 32'h0000_0009);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MSTATUS), 32'h0000_0000);
    dbg_item_write(2, SEL_CSR + 16'(CSR_MEPC), STEP_USER2);
    dbg_set_watch(0, STEP_DATA2 + 4, 4'b0100, 1'b0, 1'b1);
    dbg_set_pc(2, 32'h620);
    dbg_resume(2);
    dbg_wait_halted(2);
    dbg_expect_cause(2, HALT_WATCH);
    if (iss.pc[2] != STEP_USER2 + 16)
      dkd_tb_pkg::fail($sformatf("store watchpoint in u mode halted at %08x, not at the store", iss.pc[2]));
    dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MEPC), data);
    dbg_mem_read(STEP_DATA2 + 4, data);

    // without the watchpoint the same store faults
    dbg_set_watch(0, 32'h0, 4'b0000, 1'b0, 1'b0);
    dbg_step(2);
    if (iss.pc[2] != STEP_TRAP) dkd_tb_pkg::fail($sformatf("store to a read-only region halted at %08x", iss.pc[2]));
    dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
    dbg_item_read(2, SEL_CSR + 16'(CSR_MTVAL), data);
    dbg_mem_read(STEP_DATA2 + 4, data);
    step_finish();
  endtask
