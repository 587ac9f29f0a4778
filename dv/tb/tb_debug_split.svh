  // steps of a split secondary packet

  localparam bit [31:0] SPLIT_DATA0 = 32'h0002_1000;
  localparam bit [31:0] SPLIT_LOOP0 = 32'h0000_0110;
  localparam bit [31:0] SPLIT_LOOP1 = 32'h0000_0410;
  localparam bit [31:0] SPLIT_HANDLER1 = 32'h0000_2800;
  localparam int SPLIT_SOURCE = 9;
  localparam int SPLIT_CTX = 1;
  localparam int SPLIT_STEPS = 24;

  // the issue of the watched packet, per slot, as seen at the merge unit's outputs
  bit split_watch = 0;
  bit split_irq_armed = 0;
  longint split_slot_cycle[4];
  longint split_irq_cycle = -1;
  int split_part_cycles = 0;

  always @(posedge clk) begin
    bit issued;
    bit all_slots;
    issued = 0;
    all_slots = 1;
    if (rst_n && split_watch) begin
      for (int s = 0; s < 4; s++) begin
        if (u_dut.u_top_chk.is_valid[s] && u_dut.u_top_chk.is_ctx[2*s+:2] == 2'(SPLIT_CTX) &&
            u_dut.u_top_chk.is_pc[32*s+:32] == SPLIT_LOOP1 && split_slot_cycle[s] < 0) begin
          split_slot_cycle[s] = dkd_tb_pkg::cycle;
          issued = 1;
        end
        if (split_slot_cycle[s] < 0) all_slots = 0;
      end
      if (issued) split_part_cycles++;
      if (issued && !all_slots && split_irq_armed) begin
        u_irq.set_level(SPLIT_SOURCE, 1'b1);
        split_irq_cycle = dkd_tb_pkg::cycle;
        split_irq_armed = 0;
      end else if (split_irq_cycle >= 0 && dkd_tb_pkg::cycle == split_irq_cycle + 2) begin
        u_irq.set_level(SPLIT_SOURCE, 1'b0);
      end
    end
  end

  // the primary holds slot 3 in every packet but one, which takes slots 0 to 2,
  // so the secondary's four-operation packet waits for slot 3 after its other parts
  task automatic split_program(ref bit [31:0] words[bit [31:0]]);
    put_packet(words, 32'h0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0, 32'h0)));

    put_packet(words, 32'h100, lui(8, 20'h21), addi(5, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, SPLIT_LOOP0, OP_NOP, OP_NOP, OP_NOP, lw(10, 8, 0));
    put_packet(words, SPLIT_LOOP0 + 32'h10, OP_NOP, OP_NOP, OP_NOP, lw(11, 8, 4));
    put_packet(words, SPLIT_LOOP0 + 32'h20, OP_NOP, OP_NOP, OP_NOP, lw(12, 8, 8));
    put_packet(words, SPLIT_LOOP0 + 32'h30, OP_NOP, OP_NOP, OP_NOP, lw(13, 8, 12));
    put_packet(words, SPLIT_LOOP0 + 32'h40, OP_NOP, OP_NOP, OP_NOP, sw(5, 8, 16));
    put_packet(words, SPLIT_LOOP0 + 32'h50, OP_NOP, OP_NOP, OP_NOP, lw(14, 8, 16));
    put_packet(words, SPLIT_LOOP0 + 32'h60, addi(5, 5, 1), addi(6, 6, 3), mul(7, 5, 6), OP_NOP);
    put_packet(words, SPLIT_LOOP0 + 32'h70, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(SPLIT_LOOP0 + 32'h70,
                                                                                             SPLIT_LOOP0)));
    put_packet(words, SPLIT_LOOP0 + 32'h80, lui(28, 20'h80000), addi(29, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, SPLIT_LOOP0 + 32'h90, OP_NOP, OP_NOP, OP_NOP, sw(29, 28, -16));
    put_packet(words, SPLIT_LOOP0 + 32'hA0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(SPLIT_LOOP0 + 32'hA0,
                                                                              SPLIT_LOOP0 + 32'hA0)));

    put_packet(words, 32'h400, lui(8, 20'h22), addi(5, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, SPLIT_LOOP1, addi(5, 5, 1), addi(6, 6, 5), mul(7, 5, 5), sw(5, 8, 8));
    put_packet(words, SPLIT_LOOP1 + 32'h10, addi(9, 9, 1), OP_NOP, OP_NOP, lw(10, 8, 8));
    put_packet(words, SPLIT_LOOP1 + 32'h20, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(SPLIT_LOOP1 + 32'h20,
                                                                                             SPLIT_LOOP1)));
    put_packet(words, SPLIT_LOOP1 + 32'h30, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(SPLIT_LOOP1 + 32'h30,
                                                                              SPLIT_LOOP1 + 32'h30)));
    put_packet(words, SPLIT_HANDLER1, addi(21, 21, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, SPLIT_HANDLER1 + 32'h10, OP_NOP, OP_NOP, OP_NOP, mret());

    for (int i = 0; i < 8; i++) words[SPLIT_DATA0+4*i] = 32'h3000 + i;
  endtask

  task automatic test_debug_split();
    bit [31:0] words[bit [31:0]];
    bit [31:0] data;
    int irqs_before;
    int split_steps[2];
    int edges[2];
    int completed[2];
    int entries[2];

    boot_addr = 32'h100;
    split_program(words);
    reset_halted(8);
    load_words(words);
    host_write(16'h1000 + 16'(4 * SPLIT_SOURCE), 32'h0000_0033 | (32'(SPLIT_CTX) << 8));
    dkd_tb_pkg::checking = 1;
    debug_start_context(0, boot_addr);
    debug_start_context(SPLIT_CTX, 32'h400);
    repeat (200) tick();

    // direct vector, the external interrupt enabled in mie and mstatus
    dbg_halt(SPLIT_CTX);
    dbg_item_write(SPLIT_CTX, SEL_CSR + 16'(CSR_MTVEC), SPLIT_HANDLER1);
    dbg_item_write(SPLIT_CTX, SEL_CSR + 16'(CSR_MIE), 32'h0000_0800);
    dbg_item_write(SPLIT_CTX, SEL_CSR + 16'(CSR_MSTATUS), 32'h0000_0008);

    for (int stepie = 0; stepie < 2; stepie++) begin
      split_steps[stepie] = 0;
      edges[stepie] = 0;
      completed[stepie] = 0;
      entries[stepie] = 0;
      host_write(dbg_reg(SPLIT_CTX, DBG_CFG), {30'd0, stepie[0], 1'b0});
      for (int i = 0; i < SPLIT_STEPS; i++) begin
        dbg_set_pc(SPLIT_CTX, SPLIT_LOOP1);
        foreach (split_slot_cycle[s]) split_slot_cycle[s] = -1;
        split_part_cycles = 0;
        split_irq_cycle = -1;
        split_irq_armed = 1;
        split_watch = 1;
        irqs_before = iss.irqs[SPLIT_CTX];
        repeat (random_below(5)) tick();
        dbg_step(SPLIT_CTX);
        dbg_expect_cause(SPLIT_CTX, HALT_STEP);
        repeat (4) tick();
        split_watch = 0;
        split_irq_armed = 0;

        // the edge is raised only while the packet is partly issued
        if (split_part_cycles > 1) split_steps[stepie]++;
        if (split_irq_cycle >= 0) edges[stepie]++;
        if (split_irq_cycle >= 0 && iss.pc[SPLIT_CTX] == SPLIT_LOOP1 + 16) completed[stepie]++;

        // without STEPIE the packet completes and the edge waits for the resume
        if (stepie == 0) begin
          if (iss.irqs[SPLIT_CTX] != irqs_before)
            dkd_tb_pkg::fail($sformatf("step %0d without STEPIE took an interrupt", i));
          if (split_irq_cycle >= 0 && iss.pc[SPLIT_CTX] != SPLIT_LOOP1 + 16)
            dkd_tb_pkg::fail($sformatf("step %0d without STEPIE halted at %08x, not after the stepped packet", i,
                                       iss.pc[SPLIT_CTX]));
        end else if (iss.irqs[SPLIT_CTX] != irqs_before) begin
          entries[stepie]++;
          if (iss.pc[SPLIT_CTX] != SPLIT_HANDLER1)
            dkd_tb_pkg::fail($sformatf("step %0d with STEPIE took the interrupt and halted at %08x, not at the handler",
                                       i, iss.pc[SPLIT_CTX]));
        end
        dbg_item_read(SPLIT_CTX, 16'd5, data);
        dbg_item_read(SPLIT_CTX, 16'd21, data);

        // an edge still pending is taken once the context runs, and a handler
        // entered by the step returns through its mret
        if (split_irq_cycle >= 0) begin
          dbg_resume(SPLIT_CTX);
          for (int wait_cycles = 0; wait_cycles < 300 && iss.irqs[SPLIT_CTX] == irqs_before; wait_cycles++) tick();
          if (iss.irqs[SPLIT_CTX] == irqs_before)
            dkd_tb_pkg::fail($sformatf("the edge of step %0d was never taken after the resume", i));
          repeat (40) tick();
          dbg_halt(SPLIT_CTX);
        end
      end
      $display("split steps, STEPIE %0d: %0d of %0d stepped packets issued in two or more parts, %0d edges raised between the parts, after which %0d packets completed as the step and %0d interrupt entries counted as the step",
               stepie, split_steps[stepie], SPLIT_STEPS, edges[stepie], completed[stepie], entries[stepie]);
      if (split_steps[stepie] == 0 || edges[stepie] == 0)
        dkd_tb_pkg::fail($sformatf("STEPIE %0d: no stepped packet seen in parts with an edge between them", stepie));
    end
    dbg_resume(SPLIT_CTX);
    debug_finish();
  endtask
