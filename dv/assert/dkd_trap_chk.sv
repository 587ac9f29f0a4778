`include "dkd_defs.vh"

module dkd_trap_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [           `DKD_NSLOT-1:0] wb_valid,
    input logic [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input logic [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    input logic [  `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input logic [            `DKD_NCTX-1:0] trap_req_new,
    input logic [            `DKD_NCTX-1:0] trap_pend_reg,
    input logic [            `DKD_NCTX-1:0] csrw_req_new,
    input logic [            `DKD_NCTX-1:0] csrw_pend_reg,
    input logic [            `DKD_NCTX-1:0] mret_req_new,
    input logic [            `DKD_NCTX-1:0] mret_pend_reg,
    input logic [            `DKD_NCTX-1:0] res_valid,
    input logic [            `DKD_NCTX-1:0] res_ack,
    input logic [            `DKD_NCTX-1:0] ls_wb_done,
    input logic [            `DKD_NCTX-1:0] ls_wb_fault,
    input logic [            `DKD_NCTX-1:0] cm_valid,
    input logic [            `DKD_NCTX-1:0] halt_done,
    input logic [            `DKD_NCTX-1:0] wfi_sleep,
    input logic [            `DKD_NCTX-1:0] irq_ack,
    input logic [            `DKD_NCTX-1:0] rt_irq
);

  localparam int NSlot = `DKD_NSLOT;
  localparam int NCtx = `DKD_NCTX;
  localparam int XLen = `DKD_XLEN;
  localparam int MaxPend = NCtx;

  for (genvar ctx = 0; ctx < NCtx; ctx++) begin : g_ctx

    // the packet in wb is never older than the context pc. It can lie past
    // it, because packets of four nops are passed over before wb
    for (genvar slot = 0; slot < NSlot; slot++) begin : g_slot
      a_wb_not_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wb_valid[slot] && wb_ctx[slot*2+:2] == 2'(ctx))
          |-> (wb_pc[slot*XLen+:XLen] >= ctx_pc[ctx*XLen+:XLen]));
    end

    // a context queues at most one update per csr port
    a_trap_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trap_req_new[ctx] && trap_pend_reg[ctx]));
    a_csrw_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(csrw_req_new[ctx] && csrw_pend_reg[ctx]));
    a_mret_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(mret_req_new[ctx] && mret_pend_reg[ctx]));

    // queued updates drain before the context can reach wb again
    int pend_cycles;
    always_ff @(posedge clk) begin
      if (!rst_n || !(trap_pend_reg[ctx] || csrw_pend_reg[ctx] || mret_pend_reg[ctx])) begin
        pend_cycles <= 0;
      end else begin
        pend_cycles <= pend_cycles + 1;
      end
    end
    a_pend_bound :
    assert property (@(posedge clk) disable iff (!rst_n) pend_cycles < MaxPend);

    // handshakes
    a_res_ack :
    assert property (@(posedge clk) disable iff (!rst_n) res_ack[ctx] |-> res_valid[ctx]);
    a_fault_is_done :
    assert property (@(posedge clk) disable iff (!rst_n) ls_wb_fault[ctx] |-> ls_wb_done[ctx]);
    a_ack_is_entry :
    assert property (@(posedge clk) disable iff (!rst_n) irq_ack[ctx] |-> rt_irq[ctx]);
    a_stop_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(halt_done[ctx] && (cm_valid[ctx] || rt_irq[ctx])));
    a_sleep_commits :
    assert property (@(posedge clk) disable iff (!rst_n) wfi_sleep[ctx] |-> cm_valid[ctx]);
  end

endmodule

bind dkd_trap dkd_trap_chk u_trap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wb_valid     (wb_valid),
    .wb_ctx       (wb_ctx),
    .wb_pc        (wb_pc),
    .ctx_pc       (ctx_pc),
    .trap_req_new (trap_req_new),
    .trap_pend_reg(trap_pend_reg),
    .csrw_req_new (csrw_req_new),
    .csrw_pend_reg(csrw_pend_reg),
    .mret_req_new (mret_req_new),
    .mret_pend_reg(mret_pend_reg),
    .res_valid    (res_valid),
    .res_ack      (res_ack),
    .ls_wb_done   (ls_wb_done),
    .ls_wb_fault  (ls_wb_fault),
    .cm_valid     (cm_valid),
    .halt_done    (halt_done),
    .wfi_sleep    (wfi_sleep),
    .irq_ack      (irq_ack),
    .rt_irq       (rt_irq)
);
