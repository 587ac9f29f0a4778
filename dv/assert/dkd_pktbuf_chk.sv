module dkd_pktbuf_chk #(
    parameter int WIDTH   = 353,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               push,
    input logic               pop,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head_data,
    input logic [COUNT_W-1:0] count
);

  localparam bit [COUNT_W-1:0] Full = COUNT_W'(DEPTH);

  // occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= Full);
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != 0));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && !flush && count == Full && !pop));

  // flush empties the buffer
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0);

  // count follows push and pop
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + ($past(
      push
  ) ? 1 : 0) - ($past(
      pop && head_valid
  ) ? 1 : 0));

  // an unpopped head holds still
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !pop && !flush |=> head_valid && head_data == $past(
      head_data
  ));

endmodule

bind dkd_pktbuf dkd_pktbuf_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_pktbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count     (count)
);
