  // sc.w results of the program, one word per pass
  localparam bit [31:0] MEET_RESULTS = 32'h0003_0100;
  localparam int MEET_INDEX_W = `DKD_DTCM_AW - 4;
  bit lr_meet_watch = 0;

  // lr.w reads met by another context's drain, by pass
  int lr_meet_passes[$];

  always @(posedge clk) begin
    if (lr_meet_watch && rst_n && u_dut.u_lsu.u_resv.lr_read)
      for (int d = 0; d < NCTX; d++)
        if (d != int'(u_dut.u_lsu.u_resv.lr_ctx) && u_dut.u_lsu.u_resv.wr_done[d] &&
            u_dut.u_lsu.u_resv.wr_index[d*MEET_INDEX_W+:MEET_INDEX_W] == u_dut.u_lsu.u_resv.lr_index)
          lr_meet_passes.push_back(int'(iss.x[u_dut.u_lsu.u_resv.lr_ctx][10]) - 1);
  end

  // The model accepts either sc.w result near a drain, because it does not
  // see the cycle of the bank read. A drain in that cycle clears the pending
  // reservation, so the sc.w of such a pass must fail.
  task automatic test_lrsc_meet();
    bit [31:0] result;
    fork
      begin
        wait (dkd_tb_pkg::checking);
        lr_meet_watch = 1;
      end
    join_none
    run_program();

    $display("lr.w bank reads met by a drain to their granule: %0d, in passes %p", lr_meet_passes.size(),
             lr_meet_passes);
    if (lr_meet_passes.size() == 0) dkd_tb_pkg::fail("no lr.w bank read met a drain of another context");
    foreach (lr_meet_passes[i]) begin
      result = iss.read_word(MEET_RESULTS + 4 * lr_meet_passes[i]);
      if (result != 1)
        dkd_tb_pkg::fail($sformatf("pass %0d: sc.w returned %0d after a drain met its lr.w, 1 expected",
                                   lr_meet_passes[i], result));
    end
  endtask
