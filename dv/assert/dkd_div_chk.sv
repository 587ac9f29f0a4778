module dkd_div_chk #(
    parameter int NCTX = 4,
    parameter int DIV_LAT = 18
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start_valid,
    input logic [        1:0] start_ctx,
    input logic               start_go,
    input logic [   NCTX-1:0] res_valid,
    input logic [NCTX*32-1:0] res_data,
    input logic [ NCTX*5-1:0] res_rd,
    input logic [   NCTX-1:0] res_ack,
    input logic [   NCTX-1:0] cancel,
    input logic [   NCTX-1:0] div_busy,
    input logic [   NCTX-1:0] grant,
    input logic [   NCTX-1:0] iter,
    input logic [   NCTX-1:0] fixing,
    input logic [   NCTX-1:0] primary_all,
    input logic [   NCTX-1:0] owner_reg
);

  // one step and one sign fix per cycle
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_iter :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~iter) == '0);
  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (iter != '0) |-> (grant != '0));
  a_fix_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fixing));
  a_primary_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(primary_all));
  a_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owner_reg));

  // a cancelled divide is gone in the next cycle
  for (genvar c = 0; c < NCTX; c++) begin : g_cancel
    a_cancel_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel[c] && !(start_go && int'(start_ctx) == c) |=> !div_busy[c]);
  end

  // one divide per context
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !div_busy[start_ctx]);

  // start to result never shorter than the fixed latency
  logic [NCTX*8-1:0] age_reg;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      if (!rst_n) begin
        age_reg[c*8+:8] <= '0;
      end else if (start_go && int'(start_ctx) == c) begin
        age_reg[c*8+:8] <= 8'd1;
      end else if (age_reg[c*8+:8] != '0 && age_reg[c*8+:8] != 8'hFF) begin
        age_reg[c*8+:8] <= age_reg[c*8+:8] + 8'd1;
      end
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_ack_valid :
    assert property (@(posedge clk) disable iff (!rst_n) res_ack[c] |-> res_valid[c]);
    a_res_busy :
    assert property (@(posedge clk) disable iff (!rst_n) res_valid[c] |-> div_busy[c]);
    a_res_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid[c] && !res_ack[c] && !cancel[c] |=> res_valid[c] && $stable(
        res_data[c*32+:32]
    ) && $stable(
        res_rd[c*5+:5]
    ));
    a_res_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid[c] |-> int'(age_reg[c*8+:8]) >= DIV_LAT);
  end

endmodule

bind dkd_div dkd_div_chk #(
    .NCTX(NCtx),
    .DIV_LAT(DivLat)
) u_div_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(start_valid),
    .start_ctx(start_ctx),
    .start_go(start_go),
    .res_valid(res_valid),
    .res_data(res_data),
    .res_rd(res_rd),
    .res_ack(res_ack),
    .cancel(cancel),
    .div_busy(div_busy),
    .grant(grant),
    .iter(iter),
    .fixing(fixing),
    .primary_all(primary_all),
    .owner_reg(owner_reg)
);
