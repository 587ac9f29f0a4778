  // bus error reports of the design against the errors the model charged,
  // compared as sets at the end of the run, so their order is free
  bit [33:0] buserr_seen[$];
  bit buserr_watch = 0;

  always @(posedge clk)
    if (buserr_watch && rst_n && u_dut.buserr_set) buserr_seen.push_back({u_dut.buserr_ctx, u_dut.buserr_addr});

  // cycles in which dropped drains of several contexts wait for their reports
  int drops_together = 0;

  always @(posedge clk)
    if (buserr_watch && rst_n && $countones(u_dut.u_lsu.u_dcache.drop_valid) > 1) drops_together++;

  // cycles in which a write-back error waits for its report
  int wb_err_waits = 0;

  always @(posedge clk)
    if (buserr_watch && rst_n && u_dut.u_lsu.u_dcache.wb_err_valid && !u_dut.u_lsu.u_dcache.wb_err_taken)
      wb_err_waits++;

  // +victim_error=<line>,<ctx>: once a store has been written into the line,
  // the memory model answers its accesses with SLVERR, so its write-back fails.
  // The model cannot see the write-back, so the report the specification
  // charges to ctx is added to its state when the design reports the line
  task automatic watch_victim_error(bit [31:0] line, int ctx);
    do tick(); while (!(u_dut.u_lsu.u_dcache.cw_valid && u_dut.u_lsu.u_dcache.cw_addr[31:6] == line[31:6]));
    u_mem.add_error(line, line + 63, RESP_SLVERR);
    iss.buserr_log.push_back({2'(ctx), line});
    do tick(); while (!(u_dut.buserr_set && u_dut.buserr_addr == line));
    iss.buserr[ctx] = 1;
    iss.buserr_addr = line;
  endtask

  task automatic test_buserr_reports();
    string text;
    int line = 0;
    int ctx = 0;
    bit [33:0] expected[$];
    bit found;

    if ($value$plusargs("victim_error=%s", text) && $sscanf(text, "%h,%d", line, ctx) != 2)
      dkd_tb_pkg::fail($sformatf("+victim_error=%s, expected line,ctx", text));
    fork
      begin
        wait (dkd_tb_pkg::checking);
        buserr_watch = 1;
        if (line != 0) watch_victim_error(line, ctx);
      end
    join_none
    run_program();

    expected = iss.buserr_log;
    $display("bus errors: %0d reported, %0d expected, %0d cycles with drops of several contexts waiting",
             buserr_seen.size(), expected.size(), drops_together);
    if ($test$plusargs("drops_together") && drops_together == 0)
      dkd_tb_pkg::fail("drops of several contexts never waited together");
    $display("write-back errors waited for their report in %0d cycles", wb_err_waits);
    if ($test$plusargs("wb_err_waits") && wb_err_waits == 0)
      dkd_tb_pkg::fail("no write-back error waited for its report");
    foreach (expected[i]) begin
      found = 0;
      foreach (buserr_seen[j])
        if (buserr_seen[j] == expected[i]) begin
          buserr_seen.delete(j);
          found = 1;
          break;
        end
      if (!found)
        dkd_tb_pkg::fail($sformatf("bus error of context %0d at %08x never reported", expected[i][33:32],
                                   expected[i][31:0]));
    end
    foreach (buserr_seen[j])
      dkd_tb_pkg::fail($sformatf("bus error reported for context %0d at %08x with no error behind it",
                                 buserr_seen[j][33:32], buserr_seen[j][31:0]));
  endtask

  // d-cache drain rate of context 0, over the intervals between two of its
  // drains in which a committed cacheable store waited at the head of its
  // store buffer in every cycle, against the specification's three cycles per
  // store that hits
  localparam int DRAIN_CYCLES = 3;
  bit rate_watch = 0;
  bit rate_busy = 0;
  longint rate_last = 0;
  int rate_intervals = 0;
  longint rate_cycles = 0;
  longint rate_longest = 0;

  always @(posedge clk) begin
    if (rate_watch && rst_n) begin
      if (u_dut.u_lsu.u_dcache.sd_done[0]) begin
        if (rate_busy) begin
          rate_intervals++;
          rate_cycles += dkd_tb_pkg::cycle - rate_last;
          if (dkd_tb_pkg::cycle - rate_last > rate_longest) rate_longest = dkd_tb_pkg::cycle - rate_last;
        end
        rate_last = dkd_tb_pkg::cycle;
        rate_busy = 1;
      end else if (!u_dut.u_lsu.u_dcache.sd_valid[0]) begin
        rate_busy = 0;
      end
    end
  end

  task automatic test_dcache_drain_rate();
    fork
      begin
        wait (dkd_tb_pkg::checking);
        rate_watch = 1;
      end
    join_none
    run_program();
    $display("d-cache drains of context 0: %0d intervals with a store waiting, %0d cycles, %0.2f cycles per store, longest %0d (specified %0d)",
             rate_intervals, rate_cycles, real'(rate_cycles) / real'(rate_intervals > 0 ? rate_intervals : 1),
             rate_longest, DRAIN_CYCLES);
    // the program's passes give several hundred such intervals
    if (rate_intervals < 256)
      dkd_tb_pkg::fail($sformatf("only %0d drain intervals with a store waiting", rate_intervals));
    if (rate_cycles != longint'(DRAIN_CYCLES) * rate_intervals || rate_longest != DRAIN_CYCLES)
      dkd_tb_pkg::fail($sformatf("d-cache drains took %0d cycles for %0d stores, longest %0d, specified %0d per store",
                                 rate_cycles, rate_intervals, rate_longest, DRAIN_CYCLES));
  endtask
