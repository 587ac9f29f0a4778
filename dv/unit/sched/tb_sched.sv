`include "dkd_defs.vh"

module tb_sched;

  localparam int NCtx = `DKD_NCTX;
  localparam int RandomCycles = 60000;
  localparam logic [2:0] StFree = 3'd0;
  localparam logic [2:0] StRun = 3'd1;
  localparam logic [2:0] StWfi = 3'd3;
  localparam logic [2:0] StHalt = 3'd4;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [31:0] boot_addr;
  logic boot_run;
  logic csr_primary_we;
  logic [1:0] csr_primary_wdata;
  logic apb_primary_we;
  logic [1:0] apb_primary_wdata;
  logic [NCtx-1:0] dbg_halt_req;
  logic [NCtx-1:0] dbg_resume;
  logic [NCtx-1:0] dbg_pc_we;
  logic [31:0] dbg_pc_wdata;
  logic [NCtx-1:0] halt_done;
  logic [NCtx-1:0] wfi_sleep;
  logic [NCtx-1:0] irq_pending_any;
  logic [NCtx*32-1:0] ctx_pc;
  logic [NCtx*3-1:0] ctx_state;
  logic [NCtx-1:0] ctx_fetch_en;
  logic [NCtx-1:0] ctx_issue_en;
  logic [1:0] primary_ctx;
  logic primary_valid;
  logic [NCtx-1:0] sched_start_valid;
  logic [NCtx*32-1:0] sched_start_pc;
  logic [NCtx*8-1:0] ctx_tid;
  logic [NCtx-1:0] halt_req;
  logic [NCtx-1:0] wake;
  logic [NCtx-1:0] loc_sched;

  dkd_sched u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .boot_run(boot_run),
      .csr_primary_we(csr_primary_we),
      .csr_primary_wdata(csr_primary_wdata),
      .apb_primary_we(apb_primary_we),
      .apb_primary_wdata(apb_primary_wdata),
      .dbg_halt_req(dbg_halt_req),
      .dbg_resume(dbg_resume),
      .dbg_pc_we(dbg_pc_we),
      .dbg_pc_wdata(dbg_pc_wdata),
      .halt_done(halt_done),
      .wfi_sleep(wfi_sleep),
      .irq_pending_any(irq_pending_any),
      .ctx_pc(ctx_pc),
      .ctx_state(ctx_state),
      .ctx_fetch_en(ctx_fetch_en),
      .ctx_issue_en(ctx_issue_en),
      .primary_ctx(primary_ctx),
      .primary_valid(primary_valid),
      .sched_start_valid(sched_start_valid),
      .sched_start_pc(sched_start_pc),
      .ctx_tid(ctx_tid),
      .halt_req(halt_req),
      .wake(wake),
      .loc_sched(loc_sched)
  );

  // context states and debug registers as the interface specification gives them
  logic [2:0] state[NCtx];
  logic [1:0] primary;
  logic start_due[NCtx];
  logic [31:0] start_pc[NCtx];
  logic pc_written[NCtx];
  logic [31:0] written_pc[NCtx];
  logic [7:0] tid[NCtx];

  int cycle;
  int errors;
  int starts_seen;
  int halts_done;
  int free_halts;
  int resumes;
  int pc_writes;
  int wakes;
  int primary_clashes;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NCtx; c++) begin
      state[c] = (c == 0) ? (boot_run ? StRun : StHalt) : StFree;
      start_due[c] = (c == 0) && boot_run;
      start_pc[c] = boot_addr;
      pc_written[c] = (c == 0) && !boot_run;
      written_pc[c] = boot_addr;
      tid[c] = (c == 0) ? 8'd1 : 8'd0;
    end
    primary = 2'd0;
  endfunction

  // outputs that follow from the model state before the edge
  task automatic check_outputs();
    for (int c = 0; c < NCtx; c++) begin
      logic expect_halt_req;
      logic expect_wake;
      if (ctx_state[c*3+:3] !== state[c])
        fail($sformatf("ctx %0d state %0d, expected %0d", c, ctx_state[c*3+:3], state[c]));
      if (ctx_fetch_en[c] !== (state[c] == StRun) || ctx_issue_en[c] !== (state[c] == StRun))
        fail($sformatf("ctx %0d fetch %b issue %b in state %0d", c, ctx_fetch_en[c], ctx_issue_en[c],
                       state[c]));
      if (ctx_tid[c*8+:8] !== tid[c])
        fail($sformatf("ctx %0d tid %0d, expected %0d", c, ctx_tid[c*8+:8], tid[c]));
      expect_halt_req = dbg_halt_req[c] && (state[c] == StRun || state[c] == StWfi);
      if (halt_req[c] !== expect_halt_req)
        fail($sformatf("ctx %0d halt_req %b, expected %b", c, halt_req[c], expect_halt_req));
      expect_wake = state[c] == StWfi && irq_pending_any[c] && !halt_done[c];
      if (wake[c] !== expect_wake) fail($sformatf("ctx %0d wake %b, expected %b", c, wake[c], expect_wake));
      if (sched_start_valid[c] !== start_due[c])
        fail($sformatf("ctx %0d start %b, expected %b", c, sched_start_valid[c], start_due[c]));
      if (start_due[c] && sched_start_pc[c*32+:32] !== start_pc[c])
        fail($sformatf("ctx %0d start pc %08x, expected %08x", c, sched_start_pc[c*32+:32], start_pc[c]));
      if (loc_sched[c] !== 1'b0) fail($sformatf("ctx %0d scheduler interrupt raised", c));
      if (start_due[c]) starts_seen++;
    end
    if (primary_ctx !== primary) fail($sformatf("primary %0d, expected %0d", primary_ctx, primary));
    if (primary_valid !== (state[primary] == StRun))
      fail($sformatf("primary_valid %b with context %0d in state %0d", primary_valid, primary,
                     state[primary]));
  endtask

  task automatic model_edge();
    check_outputs();

    // the csr write wins a clash with apb
    if (csr_primary_we) begin
      if (apb_primary_we) primary_clashes++;
      primary = csr_primary_wdata;
    end else if (apb_primary_we) begin
      primary = apb_primary_wdata;
    end

    for (int c = 0; c < NCtx; c++) begin
      start_due[c] = 1'b0;
      case (state[c])
        StRun: begin
          if (halt_done[c]) begin
            state[c] = StHalt;
            halts_done++;
          end else if (wfi_sleep[c]) begin
            state[c] = StWfi;
          end
        end
        StWfi: begin
          if (halt_done[c]) begin
            state[c] = StHalt;
            halts_done++;
          end else if (irq_pending_any[c]) begin
            state[c] = StRun;
            wakes++;
          end
        end
        StFree: begin
          if (dbg_halt_req[c]) begin
            state[c] = StHalt;
            free_halts++;
          end
        end
        StHalt: begin
          // a resumed context starts at the pc written while halted, else where it stopped
          if (dbg_resume[c]) begin
            state[c] = StRun;
            start_due[c] = 1'b1;
            start_pc[c] = pc_written[c] ? written_pc[c] : ctx_pc[c*32+:32];
            pc_written[c] = 1'b0;
            resumes++;
          end else if (dbg_pc_we[c]) begin
            pc_written[c] = 1'b1;
            written_pc[c] = dbg_pc_wdata;
            pc_writes++;
          end
        end
        default: fail($sformatf("ctx %0d in state %0d", c, state[c]));
      endcase
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_edge();
  end

  task automatic idle_inputs();
    csr_primary_we = 1'b0;
    csr_primary_wdata = '0;
    apb_primary_we = 1'b0;
    apb_primary_wdata = '0;
    dbg_resume = '0;
    dbg_pc_we = '0;
    dbg_pc_wdata = '0;
    halt_done = '0;
    wfi_sleep = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic do_reset(input logic run, input logic [31:0] addr);
    idle_inputs();
    dbg_halt_req = '0;
    irq_pending_any = '0;
    boot_run = run;
    boot_addr = addr;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // the trap unit side: a pending halt is taken at a packet boundary some cycles later
  int halt_delay[NCtx];

  task automatic drive_trap_side(input int sleep_percent);
    for (int c = 0; c < NCtx; c++) begin
      if (halt_req[c]) begin
        if (halt_delay[c] < 0) halt_delay[c] = $urandom_range(0, 6);
        if (halt_delay[c] == 0) begin
          halt_done[c] = 1'b1;
          halt_delay[c] = -1;
        end else begin
          halt_delay[c]--;
        end
      end else begin
        halt_delay[c] = -1;
      end
      if (state[c] == StRun && $urandom_range(0, 99) < sleep_percent) wfi_sleep[c] = 1'b1;
      ctx_pc[c*32+:32] = $urandom() & ~32'hF;
    end
  endtask

  // the debug block keeps a halt request up until the context is halted
  task automatic debug_halt(input int c);
    dbg_halt_req[c] = 1'b1;
  endtask

  task automatic drop_satisfied_halts();
    for (int c = 0; c < NCtx; c++) if (state[c] == StHalt) dbg_halt_req[c] = 1'b0;
  endtask

  task automatic wait_halted(input int c);
    int guard;
    guard = 0;
    while (state[c] != StHalt) begin
      drive_trap_side(0);
      step();
      drop_satisfied_halts();
      guard++;
      if (guard > 50) $fatal(1, "ctx %0d never halted", c);
    end
  endtask

  task automatic write_pc(input int c, input logic [31:0] value);
    dbg_pc_we[c] = 1'b1;
    dbg_pc_wdata = value;
    step();
  endtask

  task automatic resume(input int c);
    dbg_resume[c] = 1'b1;
    step();
  endtask

  task automatic directed_boot(input logic run);
    do_reset(run, 32'h0000_0240);
    step();
    step();

    // boot halted: the host resumes context 0 at boot_addr, or at a pc it wrote
    if (!run) begin
      resume(0);
      step();
      debug_halt(0);
      wait_halted(0);
      write_pc(0, 32'h0000_1230);
      write_pc(0, 32'h0000_4560);
      resume(0);
    end

    // a free context is halted at once, given a pc and started
    for (int c = 1; c < NCtx; c++) begin
      write_pc(c, 32'h0000_0F00);
      resume(c);
      debug_halt(c);
      step();
      drop_satisfied_halts();
      write_pc(c, 32'h0000_0010 * c);
      resume(c);
    end

    // a pc write while running is ignored, the resume takes the stopped pc
    write_pc(2, 32'h0000_7770);
    debug_halt(2);
    wait_halted(2);
    resume(2);

    // wfi sleeps until an interrupt is pending, a halt also ends it
    wfi_sleep[1] = 1'b1;
    step();
    repeat (5) step();
    irq_pending_any[1] = 1'b1;
    step();
    irq_pending_any[1] = 1'b0;
    wfi_sleep[3] = 1'b1;
    step();
    debug_halt(3);
    wait_halted(3);
    irq_pending_any[3] = 1'b1;
    step();
    irq_pending_any[3] = 1'b0;
    resume(3);

    // the same cycle: halt taken and interrupt pending in wfi
    wfi_sleep[1] = 1'b1;
    step();
    debug_halt(1);
    irq_pending_any[1] = 1'b1;
    halt_done[1] = 1'b1;
    step();
    drop_satisfied_halts();
    irq_pending_any[1] = 1'b0;
    resume(1);

    // primary select from the csr and apb, the csr winning a clash
    csr_primary_we = 1'b1;
    csr_primary_wdata = 2'd2;
    step();
    apb_primary_we = 1'b1;
    apb_primary_wdata = 2'd3;
    step();
    csr_primary_we = 1'b1;
    csr_primary_wdata = 2'd1;
    apb_primary_we = 1'b1;
    apb_primary_wdata = 2'd3;
    step();
    debug_halt(1);
    wait_halted(1);
    step();
    resume(1);
    apb_primary_we = 1'b1;
    apb_primary_wdata = 2'd0;
    step();
    step();
  endtask

  task automatic random_phase(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      drop_satisfied_halts();
      drive_trap_side(3);
      for (int c = 0; c < NCtx; c++) begin
        if ($urandom_range(0, 99) < 2) dbg_halt_req[c] = 1'b1;
        if (state[c] == StHalt && $urandom_range(0, 99) < 10) dbg_pc_we[c] = 1'b1;
        else if ($urandom_range(0, 99) < 6) dbg_resume[c] = 1'b1;
        if ($urandom_range(0, 99) < 2) dbg_pc_we[c] = 1'b1;
        if (dbg_pc_we[c] && dbg_resume[c]) dbg_resume[c] = 1'b0;
        irq_pending_any[c] = $urandom_range(0, 99) < 5;
      end
      dbg_pc_wdata = $urandom() & ~32'hF;
      if ($urandom_range(0, 99) < 5) begin
        csr_primary_we = 1'b1;
        csr_primary_wdata = 2'($urandom());
      end
      if ($urandom_range(0, 99) < 5) begin
        apb_primary_we = 1'b1;
        apb_primary_wdata = 2'($urandom());
      end
      step();
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    starts_seen = 0;
    halts_done = 0;
    free_halts = 0;
    resumes = 0;
    pc_writes = 0;
    wakes = 0;
    primary_clashes = 0;
    dbg_halt_req = '0;
    irq_pending_any = '0;
    ctx_pc = '0;
    for (int c = 0; c < NCtx; c++) halt_delay[c] = -1;
    boot_run = 1'b1;
    boot_addr = 32'h0;

    directed_boot(1'b1);
    directed_boot(1'b0);

    // random traffic from both kinds of boot, so that free contexts come back
    for (int run = 0; run < 30; run++) begin
      do_reset(1'(run % 2), ($urandom() & 32'h0000_FFF0));
      random_phase(RandomCycles / 30);
    end

    // reset in the middle of activity, then writes in the first cycle after it
    random_phase(37);
    do_reset(1'b0, 32'h0000_8000);
    apb_primary_we = 1'b1;
    apb_primary_wdata = 2'd2;
    dbg_pc_we[0] = 1'b1;
    dbg_pc_wdata = 32'h0000_9990;
    step();
    resume(0);
    step();
    do_reset(1'b1, 32'h0000_A000);
    csr_primary_we = 1'b1;
    csr_primary_wdata = 2'd1;
    step();
    random_phase(2000);

    $display("sched: %0d starts, %0d halts taken, %0d free contexts halted, %0d resumes, %0d pc writes, %0d wakes, %0d primary clashes",
             starts_seen, halts_done, free_halts, resumes, pc_writes, wakes, primary_clashes);
    if (halts_done < 100 || free_halts < 20 || resumes < 100 || pc_writes < 100 || wakes < 50 ||
        primary_clashes < 20)
      fail("random phase too thin");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog");
  end

endmodule
