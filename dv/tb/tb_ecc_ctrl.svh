  // error checking control: checking off and on, injection, scrub cancel and a
  // full scrub register, the walk and resets in a walk and beside a scrub

  // checking off over apb, errors read as stored, then on from the program itself
  task automatic test_ecc_ctrl_off();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [31:0] loop;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_op(lw(5, 10, 0));
    ecc_op(lw(6, 10, 4));
    ecc_pkt(addi(9, 0, 16'h77));
    ecc_op(sb(9, 10, 9));
    ecc_op(fence());
    ecc_op(lw(7, 10, 8));
    ecc_op(lw(11, 31, 32'h204));
    ecc_pkt(addi(9, 0, 3));
    ecc_op(sw(9, 31, 32'h200));
    ecc_op(fence());
    ecc_op(lw(12, 10, 0));
    ecc_op(lw(13, 10, 4));
    ecc_op(lw(14, 10, 12));
    ecc_op(lw(15, 31, 32'h204));
    ecc_op(lw(16, 31, 32'h208));
    loop = ecc_at;
    ecc_pkt(addi(17, 17, 1), addi(18, 0, 40));
    ecc_op(bne(17, 18, rel(ecc_at, loop)));
    ecc_op(lw(19, 31, 32'h204));
    ecc_finish_primary(4'b0000);
    for (int i = 0; i < 8; i++) ecc_data(i, ecc_pattern(i));
    ecc_load();
    plant_dtcm_error(ECC_DATA + 0, 0, 6);
    plant_dtcm_error(ECC_DATA + 4, 1, 6);
    plant_dtcm_error(ECC_DATA + 8, 0, 10);
    plant_dtcm_error(ECC_DATA + 12, 1, 10);
    plant_itcm_error(loop, 0, 68);
    apb_write(16'h0200, 32'h0);
    ecc_start(secondary_pc);
    ecc_finish();
  endtask

  // injection from apb into dma writes and from the program into its own stores
  task automatic test_ecc_ctrl_inject();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [31:0] data;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_pkt(addi(9, 0, 16'h11), addi(8, 0, 1));
    ecc_op(sw(8, 31, 32'h218));
    ecc_op(fence());
    ecc_op(sw(9, 10, 16));
    ecc_op(fence());
    ecc_op(lw(5, 10, 16));
    ecc_op(lw(6, 31, 32'h218));
    ecc_pkt(addi(8, 0, 16'h11));
    ecc_op(sw(8, 31, 32'h218));
    ecc_op(fence());
    ecc_op(sw(9, 10, 20));
    ecc_op(fence());
    ecc_op(lw(7, 10, 20));
    ecc_op(lw(11, 31, 32'h204));
    ecc_finish_primary(4'b0000);
    for (int i = 0; i < 8; i++) ecc_data(i, ecc_pattern(i));
    ecc_load();
    apb_write(16'h0218, 32'h01);
    ecc_dma_write(ECC_DATA + 4, 64'h0BAD_CAFE_0000_0000, 8'hF0);
    apb_write(16'h0218, 32'h11);
    ecc_dma_write(ECC_DATA + 8, 64'h0000_0000_0DDB_A11F, 8'h0F);
    apb_write(16'h0218, 32'h22);
    ecc_dma_write(32'h0000_9100, 64'h0000_0013_1234_5677, 8'hFF);
    apb_write(16'h0218, 32'h02);
    dbg_mem_write(32'h0000_9108, 32'h0000_0013);
    ecc_check_registers(" after the injections");
    checked_read(ECC_DATA, 8'd1, 3'd3, BURST_INCR, 400);
    checked_read(32'h0000_9100, 8'd1, 3'd3, BURST_INCR, 400);
    dbg_mem_read(ECC_DATA + 8, data);
    ecc_start(secondary_pc);
    ecc_finish();
  endtask

  // a scrub cancelled by a dma write and by a drain, and a scrub register kept full
  task automatic test_ecc_ctrl_scrub();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [63:0] beats[$];
    bit [7:0] strobes[$];
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit [1:0] resp;
    bit ok;
    int flipped;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_pkt(addi(9, 0, 16'h5C));
    for (int i = 0; i < 4; i++) begin
      ecc_op(lw(5 + i, 10, 32 + 4 * i));
      ecc_op(sw(9, 10, 32 + 4 * i));
    end
    ecc_op(fence());
    for (int i = 0; i < 4; i++) ecc_op(lw(11 + i, 10, 32 + 4 * i));
    ecc_finish_primary(4'b0000);
    for (int i = 0; i < 64; i++) ecc_data(i, ecc_pattern(i));
    ecc_load();

    // dma read of a word, then a dma write of it at once
    for (int round = 0; round < 4; round++) begin
      bit [31:0] word = ECC_DATA + 4 * round;
      plant_dtcm_error(word, 0, 3 + round);
      beats = '{64'h0000_0000_0000_0000 | (64'(32'hC0DE_0000 + round) << (32 * word[2]))};
      strobes = '{8'h0F << (4 * word[2])};
      fork
        u_dma.read_burst(4'h3, word, 8'd0, 3'd2, BURST_INCR, rdata, rresp, ok);
        begin
          repeat (round) tick();
          u_dma.write_burst(4'h4, word, 8'd0, 3'd2, BURST_INCR, beats, strobes, resp, ok);
        end
      join
      if (rresp[0] != RESP_OKAY ||
          (rdata[0][32*word[2]+:32] != iss.dtcm[word[16:2]] && rdata[0][32*word[2]+:32] != 32'hC0DE_0000 + round))
        dkd_tb_pkg::fail($sformatf("dma read of %08x beside its write: %016x resp %0d", word, rdata[0], rresp[0]));
      iss.d_read(word[16:2], 0);
      void'(iss.ecc_dma_beat(word, beats[0], strobes[0]));
    end

    // drains after loads that found errors
    for (int i = 0; i < 4; i++) plant_dtcm_error(ECC_DATA + 32 + 4 * i, 0, 8 + i);

    // a stream of corrected reads keeps the scrub register full
    for (int i = 16; i < 48; i++) plant_dtcm_error(ECC_DATA + 4 * i, 0, i % 32);
    checked_read(ECC_DATA + 64, 8'd15, 3'd3, BURST_INCR, 400);
    flipped = 0;
    for (int i = 16; i < 48; i++) if (ecc_d_kind(dtcm_ram_read(15'((ECC_DATA + 4 * i - DTCM_BASE) >> 2))) != 0) flipped++;
    $display("ecc: %0d of 32 corrected words still hold their error after a stream of reads", flipped);
    if (flipped == 0) dkd_tb_pkg::fail("every word of a read stream was scrubbed, the scrub register never full");
    checked_read(ECC_DATA + 64, 8'd15, 3'd3, BURST_INCR, 400);
    ecc_start(secondary_pc);
    ecc_finish();
  endtask

  // the walk: refused while a context runs, dma waiting for it, a resume held until it ends
  task automatic test_ecc_ctrl_walk();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [31:0] loop;
    bit [63:0] beats[$];
    bit [7:0] strobes[$];
    bit [1:0] resp;
    bit ok;
    longint start;
    longint answered;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_pkt(lui(8, 20'(ECC_FLAGS >> 12)));
    loop = ecc_at;
    ecc_pkt(addi(5, 5, 1));
    ecc_op(lw(6, 10, 0));
    ecc_op(lw(7, 8, int'(ECC_FLAGS[11:0])));
    ecc_op(beq(7, 0, rel(ecc_at, loop)));
    ecc_finish_primary(4'b0000);
    ecc_words[ECC_DATA] = 32'h1357_9BDF;
    ecc_load();
    ecc_words.delete();
    ecc_start(secondary_pc);
    repeat (200) tick();

    // refused while context 0 runs
    apb_write(16'h021C, 32'h1);
    apb_write(16'h021C, 32'h2);
    ecc_check_registers(" after refused walks");

    // halted: a d-tcm walk with a dma write waiting, then a resume held until it ends
    dbg_halt(0);
    start = dkd_tb_pkg::cycle;
    apb_write(16'h021C, 32'h1);
    beats = '{64'h0000_0000_0000_0001};
    strobes = '{8'h0F};
    fork
      begin
        u_dma.write_burst(4'h5, ECC_FLAGS, 8'd0, 3'd3, BURST_INCR, beats, strobes, resp, ok);
        answered = dkd_tb_pkg::cycle;
      end
      begin
        repeat (20) tick();
        dbg_resume(0);
        if (dkd_tb_pkg::cycle < start + ECC_WALK_CYCLES)
          dkd_tb_pkg::fail($sformatf("resume done %0d cycles after the walk started", dkd_tb_pkg::cycle - start));
      end
    join
    void'(iss.ecc_dma_beat(ECC_FLAGS, beats[0], strobes[0]));
    if (!ok || resp != RESP_OKAY) dkd_tb_pkg::fail($sformatf("dma write during the walk: ok %0d resp %0d", ok, resp));
    $display("ecc: dma write during the walk answered %0d cycles after the walk started", answered - start);
    if (answered < start + ECC_WALK_CYCLES)
      dkd_tb_pkg::fail($sformatf("dma write during the walk answered after %0d cycles", answered - start));
    ecc_finish();

    // the i-tcm walk with the context halted, then the walked packets read back
    start = dkd_tb_pkg::cycle;
    apb_write(16'h021C, 32'h2);
    beats = '{64'h0000_0013_0000_0013};
    strobes = '{8'hFF};
    u_dma.write_burst(4'h6, 32'h0000_A000, 8'd0, 3'd3, BURST_INCR, beats, strobes, resp, ok);
    void'(iss.ecc_dma_beat(32'h0000_A000, beats[0], strobes[0]));
    if (dkd_tb_pkg::cycle < start + ECC_WALK_CYCLES)
      dkd_tb_pkg::fail($sformatf("i-tcm dma write during the walk answered after %0d cycles", dkd_tb_pkg::cycle - start));
    ecc_wait_walk(1, start);
    checked_read(32'h0000_0100, 8'd15, 3'd3, BURST_INCR, 400);
    compare_codewords();
  endtask

  // a reset in the middle of a walk and beside a scrub, each with accesses in the
  // first cycle after it
  task automatic ecc_reset_now(int tcm_cut);
    bit [63:0] wdata[$];
    bit [7:0] wstrb[$];
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit [1:0] bresp;
    bit wok;
    bit rok;
    bit [31:0] id;
    dkd_tb_pkg::checking = 0;
    rst_n <= 1'b0;
    repeat (4) tick();
    while (u_dma.write_busy || u_dma.read_busy || u_apb.busy) tick();
    if (tcm_cut >= 0) iss.ecc_walk_cut(tcm_cut);
    iss.reset(1'b0, boot_addr);
    dkd_tb_pkg::drains.delete();
    dkd_tb_pkg::checking = 1;
    rst_n <= 1'b1;
    wdata = '{64'h0246_8ACE_1357_9BDF};
    wstrb = '{8'hFF};
    fork
      u_dma.write_burst(4'h3, ECC_DATA + 32'h400, 8'd0, 3'd3, BURST_INCR, wdata, wstrb, bresp, wok, 1'b1);
      u_dma.read_burst(4'h5, ECC_DATA, 8'd0, 3'd3, BURST_INCR, rdata, rresp, rok, 1'b1);
      apb_read(16'h0204, id);
    join
    void'(iss.ecc_dma_beat(ECC_DATA + 32'h400, wdata[0], wstrb[0]));
    if (!wok || bresp != RESP_OKAY) dkd_tb_pkg::fail($sformatf("first dma write after reset: ok %0d resp %0d", wok, bresp));
    if (!rok) dkd_tb_pkg::fail("first dma read after reset cut short");
    if (tcm_cut != 0 && (rresp[0] != RESP_OKAY || rdata[0] != {iss.dtcm[((ECC_DATA-DTCM_BASE)>>2)+1], iss.dtcm[(ECC_DATA-DTCM_BASE)>>2]}))
      dkd_tb_pkg::fail($sformatf("first dma read after reset: %016x resp %0d", rdata[0], rresp[0]));
    if (id != 0) dkd_tb_pkg::fail($sformatf("ECC_STATUS %08x in the first cycles after reset", id));
  endtask

  task automatic test_ecc_ctrl_reset();
    bit [31:0] secondary_pc[NCTX] = '{0, 0, 0, 0};
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit ok;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    ecc_op(lw(5, 10, 0));
    ecc_op(lw(6, 10, 8));
    ecc_finish_primary(4'b0000);
    for (int i = 0; i < 8; i++) ecc_data(i, ecc_pattern(i));
    ecc_load();

    // reset a few cycles after a corrected read loaded the scrub register
    for (int round = 0; round < 4; round++) begin
      plant_dtcm_error(ECC_DATA + 16 + 4 * round, 0, 4 + round);
      fork
        u_dma.read_burst(4'h2, ECC_DATA + 16 + 4 * round, 8'd0, 3'd2, BURST_INCR, rdata, rresp, ok);
      join_none
      while (!(s_axi_arvalid && s_axi_arready)) tick();
      repeat (2 + round) tick();
      iss.d_read(15'((ECC_DATA + 16 + 4 * round - DTCM_BASE) >> 2), 0);
      ecc_reset_now(-1);
    end

    // reset in the middle of a d-tcm walk, the walk again, and the program from its image
    apb_write(16'h021C, 32'h1);
    repeat (300) tick();
    ecc_reset_now(0);
    ecc_walk_and_wait(0);
    ecc_load();
    ecc_start(secondary_pc);
    ecc_finish();
  endtask

  task automatic test_ecc_ctrl();
    case (dkd_tb_pkg::test_name)
      "ecc_ctrl_off": test_ecc_ctrl_off();
      "ecc_ctrl_inject": test_ecc_ctrl_inject();
      "ecc_ctrl_scrub": test_ecc_ctrl_scrub();
      "ecc_ctrl_walk": test_ecc_ctrl_walk();
      "ecc_ctrl_reset": test_ecc_ctrl_reset();
      default: dkd_tb_pkg::fail({"no error checking control test named ", dkd_tb_pkg::test_name});
    endcase
  endtask
