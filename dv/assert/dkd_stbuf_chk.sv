module dkd_stbuf_chk #(
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic             head_valid,
    input logic [DEPTH-1:0] valid_reg,
    input logic [DEPTH-1:0] committed_reg,
    input logic             cm_valid,
    input logic [DEPTH-1:0] commit_match
);

  // entries fill from index 0, committed ones are the oldest
  a_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & (valid_reg + 1'b1)) == '0);
  a_committed_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      (committed_reg & (committed_reg + 1'b1)) == '0);
  a_committed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (committed_reg & ~valid_reg) == '0);

  // no overflow, drain only committed entries
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(&valid_reg) || pop);
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // one store per packet, so a commit matches one entry at most
  a_commit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid |-> $onehot0(commit_match));

endmodule

bind dkd_stbuf dkd_stbuf_chk #(
    .DEPTH(Depth)
) u_stbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .valid_reg(valid_reg),
    .committed_reg(committed_reg),
    .cm_valid(cm_valid),
    .commit_match(valid_reg & committed_now & ~committed_reg)
);
