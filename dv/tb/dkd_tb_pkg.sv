package dkd_tb_pkg;

  import dkd_model_pkg::*;

  dkd_iss iss;
  longint cycle = 0;
  string test_name = "program";
  int seed = 1;
  int errors = 0;
  int max_errors = 1;
  bit checking = 0;
  int log_fd[NCTX];

  // timing records
  bit record_on = 0;
  bit record_done = 0;
  longint record_base = 0;
  longint record_cycles[$];
  bit [31:0] record_pcs[$];
  bit [31:0] end_packet_pc = 32'hFFFF_FFFF;

  bit handler_armed = 0;
  int handler_ctx = 0;
  bit [31:0] handler_pc = 0;
  longint handler_retire_cycle = -1;
  longint irq_entry_cycle = -1;

  // first packet after each interrupt entry of one context
  int entry_ctx = -1;
  bit entry_open = 0;
  longint entry_first_cycles[$];

  // every retire event, for the measurements that need all contexts
  typedef struct {
    int ctx;
    bit [31:0] pc;
    bit [31:0] next_pc;
    longint cycle;
    bit redirect;
  } retire_rec_t;

  bit retire_rec_on = 0;
  retire_rec_t retire_recs[$];

  // scheduler interrupt entries with the first cycle of their condition in the model
  typedef struct {
    int ctx;
    longint condition;
    longint entry;
    bit timed;
  } sched_entry_t;

  sched_entry_t sched_entries[$];

  // store buffer drains seen in the design, applied to the model one cycle later
  typedef struct {
    int ctx;
    longint cycle;
  } drain_rec_t;

  drain_rec_t drains[$];

  function automatic void fail(string message);
    errors++;
    $display("ERROR %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    if (max_errors > 0 && errors >= max_errors) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  function automatic void open_logs(string prefix);
    for (int c = 0; c < NCTX; c++) begin
      log_fd[c] = $fopen($sformatf("%s.ctx%0d.log", prefix, c), "w");
      if (log_fd[c] == 0) fail($sformatf("cannot open retire log %s.ctx%0d.log", prefix, c));
    end
  endfunction

  function automatic void close_logs();
    for (int c = 0; c < NCTX; c++)
      if (log_fd[c] != 0) begin
        $fclose(log_fd[c]);
        log_fd[c] = 0;
      end
  endfunction

  function automatic bit stored_test_end(int c, int first);
    for (int i = first; i < iss.dev_stores[c].size(); i++)
      if (iss.dev_stores[c][i].addr == 32'h7FFF_FFF0) return 1;
    return 0;
  endfunction

  function automatic void on_drain(int c);
    if (checking) drains.push_back('{c, cycle});
  endfunction

  // drains of earlier cycles, or every one at the end of a run
  function automatic void apply_drains(bit all = 0);
    string err;
    while (drains.size() != 0 && (all || drains[0].cycle < cycle)) begin
      err = iss.drain(drains[0].ctx, drains[0].cycle);
      if (err != "") fail(err);
      void'(drains.pop_front());
    end
  endfunction

  function automatic bit retires_late(int c, bit irq);
    return checking && !irq && iss.next_is_join(c);
  endfunction

  // one retire event of context c, as reported by the design
  function automatic void on_retire(int c, retire_t seen);
    retire_t expected;
    string model_err;
    string diff;
    int stores_before;
    if (!checking) return;
    apply_drains();
    iss.now = cycle;
    if (retire_rec_on)
      retire_recs.push_back('{c, seen.pc, seen.next_pc, cycle, seen.irq || seen.trap});
    if (seen.irq) begin
      if (seen.pc != iss.pc[c]) void'(iss.skip_empty(c, seen.pc));
      if (seen.cause == {1'b1, 31'(IRQ_CODE_SCHED)}) begin
        iss.sched_advance(cycle);
        sched_entries.push_back('{c, iss.sched_first[c], cycle, !iss.sched_unsure[c] && !iss.debug_active()});
      end
      diff = iss.take_irq(c, seen);
      if (diff != "")
        fail($sformatf("ctx %0d interrupt entry at %08x cause %08x vector %08x:%s", c, seen.pc, seen.cause,
                       seen.next_pc, diff));
      if (c == handler_ctx && handler_armed && irq_entry_cycle < 0) irq_entry_cycle = cycle;
      if (c == entry_ctx) entry_open = 1;
      return;
    end

    stores_before = iss.dev_stores[c].size();
    expected = iss.step(c, seen, model_err);
    diff = iss.compare(expected, seen);
    if (model_err != "" || diff != "")
      fail($sformatf("ctx %0d packet %08x (seen/expected):%s %s", c, seen.pc, diff, model_err));

    if (log_fd[c] != 0)
      for (int k = 0; k < 4; k++)
        if (seen.we[k]) $fwrite(log_fd[c], "%08x %0d %08x\n", seen.pc + 4 * k, seen.rd[k], seen.wdata[k]);

    if (c == 0 && record_on && !record_done) begin
      record_cycles.push_back(cycle - record_base);
      record_pcs.push_back(seen.pc);
      if (!seen.trap && stored_test_end(c, stores_before)) record_done = 1;
    end
    if (c == handler_ctx && handler_armed && seen.pc == handler_pc && handler_retire_cycle < 0)
      handler_retire_cycle = cycle;
    if (c == entry_ctx && entry_open) begin
      entry_first_cycles.push_back(cycle);
      entry_open = 0;
    end
  endfunction

  function automatic void on_divide(int c, bit [4:0] rd, bit [31:0] data);
    bit [31:0] divide_pc;
    string err;
    if (!checking) return;
    err = iss.check_div(c, rd, data, divide_pc);
    if (err != "") fail($sformatf("ctx %0d %s", c, err));
    if (log_fd[c] != 0) $fwrite(log_fd[c], "%08x %0d %08x\n", divide_pc + 8, rd, data);
  endfunction

endpackage
