`include "dkd_defs.vh"

module tb_dtcm;

  localparam int Ctx = `DKD_NCTX;
  localparam int WordW = `DKD_DTCM_AW - 2;
  localparam int Banks = 4;
  localparam int HotIndex = 8;
  localparam int HotWords = HotIndex * Banks;
  localparam int WaitLimit = 400;
  localparam int DrainTurnLimit = 60;
  localparam int SkidRoundCycles = 400;
  localparam int SkidDrainers = Ctx - 1;

  // Drain wait in the skid round. The primary leaves the bank alone, and dma,
  // a secondary load and every secondary drain want it in every cycle. Dma and
  // the secondaries alternate, and so do drains and loads among the
  // secondaries, so every fourth cycle goes to a drain. Drains share those
  // cycles round-robin over SkidDrainers contexts. A partial drain needs two of
  // them, a read and then a write, and the pointer passes every other drainer
  // in between. No read-modify-write restarts, because each drainer writes a
  // word of its own and dma uses other words. A drain therefore writes within
  // 2 * SkidDrainers drain cycles, or 4 * 2 * SkidDrainers cycles counted from
  // its first cycle to its wr_done as wr_wait counts them.
  localparam int SkidDrainLimit = 4 * 2 * SkidDrainers;
  localparam int DmaStreamLimit = 12;
  localparam int DmaLossLimit = 3;
  localparam int DmaOutstanding = 3;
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
  logic [31:0] ld_rdata_fixed;
  logic ld_ecc_corr;
  logic ld_ecc_uncorr;
  logic rl_valid;
  logic rl_primary;
  logic [WordW-1:0] rl_addr;
  logic rl_gnt;
  logic [31:0] rl_rdata;
  logic [31:0] rl_rdata_fixed;
  logic rl_ecc_corr;
  logic rl_ecc_uncorr;
  logic [Ctx-1:0] wr_valid;
  logic [Ctx*WordW-1:0] wr_addr;
  logic [Ctx*32-1:0] wr_data;
  logic [Ctx*4-1:0] wr_strb;
  logic [Ctx*7-1:0] wr_check;
  logic [Ctx-1:0] wr_done;
  logic [Ctx-1:0] wr_drop;
  logic dma_req;
  logic dma_gnt;
  logic dma_we;
  logic [WordW-1:0] dma_addr;
  logic [31:0] dma_wdata;
  logic [3:0] dma_wstrb;
  logic dma_rvalid;
  logic [31:0] dma_rdata;
  logic dma_rerr;
  logic dma_wdone;
  logic dma_werr;
  logic ecc_en = 1'b1;
  logic inject_arm = 1'b0;
  logic inject_double = 1'b0;
  logic inject_done;
  logic walk_start = 1'b0;
  logic walk_busy;
  logic [2:0] ecc_corr_count;
  logic ecc_uncorr;
  logic [WordW-1:0] ecc_addr;
  logic dma_bank_write;
  logic [WordW-3:0] dma_bank_index;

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
      .ld_rdata_fixed (ld_rdata_fixed),
      .ld_ecc_corr    (ld_ecc_corr),
      .ld_ecc_uncorr  (ld_ecc_uncorr),
      .rl_valid       (rl_valid),
      .rl_primary     (rl_primary),
      .rl_addr        (rl_addr),
      .rl_gnt         (rl_gnt),
      .rl_rdata       (rl_rdata),
      .rl_rdata_fixed (rl_rdata_fixed),
      .rl_ecc_corr    (rl_ecc_corr),
      .rl_ecc_uncorr  (rl_ecc_uncorr),
      .wr_valid       (wr_valid),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_check       (wr_check),
      .wr_done        (wr_done),
      .wr_drop        (wr_drop),
      .dtcm_dma_req   (dma_req),
      .dtcm_dma_gnt   (dma_gnt),
      .dtcm_dma_we    (dma_we),
      .dtcm_dma_addr  (dma_addr),
      .dtcm_dma_wdata (dma_wdata),
      .dtcm_dma_wstrb (dma_wstrb),
      .dtcm_dma_rvalid(dma_rvalid),
      .dtcm_dma_rdata (dma_rdata),
      .dtcm_dma_rerr  (dma_rerr),
      .dtcm_dma_wdone (dma_wdone),
      .dtcm_dma_werr  (dma_werr),
      .dma_bank_write (dma_bank_write),
      .dma_bank_index (dma_bank_index),
      .ecc_en         (ecc_en),
      .inject_arm     (inject_arm),
      .inject_double  (inject_double),
      .inject_done    (inject_done),
      .walk_start     (walk_start),
      .walk_busy      (walk_busy),
      .ecc_corr_count (ecc_corr_count),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_addr       (ecc_addr)
  );

  // behavioural memory of codewords, planted errors included, written in the
  // cycle a write is performed
  logic [38:0] model[logic [WordW-1:0]];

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

  // backdoor: bank w[1:0], tile w[14:13], row w[12:2]. Returns the word after
  // an optional write
  function automatic logic [38:0] ram_backdoor(logic [WordW-1:0] a, bit write, logic [38:0] code);
    logic [10:0] row = a[12:2];
    case ({a[1:0], a[14:13]})
      4'd0: begin
        if (write) u_dut.g_bank[0].g_tile[0].u_ram.mem[row] = code;
        return u_dut.g_bank[0].g_tile[0].u_ram.mem[row];
      end
      4'd1: begin
        if (write) u_dut.g_bank[0].g_tile[1].u_ram.mem[row] = code;
        return u_dut.g_bank[0].g_tile[1].u_ram.mem[row];
      end
      4'd2: begin
        if (write) u_dut.g_bank[0].g_tile[2].u_ram.mem[row] = code;
        return u_dut.g_bank[0].g_tile[2].u_ram.mem[row];
      end
      4'd3: begin
        if (write) u_dut.g_bank[0].g_tile[3].u_ram.mem[row] = code;
        return u_dut.g_bank[0].g_tile[3].u_ram.mem[row];
      end
      4'd4: begin
        if (write) u_dut.g_bank[1].g_tile[0].u_ram.mem[row] = code;
        return u_dut.g_bank[1].g_tile[0].u_ram.mem[row];
      end
      4'd5: begin
        if (write) u_dut.g_bank[1].g_tile[1].u_ram.mem[row] = code;
        return u_dut.g_bank[1].g_tile[1].u_ram.mem[row];
      end
      4'd6: begin
        if (write) u_dut.g_bank[1].g_tile[2].u_ram.mem[row] = code;
        return u_dut.g_bank[1].g_tile[2].u_ram.mem[row];
      end
      4'd7: begin
        if (write) u_dut.g_bank[1].g_tile[3].u_ram.mem[row] = code;
        return u_dut.g_bank[1].g_tile[3].u_ram.mem[row];
      end
      4'd8: begin
        if (write) u_dut.g_bank[2].g_tile[0].u_ram.mem[row] = code;
        return u_dut.g_bank[2].g_tile[0].u_ram.mem[row];
      end
      4'd9: begin
        if (write) u_dut.g_bank[2].g_tile[1].u_ram.mem[row] = code;
        return u_dut.g_bank[2].g_tile[1].u_ram.mem[row];
      end
      4'd10: begin
        if (write) u_dut.g_bank[2].g_tile[2].u_ram.mem[row] = code;
        return u_dut.g_bank[2].g_tile[2].u_ram.mem[row];
      end
      4'd11: begin
        if (write) u_dut.g_bank[2].g_tile[3].u_ram.mem[row] = code;
        return u_dut.g_bank[2].g_tile[3].u_ram.mem[row];
      end
      4'd12: begin
        if (write) u_dut.g_bank[3].g_tile[0].u_ram.mem[row] = code;
        return u_dut.g_bank[3].g_tile[0].u_ram.mem[row];
      end
      4'd13: begin
        if (write) u_dut.g_bank[3].g_tile[1].u_ram.mem[row] = code;
        return u_dut.g_bank[3].g_tile[1].u_ram.mem[row];
      end
      4'd14: begin
        if (write) u_dut.g_bank[3].g_tile[2].u_ram.mem[row] = code;
        return u_dut.g_bank[3].g_tile[2].u_ram.mem[row];
      end
      default: begin
        if (write) u_dut.g_bank[3].g_tile[3].u_ram.mem[row] = code;
        return u_dut.g_bank[3].g_tile[3].u_ram.mem[row];
      end
    endcase
  endfunction

  function automatic logic [38:0] ram_code(logic [WordW-1:0] a);
    return ram_backdoor(a, 1'b0, '0);
  endfunction

  // hsiao (39,32): data bit i has the i-th smallest 7-bit column of weight 3
  function automatic logic [6:0] column(int unsigned i);
    int unsigned n = 0;
    for (int v = 0; v < 128; v++) begin
      if ($countones(v) == 3) begin
        if (n == i) return 7'(v);
        n++;
      end
    end
    return 7'd0;
  endfunction

  logic [6:0] columns[32];
  initial for (int i = 0; i < 32; i++) columns[i] = column(i);

  function automatic logic [6:0] check_of(logic [31:0] data);
    logic [6:0] r = '0;
    for (int i = 0; i < 32; i++) if (data[i]) r ^= columns[i];
    return r;
  endfunction

  always_comb
    for (int c = 0; c < Ctx; c++) wr_check[c*7+:7] = check_of(wr_data[c*32+:32]);

  function automatic logic [38:0] encode(logic [31:0] data);
    return {check_of(data), data};
  endfunction

  // 0: no error, 1: correctable, 2: uncorrectable
  function automatic int error_kind(logic [38:0] code);
    logic [6:0] syndrome = code[38:32] ^ check_of(code[31:0]);
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int i = 0; i < 32; i++) if (syndrome == columns[i]) return 1;
    return 2;
  endfunction

  function automatic logic [31:0] corrected(logic [38:0] code);
    logic [6:0] syndrome = code[38:32] ^ check_of(code[31:0]);
    logic [31:0] data = code[31:0];
    for (int i = 0; i < 32; i++) if (syndrome == columns[i]) data[i] = ~data[i];
    return data;
  endfunction

  // data as a reader gets it with the current checking enable
  function automatic logic [31:0] read_value(logic [38:0] code);
    return ecc_en ? corrected(code) : code[31:0];
  endfunction

  function automatic bit seen_corr(logic [38:0] code);
    return ecc_en && error_kind(code) == 1;
  endfunction

  function automatic bit seen_uncorr(logic [38:0] code);
    return ecc_en && error_kind(code) == 2;
  endfunction

  // dma accesses accepted and not yet answered, oldest first
  typedef struct {
    bit we;
    logic [WordW-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned accepted;
    bit free_bank;
    bit inject;
    bit inject_double;
  } dma_access_t;
  dma_access_t dma_queue[$];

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
  logic [38:0] ld_expect_code;
  bit rl_expect = 0;
  logic [38:0] rl_expect_code;
  int unsigned wr_read_cycle[Ctx];
  bit drop_expect[Ctx];
  int unsigned wr_wait[Ctx];
  int unsigned wr_free[Ctx];
  int unsigned dma_wait;
  int unsigned dma_port_wait;
  int unsigned rl_wait;
  int unsigned checks = 0;
  int unsigned sub_word_drains = 0;
  int unsigned dma_partials = 0;
  int unsigned secondary_load_losses = 0;
  int unsigned max_wait_limit = WaitLimit;
  int unsigned cycle = 0;
  bit check_dma_turn = 0;
  bit check_skid_turn = 0;
  int unsigned skid_drain_worst = 0;
  int unsigned dma_blocked = 0;
  int unsigned dma_blocked_worst = 0;
  int unsigned dma_over_loads = 0;
  bit check_dma_stream = 0;
  bit rst_n_last = 0;
  int unsigned reset_edges = 0;
  bit bank_write_last = 0;
  logic [WordW-3:0] bank_index_last;
  int unsigned dma_reads = 0;
  int unsigned dma_writes = 0;
  int unsigned skid_full_cycles = 0;
  int unsigned dma_most_outstanding = 0;

  function automatic logic [38:0] model_read(logic [WordW-1:0] a);
    if (!model.exists(a)) $fatal(1, "model read of an uninitialised word %h", a);
    return model[a];
  endfunction

  // writes of the last cycle, compared with the rams once they have landed
  logic [WordW-1:0] landed[$];
  logic [38:0] pre_image[logic [WordW-1:0]];
  logic [WordW-1:0] landing[$];

  // injection
  bit inject_pending = 0;
  int unsigned inject_expect_done = '1;
  int unsigned injections_drain = 0;
  int unsigned injections_dma = 0;
  int unsigned injections_double = 0;

  // bank reads of earlier cycles for the report, [0] the newest
  typedef struct {
    int unsigned corr;
    bit uncorr;
    logic [WordW-1:0] uncorr_addr[$];
    logic [WordW-1:0] any_addr[$];
  } report_t;
  report_t reports[$];

  // error cases reached
  int unsigned ld_corr_seen = 0;
  int unsigned ld_uncorr_seen = 0;
  int unsigned rl_corr_seen = 0;
  int unsigned rl_uncorr_seen = 0;
  int unsigned drain_corr_merges = 0;
  int unsigned drain_drops = 0;
  int unsigned dma_rd_corr = 0;
  int unsigned dma_rd_err = 0;
  int unsigned dma_wr_corr = 0;
  int unsigned dma_wr_err = 0;
  int unsigned scrub_writes = 0;
  int unsigned scrub_cancels = 0;
  int unsigned scrub_refused = 0;
  int unsigned scrub_age = 0;
  int unsigned scrub_wait_worst = 0;
  int unsigned report_multi = 0;
  int unsigned walks_done = 0;
  int unsigned walk_waiters = 0;
  int unsigned unwritten_uncorr = 0;
  int unsigned walked_words = 0;
  int unsigned dma_partial_timed = 0;

  // walk rows written so far
  int unsigned walk_rows = 0;
  bit walk_last = 0;
  bit walk_cut = 0;

  task automatic walk_apply(int unsigned rows);
    foreach (model[a]) if (a[12:2] < rows) model[a] = '0;
  endtask

  // the answer of the oldest dma access. A read is compared with the model
  // before this cycle's writes, which is the word the bank held when the
  // read was performed one cycle earlier
  task automatic dma_answer();
    dma_access_t head;
    int unsigned latency;
    int unsigned need;
    string kind;
    if (dma_rvalid && dma_wdone) $fatal(1, "dma rvalid and wdone in the same cycle");
    if (dma_rerr && !dma_rvalid) $fatal(1, "dma rerr without rvalid");
    if (dma_werr && !dma_wdone) $fatal(1, "dma werr without wdone");
    if (bank_write_last && !dma_wdone) $fatal(1, "dma write in its bank without a wdone");
    if (!dma_rvalid && !dma_wdone) return;
    if (dma_queue.size() == 0) $fatal(1, "dma answer without an outstanding access");
    head = dma_queue.pop_front();
    kind = head.we ? "write" : "read";
    if (head.we != dma_wdone)
      $fatal(1, "dma answer %b%b for the oldest access, a %s of %h (rvalid, wdone)", dma_rvalid,
             dma_wdone, kind, head.addr);
    latency = cycle - head.accepted;
    need = (head.we && head.strb != 4'hF) ? 4 : 2;
    if (latency < need)
      $fatal(1, "dma %s of %h answered %0d cycles after acceptance, at least %0d expected", kind,
             head.addr, latency, need);
    if (head.free_bank && latency != need)
      $fatal(1, "dma access of %h to a free bank answered after %0d cycles, expected %0d",
             head.addr, latency, need);
    if (head.free_bank && head.we && head.strb != 4'hF) dma_partial_timed++;
    if (head.we) begin
      bit drop;
      // a drop completes without the bank in the cycle before the answer,
      // so it is judged on the word as it was before that cycle's writes
      drop = 0;
      if (head.strb != 4'hF)
        drop = seen_uncorr(pre_image.exists(head.addr) ? pre_image[head.addr] : model_read(head.addr));
      if (dma_werr !== drop)
        $fatal(1, "dma werr %b for the write of %h over %h, expected %b", dma_werr, head.addr,
               model_read(head.addr), drop);
      if (drop) begin
        if (bank_write_last) $fatal(1, "dma write of %h in its bank after an uncorrectable read",
                                    head.addr);
        dma_wr_err++;
      end else begin
        if (!bank_write_last || bank_index_last != head.addr[WordW-1:2])
          $fatal(1, "dma wdone of %h without its write in the bank one cycle earlier", head.addr);
        if (head.strb != 4'hF) if (seen_corr(model_read(head.addr))) dma_wr_corr++;
        if (head.strb == 4'hF) model[head.addr] = encode(head.data);
        else model[head.addr] = encode(merge(read_value(model_read(head.addr)), head.data, head.strb));
        if (head.inject) model[head.addr] ^= {37'd0, head.inject_double, 1'b1};
        if (ram_code(head.addr) !== model[head.addr])
          $fatal(1, "dma wdone of %h while its bank holds %h, expected %h", head.addr,
                 ram_code(head.addr), model[head.addr]);
      end
      if (head.strb != 4'hF) dma_partials++;
      dma_writes++;
    end else begin
      logic [38:0] code;
      code = model_read(head.addr);
      if (dma_rdata !== read_value(code) || dma_rerr !== seen_uncorr(code))
        $fatal(1, "dma data %h rerr %b of %h, expected %h rerr %b", dma_rdata, dma_rerr, head.addr,
               read_value(code), seen_uncorr(code));
      if (seen_corr(code)) dma_rd_corr++;
      if (seen_uncorr(code)) dma_rd_err++;
      dma_reads++;
    end
    checks++;
  endtask

  // a core read port one cycle after its grant
  task automatic check_read(string port, bit expected, logic [38:0] code, logic [31:0] raw,
                            logic [31:0] fixed, logic corr, logic uncorr,
                            inout int unsigned corr_seen, inout int unsigned uncorr_seen);
    if (!expected) begin
      if (corr || uncorr) $fatal(1, "%s error flags without a read", port);
      return;
    end
    if (raw !== code[31:0] || fixed !== read_value(code) || corr !== seen_corr(code) ||
        uncorr !== seen_uncorr(code))
      $fatal(1, "%s data %h fixed %h flags %b%b, word %h", port, raw, fixed, corr, uncorr, code);
    if (seen_corr(code)) corr_seen++;
    if (seen_uncorr(code)) uncorr_seen++;
    checks++;
  endtask

  // monitor and model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");

    // an access performed in the last cycle before a reset is still answered
    // in the first cycle of the reset. The answer registers hold no value
    // before the first reset edge
    if (dma_queue.size() + (rst_n && dma_gnt) > DmaOutstanding)
      $fatal(1, "more than %0d dma accesses outstanding", DmaOutstanding);
    if (rst_n || rst_n_last) dma_answer();
    else if (reset_edges != 0 && (dma_rvalid || dma_wdone)) $fatal(1, "dma answer during reset");
    rst_n_last = rst_n;
    reset_edges = rst_n ? 0 : reset_edges + 1;
    bank_write_last = dma_bank_write;
    bank_index_last = dma_bank_index;

    pre_image.delete();

    // writes of the cycle before last have landed in the rams
    foreach (landed[i])
      if (ram_code(landed[i]) !== model_read(landed[i]))
        $fatal(1, "word %h holds %h, expected %h", landed[i], ram_code(landed[i]),
               model_read(landed[i]));
    landed = landing;
    landing.delete();

    // walk, one row of every tile a cycle
    if (walk_busy) begin
      foreach (model[a]) if (a[12:2] == 11'(walk_rows)) model[a] = '0;
      walk_rows++;
      if (ld_gnt || rl_gnt || wr_done != '0 || dma_bank_write || u_dut.ram_en != '0)
        $fatal(1, "bank access during the walk");
      if (dma_queue.size() != 0) walk_waiters++;
    end else if (walk_last) begin
      if (!walk_cut && walk_rows != 2048) $fatal(1, "walk ended after %0d rows", walk_rows);
      if (walk_rows == 2048) walks_done++;
      walk_rows = 0;
      walk_cut = 0;
    end
    if (walk_busy && !rst_n) walk_cut = 1;
    walk_last = walk_busy;

    // scrub writes carry the corrected value of the word as it is now
    for (int k = 0; k < Banks; k++) begin
      if (rst_n && u_dut.grant_scrub[k]) begin
        logic [WordW-1:0] a;
        logic [38:0] code;
        a = {u_dut.scrub_index_reg, 2'(k)};
        code = model_read(a);
        if (error_kind(code) != 1)
          $fatal(1, "scrub of word %h, which holds %h without a correctable error", a, code);
        pre_image[a] = code;
        model[a] = encode(corrected(code));
        landing.push_back(a);
        scrub_writes++;
      end
    end
    if (rst_n && u_dut.scrub_valid_reg) begin
      scrub_age++;
      if (u_dut.grant_scrub != '0 && scrub_age > scrub_wait_worst) scrub_wait_worst = scrub_age;
    end else begin
      scrub_age = 0;
    end
    if (u_dut.scrub_valid_reg && !u_dut.grant_scrub[u_dut.scrub_bank_reg] &&
        u_dut.bank_store[u_dut.scrub_bank_reg] &&
        u_dut.ram_addr[u_dut.scrub_bank_reg*13+:13] == u_dut.scrub_index_reg)
      scrub_cancels++;

    // the report of the reads two cycles earlier
    if (rst_n) begin
      report_t entry;
      entry.corr = 0;
      entry.uncorr = 0;
      for (int k = 0; k < Banks; k++) begin
        if (u_dut.ram_en[k] && !u_dut.ram_we[k]) begin
          logic [WordW-1:0] a;
          a = {u_dut.ram_addr[k*13+:13], 2'(k)};
          if (seen_corr(model_read(a))) begin
            entry.corr++;
            entry.any_addr.push_back(a);
          end
          if (seen_uncorr(model_read(a))) begin
            entry.uncorr = 1;
            entry.uncorr_addr.push_back(a);
            entry.any_addr.push_back(a);
          end
        end
      end
      if (entry.corr > 1 || (entry.corr != 0 && entry.uncorr)) report_multi++;
      if (reports.size() == 2) begin
        report_t due;
        due = reports.pop_back();
        if (ecc_corr_count != 3'(due.corr) || ecc_uncorr != due.uncorr)
          $fatal(1, "report %0d corrected, uncorrectable %b, expected %0d and %b", ecc_corr_count,
                 ecc_uncorr, due.corr, due.uncorr);
        if (due.uncorr && !(ecc_addr inside {due.uncorr_addr}))
          $fatal(1, "report address %h is not an uncorrectable word read", ecc_addr);
        if (!due.uncorr && due.corr != 0 && !(ecc_addr inside {due.any_addr}))
          $fatal(1, "report address %h is not a corrected word read", ecc_addr);
        checks++;
      end
      reports.push_front(entry);
    end else begin
      reports.delete();
    end

    // injection expected one cycle after the write that took it
    if (rst_n && inject_done !== (inject_expect_done == cycle))
      $fatal(1, "inject_done %b, expected %b", inject_done, inject_expect_done == cycle);

    if (rst_n) begin
      int inject_bank;
      inject_bank = Banks;

      // read data one cycle after the grant
      check_read("load", ld_expect, ld_expect_code, ld_rdata, ld_rdata_fixed, ld_ecc_corr,
                 ld_ecc_uncorr, ld_corr_seen, ld_uncorr_seen);
      check_read("retry", rl_expect, rl_expect_code, rl_rdata, rl_rdata_fixed, rl_ecc_corr,
                 rl_ecc_uncorr, rl_corr_seen, rl_uncorr_seen);

      // reads sample the model before this cycle's writes
      ld_expect = ld_valid && ld_gnt;
      if (ld_expect) ld_expect_code = model_read(ld_addr);
      rl_expect = rl_valid && rl_gnt;
      if (rl_expect) rl_expect_code = model_read(rl_addr);

      // the primary load always gets its bank, except during the walk
      if (ld_valid && ld_primary && !ld_gnt && !walk_busy) $fatal(1, "primary load lost its bank");
      if (ld_valid && !ld_primary && !ld_gnt) secondary_load_losses++;

      // the primary drain waits only for the primary load. A partial one reads
      // in its first free cycle and writes in the first free cycle at least two
      // cycles after that
      for (int c = 0; c < Ctx; c++) begin
        if (wr_done[c] && !wr_valid[c]) $fatal(1, "drain %0d done without a request", c);
        if (wr_drop[c] && !wr_done[c]) $fatal(1, "drain %0d drop without done", c);
        if (wr_valid[c] && primary_valid && primary_ctx == 2'(c) && !walk_busy) begin
          bit blocked;
          bit due;
          blocked = (ld_valid && ld_primary && bank_of(ld_addr) == bank_of(wr_addr[c*WordW+:WordW]))
              || (rl_valid && rl_primary && bank_of(rl_addr) == bank_of(wr_addr[c*WordW+:WordW]));
          if (wr_strb[c*4+:4] == 4'hF) due = !blocked;
          else if (wr_free[c] == 0) due = 0;
          else if (wr_drop[c]) due = cycle >= wr_read_cycle[c] + 2;
          else due = !blocked && cycle >= wr_read_cycle[c] + 2;
          if (!blocked && wr_free[c] == 0) wr_read_cycle[c] = cycle;
          if (!blocked) wr_free[c]++;
          if (wr_done[c] && !due)
            $fatal(1, "primary drain %0d done before it was due", c);
          if (!wr_done[c] && due)
            $fatal(1, "primary drain %0d delayed by a lower-priority access", c);
        end
      end

      // a drop completes without the bank, so it is judged on the word as it
      // was before this cycle's writes
      for (int c = 0; c < Ctx; c++) begin
        drop_expect[c] = 0;
        if (wr_valid[c] && wr_done[c] && wr_strb[c*4+:4] != 4'hF)
          drop_expect[c] = seen_uncorr(model_read(wr_addr[c*WordW+:WordW]));
      end

      // writes
      for (int c = 0; c < Ctx; c++) begin
        if (wr_valid[c] && !walk_busy) begin
          wr_wait[c]++;
          if (check_dma_turn && wr_wait[c] > DrainTurnLimit)
            $fatal(1, "drain %0d waited %0d cycles behind secondary loads and dma", c, wr_wait[c]);
          if (check_skid_turn && wr_wait[c] > SkidDrainLimit)
            $fatal(1, "drain %0d waited %0d cycles behind secondary loads and a full skid register",
                   c, wr_wait[c]);
          if (check_skid_turn && wr_wait[c] > skid_drain_worst) skid_drain_worst = wr_wait[c];
          if (wr_wait[c] > max_wait_limit)
            $fatal(1, "drain %0d starved for %0d cycles", c, wr_wait[c]);
        end
        if (wr_valid[c] && wr_done[c]) begin
          logic [WordW-1:0] a;
          logic [38:0] code;
          bit partial;
          a = wr_addr[c*WordW+:WordW];
          partial = wr_strb[c*4+:4] != 4'hF;
          code = '0;
          if (partial) code = model_read(a);
          if (wr_drop[c] !== drop_expect[c])
            $fatal(1, "drain %0d drop %b on word %h holding %h", c, wr_drop[c], a, code);
          if (!wr_drop[c]) begin
            if (partial && seen_corr(code)) drain_corr_merges++;
            if (model.exists(a)) pre_image[a] = model[a];
            model[a] = encode(partial ? merge(read_value(code), wr_data[c*32+:32], wr_strb[c*4+:4])
                                      : wr_data[c*32+:32]);
            landing.push_back(a);
            if (inject_pending && bank_of(a) < inject_bank) inject_bank = bank_of(a);
          end else begin
            drain_drops++;
          end
          if (partial) sub_word_drains++;
          wr_active[c] = 1'b0;
          wr_wait[c]   = 0;
          wr_free[c]   = 0;
        end
      end

      // the dma write in its bank, the oldest access
      if (dma_bank_write && inject_pending && bank_of(dma_queue[0].addr) < inject_bank)
        inject_bank = bank_of(dma_queue[0].addr);

      // the lowest bank written takes the injection
      if (inject_bank < Banks) begin
        bit taken_by_dma;
        taken_by_dma = dma_bank_write && bank_of(dma_queue[0].addr) == 2'(inject_bank);
        if (taken_by_dma) begin
          dma_queue[0].inject = 1;
          dma_queue[0].inject_double = inject_double;
          injections_dma++;
        end else begin
          foreach (landing[i]) begin
            if (bank_of(landing[i]) == 2'(inject_bank)) begin
              model[landing[i]] ^= {37'd0, inject_double, 1'b1};
            end
          end
          injections_drain++;
        end
        if (inject_double) injections_double++;
        inject_pending = 0;
        inject_expect_done = cycle + 1;
      end

      // the port accepts whenever fewer than two accesses wait to be
      // performed, whatever the banks are doing
      if (dma_gnt && !dma_req) $fatal(1, "dma grant without a request");
      if (dma_gnt !== (dma_req && dma_queue.size() < 2))
        $fatal(1, "dma grant %b with %0d accesses waiting for a bank", dma_gnt, dma_queue.size());
      if (dma_queue.size() == 2) skid_full_cycles++;
      if (dma_req && !walk_busy) begin
        dma_port_wait++;
        if (dma_port_wait > max_wait_limit) $fatal(1, "dma port blocked for %0d cycles", dma_port_wait);
      end
      if (dma_req && dma_gnt) begin
        dma_queue.push_back('{dma_we, dma_addr, dma_wdata, dma_wstrb, cycle, check_dma_stream, 0, 0});
        if (dma_queue.size() + (dma_rvalid || dma_wdone) > dma_most_outstanding)
          dma_most_outstanding = dma_queue.size() + (dma_rvalid || dma_wdone);
        dma_active = 1'b0;
        dma_port_wait = 0;
      end

      // the access in the request register
      if (u_dut.dma_valid && !walk_busy) begin
        dma_wait++;
        if (dma_wait > max_wait_limit) $fatal(1, "dma starved for %0d cycles", dma_wait);
      end
      if (u_dut.dma_finish) dma_wait = 0;

      // a full-word dma access waits at most one cycle behind the secondaries,
      // and two more behind a restarted read-modify-write of its word (the
      // cycle after its read and its write)
      if (check_dma_turn && u_dut.dma_valid && u_dut.grant_dma == '0) begin
        dma_blocked++;
        if (dma_blocked > dma_blocked_worst) dma_blocked_worst = dma_blocked;
        if (dma_blocked > DmaLossLimit)
          $fatal(1, "dma blocked by secondaries for %0d cycles", dma_blocked);
      end else begin
        dma_blocked = 0;
      end
      if ((ld_valid && !ld_primary && u_dut.grant_dma[bank_of(ld_addr)]) ||
          (rl_valid && !rl_primary && u_dut.grant_dma[bank_of(rl_addr)]))
        dma_over_loads++;

      if (rl_valid && !walk_busy) begin
        rl_wait++;
        if (rl_wait > max_wait_limit) $fatal(1, "retry load starved");
      end
      if (rl_valid && rl_gnt) begin
        rl_active = 1'b0;
        rl_wait   = 0;
      end
    end else begin
      // nothing is granted or written in reset, and accesses still waiting
      // in the d-tcm are dropped
      if (ld_gnt || rl_gnt || wr_done != '0 || dma_gnt) $fatal(1, "access granted during reset");
      if (dma_bank_write) $fatal(1, "dma write in a bank during reset");
      ld_expect = 0;
      rl_expect = 0;
      dma_queue.delete();
      dma_wait = 0;
      dma_port_wait = 0;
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
        dma_port_wait = 0;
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
    while (rl_active || wr_active != '0 || dma_active || dma_queue.size() != 0) begin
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
    wait_quiet();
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
    while (wr_active[1] || dma_active || u_dut.dma_valid) begin
      ld_valid <= 1'(cycle % 2 == 0);
      ld_primary <= 1'b1;
      ld_addr <= load_addr;
      @(negedge clk);
      wr_valid <= wr_active;
      dma_req  <= dma_active;
      if (!use_dma || u_dut.dma_valid) span++;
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
      // the next dma access waits for an empty request register, so dma
      // takes at most two of three cycles of the bank and DrainTurnLimit holds
      if (!dma_active && !u_dut.dma_valid) begin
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

  // dma presents a new access in every cycle it can, so the request register
  // never empties and the skid register refills at once
  task automatic dma_skid_turn_round();
    int unsigned dma_slots[$];

    // words of the bank that no drainer writes
    for (int k = 0; k < HotIndex; k++) if (k == 0 || k > SkidDrainers) dma_slots.push_back(k);

    @(negedge clk);
    primary_ctx = 0;
    primary_valid = 1'b1;
    mode = ModeDirected;
    check_dma_turn = 1;
    check_skid_turn = 1;
    for (int n = 0; n < SkidRoundCycles; n++) begin
      ld_valid <= 1'b1;
      ld_primary <= 1'b0;
      ld_addr <= hot_in_bank(2);
      if (!rl_active) begin
        rl_active = 1'b1;
        rl_addr <= hot_in_bank(2);
        rl_primary <= 1'b0;
        rl_wait = 0;
      end
      rl_valid <= rl_active;

      for (int c = 1; c < Ctx; c++) begin
        if (!wr_active[c]) begin
          wr_active[c] = 1'b1;
          wr_addr[c*WordW+:WordW] <= hot_addr(c * Banks + 2);
          wr_data[c*32+:32] <= $urandom;
          wr_strb[c*4+:4] <= random_strb(1);
          wr_wait[c] = 0;
        end
      end
      wr_valid <= wr_active;

      if (!dma_active) begin
        dma_active = 1'b1;
        dma_we <= 1'($urandom % 2);
        dma_addr <= hot_addr(dma_slots[$urandom%dma_slots.size()] * Banks + 2);
        dma_wdata <= $urandom;
        dma_wstrb <= random_strb(1);
      end
      dma_req <= 1'b1;

      if (n > 1 && !u_dut.dma_valid)
        $fatal(1, "dma request register empty in cycle %0d of the skid round", n);
      @(negedge clk);
    end
    ld_valid <= 1'b0;
    dma_req <= dma_active;
    check_skid_turn = 0;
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

  // a stream of full words to banks without core traffic is taken one word
  // per cycle, while the core keeps another bank busy
  task automatic dma_burst_round(int unsigned words, bit core_traffic);
    int unsigned busy_bank;
    busy_bank = $urandom % Banks;
    @(negedge clk);
    mode = ModeDirected;
    check_dma_stream = 1;
    for (int n = 0; n < words; n++) begin
      int unsigned bank;
      do bank = $urandom % Banks; while (core_traffic && bank == busy_bank);
      dma_active = 1'b1;
      dma_we <= 1'($urandom % 2);
      dma_addr <= hot_in_bank(bank);
      dma_wdata <= $urandom;
      dma_wstrb <= 4'hF;
      dma_req <= 1'b1;

      // core traffic on the busy bank only
      ld_valid <= core_traffic && ($urandom % 4 != 0);
      ld_primary <= 1'($urandom % 2);
      ld_addr <= hot_in_bank(busy_bank);
      for (int c = 0; c < Ctx; c++) begin
        if (core_traffic && !wr_active[c] && ($urandom % 100) < new_req_pct) begin
          wr_active[c] = 1'b1;
          wr_addr[c*WordW+:WordW] <= hot_in_bank(busy_bank);
          wr_data[c*32+:32] <= $urandom;
          wr_strb[c*4+:4] <= random_strb(1);
          wr_wait[c] = 0;
          wr_free[c] = 0;
        end
      end
      wr_valid <= wr_active;

      @(negedge clk);
      if (dma_active) $fatal(1, "dma word %0d of a stream to free banks not accepted at once", n);
    end
    dma_req <= 1'b0;
    ld_valid <= 1'b0;
    check_dma_stream = 0;
    wait_quiet();
  endtask

  // the port keeps taking words while the primary holds the bank of the
  // request register, until the skid register is full
  task automatic dma_skid_round(int unsigned hold);
    int unsigned bank;
    int unsigned accepted = 0;
    int unsigned span = 0;
    bank = $urandom % Banks;
    @(negedge clk);
    mode = ModeDirected;
    for (int n = 0; n < hold; n++) begin
      if (!dma_active) begin
        dma_active = 1'b1;
        dma_we <= 1'($urandom % 2);
        dma_addr <= hot_in_bank(bank);
        dma_wdata <= $urandom;
        dma_wstrb <= random_strb(1);
      end
      dma_req <= 1'b1;
      ld_valid <= 1'b1;
      ld_primary <= 1'b1;
      ld_addr <= hot_in_bank(bank);
      @(negedge clk);
      if (!dma_active) accepted++;
      if (dma_rvalid || dma_wdone) $fatal(1, "dma answered while the primary holds its bank");
    end
    if (accepted != 2)
      $fatal(1, "dma port took %0d words while the primary held their bank, expected 2", accepted);

    // the waiting words go through once the bank is released
    ld_valid <= 1'b0;
    while (dma_active || dma_queue.size() != 0) begin
      @(negedge clk);
      dma_req <= dma_active;
      span++;
      if (span > 10) $fatal(1, "dma words not answered %0d cycles after the bank was released", span);
    end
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
    dma_port_wait = 0;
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

  // backdoor write, used to plant errors and to model never-written words
  task automatic ram_poke(logic [WordW-1:0] a, logic [38:0] code);
    void'(ram_backdoor(a, 1'b1, code));
  endtask

  // flips one or two codeword bits of a word in the ram and in the model
  task automatic plant(logic [WordW-1:0] a, bit double_error);
    logic [38:0] mask;
    int unsigned first = $urandom % 39;
    int unsigned second;
    mask = 39'd1 << first;
    if (double_error) begin
      do second = $urandom % 39; while (second == first);
      mask |= 39'd1 << second;
    end
    model[a] = model_read(a) ^ mask;
    ram_poke(a, model[a]);
  endtask

  // a full-word rewrite of every hot word removes what earlier rounds left
  task automatic clean_hot_words();
    for (int id = 0; id < HotWords; id++) dma_access(1, hot_addr(id), $urandom, 4'hF);
    wait_quiet();
  endtask

  // a hot word without an error, rewritten whole if it has one
  task automatic clean_word(output logic [WordW-1:0] a);
    a = hot_addr($urandom % HotWords);
    if (error_kind(model_read(a)) != 0) begin
      dma_access(1, a, $urandom, 4'hF);
      wait_quiet();
    end
  endtask

  task automatic wait_scrub_idle();
    int unsigned n = 0;
    while (u_dut.scrub_valid_reg) begin
      @(negedge clk);
      n++;
      if (n > 100) $fatal(1, "scrub not written back in %0d cycles with the banks free", n);
    end
  endtask

  task automatic load_once(logic [WordW-1:0] a, bit primary);
    @(negedge clk);
    ld_valid <= 1'b1;
    ld_primary <= primary;
    ld_addr <= a;
    @(negedge clk);
    ld_valid <= 1'b0;
  endtask

  task automatic retry_once(logic [WordW-1:0] a, bit primary);
    @(negedge clk);
    rl_active = 1'b1;
    rl_valid <= 1'b1;
    rl_primary <= primary;
    rl_addr <= a;
    rl_wait = 0;
    while (rl_active) begin
      @(negedge clk);
      rl_valid <= rl_active;
    end
  endtask

  task automatic drain_once(int unsigned c, logic [WordW-1:0] a, logic [31:0] data,
                            logic [3:0] strb);
    @(negedge clk);
    wr_active[c] = 1'b1;
    wr_addr[c*WordW+:WordW] <= a;
    wr_data[c*32+:32] <= data;
    wr_strb[c*4+:4] <= strb;
    wr_wait[c] = 0;
    wr_free[c] = 0;
    wr_valid <= wr_active;
    while (wr_active[c]) begin
      @(negedge clk);
      wr_valid <= wr_active;
    end
  endtask

  // every reader meets a single and a double error
  task automatic reader_round(int unsigned reader, bit double_error);
    logic [WordW-1:0] a;
    bit plain_read;
    wait_quiet();
    clean_word(a);
    wait_scrub_idle();
    mode = ModeDirected;
    plant(a, double_error);
    plain_read = reader <= 4;
    case (reader)
      0: load_once(a, 1'b1);
      1: load_once(a, 1'b0);
      2: retry_once(a, 1'b1);
      3: retry_once(a, 1'b0);
      4: dma_access(0, a, 32'd0, 4'd0);
      5: drain_once(1 + $urandom % (Ctx - 1), a, $urandom, random_strb(0));
      6: drain_once(primary_ctx, a, $urandom, random_strb(0));
      7: dma_access(1, a, $urandom, random_strb(0));
      8: drain_once($urandom % Ctx, a, $urandom, 4'hF);
      default: dma_access(1, a, $urandom, 4'hF);
    endcase
    wait_quiet();
    wait_scrub_idle();
    // a plain read of a single error is written back by the scrub, every
    // other word keeps its error or was rewritten whole
    if (plain_read && !double_error && ecc_en && error_kind(model_read(a)) != 0)
      $fatal(1, "single error of word %h not scrubbed after reader %0d", a, reader);
    if (ram_code(a) !== model_read(a))
      $fatal(1, "word %h holds %h after reader %0d, expected %h", a, ram_code(a), reader,
             model_read(a));
    mode = ModeIdle;
  endtask

  // one requester's read-modify-writes back to back on one word: the next
  // byte store is presented in the cycle after the done of the one before
  task automatic drain_burst_round(int unsigned c, int unsigned stores);
    logic [WordW-1:0] a;
    int unsigned left = stores;
    a = hot_addr($urandom % HotWords);
    wait_quiet();
    mode = ModeDirected;
    @(negedge clk);
    wr_active[c] = 1'b1;
    wr_addr[c*WordW+:WordW] <= a;
    wr_data[c*32+:32] <= $urandom;
    wr_strb[c*4+:4] <= 4'b0001 << ($urandom % 4);
    wr_valid <= wr_active;
    while (left != 0) begin
      @(negedge clk);
      if (!wr_active[c]) begin
        left--;
        if (left != 0) begin
          wr_active[c] = 1'b1;
          wr_data[c*32+:32] <= $urandom;
          wr_strb[c*4+:4] <= 4'b0001 << ($urandom % 4);
          wr_wait[c] = 0;
          wr_free[c] = 0;
        end
      end
      wr_valid <= wr_active;
      // dma and a second context touch the word now and then
      if (!dma_active && $urandom % 4 == 0) begin
        dma_active = 1'b1;
        dma_we <= 1'b1;
        dma_addr <= a;
        dma_wdata <= $urandom;
        dma_wstrb <= random_strb(1);
      end
      dma_req <= dma_active;
    end
    wait_quiet();
    if (ram_code(a) !== model_read(a)) $fatal(1, "word %h lost a byte store", a);
    mode = ModeIdle;
  endtask

  // byte-wide dma writes into one word, presented back to back
  task automatic dma_byte_round(bit with_drain);
    logic [WordW-1:0] a;
    int unsigned sent = 0;
    a = hot_addr($urandom % HotWords);
    wait_quiet();
    mode = ModeDirected;
    @(negedge clk);
    if (with_drain) begin
      wr_active[2] = 1'b1;
      wr_addr[2*WordW+:WordW] <= a;
      wr_data[2*32+:32] <= $urandom;
      wr_strb[2*4+:4] <= random_strb(0);
      wr_wait[2] = 0;
    end
    while (sent < 8) begin
      if (!dma_active) begin
        dma_active = 1'b1;
        dma_we <= 1'b1;
        dma_addr <= a;
        dma_wdata <= $urandom;
        dma_wstrb <= 4'b0001 << (sent % 4);
        sent++;
      end
      dma_req <= 1'b1;
      wr_valid <= wr_active;
      @(negedge clk);
    end
    dma_req <= dma_active;
    wait_quiet();
    if (ram_code(a) !== model_read(a)) $fatal(1, "word %h lost a byte of a dma burst", a);
    mode = ModeIdle;
  endtask

  // a single error planted in a clean word and read by a primary load, whose
  // further loads keep the bank, so the scrub register waits loaded
  task automatic scrub_held(output logic [WordW-1:0] a);
    logic [WordW-1:0] other;
    wait_quiet();
    clean_word(a);
    do other = hot_in_bank(bank_of(a)); while (other == a);
    wait_scrub_idle();
    mode = ModeDirected;
    plant(a, 1'b0);
    @(negedge clk);
    ld_valid <= 1'b1;
    ld_primary <= 1'b1;
    ld_addr <= a;
    @(negedge clk);
    ld_addr <= other;
  endtask

  // a scrub loaded by a primary load, held off by further primary loads of
  // its bank, and overtaken by a dma write or by the primary's drain
  task automatic scrub_cancel_round(bit by_dma);
    logic [WordW-1:0] a;
    int unsigned cancels_before = scrub_cancels;
    int unsigned writes_before = scrub_writes;
    scrub_held(a);
    if (by_dma) begin
      dma_active = 1'b1;
      dma_we <= 1'b1;
      dma_addr <= a;
      dma_wdata <= $urandom;
      dma_wstrb <= 4'hF;
      dma_req <= 1'b1;
    end else begin
      wr_active[primary_ctx] = 1'b1;
      wr_addr[primary_ctx*WordW+:WordW] <= a;
      wr_data[primary_ctx*32+:32] <= $urandom;
      wr_strb[primary_ctx*4+:4] <= 4'hF;
      wr_valid <= wr_active;
    end
    repeat (4) begin
      @(negedge clk);
      dma_req  <= dma_active;
      wr_valid <= wr_active;
    end
    if (!u_dut.scrub_valid_reg) $fatal(1, "scrub register not loaded by a corrected load");
    ld_valid <= 1'b0;
    wait_quiet();
    wait_scrub_idle();
    if (scrub_cancels != cancels_before + 1 || scrub_writes != writes_before)
      $fatal(1, "scrub of %h not cancelled by the %s write", a, by_dma ? "dma" : "drain");
    mode = ModeIdle;
  endtask

  // two single errors read back to back: the second is corrected for its
  // reader and reported, but stays in the ram
  task automatic scrub_full_round();
    logic [WordW-1:0] a;
    logic [WordW-1:0] b;
    int unsigned writes_before = scrub_writes;
    wait_quiet();
    clean_word(a);
    do clean_word(b); while (b == a);
    wait_scrub_idle();
    mode = ModeDirected;
    plant(a, 1'b0);
    plant(b, 1'b0);
    @(negedge clk);
    ld_valid <= 1'b1;
    ld_primary <= 1'b1;
    ld_addr <= a;
    @(negedge clk);
    ld_addr <= b;
    @(negedge clk);
    ld_valid <= 1'b0;
    wait_quiet();
    wait_scrub_idle();
    if (scrub_writes != writes_before + 1 || error_kind(model_read(a)) != 0 ||
        error_kind(model_read(b)) != 1)
      $fatal(1, "full scrub register: %0d scrub writes, errors %0d and %0d left", scrub_writes -
             writes_before, error_kind(model_read(a)), error_kind(model_read(b)));
    scrub_refused++;
    mode = ModeIdle;
  endtask

  // the walk with dma, drains and loads waiting
  task automatic walk_round(bit with_traffic);
    int unsigned waited = 0;
    wait_quiet();
    mode = ModeDirected;
    @(negedge clk);
    walk_start <= 1'b1;
    @(negedge clk);
    walk_start <= 1'b0;
    if (!walk_busy) $fatal(1, "walk did not start");
    if (with_traffic) begin
      dma_access(1, hot_addr($urandom % HotWords), $urandom, random_strb(1));
      @(negedge clk);
      dma_active = 1'b1;
      dma_we <= 1'b0;
      dma_addr <= hot_addr($urandom % HotWords);
      dma_req <= 1'b1;
      wr_active[1] = 1'b1;
      wr_addr[WordW+:WordW] <= hot_addr($urandom % HotWords);
      wr_data[32+:32] <= $urandom;
      wr_strb[4+:4] <= random_strb(1);
      wr_wait[1] = 0;
      wr_valid <= wr_active;
      ld_valid <= 1'b1;
      ld_primary <= 1'b1;
      ld_addr <= hot_addr($urandom % HotWords);
    end
    while (walk_busy) begin
      @(negedge clk);
      wr_valid <= wr_active;
      dma_req  <= dma_active;
      waited++;
      if (waited > 2100) $fatal(1, "walk did not end");
    end
    ld_valid <= 1'b0;
    wait_quiet();
    for (int id = 0; id < HotWords; id++)
      if (!with_traffic && ram_code(hot_addr(id)) !== '0)
        $fatal(1, "word %h holds %h after the walk", hot_addr(id), ram_code(hot_addr(id)));
    mode = ModeIdle;
  endtask

  // reset in mid-walk or with a scrub waiting, then an access in the first
  // cycle after reset
  task automatic reset_ecc_round(bit mid_walk);
    logic [WordW-1:0] a;
    wait_quiet();
    wait_scrub_idle();
    mode = ModeDirected;
    if (mid_walk) begin
      @(negedge clk);
      walk_start <= 1'b1;
      @(negedge clk);
      walk_start <= 1'b0;
      repeat (1 + $urandom % 2040) @(negedge clk);
    end else begin
      scrub_held(a);
      repeat (3) @(negedge clk);
      if (!u_dut.scrub_valid_reg) $fatal(1, "scrub register not loaded before the reset");
    end
    rst_n = 1'b0;
    ld_valid <= 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    dma_active = 1'b1;
    dma_req <= 1'b1;
    dma_we <= 1'b1;
    dma_addr <= hot_addr($urandom % HotWords);
    dma_wdata <= $urandom;
    dma_wstrb <= 4'hF;
    ld_valid <= 1'b1;
    ld_primary <= 1'b1;
    ld_addr <= hot_addr($urandom % HotWords);
    @(negedge clk);
    ld_valid <= 1'b0;
    dma_req  <= 1'b0;
    if (dma_active) $fatal(1, "dma not accepted in the first cycle after reset");
    if (walk_busy || u_dut.scrub_valid_reg) $fatal(1, "walk or scrub survived the reset");
    wait_quiet();
    mode = ModeIdle;
  endtask

  // injection into the lowest bank of the writes of one cycle. A dma write
  // presented one cycle ahead of the drains reaches its bank with them
  task automatic inject_round(bit double_error, int unsigned writers, bit with_dma);
    logic [WordW-1:0] a[Ctx];
    bit [Banks-1:0] used;
    int unsigned n = 0;
    wait_quiet();
    mode = ModeDirected;
    used = '0;
    for (int c = 0; c < writers; c++) begin
      int unsigned bank;
      do bank = $urandom % Banks; while (used[bank]);
      used[bank] = 1'b1;
      a[c] = hot_in_bank(bank);
    end
    @(negedge clk);
    inject_arm = 1'b1;
    inject_double = double_error;
    inject_pending = 1;
    if (with_dma) begin
      dma_active = 1'b1;
      dma_we <= 1'b1;
      dma_addr <= hot_addr($urandom % HotWords);
      dma_wdata <= $urandom;
      dma_wstrb <= 4'hF;
      dma_req <= 1'b1;
      @(negedge clk);
      dma_req <= dma_active;
    end
    for (int c = 0; c < writers; c++) begin
      wr_active[c] = 1'b1;
      wr_addr[c*WordW+:WordW] <= a[c];
      wr_data[c*32+:32] <= $urandom;
      wr_strb[c*4+:4] <= 4'hF;
      wr_wait[c] = 0;
      wr_free[c] = 0;
    end
    wr_valid <= wr_active;
    while (wr_active != '0 || dma_active) begin
      @(negedge clk);
      wr_valid <= wr_active;
      dma_req  <= dma_active;
      n++;
      if (n > 100) $fatal(1, "injection round did not finish");
    end
    wait_quiet();
    repeat (2) @(negedge clk);
    if (inject_pending || inject_arm) $fatal(1, "injection not taken");
    sweep_check();
    mode = ModeIdle;
  endtask

  // a scrub that waits while the injection is armed writes without it, and
  // a later drain takes the injection
  task automatic inject_scrub_round(bit double_error);
    logic [WordW-1:0] a;
    int unsigned writes_before = scrub_writes;
    scrub_held(a);
    repeat (3) @(negedge clk);
    inject_arm = 1'b1;
    inject_double = double_error;
    inject_pending = 1;
    @(negedge clk);
    ld_valid <= 1'b0;
    repeat (3) @(negedge clk);
    if (scrub_writes != writes_before + 1 || !inject_pending)
      $fatal(1, "scrub under an armed injection: %0d writes, injection pending %b",
             scrub_writes - writes_before, inject_pending);
    mode = ModeIdle;
    drain_once(1, hot_addr($urandom % HotWords), $urandom, 4'hF);
    wait_quiet();
    repeat (2) @(negedge clk);
    if (inject_pending || inject_arm) $fatal(1, "injection not taken by the drain");
    mode = ModeIdle;
  endtask

  // the arm bit is cleared by the done pulse, as the register block does
  always @(negedge clk) if (rst_n && inject_done) inject_arm = 1'b0;

  // a partial write into a word never written reads random check bits
  task automatic unwritten_round(bit use_dma);
    logic [WordW-1:0] a;
    int unsigned drops_before = drain_drops + dma_wr_err;
    a = {13'(5000 + $urandom % 3000), 2'($urandom % 4)};
    if (model.exists(a)) return;
    wait_quiet();
    mode = ModeDirected;
    // power-up contents are undefined, random here
    model[a] = {7'($urandom), 32'($urandom)};
    ram_poke(a, model[a]);
    if (use_dma) dma_access(1, a, $urandom, random_strb(0));
    else drain_once($urandom % Ctx, a, $urandom, random_strb(0));
    wait_quiet();
    if (ram_code(a) !== model[a]) $fatal(1, "word %h holds %h, expected %h", a, ram_code(a), model[a]);
    if (drain_drops + dma_wr_err != drops_before) unwritten_uncorr++;
    mode = ModeIdle;
  endtask

  // after the walk every word of the array reads as a zero codeword, and a
  // partial write into one that was never written finds no error
  task automatic walked_round(bit use_dma);
    logic [WordW-1:0] a;
    int unsigned drops_before = drain_drops + dma_wr_err;
    a = WordW'($urandom);
    if (model.exists(a)) return;
    wait_quiet();
    mode = ModeDirected;
    if (ram_code(a) !== '0) $fatal(1, "word %h holds %h after the walk", a, ram_code(a));
    model[a] = '0;
    // alone on the banks, a partial dma write is answered four cycles after its grant
    check_dma_stream = use_dma;
    if (use_dma) dma_access(1, a, $urandom, random_strb(0));
    else drain_once($urandom % Ctx, a, $urandom, random_strb(0));
    wait_quiet();
    check_dma_stream = 0;
    if (drain_drops + dma_wr_err != drops_before) $fatal(1, "walked word %h reported", a);
    walked_words++;
    mode = ModeIdle;
  endtask

  // plants errors in a few hot words ahead of random traffic
  task automatic plant_some(int unsigned n);
    wait_quiet();
    wait_scrub_idle();
    repeat (n) plant(hot_addr($urandom % HotWords), $urandom % 3 == 0);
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
    dma_port_wait = 0;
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

    // the same with the skid register kept full
    for (int n = 0; n < 10; n++) begin
      dma_skid_turn_round();
      wait_quiet();
    end
    sweep_check();

    // a dma stream to the word of a secondary read-modify-write
    for (int n = 0; n < 40; n++) begin
      dma_stream_round(n % 2 == 1);
      wait_quiet();
    end
    sweep_check();

    // dma streams to free banks, alone and beside core traffic
    for (int n = 0; n < 40; n++) begin
      dma_burst_round(8 + $urandom % 24, n % 2 == 1);
      dma_skid_round(3 + $urandom % 6);
      wait_quiet();
    end
    sweep_check();

    // error checking
    clean_hot_words();
    for (int r = 0; r < 10; r++) for (int d = 0; d < 2; d++) repeat (4) reader_round(r, d == 1);
    for (int n = 0; n < 20; n++) begin
      drain_burst_round($urandom % Ctx, 4 + $urandom % 6);
      dma_byte_round(n % 2 == 1);
    end
    for (int n = 0; n < 10; n++) begin
      scrub_cancel_round(1);
      scrub_cancel_round(0);
      scrub_full_round();
    end
    for (int n = 0; n < 20; n++) unwritten_round(n % 2 == 1);
    walk_round(0);
    for (int n = 0; n < 40; n++) walked_round(n % 2 == 1);
    for (int n = 0; n < 20; n++) unwritten_round(n % 2 == 1);
    walk_round(1);
    walk_round(1);
    for (int n = 0; n < 8; n++) reset_ecc_round(n % 2 == 0);
    clean_hot_words();
    for (int n = 0; n < 40; n++) inject_round(n % 2 == 1, n % 5, n % 5 == 0 || n % 3 == 0);
    for (int n = 0; n < 4; n++) inject_scrub_round(n % 2 == 1);
    clean_hot_words();

    // checking off, then on again over the words it left
    ecc_en = 1'b0;
    for (int n = 0; n < 10; n++) begin
      plant_some(6);
      random_phase(1000, 2'(n % 4), 1'b1);
    end
    for (int r = 0; r < 10; r++) reader_round(r, r % 2 == 1);
    wait_quiet();
    ecc_en = 1'b1;
    random_phase(2000, 2'd1, 1'b1);

    // random traffic over planted errors
    for (int n = 0; n < 40; n++) begin
      plant_some(6);
      random_phase(1500, 2'(n % 4), n % 5 != 4);
    end

    $display("loads corrected %0d, uncorrectable %0d; retries %0d, %0d", ld_corr_seen,
             ld_uncorr_seen, rl_corr_seen, rl_uncorr_seen);
    $display("drain merges of corrected words %0d, drains dropped %0d", drain_corr_merges,
             drain_drops);
    $display("dma reads corrected %0d, rerr %0d; partial writes corrected %0d, werr %0d",
             dma_rd_corr, dma_rd_err, dma_wr_corr, dma_wr_err);
    $display("scrub writes %0d, cancelled %0d, refused while full %0d, reports of several words %0d",
             scrub_writes, scrub_cancels, scrub_refused, report_multi);
    $display("walks %0d, cycles of dma waiting on a walk %0d, unwritten words reported %0d",
             walks_done, walk_waiters, unwritten_uncorr);
    $display("walked words written in part without error %0d, partial dma writes timed %0d",
             walked_words, dma_partial_timed);
    $display("injections into drains %0d, into dma %0d, double %0d", injections_drain,
             injections_dma, injections_double);
    $display("dma losses in a row at most %0d, bound %0d", dma_blocked_worst, DmaLossLimit);
    $display("scrub write at most %0d cycles after the register was loaded", scrub_wait_worst);
    if (ld_corr_seen == 0 || ld_uncorr_seen == 0 || rl_corr_seen == 0 || rl_uncorr_seen == 0 ||
        drain_corr_merges == 0 || drain_drops == 0 || dma_rd_corr == 0 || dma_rd_err == 0 ||
        dma_wr_corr == 0 || dma_wr_err == 0 || scrub_writes == 0 || scrub_cancels == 0 ||
        scrub_refused == 0 || report_multi == 0 || walks_done == 0 || walk_waiters == 0 ||
        unwritten_uncorr == 0 || walked_words == 0 || dma_partial_timed == 0 ||
        injections_drain == 0 || injections_dma == 0 ||
        injections_double == 0)
      $fatal(1, "traffic did not reach every error case");

    if (sub_word_drains == 0 || dma_partials == 0 || secondary_load_losses == 0 || dma_over_loads == 0)
      $fatal(1, "traffic did not reach the read-modify-write and conflict cases");
    if (skid_full_cycles == 0 || dma_most_outstanding != DmaOutstanding)
      $fatal(1, "dma traffic did not fill the skid register (%0d cycles, at most %0d outstanding)",
             skid_full_cycles, dma_most_outstanding);
    $display("checks %0d, sub-word drains %0d, partial dma writes %0d, secondary load losses %0d",
             checks, sub_word_drains, dma_partials, secondary_load_losses);
    $display("dma reads %0d, dma writes %0d, dma grants over secondary loads %0d", dma_reads,
             dma_writes, dma_over_loads);
    $display("skid register full for %0d cycles, at most %0d dma accesses outstanding",
             skid_full_cycles, dma_most_outstanding);
    $display("drain wait beside a full skid register at most %0d cycles, bound %0d",
             skid_drain_worst, SkidDrainLimit);
    $display("TEST PASSED");
    $finish;
  end

endmodule
