`timescale 1ns / 1ps

module tb_bfm;

  dkd_bfm_selftest u_selftest ();

endmodule
