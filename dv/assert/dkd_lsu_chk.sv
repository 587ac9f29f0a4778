module dkd_lsu_chk #(
    parameter int CTX     = 4,
    parameter int CTX_W   = 2,
    parameter int INDEX_W = 13,
    parameter int OP_W    = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ls_ex2_valid,
    input logic                   ls_ex2_done,
    input logic                   ls_ex2_wait,
    input logic                   ls_ex2_fault,
    input logic [        CTX-1:0] ls_wb_irrevocable,
    input logic                   dr_valid,
    input logic [      CTX_W-1:0] dr_ctx,
    input logic                   sr_valid,
    input logic                   sr_write,
    input logic [      CTX_W-1:0] sr_owner,
    input logic [        CTX-1:0] sb_pop,
    input logic [        CTX-1:0] head_valid,
    input logic                   ex1_in_tcm,
    input logic                   ex1_sum_in_tcm,
    input logic                   lr_read,
    input logic [      CTX_W-1:0] lr_ctx,
    input logic [    INDEX_W-1:0] lr_index,
    input logic [        CTX-1:0] wr_done,
    input logic [CTX*INDEX_W-1:0] wr_index,
    input logic                   ls_wb_retry,
    input logic                   wb_start,
    input logic [      CTX_W-1:0] wb_ctx,
    input logic                   ex2_start,
    input logic [      CTX_W-1:0] ex2_ctx,
    input logic [        CTX-1:0] wr_valid,
    input logic [      CTX*4-1:0] wr_strb,
    input logic [     CTX*32-1:0] wr_data,
    input logic [      CTX*7-1:0] wr_check,
    input logic [        CTX-1:0] wr_drop,
    input logic [        CTX-1:0] drop_pend,
    input logic                   drop_report,
    input logic                   rl_ecc_corr,
    input logic                   rl_ecc_uncorr,
    input logic [   CTX*OP_W-1:0] wait_op,
    input logic [     CTX*28-1:0] wait_gran,
    input logic                   rl_gnt,
    input logic [        CTX-1:0] rl_pick,
    input logic                   lk_gnt,
    input logic                   ex1_lr,
    input logic [           31:4] ex1_gran,
    input logic                   c1_pick,
    input logic                   pick_drain,
    input logic [      CTX_W-1:0] pick_ctx,
    input logic [        CTX-1:0] wr_written,
    input logic                   dma_write,
    input logic [    INDEX_W-1:0] dma_index,
    input logic                   cw_valid,
    input logic [      CTX_W-1:0] cw_ctx,
    input logic [           31:4] cw_addr,
    input logic [        CTX-1:0] pend_commit,
    input logic [     CTX*28-1:0] pend_gran,
    input logic [        CTX-1:0] resv_valid
);

  localparam logic [27-INDEX_W:0] TcmTop = 28'(`DKD_DTCM_BASE >> 4) >> INDEX_W;

  // ex2 answers at most one way, and only for a valid operation
  a_ex2_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ls_ex2_done, ls_ex2_wait, ls_ex2_fault}
  ));
  a_ex2_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ls_ex2_valid |-> !(ls_ex2_done || ls_ex2_wait || ls_ex2_fault));

  // a read on the bus cannot be flushed
  a_dr_irrevocable :
  assert property (@(posedge clk) disable iff (!rst_n) dr_valid |-> ls_wb_irrevocable[dr_ctx]);
  a_sr_irrevocable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && !sr_write |-> ls_wb_irrevocable[sr_owner]);

  // drains take only committed heads
  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_pop & ~head_valid) == '0);

  // the d-tcm decode from the operands agrees with the sum
  a_tcm_decode :
  assert property (@(posedge clk) disable iff (!rst_n) ex1_in_tcm == ex1_sum_in_tcm);

  // an lr.w bank read in the cycle of another context's drain to its granule
  function automatic logic lr_drain_meet(input logic [CTX_W-1:0] ctx, input logic [INDEX_W-1:0] index,
                                         input logic [CTX-1:0] done, input logic [CTX*INDEX_W-1:0] written);
    lr_drain_meet = 1'b0;
    for (int d = 0; d < CTX; d++) begin
      if (done[d] && d != int'(ctx) && written[d*INDEX_W+:INDEX_W] == index) lr_drain_meet = 1'b1;
    end
  endfunction

  // check bits of a whole-word write, from the h-matrix of the interface
  // description: data bit i has the i-th smallest 7-bit column of weight 3
  function automatic logic [6:0] check_of(input logic [31:0] data);
    logic [6:0] check;
    int i;
    check = '0;
    i = 0;
    for (int v = 1; v < 128; v++) begin
      if ($countones(v) == 3 && i < 32) begin
        if (data[i]) check ^= 7'(v);
        i++;
      end
    end
    return check;
  endfunction

  for (genvar c = 0; c < CTX; c++) begin : g_write
    a_whole_word_check :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[c] && wr_strb[c*4+:4] == 4'hF |->
        wr_check[c*7+:7] == check_of(wr_data[c*32+:32]));

    // a drop ends its write, and the context drains nothing until it is reported
    a_drop_done :
    assert property (@(posedge clk) disable iff (!rst_n) wr_drop[c] |-> wr_done[c]);
    a_drop_holds_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_pend[c] |-> !(wr_valid[c] && wr_strb[c*4+:4] != 4'hF));
  end

  // a load is retried from wb only after it answered in ex2, and its wait
  // record is free of any operation starting from ex2
  a_retry_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) ls_wb_retry |-> $past(ls_ex2_done));
  a_retry_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_start && ex2_start |-> wb_ctx != ex2_ctx);

  // An lr.w reservation is taken at the read that gave the lr.w its value: the
  // d-tcm bank read in ex1 or of a retry, the d-cache lookup in ex1 or the c1
  // read of a waiting lr.w. A write of another context to the granule from
  // that cycle until the commit leaves no reservation.
  function automatic logic other_write(input int c, input logic [27:0] gran);
    other_write = dma_write && {TcmTop, dma_index} == gran;
    for (int d = 0; d < CTX; d++) begin
      if (d != c && wr_written[d] && {TcmTop, wr_index[d*INDEX_W+:INDEX_W]} == gran)
        other_write = 1'b1;
    end
    if (cw_valid && int'(cw_ctx) != c && cw_addr == gran) other_write = 1'b1;
  endfunction

  for (genvar c = 0; c < CTX; c++) begin : g_resv
    logic        read_now;
    logic [27:0] read_gran;
    logic        track_reg;
    logic        hit_reg;
    logic [27:0] track_gran_reg;

    wire wait_lr = wait_op[c*OP_W+:OP_W] == `DKD_LSU_LR;

    always_comb begin
      read_now  = 1'b1;
      read_gran = wait_gran[c*28+:28];
      if (lr_read && int'(lr_ctx) == c) read_gran = {TcmTop, lr_index};
      else if (lk_gnt && ex1_lr && int'(lr_ctx) == c) read_gran = ex1_gran;
      else if (rl_gnt && rl_pick[c] && wait_lr) read_gran = wait_gran[c*28+:28];
      else if (c1_pick && !pick_drain && int'(pick_ctx) == c && wait_lr)
        read_gran = wait_gran[c*28+:28];
      else read_now = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        track_reg <= 1'b0;
        hit_reg   <= 1'b0;
      end else if (read_now) begin
        track_reg <= 1'b1;
        hit_reg <= other_write(c, read_gran);
        track_gran_reg <= read_gran;
      end else begin
        hit_reg <= hit_reg | other_write(c, track_gran_reg);
      end
    end

    a_resv_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_commit[c] && track_reg && track_gran_reg == pend_gran[c*28+:28] &&
        (hit_reg || other_write(c, track_gran_reg)) |=> !resv_valid[c]);
  end

  c_wb_retry :
  cover property (@(posedge clk) disable iff (!rst_n) wb_start);
  c_retry_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) rl_ecc_corr);
  c_retry_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) rl_ecc_uncorr);
  c_drain_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop_report);

  c_lr_drain_meet :
  cover property (@(posedge clk) disable iff (!rst_n)
      lr_read && lr_drain_meet(lr_ctx, lr_index, wr_done, wr_index));

endmodule

bind dkd_lsu dkd_lsu_chk #(
    .CTX    (Ctx),
    .CTX_W  (CtxW),
    .INDEX_W(TcmAw - 4),
    .OP_W   (`DKD_OP_W)
) u_lsu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ls_ex2_valid(ls_ex2_valid),
    .ls_ex2_done(ls_ex2_done),
    .ls_ex2_wait(ls_ex2_wait),
    .ls_ex2_fault(ls_ex2_fault),
    .ls_wb_irrevocable(ls_wb_irrevocable),
    .dr_valid(dr_valid),
    .dr_ctx(dr_ctx),
    .sr_valid(sr_valid),
    .sr_write(sr_write),
    .sr_owner(u_io.sr_owner_reg),
    .sb_pop(sb_pop),
    .head_valid(head_valid),
    .ex1_in_tcm(u_ex.ex1_in_tcm),
    .ex1_sum_in_tcm(u_ex.ex1_region == RegionTcm),
    .lr_read(u_resv.lr_read),
    .lr_ctx(u_resv.lr_ctx),
    .lr_index(u_resv.lr_index),
    .wr_done(wr_done),
    .wr_index(wr_index),
    .ls_wb_retry(ls_wb_retry),
    .wb_start(wb_start),
    .wb_ctx(wb_ctx),
    .ex2_start(ex2_start),
    .ex2_ctx(ex2_ctx),
    .wr_valid(wr_valid),
    .wr_strb(wr_strb),
    .wr_data(wr_data),
    .wr_check(wr_check),
    .wr_drop(wr_drop),
    .drop_pend(drop_pend_reg),
    .drop_report(drop_valid && !io_err_set),
    .rl_ecc_corr(rl_ecc_corr),
    .rl_ecc_uncorr(rl_ecc_uncorr),
    .wait_op(wait_op),
    .wait_gran(wait_gran),
    .rl_gnt(rl_gnt),
    .rl_pick(rl_pick),
    .lk_gnt(lk_gnt),
    .ex1_lr(ex1_lr),
    .ex1_gran(ex1_word_addr[31:4]),
    .c1_pick(u_dcache.c1_pick),
    .pick_drain(u_dcache.pick_drain),
    .pick_ctx(u_dcache.pick_ctx),
    .wr_written(wr_written),
    .dma_write(dma_bank_write),
    .dma_index(dma_bank_index),
    .cw_valid(cw_valid),
    .cw_ctx(cw_ctx),
    .cw_addr(cw_addr),
    .pend_commit(u_resv.pend_commit),
    .pend_gran(u_resv.pend_gran_reg),
    .resv_valid(u_resv.resv_valid_reg)
);
