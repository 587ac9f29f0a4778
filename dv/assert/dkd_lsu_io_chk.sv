`include "dkd_defs.vh"

module dkd_lsu_io_chk #(
    parameter int CTX = 4,
    parameter int CTX_W = 2,
    parameter int SYS_AW = 16,
    parameter int CNT_W = 3,
    parameter int DEV_WR_MAX = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dr_valid,
    input logic                 dr_ready,
    input logic [    CTX_W-1:0] dr_ctx,
    input logic                 dr_primary,
    input logic [         31:0] dr_addr,
    input logic [          1:0] dr_size,
    input logic                 dw_valid,
    input logic                 dw_ready,
    input logic [    CTX_W-1:0] dw_ctx,
    input logic [         31:0] dw_addr,
    input logic [          1:0] dw_size,
    input logic [         31:0] dw_data,
    input logic [          3:0] dw_strb,
    input logic                 dwr_valid,
    input logic [    CTX_W-1:0] dwr_ctx,
    input logic                 sr_valid,
    input logic                 sr_ready,
    input logic                 sr_write,
    input logic [   SYS_AW-1:0] sr_addr,
    input logic [         31:0] sr_wdata,
    input logic [          3:0] sr_strb,
    input logic                 sr_rvalid,
    input logic                 sr_resp_wait,
    input logic                 err_fifo_valid,
    input logic [    CTX_W-1:0] err_fifo_ctx,
    input logic [CTX*CNT_W-1:0] dev_cnt
);

  // requests are held until accepted
  a_dr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_valid && !dr_ready |=> dr_valid && $stable(
      {dr_ctx, dr_primary, dr_addr, dr_size}
  ));
  a_dw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && !dw_ready |=> dw_valid && $stable(
      {dw_ctx, dw_addr, dw_size, dw_data, dw_strb}
  ));
  a_sr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && !sr_ready |=> sr_valid && $stable(
      {sr_write, sr_addr, sr_wdata, sr_strb}
  ));

  // responses match outstanding requests
  a_dwr_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dwr_valid |-> err_fifo_valid && (err_fifo_ctx == dwr_ctx));
  a_sr_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sr_rvalid |-> sr_resp_wait);
  a_sr_one :
  assert property (@(posedge clk) disable iff (!rst_n) sr_resp_wait |-> !sr_valid);

  for (genvar c = 0; c < CTX; c++) begin : g_ctx
    a_dev_cnt_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(dev_cnt[c*CNT_W+:CNT_W]) <= DEV_WR_MAX);
  end

endmodule

bind dkd_lsu_io dkd_lsu_io_chk #(
    .CTX(Ctx),
    .CTX_W(CtxW),
    .SYS_AW(`DKD_SYS_AW),
    .CNT_W(DevCntW),
    .DEV_WR_MAX(DevWrMax)
) u_lsu_io_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dr_valid(dr_valid),
    .dr_ready(dr_ready),
    .dr_ctx(dr_ctx),
    .dr_primary(dr_primary),
    .dr_addr(dr_addr),
    .dr_size(dr_size),
    .dw_valid(dw_valid),
    .dw_ready(dw_ready),
    .dw_ctx(dw_ctx),
    .dw_addr(dw_addr),
    .dw_size(dw_size),
    .dw_data(dw_data),
    .dw_strb(dw_strb),
    .dwr_valid(dwr_valid),
    .dwr_ctx(dwr_ctx),
    .sr_valid(sr_valid),
    .sr_ready(sr_ready),
    .sr_write(sr_write),
    .sr_addr(sr_addr),
    .sr_wdata(sr_wdata),
    .sr_strb(sr_strb),
    .sr_rvalid(sr_rvalid),
    .sr_resp_wait(sr_resp_wait_reg),
    .err_fifo_valid(err_fifo_valid),
    .err_fifo_ctx(err_fifo_data[ErrFifoW-1:32]),
    .dev_cnt(dev_cnt_reg)
);
