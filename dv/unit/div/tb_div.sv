`include "dkd_defs.vh"

module tb_div;

  localparam int NCtx = `DKD_NCTX;
  localparam int SeqW = `DKD_SEQ_W;
  localparam int DivSteps = 16;
  localparam int DivLat = DivSteps + 2;
  localparam int LiveBound = 2000;
  localparam int Watchdog = 400000;
  localparam int RandomCycles = 60000;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                 start_valid;
  logic [          1:0] start_ctx;
  logic [     SeqW-1:0] start_seq;
  logic [          4:0] start_op;
  logic [         31:0] start_a;
  logic [         31:0] start_b;
  logic [          4:0] start_rd;
  logic                 start_primary;
  logic [     NCtx-1:0] fl_kill_all;
  logic [     NCtx-1:0] fl_kill_young;
  logic [NCtx*SeqW-1:0] fl_seq;
  logic [     NCtx-1:0] cm_valid;
  logic [NCtx*SeqW-1:0] cm_seq;
  logic [     NCtx-1:0] cancel;
  logic [     NCtx-1:0] res_valid;
  logic [  NCtx*32-1:0] res_data;
  logic [   NCtx*5-1:0] res_rd;
  logic [     NCtx-1:0] res_ack;
  logic [     NCtx-1:0] div_busy;

  dkd_div u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_ctx(start_ctx),
      .start_seq(start_seq),
      .start_op(start_op),
      .start_a(start_a),
      .start_b(start_b),
      .start_rd(start_rd),
      .start_primary(start_primary),
      .fl_kill_all(fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq(fl_seq),
      .cm_valid(cm_valid),
      .cm_seq(cm_seq),
      .cancel(cancel),
      .res_valid(res_valid),
      .res_data(res_data),
      .res_rd(res_rd),
      .res_ack(res_ack),
      .div_busy(div_busy)
  );

  // reference results, written from the rv32m definition
  function automatic logic [31:0] div_model(input logic [4:0] op, input logic [31:0] a,
                                            input logic [31:0] b);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = a;
    sb = b;
    case (op)
      `DKD_DIV_DIV: begin
        if (b == 0) return 32'hFFFF_FFFF;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h8000_0000;
        return 32'(sa / sb);
      end
      `DKD_DIV_DIVU: begin
        if (b == 0) return 32'hFFFF_FFFF;
        return a / b;
      end
      `DKD_DIV_REM: begin
        if (b == 0) return a;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h0;
        return 32'(sa % sb);
      end
      default: begin
        if (b == 0) return a;
        return a % b;
      end
    endcase
  endfunction

  function automatic logic is_younger(input logic [SeqW-1:0] seq, input logic [SeqW-1:0] ref_seq);
    logic [SeqW-1:0] distance;
    distance = seq - ref_seq;
    return distance >= 1 && distance <= 8;
  endfunction

  // model of the divides in flight, updated from the observed ports
  int cycle;
  logic pending[NCtx];
  logic committed[NCtx];
  logic [SeqW-1:0] div_seq[NCtx];
  logic [31:0] expect_data[NCtx];
  logic [4:0] expect_rd[NCtx];
  int start_cycle[NCtx];
  int done_cycle[NCtx];
  int finish_order[$];
  int started;
  int finished;
  int killed;
  int cancelled;
  int late_commits;

  initial begin
    cycle = 0;
    started = 0;
    finished = 0;
    killed = 0;
    cancelled = 0;
    late_commits = 0;
    for (int c = 0; c < NCtx; c++) begin
      pending[c] = 1'b0;
      committed[c] = 1'b0;
      done_cycle[c] = -1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // the model updates in place, in the order the design resolves same-cycle events
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCtx; c++) begin
        logic commit_now;
        logic flush_now;
        if (div_busy[c] !== pending[c]) begin
          $fatal(1, "cycle %0d ctx %0d: div_busy %b, expected %b", cycle, c, div_busy[c],
                 pending[c]);
        end
        if (res_valid[c]) begin
          if (!pending[c] || !committed[c]) begin
            $fatal(1, "cycle %0d ctx %0d: result without a committed divide", cycle, c);
          end
          if (cycle - start_cycle[c] < DivLat) begin
            $fatal(1, "cycle %0d ctx %0d: result after %0d cycles", cycle, c,
                   cycle - start_cycle[c]);
          end
          if (res_data[c*32+:32] !== expect_data[c] || res_rd[c*5+:5] !== expect_rd[c]) begin
            $fatal(1, "cycle %0d ctx %0d: result %h rd %0d, expected %h rd %0d", cycle, c,
                   res_data[c*32+:32], res_rd[c*5+:5], expect_data[c], expect_rd[c]);
          end
          if (done_cycle[c] < 0) begin
            done_cycle[c] = cycle;
            finish_order.push_back(c);
          end
        end
        if (pending[c] && committed[c] && cycle - start_cycle[c] > LiveBound) begin
          $fatal(1, "cycle %0d ctx %0d: divide started at %0d never finished", cycle, c,
                 start_cycle[c]);
        end
        if (res_ack[c]) begin
          if (!res_valid[c]) $fatal(1, "cycle %0d ctx %0d: ack without result", cycle, c);
          pending[c] = 1'b0;
          finished++;
        end
        commit_now = pending[c] && cm_valid[c] && cm_seq[c*SeqW+:SeqW] == div_seq[c];
        if (commit_now && !committed[c]) begin
          committed[c] = 1'b1;
          if (done_cycle[c] >= 0 || cycle - start_cycle[c] >= DivLat) late_commits++;
        end
        flush_now = fl_kill_all[c] ||
            (fl_kill_young[c] && is_younger(div_seq[c], fl_seq[c*SeqW+:SeqW]));
        if (pending[c] && !committed[c] && flush_now) begin
          pending[c] = 1'b0;
          killed++;
        end

        // an exit cancels the divide whether or not its packet has committed
        if (pending[c] && cancel[c]) begin
          pending[c] = 1'b0;
          cancelled++;
        end
      end
      if (start_valid) begin
        logic start_killed;
        start_killed = fl_kill_all[start_ctx] ||
            (fl_kill_young[start_ctx] && is_younger(start_seq, fl_seq[start_ctx*SeqW+:SeqW]));
        if (!start_killed) begin
          if (pending[start_ctx]) $fatal(1, "testbench started a second divide");
          pending[start_ctx] = 1'b1;
          committed[start_ctx] = 1'b0;
          div_seq[start_ctx] = start_seq;
          expect_data[start_ctx] = div_model(start_op, start_a, start_b);
          expect_rd[start_ctx] = start_rd;
          start_cycle[start_ctx] = cycle;
          done_cycle[start_ctx] = -1;
          started++;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // driving, one small delay after the edge so the model above has settled
  logic [SeqW-1:0] next_seq[NCtx];

  task automatic idle_inputs();
    start_valid = 1'b0;
    start_ctx = '0;
    start_seq = '0;
    start_op = '0;
    start_a = '0;
    start_b = '0;
    start_rd = '0;
    start_primary = 1'b0;
    fl_kill_all = '0;
    fl_kill_young = '0;
    fl_seq = '0;
    cm_valid = '0;
    cm_seq = '0;
    cancel = '0;
    res_ack = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic drive_start(input logic [1:0] c, input logic [4:0] op, input logic [31:0] a,
                             input logic [31:0] b, input logic primary);
    start_valid = 1'b1;
    start_ctx = c;
    start_seq = next_seq[c];
    start_op = op;
    start_a = a;
    start_b = b;
    start_rd = 5'($urandom_range(1, 31));
    start_primary = primary;
    next_seq[c] = next_seq[c] + 1'b1;
  endtask

  task automatic drive_commit(input int c, input logic [SeqW-1:0] seq);
    cm_valid[c] = 1'b1;
    cm_seq[c*SeqW+:SeqW] = seq;
  endtask

  // ack every finished result one cycle after it shows
  task automatic drive_acks();
    for (int c = 0; c < NCtx; c++) begin
      if (res_valid[c]) res_ack[c] = 1'b1;
    end
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (div_busy != '0) begin
      step();
      drive_acks();
      for (int c = 0; c < NCtx; c++) begin
        if (pending[c] && !committed[c]) drive_commit(c, div_seq[c]);
      end
      guard++;
      if (guard > LiveBound) begin
        $fatal(1, "divider did not drain, busy %b valid %b committed %p", div_busy, res_valid,
               committed);
      end
    end
    step();
  endtask

  // one divide alone: exact latency when committed at once
  task automatic single_divide(input logic [4:0] op, input logic [31:0] a, input logic [31:0] b);
    int c;
    int began;
    c = $urandom_range(0, NCtx - 1);
    step();
    drive_start(2'(c), op, a, b, 1'($urandom_range(0, 1)));
    began = cycle;
    step();
    drive_commit(c, next_seq[c] - 1'b1);
    while (!res_valid[c]) step();
    if (cycle - began != DivLat) begin
      $fatal(1, "latency %0d, expected %0d", cycle - began, DivLat);
    end
    res_ack[c] = 1'b1;
    step();
  endtask

  localparam logic [31:0] Corners[12] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h8000_0001,
      32'h0000_0002,
      32'hFFFF_FFFE,
      32'h0001_0000,
      32'h0000_FFFF,
      32'h5555_5555,
      32'hAAAA_AAAA
  };

  function automatic logic [31:0] pick_operand();
    case ($urandom_range(
        0, 4
    ))
      0: return Corners[$urandom_range(0, 11)];
      1: return $urandom_range(0, 15);
      2: return $urandom() >> $urandom_range(0, 31);
      3: return -($urandom_range(1, 300));
      default: return $urandom();
    endcase
  endfunction

  // several divides racing, checked for order of completion
  task automatic order_test();
    int expected_order[$];
    finish_order.delete();

    // three secondaries finish in start order
    step();
    drive_start(1, `DKD_DIV_DIVU, 32'd1000, 32'd7, 1'b0);
    step();
    drive_start(2, `DKD_DIV_DIV, -32'd1000, 32'd7, 1'b0);
    drive_commit(1, next_seq[1] - 1'b1);
    step();
    drive_start(3, `DKD_DIV_REM, -32'd1000, 32'd7, 1'b0);
    drive_commit(2, next_seq[2] - 1'b1);
    step();
    drive_commit(3, next_seq[3] - 1'b1);
    wait_idle();
    expected_order = '{1, 2, 3};
    if (finish_order != expected_order) $fatal(1, "secondary order %p", finish_order);
    if (done_cycle[2] - done_cycle[1] != DivSteps || done_cycle[3] - done_cycle[2] != DivSteps) begin
      $fatal(1, "secondaries not back to back");
    end

    // a primary displaces secondary 1, which resumes ahead of secondary 2
    finish_order.delete();
    step();
    drive_start(1, `DKD_DIV_DIVU, 32'hDEAD_BEEF, 32'd3, 1'b0);
    begin
      int began;
      began = cycle;
      step();
      drive_commit(1, next_seq[1] - 1'b1);
      repeat (3) step();
      drive_start(0, `DKD_DIV_DIV, 32'h1234_5678, -32'd5, 1'b1);
      step();
      drive_start(2, `DKD_DIV_REMU, 32'hFFFF_0000, 32'd9, 1'b0);
      drive_commit(0, next_seq[0] - 1'b1);
      step();
      drive_commit(2, next_seq[2] - 1'b1);
      wait_idle();
      expected_order = '{0, 1, 2};
      if (finish_order != expected_order) $fatal(1, "displacement order %p", finish_order);

      // secondary 1 loses exactly the primary's sixteen steps
      if (done_cycle[1] - began != DivLat + DivSteps) begin
        $fatal(1, "displaced divide took %0d cycles", done_cycle[1] - began);
      end
    end

    // a primary divide demoted by a newer primary resumes ahead of an older waiting secondary
    finish_order.delete();
    begin
      int began;
      step();
      drive_start(0, `DKD_DIV_DIVU, 32'hFFFF_FFFF, 32'd5, 1'b1);
      began = cycle;
      step();
      drive_commit(0, next_seq[0] - 1'b1);
      drive_start(1, `DKD_DIV_DIV, -32'd77, 32'd5, 1'b0);
      step();
      drive_commit(1, next_seq[1] - 1'b1);
      while (cycle < began + DivSteps) step();
      drive_start(2, `DKD_DIV_REM, 32'd12345, -32'd100, 1'b1);
      step();
      drive_commit(2, next_seq[2] - 1'b1);
      while (cycle < began + DivSteps + 3) step();
      drive_start(3, `DKD_DIV_REMU, 32'd12345, 32'd100, 1'b1);
      step();
      drive_commit(3, next_seq[3] - 1'b1);
      wait_idle();
      expected_order = '{0, 3, 2, 1};
      if (finish_order != expected_order) $fatal(1, "demotion order %p", finish_order);
    end
  endtask

  // a primary dividing every period cycles; the secondary needs one divide time of free divider
  task automatic starve_test(input int period);
    int began;
    int busy_cycles;
    int next_primary;
    int primary_windows[$];
    step();
    drive_start(2, `DKD_DIV_DIV, 32'h7654_3210, 32'd13, 1'b0);
    began = cycle;
    next_primary = cycle + 3;
    step();
    drive_commit(2, next_seq[2] - 1'b1);
    while (done_cycle[2] < 0 || pending[2]) begin
      if (cycle >= next_primary && !pending[0]) begin
        drive_start(0, `DKD_DIV_DIVU, $urandom(), $urandom_range(1, 1000), 1'b1);
        primary_windows.push_back(cycle);
        next_primary = cycle + period;
      end else if (pending[0] && cycle == start_cycle[0] + 1) begin
        drive_commit(0, div_seq[0]);
      end
      drive_acks();
      step();
      if (cycle - began > LiveBound) $fatal(1, "secondary divide starved");
    end

    // count the cycles the primary held the divider while the secondary waited
    busy_cycles = 0;
    for (int t = began + 1; t < done_cycle[2]; t++) begin
      foreach (primary_windows[w]) begin
        if (t > primary_windows[w] && t <= primary_windows[w] + DivSteps) busy_cycles++;
      end
    end
    if (done_cycle[2] - began - busy_cycles > DivLat) begin
      $fatal(1, "secondary used %0d free cycles", done_cycle[2] - began - busy_cycles);
    end
    wait_idle();
  endtask

  // random traffic with kills, late commits and role changes
  task automatic random_test(input int cycles);
    int primary;
    int commit_at[NCtx];
    logic late[NCtx];
    primary = 0;
    for (int c = 0; c < NCtx; c++) commit_at[c] = -1;
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 199) == 0) primary = $urandom_range(0, NCtx - 1);

      // acks with random delay
      for (int c = 0; c < NCtx; c++) begin
        if (res_valid[c] && $urandom_range(0, 2) == 0) res_ack[c] = 1'b1;
      end

      // commits: the divide's own packet, older packets before it and younger ones after it
      for (int c = 0; c < NCtx; c++) begin
        if (pending[c] && !committed[c] && commit_at[c] >= 0 && cycle >= commit_at[c]) begin
          drive_commit(c, div_seq[c]);
          commit_at[c] = -1;
        end else if (pending[c] && !committed[c] && $urandom_range(0, 3) == 0) begin
          drive_commit(c, div_seq[c] - 4'($urandom_range(1, 3)));
        end else if (pending[c] && committed[c] && $urandom_range(0, 2) == 0) begin
          drive_commit(c, div_seq[c] + 4'($urandom_range(1, 15)));
        end
      end

      // flushes, which only touch uncommitted divides
      for (int c = 0; c < NCtx; c++) begin
        int kind;
        kind = $urandom_range(0, 99);
        if (kind < 2) begin
          fl_kill_all[c] = 1'b1;
        end else if (kind < 6) begin
          fl_kill_young[c] = 1'b1;
          fl_seq[c*SeqW+:SeqW] = pending[c] ? div_seq[c] + 4'($urandom_range(0, 15)) :
              4'($urandom());
        end
      end

      // exits, which cancel committed and uncommitted divides alike
      for (int c = 0; c < NCtx; c++) begin
        if (pending[c] && $urandom_range(0, 199) == 0) cancel[c] = 1'b1;
      end

      // a new divide on a free context
      if ($urandom_range(0, 5) == 0) begin
        int c;
        c = $urandom_range(0, NCtx - 1);
        if (!pending[c]) begin
          drive_start(2'(c), 5'($urandom_range(0, 3)), pick_operand(), pick_operand(),
                      c == primary);
          late[c] = $urandom_range(0, 9) == 0;
          commit_at[c] = cycle + (late[c] ? $urandom_range(20, 60) : $urandom_range(1, 4));
        end
      end
      step();
    end
    repeat (LiveBound) begin
      for (int c = 0; c < NCtx; c++) begin
        if (pending[c] && !committed[c]) drive_commit(c, div_seq[c]);
      end
      drive_acks();
      step();
    end
    if (div_busy != '0) $fatal(1, "divider busy after the random phase");
  endtask

  initial begin
    idle_inputs();
    for (int c = 0; c < NCtx; c++) next_seq[c] = 4'($urandom());
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // corner operands, every op
    for (int op = 0; op < 4; op++) begin
      foreach (Corners[i]) begin
        foreach (Corners[j]) begin
          single_divide(5'(op), Corners[i], Corners[j]);
        end
      end
    end
    repeat (200) single_divide(5'($urandom_range(0, 3)), pick_operand(), pick_operand());

    order_test();
    starve_test(25);
    starve_test(30);
    starve_test(DivLat);
    random_test(RandomCycles);

    // reset in the middle of traffic, then a divide in the first cycle after reset
    step();
    drive_start(1, `DKD_DIV_DIV, 32'd100, 32'd9, 1'b0);
    repeat (5) step();
    rst_n = 1'b0;
    for (int c = 0; c < NCtx; c++) pending[c] = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    single_divide(`DKD_DIV_REM, -32'd100, 32'd9);

    $display(
        "divides started %0d, finished %0d, killed %0d, cancelled %0d, committed after finish %0d",
        started, finished, killed, cancelled, late_commits);
    if (killed < 50 || cancelled < 20 || late_commits < 20)
      $fatal(1, "random phase missed kills, cancels or late commits");
    $display("TEST PASSED");
    $finish;
  end

endmodule
