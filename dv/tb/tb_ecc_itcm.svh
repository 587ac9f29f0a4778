  // i-tcm error checking tests: fetches on port P and port S, dma and debug
  // readers of lane pairs, and byte writes into one pair

  localparam bit [31:0] EI_DATA = 32'h0000_9000;

  // a run of packets, each writing its own register, with errors planted in some of them
  function automatic void ecc_fetch_run(int first_reg);
    for (int i = 0; i < 8; i++) ecc_pkt(addi(5'(first_reg + i), 0, 16'h100 + i), addi(4, 4, 1));
  endfunction

  task automatic test_ecc_itcm_readers();
    bit [31:0] secondary_pc[NCTX] = '{0, 32'h800, 0, 0};
    bit [31:0] run_p;
    bit [31:0] run_s;
    bit [31:0] data;
    bit [63:0] beats[$];
    bit [7:0] strobes[$];
    bit [1:0] resp;
    bit ok;
    ecc_program_reset();
    ecc_handler();
    ecc_org(32'h100);
    ecc_prologue();
    run_p = ecc_at;
    ecc_fetch_run(5);
    ecc_finish_primary(4'b0010);
    ecc_org(32'h800);
    ecc_prologue();
    run_s = ecc_at;
    ecc_fetch_run(5);
    ecc_finish_secondary(1);
    for (int i = 0; i < 64; i++) ecc_words[EI_DATA+4*i] = ecc_pattern(i) | 32'h1;
    ecc_load();

    // port P and port S: a single error in an operation, in a valid bit and in the
    // check bits, a double error in the lower and in the upper pair
    for (int k = 0; k < 2; k++) begin
      bit [31:0] run = k ? run_s : run_p;
      plant_itcm_error(run + 32'h00, 0, 7);
      plant_itcm_error(run + 32'h18, 0, 32);
      plant_itcm_error(run + 32'h20, 1, 44);
      plant_itcm_error(run + 32'h38, 1, 3);
      plant_itcm_error(run + 32'h40, 0, 70);
      plant_itcm_error(run + 32'h58, 0, 65);
      plant_itcm_error(run + 32'h68, 1, 66);
    end
    ecc_start(secondary_pc);
    wait_end();
    halt_all();

    // dma and debug readers of pairs
    plant_itcm_error(EI_DATA + 32'h00, 0, 12);
    plant_itcm_error(EI_DATA + 32'h08, 1, 12);
    plant_itcm_error(EI_DATA + 32'h10, 0, 50);
    plant_itcm_error(EI_DATA + 32'h18, 1, 50);
    plant_itcm_error(EI_DATA + 32'h20, 0, 1);
    plant_itcm_error(EI_DATA + 32'h28, 1, 1);
    plant_itcm_error(EI_DATA + 32'h30, 0, 60);
    plant_itcm_error(EI_DATA + 32'h38, 1, 60);
    plant_itcm_error(EI_DATA + 32'h40, 1, 20);
    checked_read(EI_DATA + 32'h00, 8'd0, 3'd3, BURST_INCR, 400);
    checked_read(EI_DATA + 32'h08, 8'd0, 3'd3, BURST_INCR, 400);
    checked_read(EI_DATA + 32'h0C, 8'd0, 3'd2, BURST_INCR, 400);
    ecc_dma_write(EI_DATA + 32'h10, 64'h0000_00A5_0000_0000, 8'h10);
    ecc_dma_write(EI_DATA + 32'h18, 64'h0000_0000_0000_A500, 8'h02);
    dbg_mem_read(EI_DATA + 32'h24, data);
    dbg_mem_read(EI_DATA + 32'h28, data);
    dbg_mem_write(EI_DATA + 32'h30, 32'h0000_5A00, 4'b0010);
    dbg_mem_write(EI_DATA + 32'h38, 32'h0000_5A00, 4'b0010);
    dbg_mem_write(EI_DATA + 32'h44, 32'h1234_5679, 4'b1111);
    dbg_mem_read(EI_DATA + 32'h30, data);

    // review case E3: a byte-wide burst into one lane pair over a single error
    plant_itcm_error(EI_DATA + 32'h80, 0, 33);
    beats.delete();
    strobes.delete();
    for (int n = 0; n < 8; n++) begin
      beats.push_back(64'(8'hC1 + n) << (8 * n));
      strobes.push_back(8'h01 << n);
    end
    u_dma.write_burst(4'h9, EI_DATA + 32'h80, 8'd7, 3'd0, BURST_INCR, beats, strobes, resp, ok);
    if (!ok || resp != RESP_OKAY) dkd_tb_pkg::fail($sformatf("byte burst into one lane pair: ok %0d resp %0d", ok, resp));
    foreach (beats[n]) void'(iss.ecc_dma_beat(EI_DATA + 32'h80 + n, beats[n], strobes[n]));
    checked_read(EI_DATA + 32'h80, 8'd0, 3'd3, BURST_INCR, 400);
    ecc_check_registers(" at the end");
    final_checks();
    compare_codewords();
  endtask
