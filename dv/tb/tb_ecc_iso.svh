  // timing isolation with tcm errors in the secondaries' and the dma's words

  import dkd_asm_pkg::div;

  localparam bit [31:0] ISO_PRIMARY = 32'h0000_0100;
  localparam bit [31:0] ISO_DATA = 32'h0002_4000;
  localparam bit [31:0] ISO_DMA_D = 32'h0002_4800;
  localparam bit [31:0] ISO_DMA_I = 32'h0000_6000;
  localparam int ISO_PRIMARY_LOOPS = 2000;
  localparam int ISO_DELAY = 24;
  localparam int ISO_LOADS = 8;
  localparam int ISO_PARTIALS = 4;
  localparam int ISO_MARKERS = 4;
  localparam string ISO_MODES[4] = '{"dtcm_single", "dtcm_double", "itcm", "mixed"};

  // what the secondaries' programs and the dma use, by context
  bit [31:0] iso_code[NCTX];
  bit [31:0] iso_delay_pc[NCTX];
  bit [31:0] iso_load_pkt[NCTX][ISO_LOADS];
  bit [31:0] iso_marker_pkt[NCTX][ISO_MARKERS];

  // error kinds per target: 0 none, 1 single, 2 double
  int iso_load_kind[ISO_LOADS];
  int iso_partial_kind[ISO_PARTIALS];
  int iso_marker_kind[ISO_MARKERS];
  int iso_load_pair_kind;
  int iso_dma_d_kind[8];
  int iso_dma_i_kind[8];
  bit iso_inject;

  bit iso_running = 0;
  int iso_scrubs[2];
  int iso_plants[2];
  int iso_dma_slverr;
  int iso_injections;

  function automatic bit [31:0] iso_base(int c);
    return ISO_DATA + 32'h100 * c;
  endfunction

  // primary: loads, full and partial stores of its own words, no device access
  function automatic void iso_primary();
    bit [31:0] loop;
    ecc_org(ISO_PRIMARY);
    ecc_pkt(lui(10, 20'(ISO_DATA >> 12)), addi(20, 0, ISO_PRIMARY_LOOPS));
    loop = ecc_at;
    ecc_pkt(addi(11, 11, 1), addi(15, 15, 5), OP_NOP, lw(5, 10, 0));
    ecc_pkt(addi(13, 5, 7), OP_NOP, OP_NOP, sw(11, 10, 4));
    ecc_pkt(addi(14, 14, 3), OP_NOP, OP_NOP, lw(6, 10, 4));
    ecc_pkt(addi(12, 6, 1), OP_NOP, OP_NOP, sb(15, 10, 9));
    ecc_pkt(addi(16, 13, 2), OP_NOP, OP_NOP, lw(7, 10, 8));
    ecc_pkt(addi(20, 20, -1), OP_NOP, OP_NOP, lh(8, 10, 14));
    ecc_pkt(addi(17, 7, 1), OP_NOP, OP_NOP, sh(16, 10, 12));
    ecc_op(bne(20, 0, rel(ecc_at, loop)));
    ecc_pkt(lui(8, 20'h80000), addi(9, 0, 1));
    ecc_op(sw(9, 8, -16));
    ecc_op(jal(0, rel(ecc_at, ecc_at)));
  endfunction

  // secondary c: a pass of loads, partial and full stores, a read back, marker
  // packets and a delay loop. Traps skip their packet. Only context 1 drops stores
  // and reads BUSERR, whose bits of other contexts would be read at a time the model
  // does not know. The delay loop waits on a chain of divides, so that port S
  // leaves the I-TCM banks free for DMA and scrubs in most cycles
  function automatic void iso_secondary(int c, bit [31:0] code);
    bit [31:0] top;
    ecc_org(code);
    iso_code[c] = code;
    ecc_prologue(iso_base(c));
    ecc_pkt(addi(27, 0, 1 << c));
    top = ecc_at;
    for (int i = 0; i < ISO_LOADS; i++) begin
      iso_load_pkt[c][i] = ecc_at;
      ecc_pkt(addi(24, 24, 1), OP_NOP, OP_NOP, lw(11 + i, 10, 4 * i));
    end
    ecc_pkt(addi(9, 22, 16'h55));
    ecc_op(sb(9, 10, 4 * ISO_LOADS + 1));
    ecc_op(sh(9, 10, 4 * (ISO_LOADS + 1) + 2));
    ecc_op(sb(9, 10, 4 * (ISO_LOADS + 2) + 3));
    ecc_op(sh(9, 10, 4 * (ISO_LOADS + 3)));
    for (int i = 0; i < 4; i++) ecc_op(sw(22 + (i & 1) * 2, 10, 4 * (ISO_LOADS + ISO_PARTIALS + i)));
    ecc_op(fence());
    for (int i = 0; i < 4; i++) ecc_op(lw(5 + i, 10, 4 * (ISO_LOADS + i)));
    ecc_op(lw(2, 10, 4 * (ISO_LOADS + ISO_PARTIALS)));
    ecc_op(lw(3, 10, 4 * (ISO_LOADS + ISO_PARTIALS + 1)));
    if (c == 1) begin
      ecc_op(lw(19, 31, 8));
      ecc_op(sw(27, 31, 8));
      ecc_op(fence());
    end
    for (int i = 0; i < ISO_MARKERS; i++) begin
      iso_marker_pkt[c][i] = ecc_at;
      ecc_pkt(addi(23, 23, 1), addi(21, 21, 2));
    end
    ecc_pkt(addi(22, 22, 1), addi(25, 0, ISO_DELAY));
    iso_delay_pc[c] = ecc_at;
    ecc_pkt(addi(25, 25, -1), OP_NOP, div(30, 30, 27));
    ecc_op(bne(25, 0, rel(ecc_at, iso_delay_pc[c])));
    ecc_op(jal(0, rel(ecc_at, top)));
  endfunction

  function automatic void iso_plan(string mode);
    iso_load_kind = '{default: 0};
    iso_partial_kind = '{default: 0};
    iso_marker_kind = '{default: 0};
    iso_dma_d_kind = '{default: 0};
    iso_dma_i_kind = '{default: 0};
    iso_load_pair_kind = 0;
    iso_inject = 0;
    case (mode)
      "dtcm_single": begin
        iso_load_kind = '{default: 1};
        iso_partial_kind = '{default: 1};
        iso_dma_d_kind = '{default: 1};
      end
      "dtcm_double": begin
        iso_load_kind = '{2, 2, 2, 2, 0, 0, 0, 0};
        iso_partial_kind = '{2, 2, 0, 0};
        iso_dma_d_kind = '{2, 2, 2, 2, 2, 2, 2, 2};
      end
      "itcm": begin
        iso_marker_kind = '{1, 1, 2, 2};
        iso_load_pair_kind = 1;
        iso_dma_i_kind = '{1, 2, 1, 2, 1, 2, 0, 0};
      end
      default: begin
        iso_load_kind = '{1, 1, 1, 2, 2, 0, 0, 0};
        iso_partial_kind = '{1, 2, 0, 0};
        iso_marker_kind = '{1, 0, 2, 0};
        iso_load_pair_kind = 1;
        iso_dma_d_kind = '{1, 2, 0, 1, 2, 0, 1, 2};
        iso_dma_i_kind = '{1, 2, 0, 1, 2, 0, 0, 0};
        iso_inject = 1;
      end
    endcase
  endfunction

  // a clean codeword gets the planned error. One still holding its error is left
  // alone, since a scrub of it may be pending. A clean one the model still holds
  // flips for must have been scrubbed, and the model is told so
  task automatic iso_replant_d(bit [31:0] addr, int kind);
    bit [14:0] w = addr[16:2];
    bit [38:0] stored = dtcm_ram_read(w);
    bit [38:0] clean = ecc_d_encode(iss.dtcm[w]);
    if (kind == 0) return;
    if (iss.d_flip.exists(w) && stored == (clean ^ iss.d_flip[w])) return;
    if (stored != clean) begin
      dkd_tb_pkg::fail($sformatf("d-tcm %08x: codeword %010x, model data %08x with flips %010x", addr, stored,
                                 iss.dtcm[w], iss.d_flip.exists(w) ? iss.d_flip[w] : 39'h0));
      return;
    end
    if (iss.d_flip.exists(w)) begin
      if (!iss.d_scrub_maybe.exists(w))
        dkd_tb_pkg::fail($sformatf("d-tcm %08x: clean with no write or scrub to clear flips %010x", addr,
                                   iss.d_flip[w]));
      iss.adopt_dtcm(addr, stored);
      iso_scrubs[0]++;
    end
    plant_dtcm_error(addr, kind == 2, int'(random_below(39)));
    iso_plants[0]++;
  endtask

  task automatic iso_replant_i(bit [31:0] addr, int kind);
    bit [12:0] q = addr[15:3];
    bit [73:0] stored = itcm_pair_read(addr);
    bit [73:0] clean = ecc_i_encode(iss.itcm[{q, 1'b0}], iss.itcm[{q, 1'b1}]);
    if (kind == 0) return;
    if (iss.i_flip.exists(q) && stored == (clean ^ iss.i_flip[q])) return;
    if (stored != clean) begin
      dkd_tb_pkg::fail($sformatf("i-tcm pair %08x: codeword %019x, expected %019x with flips %019x", addr, stored,
                                 clean, iss.i_flip.exists(q) ? iss.i_flip[q] : 74'h0));
      return;
    end
    if (iss.i_flip.exists(q)) begin
      if (!iss.i_scrub_maybe.exists(q))
        dkd_tb_pkg::fail($sformatf("i-tcm pair %08x: clean with no write or scrub to clear flips %019x", addr,
                                   iss.i_flip[q]));
      iss.adopt_itcm(addr, stored);
      iso_scrubs[1]++;
    end
    plant_itcm_error(addr, kind == 2, int'(random_below(74)));
    iso_plants[1]++;
  endtask

  // the errors of context c's words and code, between its passes
  task automatic iso_plant_secondary(int c);
    bit [31:0] base = iso_base(c);
    for (int i = 0; i < ISO_LOADS; i++) iso_replant_d(base + 4 * i, iso_load_kind[i]);
    for (int i = 0; i < ISO_PARTIALS; i++)
      iso_replant_d(base + 4 * (ISO_LOADS + i), (c != 1 && iso_partial_kind[i] == 2) ? 0 : iso_partial_kind[i]);
    for (int i = 0; i < ISO_MARKERS; i++) iso_replant_i(iso_marker_pkt[c][i] + 8 * (i & 1), iso_marker_kind[i]);
    iso_replant_i(iso_load_pkt[c][1] + 8, iso_load_pair_kind);
  endtask

  // plants again once context c has run its delay loop for a while, never while a
  // read of its words or code can be in flight
  task automatic iso_planter(int c);
    bit [31:0] planted_pass = 32'hFFFF_FFFF;
    while (iso_running) begin
      tick();
      if ((iss.pc[c] == iso_delay_pc[c] || iss.pc[c] == iso_delay_pc[c] + 16) && iss.x[c][25] != 0 &&
          iss.x[c][25] <= ISO_DELAY - 4 && iss.x[c][22] != planted_pass) begin
        planted_pass = iss.x[c][22];
        iso_plant_secondary(c);
      end
    end
  endtask

  // dma reads, narrow and full writes over planted errors in blocks of its own, and
  // i-tcm injections armed over apb
  task automatic iso_dma_round();
    bit [31:0] addr;
    bit [31:0] data;
    bit [63:0] value;
    bit [7:0] strobe;
    bit [3:0] lanes;
    for (int k = 0; k < 8; k++) iso_replant_d(ISO_DMA_D + 4 * k, iso_dma_d_kind[k]);
    for (int k = 0; k < 8; k++) if (iss.d_kind(15'((ISO_DMA_D >> 2) + k)) == 2) iso_dma_slverr++;
    checked_read(ISO_DMA_D, 8'd3, 3'd3, BURST_INCR, 2000);
    for (int n = 0; n < 3; n++) begin
      addr = ISO_DMA_D + 4 * random_below(8);
      lanes = (n == 2) ? 4'hF : 4'(1 << random_below(4));
      strobe = addr[2] ? {lanes, 4'h0} : {4'h0, lanes};
      value = {next_random(rng), next_random(rng)};
      if (strobe != (8'hF << (4 * addr[2])) && iss.d_kind(addr[16:2]) == 2) iso_dma_slverr++;
      ecc_dma_write(addr, value, strobe);
    end
    for (int k = 0; k < 8; k++) iso_replant_i(ISO_DMA_I + 8 * k, iso_dma_i_kind[k]);
    for (int k = 0; k < 8; k++) if (iss.i_kind(13'((ISO_DMA_I >> 3) + k)) == 2) iso_dma_slverr++;
    checked_read(ISO_DMA_I, 8'd7, 3'd3, BURST_INCR, 20000);
    for (int n = 0; n < 3; n++) begin
      addr = ISO_DMA_I + 8 * random_below(8);
      strobe = (n == 2) ? 8'hFF : 8'h0F << (4 * random_below(2));
      value = {next_random(rng), next_random(rng)};
      if (strobe != 8'hFF && iss.i_kind(addr[15:3]) == 2) iso_dma_slverr++;
      ecc_dma_write(addr, value, strobe);
    end
    if (iso_inject) begin
      addr = ISO_DMA_I + 8 * random_below(8);
      apb_write(16'h0218, (iso_injections & 1) ? 32'h22 : 32'h02);
      ecc_dma_write(addr, {next_random(rng), next_random(rng)}, 8'hFF);
      apb_read(16'h0218, data);
      if (data != {26'd0, iss.ecc_inject})
        dkd_tb_pkg::fail($sformatf("ECC_INJECT %08x after the write that takes it, model %02x", data, iss.ecc_inject));
      if (!iss.i_flip.exists(addr[15:3])) dkd_tb_pkg::fail("model holds no injected flips after an armed write");
      if (iss.i_kind(addr[15:3]) == 2) iso_dma_slverr++;
      checked_read(addr, 8'd0, 3'd3, BURST_INCR, 20000);
      iso_injections++;
    end
  endtask

  bit iso_dma_busy = 0;

  task automatic iso_dma_traffic();
    iso_dma_busy = 1;
    while (iso_running) begin
      iso_dma_round();
      repeat (10 + random_below(60)) tick();
    end
    iso_dma_busy = 0;
  endtask

  // a fetch ahead or a load flushed by the final halts reads and may scrub a single
  // error that no retired packet read, so the model lets those codewords be clean
  function automatic void iso_flushed_reads();
    bit [14:0] w;
    bit [12:0] q;
    for (int c = 1; c < NCTX; c++) begin
      for (int i = 0; i < ISO_LOADS + ISO_PARTIALS; i++) begin
        w = 15'((iso_base(c) >> 2) + i);
        if (iss.d_kind(w) == 1) iss.d_scrub_maybe[w] = 1;
      end
      for (int p = 0; p < ISO_LOADS + ISO_MARKERS; p++)
        for (int half = 0; half < 2; half++) begin
          q = 13'((((p < ISO_LOADS) ? iso_load_pkt[c][p] : iso_marker_pkt[c][p-ISO_LOADS]) >> 3) + half);
          if (iss.i_kind(q) == 1) iss.i_scrub_maybe[q] = 1;
        end
    end
  endfunction

  // negative control: an error in the primary's own load word or fetched pair, after
  // which the run must fail with the primary late
  function automatic void iso_primary_error();
    int target;
    if (!$value$plusargs("iso_primary_error=%d", target)) return;
    if (target == 0) plant_dtcm_error(ISO_DATA, 0, 3);
    else plant_itcm_error(ISO_PRIMARY + 16, 0, 40);
  endfunction

  function automatic void iso_program();
    ecc_words.delete();
    ecc_handler();
    iso_primary();
    iso_secondary(1, 32'h0000_2000);
    iso_secondary(2, 32'h0000_2800);
    iso_secondary(3, 32'h0000_3000);
    for (int c = 0; c < NCTX; c++)
      for (int i = 0; i < 16; i++) ecc_data(i, ecc_pattern(16 * c + i), iso_base(c));
    for (int k = 0; k < 8; k++) begin
      ecc_words[ISO_DMA_D+4*k] = ecc_pattern(64 + k);
      ecc_words[ISO_DMA_I+8*k] = ecc_pattern(72 + k);
      ecc_words[ISO_DMA_I+8*k+4] = ~ecc_pattern(72 + k);
    end
  endfunction

  task automatic test_ecc_iso();
    string mode = "";
    longint alone_cycles[$];
    bit [31:0] alone_pcs[$];
    longint delta;
    longint worst = 0;
    int differ = 0;
    int compared;
    string first = "";

    foreach (ISO_MODES[m]) if (name_starts(dkd_tb_pkg::test_name, {"ecc_iso_", ISO_MODES[m]})) mode = ISO_MODES[m];
    if (mode == "") dkd_tb_pkg::fail({"no isolation test with errors named ", dkd_tb_pkg::test_name});
    iso_plan(mode);
    boot_addr = ISO_PRIMARY;

    // the primary alone, no error anywhere
    dkd_tb_pkg::record_on = 0;
    reset_halted(8);
    iso_program();
    load_words(ecc_words);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    dkd_tb_pkg::record_base = dkd_tb_pkg::cycle;
    dkd_tb_pkg::record_on = 1;
    wait_end();
    halt_all();
    final_checks();
    alone_cycles = dkd_tb_pkg::record_cycles;
    alone_pcs = dkd_tb_pkg::record_pcs;

    // again with the secondaries, the dma and the errors
    dkd_tb_pkg::record_on = 0;
    dkd_tb_pkg::record_done = 0;
    dkd_tb_pkg::record_cycles.delete();
    dkd_tb_pkg::record_pcs.delete();
    dkd_tb_pkg::checking = 0;
    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    reset_halted(8);
    iso_program();
    load_words(ecc_words);
    for (int c = 1; c < NCTX; c++) iso_plant_secondary(c);
    iso_primary_error();
    dkd_tb_pkg::checking = 1;
    iso_running = 1;
    fork
      iso_dma_traffic();
    join_none
    repeat (50) tick();
    start_context(0, boot_addr);
    dkd_tb_pkg::record_base = dkd_tb_pkg::cycle;
    dkd_tb_pkg::record_on = 1;
    for (int c = 1; c < NCTX; c++) start_context(c, iso_code[c]);
    fork
      iso_planter(1);
      iso_planter(2);
      iso_planter(3);
    join_none
    wait_end();
    iso_running = 0;
    halt_all();
    while (iso_dma_busy) tick();
    stop_traffic();
    iso_flushed_reads();
    ecc_check_registers(" at the end");
    final_checks();
    compare_codewords();

    compared = (alone_cycles.size() < dkd_tb_pkg::record_cycles.size()) ? alone_cycles.size() :
        dkd_tb_pkg::record_cycles.size();
    for (int i = 0; i < compared; i++) begin
      delta = dkd_tb_pkg::record_cycles[i] - alone_cycles[i];
      if (delta < 0) delta = -delta;
      if (delta > worst) worst = delta;
      if (alone_pcs[i] != dkd_tb_pkg::record_pcs[i] || delta != 0) begin
        if (differ == 0)
          first = $sformatf("packet %0d at %08x retired at +%0d alone and %08x at +%0d with errors", i, alone_pcs[i],
                            alone_cycles[i], dkd_tb_pkg::record_pcs[i], dkd_tb_pkg::record_cycles[i]);
        differ++;
      end
    end
    if (alone_cycles.size() != dkd_tb_pkg::record_cycles.size()) differ++;
    $display("timing isolation with errors: %0d primary packets compared, %0d retire cycles differ, largest difference %0d cycles (requirement: 0 differ)",
             compared, differ, worst);
    $display("timing isolation with errors: %0d d-tcm and %0d i-tcm codewords planted, %0d and %0d scrubs seen, %0d dma SLVERR, %0d injections",
             iso_plants[0], iso_plants[1], iso_scrubs[0], iso_scrubs[1], iso_dma_slverr, iso_injections);
    $display("timing isolation with errors: model %0d reports, %0d faults, %0d dropped stores, %0d traps on the secondaries",
             iss.ecc_reports, iss.ecc_faults, iss.ecc_drops, iss.traps[1] + iss.traps[2] + iss.traps[3]);

    // every planned kind of error must have met its reader
    if ((mode == "dtcm_single" || mode == "mixed") && iso_scrubs[0] == 0) dkd_tb_pkg::fail("no d-tcm scrub seen");
    if ((mode == "itcm" || mode == "mixed") && iso_scrubs[1] == 0) dkd_tb_pkg::fail("no i-tcm scrub seen");
    if (mode != "dtcm_single" && iss.ecc_faults == 0) dkd_tb_pkg::fail("no uncorrectable load or fetch fault");
    if ((mode == "dtcm_double" || mode == "mixed") && iss.ecc_drops == 0) dkd_tb_pkg::fail("no dropped drain");
    if (mode != "dtcm_single" && iso_dma_slverr == 0) dkd_tb_pkg::fail("no dma SLVERR");
    if (iso_inject && iso_injections < 2) dkd_tb_pkg::fail("fewer than two injections");
    if (iss.ecc_reports == 0) dkd_tb_pkg::fail("no error reported");
    if (compared == 0) dkd_tb_pkg::fail("timing isolation: no primary packet retired");
    if (differ != 0) dkd_tb_pkg::fail({"timing isolation with errors: ", first});
  endtask
