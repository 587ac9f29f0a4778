`include "dkd_defs.vh"

module dkd_itcm_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    p_req,
    input logic [`DKD_ITCM_AW-1:4] p_addr,
    input logic                    s_req,
    input logic [`DKD_ITCM_AW-1:4] s_addr,
    input logic                    s_gnt,
    input logic                    itcm_dma_req,
    input logic                    itcm_dma_gnt,
    input logic                    itcm_dma_we,
    input logic [`DKD_ITCM_AW-1:2] itcm_dma_addr,
    input logic                    itcm_dma_rvalid,
    input logic [             1:0] rmw_state_reg
);

  // port s only asks for a free bank
  a_s_granted :
  assert property (@(posedge clk) disable iff (!rst_n) s_req |-> s_gnt);
  a_s_bank :
  assert property (@(posedge clk) disable iff (!rst_n) s_gnt && p_req |-> s_addr[4] != p_addr[4]);

  // dma only on a bank that no fetch port uses
  a_dma_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      itcm_dma_gnt |-> !(p_req && p_addr[4] == itcm_dma_addr[4]));
  a_dma_s :
  assert property (@(posedge clk) disable iff (!rst_n)
      itcm_dma_gnt |-> !(s_gnt && s_addr[4] == itcm_dma_addr[4]));
  a_dma_req :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_gnt |-> itcm_dma_req);
  a_dma_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_gnt |-> rmw_state_reg == 2'd0);

  // read data one cycle after a read grant
  a_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_rvalid == $past(
      itcm_dma_gnt && !itcm_dma_we
  ));

  // a granted partial write finishes its write
  a_rmw_state :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_state_reg <= 2'd2);

endmodule

bind dkd_itcm dkd_itcm_chk u_itcm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .p_req          (p_req),
    .p_addr         (p_addr),
    .s_req          (s_req),
    .s_addr         (s_addr),
    .s_gnt          (s_gnt),
    .itcm_dma_req   (itcm_dma_req),
    .itcm_dma_gnt   (itcm_dma_gnt),
    .itcm_dma_we    (itcm_dma_we),
    .itcm_dma_addr  (itcm_dma_addr),
    .itcm_dma_rvalid(itcm_dma_rvalid),
    .rmw_state_reg  (rmw_state_reg)
);
