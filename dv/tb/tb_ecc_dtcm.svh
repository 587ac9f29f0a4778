  // d-tcm error checking tests: every reader with a single and a double error,
  // loads forwarded from the store buffer, read-modify-write order and initialization

  // words of the data block and what each one holds
  localparam int EW_PLOAD_S = 0;
  localparam int EW_PLOAD_D = 1;
  localparam int EW_PCHECK_S = 2;
  localparam int EW_PCHECK_D = 3;
  localparam int EW_PLR_S = 5;
  localparam int EW_PLR_D = 6;
  localparam int EW_PDRAIN_S = 7;
  localparam int EW_PDRAIN_D = 8;
  localparam int EW_SLOAD_S = 16;
  localparam int EW_SLOAD_D = 17;
  localparam int EW_SDRAIN_S = 18;
  localparam int EW_SDRAIN_D = 19;
  localparam int EW_SLR_D = 20;
  localparam int EW_DMA_READ_S = 24;
  localparam int EW_DMA_READ_D = 25;
  localparam int EW_DMA_WRITE_S = 26;
  localparam int EW_DMA_WRITE_D = 27;
  localparam int EW_DBG_READ_S = 28;
  localparam int EW_DBG_READ_D = 29;
  localparam int EW_DBG_WRITE_S = 30;
  localparam int EW_DBG_WRITE_D = 31;
  localparam int EW_DBG_FULL_D = 32;

  function automatic bit [31:0] ew(int index);
    return ECC_DATA + 4 * index;
  endfunction

  // primary: loads, lr.w and partial drains, then BUSERR read and cleared
  function automatic void ecc_readers_primary();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_op(lw(5, 10, 4 * EW_PLOAD_S));
    ecc_op(lw(6, 10, 4 * EW_PLOAD_D));
    ecc_op(lw(7, 10, 4 * EW_PCHECK_S));
    ecc_op(lw(11, 10, 4 * EW_PCHECK_D));
    ecc_op(lw(12, 10, 4 * EW_PLOAD_S));
    ecc_op(lbu(13, 10, 4 * EW_PLOAD_D + 1));
    ecc_pkt(addi(15, 10, 4 * EW_PLR_S), addi(16, 10, 4 * EW_PLR_D));
    ecc_op(lr_w(14, 15));
    ecc_op(lr_w(17, 16));
    ecc_pkt(addi(9, 0, 16'h5A));
    ecc_op(sb(9, 10, 4 * EW_PDRAIN_S + 2));
    ecc_op(sb(9, 10, 4 * EW_PDRAIN_D + 1));
    ecc_op(fence());
    ecc_op(lw(18, 10, 4 * EW_PDRAIN_S));
    ecc_op(lw(19, 31, 8));
    ecc_op(lw(20, 31, 12));
    ecc_op(sw(27, 31, 8));
    ecc_op(fence());
    ecc_op(lw(19, 31, 8));
    ecc_op(lw(22, 31, 32'h204));
    ecc_op(lw(23, 31, 32'h208));
    ecc_op(lw(24, 31, 32'h210));
    ecc_finish_primary(4'b0010);
  endfunction

  // secondary: the same readers on words of its own
  function automatic void ecc_readers_secondary();
    ecc_org(32'h800);
    ecc_prologue();
    ecc_op(lw(5, 10, 4 * EW_SLOAD_S));
    ecc_op(lw(6, 10, 4 * EW_SLOAD_D));
    ecc_pkt(addi(9, 0, 16'h733), addi(16, 10, 4 * EW_SLR_D));
    ecc_op(sh(9, 10, 4 * EW_SDRAIN_S));
    ecc_op(sh(9, 10, 4 * EW_SDRAIN_D + 2));
    ecc_op(lr_w(17, 16));
    ecc_op(fence());
    ecc_op(lw(7, 10, 4 * EW_SDRAIN_S));
    ecc_op(lw(11, 10, 4 * EW_SLOAD_S));
    ecc_op(lw(19, 31, 8));
    ecc_finish_secondary(1);
  endfunction

  task automatic ecc_plant_pair(int single_word, int double_word, int bit_index = 5);
    plant_dtcm_error(ew(single_word), 0, bit_index);
    plant_dtcm_error(ew(double_word), 1, bit_index);
  endtask

  task automatic test_ecc_dtcm_readers();
    bit [31:0] secondary_pc[NCTX] = '{0, 32'h800, 0, 0};
    bit [31:0] data;
    ecc_program_reset();
    ecc_handler();
    ecc_readers_primary();
    ecc_readers_secondary();
    for (int i = 0; i < 40; i++) ecc_data(i, ecc_pattern(i));
    ecc_load();
    ecc_plant_pair(EW_PLOAD_S, EW_PLOAD_D);
    plant_dtcm(ew(EW_PCHECK_S), 39'd1 << 35);
    plant_dtcm(ew(EW_PCHECK_D), 39'd3 << 33);
    ecc_plant_pair(EW_PLR_S, EW_PLR_D, 31);
    ecc_plant_pair(EW_PDRAIN_S, EW_PDRAIN_D, 17);
    ecc_plant_pair(EW_SLOAD_S, EW_SLOAD_D, 0);
    ecc_plant_pair(EW_SDRAIN_S, EW_SDRAIN_D, 20);
    plant_dtcm_error(ew(EW_SLR_D), 1, 37);
    ecc_plant_pair(EW_DMA_READ_S, EW_DMA_READ_D, 9);
    ecc_plant_pair(EW_DMA_WRITE_S, EW_DMA_WRITE_D, 26);
    ecc_plant_pair(EW_DBG_READ_S, EW_DBG_READ_D, 3);
    ecc_plant_pair(EW_DBG_WRITE_S, EW_DBG_WRITE_D, 12);
    plant_dtcm_error(ew(EW_DBG_FULL_D), 1, 30);
    ecc_start(secondary_pc);
    wait_end();
    halt_all();

    // dma and debug readers with the contexts halted
    checked_read(ew(EW_DMA_READ_S), 8'd0, 3'd2, BURST_INCR, 400);
    checked_read(ew(EW_DMA_READ_D), 8'd0, 3'd2, BURST_INCR, 400);
    checked_read(ew(EW_DMA_READ_S) & ~32'h7, 8'd1, 3'd3, BURST_INCR, 400);
    ecc_dma_write(ew(EW_DMA_WRITE_S), 64'h0000_00A5_0000_00A5, 8'h11);
    ecc_dma_write(ew(EW_DMA_WRITE_D), 64'h0000_A500_0000_A500, 8'h22);
    dbg_mem_read(ew(EW_DBG_READ_S), data);
    dbg_mem_read(ew(EW_DBG_READ_D), data);
    dbg_mem_write(ew(EW_DBG_WRITE_S), 32'h00C3_0000, 4'b0100);
    dbg_mem_write(ew(EW_DBG_WRITE_D), 32'h00C3_0000, 4'b0100);
    dbg_mem_write(ew(EW_DBG_FULL_D), 32'h1234_5678, 4'b1111);
    dbg_mem_read(ew(EW_DBG_WRITE_S), data);
    dbg_mem_read(ew(EW_DBG_FULL_D), data);
    ecc_finish();
  endtask

  // review case E2: store then load of an erroneous word, the load's bytes all
  // forwarded or not, on the primary and on a secondary
  function automatic void ecc_forward_body(int first, int tag);
    ecc_pkt(addi(9, 0, 16'h22 + tag), addi(8, 0, 16'h3C + tag));
    ecc_op(sw(9, 10, 4 * first));
    ecc_op(lw(5, 10, 4 * first));
    ecc_op(sw(9, 10, 4 * (first + 1)));
    ecc_op(lw(6, 10, 4 * (first + 1)));
    ecc_op(sb(8, 10, 4 * (first + 2) + 1));
    ecc_op(lw(7, 10, 4 * (first + 2)));
    ecc_op(sb(8, 10, 4 * (first + 3) + 1));
    ecc_op(lw(11, 10, 4 * (first + 3)));
    ecc_op(sh(8, 10, 4 * (first + 4) + 2));
    ecc_op(lh(12, 10, 4 * (first + 4) + 2));
    ecc_op(sh(8, 10, 4 * (first + 5)));
    ecc_op(lh(13, 10, 4 * (first + 5)));
    ecc_op(fence());
    for (int i = 0; i < 6; i++) ecc_op(lw(14 + i, 10, 4 * (first + i)));
    ecc_op(lw(20, 31, 8));
  endfunction

  task automatic test_ecc_dtcm_forward();
    bit [31:0] secondary_pc[NCTX] = '{0, 32'h800, 0, 0};
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_forward_body(0, 0);
    ecc_op(sw(27, 31, 8));
    ecc_finish_primary(4'b0010);
    ecc_org(32'h800);
    ecc_prologue();
    ecc_forward_body(8, 1);
    ecc_finish_secondary(1);
    for (int i = 0; i < 16; i++) ecc_data(i, 32'h0000_0011 | (32'(i) << 24));
    ecc_load();
    for (int base = 0; base < 16; base += 8) begin
      plant_dtcm_error(ew(base), 0, 4);
      plant_dtcm_error(ew(base + 1), 1, 4);
      plant_dtcm_error(ew(base + 2), 0, 21);
      plant_dtcm_error(ew(base + 3), 1, 21);
      plant_dtcm_error(ew(base + 4), 1, 18);
      plant_dtcm_error(ew(base + 5), 1, 0);
    end
    ecc_start(secondary_pc);
    ecc_finish();
  endtask

  // review case E3: read-modify-writes of one codeword back to back
  task automatic test_ecc_dtcm_rmw();
    bit [31:0] secondary_pc[NCTX] = '{0, 32'h800, 0, 0};
    bit [31:0] data;
    bit [63:0] beats[$];
    bit [7:0] strobes[$];
    bit [1:0] resp;
    bit ok;
    ecc_program_reset();
    ecc_handler();
    for (int c = 0; c < 2; c++) begin
      ecc_org(c == 0 ? 32'h100 : 32'h800);
      ecc_prologue(ECC_DATA + 32'h100 * c);
      ecc_pkt(addi(5, 0, 16'h11), addi(6, 0, 16'h22), OP_NOP, OP_NOP);
      ecc_pkt(addi(7, 0, 16'h33), addi(8, 0, 16'h44), OP_NOP, sb(5, 10, 0));
      ecc_op(sb(6, 10, 1));
      ecc_op(sb(7, 10, 2));
      ecc_op(sb(8, 10, 3));
      ecc_op(sb(5, 10, 4));
      ecc_op(sh(6, 10, 6));
      ecc_op(sb(7, 10, 5));
      ecc_op(sh(8, 10, 8));
      ecc_op(sh(5, 10, 10));
      ecc_op(sb(6, 10, 8));
      ecc_op(fence());
      for (int i = 0; i < 3; i++) ecc_op(lw(11 + i, 10, 4 * i));
      if (c == 0) ecc_finish_primary(4'b0010);
      else ecc_finish_secondary(1);
    end
    for (int c = 0; c < 2; c++) for (int i = 0; i < 8; i++) ecc_data(64 * c + i, ecc_pattern(i));
    ecc_load();
    plant_dtcm_error(ECC_DATA + 4, 0, 13);
    plant_dtcm_error(ECC_DATA + 32'h104, 0, 36);
    ecc_start(secondary_pc);
    wait_end();
    halt_all();

    // a byte-wide dma burst into one d-tcm word, over a single error
    plant_dtcm_error(ECC_DATA + 32'h200, 0, 7);
    ecc_words.delete();
    beats = '{64'h0000_0000_0000_0081, 64'h0000_0000_0000_8200, 64'h0000_0000_0083_0000, 64'h0000_0000_8400_0000};
    strobes = '{8'h01, 8'h02, 8'h04, 8'h08};
    u_dma.write_burst(4'h7, ECC_DATA + 32'h200, 8'd3, 3'd0, BURST_INCR, beats, strobes, resp, ok);
    if (!ok || resp != RESP_OKAY) dkd_tb_pkg::fail($sformatf("byte burst into one d-tcm word: ok %0d resp %0d", ok, resp));
    foreach (beats[n]) void'(iss.ecc_dma_beat(ECC_DATA + 32'h200 + n, beats[n], strobes[n]));
    checked_read(ECC_DATA + 32'h200, 8'd0, 3'd2, BURST_INCR, 400);

    // a debug write meeting a byte-wide dma burst into the same word, on other bytes
    for (int round = 0; round < 8; round++) begin
      bit [31:0] word = ECC_DATA + 32'h240 + 4 * round;
      if (round[0]) plant_dtcm_error(word, 0, 2 + round);
      beats = '{64'h0000_0000_0000_0000 | (64'(8'hA0 + round) << (32 * word[2])),
                64'(8'hB0 + round) << (32 * word[2] + 8)};
      strobes = '{8'h01 << (4 * word[2]), 8'h02 << (4 * word[2])};
      fork
        begin
          repeat (round) tick();
          u_dma.write_burst(4'h8, word, 8'd1, 3'd0, BURST_INCR, beats, strobes, resp, ok);
          if (!ok || resp != RESP_OKAY)
            dkd_tb_pkg::fail($sformatf("byte burst beside a debug write at %08x: ok %0d resp %0d", word, ok, resp));
        end
        dbg_mem_write(word, 32'hD700_0000 | (32'(round) << 16), 4'b1100);
      join
      foreach (beats[n]) void'(iss.ecc_dma_beat(word + n, beats[n], strobes[n]));
      dbg_mem_read(word, data);
      checked_read(word, 8'd0, 3'd2, BURST_INCR, 400);
    end
    ecc_check_registers(" at the end");
    final_checks();
    compare_codewords();
  endtask

  // review case E1: partial writes into words never written report an
  // uncorrectable error, and do not once the word was walked or written whole
  function automatic int ecc_find_garbage(int from, int avoid = -1);
    for (int w = from; w < from + 4096; w++)
      if (w != avoid && ecc_d_kind(dtcm_ram_read(15'(w))) == 2) return w;
    dkd_tb_pkg::fail("no uncorrectable word in the unwritten d-tcm");
    return from;
  endfunction

  task automatic test_ecc_dtcm_init();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [31:0] word_a;
    bit [31:0] word_b;
    bit [31:0] word_c;
    bit [31:0] pair;
    bit [31:0] data;
    int w;
    if (ecc_preload) dkd_tb_pkg::fail("ecc_dtcm_init needs +ecc_no_preload");
    ecc_program_reset();
    w = ecc_find_garbage(int'((ECC_DATA - DTCM_BASE) >> 2) + 64);
    word_a = DTCM_BASE + 4 * w;
    w = ecc_find_garbage(w + 1);
    word_b = DTCM_BASE + 4 * w;
    word_c = DTCM_BASE + 4 * (w + 1);
    iss.adopt_dtcm(word_a, dtcm_ram_read(word_a[16:2]));
    iss.adopt_dtcm(word_b, dtcm_ram_read(word_b[16:2]));
    for (pair = 32'h0000_8000; pair < 32'h0000_C000; pair += 8)
      if (ecc_i_kind(itcm_pair_read(pair)) == 2) break;
    iss.adopt_itcm(pair, itcm_pair_read(pair));
    $display("ecc: unwritten words %08x and %08x and pair %08x read uncorrectable", word_a, word_b, pair);

    // a byte store into word a is dropped, a store into word c written whole first is not
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_pkt(addi(9, 0, 16'h6B), lui(11, 20'(word_a >> 12)), lui(12, 20'(word_c >> 12)));
    ecc_pkt(addi(11, 11, int'({20'd0, word_a[11:0]})), addi(12, 12, int'({20'd0, word_c[11:0]})));
    ecc_op(sb(9, 11, 1));
    ecc_op(sw(9, 12, 0));
    ecc_op(sb(9, 12, 3));
    ecc_op(fence());
    ecc_op(lw(5, 12, 0));
    ecc_op(lw(19, 31, 8));
    ecc_op(lw(20, 31, 12));
    ecc_op(sw(27, 31, 8));
    ecc_finish_primary(4'b0000);
    ecc_load();
    ecc_start(secondary_pc);
    wait_end();
    halt_all();

    // narrow dma writes into word b and the pair, refused, then written whole and accepted
    ecc_dma_write(word_b, 64'h0000_5500_0000_5500, 8'h22 << (4 * word_b[2]));
    ecc_dma_write(pair, 64'h0000_0000_0000_0013, 8'h0F);
    ecc_dma_write(word_b, 64'h1111_2222_3333_4444, 8'h0F << (4 * word_b[2]));
    ecc_dma_write(word_b, 64'h0000_7700_0000_7700, 8'h22 << (4 * word_b[2]));
    ecc_dma_write(pair, 64'h0000_0013_0000_0013, 8'hFF);
    ecc_dma_write(pair, 64'h0000_0000_0000_0093, 8'h01);

    // after the d-tcm walk the same word a takes byte writes
    ecc_walk_and_wait(0);
    ecc_dma_write(word_a, 64'h0000_00EE_0000_00EE, 8'h11 << (4 * word_a[2]));
    dbg_mem_write(word_a, 32'h00DD_0000, 4'b0100);
    dbg_mem_read(word_a, data);
    ecc_check_registers(" at the end");
    final_checks();
    compare_codewords();
  endtask

  // the walk of one tcm, polled until its bit reads 0, timed against its 2048 rows
  task automatic ecc_walk_and_wait(int tcm);
    longint start = dkd_tb_pkg::cycle;
    apb_write(16'h021C, 32'(1 << tcm));
    ecc_wait_walk(tcm, start);
  endtask

  task automatic ecc_wait_walk(int tcm, longint start);
    bit [31:0] status;
    longint waited;
    do begin
      apb_read(16'h021C, status);
      ecc_check_walk_read(status);
    end while (status[tcm] && dkd_tb_pkg::cycle < start + 4 * ECC_WALK_CYCLES);
    waited = dkd_tb_pkg::cycle - start;
    $display("ecc: walk of the %s ended within %0d cycles of its start", tcm ? "I-TCM" : "D-TCM", waited);
    if (status[tcm]) dkd_tb_pkg::fail("walk still running after four times its length");
    if (waited < ECC_WALK_CYCLES) dkd_tb_pkg::fail($sformatf("walk over after %0d cycles, fewer than its rows", waited));
  endtask

  task automatic ecc_check_walk_read(bit [31:0] status);
    string err = iss.ecc_read_check(16'h021C, status);
    if (err != "") dkd_tb_pkg::fail({"walk register:", err});
  endtask

  task automatic test_ecc_dtcm();
    case (dkd_tb_pkg::test_name)
      "ecc_dtcm_readers": test_ecc_dtcm_readers();
      "ecc_dtcm_forward": test_ecc_dtcm_forward();
      "ecc_dtcm_rmw": test_ecc_dtcm_rmw();
      "ecc_dtcm_init": test_ecc_dtcm_init();
      default: dkd_tb_pkg::fail({"no d-tcm error checking test named ", dkd_tb_pkg::test_name});
    endcase
  endtask
