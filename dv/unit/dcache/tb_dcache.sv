`timescale 1ns / 1ps

module tb_dcache;

  import dkd_bfm_pkg::next_random;

  localparam int NCTX = 4;
  localparam int LINE_BYTES = 64;
  localparam bit [31:0] CACHE_BASE = 32'h8000_0000;
  localparam int SET_STRIDE = 64;
  localparam int WAY_STRIDE = 8192;
  localparam int OPS_PER_CONTEXT = 3000;
  localparam int WATCHDOG = 400000;
  localparam int HISTORY_DEPTH = 256;

  // request kinds of rq_kind, in the order of the port table
  localparam bit [2:0] RQ_LOAD = 3'd0;
  localparam bit [2:0] RQ_SC = 3'd1;
  localparam bit [2:0] RQ_CLEAN = 3'd2;
  localparam bit [2:0] RQ_INVAL = 3'd3;
  localparam bit [2:0] RQ_FLUSH = 3'd4;
  localparam bit [2:0] RQ_CLEANALL = 3'd5;
  localparam bit [2:0] RQ_INVALALL = 3'd6;
  localparam bit [2:0] RQ_FLUSHALL = 3'd7;

  logic clk = 0;
  logic rst_n = 0;
  always #1.25 clk = ~clk;

  logic                 lk_valid;
  logic [          1:0] lk_ctx;
  logic [         31:0] lk_addr;
  logic                 lk_gnt;
  logic                 lk_hit;
  logic [         31:0] lk_rdata;
  logic [     NCTX-1:0] rq_valid;
  logic [   NCTX*3-1:0] rq_kind;
  logic [  NCTX*32-1:0] rq_addr;
  logic [  NCTX*32-1:0] rq_wdata;
  logic [     NCTX-1:0] rq_resv;
  logic [     NCTX-1:0] rq_done;
  logic [  NCTX*32-1:0] rq_rdata;
  logic [     NCTX-1:0] rq_fault;
  logic [     NCTX-1:0] sd_valid;
  logic [  NCTX*32-1:0] sd_addr;
  logic [  NCTX*32-1:0] sd_data;
  logic [   NCTX*4-1:0] sd_strb;
  logic [     NCTX-1:0] sd_done;
  logic [     NCTX-1:0] sd_drop;
  logic                 cw_valid;
  logic [          1:0] cw_ctx;
  logic [         31:0] cw_addr;
  logic [         31:4] cw_granule;
  logic [     NCTX-1:0] wb_busy;
  logic                 err_valid;
  logic [          1:0] err_ctx;
  logic [         31:0] err_addr;
  logic                 dc_rd_valid;
  logic                 dc_rd_ready;
  logic [          1:0] dc_rd_mshr;
  logic [         31:0] dc_rd_addr;
  logic                 line_beat_valid;
  logic [          2:0] line_beat_id;
  logic [          1:0] line_beat_index;
  logic [        127:0] line_beat_data;
  logic                 line_beat_err;
  logic                 line_beat_last;
  logic                 dc_wb_valid;
  logic                 dc_wb_ready;
  logic [          1:0] dc_wb_tag;
  logic [         31:0] dc_wb_addr;
  logic [        511:0] dc_wb_data;
  logic                 dc_wb_resp_valid;
  logic [          1:0] dc_wb_resp_tag;
  logic                 dc_wb_resp_err;

  dkd_dcache u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_ctx(lk_ctx),
      .lk_addr(lk_addr[31:2]),
      .lk_gnt(lk_gnt),
      .lk_hit(lk_hit),
      .lk_rdata(lk_rdata),
      .rq_valid(rq_valid),
      .rq_kind(rq_kind),
      .rq_addr(rq_addr),
      .rq_wdata(rq_wdata),
      .rq_resv(rq_resv),
      .rq_done(rq_done),
      .rq_rdata(rq_rdata),
      .rq_fault(rq_fault),
      .sd_valid(sd_valid),
      .sd_addr(sd_addr),
      .sd_data(sd_data),
      .sd_strb(sd_strb),
      .sd_done(sd_done),
      .sd_drop(sd_drop),
      .cw_valid(cw_valid),
      .cw_ctx(cw_ctx),
      .cw_addr(cw_granule),
      .wb_busy(wb_busy),
      .err_valid(err_valid),
      .err_ready(1'b1),
      .err_ctx(err_ctx),
      .err_addr(err_addr),
      .dc_rd_valid(dc_rd_valid),
      .dc_rd_ready(dc_rd_ready),
      .dc_rd_mshr(dc_rd_mshr),
      .dc_rd_addr(dc_rd_addr),
      .line_beat_valid(line_beat_valid),
      .line_beat_id(line_beat_id),
      .line_beat_index(line_beat_index),
      .line_beat_data(line_beat_data),
      .line_beat_err(line_beat_err),
      .line_beat_last(line_beat_last),
      .dc_wb_valid(dc_wb_valid),
      .dc_wb_ready(dc_wb_ready),
      .dc_wb_tag(dc_wb_tag),
      .dc_wb_addr(dc_wb_addr),
      .dc_wb_data(dc_wb_data),
      .dc_wb_resp_valid(dc_wb_resp_valid),
      .dc_wb_resp_tag(dc_wb_resp_tag),
      .dc_wb_resp_err(dc_wb_resp_err)
  );

  assign cw_addr = {cw_granule, 4'h0};

  longint cycle = 0;
  int errors = 0;
  int unsigned rng = 32'h1234_5678;
  string phase = "reset";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $display("ERROR tb_dcache cycle %0d (%s): %s", cycle, phase, message);
    if (errors >= 10) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : next_random(rng) % limit;
  endfunction

  // inputs change with blocking writes a little after the rising edge, and outputs
  // are sampled at the falling edge. Verilator commits nonblocking writes in source
  // order, not in the order they ran, so a request dropped and raised again in one
  // step by two calls of a task could be left low
  task automatic tick();
    realtime start = $realtime;
    do @(posedge clk); while ($realtime == start);
    #0.1;
  endtask

  task automatic sample();
    @(negedge clk);
  endtask

  // reference: the word every context sees, with the cycle of each change, and
  // the bus memory behind the cache. Neither is read from the design
  bit [31:0] latest[bit [29:0]];
  bit [31:0] bus_mem[bit [29:0]];
  typedef struct {
    longint cycle;
    bit [31:0] value;
    bit [31:0] previous;
  } change_t;
  change_t history[bit [29:0]][$];
  longint history_cut[bit [29:0]];

  function automatic bit [31:0] latest_word(bit [31:0] addr);
    return latest.exists(addr[31:2]) ? latest[addr[31:2]] : bus_word(addr);
  endfunction

  function automatic bit [31:0] bus_word(bit [31:0] addr);
    return bus_mem.exists(addr[31:2]) ? bus_mem[addr[31:2]] : {addr[31:2], 2'b01} ^ 32'h5A5A_0000;
  endfunction

  function automatic void set_latest(bit [31:0] addr, bit [31:0] value);
    change_t change;
    change.cycle = cycle;
    change.value = value;
    change.previous = latest_word(addr);
    latest[addr[31:2]] = value;
    history[addr[31:2]].push_back(change);
    if (history[addr[31:2]].size() > HISTORY_DEPTH) begin
      change = history[addr[31:2]].pop_front();
      history_cut[addr[31:2]] = change.cycle;
    end
  endfunction

  // the word as it stood after every change up to cycle at, which is every store
  // done before that cycle
  function automatic bit word_at(bit [31:0] addr, longint at, output bit [31:0] value);
    value = latest_word(addr);
    if (history_cut.exists(addr[31:2]) && history_cut[addr[31:2]] > at) return 0;
    if (history.exists(addr[31:2]))
      foreach (history[addr[31:2]][i])
        if (history[addr[31:2]][i].cycle > at) begin
          value = history[addr[31:2]][i].previous;
          break;
        end
    return 1;
  endfunction

  function automatic bit changed_after(bit [31:0] line, longint at);
    for (int w = 0; w < 16; w++) begin
      bit [31:0] addr = line + 4 * w;
      if (history.exists(addr[31:2]) && history[addr[31:2]].size() != 0 && history[addr[31:2]][$].cycle > at)
        return 1;
    end
    return 0;
  endfunction

  // the line as it stood in cycle at, or 0 when some word of it differs
  function automatic bit line_matches(bit [31:0] line, longint at, bit [511:0] data, output int word,
                                      output bit [31:0] expected);
    for (word = 0; word < 16; word++) begin
      if (!word_at(line + 4 * word, at, expected)) begin
        fail($sformatf("history of %08x too short for a write-back read in cycle %0d", line + 4 * word, at));
        return 0;
      end
      if (data[32*word+:32] != expected) return 0;
    end
    return 1;
  endfunction

  // a word read between start and now may hold its value at start or any value written since
  function automatic bit load_ok(bit [31:0] addr, longint start, bit [31:0] seen, output bit [31:0] expected);
    bit [31:0] at_start;
    expected = latest_word(addr);
    if (seen == expected) return 1;
    if (!word_at(addr, start, at_start)) return 0;
    if (seen == at_start) return 1;
    if (history.exists(addr[31:2]))
      foreach (history[addr[31:2]][i])
        if (history[addr[31:2]][i].cycle > start && history[addr[31:2]][i].value == seen) return 1;
    return 0;
  endfunction

  // dirty lines as the stores make them. A write-back reads its line in one
  // cycle: a dclean or dflush in the cycle of its rq_done, a victim after the
  // last store to the line, a whole-cache walk in some cycle between its start
  // and the bus taking the line
  bit line_dirty[bit [25:0]];
  longint cmo_read[bit [25:0]][$];
  longint walk_from[bit [25:0]];
  int writebacks_cmo = 0;
  int writebacks_victim = 0;
  int writebacks_walk = 0;
  int walks_running = 0;

  function automatic void walk_begin();
    walks_running++;
    foreach (line_dirty[l]) if (line_dirty[l] && !walk_from.exists(l)) walk_from[l] = cycle;
  endfunction

  function automatic void mark_dirty(bit [31:0] addr);
    line_dirty[addr[31:6]] = 1;
    if (walks_running != 0 && !walk_from.exists(addr[31:6])) walk_from[addr[31:6]] = cycle;
  endfunction

  // lines of the test: a few sets, more tags than ways, and lines whose refill
  // or write-back the bus answers with an error
  localparam int SETS_USED = 3;
  localparam int TAGS_USED = 9;
  bit refill_error_line[bit [25:0]];
  bit writeback_error_line[bit [25:0]];

  function automatic bit [31:0] pick_line();
    int set = random_below(SETS_USED) * 37;
    int tag = random_below(TAGS_USED);
    return CACHE_BASE + WAY_STRIDE * tag + SET_STRIDE * set;
  endfunction

  function automatic bit [31:0] pick_word(bit [31:0] line);
    return line + 4 * random_below(16);
  endfunction

  // bus side: refill reads and write-backs with backpressure, latency and responses out of order
  typedef struct {
    longint ready_at;
    bit [2:0] id;
    bit [1:0] index;
    bit [127:0] data;
    bit err;
  } beat_t;

  beat_t beats[$];
  bit [31:0] mshr_line[4];
  bit mshr_busy[4];
  bit [31:0] wb_line[4];
  bit wb_busy_tag[4];
  bit [511:0] wb_data[4];
  longint wb_ready_at[4];
  int wb_unanswered[bit [25:0]];
  int rd_ready_pct = 70;
  int wb_ready_pct = 60;
  int latency_max = 30;
  int latency_min = 0;
  int wb_latency_min = 0;
  int refills = 0;
  int writebacks = 0;
  int refill_errors = 0;
  int writeback_errors = 0;
  int max_mshrs = 0;
  int full_waits = 0;
  int line_refills[bit [25:0]];

  task automatic check_writeback(bit [31:0] line, bit [511:0] data);
    bit [25:0] index = line[31:6];
    longint read_at;
    int word;
    bit [31:0] expected;
    bit found = 0;
    if (cmo_read.exists(index) && cmo_read[index].size() != 0) begin
      read_at = cmo_read[index].pop_front();
      if (!line_matches(line, read_at, data, word, expected))
        fail($sformatf("write-back of %08x word %0d: %08x, the line at its dclean or dflush in cycle %0d held %08x",
                       line, word, data[32*word+:32], read_at, expected));
      writebacks_cmo++;
    end else if (walk_from.exists(index)) begin
      // the latest cycle of the walk whose line matches every word
      for (read_at = cycle; read_at >= walk_from[index] && !found; read_at--)
        found = line_matches(line, read_at, data, word, expected);
      if (!found)
        fail($sformatf("write-back of %08x matches the line in no cycle since the walk began in cycle %0d", line,
                       walk_from[index]));
      line_dirty[index] = changed_after(line, read_at + 1);
      walk_from.delete(index);
      writebacks_walk++;
    end else begin
      if (!line_matches(line, cycle, data, word, expected))
        fail($sformatf("write-back of %08x word %0d: %08x, model %08x", line, word, data[32*word+:32], expected));
      line_dirty[index] = 0;
      writebacks_victim++;
    end
  endtask

  always @(posedge clk) begin
    bit [511:0] line;
    bit [25:0] index;
    int busy;
    int pick;
    bit [31:0] expected;
    if (!rst_n) begin
      dc_rd_ready <= 0;
      dc_wb_ready <= 0;
      line_beat_valid <= 0;
      dc_wb_resp_valid <= 0;
      beats.delete();
      foreach (mshr_busy[m]) mshr_busy[m] = 0;
      foreach (wb_busy_tag[t]) wb_busy_tag[t] = 0;
      wb_unanswered.delete();
    end else begin
      // a cmo by address completes only when no write-back of its line is unanswered
      for (int c = 0; c < NCTX; c++)
        if (rq_done[c] && rq_valid[c] && rq_kind[3*c+:3] inside {RQ_CLEAN, RQ_INVAL, RQ_FLUSH} &&
            writeback_unanswered(rq_addr[32*c+:32]))
          fail($sformatf("ctx %0d cache operation %0d on %08x done while its write-back is unanswered", c,
                         rq_kind[3*c+:3], rq_addr[32*c+:32]));

      // a dclean or dflush of a dirty line reads it for its write-back in the cycle it is done
      for (int c = 0; c < NCTX; c++)
        if (rq_done[c] && rq_valid[c]) begin
          index = rq_addr[32*c+6+:26];
          case (rq_kind[3*c+:3])
            RQ_CLEAN, RQ_FLUSH:
            if (line_dirty.exists(index) && line_dirty[index] && !walk_from.exists(index)) begin
              cmo_read[index].push_back(cycle);
              line_dirty[index] = 0;
            end
            RQ_INVAL: begin
              line_dirty[index] = 0;
              walk_from.delete(index);
            end
            RQ_INVALALL: line_dirty.delete();
            default: ;
          endcase
        end

      // refill read requests
      if (dc_rd_valid && dc_rd_ready) begin
        index = dc_rd_addr[31:6];
        if (dc_rd_addr[5:0] != 0) fail($sformatf("refill read of %08x is not line aligned", dc_rd_addr));
        if (mshr_busy[dc_rd_mshr]) fail($sformatf("refill read on id %0d, which has a read outstanding", dc_rd_mshr));
        if (wb_unanswered.exists(index) && wb_unanswered[index] != 0)
          fail($sformatf("refill read of %08x while its write-back is unanswered", dc_rd_addr));
        for (int m = 0; m < 4; m++)
          if (mshr_busy[m] && mshr_line[m] == dc_rd_addr) fail($sformatf("two refills of %08x outstanding", dc_rd_addr));
        mshr_busy[dc_rd_mshr] = 1;
        mshr_line[dc_rd_mshr] = dc_rd_addr;
        busy = 0;
        foreach (mshr_busy[m]) busy += mshr_busy[m];
        if (busy > max_mshrs) max_mshrs = busy;
        for (int b = 0; b < 4; b++) begin
          beat_t beat;
          beat.ready_at = cycle + 2 + latency_min + random_below(latency_max) + b;
          beat.id = {1'b0, dc_rd_mshr};
          beat.index = 2'(b);
          for (int w = 0; w < 4; w++) beat.data[32*w+:32] = bus_word(dc_rd_addr + 16 * b + 4 * w);
          beat.err = refill_error_line.exists(index);
          beats.push_back(beat);
        end
        line_refills[index] = line_refills.exists(index) ? line_refills[index] + 1 : 1;
        refills++;
      end
      dc_rd_ready <= (random_below(100) < rd_ready_pct);

      // drains held while every mshr has a refill on the bus
      busy = 0;
      foreach (mshr_busy[m]) busy += mshr_busy[m];
      if (busy == 4 && sd_valid != 0) full_waits++;

      // one beat a cycle, any id whose next beat is due
      line_beat_valid <= 0;
      pick = -1;
      foreach (beats[i]) begin
        bit earlier;
        earlier = 0;
        for (int j = 0; j < i; j++) if (beats[j].id == beats[i].id) earlier = 1;
        if (!earlier && beats[i].ready_at <= cycle && (pick < 0 || random_below(2) == 0)) pick = i;
      end
      if (pick >= 0) begin
        line_beat_valid <= 1;
        line_beat_id <= beats[pick].id;
        line_beat_index <= beats[pick].index;
        line_beat_data <= beats[pick].data;
        line_beat_err <= beats[pick].err;
        line_beat_last <= (beats[pick].index == 2'd3);
        if (beats[pick].index == 2'd3) mshr_busy[beats[pick].id[1:0]] = 0;
        if (beats[pick].err && beats[pick].index == 2'd3) refill_errors++;
        beats.delete(pick);
      end

      // write-backs
      if (dc_wb_valid && dc_wb_ready) begin
        index = dc_wb_addr[31:6];
        if (dc_wb_addr[5:0] != 0) fail($sformatf("write-back of %08x is not line aligned", dc_wb_addr));
        if (wb_busy_tag[dc_wb_tag]) fail($sformatf("write-back on tag %0d, which is unanswered", dc_wb_tag));
        for (int t = 0; t < 4; t++)
          if (wb_busy_tag[t] && wb_line[t] == dc_wb_addr)
            fail($sformatf("second write-back of %08x before the first is answered", dc_wb_addr));
        check_writeback(dc_wb_addr, dc_wb_data);
        wb_busy_tag[dc_wb_tag] = 1;
        wb_line[dc_wb_tag] = dc_wb_addr;
        wb_data[dc_wb_tag] = dc_wb_data;
        wb_ready_at[dc_wb_tag] = cycle + 2 + wb_latency_min + random_below(latency_max);
        wb_unanswered[index] = wb_unanswered.exists(index) ? wb_unanswered[index] + 1 : 1;
        writebacks++;
      end
      dc_wb_ready <= (random_below(100) < wb_ready_pct);

      // responses, the memory takes the data when it answers
      dc_wb_resp_valid <= 0;
      pick = -1;
      for (int t = 0; t < 4; t++)
        if (wb_busy_tag[t] && wb_ready_at[t] <= cycle && (pick < 0 || random_below(2) == 0)) pick = t;
      if (pick >= 0) begin
        index = wb_line[pick][31:6];
        dc_wb_resp_valid <= 1;
        dc_wb_resp_tag <= 2'(pick);
        dc_wb_resp_err <= writeback_error_line.exists(index);
        if (writeback_error_line.exists(index)) begin
          writeback_errors++;
          writeback_error_at[cycle] = 1;
          expect_error(-1, wb_line[pick]);
        end else begin
          for (int w = 0; w < 16; w++) bus_mem[wb_line[pick][31:2]+w] = wb_data[pick][32*w+:32];
        end
        wb_busy_tag[pick] = 0;
        wb_unanswered[index]--;
      end
    end
  end

  // errors reported by the cache: each must match one the bus gave or a dropped drain
  typedef struct {
    int ctx;
    bit [31:0] addr;
    longint cycle;
  } error_t;
  error_t errors_due[$];
  int errors_seen = 0;
  int drops_at[longint];
  longint store_line[NCTX] = '{default: -1};
  int drops_shared = 0;
  bit writeback_error_at[longint];

  function automatic void expect_error(int ctx, bit [31:0] addr);
    error_t e;
    e.ctx = ctx;
    e.addr = addr;
    e.cycle = cycle;
    errors_due.push_back(e);
  endfunction

  // every dropped drain is reported with its own context and address, whatever
  // else happens in its cycle. Errors due at due_by or later are kept
  function automatic void settle_errors(longint due_by);
    error_t left[$];
    foreach (errors_due[i]) begin
      if (errors_due[i].cycle < due_by)
        fail($sformatf("bus error for context %0d address %08x at cycle %0d never reported", errors_due[i].ctx,
                       errors_due[i].addr, errors_due[i].cycle));
      else left.push_back(errors_due[i]);
    end
    errors_due = left;
  endfunction

  always @(posedge clk) begin
    bit found;
    if (rst_n && err_valid) begin
      found = 0;
      foreach (errors_due[i])
        if (errors_due[i].addr == err_addr && (errors_due[i].ctx < 0 || errors_due[i].ctx == err_ctx)) begin
          errors_due.delete(i);
          found = 1;
          break;
        end
      if (!found) fail($sformatf("error reported for context %0d address %08x with no bus error behind it", err_ctx,
                                 err_addr));
      errors_seen++;
    end
  end

  // reservations as the load/store unit keeps them
  bit resv_valid[NCTX];
  bit [31:0] resv_addr[NCTX];

  always_comb
    for (int c = 0; c < NCTX; c++)
      rq_resv[c] = resv_valid[c] && resv_addr[c][31:4] == rq_addr[32*c+4+:28];

  // stores written into the cache against the cw_* reports, which may lead or lag by a cycle
  int cw_expected[NCTX];

  always @(posedge clk) begin
    if (rst_n && cw_valid) begin
      cw_expected[cw_ctx]--;
      if (cw_expected[cw_ctx] < -1) fail($sformatf("cache write reported for context %0d with no store done", cw_ctx));
      for (int o = 0; o < NCTX; o++)
        if (o != cw_ctx && resv_valid[o] && resv_addr[o][31:4] == cw_addr[31:4]) resv_valid[o] = 0;
    end
  end

  // one lookup per cycle, shared by the contexts as the single ex1 slot
  semaphore lookup_port = new(1);

  int loads_checked = 0;
  int lookup_hits = 0;
  int queued_ops = 0;
  int stores_done = 0;
  int stores_dropped = 0;
  int faults = 0;
  int sc_success = 0;
  int cmo_done = 0;

  task automatic check_load(int c, bit [31:0] addr, longint start, bit [31:0] seen, bit fault);
    bit [31:0] expected;
    if (refill_error_line.exists(addr[31:6])) begin
      if (!fault) fail($sformatf("ctx %0d load of %08x, whose refill fails, returned %08x without a fault", c, addr, seen));
      faults++;
      return;
    end
    if (fault) fail($sformatf("ctx %0d load of %08x faulted", c, addr));
    else if (!load_ok(addr, start, seen, expected))
      fail($sformatf("ctx %0d load of %08x: %08x, model %08x (started at cycle %0d)", c, addr, seen, expected, start));
    loads_checked++;
  endtask

  // an operation cut short by a reset is not checked, and none starts while
  // the reset lasts
  int unsigned resets = 0;
  longint last_reset = 0;

  // what each context waits for, for the watchdog
  string waiting[NCTX];
  string storing[NCTX];

  // a queued operation of context c, held until done
  task automatic queued(int c, bit [2:0] kind, bit [31:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                        output bit fault);
    rq_valid[c] = 1;
    rq_kind[3*c+:3] = kind;
    rq_addr[32*c+:32] = addr;
    rq_wdata[32*c+:32] = wdata;
    waiting[c] = $sformatf("queued kind %0d at %08x since cycle %0d", kind, addr, cycle);
    do sample(); while (!rq_done[c] && rst_n);
    waiting[c] = "";
    rdata = rq_rdata[32*c+:32];
    fault = rq_fault[c];
    tick();
    rq_valid[c] = 0;
    queued_ops++;
  endtask

  task automatic load(int c, bit [31:0] addr, bit reserve);
    bit [31:0] rdata;
    bit fault;
    bit granted = 0;
    longint start = cycle;
    int unsigned generation = resets;
    if (!rst_n) return;
    if (!reserve && random_below(4) != 0) begin
      lookup_port.get(1);
      tick();
      lk_valid = 1;
      lk_ctx = 2'(c);
      lk_addr = addr;
      sample();
      granted = lk_gnt;
      tick();
      lk_valid = 0;
      lookup_port.put(1);
      if (granted) begin
        sample();
        rdata = lk_rdata;
        fault = !lk_hit;
        tick();
        if (!fault && generation == resets) begin
          check_load(c, addr, start, rdata, 1'b0);
          lookup_hits++;
          return;
        end
      end
    end
    queued(c, RQ_LOAD, addr, 32'h0, rdata, fault);
    if (generation != resets) return;
    check_load(c, addr, start, rdata, fault);
    if (reserve && !fault) begin
      resv_valid[c] = 1;
      resv_addr[c] = addr;
    end
  endtask

  task automatic store(int c, bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] merged;
    bit dropped;
    int unsigned generation = resets;
    if (!rst_n) return;
    sd_valid[c] = 1;
    sd_addr[32*c+:32] = addr;
    sd_data[32*c+:32] = data;
    sd_strb[4*c+:4] = strb;
    storing[c] = $sformatf("store to %08x since cycle %0d", addr, cycle);
    store_line[c] = longint'(addr[31:6]);
    do sample(); while (!sd_done[c] && !sd_drop[c] && rst_n);
    storing[c] = "";
    dropped = sd_drop[c];
    if (sd_done[c] && sd_drop[c]) fail($sformatf("ctx %0d store to %08x both done and dropped", c, addr));

    // the drop is reported at the coming edge, so the error is expected before it
    if (dropped && rst_n) begin
      expect_error(c, addr);
      drops_at[cycle] = drops_at.exists(cycle) ? drops_at[cycle] + 1 : 1;
      for (int o = 0; o < NCTX; o++)
        if (o != c && store_line[o] == longint'(addr[31:6])) begin
          drops_shared++;
          break;
        end
    end
    store_line[c] = -1;
    tick();
    sd_valid[c] = 0;
    if (generation != resets) return;
    if (dropped) begin
      if (!refill_error_line.exists(addr[31:6])) fail($sformatf("ctx %0d store to %08x dropped", c, addr));
      stores_dropped++;
      return;
    end
    if (refill_error_line.exists(addr[31:6])) fail($sformatf("ctx %0d store to %08x, whose refill fails, was done", c, addr));
    merged = latest_word(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    set_latest(addr, merged);
    mark_dirty(addr);
    cw_expected[c]++;
    for (int o = 0; o < NCTX; o++)
      if (o != c && resv_valid[o] && resv_addr[o][31:4] == addr[31:4]) resv_valid[o] = 0;
    stores_done++;
  endtask

  task automatic store_conditional(int c, bit [31:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit fault;
    bit held = resv_valid[c] && resv_addr[c][31:4] == addr[31:4];
    int unsigned generation = resets;
    if (!rst_n) return;
    queued(c, RQ_SC, addr, data, rdata, fault);
    if (generation != resets) return;
    if (rdata == 0) begin
      if (!held) fail($sformatf("ctx %0d sc.w to %08x succeeded without its reservation", c, addr));
      set_latest(addr, data);
      mark_dirty(addr);
      cw_expected[c]++;
      for (int o = 0; o < NCTX; o++)
        if (o != c && resv_valid[o] && resv_addr[o][31:4] == addr[31:4]) resv_valid[o] = 0;
      sc_success++;
    end else if (rdata != 1) fail($sformatf("ctx %0d sc.w result %08x", c, rdata));
    resv_valid[c] = 0;
  endtask

  // an invalidate drops dirty data, so the words of the line become the bus memory's
  task automatic cache_op(int c, bit [2:0] kind, bit [31:0] addr);
    bit [31:0] rdata;
    bit fault;
    int unsigned generation = resets;
    bit walk = kind inside {RQ_CLEANALL, RQ_FLUSHALL};
    if (!rst_n) return;
    if (walk) walk_begin();
    queued(c, kind, addr, 32'h0, rdata, fault);
    if (walk && walks_running != 0) walks_running--;
    if (generation != resets) return;
    if (fault) fail($sformatf("ctx %0d cache operation %0d on %08x faulted", c, kind, addr));
    if (kind == RQ_INVAL)
      for (int w = 0; w < 16; w++) set_latest({addr[31:6], 6'd0} + 4 * w, bus_word({addr[31:6], 6'd0} + 4 * w));
    cmo_done++;
  endtask

  // each context stores only to its own lines, so an invalidate by its owner has an exact result.
  // loads and lr/sc go anywhere
  function automatic bit [31:0] own_line(int c);
    bit [31:0] line;
    do line = pick_line(); while (((line / WAY_STRIDE) % NCTX) != c || refill_error_line.exists(line[31:6]));
    return line;
  endfunction

  function automatic bit [31:0] error_line();
    return CACHE_BASE + WAY_STRIDE * 20 + SET_STRIDE * 37 * random_below(SETS_USED);
  endfunction

  bit no_cmo = 0;

  task automatic context_traffic(int c, int count);
    int roll;
    bit [31:0] addr;
    bit [31:0] rdata;
    bit fault;
    for (int n = 0; n < count && rst_n; n++) begin
      roll = random_below(100);
      if (roll < 45) load(c, pick_word(pick_line()), 1'b0);
      else if (roll < 75) store(c, pick_word(own_line(c)), next_random(rng), 4'(1 + random_below(15)));
      else if (roll < 80) begin
        addr = pick_word(own_line(c));
        load(c, addr, 1'b1);
        if (random_below(3) != 0) store_conditional(c, addr, next_random(rng));
      end else if (roll < 83) load(c, pick_word(error_line()), 1'b0);
      else if (roll < 85) store(c, pick_word(error_line()), next_random(rng), 4'hF);
      else if (roll < 88 || no_cmo) load(c, pick_word(pick_line()), 1'b0);
      else if (roll < 92) cache_op(c, RQ_CLEAN, own_line(c));
      else if (roll < 95) cache_op(c, RQ_FLUSH, own_line(c));
      else if (roll < 97) cache_op(c, RQ_INVAL, own_line(c));
      else if (roll < 98) cache_op(c, RQ_CLEANALL, 32'h0);
      else repeat (random_below(20)) tick();
    end
  endtask

  // wait until nothing is outstanding on the bus
  task automatic drain_bus();
    int quiet = 0;
    while (quiet < 60) begin
      tick();
      quiet = (beats.size() == 0 && !wb_busy_tag[0] && !wb_busy_tag[1] && !wb_busy_tag[2] && !wb_busy_tag[3] &&
               !dc_wb_valid && !dc_rd_valid) ? quiet + 1 : 0;
    end
  endtask

  // every line of the test read back after a flush of the whole cache
  task automatic flush_and_compare(int c);
    bit [31:0] rdata;
    bit fault;
    cache_op(c, RQ_FLUSHALL, 32'h0);
    drain_bus();
    foreach (latest[w]) begin
      if (refill_error_line.exists(w[29:4]) || writeback_error_line.exists(w[29:4])) continue;
      if (bus_word({w, 2'b00}) != latest[w])
        fail($sformatf("after a flush of the whole cache, memory %08x: %08x, model %08x", {w, 2'b00},
                       bus_word({w, 2'b00}), latest[w]));
    end
  endtask

  function automatic bit [31:0] line_at(int tag, int set);
    return CACHE_BASE + WAY_STRIDE * tag + SET_STRIDE * set;
  endfunction

  function automatic bit writeback_unanswered(bit [31:0] addr);
    return wb_unanswered.exists(addr[31:6]) && wb_unanswered[addr[31:6]] != 0;
  endfunction

  // directed sequences on sets that the random traffic leaves alone
  int writeback_races = 0;

  task automatic wait_all_mshrs();
    int guard = 0;
    while (!(mshr_busy[0] && mshr_busy[1] && mshr_busy[2] && mshr_busy[3]) && guard < 2000) begin
      tick();
      guard++;
    end
    if (guard >= 2000) fail("the four refills were never outstanding at once");
  endtask

  // four misses on four sets take every mshr, then a drain of each context misses
  task automatic mshr_full_sequence();
    int waits_before = full_waits;
    latency_min = 150;
    fork
      load(0, line_at(0, 100), 1'b0);
      load(1, line_at(1, 101) + 4, 1'b0);
      load(2, line_at(2, 102) + 8, 1'b0);
      load(3, line_at(3, 103) + 12, 1'b0);
      begin
        wait_all_mshrs();
        fork
          store(0, line_at(0, 104), 32'h600D_0000, 4'hF);
          store(1, line_at(1, 105) + 4, 32'h600D_0001, 4'hF);
          store(2, line_at(2, 106) + 8, 32'h600D_0002, 4'hC);
          store(3, line_at(3, 107) + 12, 32'h600D_0003, 4'h3);
        join
      end
    join
    latency_min = 0;
    if (full_waits == waits_before) fail("no drain waited while every mshr was busy");
  endtask

  // every context misses on one line while a drain of context 0 misses on it too
  task automatic same_line_sequence();
    bit [31:0] line = line_at(1, 110);
    latency_min = 40;
    fork
      load(0, line, 1'b0);
      load(1, line + 4, 1'b0);
      load(2, line + 8, 1'b0);
      load(3, line + 12, 1'b0);
      store(0, line + 60, 32'h5A5A_1234, 4'hF);
    join
    latency_min = 0;
    if (line_refills[line[31:6]] != 1)
      fail($sformatf("%0d refills of %08x for misses that should share one", line_refills[line[31:6]], line));
  endtask

  // a set of dirty lines, one of them evicted and read again while its
  // write-back is held unanswered
  task automatic eviction_race_sequence();
    bit [31:0] addr;
    int races_before = writeback_races;
    wb_latency_min = 200;
    for (int t = 0; t < 4; t++) store(0, line_at(t, 120) + 4 * t, 32'hE000_0000 + t, 4'hF);
    load(1, line_at(4, 120), 1'b0);
    for (int t = 0; t < 4; t++) begin
      addr = line_at(t, 120) + 4 * t;
      if (writeback_unanswered(addr)) writeback_races++;
      load(2, addr, 1'b0);
    end
    wb_latency_min = 0;
    drain_bus();
    if (writeback_races == races_before) fail("no load met the unanswered write-back of its line");
  endtask

  // a dirty line whose write-back after an eviction is answered with an error
  task automatic eviction_error_sequence();
    bit [31:0] bad = line_at(24, 121);
    int errors_before = writeback_errors;
    writeback_error_line[bad[31:6]] = 1;
    store(3, bad + 8, 32'h0BAD_0BAD, 4'hF);
    for (int t = 0; t < 8; t++) load(3, line_at(t, 121) + 4 * t, 1'b0);
    drain_bus();
    if (writeback_errors == errors_before) fail("the eviction of a dirty line got no write-back error");
    for (int w = 0; w < 16; w++) set_latest(bad + 4 * w, bus_word(bad + 4 * w));
  endtask

  // stores of other contexts race a dclean and a dflush of their line, so the
  // write-back shows exactly which of them came before its read
  int clean_races = 0;

  task automatic clean_race_sequence();
    bit [31:0] line = line_at(26, 124);
    int counted = writebacks_cmo;
    for (int round = 0; round < 8; round++) begin
      for (int w = 0; w < 16; w++) store(0, line + 4 * w, 32'hC1EA_0000 + 16 * round + w, 4'hF);
      fork
        cache_op(0, (round % 2 == 0) ? RQ_CLEAN : RQ_FLUSH, line);
        for (int n = 0; n < 6; n++) store(1, line + 4 * n, 32'h1111_0000 + 16 * round + n, 4'hF);
        for (int n = 0; n < 6; n++) store(2, line + 24 + 4 * n, 32'h2222_0000 + 16 * round + n, 4'hF);
        begin
          repeat (round) tick();
          for (int n = 0; n < 4; n++) store(3, line + 48 + 4 * n, 32'h3333_0000 + 16 * round + n, 4'hF);
        end
      join
      drain_bus();
    end
    clean_races = writebacks_cmo - counted;
    if (clean_races == 0) fail("no dclean or dflush raced stores of other contexts");
  endtask

  // drains of every context wait on one failing refill and are dropped together,
  // while a write-back of a refused line is answered with an error
  task automatic drop_burst_sequence();
    bit [31:0] bad = CACHE_BASE + WAY_STRIDE * 20 + SET_STRIDE * 122;
    bit [31:0] refused = line_at(25, 123);
    refill_error_line[bad[31:6]] = 1;
    writeback_error_line[refused[31:6]] = 1;
    store(0, refused, 32'h0BAD_1111, 4'hF);
    latency_min = 40;
    fork
      store(0, bad, 32'hD0D0_0000, 4'hF);
      store(1, bad + 4, 32'hD0D0_0001, 4'hF);
      store(2, bad + 8, 32'hD0D0_0002, 4'h3);
      store(3, bad + 12, 32'hD0D0_0003, 4'hC);
      begin
        repeat (38) tick();
        cache_op(0, RQ_FLUSH, refused);
      end
    join
    latency_min = 0;
    drain_bus();
    for (int w = 0; w < 16; w++) set_latest(refused + 4 * w, bus_word(refused + 4 * w));
  endtask

  task automatic run_round(int count);
    fork
      context_traffic(0, count);
      context_traffic(1, count);
      context_traffic(2, count);
      context_traffic(3, count);
    join
  endtask

  task automatic reset_dut(int cycles);
    resets++;
    last_reset = cycle;
    rst_n = 0;
    lk_valid = 0;
    rq_valid = 0;
    sd_valid = 0;
    repeat (cycles) tick();
    rst_n = 1;
  endtask

  initial begin
    int seed = 1;
    bit [31:0] rdata;
    bit fault;
    void'($value$plusargs("verilator+seed+%d", seed));
    no_cmo = $test$plusargs("no_cmo");
    rng = 32'h9E37_79B9 ^ seed;
    lk_valid = 0;
    rq_valid = 0;
    sd_valid = 0;
    rq_kind = 0;
    rq_addr = 0;
    rq_wdata = 0;
    sd_addr = 0;
    sd_data = 0;
    sd_strb = 0;
    foreach (resv_valid[c]) resv_valid[c] = 0;
    foreach (cw_expected[c]) cw_expected[c] = 0;

    // error lines, apart from the lines that contexts store to
    for (int s = 0; s < SETS_USED; s++) begin
      refill_error_line[(CACHE_BASE + WAY_STRIDE * 20 + SET_STRIDE * 37 * s) >> 6] = 1;
    end
    reset_dut(5);

    // an access in the first cycle after reset
    phase = "first access after reset";
    load(0, CACHE_BASE + 32'h40, 1'b0);
    store(1, CACHE_BASE + 32'h80, 32'hCAFE_F00D, 4'hF);
    load(2, CACHE_BASE + 32'h80, 1'b0);

    // random traffic, quiet bus
    phase = "traffic";
    rd_ready_pct = 100;
    wb_ready_pct = 100;
    latency_max = 4;
    run_round(OPS_PER_CONTEXT / 3);
    flush_and_compare(0);

    // backpressure and long latency, responses far out of order
    phase = "traffic under backpressure";
    rd_ready_pct = 40;
    wb_ready_pct = 30;
    latency_max = 60;
    run_round(OPS_PER_CONTEXT / 3);
    flush_and_compare(1);

    // refills that fail, and write-backs of lines that the bus refuses
    phase = "bus errors";
    for (int s = 0; s < SETS_USED; s++) begin
      bit [31:0] line;
      line = CACHE_BASE + WAY_STRIDE * 24 + SET_STRIDE * 37 * s;
      writeback_error_line[line >> 6] = 1;
      store(s, line + 4 * s, 32'h0BAD_0000 + s, 4'hF);
      cache_op(s, RQ_FLUSH, line);
    end
    for (int c = 0; c < NCTX; c++) begin
      load(c, CACHE_BASE + WAY_STRIDE * 20 + 4 * c, 1'b0);
      store(c, CACHE_BASE + WAY_STRIDE * 20 + SET_STRIDE * 37 + 4 * c, 32'h1, 4'hF);
    end
    drain_bus();
    for (int s = 0; s < SETS_USED; s++) begin
      bit [31:0] line;
      line = CACHE_BASE + WAY_STRIDE * 24 + SET_STRIDE * 37 * s;
      for (int w = 0; w < 16; w++) set_latest(line + 4 * w, bus_word(line + 4 * w));
    end
    run_round(OPS_PER_CONTEXT / 6);
    drain_bus();

    // mshr full, misses on one line, an eviction racing the refill of its line
    // and an error on the write-back of a victim
    rd_ready_pct = 100;
    wb_ready_pct = 100;
    latency_max = 4;
    phase = "mshr full";
    mshr_full_sequence();
    phase = "misses on one line";
    same_line_sequence();
    phase = "eviction racing a refill";
    eviction_race_sequence();
    phase = "write-back error on an eviction";
    eviction_error_sequence();
    phase = "stores racing a dclean";
    clean_race_sequence();
    phase = "drains dropped together";
    drop_burst_sequence();
    flush_and_compare(2);
    rd_ready_pct = 40;
    wb_ready_pct = 30;
    latency_max = 60;

    // reset in the middle of traffic drops every dirty line
    phase = "reset under traffic";
    fork
      run_round(OPS_PER_CONTEXT);
      begin
        repeat (500 + random_below(500)) tick();
        reset_dut(3);
      end
    join_any
    disable fork;
    lookup_port = new(1);
    lk_valid = 0;
    rq_valid = 0;
    sd_valid = 0;
    if (!rst_n) begin
      tick();
      rst_n = 1;
    end
    foreach (cw_expected[c]) cw_expected[c] = 0;
    foreach (resv_valid[c]) resv_valid[c] = 0;
    settle_errors(last_reset - 2);
    errors_due.delete();
    latest.delete();
    history.delete();
    history_cut.delete();
    line_dirty.delete();
    cmo_read.delete();
    walk_from.delete();
    walks_running = 0;
    phase = "after reset under traffic";
    load(3, CACHE_BASE + 32'h80, 1'b0);
    run_round(OPS_PER_CONTEXT / 6);
    drain_bus();
    cache_op(2, RQ_INVALALL, 32'h0);
    foreach (latest[w]) set_latest({w, 2'b00}, bus_word({w, 2'b00}));
    run_round(OPS_PER_CONTEXT / 6);
    flush_and_compare(3);

    drain_bus();
    settle_errors(cycle);
    foreach (cw_expected[c])
      if (cw_expected[c] != 0) fail($sformatf("ctx %0d: %0d stores done without a cache write report", c, cw_expected[c]));
    $display("dcache: %0d loads checked (%0d lookup hits), %0d queued operations, %0d stores, %0d dropped, %0d sc.w written, %0d cache operations",
             loads_checked, lookup_hits, queued_ops, stores_done, stores_dropped, sc_success, cmo_done);
    $display("dcache: %0d refills, %0d write-backs, %0d refill errors, %0d write-back errors, %0d errors reported, at most %0d refills outstanding",
             refills, writebacks, refill_errors, writeback_errors, errors_seen, max_mshrs);
    $display("dcache: %0d cycles of drains waiting with every mshr busy, %0d loads behind the write-back of their line",
             full_waits, writeback_races);
    $display("dcache: write-backs checked against the line at their read: %0d of a dclean or dflush, %0d of a victim, %0d of a walk",
             writebacks_cmo, writebacks_victim, writebacks_walk);
    begin
      int shared_cycles = 0;
      int with_writeback = 0;
      // the cache reports one drop a cycle, so drains dropped by one failed
      // refill leave in consecutive cycles
      foreach (drops_at[t]) begin
        if (drops_at[t] > 1 || drops_at.exists(t + 1)) shared_cycles++;
        if (writeback_error_at.exists(t) || writeback_error_at.exists(t + 1)) with_writeback++;
      end
      $display("dcache: %0d drops while a drain of another context waited on the same line", drops_shared);
      if (drops_shared == 0) fail("no drain was dropped while another context's drain waited on its line");
      $display("dcache: %0d cycles with drains of several contexts dropped, %0d drops beside a write-back error",
               shared_cycles, with_writeback);
    end
    if (max_mshrs < 4) fail($sformatf("at most %0d refills were outstanding, never all four", max_mshrs));
    if (refill_errors == 0 || writeback_errors == 0) fail("no bus error was reached");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) tick();
    $display("ERROR tb_dcache: watchdog while %s, %0d loads checked", phase, loads_checked);
    for (int c = 0; c < NCTX; c++) $display("ctx %0d: %s %s", c, waiting[c], storing[c]);
    $display("bus: %0d beats due, refills busy %b%b%b%b, write-backs busy %b%b%b%b", beats.size(), mshr_busy[3],
             mshr_busy[2], mshr_busy[1], mshr_busy[0], wb_busy_tag[3], wb_busy_tag[2], wb_busy_tag[1], wb_busy_tag[0]);
    $fatal(1, "watchdog");
  end

endmodule
