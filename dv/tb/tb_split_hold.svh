  // halts and interrupts of a secondary whose packet waits for slot 3 behind the primary

  localparam bit [31:0] HOLD_LOOP = 32'h0000_0200;
  localparam bit [31:0] HOLD_FREE_LOOP = 32'h0000_0300;
  localparam bit [31:0] HOLD_CTX1_ENTRY = 32'h0000_0400;
  localparam bit [31:0] HOLD_DIVIDE = 32'h0000_0580;
  localparam bit [31:0] HOLD_HANDLER = 32'h0000_0800;
  localparam int HOLD_CTX = 1;
  localparam int HOLD_SOURCE = 9;
  localparam int HOLD_ROUNDS = 6;
  localparam int HOLD_LOOPS = 7;
  localparam int HOLD_PACKET_OPS = 4;
  localparam int HOLD_WAIT_LIMIT = 4000;

  // phase of the primary from its issue: 1 in the hold loop, 2 in the loop that frees slot 3
  int hold_phase = 0;
  int hold_phases = 0;
  longint hold_phase_start = 0;

  // the open packet of the secondary, from its issue outputs
  bit hold_open = 0;
  bit [31:0] hold_open_pc = 0;
  longint hold_open_since = 0;
  longint hold_last_issue = -1;

  // issues of one packet of the secondary while counting
  bit hold_counting = 0;
  bit [31:0] hold_count_pc = 0;
  int hold_count_ops = 0;

  // halt writes and status reads of the secondary
  bit hold_watch = 0;
  longint hold_halt_at = -1;
  longint hold_shown = -1;
  longint hold_shown_worst = -1;
  longint hold_sample = -1;
  bit hold_source_prev = 0;

  always @(posedge clk) begin
    int phase;
    bit issued;
    bit last;
    bit first;
    bit [31:0] pc;
    bit completed;
    if (!rst_n) begin
      hold_phase = 0;
      hold_phases = 0;
      hold_open = 0;
    end else begin
      phase = hold_phase;
      issued = 0;
      last = 0;
      first = 0;
      pc = 0;
      completed = 0;
      for (int s = 0; s < 4; s++) begin
        if (!u_dut.u_top_chk.is_valid[s]) continue;
        if (u_dut.u_top_chk.is_ctx[2*s+:2] == 2'd0) begin
          if (u_dut.u_top_chk.is_pc[32*s+:32] >= HOLD_LOOP && u_dut.u_top_chk.is_pc[32*s+:32] < HOLD_LOOP + 32'h40)
            phase = 1;
          else if (u_dut.u_top_chk.is_pc[32*s+:32] >= HOLD_FREE_LOOP &&
                   u_dut.u_top_chk.is_pc[32*s+:32] < HOLD_FREE_LOOP + 32'h20)
            phase = 2;
        end else if (u_dut.u_top_chk.is_ctx[2*s+:2] == 2'(HOLD_CTX)) begin
          issued = 1;
          pc = u_dut.u_top_chk.is_pc[32*s+:32];
          if (u_dut.u_top_chk.is_first[s]) first = 1;
          if (u_dut.u_top_chk.is_last[s]) last = 1;
          if (hold_counting && pc == hold_count_pc) begin
            hold_count_ops++;
            if (u_dut.u_top_chk.is_last[s]) completed = 1;
          end
        end
      end
      if (completed) hold_counting = 0;
      if (phase != hold_phase) begin
        hold_phase = phase;
        hold_phase_start = dkd_tb_pkg::cycle;
        if (phase == 1) hold_phases++;
      end

      if (issued) begin
        hold_last_issue = dkd_tb_pkg::cycle;
        if (last) hold_open = 0;
        else if (first || !hold_open) begin
          hold_open = 1;
          hold_open_pc = pc;
          hold_open_since = dkd_tb_pkg::cycle;
        end
        if (hold_halt_at >= 0 && dkd_tb_pkg::cycle >= hold_halt_at + HALT_SHOWN + 1)
          dkd_tb_pkg::fail($sformatf("context %0d issued packet %08x in cycle %0d, the halt written in cycle %0d flushed it from cycle %0d",
                                     HOLD_CTX, pc, dkd_tb_pkg::cycle, hold_halt_at, hold_halt_at + HALT_SHOWN + 1));
      end

      // every status read from HALT_SHOWN cycles after the write shows the context halted and quiet,
      // because nothing of it is outstanding
      if (hold_watch && s_apb_psel && s_apb_penable && s_apb_pready) begin
        if (s_apb_pwrite && s_apb_paddr == dbg_reg(HOLD_CTX, DBG_CTRL) && s_apb_pwdata[0]) begin
          hold_halt_at = dkd_tb_pkg::cycle;
          hold_shown = -1;
        end else if (!s_apb_pwrite && s_apb_paddr == dbg_reg(HOLD_CTX, DBG_STATUS) && hold_halt_at >= 0) begin
          if (s_apb_prdata[0] && s_apb_prdata[6:4] == 3'(ST_HALT) && hold_shown < 0)
            hold_shown = dkd_tb_pkg::cycle - hold_halt_at;
          if (dkd_tb_pkg::cycle >= hold_halt_at + HALT_SHOWN &&
              !(s_apb_prdata[0] && s_apb_prdata[6:4] == 3'(ST_HALT)))
            dkd_tb_pkg::fail($sformatf("context %0d: DBG_STATUS %08x in cycle %0d, halted and quiet due from cycle %0d after the write in cycle %0d",
                                       HOLD_CTX, s_apb_prdata, dkd_tb_pkg::cycle, hold_halt_at + HALT_SHOWN,
                                       hold_halt_at));
        end
      end

      if (irq_src[HOLD_SOURCE] && !hold_source_prev) hold_sample = dkd_tb_pkg::cycle;
      hold_source_prev = irq_src[HOLD_SOURCE];
    end
  end

  task automatic hold_wait_phase(int phases);
    int waited = 0;
    while (hold_phases < phases && waited < 4 * HOLD_WAIT_LIMIT && !end_seen) begin
      tick();
      waited++;
    end
    if (hold_phases < phases) dkd_tb_pkg::fail($sformatf("the primary never entered hold loop %0d", phases));
  endtask

  // the secondary's packet has issued its other operations and waited for slot 3 at least this long
  task automatic hold_wait_open(int cycles);
    int waited = 0;
    while (!(hold_phase == 1 && hold_open && dkd_tb_pkg::cycle - hold_open_since >= cycles &&
             dkd_tb_pkg::cycle - hold_phase_start >= 50) && waited < HOLD_WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (!(hold_phase == 1 && hold_open))
      dkd_tb_pkg::fail($sformatf("context %0d never waited with a partly issued packet in hold loop %0d", HOLD_CTX,
                                 hold_phases));
  endtask

  task automatic hold_expect_phase(int phase, string what);
    if (hold_phase != phase)
      dkd_tb_pkg::fail($sformatf("%s with the primary in phase %0d, expected %0d; the hold loop is too short", what,
                                 hold_phase, phase));
  endtask

  // a halt written while the packet waits, timed from its access cycle
  task automatic hold_halt(bit [31:0] open_pc);
    if (!hold_open || hold_open_pc != open_pc)
      dkd_tb_pkg::fail($sformatf("context %0d packet %08x not partly issued at the halt", HOLD_CTX, open_pc));
    hold_halt_at = -1;
    hold_watch = 1;
    host_write(dbg_reg(HOLD_CTX, DBG_CTRL), 32'h1);
    dbg_wait_halted(HOLD_CTX);
    dbg_expect_cause(HOLD_CTX, HALT_REQUEST);
    hold_watch = 0;
    hold_open = 0;
    if (iss.pc[HOLD_CTX] != open_pc)
      dkd_tb_pkg::fail($sformatf("context %0d halted at %08x, the partly issued packet was %08x", HOLD_CTX,
                                 iss.pc[HOLD_CTX], open_pc));
    if (hold_shown < 0) dkd_tb_pkg::fail("no DBG_STATUS read showed the halt");
    else if (hold_shown > hold_shown_worst) hold_shown_worst = hold_shown;
  endtask

  task automatic hold_read_items();
    bit [31:0] data;
    for (int r = 1; r < 32; r++) dbg_item_read(HOLD_CTX, 16'(r), data);
    for (int a = 0; a < 8; a++) dbg_item_read(HOLD_CTX, SEL_ACC + 16'(a), data);
    dbg_item_read(HOLD_CTX, SEL_CSR + 16'(CSR_MSTATUS), data);
    dbg_item_read(HOLD_CTX, SEL_CSR + 16'(CSR_MEPC), data);
    dbg_item_read(HOLD_CTX, SEL_CSR + 16'(CSR_MCAUSE), data);
  endtask

  // operations of the packet at pc from the resume, step or mret that lets it run again up to the
  // one that completes it
  task automatic hold_count_from(bit [31:0] pc);
    hold_count_pc = pc;
    hold_count_ops = 0;
    hold_counting = 1;
  endtask

  // the next retire of the secondary is the dropped packet, once the primary frees slot 3,
  // and each of its operations issued once since it was let run again
  task automatic hold_expect_completion(bit [31:0] pc, int retired_before, string what);
    int waited = 0;
    while (iss.retired[HOLD_CTX] == retired_before && waited < HOLD_WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (iss.retired[HOLD_CTX] == retired_before) begin
      dkd_tb_pkg::fail($sformatf("%s: packet %08x of context %0d never retired", what, pc, HOLD_CTX));
      return;
    end
    hold_expect_phase(2, $sformatf("%s: packet %08x retired", what, pc));
    if (hold_count_ops != HOLD_PACKET_OPS)
      dkd_tb_pkg::fail($sformatf("%s: packet %08x issued %0d operations before it retired, it holds %0d", what, pc,
                                 hold_count_ops, HOLD_PACKET_OPS));
  endtask

  int hold_halts = 0;
  int hold_step_halts = 0;
  int hold_divides = 0;

  // per hold loop: a halt with every item read, a halt of the divide packet, a step of it
  // halted again while it waits, then the resume that lets it complete
  task automatic hold_halt_rounds(int loop);
    bit [31:0] open_pc;
    bit [31:0] halted_pc;
    int retired_before;

    hold_wait_open(3 + random_below(8));
    repeat (random_below(4)) tick();
    open_pc = hold_open_pc;
    hold_halt(open_pc);
    hold_halts++;
    hold_read_items();
    if (loop % 2 == 1) dbg_set_pc(HOLD_CTX, HOLD_DIVIDE);
    halted_pc = iss.pc[HOLD_CTX];
    hold_expect_phase(1, "first resume");
    hold_halt_at = -1;
    dbg_resume(HOLD_CTX);

    hold_wait_open(3 + random_below(8));
    if (hold_open_pc != halted_pc)
      dkd_tb_pkg::fail($sformatf("after the resume context %0d issued %08x first, not %08x", HOLD_CTX, hold_open_pc,
                                 halted_pc));
    open_pc = hold_open_pc;
    if (open_pc == HOLD_DIVIDE) hold_divides++;
    hold_halt(open_pc);
    hold_halts++;
    hold_read_items();

    // a step that cannot finish, and a halt written during it
    hold_expect_phase(1, "step");
    hold_halt_at = -1;
    host_write(dbg_reg(HOLD_CTX, DBG_CTRL), 32'h4);
    hold_wait_open(3 + random_below(8));
    if (hold_open_pc != open_pc)
      dkd_tb_pkg::fail($sformatf("the step of context %0d issued %08x first, not %08x", HOLD_CTX, hold_open_pc,
                                 open_pc));
    hold_halt(open_pc);
    hold_step_halts++;
    hold_read_items();

    retired_before = int'(iss.retired[HOLD_CTX]);
    hold_expect_phase(1, "last resume");
    hold_count_from(open_pc);
    hold_halt_at = -1;
    dbg_resume(HOLD_CTX);
    hold_expect_completion(open_pc, retired_before, "resume");
  endtask

  longint hold_latency_best = 1000;
  longint hold_latency_worst = -1;
  int hold_entries = 0;

  // per hold loop: an edge while the packet waits, its handler up to the mret, which waits for
  // slot 3, and then the dropped packet
  task automatic hold_irq_round();
    bit [31:0] open_pc;
    int irqs_before;
    int first;
    int retired_at_entry;
    int waited;
    longint latency;

    // the model times the entry only after the context has retired nothing for a while
    hold_wait_open(IRQ_LEVEL_WINDOW + 8 + random_below(8));
    repeat (random_below(4)) tick();
    open_pc = hold_open_pc;
    irqs_before = int'(iss.irqs[HOLD_CTX]);
    first = `MERGE_WAIT.first_issue_cycles[HOLD_CTX].size();
    hold_sample = -1;
    u_irq.set_level(HOLD_SOURCE, 1'b1);
    repeat (3) tick();
    u_irq.set_level(HOLD_SOURCE, 1'b0);

    waited = 0;
    while (iss.irqs[HOLD_CTX] == irqs_before && waited < 200) begin
      tick();
      waited++;
    end
    if (iss.irqs[HOLD_CTX] == irqs_before) begin
      dkd_tb_pkg::fail($sformatf("context %0d never entered its handler with packet %08x partly issued", HOLD_CTX,
                                 open_pc));
      return;
    end
    retired_at_entry = int'(iss.retired[HOLD_CTX]);
    hold_count_from(open_pc);
    if (iss.mepc[HOLD_CTX] != open_pc)
      dkd_tb_pkg::fail($sformatf("entry of context %0d with mepc %08x, the partly issued packet was %08x", HOLD_CTX,
                                 iss.mepc[HOLD_CTX], open_pc));

    waited = 0;
    while (`MERGE_WAIT.first_issue_cycles[HOLD_CTX].size() == first && waited < 200) begin
      tick();
      waited++;
    end
    if (`MERGE_WAIT.first_issue_cycles[HOLD_CTX].size() == first || hold_sample < 0) begin
      dkd_tb_pkg::fail($sformatf("no handler packet of context %0d issued", HOLD_CTX));
      return;
    end
    latency = `MERGE_WAIT.first_issue_cycles[HOLD_CTX][first] - hold_sample;
    if (!`MERGE_WAIT.first_issue_boosted[HOLD_CTX][first])
      dkd_tb_pkg::fail($sformatf("first handler packet of context %0d issued without the boost", HOLD_CTX));
    if (latency > latency_limit)
      dkd_tb_pkg::fail($sformatf("interrupt latency %0d cycles on context %0d with packet %08x partly issued, edge sampled in cycle %0d, requirement %0d",
                                 latency, HOLD_CTX, open_pc, hold_sample, latency_limit));
    if (latency > hold_latency_worst) hold_latency_worst = latency;
    if (latency < hold_latency_best) hold_latency_best = latency;
    hold_entries++;

    // the handler's alu packets retire in the hold loop, its mret once slot 3 is free
    waited = 0;
    while (iss.retired[HOLD_CTX] < retired_at_entry + 2 && waited < 200) begin
      tick();
      waited++;
    end
    if (iss.retired[HOLD_CTX] < retired_at_entry + 2)
      dkd_tb_pkg::fail($sformatf("the handler of context %0d did not run", HOLD_CTX));
    hold_expect_phase(1, "handler");
    waited = 0;
    while (iss.retired[HOLD_CTX] < retired_at_entry + 3 && waited < HOLD_WAIT_LIMIT) begin
      tick();
      waited++;
    end
    hold_expect_phase(2, "mret");
    hold_expect_completion(open_pc, retired_at_entry + 3, "mret");
  endtask

  task automatic hold_run(bit with_secondary, bit irq_mode);
    reset_halted(8);
    hold_phases = 0;
    hold_phase = 0;
    hold_open = 0;
    hold_counting = 0;
    load_image(image_path);
    host_write(16'h1000 + 16'(4 * HOLD_SOURCE), 32'h0000_0033 | (32'(HOLD_CTX) << 8));
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    dkd_tb_pkg::record_base = dkd_tb_pkg::cycle;
    dkd_tb_pkg::record_on = 1;
    // the secondary starts during the first hold loop and reaches its own loop in the free loop after it
    if (with_secondary) begin
      debug_start_context(HOLD_CTX, HOLD_CTX1_ENTRY);
      for (int loop = 2; loop <= HOLD_LOOPS; loop++) begin
        hold_wait_phase(loop);
        if (irq_mode) hold_irq_round();
        else hold_halt_rounds(loop);
      end
    end
    wait_end();
    halt_all();
    final_checks();
  endtask

  // each test runs the primary alone first, then with the secondary, and compares its retire cycles
  task automatic test_split_hold();
    longint alone_cycles[$];
    bit [31:0] alone_pcs[$];
    int differ = 0;
    int compared;
    string first = "";
    bit irq_mode = dkd_tb_pkg::test_name == "split_hold_irq";

    dkd_tb_pkg::record_on = 0;
    hold_run(0, irq_mode);
    alone_cycles = dkd_tb_pkg::record_cycles;
    alone_pcs = dkd_tb_pkg::record_pcs;

    dkd_tb_pkg::record_on = 0;
    dkd_tb_pkg::record_done = 0;
    dkd_tb_pkg::record_cycles.delete();
    dkd_tb_pkg::record_pcs.delete();
    dkd_tb_pkg::checking = 0;
    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    hold_run(1, irq_mode);

    compared = (alone_cycles.size() < dkd_tb_pkg::record_cycles.size()) ? alone_cycles.size() :
        dkd_tb_pkg::record_cycles.size();
    for (int i = 0; i < compared; i++) begin
      if (alone_pcs[i] != dkd_tb_pkg::record_pcs[i] || alone_cycles[i] != dkd_tb_pkg::record_cycles[i]) begin
        if (differ == 0)
          first = $sformatf("packet %0d at %08x retired at +%0d alone and %08x at +%0d with the secondary", i,
                            alone_pcs[i], alone_cycles[i], dkd_tb_pkg::record_pcs[i], dkd_tb_pkg::record_cycles[i]);
        differ++;
      end
    end
    if (alone_cycles.size() != dkd_tb_pkg::record_cycles.size()) differ++;

    if (irq_mode)
      $display("split hold: %0d interrupt entries with a packet of context %0d partly issued, %0d to %0d cycles from sampling to the first handler issue (requirement: at most %0d)",
               hold_entries, HOLD_CTX, hold_latency_best, hold_latency_worst, latency_limit);
    else
      $display("split hold: %0d halts and %0d halts during a step with a packet of context %0d partly issued, %0d of them of a packet with a divide, DBG_STATUS halted and quiet at most %0d cycles after the write (requirement: from %0d cycles)",
               hold_halts, hold_step_halts, HOLD_CTX, hold_divides, hold_shown_worst, HALT_SHOWN);
    $display("timing isolation: %0d primary packets compared between a run alone and a run with context %0d halted or interrupted, %0d retire cycles differ (requirement: 0 differ)",
             compared, HOLD_CTX, differ);
    if (irq_mode && hold_entries != HOLD_ROUNDS)
      dkd_tb_pkg::fail($sformatf("%0d of %0d interrupt entries measured", hold_entries, HOLD_ROUNDS));
    if (!irq_mode && (hold_halts != 2 * HOLD_ROUNDS || hold_step_halts != HOLD_ROUNDS || hold_divides == 0))
      dkd_tb_pkg::fail($sformatf("%0d halts, %0d halts during a step and %0d divide packets, expected %0d, %0d and some",
                                 hold_halts, hold_step_halts, hold_divides, 2 * HOLD_ROUNDS, HOLD_ROUNDS));
    if (compared == 0) dkd_tb_pkg::fail("timing isolation: no primary packet retired");
    if (differ != 0) dkd_tb_pkg::fail({"timing isolation: ", first});
  endtask
