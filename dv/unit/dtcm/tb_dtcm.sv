`include "dkd_defs.vh"

module tb_dtcm;

  localparam int Ctx = `DKD_NCTX;
  localparam int WordW = `DKD_DTCM_AW - 2;
  localparam int Banks = 4;
  localparam int HotIndex = 8;
  localparam int HotWords = HotIndex * Banks;
  localparam int WaitLimit = 400;
  localparam int DrainTurnLimit = 60;
  localparam int DmaStreamLimit = 12;
  localparam int WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic [`DKD_CTX_W-1:0] primary_ctx;
  logic primary_valid;
  logic ld_valid;
  logic ld_primary;
  logic [WordW-1:0] ld_addr;
  logic ld_gnt;
  logic [31:0] ld_rdata;
  logic rl_valid;
  logic rl_primary;
  logic [WordW-1:0] rl_addr;
  logic rl_gnt;
  logic [31:0] rl_rdata;
  logic [Ctx-1:0] wr_valid;
  logic [Ctx*WordW-1:0] wr_addr;
  logic [Ctx*32-1:0] wr_data;
  logic [Ctx*4-1:0] wr_strb;
  logic [Ctx-1:0] wr_done;
  logic dma_req;
  logic dma_gnt;
  logic dma_we;
  logic [WordW-1:0] dma_addr;
  logic [31:0] dma_wdata;
  logic [3:0] dma_wstrb;
  logic dma_rvalid;
  logic [31:0] dma_rdata;

  dkd_dtcm u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .primary_ctx    (primary_ctx),
      .primary_valid  (primary_valid),
      .ld_valid       (ld_valid),
      .ld_primary     (ld_primary),
      .ld_addr        (ld_addr),
      .ld_gnt         (ld_gnt),
      .ld_rdata       (ld_rdata),
      .rl_valid       (rl_valid),
      .rl_primary     (rl_primary),
      .rl_addr        (rl_addr),
      .rl_gnt         (rl_gnt),
      .rl_rdata       (rl_rdata),
      .wr_valid       (wr_valid),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_done        (wr_done),
      .dtcm_dma_req   (dma_req),
      .dtcm_dma_gnt   (dma_gnt),
      .dtcm_dma_we    (dma_we),
      .dtcm_dma_addr  (dma_addr),
      .dtcm_dma_wdata (dma_wdata),
      .dtcm_dma_wstrb (dma_wstrb),
      .dtcm_dma_rvalid(dma_rvalid),
      .dtcm_dma_rdata (dma_rdata)
  );

  // behavioural memory, written in the cycle a write is performed
  logic [31:0] model[logic [WordW-1:0]];

  // hot words in every bank, including the top of the range
  int unsigned index_table[HotIndex] = '{0, 1, 2, 3, 100, 4096, 8190, 8191};

  function automatic logic [WordW-1:0] hot_addr(int unsigned id);
    logic [WordW-1:0] a;
    a = {index_table[id/Banks][WordW-3:0], 2'(id % Banks)};
    return a;
  endfunction

  function automatic logic [WordW-1:0] hot_in_bank(int unsigned bank);
    return hot_addr(($urandom % HotIndex) * Banks + bank);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] base, logic [31:0] data, logic [3:0] strb);
    logic [31:0] r;
    for (int k = 0; k < 4; k++) r[k*8+:8] = strb[k] ? data[k*8+:8] : base[k*8+:8];
    return r;
  endfunction

  function automatic logic [3:0] random_strb(bit allow_full);
    int unsigned r = $urandom % 8;
    if (allow_full && r < 2) return 4'hF;
    case ($urandom % 4)
      0: return 4'b0001 << ($urandom % 4);
      1: return 4'b0011 << (2 * ($urandom % 2));
      2: return 4'b0111 << ($urandom % 2);
      default: begin
        logic [3:0] s;
        do s = 4'($urandom); while (s == 4'h0 || s == 4'hF);
        return s;
      end
    endcase
  endfunction

  function automatic logic [1:0] bank_of(logic [WordW-1:0] a);
    return a[1:0];
  endfunction

  // test control
  typedef enum int {
    ModeIdle,
    ModeRandom,
    ModeDirected
  } mode_t;
  mode_t mode = ModeIdle;
  int unsigned ld_primary_pct = 45;
  int unsigned ld_secondary_pct = 20;
  int unsigned new_req_pct = 30;
  bit gen_ld = 0;
  bit gen_rl = 0;
  bit [Ctx-1:0] gen_wr = '0;
  bit gen_dma = 0;
  bit gen_dma_partial = 1;

  // request state held until granted
  bit rl_active = 0;
  bit [Ctx-1:0] wr_active = '0;
  bit dma_active = 0;

  // expectations
  bit ld_expect = 0;
  logic [31:0] ld_expect_data;
  bit rl_expect = 0;
  logic [31:0] rl_expect_data;
  bit dma_expect = 0;
  logic [31:0] dma_expect_data;
  int unsigned wr_wait[Ctx];
  int unsigned wr_free[Ctx];
  int unsigned dma_wait;
  int unsigned rl_wait;
  int unsigned checks = 0;
  int unsigned sub_word_drains = 0;
  int unsigned dma_partials = 0;
  int unsigned secondary_load_losses = 0;
  int unsigned max_wait_limit = WaitLimit;
  int unsigned cycle = 0;
  bit check_dma_turn = 0;
  int unsigned dma_blocked = 0;
  int unsigned dma_over_loads = 0;

  function automatic logic [31:0] model_read(logic [WordW-1:0] a);
    if (!model.exists(a)) $fatal(1, "model read of an uninitialised word %h", a);
    return model[a];
  endfunction

  // monitor and model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
    if (rst_n) begin
      // read data one cycle after the grant
      if (ld_expect) begin
        if (ld_rdata !== ld_expect_data)
          $fatal(1, "load data %h, expected %h", ld_rdata, ld_expect_data);
        checks++;
      end
      if (rl_expect) begin
        if (rl_rdata !== rl_expect_data)
          $fatal(1, "retry data %h, expected %h", rl_rdata, rl_expect_data);
        checks++;
      end
      if (dma_rvalid !== dma_expect)
        $fatal(1, "dma rvalid %b, expected %b", dma_rvalid, dma_expect);
      if (dma_expect) begin
        if (dma_rdata !== dma_expect_data)
          $fatal(1, "dma data %h, expected %h", dma_rdata, dma_expect_data);
        checks++;
      end

      // reads sample the model before this cycle's writes
      ld_expect = ld_valid && ld_gnt;
      if (ld_expect) ld_expect_data = model_read(ld_addr);
      rl_expect = rl_valid && rl_gnt;
      if (rl_expect) rl_expect_data = model_read(rl_addr);
      dma_expect = dma_req && dma_gnt && !dma_we;
      if (dma_expect) dma_expect_data = model_read(dma_addr);

      // the primary load always gets its bank
      if (ld_valid && ld_primary && !ld_gnt) $fatal(1, "primary load lost its bank");
      if (ld_valid && !ld_primary && !ld_gnt) secondary_load_losses++;

      // the primary drain waits only for the primary load
      for (int c = 0; c < Ctx; c++) begin
        if (wr_done[c] && !wr_valid[c]) $fatal(1, "drain %0d done without a request", c);
        if (wr_valid[c] && primary_valid && primary_ctx == 2'(c)) begin
          bit blocked;
          int unsigned need;
          blocked = (ld_valid && ld_primary && bank_of(ld_addr) == bank_of(wr_addr[c*WordW+:WordW]))
              || (rl_valid && rl_primary && bank_of(rl_addr) == bank_of(wr_addr[c*WordW+:WordW]));
          need = (wr_strb[c*4+:4] == 4'hF) ? 1 : 2;
          if (!blocked) wr_free[c]++;
          if (wr_done[c] && wr_free[c] != need)
            $fatal(1, "primary drain done after %0d free cycles, expected %0d", wr_free[c], need);
          if (!wr_done[c] && !blocked && wr_free[c] >= need)
            $fatal(1, "primary drain delayed by a lower-priority access");
        end
      end

      // writes
      for (int c = 0; c < Ctx; c++) begin
        if (wr_valid[c]) begin
          wr_wait[c]++;
          if (check_dma_turn && wr_wait[c] > DrainTurnLimit)
            $fatal(1, "drain %0d waited %0d cycles behind secondary loads and dma", c, wr_wait[c]);
          if (wr_wait[c] > max_wait_limit)
            $fatal(1, "drain %0d starved for %0d cycles", c, wr_wait[c]);
        end
        if (wr_valid[c] && wr_done[c]) begin
          logic [WordW-1:0] a;
          a = wr_addr[c*WordW+:WordW];
          model[a] = merge(model_read(a), wr_data[c*32+:32], wr_strb[c*4+:4]);
          if (wr_strb[c*4+:4] != 4'hF) sub_word_drains++;
          wr_active[c] = 1'b0;
          wr_wait[c]   = 0;
          wr_free[c]   = 0;
        end
      end
      if (dma_req) begin
        dma_wait++;
        if (dma_wait > max_wait_limit) $fatal(1, "dma starved for %0d cycles", dma_wait);
      end
      // a full-word dma access waits at most one cycle behind the secondaries,
      // and one more behind a restarted read-modify-write of its word
      if (check_dma_turn && dma_req && !dma_gnt) begin
        dma_blocked++;
        if (dma_blocked > 2) $fatal(1, "dma blocked by secondaries for %0d cycles", dma_blocked);
      end else begin
        dma_blocked = 0;
      end
      if (dma_req && dma_gnt && ((ld_valid && !ld_primary && bank_of(
              ld_addr
          ) == bank_of(
              dma_addr
          )) || (rl_valid && !rl_primary && bank_of(
              rl_addr
          ) == bank_of(
              dma_addr
          ))))
        dma_over_loads++;
      if (dma_req && dma_gnt) begin
        if (dma_we) begin
          model[dma_addr] = dma_wstrb == 4'hF ? dma_wdata :
              merge(model_read(dma_addr), dma_wdata, dma_wstrb);
          if (dma_wstrb != 4'hF) dma_partials++;
        end
        dma_active = 1'b0;
        dma_wait   = 0;
      end
      if (rl_valid) begin
        rl_wait++;
        if (rl_wait > max_wait_limit) $fatal(1, "retry load starved");
      end
      if (rl_valid && rl_gnt) begin
        rl_active = 1'b0;
        rl_wait   = 0;
      end
    end else begin
      // nothing is granted or written in reset
      if (ld_gnt || rl_gnt || wr_done != '0 || dma_gnt) $fatal(1, "access granted during reset");
      ld_expect  = 0;
      rl_expect  = 0;
      dma_expect = 0;
    end
  end

  // random stimulus, applied away from the clock edge
  always @(negedge clk) begin
    if (mode == ModeRandom) begin
      int unsigned r;
      r = $urandom % 100;
      ld_valid <= 1'b0;
      if (gen_ld && r < ld_primary_pct + ld_secondary_pct) begin
        ld_valid   <= 1'b1;
        ld_primary <= (r < ld_primary_pct);
        ld_addr    <= hot_addr($urandom % HotWords);
      end
      if (!rl_active && gen_rl && ($urandom % 100) < new_req_pct) begin
        rl_active = 1'b1;
        rl_addr <= hot_addr($urandom % HotWords);
        rl_primary <= ($urandom % 10) == 0;
        rl_wait = 0;
      end
      rl_valid <= rl_active;
      for (int c = 0; c < Ctx; c++) begin
        if (!wr_active[c] && gen_wr[c] && ($urandom % 100) < new_req_pct) begin
          wr_active[c] = 1'b1;
          wr_addr[c*WordW+:WordW] <= hot_addr($urandom % HotWords);
          wr_data[c*32+:32] <= $urandom;
          wr_strb[c*4+:4] <= random_strb(1);
          wr_wait[c] = 0;
          wr_free[c] = 0;
        end
      end
      wr_valid <= wr_active;
      if (!dma_active && gen_dma && ($urandom % 100) < new_req_pct) begin
        dma_active = 1'b1;
        dma_we <= 1'($urandom % 2);
        dma_addr <= hot_addr($urandom % HotWords);
        dma_wdata <= $urandom;
        dma_wstrb <= gen_dma_partial ? random_strb(1) : 4'hF;
        dma_wait = 0;
      end
      dma_req <= dma_active;
    end else if (mode == ModeIdle) begin
      ld_valid <= 1'b0;
      rl_valid <= rl_active;
      wr_valid <= wr_active;
      dma_req  <= dma_active;
    end
  end

  task automatic wait_quiet();
    int unsigned n = 0;
    mode = ModeIdle;
    while (rl_active || wr_active != '0 || dma_active) begin
      @(posedge clk);
      n++;
      if (n > 10000) $fatal(1, "requests did not complete");
    end
    @(negedge clk);
    @(negedge clk);
  endtask

  // single dma access issued from a directed sequence
  task automatic dma_access(bit we, logic [WordW-1:0] a, logic [31:0] data, logic [3:0] strb);
    @(negedge clk);
    dma_active = 1'b1;
    dma_we <= we;
    dma_addr <= a;
    dma_wdata <= data;
    dma_wstrb <= strb;
    dma_req <= 1'b1;
    do @(negedge clk); while (dma_active);
    dma_req <= 1'b0;
  endtask

  task automatic sweep_check();
    for (int id = 0; id < HotWords; id++) dma_access(0, hot_addr(id), 32'd0, 4'd0);
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic random_phase(int unsigned cycles, logic [1:0] pctx, bit pvalid);
    wait_quiet();
    primary_ctx = pctx;
    primary_valid = pvalid;
    mode = ModeRandom;
    repeat (cycles) @(posedge clk);
    wait_quiet();
    sweep_check();
  endtask

  // four writers update disjoint bytes of one word at once
  task automatic lost_update_round(logic [WordW-1:0] a, bit primary_loads);
    logic [31:0] data[4];
    int unsigned span = 0;
    for (int k = 0; k < 4; k++) data[k] = $urandom;
    @(negedge clk);
    mode = ModeDirected;
    for (int c = 0; c < 3; c++) begin
      wr_active[c] = 1'b1;
      wr_addr[c*WordW+:WordW] <= a;
      wr_data[c*32+:32] <= data[c];
      wr_strb[c*4+:4] <= 4'b0001 << c;
      wr_wait[c] = 0;
      wr_free[c] = 0;
    end
    wr_valid <= 4'b0111;
    dma_active = 1'b1;
    dma_we <= 1'b1;
    dma_addr <= a;
    dma_wdata <= data[3];
    dma_wstrb <= 4'b1000;
    dma_req <= 1'b1;
    while (wr_active != '0 || dma_active) begin
      @(negedge clk);
      wr_valid <= wr_active;
      dma_req <= dma_active;
      ld_valid <= primary_loads && ($urandom % 2 == 1);
      ld_primary <= 1'b1;
      ld_addr <= a;
      span++;
      if (span > 100) $fatal(1, "lost-update round did not finish");
    end
    ld_valid <= 1'b0;
    mode = ModeIdle;
    dma_access(0, a, 32'd0, 4'd0);
  endtask

  // a read-modify-write under a primary that loads its bank every other cycle
  task automatic starvation_round(bit use_dma, bit same_word, int unsigned bound);
    logic [WordW-1:0] load_addr;
    logic [WordW-1:0] write_addr;
    int unsigned span = 0;
    load_addr  = hot_addr(0);
    write_addr = same_word ? load_addr : hot_addr(Banks);
    @(negedge clk);
    mode = ModeDirected;
    if (use_dma) begin
      dma_active = 1'b1;
      dma_we <= 1'b1;
      dma_addr <= write_addr;
      dma_wdata <= $urandom;
      dma_wstrb <= random_strb(0);
      dma_req <= 1'b1;
    end else begin
      wr_active[1] = 1'b1;
      wr_addr[WordW+:WordW] <= write_addr;
      wr_data[32+:32] <= $urandom;
      wr_strb[4+:4] <= random_strb(0);
      wr_valid <= 4'b0010;
      wr_wait[1] = 0;
    end
    while (wr_active[1] || dma_active) begin
      ld_valid <= 1'(cycle % 2 == 0);
      ld_primary <= 1'b1;
      ld_addr <= load_addr;
      @(negedge clk);
      wr_valid <= wr_active;
      dma_req  <= dma_active;
      span++;
      if (span > bound)
        $fatal(1, "read-modify-write starved under primary loads (%0d cycles)", span);
    end
    ld_valid <= 1'b0;
    mode = ModeIdle;
  endtask

  // dma against a stream of secondary drains, and of secondary loads and
  // retries, to its bank. drains must still get through the load stream
  task automatic dma_turn_round(bit with_loads);
    @(negedge clk);
    mode = ModeDirected;
    check_dma_turn = 1;
    for (int n = 0; n < (with_loads ? 200 : 40); n++) begin
      ld_valid <= with_loads;
      ld_primary <= 1'b0;
      ld_addr <= hot_in_bank(2);
      if (with_loads && !rl_active) begin
        rl_active = 1'b1;
        rl_addr <= hot_in_bank(2);
        rl_primary <= 1'b0;
        rl_wait = 0;
      end
      rl_valid <= rl_active;
      for (int c = 1; c < Ctx; c++) begin
        if (!wr_active[c]) begin
          wr_active[c] = 1'b1;
          wr_addr[c*WordW+:WordW] <= hot_in_bank(2);
          wr_data[c*32+:32] <= $urandom;
          wr_strb[c*4+:4] <= random_strb(0);
          wr_wait[c] = 0;
        end
      end
      wr_valid <= wr_active;
      if (!dma_active) begin
        dma_active = 1'b1;
        dma_we <= 1'($urandom % 2);
        dma_addr <= hot_in_bank(2);
        dma_wdata <= $urandom;
        dma_wstrb <= 4'hF;
        dma_req <= 1'b1;
      end
      @(negedge clk);
      dma_req <= dma_active;
    end
    ld_valid <= 1'b0;
    check_dma_turn = 0;
    mode = ModeIdle;
  endtask

  // dma writes one word in every cycle it can while a secondary drains a
  // partial store to that word
  task automatic dma_stream_round(bit primary_loads);
    logic [WordW-1:0] a;
    int unsigned span = 0;
    a = hot_in_bank($urandom % Banks);
    @(negedge clk);
    mode = ModeDirected;
    wr_active[2] = 1'b1;
    wr_addr[2*WordW+:WordW] <= a;
    wr_data[2*32+:32] <= $urandom;
    wr_strb[2*4+:4] <= random_strb(0);
    wr_valid <= 4'b0100;
    wr_wait[2] = 0;
    while (wr_active[2]) begin
      if (!dma_active) begin
        dma_active = 1'b1;
        dma_we <= 1'b1;
        dma_addr <= a;
        dma_wdata <= $urandom;
        dma_wstrb <= 4'hF;
      end
      dma_req <= 1'b1;
      ld_valid <= primary_loads && (cycle % 3 == 0);
      ld_primary <= 1'b1;
      ld_addr <= a;
      @(negedge clk);
      wr_valid <= wr_active;
      span++;
      if (span > DmaStreamLimit)
        $fatal(1, "drain under a dma stream to its word not done after %0d cycles", span);
    end
    ld_valid <= 1'b0;
    dma_req  <= dma_active;
    mode = ModeIdle;
  endtask

  // reset in mid-traffic with the requests still asserted, then an access
  // in the first cycle after reset
  task automatic reset_phase(int unsigned cycles);
    wait_quiet();
    mode = ModeRandom;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    mode  = ModeDirected;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rl_active  = 1'b0;
    wr_active  = '0;
    dma_active = 1'b1;
    for (int c = 0; c < Ctx; c++) begin
      wr_wait[c] = 0;
      wr_free[c] = 0;
    end
    dma_wait = 0;
    rl_wait = 0;
    rst_n = 1'b1;
    rl_valid <= 1'b0;
    wr_valid <= '0;
    ld_valid <= 1'b1;
    ld_primary <= 1'b1;
    ld_addr <= hot_addr(0);
    dma_req <= 1'b1;
    dma_we <= 1'b0;
    dma_addr <= hot_addr(1);
    @(negedge clk);
    ld_valid <= 1'b0;
    dma_req  <= 1'b0;
    if (dma_active) $fatal(1, "dma read not served in the first cycle after reset");
    mode = ModeIdle;
    sweep_check();
  endtask

  initial begin
    primary_ctx = 0;
    primary_valid = 1'b1;
    ld_valid = 1'b0;
    ld_primary = 1'b0;
    ld_addr = '0;
    rl_valid = 1'b0;
    rl_primary = 1'b0;
    rl_addr = '0;
    wr_valid = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_strb = '0;
    dma_req = 1'b0;
    dma_we = 1'b0;
    dma_addr = '0;
    dma_wdata = '0;
    dma_wstrb = '0;
    for (int c = 0; c < Ctx; c++) begin
      wr_wait[c] = 0;
      wr_free[c] = 0;
    end
    dma_wait = 0;
    rl_wait  = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // known contents for every hot word
    for (int id = 0; id < HotWords; id++) dma_access(1, hot_addr(id), $urandom, 4'hF);
    sweep_check();

    // every requester at once
    gen_ld  = 1;
    gen_rl  = 1;
    gen_wr  = '1;
    gen_dma = 1;
    random_phase(20000, 2'd0, 1'b1);
    random_phase(20000, 2'd2, 1'b1);
    random_phase(10000, 2'd1, 1'b0);

    // writers only, heavy contention
    gen_ld = 0;
    gen_rl = 0;
    new_req_pct = 80;
    random_phase(20000, 2'd3, 1'b1);

    // primary loads every cycle on top of the writers
    gen_ld = 1;
    ld_primary_pct = 100;
    ld_secondary_pct = 0;
    random_phase(10000, 2'd0, 1'b1);

    // reset under traffic
    new_req_pct = 30;
    ld_primary_pct = 45;
    ld_secondary_pct = 20;
    gen_rl = 1;
    for (int n = 0; n < 20; n++) reset_phase(50 + $urandom % 200);

    // lost updates under read-modify-write
    for (int n = 0; n < 200; n++) lost_update_round(hot_addr($urandom % HotWords), n % 2 == 1);

    // starvation of a read-modify-write, drain and dma
    for (int n = 0; n < 50; n++) begin
      starvation_round(0, n % 2 == 1, 6);
      starvation_round(1, n % 2 == 1, 6);
    end

    // dma turn over secondary drains, then over secondary loads as well
    dma_turn_round(0);
    wait_quiet();
    for (int n = 0; n < 10; n++) begin
      dma_turn_round(1);
      wait_quiet();
    end
    sweep_check();

    // a dma stream to the word of a secondary read-modify-write
    for (int n = 0; n < 40; n++) begin
      dma_stream_round(n % 2 == 1);
      wait_quiet();
    end
    sweep_check();

    if (sub_word_drains == 0 || dma_partials == 0 || secondary_load_losses == 0 || dma_over_loads == 0)
      $fatal(1, "traffic did not reach the read-modify-write and conflict cases");
    $display("checks %0d, sub-word drains %0d, partial dma writes %0d, secondary load losses %0d",
             checks, sub_word_drains, dma_partials, secondary_load_losses);
    $display("dma grants over secondary loads %0d", dma_over_loads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
