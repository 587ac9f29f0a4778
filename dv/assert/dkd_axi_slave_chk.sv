module dkd_axi_slave_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axi_awready,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic        s_axi_arready,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic        s_axi_rvalid,
    input logic        itcm_dma_req,
    input logic        itcm_dma_gnt,
    input logic        itcm_dma_we,
    input logic [13:0] itcm_dma_addr,
    input logic [31:0] itcm_dma_wdata,
    input logic [ 3:0] itcm_dma_wstrb,
    input logic        itcm_dma_rvalid,
    input logic        dtcm_dma_req,
    input logic        dtcm_dma_gnt,
    input logic        dtcm_dma_we,
    input logic [14:0] dtcm_dma_addr,
    input logic [31:0] dtcm_dma_wdata,
    input logic [ 3:0] dtcm_dma_wstrb,
    input logic        dtcm_dma_rvalid,
    input logic        wr_busy_reg,
    input logic        wr_resp_reg,
    input logic        wr_accept_done_reg,
    input logic        wr_beat_done,
    input logic        wq_last,
    input logic        ret_valid_reg,
    input logic        ret_itcm_reg,
    input logic        ret_decerr_reg,
    input logic        rq_push,
    input logic        rq_in_ready,
    input logic [ 2:0] rq_count,
    input logic [ 1:0] rd_pending_reg
);

  // nothing moves while reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid
                 && !itcm_dma_req && !dtcm_dma_req);

  // a tcm request is held unchanged until it is granted, write data only for writes
  a_itcm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      itcm_dma_req && !itcm_dma_gnt |=> itcm_dma_req && $stable(
      itcm_dma_we
  ) && $stable(
      itcm_dma_addr
  ) && (!itcm_dma_we || ($stable(
      itcm_dma_wdata
  ) && $stable(
      itcm_dma_wstrb
  ))));
  a_dtcm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtcm_dma_req && !dtcm_dma_gnt |=> dtcm_dma_req && $stable(
      dtcm_dma_we
  ) && $stable(
      dtcm_dma_addr
  ) && (!dtcm_dma_we || ($stable(
      dtcm_dma_wdata
  ) && $stable(
      dtcm_dma_wstrb
  ))));

  // read data arrives one cycle after the grant
  a_itcm_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid_reg && !ret_decerr_reg && ret_itcm_reg |-> itcm_dma_rvalid);
  a_dtcm_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid_reg && !ret_decerr_reg && !ret_itcm_reg |-> dtcm_dma_rvalid);

  // response queue credit
  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push |-> rq_in_ready);
  a_rq_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, rq_count} + {2'b00, rd_pending_reg}) <= 4'd4);

  // write beats belong to an accepted burst, the response follows the last one
  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> wr_busy_reg && !wr_accept_done_reg);
  a_last_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_beat_done && wq_last |-> wr_accept_done_reg);
  a_busy_or_resp :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_busy_reg && wr_resp_reg));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid);

endmodule

bind dkd_axi_slave dkd_axi_slave_chk u_axi_slave_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axi_awready     (s_axi_awready),
    .s_axi_wvalid      (s_axi_wvalid),
    .s_axi_wready      (s_axi_wready),
    .s_axi_arready     (s_axi_arready),
    .s_axi_bvalid      (s_axi_bvalid),
    .s_axi_bready      (s_axi_bready),
    .s_axi_rvalid      (s_axi_rvalid),
    .itcm_dma_req      (itcm_dma_req),
    .itcm_dma_gnt      (itcm_dma_gnt),
    .itcm_dma_we       (itcm_dma_we),
    .itcm_dma_addr     (itcm_dma_addr),
    .itcm_dma_wdata    (itcm_dma_wdata),
    .itcm_dma_wstrb    (itcm_dma_wstrb),
    .itcm_dma_rvalid   (itcm_dma_rvalid),
    .dtcm_dma_req      (dtcm_dma_req),
    .dtcm_dma_gnt      (dtcm_dma_gnt),
    .dtcm_dma_we       (dtcm_dma_we),
    .dtcm_dma_addr     (dtcm_dma_addr),
    .dtcm_dma_wdata    (dtcm_dma_wdata),
    .dtcm_dma_wstrb    (dtcm_dma_wstrb),
    .dtcm_dma_rvalid   (dtcm_dma_rvalid),
    .wr_busy_reg       (wr_busy_reg),
    .wr_resp_reg       (wr_resp_reg),
    .wr_accept_done_reg(wr_accept_done_reg),
    .wr_beat_done      (wr_beat_done),
    .wq_last           (wq_last),
    .ret_valid_reg     (ret_valid_reg),
    .ret_itcm_reg      (ret_itcm_reg),
    .ret_decerr_reg    (ret_decerr_reg),
    .rq_push           (rq_push),
    .rq_in_ready       (rq_in_ready),
    .rq_count          (rq_count),
    .rd_pending_reg    (rd_pending_reg)
);
