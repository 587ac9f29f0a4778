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
    input logic [DEPTH-1:0] commit_match,
    input logic [DEPTH-1:0] committed_now,
    input logic [DEPTH*2-1:0] region_reg,
    input logic [DEPTH*32-1:0] addr_reg,
    input logic [DEPTH*32-1:0] data_reg,
    input logic [DEPTH*4-1:0] strb_reg,
    input logic [     31:2] fwd_addr,
    input logic [      3:0] fwd_strb,
    input logic             fwd_hit,
    input logic             fwd_full,
    input logic [     31:0] fwd_data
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

  // drain order, forwarding and kills, also proved in formal/stbuf
  function automatic logic [DEPTH:0] youngest_match(input logic [DEPTH-1:0] valid,
                                                   input logic [DEPTH*2-1:0] region,
                                                   input logic [DEPTH*32-1:0] addr,
                                                   input logic [DEPTH*4-1:0] strb,
                                                   input logic [31:2] word,
                                                   input logic [3:0] bytes);
    youngest_match = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (valid[e] && !region[e*2+1] && addr[e*32+2+:30] == word && (strb[e*4+:4] & bytes) != 4'd0) begin
        youngest_match = {1'b1, DEPTH'(e)};
      end
    end
  endfunction

  logic [DEPTH:0] fwd_pick;
  assign fwd_pick = youngest_match(valid_reg, region_reg, addr_reg, strb_reg, fwd_addr, fwd_strb);

  a_fwd_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_hit == fwd_pick[DEPTH] && (!fwd_hit || (fwd_data == data_reg[fwd_pick[DEPTH-1:0]*32+:32] &&
      fwd_full == ((strb_reg[fwd_pick[DEPTH-1:0]*4+:4] & fwd_strb) == fwd_strb))));

  // the head leaves first and the next entry takes its place
  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && valid_reg[1] && committed_now[1] |=> valid_reg[0] && committed_reg[0] &&
      addr_reg[31:0] == $past(addr_reg[63:32]) && data_reg[31:0] == $past(data_reg[63:32]));

  // a committed entry survives a kill, in place or one entry down after a drain
  for (genvar e = 0; e < DEPTH; e++) begin : g_keep
    a_committed_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_reg[e] && committed_now[e] && !pop |=> valid_reg[e] && committed_reg[e] &&
        data_reg[e*32+:32] == $past(data_reg[e*32+:32]));
    if (e > 0) begin : g_down
      a_committed_shifted :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_reg[e] && committed_now[e] && pop |=> valid_reg[e-1] && committed_reg[e-1] &&
          data_reg[(e-1)*32+:32] == $past(data_reg[e*32+:32]));
    end
  end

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
    .commit_match(valid_reg & committed_now & ~committed_reg),
    .committed_now(committed_now),
    .region_reg(region_reg),
    .addr_reg(addr_reg),
    .data_reg(data_reg),
    .strb_reg(strb_reg),
    .fwd_addr(fwd_addr),
    .fwd_strb(fwd_strb),
    .fwd_hit(fwd_hit),
    .fwd_full(fwd_full),
    .fwd_data(fwd_data)
);
