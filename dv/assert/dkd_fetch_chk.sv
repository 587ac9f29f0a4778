`include "dkd_defs.vh"

module dkd_fetch_chk #(
    parameter int C = `DKD_NCTX,
    parameter int NBP = `DKD_DBG_NBP,
    parameter int COUNT_W = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                      C-1:0] fe_head_valid,
    input logic [                   C*32-1:0] fe_head_pc,
    input logic [C*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop,
    input logic [                   C*32-1:0] fe_head_rmask,
    input logic [                      C-1:0] fe_head_bp,
    input logic [                 NBP*28-1:0] bp_addr,
    input logic [                  NBP*C-1:0] bp_mask,
    input logic [                      C-1:0] mg_head_pop,
    input logic [                      C-1:0] fe_redirect_valid,
    input logic [             `DKD_CTX_W-1:0] primary_ctx,
    input logic                               primary_valid,
    input logic                               p_fire,
    input logic                               s_fire,
    input logic [             `DKD_CTX_W-1:0] s_ctx,
    input logic                               p_f2_busy,
    input logic [             `DKD_CTX_W-1:0] p_f2_ctx,
    input logic                               p_pb_busy,
    input logic [             `DKD_CTX_W-1:0] p_pb_ctx,
    input logic                               s_f2_busy,
    input logic [             `DKD_CTX_W-1:0] s_f2_ctx,
    input logic                               s_pb_busy,
    input logic [             `DKD_CTX_W-1:0] s_pb_ctx,
    input logic                               p_pb_push,
    input logic                               s_pb_push,
    input logic [              C*COUNT_W-1:0] buf_count,
    input logic                               p_hold,
    input logic                               s_hold,
    input logic                               p_itcm_corr,
    input logic                               s_itcm_corr,
    input logic                               s_itcm,
    input logic [                      C-1:0] bank,
    input logic [                      C-1:0] fresh_reg,
    input logic [                        1:0] s_yield
);

  // port s never serves the primary, and one context is fetched by one port
  a_s_not_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fire |-> !(primary_valid && s_ctx == primary_ctx));
  a_p_only_primary :
  assert property (@(posedge clk) disable iff (!rst_n) p_fire |-> primary_valid);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(p_pb_push && s_pb_push && p_pb_ctx == s_pb_ctx));

  // a port does not fetch while its corrected packet returns to f2, and a correction holds only
  // its own port
  a_p_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold |-> !p_fire);
  a_p_hold_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_hold |-> primary_valid && p_pb_ctx == primary_ctx);
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_hold |-> !s_fire);
  a_p_hold_own :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold |-> $past(p_itcm_corr));
  a_s_hold_own :
  assert property (@(posedge clk) disable iff (!rst_n) s_hold |-> $past(s_itcm_corr));
  // port s leaves a bank that dma, a scrub or the walk waits for, except to a fresh context
  a_s_yield :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_itcm |-> !s_yield[bank[s_ctx]] || fresh_reg[s_ctx]);
  c_p_hold :
  cover property (@(posedge clk) disable iff (!rst_n) p_hold);
  c_s_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s_hold);

  // a head carries the compare with the breakpoints of the cycle before
  function automatic logic bp_match(int ctx_index, logic [31:0] pc, logic [NBP*28-1:0] addr,
                                    logic [NBP*C-1:0] mask);
    for (int point = 0; point < NBP; point++)
      if (mask[point*C+ctx_index] && addr[point*28+:28] == pc[31:4]) return 1'b1;
    return 1'b0;
  endfunction

  // registers that the valid ops of a head packet read or write, x0 left out
  localparam int S = `DKD_NSLOT;
  localparam int U = `DKD_UOP_W;

  function automatic logic [31:0] packet_uses(logic [S*U-1:0] uops);
    logic [31:0] uses;
    uses = '0;
    for (int pos = 0; pos < S; pos++) begin
      logic [U-1:0] u;
      u = uops[pos*U+:U];
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS1_RE]) uses[u[`DKD_UOP_RS1]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS2_RE]) uses[u[`DKD_UOP_RS2]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE]) uses[u[`DKD_UOP_RD]] = 1'b1;
    end
    uses[0] = 1'b0;
    return uses;
  endfunction

  // per-context buffer credit
  genvar ctx;
  generate
    for (ctx = 0; ctx < C; ctx++) begin : g_ctx
      wire [3:0] flight = 4'(p_f2_busy && p_f2_ctx == ctx) + 4'(s_f2_busy && s_f2_ctx == ctx) +
          4'(p_pb_busy && p_pb_ctx == ctx) + 4'(s_pb_busy && s_pb_ctx == ctx);

      a_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          4'(buf_count[ctx*COUNT_W+:COUNT_W]) + flight <= 4'd4);
      a_redirect_empties :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_redirect_valid[ctx] |=> !fe_head_valid[ctx]);
      a_head_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_head_valid[ctx] && !mg_head_pop[ctx] && !fe_redirect_valid[ctx] |=>
          fe_head_valid[ctx] && fe_head_pc[ctx*32+:32] == $past(
          fe_head_pc[ctx*32+:32]
      ));
      a_head_bp :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_head_valid[ctx] |-> fe_head_bp[ctx] == bp_match(
          ctx, fe_head_pc[ctx*32+:32], $past(bp_addr), $past(bp_mask)
      ));
      a_head_rmask :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_head_valid[ctx] |-> fe_head_rmask[ctx*32+:32] == packet_uses(
          fe_head_uop[ctx*S*U+:S*U]
      ));
      a_head_aligned :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_head_valid[ctx] |-> fe_head_pc[ctx*32+:4] == 4'd0);
    end
  endgenerate

endmodule

bind dkd_fetch dkd_fetch_chk u_fetch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_head_valid    (fe_head_valid),
    .fe_head_pc       (fe_head_pc),
    .fe_head_uop      (fe_head_uop),
    .fe_head_rmask    (fe_head_rmask),
    .fe_head_bp       (fe_head_bp),
    .bp_addr          (bp_addr),
    .bp_mask          (bp_mask),
    .mg_head_pop      (mg_head_pop),
    .fe_redirect_valid(fe_redirect_valid),
    .primary_ctx      (primary_ctx),
    .primary_valid    (primary_valid),
    .p_fire           (p_fire),
    .s_fire           (s_fire),
    .s_ctx            (s_ctx),
    .p_f2_busy        (p_f2_busy),
    .p_f2_ctx         (p_f2_ctx),
    .p_pb_busy        (p_pb_busy),
    .p_pb_ctx         (p_pb_ctx),
    .s_f2_busy        (s_f2_busy),
    .s_f2_ctx         (s_f2_ctx),
    .s_pb_busy        (s_pb_busy),
    .s_pb_ctx         (s_pb_ctx),
    .p_pb_push        (p_pb_push),
    .s_pb_push        (s_pb_push),
    .buf_count        (buf_count),
    .p_hold           (p_hold),
    .s_hold           (s_hold),
    .p_itcm_corr      (p_itcm_corr),
    .s_itcm_corr      (s_itcm_corr),
    .s_itcm           (s_itcm),
    .bank             (bank),
    .fresh_reg        (fresh_reg),
    .s_yield          (s_yield)
);
