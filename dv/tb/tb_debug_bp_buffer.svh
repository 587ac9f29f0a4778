  // breakpoint writes that land while the matching packet waits in the packet buffer

  localparam bit [31:0] BUF_CODE1 = 32'h0000_0A00;
  localparam bit [31:0] BUF_LOOP1 = 32'h0000_0A10;
  localparam bit [31:0] BUF_HEAD1 = 32'h0000_0A20;
  localparam bit [31:0] BUF_BODY1 = 32'h0000_0A30;
  localparam bit [31:0] BUF_DEVICE = 32'h4010_0000;
  localparam int BUF_WAIT_CYCLES = 12;
  localparam int BUF_ROUNDS = 9;

  // context 1 loads from a slow device at the end of each pass, so the next two packets sit in
  // its packet buffer until the load returns
  task automatic buffered_program(ref bit [31:0] words[bit [31:0]]);
    debug_program(words);
    put_packet(words, BUF_CODE1, lui(18, BUF_DEVICE[31:12]), addi(19, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, BUF_LOOP1, addi(5, 5, 1), OP_NOP, OP_NOP, lw(19, 18, 16));
    put_packet(words, BUF_HEAD1, addi(6, 19, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, BUF_BODY1, addi(7, 7, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h0A40, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(32'h0A40, BUF_LOOP1)));
    put_packet(words, 32'h0A50, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0A50, 32'h0A50)));
  endtask

  function automatic bit buffered_waiting();
    return u_dut.fe_head_valid[1] && u_dut.fe_head_pc[32+:32] == BUF_HEAD1 && u_dut.irq_hold[1];
  endfunction

  // the head packet of context 1 has been held for a few cycles behind its device load
  task automatic buffered_wait_for_load();
    int held = 0;
    int cycles = 0;
    while (held < BUF_WAIT_CYCLES) begin
      tick();
      held = buffered_waiting() ? held + 1 : 0;
      if (++cycles > 20000) begin
        dkd_tb_pkg::fail("context 1 never waited on its device load with its next packet buffered");
        return;
      end
    end
  endtask

  task automatic test_debug_bp_buffer();
    bit [31:0] status;
    bit [31:0] target;
    longint retired;
    int point;
    int halted_rounds = 0;

    boot_addr = 32'h100;
    debug_words.delete();
    buffered_program(debug_words);
    reset_halted(8);
    load_words(debug_words);
    u_mem.configure(dkd_tb_pkg::seed, 100, 100, 60, 80, 0);
    dkd_tb_pkg::checking = 1;
    debug_start_context(0, boot_addr);
    debug_start_context(1, BUF_CODE1);
    dbg_set_break(0, BUF_HEAD1, 4'b0000);
    dbg_set_break(1, BUF_BODY1, 4'b0000);

    // rounds of three kinds: a breakpoint on the head packet, one on the packet behind it, and one
    // that is cleared while its packet is buffered and so must not halt
    for (int round = 0; round < BUF_ROUNDS; round++) begin
      int kind = round % 3;
      point = (kind == 1) ? 1 : 0;
      target = (kind == 1) ? BUF_BODY1 : BUF_HEAD1;
      if (kind == 2) begin
        host_write(BP_BASE + 16'h4, 32'h2);
        dbg_resume(1);
      end
      buffered_wait_for_load();
      host_write(BP_BASE + 16'(8 * point) + 16'h4, (kind == 2) ? 32'h0 : 32'h2);
      if (!buffered_waiting())
        dkd_tb_pkg::fail($sformatf("round %0d: the packet at %08x left the head before the write completed", round,
                                   BUF_HEAD1));
      if (kind == 1 && u_dut.u_fetch.buf_count[3+:3] < 3'd2)
        dkd_tb_pkg::fail($sformatf("round %0d: the packet at %08x was not buffered behind the head", round,
                                   BUF_BODY1));
      if (kind == 2) begin
        retired = iss.retired[1];
        repeat (400) tick();
        host_read(dbg_reg(1, DBG_STATUS), status);
        if (status[0] || iss.retired[1] < retired + 4)
          dkd_tb_pkg::fail($sformatf("round %0d: a cleared breakpoint stopped context 1 (status %08x, %0d packets)",
                                     round, status, iss.retired[1] - retired));
        continue;
      end
      dbg_wait_halted(1);
      dbg_expect_cause(1, HALT_BREAK);
      if (iss.pc[1] != target)
        dkd_tb_pkg::fail($sformatf("round %0d: halted at %08x, the breakpoint is at %08x", round, iss.pc[1], target));
      halted_rounds++;
      host_write(BP_BASE + 16'(8 * point) + 16'h4, 32'h0);
      if (kind == 0) dbg_resume(1);
    end
    if (halted_rounds != 2 * BUF_ROUNDS / 3)
      dkd_tb_pkg::fail($sformatf("%0d breakpoint halts, expected %0d", halted_rounds, 2 * BUF_ROUNDS / 3));
    debug_finish();
  endtask
