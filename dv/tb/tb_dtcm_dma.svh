  // d-tcm windows of the dtcm_dma program
  localparam bit [31:0] DTCM_TABLE_LO = 32'h0002_0000;
  localparam bit [31:0] DTCM_TABLE_HI = 32'h0002_0800;
  localparam bit [31:0] DTCM_BURST_LO = 32'h0003_0000;
  localparam bit [31:0] DTCM_BURST_HI = 32'h0003_8000;
  localparam bit [31:0] DTCM_DEBUG_LO = 32'h0003_8000;
  localparam bit [31:0] DTCM_DEBUG_HI = 32'h0003_9000;
  localparam bit [31:0] ITCM_CODE_LO = 32'h0000_0000;
  localparam bit [31:0] ITCM_CODE_HI = 32'h0000_1000;
  localparam bit [31:0] DECERR_LO = 32'h0001_0000;
  localparam bit [31:0] DECERR_HI = 32'h0002_0000;
  localparam bit [31:0] ENTRY_FINISH = 32'h0000_0040;
  localparam bit [31:0] ENTRY_CHECK = 32'h0000_0050;

  // 512 words at one word a cycle, plus a fixed allowance
  localparam int RATE_LIMIT = 512 + 16;

  // A dma word wins its bank within three cycles while the primary is parked, because dma loses at
  // most twice in a row, and a partial word needs a read and a write. Five words may share the port
  // ahead of a beat or a debug word: the two of the beat itself, two of the other burst and one debug
  // word, taken between two burst words.
  localparam int WORD_LIMIT = 6;
  localparam int WAIT_LIMIT = 16 + 5 * WORD_LIMIT;

  // bank rams of the d-tcm, through the backdoor of the error checking tests
  function automatic bit [31:0] dtcm_ram_word(bit [31:0] addr);
    bit [38:0] word = dtcm_ram_read(addr[16:2]);
    return word[31:0];
  endfunction

  // d-tcm words of every write burst compared with the bank rams at its response
  bit dtcm_write_check = 0;
  bit write_open = 0;
  bit [31:0] write_addr;
  bit [7:0] write_len;
  bit [2:0] write_size;
  bit [1:0] write_burst;
  bit [63:0] write_data[$];
  bit [7:0] write_strb[$];
  bit [31:0] words_before[bit [31:0]];
  longint responses_checked = 0;
  longint words_checked = 0;
  longint partial_words_checked = 0;

  function automatic void open_write_check();
    bit [31:0] beat;
    bit [31:0] word;
    if (write_open) dkd_tb_pkg::fail($sformatf("write burst at %08x accepted before the response of %08x", s_axi_awaddr,
                                               write_addr));
    write_open = 1;
    write_addr = s_axi_awaddr;
    write_len = s_axi_awlen;
    write_size = (s_axi_awsize > 3'd3) ? 3'd3 : s_axi_awsize;
    write_burst = s_axi_awburst;
    words_before.delete();
    for (int n = 0; n <= int'(write_len); n++) begin
      beat = beat_addr(write_addr, write_len, write_size, write_burst, n);
      for (int half = 0; half < 2; half++) begin
        word = {beat[31:3], 3'b000} + 4 * half;
        if (region_of(word) == REGION_DTCM) words_before[word] = dtcm_ram_word(word);
      end
    end
  endfunction

  function automatic void close_write_check();
    bit [31:0] expected[bit [31:0]];
    bit [3:0] written[bit [31:0]];
    bit [31:0] beat;
    bit [15:0] lanes;
    bit [31:0] word;
    bit [31:0] seen;
    if (!write_open) begin
      dkd_tb_pkg::fail("write response with no write burst open");
      return;
    end
    write_open = 0;
    if (write_data.size() < int'(write_len) + 1) begin
      dkd_tb_pkg::fail($sformatf("write burst %08x of %0d beats answered after %0d beats", write_addr,
                                 int'(write_len) + 1, write_data.size()));
      return;
    end
    foreach (words_before[w]) begin
      expected[w] = words_before[w];
      written[w] = 4'h0;
    end
    for (int n = 0; n <= int'(write_len); n++) begin
      beat = beat_addr(write_addr, write_len, write_size, write_burst, n);
      lanes = beat_lanes(beat, write_size, 8) & write_strb[0];
      for (int b = 0; b < 8; b++) begin
        word = {beat[31:3], 3'b000} + 4 * (b / 4);
        if (!lanes[b] || !expected.exists(word)) continue;
        seen = expected[word];
        seen[8*(b%4)+:8] = write_data[0][8*b+:8];
        expected[word] = seen;
        written[word] = written[word] | 4'(1 << (b % 4));
      end
      void'(write_data.pop_front());
      void'(write_strb.pop_front());
    end
    foreach (expected[w]) begin
      seen = dtcm_ram_word(w);
      if (seen != expected[w])
        dkd_tb_pkg::fail($sformatf("d-tcm %08x at the response of burst %08x len %0d size %0d burst %0d: %08x, expected %08x (bytes written %b)",
                                   w, write_addr, write_len, write_size, write_burst, seen, expected[w], written[w]));
      words_checked++;
      if (written[w] != 4'h0 && written[w] != 4'hF) partial_words_checked++;
    end
    responses_checked++;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      write_open = 0;
      write_data.delete();
      write_strb.delete();
    end else if (dtcm_write_check) begin
      if (s_axi_awvalid && s_axi_awready) open_write_check();
      if (s_axi_wvalid && s_axi_wready) begin
        write_data.push_back(s_axi_wdata);
        write_strb.push_back(s_axi_wstrb);
      end
      if (s_axi_bvalid && s_axi_bready) close_write_check();
    end
  end

  // cycles in which the d-tcm holds off a dma word
  longint dma_wait_cycles = 0;

  always @(negedge clk) if (rst_n && u_dut.u_lsu.dtcm_dma_req && !u_dut.u_lsu.dtcm_dma_gnt) dma_wait_cycles++;

  // handshakes of the slave port, by cycle
  longint ar_cycle = 0;
  longint r_cycle = 0;
  longint rlast_cycle = 0;
  longint aw_cycle = 0;
  longint w_cycle = 0;
  longint wlast_cycle = 0;
  longint b_cycle = 0;
  int slave_reads_open = 0;
  longint reads_overlapped = 0;

  // the longest waits of bursts and debug words, checked when wait_check is set
  bit wait_check = 0;
  bit [31:0] debug_address = 0;
  int r_wait_worst = 0;
  int w_wait_worst = 0;
  int b_wait_worst = 0;
  int debug_wait_worst = 0;
  int debug_wait = 0;
  longint debug_words_timed = 0;
  longint debug_words_in_bursts = 0;

  function automatic void note_wait(string what, int cycles, ref int worst);
    if (cycles > worst) worst = cycles;
    if (wait_check && cycles > WAIT_LIMIT)
      dkd_tb_pkg::fail($sformatf("%s after %0d cycles, limit %0d", what, cycles, WAIT_LIMIT));
  endfunction

  always @(negedge clk) begin
    longint now;
    now = dkd_tb_pkg::cycle;
    if (!rst_n) slave_reads_open = 0;
    else begin
      if (s_axi_arvalid && s_axi_arready) begin
        ar_cycle = now;
        if (slave_reads_open != 0) reads_overlapped++;
        slave_reads_open++;
      end
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) slave_reads_open--;
      if (s_axi_rvalid && s_axi_rready) begin
        if (wait_check)
          note_wait($sformatf("read beat of the burst accepted at cycle %0d", ar_cycle),
                    int'(now - ((r_cycle > ar_cycle) ? r_cycle : ar_cycle)), r_wait_worst);
        r_cycle = now;
        if (s_axi_rlast) rlast_cycle = now;
      end
      if (s_axi_awvalid && s_axi_awready) aw_cycle = now;
      if (s_axi_wvalid && s_axi_wready) begin
        if (wait_check && aw_cycle > b_cycle)
          note_wait($sformatf("write beat of the burst accepted at cycle %0d", aw_cycle),
                    int'(now - ((w_cycle > aw_cycle) ? w_cycle : aw_cycle)), w_wait_worst);
        w_cycle = now;
        if (s_axi_wlast) wlast_cycle = now;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        if (wait_check)
          note_wait($sformatf("write response of the burst accepted at cycle %0d", aw_cycle),
                    int'(now - wlast_cycle), b_wait_worst);
        b_cycle = now;
      end

      // wait states of DBG_MEM_DATA
      if (s_apb_psel && s_apb_penable && s_apb_paddr == DBG_MEM_DATA) begin
        if (!s_apb_pready) debug_wait++;
        else begin
          if (wait_check) begin
            note_wait($sformatf("debug %s of %08x", s_apb_pwrite ? "write" : "read", debug_address), debug_wait,
                      debug_wait_worst);
            debug_words_timed++;
            if (u_dma.read_busy || u_dma.write_busy) debug_words_in_bursts++;
          end
          debug_wait = 0;
        end
      end
    end
  end

  always @(negedge clk)
    if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == DBG_MEM_ADDR)
      debug_address = s_apb_pwdata & ~32'h3;

  // random bursts into a window: INCR of 1 to 256 beats, WRAP of 2 to 16, FIXED of 1 to 16
  task automatic window_burst(bit [31:0] lo, bit [31:0] hi, output bit [31:0] addr, output bit [7:0] len,
                              output bit [2:0] size, output bit [1:0] burst);
    int unsigned bytes;
    int unsigned room;
    size = 3'(random_below(4));
    bytes = 1 << size;
    burst = 2'(random_below(3));
    addr = lo + (random_below(hi - lo) & ~(bytes - 1));
    case (burst)
      BURST_WRAP: len = 8'((2 << random_below(4)) - 1);
      BURST_FIXED: len = 8'(random_below(16));
      default: begin
        len = 8'(random_below(4) == 0 ? 255 - random_below(16) : random_below(256));
        room = (4096 - (addr & 32'hFFF)) / bytes;
        if (room > (hi - addr) / bytes) room = (hi - addr) / bytes;
        if (int'(len) + 1 > room) len = 8'(room - 1);
      end
    endcase
  endtask

  // strobes of the beat's lanes, a random part of them in one beat of three
  function automatic bit [7:0] random_strobes(bit [31:0] beat, bit [2:0] size);
    bit [7:0] lanes = 8'(beat_lanes(beat, size, 8));
    return (random_below(3) == 0) ? lanes & 8'(next_random(rng)) : lanes;
  endfunction

  task automatic model_write_burst(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                   bit [63:0] data[$], bit [7:0] strb[$]);
    bit [31:0] beat;
    bit [15:0] lanes;
    for (int n = 0; n <= int'(len); n++) begin
      beat = beat_addr(addr, len, size, burst, n);
      lanes = beat_lanes(beat, size, 8) & strb[n];
      void'(iss.ecc_dma_beat(beat, data[n], lanes[7:0]));
    end
  endtask

  bit dtcm_traffic_on = 0;
  int dtcm_traffic_busy = 0;
  longint dtcm_write_bursts = 0;

  task automatic dtcm_burst_writer();
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    dtcm_traffic_busy++;
    while (dtcm_traffic_on) begin
      window_burst(DTCM_BURST_LO, DTCM_BURST_HI, addr, len, size, burst);
      data.delete();
      strb.delete();
      for (int n = 0; n <= int'(len); n++) begin
        data.push_back({next_random(rng), next_random(rng)});
        strb.push_back(random_strobes(beat_addr(addr, len, size, burst, n), size));
      end
      u_dma.write_burst(4'(random_below(16)), addr, len, size, burst, data, strb, resp, ok);
      if (!ok || resp != RESP_OKAY)
        dkd_tb_pkg::fail($sformatf("dma write %08x len %0d size %0d burst %0d: ok %0d resp %0d", addr, len, size,
                                   burst, ok, resp));
      model_write_burst(addr, len, size, burst, data, strb);
      dtcm_write_bursts++;
    end
    dtcm_traffic_busy--;
  endtask

  // back-to-back reads of the i-tcm code, the d-tcm table and the hole between the tcms
  longint read_streams = 0;
  longint read_beats[3];
  longint read_bytes_compared[3];
  string read_region_name[3] = '{"i-tcm", "d-tcm", "decerr"};

  task automatic dtcm_burst_reader(int streams = -1);
    bit [3:0] id[$];
    bit [31:0] addr[$];
    bit [7:0] len[$];
    bit [2:0] size[$];
    bit [1:0] burst[$];
    int region[$];
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit [31:0] one_addr;
    bit [7:0] one_len;
    bit [2:0] one_size;
    bit [1:0] one_burst;
    bit [31:0] beat;
    bit [15:0] lanes;
    bit [31:0] word;
    bit [31:0] byte_addr;
    int index;
    int count;
    dtcm_traffic_busy++;
    while (streams < 0 ? dtcm_traffic_on : read_streams < streams) begin
      id.delete();
      addr.delete();
      len.delete();
      size.delete();
      burst.delete();
      region.delete();
      count = 2 + int'(random_below(4));
      for (int k = 0; k < count; k++) begin
        region.push_back(int'(random_below(3)));
        case (region[k])
          0: window_burst(ITCM_CODE_LO, ITCM_CODE_HI, one_addr, one_len, one_size, one_burst);
          1: window_burst(DTCM_TABLE_LO, DTCM_TABLE_HI, one_addr, one_len, one_size, one_burst);
          default: window_burst(DECERR_LO, DECERR_HI, one_addr, one_len, one_size, one_burst);
        endcase
        id.push_back((random_below(2) != 0) ? 4'h2 : 4'h9);
        addr.push_back(one_addr);
        len.push_back(one_len);
        size.push_back(one_size);
        burst.push_back(one_burst);
      end
      u_dma.read_bursts(id, addr, len, size, burst, data, resp, ok);
      if (!ok) dkd_tb_pkg::fail($sformatf("dma reads from %08x cut short", addr[0]));
      index = 0;
      foreach (addr[k]) begin
        for (int n = 0; n <= int'(len[k]); n++) begin
          beat = beat_addr(addr[k], len[k], size[k], burst[k], n);
          lanes = beat_lanes(beat, size[k], 8);
          read_beats[region[k]]++;
          if (region[k] == 2) begin
            if (resp[index] != RESP_DECERR)
              dkd_tb_pkg::fail($sformatf("dma read %0d of stream %0d at %08x, beat %0d: resp %0d, expected DECERR", k,
                                         read_streams, addr[k], n, resp[index]));
          end else begin
            if (resp[index] != RESP_OKAY)
              dkd_tb_pkg::fail($sformatf("dma read %0d of stream %0d at %08x, beat %0d: resp %0d", k, read_streams,
                                         addr[k], n, resp[index]));
            for (int b = 0; b < 8; b++) begin
              byte_addr = {beat[31:3], 3'b000} + b;
              if (!lanes[b] || !known_byte(byte_addr)) continue;
              word = iss.read_word({byte_addr[31:2], 2'b00});
              read_bytes_compared[region[k]]++;
              if (data[index][8*b+:8] != word[8*(b%4)+:8])
                dkd_tb_pkg::fail($sformatf("dma read %0d of stream %0d at %08x len %0d size %0d burst %0d, beat %0d byte %08x: %02x, expected %02x",
                                           k, read_streams, addr[k], len[k], size[k], burst[k], n, byte_addr,
                                           data[index][8*b+:8], word[8*(b%4)+:8]));
            end
          end
          index++;
        end
      end
      read_streams++;
    end
    dtcm_traffic_busy--;
  endtask

  task automatic start_dtcm_traffic();
    dtcm_traffic_on = 1;
    fork
      dtcm_burst_writer();
      dtcm_burst_reader();
    join_none
    tick();
  endtask

  task automatic stop_dtcm_traffic();
    phase = "draining d-tcm dma traffic";
    dtcm_traffic_on = 0;
    while (dtcm_traffic_busy != 0) tick();
  endtask

  function automatic void require(bit condition, string message);
    if (!condition) dkd_tb_pkg::fail(message);
  endfunction

  function automatic void report_write_checks(int min_bursts, bit partial = 1);
    $display("d-tcm write responses: %0d bursts checked against the bank rams, %0d words, %0d of them partly written",
             responses_checked, words_checked, partial_words_checked);
    $display("d-tcm dma: %0d cycles with a dma word held off", dma_wait_cycles);
    require(responses_checked >= min_bursts, $sformatf("%0d d-tcm write bursts checked, at least %0d required",
                                                       responses_checked, min_bursts));
    require(!partial || partial_words_checked != 0, "no partly written d-tcm word checked at a write response");
  endfunction

  // the dtcm_dma program on every context, with random bursts into its free window and reads of its
  // code, its table and the hole between the tcms
  task automatic test_dtcm_traffic();
    reset_halted(8);
    reset_register_checks();
    load_image(image_path);
    if (backpressure) u_dma.configure(dkd_tb_pkg::seed + 1, 20, 50);
    else u_dma.configure(dkd_tb_pkg::seed + 1, 0, 100);
    dkd_tb_pkg::checking = 1;
    dtcm_write_check = 1;
    start_dtcm_traffic();
    start_context(0, boot_addr);
    start_secondaries();
    wait_end();
    halt_all();
    stop_dtcm_traffic();
    final_checks();
    report_write_checks(20);
    $display("d-tcm dma reads: %0d back-to-back streams, %0d addresses accepted while an earlier burst had beats to come",
             read_streams, reads_overlapped);
    for (int r = 0; r < 3; r++) begin
      $display("  %s: %0d beats, %0d bytes compared", read_region_name[r], read_beats[r], read_bytes_compared[r]);
      require(read_beats[r] != 0, $sformatf("no %s beat read", read_region_name[r]));
      require(r == 2 || read_bytes_compared[r] != 0, $sformatf("no %s byte compared", read_region_name[r]));
    end
    require(dma_wait_cycles != 0, "no dma word waited for a d-tcm bank");
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask

  // the context parked in WFI is halted and sent to the test end
  task automatic finish_parked();
    for (int c = 0; c < NCTX; c++) if (iss.state[c] != ST_FREE) dbg_stop(c);
    dbg_set_pc(0, ENTRY_FINISH);
    dbg_resume(0);
    wait_end();
    halt_all();
    final_checks();
  endtask

  // 256-beat bursts of full 64-bit beats with the primary parked in WFI
  task automatic test_dtcm_rate();
    bit [31:0] addr;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit ok;
    int write_worst = 0;
    int read_worst = 0;
    int cycles;
    reset_halted(8);
    load_image(image_path);
    u_dma.configure(dkd_tb_pkg::seed + 1, 0, 100);
    dkd_tb_pkg::checking = 1;
    dtcm_write_check = 1;
    start_context(0, boot_addr);
    repeat (100) tick();
    host_expect(16'h0010, 32'h0000_7777, 32'h0000_0003);

    for (int i = 0; i < 8; i++) begin
      addr = DTCM_BURST_LO + 32'h800 * random_below(16);
      data.delete();
      strb.delete();
      for (int n = 0; n < 256; n++) begin
        data.push_back({next_random(rng), next_random(rng)});
        strb.push_back(8'hFF);
      end
      u_dma.write_burst(4'(i), addr, 8'd255, 3'd3, BURST_INCR, data, strb, resp, ok, 1'b1);
      require(ok && resp == RESP_OKAY, $sformatf("rate write at %08x: ok %0d resp %0d", addr, ok, resp));
      model_write_burst(addr, 8'd255, 3'd3, BURST_INCR, data, strb);
      cycles = int'(b_cycle - aw_cycle);
      if (cycles > write_worst) write_worst = cycles;
      require(cycles <= RATE_LIMIT, $sformatf("256-beat write at %08x answered %0d cycles after its address, limit %0d",
                                              addr, cycles, RATE_LIMIT));

      u_dma.read_burst(4'(i), addr, 8'd255, 3'd3, BURST_INCR, rdata, rresp, ok, 1'b1);
      require(ok && rdata.size() == 256, $sformatf("rate read at %08x cut short", addr));
      cycles = int'(rlast_cycle - ar_cycle);
      if (cycles > read_worst) read_worst = cycles;
      require(cycles <= RATE_LIMIT, $sformatf("256-beat read at %08x took %0d cycles after its address, limit %0d",
                                              addr, cycles, RATE_LIMIT));
      foreach (rdata[n])
        if (rresp[n] != RESP_OKAY || rdata[n] != data[n])
          dkd_tb_pkg::fail($sformatf("rate read at %08x beat %0d: %016x resp %0d, expected %016x", addr, n, rdata[n],
                                     rresp[n], data[n]));
    end
    $display("d-tcm rate: 256-beat write answered after at most %0d cycles, read ended after at most %0d (limit %0d)",
             write_worst, read_worst, RATE_LIMIT);
    report_write_checks(8, 0);
    finish_parked();
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask
