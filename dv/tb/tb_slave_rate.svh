  // slave bursts of 256 beats timed beat by beat, context 0 halted and nothing fetching
  localparam bit [31:0] RATE_ITCM_ADDR = 32'h0000_2000;
  localparam bit [31:0] RATE_DTCM_ADDR = 32'h0002_2000;
  localparam int RATE_BEATS = 256;

  // The Interface document gives no first-beat latency. With its bank free an I-TCM pair is answered
  // three cycles after its grant and a D-TCM word two, and one cycle each is allowed for the slave's
  // address or data register, its request into the tcm and its response queue. The same bound is
  // applied from the last W beat to B.
  localparam int RATE_SLAVE_STAGES = 3;

  function automatic int rate_first_limit(bit [31:0] addr, bit [2:0] size);
    if (region_of(addr) == REGION_ITCM) return 3 + RATE_SLAVE_STAGES;
    return 2 + ((size == 3'd3) ? 1 : 0) + RATE_SLAVE_STAGES;
  endfunction

  // one pair access a beat in the i-tcm, one word a cycle in the d-tcm
  function automatic int rate_cycles_per_beat(bit [31:0] addr, bit [2:0] size);
    if (region_of(addr) == REGION_ITCM) return 1;
    return (size == 3'd3) ? 2 : 1;
  endfunction

  // handshakes of the slave port, with the ready and valid holds the timing relies on
  longint rate_ar_cycle = 0;
  longint rate_aw_cycle = 0;
  longint rate_b_cycle = 0;
  longint rate_r_cycles[$];
  longint rate_w_cycles[$];
  int rate_rready_low = 0;
  int rate_wvalid_low = 0;
  bit rate_read_open = 0;
  bit rate_write_open = 0;

  always @(negedge clk)
    if (rst_n) begin
      if (rate_read_open && !s_axi_rready) rate_rready_low++;
      if (rate_write_open && !s_axi_wvalid) rate_wvalid_low++;
      if (s_axi_arvalid && s_axi_arready) begin
        rate_ar_cycle = dkd_tb_pkg::cycle;
        rate_read_open = 1;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        rate_r_cycles.push_back(dkd_tb_pkg::cycle);
        if (s_axi_rlast) rate_read_open = 0;
      end
      if (s_axi_awvalid && s_axi_awready) rate_aw_cycle = dkd_tb_pkg::cycle;
      if (s_axi_wvalid && s_axi_wready) begin
        rate_w_cycles.push_back(dkd_tb_pkg::cycle);
        rate_write_open = !s_axi_wlast;
      end
      if (s_axi_bvalid && s_axi_bready) rate_b_cycle = dkd_tb_pkg::cycle;
    end

  // timing faults are collected, so that every burst is measured before the run stops
  string rate_faults[$];

  // beat n is due at most n * per_beat cycles after the first beat
  function automatic void judge_beats(string what, longint start, longint beats[$], int first_limit, int per_beat);
    int span;
    int late = -1;
    if (beats.size() != RATE_BEATS) begin
      rate_faults.push_back($sformatf("%s: %0d beats seen, %0d expected", what, beats.size(), RATE_BEATS));
      return;
    end
    span = int'(beats[RATE_BEATS-1] - beats[0]);
    for (int n = 1; n < RATE_BEATS && late < 0; n++) if (beats[n] > beats[0] + n * per_beat) late = n;
    $display("slave_rate: %s: first beat %0d cycles after the address, last %0d, %0.2f cycles a beat (expected %0d)",
             what, beats[0] - start, beats[RATE_BEATS-1] - start, real'(span) / (RATE_BEATS - 1), per_beat);
    if (beats[0] - start > first_limit)
      rate_faults.push_back($sformatf("%s: first beat %0d cycles after the address, limit %0d", what,
                                      beats[0] - start, first_limit));
    if (late >= 0)
      rate_faults.push_back($sformatf("%s: %0.2f cycles a beat, expected %0d. Last beat %0d cycles after the first, limit %0d, first late beat %0d at cycle %0d",
                                      what, real'(span) / (RATE_BEATS - 1), per_beat, span,
                                      (RATE_BEATS - 1) * per_beat, late, beats[late]));
  endfunction

  task automatic rate_read(string what, bit [31:0] addr, bit [2:0] size);
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit [31:0] beat;
    bit [15:0] lanes;
    bit [31:0] word;
    bit [31:0] byte_addr;
    phase = what;
    rate_r_cycles.delete();
    rate_rready_low = 0;
    u_dma.read_burst(4'h3, addr, 8'(RATE_BEATS - 1), size, BURST_INCR, data, resp, ok, 1'b1);
    require(ok && data.size() == RATE_BEATS, $sformatf("%s cut short after %0d beats", what, data.size()));
    require(rate_rready_low == 0, $sformatf("%s: rready low in %0d cycles", what, rate_rready_low));

    // every byte against the model
    foreach (data[n]) begin
      beat = beat_addr(addr, 8'(RATE_BEATS - 1), size, BURST_INCR, n);
      lanes = beat_lanes(beat, size, 8);
      if (resp[n] != RESP_OKAY) dkd_tb_pkg::fail($sformatf("%s beat %0d answered %0d", what, n, resp[n]));
      for (int b = 0; b < 8; b++) begin
        if (!lanes[b]) continue;
        byte_addr = {beat[31:3], 3'b000} + b;
        require(known_byte(byte_addr), $sformatf("%s: byte %08x not loaded", what, byte_addr));
        word = iss.read_word({byte_addr[31:2], 2'b00});
        if (data[n][8*b+:8] != word[8*(b%4)+:8])
          dkd_tb_pkg::fail($sformatf("%s beat %0d byte %08x: %02x, expected %02x", what, n, byte_addr,
                                     data[n][8*b+:8], word[8*(b%4)+:8]));
      end
    end

    judge_beats(what, rate_ar_cycle, rate_r_cycles, rate_first_limit(addr, size), rate_cycles_per_beat(addr, size));
  endtask

  task automatic rate_write(string what, bit [31:0] addr);
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    int limit = rate_first_limit(addr, 3'd3);
    int per_beat = rate_cycles_per_beat(addr, 3'd3);
    phase = what;
    for (int n = 0; n < RATE_BEATS; n++) begin
      data.push_back({next_random(rng), next_random(rng)});
      strb.push_back(8'hFF);
    end
    rate_w_cycles.delete();
    rate_wvalid_low = 0;
    rate_b_cycle = 0;
    u_dma.write_burst(4'h5, addr, 8'(RATE_BEATS - 1), 3'd3, BURST_INCR, data, strb, resp, ok, 1'b1);
    require(ok && resp == RESP_OKAY, $sformatf("%s: ok %0d resp %0d", what, ok, resp));
    require(rate_wvalid_low == 0, $sformatf("%s: wvalid low in %0d cycles", what, rate_wvalid_low));
    for (int n = 0; n < RATE_BEATS; n++)
      void'(iss.ecc_dma_beat(beat_addr(addr, 8'(RATE_BEATS - 1), 3'd3, BURST_INCR, n), data[n], strb[n]));

    // a w beat is taken with its address register and request, so no answer latency before the first
    judge_beats(what, rate_aw_cycle, rate_w_cycles, RATE_SLAVE_STAGES, per_beat);
    if (rate_w_cycles.size() == RATE_BEATS) begin
      $display("slave_rate: %s: response %0d cycles after the last beat, %0d after the address", what,
               rate_b_cycle - rate_w_cycles[RATE_BEATS-1], rate_b_cycle - rate_aw_cycle);
      if (rate_b_cycle - rate_w_cycles[RATE_BEATS-1] > limit)
        rate_faults.push_back($sformatf("%s: response %0d cycles after the last beat, limit %0d", what,
                                        rate_b_cycle - rate_w_cycles[RATE_BEATS-1], limit));
    end
  endtask

  task automatic test_slave_rate();
    bit [31:0] words[bit [31:0]];
    reset_halted(8);
    dkd_tb_pkg::checking = 1;

    // known data in both windows
    for (int w = 0; w < 2 * RATE_BEATS; w++) begin
      words[RATE_ITCM_ADDR+4*w] = next_random(rng);
      words[RATE_DTCM_ADDR+4*w] = next_random(rng);
    end
    load_words(words);
    u_dma.configure(dkd_tb_pkg::seed + 1, 0, 100);
    repeat (16) tick();

    rate_read("i-tcm read size 3", RATE_ITCM_ADDR, 3'd3);
    rate_read("i-tcm read size 2", RATE_ITCM_ADDR, 3'd2);
    rate_read("d-tcm read size 3", RATE_DTCM_ADDR, 3'd3);
    rate_read("d-tcm read size 2", RATE_DTCM_ADDR, 3'd2);

    rate_write("i-tcm write size 3", RATE_ITCM_ADDR);
    rate_write("d-tcm write size 3", RATE_DTCM_ADDR);

    // the written data read back
    rate_read("i-tcm read size 3 after the write", RATE_ITCM_ADDR, 3'd3);
    rate_read("d-tcm read size 3 after the write", RATE_DTCM_ADDR, 3'd3);
    compare_codewords();

    foreach (rate_faults[i]) dkd_tb_pkg::fail(rate_faults[i]);
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask
