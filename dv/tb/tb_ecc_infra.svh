  // tcm error checking: backdoor access to the ram models, preload, planting and checks

`define DKD_DTCM_RAM(B, T) u_dut.u_lsu.u_dtcm.g_bank[B].g_tile[T].u_ram.mem
`define DKD_ITCM_RAM(B, L) u_dut.u_fetch.u_itcm.g_bank[B].g_lane[L].u_ram.mem

  // d-tcm word w: bank w[1:0], tile w[14:13], row w[12:2]
  function automatic bit [38:0] dtcm_ram_read(bit [14:0] w);
    bit [10:0] row = w[12:2];
    case ({w[1:0], w[14:13]})
      4'h0: return `DKD_DTCM_RAM(0, 0)[row];
      4'h1: return `DKD_DTCM_RAM(0, 1)[row];
      4'h2: return `DKD_DTCM_RAM(0, 2)[row];
      4'h3: return `DKD_DTCM_RAM(0, 3)[row];
      4'h4: return `DKD_DTCM_RAM(1, 0)[row];
      4'h5: return `DKD_DTCM_RAM(1, 1)[row];
      4'h6: return `DKD_DTCM_RAM(1, 2)[row];
      4'h7: return `DKD_DTCM_RAM(1, 3)[row];
      4'h8: return `DKD_DTCM_RAM(2, 0)[row];
      4'h9: return `DKD_DTCM_RAM(2, 1)[row];
      4'ha: return `DKD_DTCM_RAM(2, 2)[row];
      4'hb: return `DKD_DTCM_RAM(2, 3)[row];
      4'hc: return `DKD_DTCM_RAM(3, 0)[row];
      4'hd: return `DKD_DTCM_RAM(3, 1)[row];
      4'he: return `DKD_DTCM_RAM(3, 2)[row];
      default: return `DKD_DTCM_RAM(3, 3)[row];
    endcase
  endfunction

  function automatic void dtcm_ram_write(bit [14:0] w, bit [38:0] value);
    bit [10:0] row = w[12:2];
    case ({w[1:0], w[14:13]})
      4'h0: `DKD_DTCM_RAM(0, 0)[row] = value;
      4'h1: `DKD_DTCM_RAM(0, 1)[row] = value;
      4'h2: `DKD_DTCM_RAM(0, 2)[row] = value;
      4'h3: `DKD_DTCM_RAM(0, 3)[row] = value;
      4'h4: `DKD_DTCM_RAM(1, 0)[row] = value;
      4'h5: `DKD_DTCM_RAM(1, 1)[row] = value;
      4'h6: `DKD_DTCM_RAM(1, 2)[row] = value;
      4'h7: `DKD_DTCM_RAM(1, 3)[row] = value;
      4'h8: `DKD_DTCM_RAM(2, 0)[row] = value;
      4'h9: `DKD_DTCM_RAM(2, 1)[row] = value;
      4'ha: `DKD_DTCM_RAM(2, 2)[row] = value;
      4'hb: `DKD_DTCM_RAM(2, 3)[row] = value;
      4'hc: `DKD_DTCM_RAM(3, 0)[row] = value;
      4'hd: `DKD_DTCM_RAM(3, 1)[row] = value;
      4'he: `DKD_DTCM_RAM(3, 2)[row] = value;
      default: `DKD_DTCM_RAM(3, 3)[row] = value;
    endcase
  endfunction

  // i-tcm lane word of packet p (bank p[0], row p[11:1]) and slot l
  function automatic bit [38:0] itcm_ram_read(bit [11:0] p, int l);
    bit [10:0] row = p[11:1];
    case ({p[0], 2'(l)})
      3'h0: return `DKD_ITCM_RAM(0, 0)[row];
      3'h1: return `DKD_ITCM_RAM(0, 1)[row];
      3'h2: return `DKD_ITCM_RAM(0, 2)[row];
      3'h3: return `DKD_ITCM_RAM(0, 3)[row];
      3'h4: return `DKD_ITCM_RAM(1, 0)[row];
      3'h5: return `DKD_ITCM_RAM(1, 1)[row];
      3'h6: return `DKD_ITCM_RAM(1, 2)[row];
      default: return `DKD_ITCM_RAM(1, 3)[row];
    endcase
  endfunction

  function automatic void itcm_ram_write(bit [11:0] p, int l, bit [38:0] value);
    bit [10:0] row = p[11:1];
    case ({p[0], 2'(l)})
      3'h0: `DKD_ITCM_RAM(0, 0)[row] = value;
      3'h1: `DKD_ITCM_RAM(0, 1)[row] = value;
      3'h2: `DKD_ITCM_RAM(0, 2)[row] = value;
      3'h3: `DKD_ITCM_RAM(0, 3)[row] = value;
      3'h4: `DKD_ITCM_RAM(1, 0)[row] = value;
      3'h5: `DKD_ITCM_RAM(1, 1)[row] = value;
      3'h6: `DKD_ITCM_RAM(1, 2)[row] = value;
      default: `DKD_ITCM_RAM(1, 3)[row] = value;
    endcase
  endfunction

  // lane pair at byte address addr[15:3] as one codeword {check, v1, op1, v0, op0}
  function automatic bit [73:0] itcm_pair_read(bit [31:0] addr);
    bit [38:0] low = itcm_ram_read(addr[15:4], 2 * addr[3]);
    bit [38:0] high = itcm_ram_read(addr[15:4], 2 * addr[3] + 1);
    return {high[36:33], low[36:33], high[32:0], low[32:0]};
  endfunction

  function automatic void itcm_pair_write(bit [31:0] addr, bit [73:0] codeword);
    itcm_ram_write(addr[15:4], 2 * addr[3], {2'b00, codeword[69:66], codeword[32:0]});
    itcm_ram_write(addr[15:4], 2 * addr[3] + 1, {2'b00, codeword[73:70], codeword[65:33]});
  endfunction

  // valid codewords in every word: zero words in the d-tcm, nop pairs in the i-tcm
  bit ecc_preload = 1;

  task automatic tcm_preload();
    bit [38:0] zero_word = ecc_d_encode(32'h0);
    bit [73:0] nop_pair = ecc_i_encode(OP_NOP, OP_NOP);
    if (!ecc_preload) begin
      iss.ecc_contents_unknown();
      return;
    end
    for (int w = 0; w < DTCM_WORDS; w++) dtcm_ram_write(15'(w), zero_word);
    for (int p = 0; p < ITCM_WORDS / 4; p++) begin
      itcm_pair_write(32'(16 * p), nop_pair);
      itcm_pair_write(32'(16 * p + 8), nop_pair);
    end
    foreach (iss.dtcm[w]) iss.dtcm[w] = 32'h0;
    foreach (iss.itcm[w]) iss.itcm[w] = OP_NOP;
    iss.ecc_forget();
  endtask

  // planting: flip codeword bits in the ram model and tell the reference model
  // the codeword under a planted error must be the one the model expects, so that a
  // wrong ram mapping or a wrong check bit of the writer is caught here
  function automatic void plant_dtcm(bit [31:0] addr, bit [38:0] mask);
    bit [38:0] stored = dtcm_ram_read(addr[16:2]);
    bit [38:0] expected = ecc_d_encode(iss.dtcm[addr[16:2]]);
    if (iss.d_flip.exists(addr[16:2])) expected ^= iss.d_flip[addr[16:2]];
    // a scrub that may have happened is settled by what the ram holds
    if (iss.d_kind(addr[16:2]) == 1 && stored == ecc_d_encode(iss.dtcm[addr[16:2]])) begin
      iss.plant_dtcm(addr, iss.d_flip[addr[16:2]]);
      expected = stored;
    end
    if (iss.dtcm_valid[addr[16:2]] == 4'hF && stored != expected)
      dkd_tb_pkg::fail($sformatf("d-tcm %08x holds codeword %010x before planting, model %010x", addr, stored,
                                 expected));
    dtcm_ram_write(addr[16:2], stored ^ mask);
    iss.plant_dtcm(addr, mask);
  endfunction

  function automatic void plant_itcm(bit [31:0] addr, bit [73:0] mask);
    bit [73:0] stored = itcm_pair_read(addr);
    bit [73:0] expected = ecc_i_encode(iss.itcm[{addr[15:3], 1'b0}], iss.itcm[{addr[15:3], 1'b1}]);
    if (iss.i_flip.exists(addr[15:3])) expected ^= iss.i_flip[addr[15:3]];
    if (iss.i_kind(addr[15:3]) == 1 &&
        stored == ecc_i_encode(iss.itcm[{addr[15:3], 1'b0}], iss.itcm[{addr[15:3], 1'b1}])) begin
      iss.plant_itcm(addr, iss.i_flip[addr[15:3]]);
      expected = stored;
    end
    if (iss.itcm_loaded[{addr[15:3], 1'b0}] && iss.itcm_loaded[{addr[15:3], 1'b1}] && stored != expected)
      dkd_tb_pkg::fail($sformatf("i-tcm pair %08x holds codeword %019x before planting, model %019x", addr, stored,
                                 expected));
    itcm_pair_write(addr, stored ^ mask);
    iss.plant_itcm(addr, mask);
  endfunction

  // a single error in data bit `bit_index`, or a double error in it and the next bit
  function automatic void plant_dtcm_error(bit [31:0] addr, bit double_error, int bit_index = 5);
    bit [38:0] mask = 39'd1 << bit_index;
    if (double_error) mask |= 39'd1 << ((bit_index + 1) % 39);
    plant_dtcm(addr, mask);
  endfunction

  function automatic void plant_itcm_error(bit [31:0] addr, bit double_error, int bit_index = 40);
    bit [73:0] mask = 74'd1 << bit_index;
    if (double_error) mask |= 74'd1 << ((bit_index + 1) % 74);
    plant_itcm(addr, mask);
  endfunction

  // every d-tcm word that the model knows whole, and every i-tcm pair it has
  // loaded, holds the valid codeword of the model's data with the planted flips.
  // A correctable word may also be clean, because a flushed load or a fetch
  // ahead of the path may have read it and loaded the scrub
  int ecc_codewords_compared;

  task automatic compare_codewords();
    bit [38:0] stored;
    bit [38:0] expected;
    bit [73:0] pair;
    bit [73:0] pair_expected;
    ecc_codewords_compared = 0;
    for (int w = 0; w < DTCM_WORDS; w++) begin
      if (iss.dtcm_valid[w] != 4'hF) continue;
      stored = dtcm_ram_read(15'(w));
      expected = ecc_d_encode(iss.dtcm[w]);
      ecc_codewords_compared++;
      if (stored == expected) begin
        if (iss.d_flip.exists(15'(w)) && iss.d_kind(15'(w)) != 1)
          dkd_tb_pkg::fail($sformatf("d-tcm %08x: codeword %010x is clean, the model holds flips %010x",
                                     DTCM_BASE + 4 * w, stored, iss.d_flip[15'(w)]));
      end else if (!iss.d_flip.exists(15'(w)) || stored != (expected ^ iss.d_flip[15'(w)]))
        dkd_tb_pkg::fail($sformatf("d-tcm %08x: codeword %010x, expected %010x with flips %010x", DTCM_BASE + 4 * w,
                                   stored, expected, iss.d_flip.exists(15'(w)) ? iss.d_flip[15'(w)] : 39'h0));
    end
    for (int q = 0; q < ITCM_WORDS / 2; q++) begin
      if (!iss.itcm_loaded[2*q] || !iss.itcm_loaded[2*q+1]) continue;
      pair = itcm_pair_read(32'(8 * q));
      pair_expected = ecc_i_encode(iss.itcm[2*q], iss.itcm[2*q+1]);
      ecc_codewords_compared++;
      if (pair == pair_expected) begin
        if (iss.i_flip.exists(13'(q)) && iss.i_kind(13'(q)) != 1)
          dkd_tb_pkg::fail($sformatf("i-tcm pair %08x: codeword %019x is clean, the model holds flips %019x", 8 * q,
                                     pair, iss.i_flip[13'(q)]));
      end else if (!iss.i_flip.exists(13'(q)) || pair != (pair_expected ^ iss.i_flip[13'(q)]))
        dkd_tb_pkg::fail($sformatf("i-tcm pair %08x: codeword %019x, expected %019x with flips %019x", 8 * q, pair,
                                   pair_expected, iss.i_flip.exists(13'(q)) ? iss.i_flip[13'(q)] : 74'h0));
    end
    $display("ecc: %0d codewords compared with the model", ecc_codewords_compared);
  endtask

  // the error registers over apb, each judged by the model
  task automatic ecc_check_registers(string where = "");
    bit [31:0] data;
    bit [15:0] offsets[8] = '{16'h0200, 16'h0204, 16'h0208, 16'h020C, 16'h0210, 16'h0214, 16'h0218, 16'h021C};
    bit free;
    bit [31:0] expected;
    string err;
    foreach (offsets[i]) begin
      apb_read(offsets[i], data);
      expected = iss.sys_read(-1, offsets[i], free);
      err = free ? iss.ecc_read_check(offsets[i], data) : "";
      if (!free && data != expected) err = $sformatf(" %04x reads %08x, model %08x;", offsets[i], data, expected);
      if (offsets[i] == 16'h0204 && (ecc_corrected != (data[0] | data[2]) || ecc_uncorrected != (data[1] | data[3])))
        err = {err, $sformatf(" outputs corrected %0d uncorrected %0d with ECC_STATUS %x;", ecc_corrected,
                              ecc_uncorrected, data[3:0])};
      if (err != "") dkd_tb_pkg::fail({"ecc registers", where, ":", err});
    end
  endtask

  task automatic ecc_read_status(output bit [31:0] status);
    apb_read(16'h0204, status);
  endtask

  // the outputs follow the status: never set without a report the model allows,
  // and set a few cycles after a report the model knows of
  localparam int ECC_OUTPUT_SLACK = 8;
  longint ecc_must_since[2] = '{-1, -1};

  always @(posedge clk) begin
    bit [1:0] must;
    bit [1:0] may;
    if (iss != null && rst_n && dkd_tb_pkg::checking) begin
      must = {iss.ecc_must[1] | iss.ecc_must[3], iss.ecc_must[0] | iss.ecc_must[2]};
      may = {iss.ecc_may[1] | iss.ecc_may[3], iss.ecc_may[0] | iss.ecc_may[2]};
      if (ecc_corrected && !may[0]) dkd_tb_pkg::fail("ecc_corrected high with no correctable codeword to report");
      if (ecc_uncorrected && !may[1])
        dkd_tb_pkg::fail("ecc_uncorrected high with no uncorrectable codeword to report");
      for (int k = 0; k < 2; k++) begin
        if (!must[k]) ecc_must_since[k] = -1;
        else if (ecc_must_since[k] < 0) ecc_must_since[k] = dkd_tb_pkg::cycle;
        if (must[k] && !(k ? ecc_uncorrected : ecc_corrected) &&
            dkd_tb_pkg::cycle > ecc_must_since[k] + ECC_OUTPUT_SLACK)
          dkd_tb_pkg::fail($sformatf("%s low %0d cycles after a report the model knows of",
                                     k ? "ecc_uncorrected" : "ecc_corrected", dkd_tb_pkg::cycle - ecc_must_since[k]));
      end
    end else ecc_must_since = '{-1, -1};
  end

  // errors for the isolation runs: in image words of the d-tcm and lane pairs that
  // the primary never touched alone, kept clear of its fetch-ahead, and in the dma
  // traffic's windows, single and double in turn
  localparam int ECC_ISO_NEAR = 16;

  function automatic bit ecc_near_primary_fetch(int q);
    for (int d = -ECC_ISO_NEAR; d <= ECC_ISO_NEAR; d++)
      if (q + d >= 0 && iss.touched_i.exists(13'(q + d))) return 1;
    return 0;
  endfunction

  task automatic ecc_plant_isolation();
    int planted_d = 0;
    int planted_i = 0;
    int planted_dma = 0;
    int skip = 0;
    for (int w = 0; w < DTCM_WORDS && planted_d < 24; w++) begin
      if (iss.dtcm_valid[w] != 4'hF || iss.touched_d.exists(15'(w))) continue;
      if (skip++ % 7 != 0) continue;
      plant_dtcm_error(DTCM_BASE + 4 * w, planted_d[0], (5 * planted_d) % 39);
      planted_d++;
    end
    skip = 0;
    for (int q = 0; q < ITCM_WORDS / 2 && planted_i < 16; q++) begin
      if (!iss.itcm_loaded[2*q] || !iss.itcm_loaded[2*q+1] || ecc_near_primary_fetch(q)) continue;
      if (skip++ % 5 != 0) continue;
      plant_itcm_error(32'(8 * q), planted_i[0], (7 * planted_i) % 74);
      planted_i++;
    end
    for (int n = 0; n < 16; n++) begin
      plant_dtcm_error(write_lo + 32'h400 * n + 4 * n, n[0], (3 * n) % 39);
      plant_itcm_error(itcm_write_lo + 32'h100 * n, n[0], (11 * n) % 74);
      planted_dma += 2;
    end
    $display("ecc: errors planted in %0d image words of the d-tcm, %0d lane pairs of code or data and %0d words and pairs of the dma windows, none touched by the primary alone",
             planted_d, planted_i, planted_dma);
    if (planted_d == 0 || planted_i == 0) dkd_tb_pkg::fail("ecc: no word of the secondaries to plant an error in");
  endtask

  // random errors in the words of an image: single or double in d-tcm words, single
  // in i-tcm pairs, because a double error in a trap handler would trap for ever
  int ecc_random_count = 0;

  task automatic ecc_plant_random(int count);
    int d_words[$];
    int i_pairs[$];
    int pick;
    for (int w = 0; w < DTCM_WORDS; w++) if (iss.dtcm_valid[w] == 4'hF) d_words.push_back(w);
    for (int q = 0; q < ITCM_WORDS / 2; q++) if (iss.itcm_loaded[2*q] && iss.itcm_loaded[2*q+1]) i_pairs.push_back(q);
    for (int n = 0; n < count; n++) begin
      if (random_below(2) == 0 && d_words.size() != 0) begin
        pick = int'(random_below(d_words.size()));
        plant_dtcm_error(DTCM_BASE + 4 * d_words[pick], random_below(2) == 0, int'(random_below(38)));
        d_words.delete(pick);
      end else if (i_pairs.size() != 0) begin
        pick = int'(random_below(i_pairs.size()));
        plant_itcm_error(32'(8 * i_pairs[pick]), 0, int'(random_below(74)));
        i_pairs.delete(pick);
      end
    end
  endtask

  task automatic ecc_report_random();
    $display("ecc: %0d errors planted at random, %0d reports, %0d faults and %0d dropped stores in the model",
             ecc_random_count, iss.ecc_reports, iss.ecc_faults, iss.ecc_drops);
    ecc_check_registers(" at the end");
    compare_codewords();
    if (iss.ecc_reports == 0) dkd_tb_pkg::fail("ecc: no planted error was read");
  endtask
