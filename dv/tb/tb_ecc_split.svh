  // errors in the slot-3 load of a secondary packet that issues split around the
  // primary, and in the last packet of debug steps

  // packets of context 1 at ecc_split_pc whose slot 3 issued after slot 0
  bit [31:0] ecc_split_pc = 0;
  longint ecc_split_slot0 = -1;
  int ecc_splits = 0;

  always @(posedge clk) begin
    if (rst_n && ecc_split_pc != 0)
      for (int s = 0; s < 4; s += 3)
        if (u_dut.u_top_chk.is_valid[s] && u_dut.u_top_chk.is_ctx[2*s+:2] == 2'd1 &&
            u_dut.u_top_chk.is_pc[32*s+:32] == ecc_split_pc) begin
          if (s == 0) ecc_split_slot0 = dkd_tb_pkg::cycle;
          else if (ecc_split_slot0 >= 0 && ecc_split_slot0 < dkd_tb_pkg::cycle) ecc_splits++;
        end
  end

  task automatic test_ecc_split_step();
    bit [31:0] secondary_pc[NCTX] = '{0, 32'h800, 32'hC00, 0};
    bit [31:0] loop;
    bit [31:0] target;
    ecc_program_reset();
    ecc_handler();

    // the primary holds slot 3 in three packets of four
    ecc_org(32'h100);
    ecc_prologue(ECC_DATA + 32'h200);
    ecc_pkt(addi(20, 0, 300));
    loop = ecc_at;
    ecc_op(lw(5, 10, 0));
    ecc_op(lw(6, 10, 4));
    ecc_op(lw(7, 10, 8));
    ecc_pkt(addi(21, 21, 1), addi(11, 11, 3));
    ecc_op(bne(21, 20, rel(ecc_at, loop)));
    ecc_finish_primary(4'b0110);

    // context 1: a four-operation packet whose load must wait for slot 3
    ecc_org(32'h800);
    ecc_prologue();
    ecc_pkt(addi(20, 0, 40));
    loop = ecc_at;
    ecc_split_pc = loop;
    ecc_pkt(addi(5, 5, 1), addi(6, 6, 2), mul(7, 5, 6), lw(11, 10, 0));
    ecc_pkt(addi(12, 12, 1), addi(13, 13, 5), mul(14, 12, 13), lw(15, 10, 4));
    ecc_pkt(addi(21, 21, 1));
    ecc_op(bne(21, 20, rel(ecc_at, loop)));
    ecc_finish_secondary(1);

    // context 2: stepped by the host over loads of erroneous words
    ecc_org(32'hC00);
    ecc_prologue(ECC_DATA + 32'h100);
    loop = ecc_at;
    ecc_pkt(addi(5, 5, 1));
    ecc_op(lw(6, 10, 0));
    ecc_op(lw(7, 10, 4));
    ecc_pkt(addi(21, 21, 1), addi(20, 0, 12));
    ecc_op(bne(21, 20, rel(ecc_at, loop)));
    ecc_finish_secondary(2);
    for (int i = 0; i < 4; i++) begin
      ecc_data(i, ecc_pattern(i));
      ecc_data(64 + i, ecc_pattern(64 + i));
      ecc_data(128 + i, ecc_pattern(128 + i));
    end
    ecc_load();
    plant_dtcm_error(ECC_DATA, 0, 9);
    plant_dtcm_error(ECC_DATA + 4, 1, 9);
    plant_dtcm_error(ECC_DATA + 32'h100, 0, 22);
    plant_dtcm_error(ECC_DATA + 32'h104, 1, 22);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    start_context(1, secondary_pc[1]);

    // context 2 started halted and stepped packet by packet through its loop
    dbg_halt(2);
    dbg_set_pc(2, secondary_pc[2]);
    for (int i = 0; i < 40; i++) begin
      dbg_step(2);
      if (i == 12) plant_dtcm_error(ECC_DATA + 32'h100, 0, 23);
    end
    dbg_resume(2);
    ecc_finish();
    $display("ecc: %0d issues of the split packet with its load after its other operations", ecc_splits);
    if (ecc_splits == 0) dkd_tb_pkg::fail("the secondary packet never issued split");
  endtask
