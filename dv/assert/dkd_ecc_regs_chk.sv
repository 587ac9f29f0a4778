module dkd_ecc_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        contexts_idle,
    input logic [ 1:0] walk_go,
    input logic [ 1:0] walk_now,
    input logic [ 1:0] walk_start_reg,
    input logic [ 3:0] status_reg,
    input logic [15:0] dtcm_count_reg,
    input logic [15:0] itcm_count_reg,
    input logic        dtcm_count_we,
    input logic        itcm_count_we,
    input logic        ecc_corrected,
    input logic        ecc_uncorrected
);

  // a walk starts only with every context free or halted, and never while one runs
  a_walk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go != 2'b00 |-> contexts_idle);
  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_go & walk_now) == 2'b00);
  a_walk_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start_reg == $past(walk_go));

  // counts only grow unless written
  a_dtcm_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      dtcm_count_we
  ) |-> dtcm_count_reg >= $past(
      dtcm_count_reg
  ));
  a_itcm_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      itcm_count_we
  ) |-> itcm_count_reg >= $past(
      itcm_count_reg
  ));

  // the outputs follow the status bits
  a_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_corrected == (status_reg[0] | status_reg[2])
      && ecc_uncorrected == (status_reg[1] | status_reg[3]));

  c_walk_start :
  cover property (@(posedge clk) disable iff (!rst_n) walk_go != 2'b00);

endmodule

bind dkd_ecc_regs dkd_ecc_regs_chk u_ecc_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .contexts_idle  (contexts_idle),
    .walk_go        (walk_go),
    .walk_now       (walk_now),
    .walk_start_reg (walk_start_reg),
    .status_reg     (status_reg),
    .dtcm_count_reg (dtcm_count_reg),
    .itcm_count_reg (itcm_count_reg),
    .dtcm_count_we  (dtcm_count_we),
    .itcm_count_we  (itcm_count_we),
    .ecc_corrected  (ecc_corrected),
    .ecc_uncorrected(ecc_uncorrected)
);
