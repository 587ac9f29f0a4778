module dkd_model_selftest;

  import dkd_model_pkg::*;
  import dkd_asm_pkg::*;

  dkd_iss iss;
  bit [31:0] next_addr;
  int checks;
  int failures;
  retire_t last;
  string err_sink;
  bit free_sink;

  function automatic void expect32(string what, bit [31:0] seen, bit [31:0] expected);
    checks++;
    if (seen !== expected) begin
      failures++;
      $display("FAIL %s: %08x, expected %08x", what, seen, expected);
    end
  endfunction

  function automatic void expect40(string what, bit [39:0] seen, bit [39:0] expected);
    checks++;
    if (seen !== expected) begin
      failures++;
      $display("FAIL %s: %010x, expected %010x", what, seen, expected);
    end
  endfunction

  function automatic void expect_true(string what, bit cond);
    checks++;
    if (!cond) begin
      failures++;
      $display("FAIL %s", what);
    end
  endfunction

  // place one packet at the next free address and run it on context c, with
  // obs as the design's retire event
  function automatic retire_t exec_seen(int c, retire_t obs, bit [31:0] op0, bit [31:0] op1, bit [31:0] op2,
                                        bit [31:0] op3);
    string err;
    iss.write_word(next_addr, op0);
    iss.write_word(next_addr + 4, op1);
    iss.write_word(next_addr + 8, op2);
    iss.write_word(next_addr + 12, op3);
    iss.pc[c] = next_addr;
    next_addr += 16;
    last = iss.step(c, obs, err);
    if (err != "") begin
      failures++;
      $display("FAIL model error at %08x: %s", last.pc, err);
    end
    return last;
  endfunction

  function automatic retire_t exec_on(int c, bit [31:0] op0, bit [31:0] op1, bit [31:0] op2, bit [31:0] op3);
    retire_t obs = '0;
    return exec_seen(c, obs, op0, op1, op2, op3);
  endfunction

  function automatic retire_t exec(bit [31:0] op0, bit [31:0] op1, bit [31:0] op2, bit [31:0] op3);
    return exec_on(0, op0, op1, op2, op3);
  endfunction

  // a packet placed at the next address without running it
  function automatic bit [31:0] place(bit [31:0] op0, bit [31:0] op1, bit [31:0] op2, bit [31:0] op3);
    bit [31:0] at = next_addr;
    iss.write_word(next_addr, op0);
    iss.write_word(next_addr + 4, op1);
    iss.write_word(next_addr + 8, op2);
    iss.write_word(next_addr + 12, op3);
    next_addr += 16;
    return at;
  endfunction

  // a packet run on context 0, returning the model's complaint instead of counting it
  function automatic string exec_err(bit [31:0] op0, bit [31:0] op1, bit [31:0] op2, bit [31:0] op3);
    string err;
    iss.write_word(next_addr, op0);
    iss.write_word(next_addr + 4, op1);
    iss.write_word(next_addr + 8, op2);
    iss.write_word(next_addr + 12, op3);
    iss.pc[0] = next_addr;
    next_addr += 16;
    last = iss.step(0, '0, err);
    return err;
  endfunction

  function automatic void set(int r, bit [31:0] v);
    iss.x[0][r] = v;
  endfunction

  function automatic bit [31:0] get(int r);
    return iss.x[0][r];
  endfunction

  function automatic void open_user();
    iss.mpuaddr[0][15] = 32'h0;
    iss.mpucfg[0][15] = 32'hFFFF_FFE0 | 32'h0F;
  endfunction

  function automatic void expect_trap(string what, bit [31:0] cause, bit [31:0] tval);
    expect_true({what, " traps"}, last.trap);
    expect32({what, " cause"}, last.cause, cause);
    expect32({what, " tval"}, last.tval, tval);
    expect32({what, " mepc"}, iss.mepc[0], last.pc);
    expect32({what, " vector"}, last.next_pc, {iss.mtvec[0][31:4], 4'h0});
    expect_true({what, " writes nothing"}, last.we == 0 && !last.acc_we);
  endfunction

  // stores reach the shared image in drain order, the own context sees them at once
  task automatic drain_checks();
    retire_t obs = '0;
    iss = new();
    iss.drain_on_commit = 0;
    iss.state[1] = ST_RUN;
    next_addr = 32'h400;
    iss.write_word(32'h0002_0100, 32'h1111_1111);
    set(8, 32'h0002_0100);
    iss.x[1][8] = 32'h0002_0100;
    set(9, 32'hAAAA_5555);
    iss.now = 100;
    void'(exec(NOP, NOP, NOP, sw(9, 8, 0)));
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("own store seen before its drain", get(10), 32'hAAAA_5555);
    void'(exec(NOP, NOP, NOP, lbu(11, 8, 1)));
    expect32("own store forwarded by byte", get(11), 32'h0000_0055);
    void'(exec_on(1, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("other context sees the word before the drain", iss.x[1][10], 32'h1111_1111);
    iss.pc[0] = place(NOP, NOP, NOP, fence());
    void'(iss.step(0, obs, err_sink));
    expect_true("fence with a store not drained is flagged", err_sink != "");
    err_sink = iss.drain(0, 101);
    expect_true({"drain accepted:", err_sink}, err_sink == "");
    expect_true("second drain with nothing committed is flagged", iss.drain(0, 102) != "");
    iss.now = 200;
    void'(exec_on(1, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("other context sees the drained store", iss.x[1][10], 32'hAAAA_5555);

    // within the window after a drain either word is accepted, and nothing else
    set(9, 32'h2222_2222);
    void'(exec(NOP, NOP, NOP, sw(9, 8, 0)));
    err_sink = iss.drain(0, 300);
    iss.now = 302;
    obs = '0;
    obs.we[3] = 1;
    obs.rd[3] = 10;
    obs.wdata[3] = 32'hAAAA_5555;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("word before a recent drain accepted", iss.x[1][10], 32'hAAAA_5555);
    obs.wdata[3] = 32'h3333_3333;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("a word never stored is not accepted", iss.x[1][10], 32'h2222_2222);
    iss.now = 320;
    obs.wdata[3] = 32'hAAAA_5555;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("word before an old drain not accepted", iss.x[1][10], 32'h2222_2222);

    // a drain of another context clears the reservation
    void'(exec_on(1, NOP, NOP, NOP, lr_w(12, 8)));
    void'(exec(NOP, NOP, NOP, sw(9, 8, 4)));
    err_sink = iss.drain(0, 330);
    iss.now = 400;
    void'(exec_on(1, NOP, NOP, NOP, sc_w(13, 8, 9)));
    expect32("sc after another context's drain fails", iss.x[1][13], 32'd1);
    void'(exec_on(1, NOP, NOP, NOP, lr_w(12, 8)));
    void'(exec_on(1, NOP, NOP, NOP, sc_w(13, 8, 0)));
    expect32("sc succeeds", iss.x[1][13], 32'd0);
    expect32("sc writes the shared word at once", iss.dtcm[32'h40], 32'h0);
  endtask

  // cacheable stores reach other contexts at their drain, as d-tcm ones do
  task automatic cache_drain_checks();
    retire_t obs = '0;
    iss = new();
    iss.drain_on_commit = 0;
    iss.state[1] = ST_RUN;
    next_addr = 32'h600;
    iss.write_word(32'h8000_0100, 32'h0000_0001);
    set(8, 32'h8000_0100);
    iss.x[1][8] = 32'h8000_0100;
    iss.now = 100;
    void'(exec(NOP, NOP, NOP, sw(0, 8, 0)));
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("own cacheable store seen before its drain", get(10), 32'h0);
    void'(exec_on(1, NOP, NOP, NOP, lr_w(10, 8)));
    expect32("other context reads the lock before the drain", iss.x[1][10], 32'h1);
    err_sink = iss.drain(0, 101);
    iss.now = 200;
    void'(exec_on(1, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("other context sees the drained cacheable store", iss.x[1][10], 32'h0);

    // within the window after a drain either word is accepted
    set(9, 32'h2222_2222);
    void'(exec(NOP, NOP, NOP, sw(9, 8, 0)));
    err_sink = iss.drain(0, 300);
    iss.now = 302;
    obs.we[3] = 1;
    obs.rd[3] = 10;
    obs.wdata[3] = 32'h0;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lr_w(10, 8)));
    expect32("cacheable word before a recent drain accepted", iss.x[1][10], 32'h0);
    obs.wdata[3] = 32'h3333_3333;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("a cacheable word never stored is not accepted", iss.x[1][10], 32'h2222_2222);
    iss.now = 320;
    obs.wdata[3] = 32'h0;
    void'(exec_seen(1, obs, NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("cacheable word before an old drain not accepted", iss.x[1][10], 32'h2222_2222);

    // the reservation is cleared at the drain, not at the commit
    void'(exec_on(1, NOP, NOP, NOP, lr_w(12, 8)));
    void'(exec(NOP, NOP, NOP, sw(9, 8, 4)));
    expect_true("reservation kept while the store waits", iss.resv_valid[1]);
    err_sink = iss.drain(0, 330);
    iss.now = 400;
    void'(exec_on(1, NOP, NOP, NOP, sc_w(13, 8, 9)));
    expect32("cacheable sc after another context's drain fails", iss.x[1][13], 32'd1);

    // an sc close to the drain may have checked before it
    void'(exec_on(1, NOP, NOP, NOP, lr_w(12, 8)));
    void'(exec(NOP, NOP, NOP, sw(9, 8, 8)));
    err_sink = iss.drain(0, 500);
    iss.now = 502;
    obs.rd[3] = 13;
    obs.wdata[3] = 32'h0;
    void'(exec_seen(1, obs, NOP, NOP, NOP, sc_w(13, 8, 0)));
    expect32("cacheable sc that checked before a recent drain accepted", iss.x[1][13], 32'd0);
    expect32("cacheable sc writes memory at once", iss.cmem[30'h2000_0040], 32'h0);
  endtask

  // a requested halt of a running context shows in DBG_STATUS from HALT_SHOWN
  // cycles after its write, and an edge that a waiting secondary can take is
  // entered by the latency bound
  task automatic bound_checks();
    retire_t entry = '0;
    string err;
    bit [31:0] addr;
    iss = new();
    next_addr = 32'h900;
    iss.state[1] = ST_RUN;
    iss.x[1][8] = 32'h0002_0000;
    iss.pc[1] = place(addi(5, 5, 1), addi(6, 6, 1), NOP, sw(5, 8, 0));
    iss.now = 1000;
    iss.halt_written(1, 1000);
    iss.request_halt(1);
    expect_true("running before the halt shows is accepted", iss.status_seen(1, 1003, 32'h0000_0010) == "");
    expect_true("running once the halt shows is flagged", iss.status_seen(1, 1000 + HALT_SHOWN, 32'h0000_0010) != "");
    expect_true("halted once the halt shows is accepted", iss.status_seen(1, 1000 + HALT_SHOWN, 32'h0000_0041) == "");
    err = iss.halt_seen(1, 32'h1, iss.pc[1]);
    expect_true({"halt of the waiting packet accepted:", err}, err == "");
    iss.x[1][8] = DEV_BASE;
    iss.pc[1] = place(NOP, NOP, NOP, lw(9, 8, 0));
    iss.state[1] = ST_RUN;
    iss.now = 1100;
    iss.halt_written(1, 1100);
    iss.request_halt(1);
    expect_true("a device load may hold the halt", iss.status_seen(1, 1200, 32'h0000_0010) == "");

    iss = new();
    iss.state[1] = ST_RUN;
    iss.x[1][8] = 32'h0002_0000;
    iss.pc[1] = place(addi(5, 5, 1), NOP, NOP, sw(5, 8, 0));
    iss.mie[1] = 32'h0000_0800;
    iss.mstatus[1] = 32'h8;
    iss.mtvec[1] = 32'h0000_0800;
    iss.intc_cfg[9] = 32'h0000_0133;
    iss.sample_irq(64'h0, 2000);
    iss.sample_irq(64'h200, 2001);
    for (longint t = 2002; t <= 2001 + IRQ_SECONDARY_LIMIT; t++) iss.sample_irq(64'h0, t);
    expect_true("no entry yet within the bound", iss.irq_late == "");
    iss.sample_irq(64'h0, 2002 + IRQ_SECONDARY_LIMIT);
    expect_true("an entry held past the bound is flagged", iss.irq_late != "");
    iss.irq_late = "";
    iss.sample_irq(64'h200, 2100);
    for (longint t = 2101; t < 2110; t++) iss.sample_irq(64'h0, t);
    entry.trap = 1;
    entry.irq = 1;
    entry.cause = 32'h8000_0019;
    entry.pc = iss.pc[1];
    entry.next_pc = 32'h0000_0800;
    iss.now = 2110;
    err = iss.take_irq(1, entry);
    expect_true({"entry within the bound accepted:", err}, err == "");
    iss.mstatus[1] = 32'h8;
    for (longint t = 2110; t < 2120; t++) iss.sample_irq(64'h0, t);
    iss.sample_irq(64'h200, 2120);
    for (longint t = 2121; t < 2200; t++) iss.sample_irq(64'h0, t);
    expect_true("an entry in time is not flagged", iss.irq_late == "");
    expect_true("an edge soon after the entry is not timed", iss.irqs_bounded == 1 && iss.irq_due[1] < 0);

    // the bound leaves out a context with a committed divide that has not written its result
    iss = new();
    next_addr = 32'hB00;
    iss.state[1] = ST_RUN;
    iss.x[1][8] = 32'h0002_0000;
    iss.pc[1] = place(addi(5, 5, 1), NOP, NOP, sw(5, 8, 0));
    iss.div_queue[1].push_back('{pc: 32'h0000_0A00, rd: 5'd7, data: 32'h1, old: 32'h0});
    iss.now = 4000;
    iss.halt_written(1, 4000);
    iss.request_halt(1);
    expect_true("running with a divide outstanding is accepted", iss.status_seen(1, 4000 + HALT_SHOWN, 32'h0000_0010) == "");
    iss.now = 4002;
    expect_true("the divide result is taken", iss.check_div(1, 5'd7, 32'h1, addr) == "");
    expect_true("running after a divide that ended after the write is accepted",
                iss.status_seen(1, 4000 + HALT_SHOWN, 32'h0000_0010) == "");

    // an interrupt due at the boundary after the device load that a halt let through is entered first
    for (int delay = 1; delay <= 3; delay++) begin
      iss = new();
      next_addr = 32'hA00;
      iss.state[1] = ST_RUN;
      iss.x[1][8] = DEV_BASE;
      iss.pc[1] = place(NOP, NOP, NOP, lw(9, 8, 0));
      iss.now = 3000;
      iss.halt_written(1, 3000);
      iss.request_halt(1);
      iss.now = 3010;
      expect_true("a device load at wb is let through", iss.debug_event(1, iss.pc[1], 0) == "");
      iss.now = 3010 + delay;
      err = iss.debug_event(1, iss.pc[1] + 16, 1);
      if (delay == 1) begin
        expect_true({"an entry in the cycle after it is accepted:", err}, err == "");
        iss.now = 3012;
        expect_true("a packet after that entry is flagged", iss.debug_event(1, iss.pc[1] + 16, 0) != "");
      end else if (delay == 2) begin
        expect_true({"an entry two cycles after it is accepted:", err}, err == "");
      end else expect_true("an entry three cycles after it is flagged", err != "");
    end
  endtask

  task automatic sched_timing_checks();
    retire_t entry = '0;
    string err;
    iss.now = 5000;
    iss.sample_irq(64'h0, 5000);
    iss.ready.push_back('{tid: 8'd200, entry: 32'h100, arg: 32'h0, prio: 4'd0, priv: PRIV_M});
    for (int c = 1; c < 4; c++) begin
      iss.state[c] = ST_JOIN;
      iss.join_target[c] = 8'd200;
      iss.mie[c] = 32'h0001_0000;
      iss.mstatus[c] = 32'h8;
      iss.mtvec[c] = 32'h0000_0800;
    end
    iss.state_seen(1, ST_JOIN, 5001);
    iss.state_seen(2, ST_JOIN, 5001);
    iss.state_seen(3, ST_JOIN, 5004);
    for (longint t = 5001; t <= 5007; t++) begin
      iss.now = t;
      iss.sample_irq(64'h0, t);
    end
    expect32("scheduler interrupt of context 1 due", 32'(iss.sched_due[1]), 32'd5006);
    entry.trap = 1;
    entry.irq = 1;
    entry.cause = 32'h8000_0050;
    entry.pc = iss.pc[1];
    entry.next_pc = 32'h0000_0800;
    iss.now = 5006;
    err = iss.take_irq(1, entry);
    expect_true({"scheduler interrupt two cycles after its condition:", err}, err == "");
    iss.now = 5008;
    iss.sample_irq(64'h0, 5008);
    expect_true("a scheduler interrupt not taken is flagged", iss.late_err != "");
    iss.late_err = "";
    entry.pc = iss.pc[2];
    err = iss.take_irq(2, entry);
    expect_true("scheduler interrupt four cycles after its condition is flagged", err != "");
    iss.ready.delete();
    for (int c = 1; c < 4; c++) begin
      iss.state[c] = ST_RUN;
      iss.join_seen[c] = 0;
      iss.mie[c] = 0;
      iss.mstatus[c] = 0;
    end
  endtask

  task automatic thread_checks();
    bit [31:0] join_pc;
    iss = new();
    iss.drain_on_commit = 0;
    next_addr = 32'h800;

    // create into a free context, join, exit
    set(5, 32'h0000_0400);
    set(6, 32'h0000_1234);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd3)));
    expect32("first create identifier", get(10), 32'd2);
    expect_true("thread started in context 1", iss.state[1] == ST_RUN);
    expect32("started pc", iss.pc[1], 32'h0000_0400);
    expect32("started argument", iss.x[1][10], 32'h0000_1234);
    expect32("started priority", {28'd0, iss.prio[1]}, 32'd3);
    expect32("started identifier", {24'd0, iss.tid[1]}, 32'd2);
    set(7, 32'd2);
    join_pc = place(NOP, NOP, NOP, tjoin(7));
    iss.pc[0] = join_pc;
    iss.settle(0);
    expect_true("join on a running thread sleeps", iss.state[0] == ST_JOIN);
    void'(exec_on(1, addi(11, 0, 5), NOP, NOP, texit()));
    expect_true("exit frees its context", iss.state[1] == ST_FREE && iss.tid[1] == 0);
    expect_true("exit wakes the joiner", iss.state[0] == ST_RUN);
    expect32("exit packet writes", iss.x[1][11], 32'd5);
    iss.pc[0] = join_pc;
    last = iss.step(0, last, err_sink);
    expect_true({"join commits after the exit:", err_sink}, err_sink == "");

    // every context taken, then the queue
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect32("create into context 1", get(10), 32'd3);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect32("create into context 3", get(10), 32'd5);
    for (int i = 0; i < 16; i++) begin
      set(6, 32'h100 + i);
      void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'(i % 4))));
      expect32("queued create identifier", get(10), 32'(6 + i));
    end
    expect32("queue full", iss.ready.size(), 32'd16);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd1)));
    expect32("create on a full queue returns 0", get(10), 32'd0);

    // exit starts the highest priority, oldest first, and cancels the divide
    iss.x[2][11] = 32'h0BAD_0BAD;
    iss.x[2][12] = 32'd100;
    iss.x[2][13] = 32'd7;
    void'(exec_on(2, NOP, NOP, div(11, 12, 13), NOP));
    expect32("divide pending", iss.div_queue[2].size(), 32'd1);
    void'(exec_on(2, NOP, NOP, NOP, texit()));
    expect32("queue head started in the freed context", {24'd0, iss.tid[2]}, 32'd9);
    expect32("its argument", iss.x[2][10], 32'h103);
    expect32("divide cancelled", iss.div_queue[2].size(), 32'd0);
    expect32("divide result not written", iss.x[2][11], 32'h0BAD_0BAD);
    expect32("queue after the exit", iss.ready.size(), 32'd15);

    // joins that complete at once
    expect_true("join on an exited thread", !iss.join_live(0, 4));
    expect_true("join on the own thread", !iss.join_live(0, 1));
    expect_true("join on 0", !iss.join_live(0, 0));
    expect_true("join on an identifier never issued", !iss.join_live(0, 200));
    expect_true("join on a value past 255", !iss.join_live(0, 32'h109));
    expect_true("join on a queued thread sleeps", iss.join_live(0, 13));
    expect_true("join on a running thread sleeps", iss.join_live(0, 9));
    iss.state[3] = ST_WFI;
    expect_true("join on a thread in wfi sleeps", iss.join_live(0, 5));
    iss.state[3] = ST_HALT;
    expect_true("join on a halted thread sleeps", iss.join_live(0, 5));
    iss.state[3] = ST_RUN;

    // identifiers wrap from 255 to 1 and skip held ones
    iss.last_tid = 253;
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect32("identifier 254", get(10), 32'd254);
    void'(exec_on(3, NOP, NOP, NOP, texit()));
    expect32("next head by priority and age", {24'd0, iss.tid[3]}, 32'd13);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect32("identifier 255", get(10), 32'd255);
    void'(exec_on(1, NOP, NOP, NOP, texit()));
    expect32("third head", {24'd0, iss.tid[1]}, 32'd17);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect32("wrap skips the held identifier 1", get(10), 32'd2);

    // scheduler local interrupt condition
    expect_true("no scheduler condition while secondaries run", !iss.sched_condition());
    for (int c = 1; c < 4; c++) iss.state[c] = ST_JOIN;
    expect_true("scheduler condition", iss.sched_condition());
    iss.primary = 1;
    expect_true("no scheduler condition with the primary asleep and context 0 running", !iss.sched_condition());
    iss.primary = 0;
    for (int c = 1; c < 4; c++) iss.state[c] = ST_RUN;

    // scheduler interrupt timing: due two cycles after the last joiner is seen asleep
    sched_timing_checks();

    // a misaligned entry traps, U mode may use thread operations
    set(5, 32'h0000_0404);
    void'(exec(NOP, NOP, NOP, tcreate(10, 5, 6, 4'd0)));
    expect_trap("misaligned create", EXC_INSN_MISALIGN, 32'h0000_0404);
    iss.priv[0] = PRIV_U;
    open_user();
    set(7, 32'd0);
    void'(exec(NOP, NOP, NOP, tjoin(7)));
    expect_true("join in U mode is legal", !last.trap);
    iss.mpu_reset();
  endtask

  initial begin
    iss = new();
    next_addr = 32'h100;
    checks = 0;
    failures = 0;

    // saturating add and subtract
    set(1, 32'h7FFF_FFFF);
    set(2, 32'h0000_0001);
    set(3, 32'h8000_0000);
    set(4, 32'hFFFF_FFFF);
    void'(exec(alu_custom(3'b000, 10, 1, 2), alu_custom(3'b000, 11, 3, 4), NOP, NOP));
    expect32("sadd max+1", get(10), 32'h7FFF_FFFF);
    expect32("sadd min-1", get(11), 32'h8000_0000);
    void'(exec(alu_custom(3'b001, 10, 3, 2), alu_custom(3'b001, 11, 1, 4), NOP, NOP));
    expect32("ssub min-1", get(10), 32'h8000_0000);
    expect32("ssub max+1", get(11), 32'h7FFF_FFFF);
    set(5, 32'd5);
    set(6, 32'd7);
    void'(exec(alu_custom(3'b001, 12, 5, 6), NOP, NOP, NOP));
    expect32("ssub 5-7", get(12), 32'hFFFF_FFFE);

    // halfword saturation
    set(5, 32'h7FFF_8000);
    set(6, 32'h0001_0001);
    set(7, 32'h8000_7FFF);
    set(8, 32'h0001_FFFF);
    void'(exec(alu_custom(3'b010, 10, 5, 6), alu_custom(3'b011, 11, 7, 8), NOP, NOP));
    expect32("saddh", get(10), 32'h7FFF_8001);
    expect32("ssubh", get(11), 32'h8000_7FFF);

    // rounding right shift
    set(5, 32'hFFFF_FFFD);
    set(6, 32'd1);
    set(7, 32'd5);
    set(8, 32'h0000_0021);
    void'(exec(alu_custom(3'b100, 10, 5, 6), alu_custom(3'b100, 11, 7, 8), NOP, NOP));
    expect32("srar -3>>1", get(10), 32'hFFFF_FFFF);
    expect32("srar 5>>1 via rs2 bit 5", get(11), 32'd3);
    void'(exec(alu_custom(3'b100, 10, 1, 6), alu_custom(3'b100, 11, 1, 0), NOP, NOP));
    expect32("srar max>>1", get(10), 32'h4000_0000);
    expect32("srar shift 0", get(11), 32'h7FFF_FFFF);
    void'(exec(srari(10, 1, 31), srari(11, 3, 31), NOP, NOP));
    expect32("srari max>>31", get(10), 32'd1);
    expect32("srari min>>31", get(11), 32'hFFFF_FFFF);

    // saturating left shift
    set(5, 32'h4000_0000);
    set(7, 32'hC000_0000);
    void'(exec(alu_custom(3'b101, 10, 5, 6), alu_custom(3'b101, 11, 7, 6), NOP, NOP));
    expect32("slls overflow", get(10), 32'h7FFF_FFFF);
    expect32("slls to min", get(11), 32'h8000_0000);
    void'(exec(alu_custom(3'b101, 10, 3, 6), sllsi(11, 4, 31), NOP, NOP));
    expect32("slls min<<1", get(10), 32'h8000_0000);
    expect32("sllsi -1<<31", get(11), 32'h8000_0000);
    void'(exec(sllsi(10, 2, 30), sllsi(11, 2, 31), NOP, NOP));
    expect32("sllsi 1<<30", get(10), 32'h4000_0000);
    expect32("sllsi 1<<31", get(11), 32'h7FFF_FFFF);

    // sat16 and abss
    set(5, 32'h0000_8000);
    set(7, 32'hFFFF_7FFF);
    void'(exec(alu_custom(3'b110, 10, 5, 0), alu_custom(3'b110, 11, 7, 0), NOP, NOP));
    expect32("sat16 +", get(10), 32'h0000_7FFF);
    expect32("sat16 -", get(11), 32'hFFFF_8000);
    void'(exec(alu_custom(3'b111, 10, 3, 0), alu_custom(3'b111, 11, 4, 0), NOP, NOP));
    expect32("abss min", get(10), 32'h7FFF_FFFF);
    expect32("abss -1", get(11), 32'd1);

    // dual mac, signed
    set(5, 32'h7FFF_8000);
    void'(exec(NOP, NOP, mac(3'b000, 0, 0, 0, 0, 5, 5), NOP));
    expect_true("dmac writes acc0", last.acc_we && last.acc == 0);
    expect40("dmac signed", last.acc_data, 40'h00_7FFF_0001);
    void'(exec(NOP, NOP, mac(3'b000, 0, 0, 0, 0, 5, 5), NOP));
    expect40("dmac twice", iss.acc[0][0], 40'h00_FFFE_0002);
    void'(exec(NOP, NOP, mac(3'b111, 0, 0, 0, 10, 0, 0), NOP));
    expect32("accext sat32", get(10), 32'h7FFF_FFFF);
    void'(exec(NOP, NOP, mac(3'b101, 0, 0, 0, 10, 0, 0), NOP));
    expect32("accr", get(10), 32'hFFFE_0002);
    void'(exec(NOP, NOP, mac(3'b110, 0, 0, 0, 10, 0, 0), NOP));
    expect32("accrh", get(10), 32'h0);
    void'(exec(NOP, NOP, mac(3'b111, 0, 0, 1, 10, 0, 0), NOP));
    expect32("accext half", get(10), 32'h0000_7FFF);

    // dual multiply, unsigned
    void'(exec(NOP, NOP, mac(3'b001, 1, 1, 0, 0, 4, 4), NOP));
    expect40("dmul unsigned", iss.acc[0][1], 40'h01_FFFC_0002);
    void'(exec(NOP, NOP, mac(3'b110, 1, 0, 0, 10, 0, 0), NOP));
    expect32("accrh unsigned", get(10), 32'd1);
    void'(exec(NOP, NOP, mac(3'b111, 1, 0, 0, 10, 0, 1), NOP));
    expect32("accext s1", get(10), 32'h7FFF_FFFF);
    void'(exec(NOP, NOP, mac(3'b111, 1, 0, 0, 10, 0, 31), NOP));
    expect32("accext s31", get(10), 32'd4);

    // dual multiply, signed subtract
    set(5, 32'h0001_0001);
    set(6, 32'h0002_0003);
    void'(exec(NOP, NOP, mac(3'b001, 2, 0, 1, 0, 5, 6), NOP));
    expect40("dmul sub", iss.acc[0][2], 40'hFF_FFFF_FFFB);
    void'(exec(NOP, NOP, mac(3'b101, 2, 0, 0, 10, 0, 0), NOP));
    expect32("accr -5", get(10), 32'hFFFF_FFFB);
    void'(exec(NOP, NOP, mac(3'b110, 2, 0, 0, 10, 0, 0), NOP));
    expect32("accrh -5", get(10), 32'hFFFF_FFFF);
    void'(exec(NOP, NOP, mac(3'b111, 2, 0, 0, 10, 0, 2), NOP));
    expect32("accext -5 s2", get(10), 32'hFFFF_FFFF);
    void'(exec(NOP, NOP, mac(3'b111, 2, 0, 1, 10, 0, 0), NOP));
    expect32("accext half -5", get(10), 32'hFFFF_FFFB);

    // accumulator moves and 40-bit wrap
    void'(exec(NOP, NOP, mac(3'b011, 3, 0, 0, 0, 4, 0), NOP));
    expect40("accw -1", iss.acc[0][3], 40'hFF_FFFF_FFFF);
    set(5, 32'h0000_007F);
    void'(exec(NOP, NOP, mac(3'b100, 3, 0, 0, 0, 5, 0), NOP));
    expect40("accwh", iss.acc[0][3], 40'h7F_FFFF_FFFF);
    set(5, 32'd1);
    void'(exec(NOP, NOP, mac(3'b000, 3, 0, 0, 0, 5, 5), NOP));
    expect40("dmac wrap", iss.acc[0][3], 40'h80_0000_0000);
    void'(exec(NOP, NOP, mac(3'b110, 3, 0, 0, 10, 0, 0), NOP));
    expect32("accrh wrapped", get(10), 32'hFFFF_FF80);
    void'(exec(NOP, NOP, mac(3'b111, 3, 0, 0, 10, 0, 0), NOP));
    expect32("accext wrapped", get(10), 32'h8000_0000);
    set(5, 32'h0000_FFFF);
    void'(exec(NOP, NOP, mac(3'b000, 0, 1, 1, 0, 5, 5), NOP));
    expect40("dmac sub unsigned", iss.acc[0][0], 40'h00_0000_0001);
    void'(exec(NOP, NOP, mac(3'b010, 0, 0, 0, 0, 0, 0), NOP));
    expect40("accclr", iss.acc[0][0], 40'h0);

    // rv32m
    void'(exec(NOP, NOP, mulh(10, 3, 3), NOP));
    expect32("mulh min*min", get(10), 32'h4000_0000);
    void'(exec(NOP, NOP, mulhu(10, 4, 4), NOP));
    expect32("mulhu", get(10), 32'hFFFF_FFFE);
    void'(exec(NOP, NOP, mulhsu(10, 4, 4), NOP));
    expect32("mulhsu", get(10), 32'hFFFF_FFFF);
    set(5, 32'h1234_5678);
    set(6, 32'h10);
    void'(exec(NOP, NOP, mul(10, 5, 6), NOP));
    expect32("mul", get(10), 32'h2345_6780);
    expect_true("mul writes at position 2", last.we == 4'b0100 && last.rd[2] == 10);
    void'(exec(NOP, NOP, div(12, 5, 0), NOP));
    expect_true("div writes late", last.we == 0 && iss.div_queue[0].size() == 1);
    expect32("div by zero", iss.div_queue[0][0].data, 32'hFFFF_FFFF);
    iss.div_queue[0].delete();
    void'(exec(NOP, NOP, div(12, 3, 4), NOP));
    expect32("div overflow", iss.div_queue[0][0].data, 32'h8000_0000);
    void'(exec(NOP, NOP, rem(13, 3, 4), NOP));
    expect32("rem overflow", iss.div_queue[0][1].data, 32'h0);
    iss.div_queue[0].delete();
    set(5, 32'hFFFF_FFF9);
    set(6, 32'd2);
    void'(exec(NOP, NOP, div(12, 5, 6), NOP));
    void'(exec(NOP, NOP, rem(13, 5, 6), NOP));
    void'(exec(NOP, NOP, remu(14, 6, 0), NOP));
    void'(exec(NOP, NOP, divu(15, 6, 0), NOP));
    expect32("div -7/2", iss.div_queue[0][0].data, 32'hFFFF_FFFD);
    expect32("rem -7/2", iss.div_queue[0][1].data, 32'hFFFF_FFFF);
    expect32("remu by zero", iss.div_queue[0][2].data, 32'd2);
    expect32("divu by zero", iss.div_queue[0][3].data, 32'hFFFF_FFFF);
    iss.div_queue[0].delete();

    // every operation reads the state before the packet
    set(1, 32'd10);
    set(2, 32'd20);
    void'(exec(addi(1, 2, 1), addi(2, 1, 1), NOP, NOP));
    expect32("read before write x1", get(1), 32'd21);
    expect32("read before write x2", get(2), 32'd11);
    next_addr = 32'h200;
    void'(exec(NOP, auipc(3, 20'h1), NOP, NOP));
    expect32("auipc at position 1", get(3), 32'h0000_1204);
    void'(exec(NOP, NOP, NOP, jal(1, 32'h34)));
    expect32("jal link", get(1), 32'h0000_0220);
    expect32("jal target", last.next_pc, 32'h0000_0250);

    // illegal packets
    iss.csr_write(0, CSR_MTVEC, 32'h0000_0800);
    iss.mstatus[0] = 32'h8;
    set(5, 32'h5555_5555);
    void'(exec(NOP, NOP, alu_custom(3'b000, 5, 1, 2), NOP));
    expect_trap("sadd at position 2", EXC_ILLEGAL, 0);
    expect32("illegal leaves x5", get(5), 32'h5555_5555);
    expect32("trap mstatus", iss.mstatus[0], 32'h0000_1880);
    void'(exec(addi(5, 0, 1), addi(5, 0, 2), NOP, NOP));
    expect_trap("two writes to x5", EXC_ILLEGAL, 0);
    void'(exec(addi(0, 0, 1), addi(0, 0, 2), NOP, NOP));
    expect_true("two writes to x0 legal", !last.trap && last.we == 0);
    void'(exec(r_type(7'h01, 2, 1, 3'b000, 6, 7'h0B), NOP, NOP, NOP));
    expect_trap("custom-0 funct7", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, mac(3'b101, 0, 0, 0, 10, 1, 0), NOP));
    expect_trap("accr with rs1", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, csrrs(6, 12'h7F0, 0)));
    expect_trap("csr past the mpu range", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, r_type(7'd0, 5'd0, 5'd1, 3'b010, 5'd0, 7'h7B)));
    expect_trap("texit with rs1", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, r_type(7'd0, 5'd0, 5'd0, 3'b100, 5'd0, 7'h7B)));
    expect_trap("custom-3 funct3 4", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, addi(0, 0, 1)));
    expect_trap("alu operation at position 3", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, csrrw(6, CSR_MISA, 7)));
    expect_trap("write to misa", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, csrrs(6, CSR_MISA, 0)));
    expect32("read misa", get(6), 32'h4000_1100);
    void'(exec(NOP, NOP, NOP, cmo(7'd3, 0)));
    expect_trap("cmo funct7 3", EXC_ILLEGAL, 0);
    void'(exec(NOP, NOP, NOP, cmo(7'd4, 0)));
    expect_true("dcleanall", !last.trap);

    // control transfer faults
    next_addr = 32'h300;
    set(6, 32'h66);
    void'(exec(addi(6, 0, 9), NOP, NOP, jal(1, 32'h18)));
    expect_trap("misaligned jal", EXC_INSN_MISALIGN, 32'h0000_0324);
    expect32("misaligned jal leaves x6", get(6), 32'h66);
    set(7, 32'h0000_0104);
    void'(exec(NOP, NOP, NOP, beq(0, 7, 32'h8)));
    expect_true("not-taken misaligned branch", !last.trap && last.next_pc == 32'h0000_0320);
    void'(exec(NOP, NOP, NOP, jalr(1, 7, 32'hC)));
    expect32("jalr target", last.next_pc, 32'h0000_0110);
    iss.pc[0] = 32'h0001_0000;
    last = iss.step(0, '0, err_sink);
    expect_trap("fetch outside the I-TCM", EXC_INSN_FAULT, 32'h0001_0000);

    // loads and stores
    next_addr = 32'h400;
    set(8, 32'h0002_0010);
    set(9, 32'hA1B2_C3D4);
    void'(exec(NOP, NOP, NOP, sw(9, 8, 0)));
    expect32("sw to dtcm", iss.dtcm[4], 32'hA1B2_C3D4);
    void'(exec(NOP, NOP, NOP, lh(10, 8, 2)));
    expect32("lh", get(10), 32'hFFFF_A1B2);
    void'(exec(NOP, NOP, NOP, sb(9, 8, 1)));
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("sb lane 1", get(10), 32'hA1B2_D4D4);
    void'(exec(NOP, NOP, NOP, lbu(10, 8, 3)));
    expect32("lbu", get(10), 32'h0000_00A1);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 2)));
    expect_trap("misaligned lw", EXC_LOAD_MISALIGN, 32'h0002_0012);
    set(8, 32'h0000_0100);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect_trap("load from the I-TCM", EXC_LOAD_FAULT, 32'h0000_0100);
    void'(exec(NOP, NOP, NOP, sw(10, 8, 0)));
    expect_trap("store to the I-TCM", EXC_STORE_FAULT, 32'h0000_0100);
    void'(exec(NOP, NOP, NOP, sh(10, 8, 1)));
    expect_trap("misaligned store before fault", EXC_STORE_MISALIGN, 32'h0000_0101);
    set(8, 32'h8000_0000);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect_true("load from the cacheable region", !last.trap);
    expect32("unwritten cacheable word", get(10), 32'h0);

    // device and system register loads
    set(8, 32'h4000_0104);
    iss.dev_reads.push_back('{addr: 32'h4000_0104, size: 3'd2, id: 3'd6, data: 128'h0000_0000_CAFE_F00D_0000_0000,
                              resp: 2'b00});
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("device load lanes", get(10), 32'hCAFE_F00D);
    iss.dev_reads.push_back('{addr: 32'h4000_0104, size: 3'd2, id: 3'd6, data: 128'h0, resp: 2'b10});
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect_trap("device load slverr", EXC_LOAD_FAULT, 32'h4000_0104);
    set(8, 32'h0004_0000);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect32("system register ID", get(10), 32'h444B_0100);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 32'h220)));
    expect_trap("unmapped system register", EXC_LOAD_FAULT, 32'h0004_0220);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 32'h200)));
    expect32("ECC_CTRL after reset", get(10), 32'h3);

    // codes: the first columns of the rule, every single error correctable, every double not
    ecc_build_columns();
    expect32("first (39,32) columns", {4'd0, ecc_d_columns[0], ecc_d_columns[1], ecc_d_columns[2], ecc_d_columns[3]},
             {4'd0, 7'd7, 7'd11, 7'd13, 7'd14});
    expect32("first weight-5 (74,66) column", {24'd0, ecc_i_columns[56]}, 32'h1F);
    begin
      bit [38:0] word = ecc_d_encode(32'hDEAD_BEEF);
      bit [73:0] pair = ecc_i_encode(32'h0123_4567, NOP);
      int wrong = 0;
      if (ecc_d_kind(word) != 0 || ecc_i_kind(pair) != 0) wrong++;
      for (int i = 0; i < 39; i++)
        for (int j = i; j < 39; j++)
          if (ecc_d_kind(word ^ (39'd1 << i) ^ ((i == j) ? 39'd0 : 39'd1 << j)) != ((i == j) ? 1 : 2)) wrong++;
      for (int i = 0; i < 74; i++)
        for (int j = i; j < 74; j++)
          if (ecc_i_kind(pair ^ (74'd1 << i) ^ ((i == j) ? 74'd0 : 74'd1 << j)) != ((i == j) ? 1 : 2)) wrong++;
      expect32("codeword classes of single and double errors", wrong, 0);
    end

    // a d-tcm load over a double error faults, over a single one it gets the data
    iss.write_word(32'h0002_0100, 32'h1234_5678);
    iss.write_word(32'h0002_0104, 32'h9ABC_DEF0);
    iss.plant_dtcm(32'h0002_0100, 39'h3);
    iss.plant_dtcm(32'h0002_0104, 39'h1 << 35);
    set(8, 32'h0002_0100);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 4)));
    expect32("load over a single error", get(10), 32'h9ABC_DEF0);
    void'(exec(NOP, NOP, NOP, lw(10, 8, 0)));
    expect_trap("load over a double error", EXC_LOAD_FAULT, 32'h0002_0100);
    iss.ecc_forget();

    // privilege, ecall and mret, with one region that lets u mode reach everything
    open_user();
    next_addr = 32'h500;
    void'(exec(NOP, NOP, NOP, ecall()));
    expect_trap("ecall from M", EXC_ECALL_M, 0);
    iss.csr_write(0, CSR_MEPC, 32'h0000_0605);
    expect32("mepc low bits", iss.mepc[0], 32'h0000_0600);
    iss.mstatus[0] = 32'h80;
    void'(exec(NOP, NOP, NOP, mret()));
    expect32("mret target", last.next_pc, 32'h0000_0600);
    expect_true("mret to U", iss.priv[0] == PRIV_U);
    expect32("mret mstatus", iss.mstatus[0], 32'h0000_0088);
    void'(exec(NOP, NOP, NOP, csrrs(6, CSR_MSTATUS, 0)));
    expect_trap("mstatus from U", EXC_ILLEGAL, 0);
    expect32("U trap mstatus", iss.mstatus[0], 32'h0000_0080);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, ecall()));
    expect_trap("ecall from U", EXC_ECALL_U, 0);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, wfi()));
    expect_trap("wfi in U", EXC_ILLEGAL, 0);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, csrrs(6, CSR_INSTRET, 0)));
    expect_true("instret readable in U", !last.trap && last.we == 4'b1000);
    iss.priv[0] = PRIV_M;
    iss.mpu_reset();

    // csr write rules
    void'(exec(NOP, NOP, NOP, csrrwi(0, CSR_MTVEC, 5'd3)));
    expect32("mtvec mode 3 reads 0", iss.mtvec[0], 32'h0);
    set(6, 32'h0000_100D);
    void'(exec(NOP, NOP, NOP, csrrw(0, CSR_MTVEC, 6)));
    expect32("mtvec bits 3:2", iss.mtvec[0], 32'h0000_1001);
    iss.minstret[0] = 41;
    void'(exec(NOP, NOP, NOP, csrrs(7, CSR_MINSTRET, 0)));
    expect32("minstret before the packet", get(7), 32'd41);
    void'(exec(NOP, NOP, NOP, csrrs(7, CSR_MINSTRET, 0)));
    expect32("minstret counts", get(7), 32'd42);

    // an empty packet is passed over and not counted
    iss.write_word(32'h0000_0600, NOP);
    iss.write_word(32'h0000_0604, NOP);
    iss.write_word(32'h0000_0608, NOP);
    iss.write_word(32'h0000_060C, NOP);
    next_addr = 32'h0000_0610;
    iss.minstret[0] = 7;
    void'(exec(addi(20, 0, 7), NOP, NOP, NOP));
    iss.pc[0] = 32'h0000_0600;
    iss.write_word(32'h0000_0610, addi(20, 0, 9));
    last = iss.step(0, '0, err_sink);
    expect32("empty packet passed over", last.pc, 32'h0000_0610);
    expect32("packet after the empty one", get(20), 32'd9);
    expect32("empty packet not counted", iss.minstret[0][31:0], 32'd9);

    // interrupt entry, vectored
    iss.mstatus[0] = 32'h8;
    iss.mie[0] = 32'h800;
    iss.sys_write(16'h100C, 32'h0000_0025, 4'hF);
    iss.sample_irq(64'h8, 100);
    last = '0;
    last.pc = iss.pc[0];
    last.trap = 1;
    last.irq = 1;
    last.cause = 32'h8000_0013;
    last.next_pc = 32'h0000_1000 + 64 * 19;
    err_sink = iss.take_irq(0, last);
    expect_true({"legal interrupt entry:", err_sink}, err_sink == "");
    expect32("interrupt level", {24'd0, iss.level[0]}, 32'h05);
    expect32("interrupt mcause", iss.mcause[0], 32'h8000_0013);
    expect32("interrupt mstatus", iss.mstatus[0], 32'h0000_1880);
    last.pc = iss.pc[0];
    last.cause = 32'h8000_0014;
    last.next_pc = 32'h0000_1000 + 64 * 20;
    err_sink = iss.take_irq(0, last);
    expect_true("entry of a disabled source is flagged", err_sink != "");

    // lr and sc
    iss.write_word(32'h0002_0040, 32'h0);
    set(8, 32'h0002_0040);
    set(9, 32'h0000_0077);
    void'(exec(NOP, NOP, NOP, lr_w(10, 8)));
    void'(exec(NOP, NOP, NOP, sc_w(11, 8, 9)));
    expect32("sc succeeds", get(11), 32'd0);
    expect32("sc stored", iss.dtcm[16], 32'h77);
    void'(exec(NOP, NOP, NOP, sc_w(11, 8, 9)));
    expect32("second sc fails", get(11), 32'd1);
    void'(exec(NOP, NOP, NOP, lr_w(10, 8)));
    iss.dma_write(32'h0002_0048, 32'h1, 4'h1);
    void'(exec(NOP, NOP, NOP, sc_w(11, 8, 9)));
    expect32("sc after dma write fails", get(11), 32'd1);

    // mpu csrs and lock
    set(5, 32'h0002_0000);
    set(6, 32'h0002_0060 | 32'h0B);
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7D1, 5)));
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7E1, 6)));
    void'(exec(NOP, NOP, NOP, csrrs(10, 12'h7E1, 0)));
    expect32("mpucfg1 read back", get(10), 32'h0002_006B);
    set(7, 32'h0002_0123);
    void'(exec(NOP, NOP, NOP, csrrw(11, 12'h7D1, 7)));
    void'(exec(NOP, NOP, NOP, csrrs(11, 12'h7D1, 0)));
    expect32("mpuaddr low bits read 0", get(11), 32'h0002_0120);
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7D1, 5)));

    // m mode ignores unlocked regions, u mode needs one
    set(8, 32'h0002_0040);
    iss.write_word(32'h0002_0040, 32'h1111_2222);
    iss.write_word(32'h0002_0048, 32'h3333_4444);
    void'(exec(NOP, NOP, NOP, lw(12, 8, 0)));
    expect_true("m mode load outside the locked regions", !last.trap);
    iss.priv[0] = PRIV_U;
    iss.mpucfg[0][2] = 32'h0003_FF60 | 32'h0F;
    iss.mpuaddr[0][2] = 32'h0;
    void'(exec(NOP, NOP, NOP, lw(12, 8, 0)));
    expect_true("u mode load in a read-write region", !last.trap);
    void'(exec(NOP, NOP, NOP, sw(12, 8, 0)));
    expect_true("u mode store in a read-write region", !last.trap);
    set(8, 32'h0003_FF60);
    void'(exec(NOP, NOP, NOP, lw(12, 8, 32)));
    expect_trap("u mode load past the region limit", 5, 32'h0003_FF80);
    iss.priv[0] = PRIV_U;
    set(8, 32'h0002_0040);
    iss.mpucfg[0][0] = 32'h0002_0040 | 32'h09;
    iss.mpuaddr[0][0] = 32'h0002_0040;
    void'(exec(NOP, NOP, NOP, sw(12, 8, 8)));
    expect_trap("lowest region decides, read only", 7, 32'h0002_0048);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, lw(12, 8, 8)));
    expect_true("read-only region allows the load", !last.trap);
    void'(exec(NOP, NOP, NOP, sc_w(13, 8, 12)));
    expect_trap("sc checked as a store", 7, 32'h0002_0040);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, cmo(7'd1, 8)));
    expect_trap("cmo by address checked as a store", 7, 32'h0002_0040);
    iss.priv[0] = PRIV_U;
    void'(exec(NOP, NOP, NOP, cmo(7'd5, 0)));
    expect_trap("whole-cache cmo illegal in u mode", 2, 0);
    iss.priv[0] = PRIV_U;
    set(8, 32'h0002_0101);
    void'(exec(NOP, NOP, NOP, lw(12, 8, 0)));
    expect_trap("misalignment ahead of the mpu", 4, 32'h0002_0101);
    iss.priv[0] = PRIV_U;
    iss.mpucfg[0][2] = 32'h0;
    void'(exec(NOP, NOP, NOP, NOP));
    expect_trap("u mode fetch with no region", 1, last.pc);
    iss.priv[0] = PRIV_U;
    iss.mpucfg[0][2] = 32'h0003_FF60 | 32'h0B;
    void'(exec(addi(14, 0, 1), NOP, NOP, NOP));
    expect_trap("u mode fetch without x", 1, last.pc);
    iss.priv[0] = PRIV_M;
    set(6, 32'h0002_0040 | 32'h09 | (32'h1 << MPU_L));
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7E0, 6)));
    set(8, 32'h0002_0040);
    void'(exec(NOP, NOP, NOP, sw(12, 8, 0)));
    expect_trap("locked region binds m mode", 7, 32'h0002_0040);
    set(6, 32'h0);
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7E0, 6)));
    void'(exec(NOP, NOP, NOP, csrrw(0, 12'h7D0, 6)));
    void'(exec(NOP, NOP, NOP, csrrs(15, 12'h7E0, 0)));
    expect32("locked mpucfg ignores writes", get(15), 32'h0002_0049 | (32'h1 << MPU_L));
    void'(exec(NOP, NOP, NOP, csrrs(15, 12'h7D0, 0)));
    expect32("locked mpuaddr ignores writes", get(15), 32'h0002_0040);
    iss.mpu_reset();

    // debug: breakpoints, watchpoints, steps and halts
    iss.pc[0] = next_addr;
    iss.sys_write(16'h2400, next_addr, 4'hF);
    iss.sys_write(16'h2404, 32'h1, 4'hF);
    last = '0;
    iss.write_word(next_addr, addi(16, 0, 3));
    for (int k = 1; k < 4; k++) iss.write_word(next_addr + 4 * k, NOP);
    last = iss.step(0, '0, err_sink);
    expect_true("packet under a breakpoint may not retire", err_sink != "");
    iss.pc[0] = next_addr;
    err_sink = iss.halt_seen(0, 32'h8, next_addr);
    expect_true({"breakpoint halt accepted:", err_sink}, err_sink == "");
    expect_true("halted after the breakpoint", iss.state[0] == ST_HALT);
    iss.sys_write(16'h2000, 32'h4, 4'hF);
    last = iss.step(0, '0, err_sink);
    expect_true({"step passes the breakpoint:", err_sink}, err_sink == "");
    expect32("stepped packet ran", get(16), 32'd3);
    err_sink = iss.halt_seen(0, 32'h4, next_addr + 16);
    expect_true({"step halt accepted:", err_sink}, err_sink == "");
    iss.sys_write(16'h2404, 32'h0, 4'hF);
    next_addr += 16;
    iss.sys_write(16'h2000, 32'h4, 4'hF);
    err_sink = exec_err(addi(16, 0, 4), NOP, NOP, NOP);
    expect_true({"first packet of a step:", err_sink}, err_sink == "");
    err_sink = exec_err(addi(16, 0, 5), NOP, NOP, NOP);
    expect_true("second packet of a step is flagged", err_sink != "");
    err_sink = iss.halt_seen(0, 32'h1, iss.pc[0]);
    expect_true("a step halt seen with another cause is flagged", err_sink != "");
    iss.state[0] = ST_RUN;
    set(8, 32'h0002_0040);
    iss.sys_write(16'h2420, 32'h0002_0042, 4'hF);
    iss.sys_write(16'h2424, 32'h0000_0201, 4'hF);
    iss.write_word(next_addr, NOP);
    iss.write_word(next_addr + 4, NOP);
    iss.write_word(next_addr + 8, NOP);
    iss.write_word(next_addr + 12, sh(9, 8, 2));
    iss.pc[0] = next_addr;
    last = iss.step(0, '0, err_sink);
    expect_true("watched store may not retire", err_sink != "");
    iss.pc[0] = next_addr;
    iss.x[0][8] = 32'h0002_0040;
    err_sink = iss.halt_seen(0, 32'h10, next_addr);
    expect_true({"watchpoint halt accepted:", err_sink}, err_sink == "");
    iss.state[0] = ST_RUN;
    err_sink = iss.halt_seen(0, 32'h1, next_addr);
    expect_true("halt with no request is flagged", err_sink != "");
    iss.state[0] = ST_RUN;
    iss.sys_write(16'h2424, 32'h0, 4'hF);
    next_addr += 16;
    iss.now = 1000;
    iss.halt_written(0, 1000);
    iss.request_halt(0);
    for (int n = 0; n < 3; n++) begin
      iss.now = 1000 + n;
      err_sink = exec_err(addi(17, 0, n + 5), NOP, NOP, NOP);
      expect_true({"packet before the halt reaches the trap logic:", err_sink}, err_sink == "");
    end
    iss.now = 1003;
    err_sink = exec_err(addi(18, 0, 1), NOP, NOP, NOP);
    expect_true("a packet after the halt reached the trap logic is flagged", err_sink != "");
    err_sink = iss.halt_seen(0, 32'h1, iss.pc[0]);
    expect_true({"requested halt accepted:", err_sink}, err_sink == "");
    expect_true("debug register x17", iss.dbg_item_read(0, 16'd17, free_sink) == 32'd7);

    // ebreak under DBG_CFG halts before the packet, again after a resume, and a core load of DBG_DATA faults
    iss.sys_write(16'h2018, 32'h1, 4'hF);
    iss.write_word(next_addr, NOP);
    iss.write_word(next_addr + 4, NOP);
    iss.write_word(next_addr + 8, NOP);
    iss.write_word(next_addr + 12, ebreak());
    iss.pc[0] = next_addr;
    iss.sys_write(16'h2000, 32'h2, 4'hF);
    expect_true("ebreak halt due at once", iss.state[0] == ST_HALT && iss.halt_cause[0] == 6'h20);
    iss.sys_write(16'h2000, 32'h2, 4'hF);
    expect_true("ebreak halt due again after a resume", iss.state[0] == ST_HALT);
    iss.sys_write(16'h2018, 32'h0, 4'hF);
    iss.sys_write(16'h2000, 32'h2, 4'hF);
    next_addr += 16;
    set(8, 32'h0004_2014);
    void'(exec(NOP, NOP, NOP, lw(12, 8, 0)));
    expect_trap("core load of DBG_DATA", 5, 32'h0004_2014);
    iss.dbg_item_write(0, 16'h0021, 32'h0000_00A5);
    expect32("accumulator high byte", iss.dbg_item_read(0, 16'h0021, free_sink), 32'hA5);
    expect_true("csr selector exists", iss.dbg_item_exists(16'h1341));
    expect_true("unknown csr selector", !iss.dbg_item_exists(16'h1123));
    expect_true("selector past the accumulators", !iss.dbg_item_exists(16'h0028));
    drain_checks();
    cache_drain_checks();
    thread_checks();
    bound_checks();

    $display("model self-test: %0d checks, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "model self-test failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
