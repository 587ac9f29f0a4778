module tb_model;

  dkd_model_selftest u_selftest ();

endmodule
