`include "dkd_defs.vh"

module dkd_merge_chk #(
    parameter int NCTX = `DKD_NCTX
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                 NCTX-1:0] fe_head_valid,
    input logic [    NCTX*4*`DKD_UOP_W-1:0] fe_head_uop,
    input logic [                 NCTX-1:0] fe_redirect_valid,
    input logic [                 NCTX-1:0] mg_head_pop,
    input logic [                      1:0] primary_ctx,
    input logic                             primary_valid,
    input logic [                 NCTX-1:0] ctx_issue_en,
    input logic [                 NCTX-1:0] fl_kill_all,
    input logic [                 NCTX-1:0] fl_kill_young,
    input logic [      NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input logic [               NCTX*3-1:0] sb_free_cnt,
    input logic [                 NCTX-1:0] ctx_serial_busy,
    input logic [                 NCTX-1:0] irq_hold,
    input logic [                 NCTX-1:0] irq_ack,
    input logic [                 NCTX-1:0] boost_reg,
    input logic [           `DKD_NSLOT-1:0] is_valid,
    input logic [         `DKD_NSLOT*2-1:0] is_ctx,
    input logic [         `DKD_NSLOT*2-1:0] is_pos,
    input logic [`DKD_NSLOT*`DKD_UOP_W-1:0] is_uop,
    input logic [`DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input logic [           `DKD_NSLOT-1:0] is_first,
    input logic [           `DKD_NSLOT-1:0] is_last,
    input logic [           `DKD_NSLOT-1:0] cnt_issue
);

  localparam int S = `DKD_NSLOT;
  localparam int U = `DKD_UOP_W;
  localparam int SeqW = `DKD_SEQ_W;

  // what each slot carries this cycle
  logic [3:0] now_mask[NCTX];
  logic [NCTX-1:0] ctx_now;
  logic [NCTX-1:0] first_now;
  logic [NCTX-1:0] last_now;
  logic [NCTX-1:0] kill;
  logic [NCTX-1:0] serial_pkt;
  logic [NCTX-1:0] store_pkt;
  logic [3:0] valid_mask[NCTX];

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      now_mask[c] = 4'b0000;
      first_now[c] = 1'b0;
      last_now[c] = 1'b0;
      kill[c] = fl_kill_all[c] | fl_kill_young[c] | fe_redirect_valid[c];
      serial_pkt[c] = 1'b0;
      store_pkt[c] = 1'b0;
      for (int k = 0; k < 4; k++) begin
        logic [U-1:0] u;
        u = fe_head_uop[(c*4+k)*U+:U];
        valid_mask[c][k] = u[`DKD_UOP_V];
        serial_pkt[c] |= u[`DKD_UOP_V] & u[`DKD_UOP_SERIAL];
        store_pkt[c] |= u[`DKD_UOP_V] && u[`DKD_UOP_FU] ==
        `DKD_FU_LSU
        && (u[`DKD_UOP_OP] == `DKD_LSU_SB || u[`DKD_UOP_OP] ==
        `DKD_LSU_SH
        || u[`DKD_UOP_OP] == `DKD_LSU_SW);
      end
    end
    for (int s = 0; s < S; s++) begin
      if (is_valid[s] && int'(is_ctx[s*2+:2]) < NCTX) begin
        now_mask[is_ctx[s*2+:2]][is_pos[s*2+:2]] = 1'b1;
        first_now[is_ctx[s*2+:2]] = is_first[s];
        last_now[is_ctx[s*2+:2]] = is_last[s];
      end
    end
    for (int c = 0; c < NCTX; c++) ctx_now[c] = now_mask[c] != 4'b0000;
  end

  // history: ops of the head issued earlier, expected sequence number, recent stores
  logic [3:0] done_reg[NCTX];
  logic [SeqW-1:0] seq_reg[NCTX];
  logic [NCTX-1:0] prev_issue_reg;
  logic [NCTX-1:0] store1_reg;
  logic [NCTX-1:0] store2_reg;
  logic [NCTX-1:0] boosted_reg;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      if (!rst_n) begin
        done_reg[c] <= 4'b0000;
        seq_reg[c] <= '0;
        prev_issue_reg[c] <= 1'b0;
        store1_reg[c] <= 1'b0;
        store2_reg[c] <= 1'b0;
        boosted_reg[c] <= 1'b0;
      end else begin
        if (irq_ack[c]) boosted_reg[c] <= 1'b1;
        else if (mg_head_pop[c]) boosted_reg[c] <= 1'b0;
        if (kill[c] || mg_head_pop[c]) done_reg[c] <= 4'b0000;
        else done_reg[c] <= done_reg[c] | now_mask[c];
        if (fl_kill_young[c]) seq_reg[c] <= fl_seq[c*SeqW+:SeqW] + 1'b1;
        else if (ctx_now[c] && first_now[c]) seq_reg[c] <= seq_reg[c] + 1'b1;
        prev_issue_reg[c] <= ctx_now[c];
        store1_reg[c] <= ctx_now[c] && now_mask[c][3] && store_pkt[c];
        store2_reg[c] <= store1_reg[c];
      end
    end
  end

  generate
    for (genvar s = 0; s < S; s++) begin : g_slot
      wire [1:0] ctx = is_ctx[s*2+:2];
      wire [1:0] pos = is_pos[s*2+:2];

      // slot kinds, live heads, no second issue
      a_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_valid[s] |-> ((s < 2) ? (pos < 2) : (int'(pos) == s)));
      a_ctx_range :
      assert property (@(posedge clk) disable iff (!rst_n) is_valid[s] |-> int'(ctx) < NCTX);
      a_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_valid[s] |-> fe_head_valid[ctx] && !kill[ctx] && ctx_issue_en[ctx]);
      a_valid_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_valid[s] |-> is_uop[s*U+`DKD_UOP_V] && is_uop[s*U+:U] == fe_head_uop[(ctx*4+pos)*U+:U]);
      a_once :
      assert property (@(posedge clk) disable iff (!rst_n) is_valid[s] |-> !done_reg[ctx][pos]);
      a_seq :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_valid[s] && is_first[s] |-> is_seq[s*SeqW+:SeqW] == seq_reg[ctx]);
      a_count :
      assert property (@(posedge clk) disable iff (!rst_n) cnt_issue[s] == is_valid[s]);

      // the primary on its own slots
      a_prim_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_valid[s] && ctx == primary_ctx |-> primary_valid && int'(pos) == s && is_last[s]);

      for (genvar t = s + 1; t < S; t++) begin : g_pair
        a_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            is_valid[s] && is_valid[t] |-> is_ctx[s*2+:2] != is_ctx[t*2+:2]
            || is_pos[s*2+:2] != is_pos[t*2+:2]);
        a_same_flags :
        assert property (@(posedge clk) disable iff (!rst_n)
            is_valid[s] && is_valid[t] && is_ctx[s*2+:2] == is_ctx[t*2+:2]
            |-> is_first[s] == is_first[t] && is_last[s] == is_last[t]);
      end
    end

    // a slot-3 op completes its packet
    a_ls_last :
    assert property (@(posedge clk) disable iff (!rst_n) is_valid[3] |-> is_last[3]);

    for (genvar c = 0; c < NCTX; c++) begin : g_ctx
      // a head pops exactly when all of its valid ops have issued once
      a_pop :
      assert property (@(posedge clk) disable iff (!rst_n)
          mg_head_pop[c] == (ctx_now[c] && (done_reg[c] | now_mask[c]) == valid_mask[c]));
      a_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] |-> last_now[c] == mg_head_pop[c]);
      a_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] |-> first_now[c] == (done_reg[c] == 4'b0000));

      // the primary issues whole
      a_prim_whole :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] && primary_valid && int'(primary_ctx) == c |-> now_mask[c] == (valid_mask[c] & ~done_reg[c]));

      // start rules of a packet
      a_irq_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] && first_now[c] |-> !irq_hold[c]);
      a_serial :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] && first_now[c] && serial_pkt[c] |-> !ctx_serial_busy[c] && !prev_issue_reg[c]);
      // boost from an interrupt entry to the end of the next packet's issue
      a_boost :
      assert property (@(posedge clk) disable iff (!rst_n) boost_reg[c] == boosted_reg[c]);
      a_store :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_now[c] && first_now[c] && store_pkt[c]
          |-> int'(sb_free_cnt[c*3+:3]) > int'(store1_reg[c]) + int'(store2_reg[c]));
    end
  endgenerate

endmodule

bind dkd_merge dkd_merge_chk #(
    .NCTX(NCTX)
) u_merge_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_head_valid    (fe_head_valid),
    .fe_head_uop      (fe_head_uop),
    .fe_redirect_valid(fe_redirect_valid),
    .mg_head_pop      (mg_head_pop),
    .primary_ctx      (primary_ctx),
    .primary_valid    (primary_valid),
    .ctx_issue_en     (ctx_issue_en),
    .fl_kill_all      (fl_kill_all),
    .fl_kill_young    (fl_kill_young),
    .fl_seq           (fl_seq),
    .sb_free_cnt      (sb_free_cnt),
    .ctx_serial_busy  (ctx_serial_busy),
    .irq_hold         (irq_hold),
    .irq_ack          (irq_entry),
    .boost_reg        (boost_reg),
    .is_valid         (is_valid),
    .is_ctx           (is_ctx),
    .is_pos           (is_pos),
    .is_uop           (is_uop),
    .is_seq           (is_seq),
    .is_first         (is_first),
    .is_last          (is_last),
    .cnt_issue        (cnt_issue)
);
