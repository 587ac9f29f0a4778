module dkd_lsu_wait_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_ok,
    input logic presented,
    input logic kill,
    input logic done,
    input logic irrevocable,
    input logic rl_req,
    input logic io_req,
    input logic sc_req,
    input logic fault,
    input logic uncorr
);

  // one waiting operation per context
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_ok);

  // a read on the bus or an sc write is never undone
  a_presented_irrevocable :
  assert property (@(posedge clk) disable iff (!rst_n) presented |-> irrevocable);
  a_irrevocable_holds :
  assert property (@(posedge clk) disable iff (!rst_n) irrevocable && !done |=> irrevocable);
  a_irrevocable_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) irrevocable |-> !kill);

  // completion is a single cycle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  // a first read that was uncorrectable ends in a fault, and never reads again
  a_uncorr_faults :
  assert property (@(posedge clk) disable iff (!rst_n) done && uncorr |-> fault);
  a_uncorr_no_retry :
  assert property (@(posedge clk) disable iff (!rst_n) uncorr && !done |-> !rl_req);
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rl_req, io_req, sc_req}));

endmodule

bind dkd_lsu_wait dkd_lsu_wait_chk u_lsu_wait_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_ok((state_reg == StIdle) || (state_reg == StDone)),
    .presented((state_reg == StIoPres) || (state_reg == StIoWait) || (state_reg == StScWrite)),
    .kill(kill),
    .done(done),
    .irrevocable(irrevocable),
    .rl_req(rl_req),
    .io_req(io_req),
    .sc_req(sc_req),
    .fault(fault),
    .uncorr(kind_uncorr_reg && (state_reg != StIdle))
);
