module dkd_counters_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enable_reg,
    input logic        clear,
    input logic [63:0] cycle_reg
);

  // the cycle counter steps by one while enabled
  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      enable_reg
  ) && !$past(
      clear
  ) |-> cycle_reg == $past(
      cycle_reg
  ) + 64'd1);
  a_cycle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      enable_reg
  ) && !$past(
      clear
  ) |-> cycle_reg == $past(
      cycle_reg
  ));
  a_cycle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      clear
  ) |-> cycle_reg == 64'd0);

endmodule

bind dkd_counters dkd_counters_chk u_counters_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable_reg(enable_reg),
    .clear     (clear),
    .cycle_reg (cycle_reg)
);
