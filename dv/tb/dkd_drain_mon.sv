module dkd_drain_mon #(
    parameter int NCTX = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NCTX-1:0] sb_pop
);

  always @(posedge clk) begin
    if (rst_n)
      for (int c = 0; c < NCTX; c++) if (sb_pop[c]) dkd_tb_pkg::on_drain(c);
  end

endmodule

bind dkd_lsu dkd_drain_mon #(
    .NCTX(Ctx)
) u_drain_mon (
    .clk(clk),
    .rst_n(rst_n),
    .sb_pop(sb_pop)
);
