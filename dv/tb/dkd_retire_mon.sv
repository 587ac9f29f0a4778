module dkd_retire_mon #(
    parameter int NCTX = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   NCTX-1:0] rt_valid,
    input logic [NCTX*32-1:0] rt_pc,
    input logic [NCTX*32-1:0] rt_next_pc,
    input logic [   NCTX-1:0] rt_trap,
    input logic [NCTX*32-1:0] rt_cause,
    input logic [NCTX*32-1:0] rt_tval,
    input logic [ NCTX*4-1:0] rt_we,
    input logic [NCTX*20-1:0] rt_rd,
    input logic [NCTX*128-1:0] rt_wdata,
    input logic [   NCTX-1:0] rt_acc_we,
    input logic [ NCTX*2-1:0] rt_acc,
    input logic [NCTX*40-1:0] rt_acc_data,
    input logic [   NCTX-1:0] rt_irq,
    input logic [   NCTX-1:0] rt_div_we,
    input logic [ NCTX*5-1:0] rt_div_rd,
    input logic [NCTX*32-1:0] rt_div_data
);

  import dkd_model_pkg::retire_t;

  // divide results first, they belong to packets that have already retired
  always @(posedge clk) begin
    retire_t seen;
    bit late[NCTX];
    if (rst_n) begin
      for (int c = 0; c < NCTX; c++)
        if (rt_div_we[c]) dkd_tb_pkg::on_divide(c, rt_div_rd[c*5+:5], rt_div_data[c*32+:32]);

      // a join that commits with the exit of its target in one cycle goes after it
      for (int c = 0; c < NCTX; c++) late[c] = rt_valid[c] && dkd_tb_pkg::retires_late(c, rt_irq[c]);
      for (int pass = 0; pass < 2; pass++)
      for (int c = 0; c < NCTX; c++) begin
        if (!rt_valid[c] || (pass == 1) != late[c]) continue;
        seen = '0;
        seen.pc = rt_pc[c*32+:32];
        seen.next_pc = rt_next_pc[c*32+:32];
        seen.trap = rt_trap[c];
        seen.irq = rt_irq[c];
        seen.cause = rt_cause[c*32+:32];
        seen.tval = rt_tval[c*32+:32];
        for (int k = 0; k < 4; k++) begin
          seen.we[k] = rt_we[c*4+k];
          seen.rd[k] = rt_rd[(c*4+k)*5+:5];
          seen.wdata[k] = rt_wdata[(c*4+k)*32+:32];
        end
        seen.acc_we = rt_acc_we[c];
        seen.acc = rt_acc[c*2+:2];
        seen.acc_data = rt_acc_data[c*40+:40];
        dkd_tb_pkg::on_retire(c, seen);
      end
    end
  end

endmodule
