module dkd_apb_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        sr_valid,
    input logic        sr_ready,
    input logic        sr_rvalid,
    input logic        apb_go,
    input logic        core_go,
    input logic        apb_busy_reg,
    input logic        apb_hold,
    input logic        walk_running,
    input logic [31:0] local_rdata_reg,
    input logic [31:0] count_rdata,
    input logic [31:0] ecc_rdata,
    input logic [31:0] intc_rdata,
    input logic [31:0] debug_rdata
);

  // nothing moves while reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !sr_ready && !sr_rvalid);

  // one request a cycle, the core path first, one apb transfer at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_go && core_go));
  a_core_first :
  assert property (@(posedge clk) disable iff (!rst_n) sr_valid |-> !apb_go);
  a_apb_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_go |-> !apb_busy_reg);
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> s_apb_psel && s_apb_penable && apb_busy_reg);

  // a resume, step or primary select from apb is not taken while a walk runs
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n) apb_go |-> !apb_hold);
  a_hold_walk :
  assert property (@(posedge clk) disable iff (!rst_n) apb_hold |-> walk_running);

  c_walk_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && apb_hold);

  // a core request is answered exactly two cycles after it is taken
  a_core_answer :
  assert property (@(posedge clk) disable iff (!rst_n) sr_rvalid == ($past(
      core_go, 2
  ) && $past(
      rst_n
  )));

  // at most one block answers
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {|local_rdata_reg, |count_rdata, |ecc_rdata, |intc_rdata, |debug_rdata}
  ));

endmodule

bind dkd_apb_regs dkd_apb_regs_chk u_apb_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pready   (s_apb_pready),
    .sr_valid       (sr_valid),
    .sr_ready       (sr_ready),
    .sr_rvalid      (sr_rvalid),
    .apb_go         (apb_go),
    .core_go        (core_go),
    .apb_busy_reg   (apb_busy_reg),
    .apb_hold       (apb_hold),
    .walk_running   (walk_running),
    .local_rdata_reg(local_rdata_reg),
    .count_rdata    (count_rdata),
    .ecc_rdata      (ecc_rdata),
    .intc_rdata     (intc_rdata),
    .debug_rdata    (debug_rdata)
);
