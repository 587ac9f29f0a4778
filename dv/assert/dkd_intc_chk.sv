module dkd_intc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] irq_ack,
    input logic [ 3:0] irq_req,
    input logic [27:0] irq_code,
    input logic [15:0] irq_prio,
    input logic [15:0] ctx_level,
    input logic [ 3:0] ctx_irq_en,
    input logic [63:0] edge_pend_reg,
    input logic [63:0] cfg_edge_reg,
    input logic [63:0] clear_d1_reg,
    input logic [63:0] clear_d2_reg
);

  // edge state exists only for edge sources, a mode change takes one cycle
  a_edge_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((edge_pend_reg & ~cfg_edge_reg) == 64'd0) || (cfg_edge_reg != $past(
      cfg_edge_reg
  )));

  for (genvar c = 0; c < 4; c++) begin : g_ctx
    wire [6:0] code = irq_code[c*7+:7];
    wire [5:0] src = 6'(code - 7'd16);

    // a request is above the context level, enabled and names a source
    a_req_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_req[c] |-> (irq_prio[c*4+:4] > ctx_level[c*4+:4]) && ctx_irq_en[c]);
    a_req_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_req[c] |-> (code >= 7'd16) && (code < 7'd80));

    // a source cleared in the last two cycles is never presented
    a_req_not_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_req[c] |-> !clear_d1_reg[src] && !clear_d2_reg[src]);

    // entry is taken only on a presented request
    a_ack_on_req :
    assert property (@(posedge clk) disable iff (!rst_n) irq_ack[c] |-> irq_req[c]);
  end

endmodule

bind dkd_intc dkd_intc_chk u_intc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq_ack      (irq_ack),
    .irq_req      (irq_req),
    .irq_code     (irq_code),
    .irq_prio     (irq_prio),
    .ctx_level    (ctx_level),
    .ctx_irq_en   (ctx_irq_en),
    .edge_pend_reg(edge_pend_reg),
    .cfg_edge_reg (cfg_edge_reg),
    .clear_d1_reg (clear_d1_reg),
    .clear_d2_reg (clear_d2_reg)
);
