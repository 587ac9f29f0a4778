  // registers of the check_words entry of the dtcm_dma program
  localparam bit [4:0] CHECK_BASE_REG = 5'd25;
  localparam bit [4:0] CHECK_PASS_REG = 5'd27;
  localparam bit [4:0] CHECK_VALUE_REGS[4] = '{5'd22, 5'd23, 5'd24, 5'd26};

  task automatic wait_check_pass(int c, bit [31:0] passes);
    for (int i = 0; i < 4000 && iss.x[c][CHECK_PASS_REG] == passes && !end_seen; i++) tick();
    if (end_seen && end_value != 1)
      dkd_tb_pkg::fail($sformatf("context %0d failed its check of the debug words, end code %08x", c, end_value));
    else if (iss.x[c][CHECK_PASS_REG] != passes + 1)
      dkd_tb_pkg::fail($sformatf("context %0d did not finish its check of the debug words", c));
  endtask

  // halt a context, write its four debug words, point it at check_words and resume it, so that its
  // first packets load the words and compare them with the values written into its registers
  task automatic debug_words_round(int c, bit full);
    bit [31:0] base = DTCM_DEBUG_LO + 64 * c;
    bit [31:0] value[4];
    bit [3:0] strb[4];
    bit [31:0] expected[4];
    bit [31:0] old;
    int order[$] = '{0, 1, 2, 3};
    bit [31:0] passes;

    dbg_halt(c);
    for (int i = 0; i < 4; i++) begin
      old = iss.read_word(base + 4 * i);
      strb[i] = full ? 4'hF : 4'(random_below(15) + 1);
      value[i] = next_random(rng);
      expected[i] = strobe_merge(old, value[i], strb[i]);
      if (expected[i] == old) begin
        value[i] = ~value[i];
        expected[i] = strobe_merge(old, value[i], strb[i]);
      end
    end
    for (int i = 3; i > 0; i--) begin
      int other = int'(random_below(i + 1));
      int kept = order[i];
      order[i] = order[other];
      order[other] = kept;
    end

    // registers and pc first, so that the resume follows the last memory write at once
    dbg_item_write(c, 16'(CHECK_BASE_REG), base);
    for (int i = 0; i < 4; i++) dbg_item_write(c, 16'(CHECK_VALUE_REGS[i]), expected[i]);
    dbg_set_pc(c, ENTRY_CHECK);
    passes = iss.x[c][CHECK_PASS_REG];
    foreach (order[i]) dbg_mem_write(base + 4 * order[i], value[order[i]], strb[order[i]]);
    dbg_resume(c);
    wait_check_pass(c, passes);
  endtask

  // every context runs the work loop of dtcm_dma while the debugger rewrites words it then loads
  task automatic test_dtcm_debug_resume();
    int rounds = 48;
    bit seen[NCTX];
    void'($value$plusargs("debug_rounds=%d", rounds));
    reset_halted(8);
    load_image(image_path);
    dkd_tb_pkg::checking = 1;
    if ($test$plusargs("dtcm_traffic")) begin
      dtcm_write_check = 1;
      start_dtcm_traffic();
    end
    start_context(0, boot_addr);
    start_secondaries();
    repeat (300) tick();
    foreach (seen[c]) seen[c] = 0;
    for (int round = 0; round < rounds && !end_seen; round++) begin
      int c = int'(random_below(NCTX));
      if (iss.state[c] == ST_FREE) continue;
      repeat (20 + random_below(200)) tick();
      debug_words_round(c, !seen[c]);
      seen[c] = 1;
    end
    for (int c = 0; c < NCTX; c++)
      if (iss.state[c] != ST_FREE)
        $display("context %0d: %0d checks of the debug words passed", c, iss.x[c][CHECK_PASS_REG]);
    require(iss.x[0][CHECK_PASS_REG] != 0, "the primary never checked its debug words");
    if (dtcm_traffic_on) stop_dtcm_traffic();
    finish_parked();
    if (dtcm_write_check) report_write_checks(5);
  endtask

  // debug reads and writes of d-tcm words between the words of dma bursts to the same banks, each
  // access and each beat timed against WAIT_LIMIT with the primary parked in WFI
  task automatic dtcm_debug_traffic(int accesses);
    bit [31:0] addr;
    bit [31:0] data;
    for (int i = 0; i < accesses; i++) begin
      repeat (random_below(12)) tick();
      addr = DTCM_DEBUG_LO + 4 * random_below(64);
      case (random_below(4))
        0: dbg_mem_write(addr, next_random(rng), 4'(random_below(15) + 1));
        1: begin
          dbg_mem_write(addr, next_random(rng));
          dbg_mem_read(addr, data);
        end
        2: dbg_mem_read(DTCM_TABLE_LO + 4 * random_below(512), data);
        default: begin
          if (known_mask(addr) == 0) dbg_mem_write(addr, next_random(rng));
          dbg_mem_read(addr, data);
        end
      endcase
    end
  endtask

  task automatic test_dtcm_debug_mix();
    int accesses = 600;
    void'($value$plusargs("debug_accesses=%d", accesses));
    reset_halted(8);
    load_image(image_path);
    u_dma.configure(dkd_tb_pkg::seed + 1, 0, 100);
    dkd_tb_pkg::checking = 1;
    dtcm_write_check = 1;
    start_context(0, boot_addr);
    start_secondaries();
    repeat (100) tick();
    host_expect(16'h0010, 32'h0000_0007, 32'h0000_0003);
    wait_check = 1;
    dtcm_traffic_on = 1;
    fork
      dtcm_burst_writer();
      begin
        bit [31:0] addr;
        bit [7:0] len;
        bit [2:0] size;
        bit [1:0] burst;
        dtcm_traffic_busy++;
        while (dtcm_traffic_on) begin
          window_burst(DTCM_TABLE_LO, DTCM_TABLE_HI, addr, len, size, burst);
          checked_read(addr, len, size, burst, 20000);
        end
        dtcm_traffic_busy--;
      end
    join_none
    tick();
    dtcm_debug_traffic(accesses);
    stop_dtcm_traffic();
    wait_check = 0;
    $display("d-tcm debug words: %0d timed, %0d of them during a burst, at most %0d wait states (limit %0d)",
             debug_words_timed, debug_words_in_bursts, debug_wait_worst, WAIT_LIMIT);
    $display("d-tcm bursts: %0d writes, longest wait for a read beat %0d, a write beat %0d, a write response %0d cycles (limit %0d)",
             dtcm_write_bursts, r_wait_worst, w_wait_worst, b_wait_worst, WAIT_LIMIT);
    require(debug_words_in_bursts >= accesses / 2, $sformatf("only %0d of %0d debug words met a burst",
                                                             debug_words_in_bursts, debug_words_timed));
    report_write_checks(10);
    finish_parked();
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask
