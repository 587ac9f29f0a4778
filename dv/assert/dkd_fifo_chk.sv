module dkd_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // occupancy bounds
  a_count_bound: assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_full_ready: assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !in_ready);
  a_empty_valid: assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !out_valid);

  // count tracks the handshakes
  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
      count == $past(count) + ($past(in_valid && in_ready) ? 1 : 0) - ($past(out_valid && out_ready) ? 1 : 0)
      or !$past(rst_n));

endmodule

bind dkd_fifo dkd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);
