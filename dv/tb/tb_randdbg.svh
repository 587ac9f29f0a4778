  // halts, steps and interrupts of the secondaries of a randdbg program at random cycles

  localparam int RDBG_SOURCE = 8;
  localparam int RDBG_SOURCES = 2;
  localparam int RDBG_OFFSETS = 16;

  // the open packet of every context, from the issue outputs
  bit rdbg_open[NCTX];
  longint rdbg_open_since[NCTX];

  bit rdbg_on = 0;
  bit rdbg_debug_busy = 0;
  bit rdbg_irq_busy = 0;
  bit rdbg_poll_busy = 0;
  bit [63:0] rdbg_source_prev = 0;

  // halt writes and edges that met a partly issued packet, by cycles since its first part issued
  int rdbg_halt_offsets[RDBG_OFFSETS];
  int rdbg_edge_offsets[RDBG_OFFSETS];
  int rdbg_halt_writes = 0;
  int rdbg_edges = 0;
  int rdbg_step_halts = 0;
  int rdbg_steps = 0;
  int rdbg_rounds = 0;

  // with +program_halts=<c> the primary halts and resumes context c with stores, and the host only reads
  // its status
  int rdbg_program_ctx = -1;
  int rdbg_program_reads = 0;
  int rdbg_program_seen = 0;

  always @(posedge clk) begin
    bit issued[NCTX];
    bit first[NCTX];
    bit last[NCTX];
    int c;
    int offset;
    if (!rst_n) begin
      foreach (rdbg_open[i]) rdbg_open[i] = 0;
      rdbg_source_prev = 0;
    end else begin
      foreach (issued[i]) begin
        issued[i] = 0;
        first[i] = 0;
        last[i] = 0;
      end
      for (int s = 0; s < 4; s++) begin
        if (!u_dut.u_top_chk.is_valid[s]) continue;
        c = int'(u_dut.u_top_chk.is_ctx[2*s+:2]);
        issued[c] = 1;
        if (u_dut.u_top_chk.is_first[s]) first[c] = 1;
        if (u_dut.u_top_chk.is_last[s]) last[c] = 1;
      end
      for (int i = 0; i < NCTX; i++) begin
        if (!issued[i]) continue;
        if (last[i]) rdbg_open[i] = 0;
        else if (first[i] || !rdbg_open[i]) begin
          rdbg_open[i] = 1;
          rdbg_open_since[i] = dkd_tb_pkg::cycle;
        end
      end

      if (rdbg_on && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
          s_apb_paddr[15:10] == SYS_DBG[15:10] && s_apb_paddr[7:0] == 8'h00 && s_apb_pwdata[0]) begin
        c = int'(s_apb_paddr[9:8]);
        rdbg_halt_writes++;
        if (rdbg_open[c]) begin
          offset = int'(dkd_tb_pkg::cycle - rdbg_open_since[c]);
          rdbg_halt_offsets[(offset < RDBG_OFFSETS) ? offset : RDBG_OFFSETS - 1]++;
        end
      end
      for (int n = RDBG_SOURCE; n < RDBG_SOURCE + RDBG_SOURCES * (NCTX - 1); n++) begin
        if (!rdbg_on || !irq_src[n] || rdbg_source_prev[n]) continue;
        c = 1 + (n - RDBG_SOURCE) / RDBG_SOURCES;
        rdbg_edges++;
        if (rdbg_open[c]) begin
          offset = int'(dkd_tb_pkg::cycle - rdbg_open_since[c]);
          rdbg_edge_offsets[(offset < RDBG_OFFSETS) ? offset : RDBG_OFFSETS - 1]++;
        end
      end
      rdbg_source_prev = irq_src;
    end
  end

  task automatic rdbg_wait_open(int c, int limit);
    int waited = 0;
    while (!rdbg_open[c] && waited < limit && rdbg_on) begin
      tick();
      waited++;
    end
  endtask

  task automatic rdbg_read_items(int c);
    bit [31:0] data;
    for (int i = 0; i < 3; i++) dbg_item_read(c, 16'(1 + random_below(31)), data);
    dbg_item_read(c, SEL_ACC + 16'(random_below(8)), data);
    dbg_item_read(c, SEL_CSR + 16'(CSR_MEPC), data);
    dbg_item_read(c, SEL_CSR + 16'(CSR_MSTATUS), data);
  endtask

  // a halt, mostly into a partly issued packet, register reads, steps, some of them halted
  // before they finish, and the resume
  task automatic rdbg_debug();
    int c;
    int steps;
    bit halted;
    while (rdbg_on) begin
      repeat (20 + random_below(200)) tick();
      c = 1 + random_below(NCTX - 1);
      if (c == rdbg_program_ctx) continue;
      if (!rdbg_on || iss.state[c] != ST_RUN || c == int'(iss.primary) || iss.is_halted(c)) continue;
      if (random_below(4) != 0) rdbg_wait_open(c, 400);
      repeat (random_below(12)) tick();
      if (!rdbg_on || iss.state[c] != ST_RUN || c == int'(iss.primary)) continue;
      rdbg_rounds++;
      host_write(dbg_reg(c, DBG_CTRL), 32'h1);
      dbg_wait_halted(c);
      rdbg_read_items(c);
      if (random_below(3) == 0) host_write(dbg_reg(c, DBG_CFG), {30'd0, random_below(2) == 0, 1'b0});
      halted = 1;
      steps = random_below(4);
      for (int s = 0; s < steps && halted; s++) begin
        host_write(dbg_reg(c, DBG_CTRL), 32'h4);
        rdbg_steps++;
        if (random_below(3) == 0) begin
          if (random_below(2) == 0) rdbg_wait_open(c, 20);
          repeat (random_below(8)) tick();
          host_write(dbg_reg(c, DBG_CTRL), 32'h1);
          rdbg_step_halts++;
          dbg_wait_halted(c);
        end else dbg_poll_halted(c, halted);
        if (halted) rdbg_read_items(c);
      end
      if (halted) dbg_resume(c);
    end
    rdbg_debug_busy = 0;
  endtask

  task automatic rdbg_poll_program();
    bit [31:0] status;
    while (rdbg_on) begin
      repeat (10 + random_below(30)) tick();
      host_read(dbg_reg(rdbg_program_ctx, DBG_STATUS), status);
      rdbg_program_reads++;
      if (status[6:4] == 3'(ST_HALT)) rdbg_program_seen++;
    end
    rdbg_poll_busy = 0;
  endtask

  // edges on the sources of a random secondary, half of them while it has a packet partly issued
  task automatic rdbg_irqs();
    int c;
    int n;
    while (rdbg_on) begin
      repeat (5 + random_below(150)) tick();
      c = 1 + random_below(NCTX - 1);
      n = RDBG_SOURCE + RDBG_SOURCES * (c - 1) + int'(random_below(RDBG_SOURCES));
      if (random_below(2) == 0) rdbg_wait_open(c, 200);
      repeat (random_below(6)) tick();
      u_irq.set_level(n, 1'b1);
      repeat (1 + random_below(3)) tick();
      u_irq.set_level(n, 1'b0);
    end
    rdbg_irq_busy = 0;
  endtask

  function automatic string rdbg_histogram(int counts[RDBG_OFFSETS]);
    string text = "";
    for (int i = 0; i < RDBG_OFFSETS - 1; i++) text = {text, $sformatf("%0d:%0d ", i, counts[i])};
    return {text, $sformatf("%0d+:%0d", RDBG_OFFSETS - 1, counts[RDBG_OFFSETS-1])};
  endfunction

  task automatic test_randdbg();
    int open_halts;
    int open_edges;
    int entries;

    foreach (rdbg_halt_offsets[i]) begin
      rdbg_halt_offsets[i] = 0;
      rdbg_edge_offsets[i] = 0;
    end
    void'($value$plusargs("program_halts=%d", rdbg_program_ctx));
    reset_halted(8);
    load_image(image_path);
    for (int c = 1; c < NCTX; c++)
      for (int k = 0; k < RDBG_SOURCES; k++)
        apb_write(16'h1000 + 16'(4 * (RDBG_SOURCE + RDBG_SOURCES * (c - 1) + k)),
                  32'h0000_0030 | (32'(c) << 8) | 32'(1 + random_below(15)));
    dkd_tb_pkg::checking = 1;
    if (traffic_on) start_traffic();
    start_context(0, boot_addr);
    start_secondaries();
    rdbg_on = 1;
    rdbg_debug_busy = 1;
    rdbg_irq_busy = 1;
    rdbg_poll_busy = rdbg_program_ctx >= 0;
    fork
      rdbg_debug();
      rdbg_irqs();
      if (rdbg_program_ctx >= 0) rdbg_poll_program();
    join_none
    wait_end();
    phase = "ending debug traffic";
    rdbg_on = 0;
    while (rdbg_debug_busy || rdbg_irq_busy || rdbg_poll_busy) tick();
    halt_all();
    stop_traffic();
    final_checks();

    open_halts = rdbg_halt_offsets.sum();
    open_edges = rdbg_edge_offsets.sum();
    entries = int'(iss.irqs[1] + iss.irqs[2] + iss.irqs[3]);
    $display("randdbg: %0d halt rounds, %0d halt writes, %0d of them into a partly issued packet, %0d steps, %0d halts written during a step",
             rdbg_rounds, rdbg_halt_writes, open_halts, rdbg_steps, rdbg_step_halts);
    $display("randdbg: halt writes by cycles since the first part issued %s", rdbg_histogram(rdbg_halt_offsets));
    $display("randdbg: %0d edges, %0d of them on a partly issued packet, %0d secondary interrupt entries, %0d thread exits",
             rdbg_edges, open_edges, entries, iss.exits);
    $display("randdbg: edges by cycles since the first part issued %s", rdbg_histogram(rdbg_edge_offsets));
    if (rdbg_program_ctx >= 0) begin
      $display("randdbg: %0d of %0d DBG_STATUS reads showed context %0d halted by the primary's stores",
               rdbg_program_seen, rdbg_program_reads, rdbg_program_ctx);
      if (rdbg_program_seen == 0)
        dkd_tb_pkg::fail($sformatf("randdbg: no status read showed context %0d halted by the primary", rdbg_program_ctx));
    end
    if (open_halts == 0) dkd_tb_pkg::fail("randdbg: no halt written into a partly issued packet");
    if (rdbg_step_halts == 0) dkd_tb_pkg::fail("randdbg: no halt written during a step");
    if (open_edges == 0) dkd_tb_pkg::fail("randdbg: no edge on a partly issued packet");
    if (entries == 0) dkd_tb_pkg::fail("randdbg: no secondary interrupt entry");
  endtask
