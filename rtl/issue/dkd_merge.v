`include "dkd_defs.vh"

module dkd_merge #(
    parameter integer NCTX = `DKD_NCTX
) (
    input wire clk,
    input wire rst_n,

    // head packets from fetch
    input  wire [             NCTX-1:0] fe_head_valid,
    input  wire [   NCTX*`DKD_XLEN-1:0] fe_head_pc,
    input  wire [NCTX*4*`DKD_UOP_W-1:0] fe_head_uop,
    input  wire [   NCTX*`DKD_XLEN-1:0] fe_head_rmask,
    input  wire [             NCTX-1:0] fe_head_pred_taken,
    input  wire [   NCTX*`DKD_XLEN-1:0] fe_head_pred_pc,
    input  wire [ NCTX*`DKD_PRED_W-1:0] fe_head_pred_info,
    input  wire [             NCTX-1:0] fe_redirect_valid,
    output wire [             NCTX-1:0] mg_head_pop,

    // roles
    input wire [      `DKD_CTX_W-1:0] primary_ctx,
    input wire                        primary_valid,
    input wire [            NCTX-1:0] ctx_issue_en,
    input wire [NCTX*`DKD_PRIO_W-1:0] prio,

    // flush
    input wire [           NCTX-1:0] fl_kill_all,
    input wire [           NCTX-1:0] fl_kill_young,
    input wire [NCTX*`DKD_SEQ_W-1:0] fl_seq,

    // hazards from the pipeline, lsu, divider and trap
    input wire [        NCTX*3-1:0] sb_free_cnt,
    input wire [          NCTX-1:0] div_busy,
    input wire [NCTX*`DKD_XLEN-1:0] wb_busy,
    input wire [          NCTX-1:0] ctx_serial_busy,
    input wire [          NCTX-1:0] irq_hold,
    input wire [          NCTX-1:0] irq_entry,

    // issue bundle
    output wire [            `DKD_NSLOT-1:0] is_valid,
    output wire [ `DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    output wire [          `DKD_NSLOT*2-1:0] is_pos,
    output wire [ `DKD_NSLOT*`DKD_UOP_W-1:0] is_uop,
    output wire [  `DKD_NSLOT*`DKD_XLEN-1:0] is_pc,
    output wire [ `DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    output wire [            `DKD_NSLOT-1:0] is_first,
    output wire [            `DKD_NSLOT-1:0] is_last,
    output wire [          `DKD_NSLOT*3-1:0] is_npos,
    output wire [            `DKD_NSLOT-1:0] is_pred_taken,
    output wire [  `DKD_NSLOT*`DKD_XLEN-1:0] is_pred_pc,
    output wire [`DKD_NSLOT*`DKD_PRED_W-1:0] is_pred_info,

    // counter events
    output wire [`DKD_NSLOT-1:0] cnt_issue,
    output wire                  cnt_pstall
);

  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;
  localparam integer XW = `DKD_XLEN;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer PredW = `DKD_PRED_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer NSrc = NCTX * 4;
  localparam integer AgeW = 5;

  // per-context packet state
  reg  [NCTX-1:0] started_reg;
  reg  [     3:0] issued_reg      [0:NCTX-1];
  reg  [SeqW-1:0] seq_reg         [0:NCTX-1];
  reg  [SeqW-1:0] pkt_seq_reg     [0:NCTX-1];
  reg  [NCTX-1:0] serial_wait_reg;
  reg  [NCTX-1:0] boost_reg;

  wire [NCTX-1:0] kill;
  wire [NCTX-1:0] head_ok;
  wire [NCTX-1:0] go;
  wire [NCTX-1:0] sec_go;
  wire [NCTX-1:0] prim_onehot;
  wire [NCTX-1:0] done_now;
  wire [NCTX-1:0] has_serial;
  wire [NCTX-1:0] issued_prev;
  wire [     3:0] pend            [0:NCTX-1];
  wire [     3:0] op_valid        [0:NCTX-1];
  wire [     3:0] issued_now      [0:NCTX-1];
  wire [     2:0] npos            [0:NCTX-1];
  wire [SeqW-1:0] head_seq        [0:NCTX-1];

  // slot selects, one bit per context and position
  wire [NSrc-1:0] sel             [   0:S-1];

  genvar c;
  genvar k;
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
      wire [ 4*U-1:0] uop = fe_head_uop[c*4*U+:4*U];
      wire [     3:0] op_serial;
      wire            ops_ready;
      wire            has_store;
      wire            has_div;
      wire [     1:0] store_recent;
      wire            div_recent;
      wire [     2:0] free_cnt = sb_free_cnt[c*3+:3];
      wire [CtxW-1:0] index = c;

      for (k = 0; k < 4; k = k + 1) begin : g_pos
        assign op_valid[c][k] = uop[k*U+`DKD_UOP_V];
        assign op_serial[k] = uop[k*U+`DKD_UOP_V] & uop[k*U+`DKD_UOP_SERIAL];
        assign issued_now[c][k] = sel[0][c*4+k] | sel[1][c*4+k] | sel[2][c*4+k] | sel[3][c*4+k];
      end

      dkd_scoreboard u_scoreboard (
          .clk         (clk),
          .rst_n       (rst_n),
          .head_uop    (uop),
          .head_rmask  (fe_head_rmask[c*XW+:XW]),
          .issue_pos   (issued_now[c]),
          .issue_seq   (head_seq[c]),
          .kill_all    (fl_kill_all[c]),
          .kill_young  (fl_kill_young[c]),
          .kill_seq    (fl_seq[c*SeqW+:SeqW]),
          .wb_busy     (wb_busy[c*XW+:XW]),
          .ops_ready   (ops_ready),
          .has_store   (has_store),
          .has_div     (has_div),
          .issued_prev (issued_prev[c]),
          .store_recent(store_recent),
          .div_recent  (div_recent)
      );

      // packet-level readiness, a function of this context alone
      wire serial_ok = ~has_serial[c] | (~ctx_serial_busy[c] & ~issued_prev[c]);
      wire store_ok = ~has_store | (free_cnt > {1'b0, store_recent});
      wire div_ok = ~has_div | (~div_busy[c] & ~div_recent);
      wire start_ok = ~irq_hold[c] & ~serial_wait_reg[c] & ops_ready & serial_ok & store_ok & div_ok;

      assign has_serial[c] = |op_serial;
      assign kill[c] = fl_kill_all[c] | fl_kill_young[c] | fe_redirect_valid[c];
      assign head_ok[c] = fe_head_valid[c] & ~kill[c];
      assign pend[c] = op_valid[c] & ~issued_reg[c];
      assign go[c] = ctx_issue_en[c] & head_ok[c] & (started_reg[c] | start_ok);
      assign prim_onehot[c] = primary_valid & (primary_ctx == index);
      assign sec_go[c] = go[c] & (primary_ctx != index);
      assign done_now[c] = go[c] & ((pend[c] & ~issued_now[c]) == 4'b0000);
      assign head_seq[c] = started_reg[c] ? pkt_seq_reg[c] : seq_reg[c];
      assign npos[c] = {2'b00, op_valid[c][0]} + {2'b00, op_valid[c][1]}
                     + {2'b00, op_valid[c][2]} + {2'b00, op_valid[c][3]};

      // packet progress
      always @(posedge clk) begin
        if (!rst_n) begin
          started_reg[c] <= 1'b0;
          issued_reg[c]  <= 4'b0000;
          seq_reg[c]     <= {SeqW{1'b0}};
          pkt_seq_reg[c] <= {SeqW{1'b0}};
        end else if (kill[c]) begin
          started_reg[c] <= 1'b0;
          issued_reg[c]  <= 4'b0000;
          if (fl_kill_young[c]) begin
            seq_reg[c] <= fl_seq[c*SeqW+:SeqW] + 1'b1;
          end
        end else begin
          if (done_now[c]) begin
            started_reg[c] <= 1'b0;
            issued_reg[c]  <= 4'b0000;
          end else if (issued_now[c] != 4'b0000) begin
            started_reg[c] <= 1'b1;
            issued_reg[c]  <= issued_reg[c] | issued_now[c];
          end
          if (!started_reg[c] && issued_now[c] != 4'b0000) begin
            pkt_seq_reg[c] <= seq_reg[c];
            seq_reg[c]     <= seq_reg[c] + 1'b1;
          end
        end
      end

      // a serial packet holds back the next one until it has left wb
      always @(posedge clk) begin
        if (!rst_n) begin
          serial_wait_reg[c] <= 1'b0;
        end else if (fl_kill_all[c]) begin
          serial_wait_reg[c] <= 1'b0;
        end else if (done_now[c] && has_serial[c]) begin
          serial_wait_reg[c] <= 1'b1;
        end else if (!ctx_serial_busy[c] && !issued_prev[c]) begin
          serial_wait_reg[c] <= 1'b0;
        end
      end

      // an interrupt entry boosts the handler's first packet until it has fully issued
      always @(posedge clk) begin
        if (!rst_n) begin
          boost_reg[c] <= 1'b0;
        end else if (irq_entry[c]) begin
          boost_reg[c] <= 1'b1;
        end else if (done_now[c]) begin
          boost_reg[c] <= 1'b0;
        end
      end
    end
  endgenerate

  // primary issue
  reg [3:0] prim_pend;
  integer n;
  always @* begin
    prim_pend = 4'b0000;
    for (n = 0; n < NCTX; n = n + 1) begin
      if (prim_onehot[n]) begin
        prim_pend = prim_pend | pend[n];
      end
    end
  end

  wire                    prim_go = |(prim_onehot & go);
  wire [             3:0] prim_take = prim_go ? prim_pend : 4'b0000;
  wire [             3:0] slot_free = ~prim_take;

  // secondary requests
  wire [      2*NCTX-1:0] alu_req;
  wire [2*NCTX*PrioW-1:0] alu_prio;
  wire [      2*NCTX-1:0] alu_boost;
  wire [      4*NCTX-1:0] alu_gnt;
  wire [        NCTX-1:0] mac_req;
  wire [        NCTX-1:0] mac_gnt;
  wire [        NCTX-1:0] ls_req;
  wire [        NCTX-1:0] ls_gnt;

  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_req
      wire [1:0] alu_won = alu_gnt[c*2+:2] | alu_gnt[2*NCTX+c*2+:2];

      assign alu_req[c*2+:2] = sec_go[c] ? pend[c][1:0] : 2'b00;
      assign alu_prio[c*2*PrioW+:2*PrioW] = {2{prio[c*PrioW+:PrioW]}};
      assign alu_boost[c*2+:2] = {2{boost_reg[c]}};
      assign mac_req[c] = sec_go[c] & pend[c][2];

      // the slot-3 op goes last so that a mispredict or a waiting load never
      // strands unissued ops of its own packet in a flushed packet buffer
      assign ls_req[c] = sec_go[c] & pend[c][3] & (~pend[c][0] | alu_won[0])
                       & (~pend[c][1] | alu_won[1]) & (~pend[c][2] | mac_gnt[c]);
    end
  endgenerate

  dkd_arb #(
      .NREQ  (2 * NCTX),
      .NGNT  (2),
      .PRIO_W(PrioW),
      .AGE_W (AgeW)
  ) u_alu_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (alu_req),
      .prio (alu_prio),
      .boost(alu_boost),
      .free (slot_free[1:0]),
      .gnt  (alu_gnt)
  );

  dkd_arb #(
      .NREQ  (NCTX),
      .NGNT  (1),
      .PRIO_W(PrioW),
      .AGE_W (AgeW)
  ) u_mac_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (mac_req),
      .prio (prio),
      .boost(boost_reg),
      .free (slot_free[2]),
      .gnt  (mac_gnt)
  );

  dkd_arb #(
      .NREQ  (NCTX),
      .NGNT  (1),
      .PRIO_W(PrioW),
      .AGE_W (AgeW)
  ) u_ls_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ls_req),
      .prio (prio),
      .boost(boost_reg),
      .free (slot_free[3]),
      .gnt  (ls_gnt)
  );

  // slot selects
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_sel
      wire prim_here = prim_onehot[c] & prim_go;

      assign sel[0][c*4+:4] = {2'b00, alu_gnt[c*2+1], (prim_here & prim_pend[0]) | alu_gnt[c*2]};
      assign sel[1][c*4+:4] = {
        2'b00, (prim_here & prim_pend[1]) | alu_gnt[2*NCTX+c*2+1], alu_gnt[2*NCTX+c*2]
      };
      assign sel[2][c*4+:4] = {1'b0, (prim_here & prim_pend[2]) | mac_gnt[c], 2'b00};
      assign sel[3][c*4+:4] = {(prim_here & prim_pend[3]) | ls_gnt[c], 3'b000};
    end
  endgenerate

  // issue bundle
  reg     [      S-1:0] slot_valid;
  reg     [ S*CtxW-1:0] slot_ctx;
  reg     [    S*2-1:0] slot_pos;
  reg     [    S*U-1:0] slot_uop;
  reg     [   S*XW-1:0] slot_pc;
  reg     [ S*SeqW-1:0] slot_seq;
  reg     [      S-1:0] slot_first;
  reg     [      S-1:0] slot_last;
  reg     [    S*3-1:0] slot_npos;
  reg     [      S-1:0] slot_pred_taken;
  reg     [   S*XW-1:0] slot_pred_pc;
  reg     [S*PredW-1:0] slot_pred_info;
  reg     [   NCTX-1:0] ctx_hit;
  integer               slot;
  integer               ctx;
  integer               pos;

  always @* begin
    slot_valid      = {S{1'b0}};
    slot_ctx        = {S * CtxW{1'b0}};
    slot_pos        = {S * 2{1'b0}};
    slot_uop        = {S * U{1'b0}};
    slot_pc         = {S * XW{1'b0}};
    slot_seq        = {S * SeqW{1'b0}};
    slot_first      = {S{1'b0}};
    slot_last       = {S{1'b0}};
    slot_npos       = {S * 3{1'b0}};
    slot_pred_taken = {S{1'b0}};
    slot_pred_pc    = {S * XW{1'b0}};
    slot_pred_info  = {S * PredW{1'b0}};
    ctx_hit         = {NCTX{1'b0}};
    for (slot = 0; slot < S; slot = slot + 1) begin
      for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin
        ctx_hit[ctx] = |sel[slot][ctx*4+:4];
        for (pos = 0; pos < 4; pos = pos + 1) begin
          if (sel[slot][ctx*4+pos]) begin
            slot_pos[slot*2+:2] = slot_pos[slot*2+:2] | pos[1:0];
            slot_uop[slot*U+:U] = slot_uop[slot*U+:U] | fe_head_uop[(ctx*4+pos)*U+:U];
          end
        end
        if (ctx_hit[ctx]) begin
          slot_valid[slot] = 1'b1;
          slot_ctx[slot*CtxW+:CtxW] = slot_ctx[slot*CtxW+:CtxW] | ctx[CtxW-1:0];
          slot_pc[slot*XW+:XW] = slot_pc[slot*XW+:XW] | fe_head_pc[ctx*XW+:XW];
          slot_seq[slot*SeqW+:SeqW] = slot_seq[slot*SeqW+:SeqW] | head_seq[ctx];
          slot_first[slot] = slot_first[slot] | ~started_reg[ctx];
          slot_last[slot] = slot_last[slot] | done_now[ctx];
          slot_npos[slot*3+:3] = slot_npos[slot*3+:3] | npos[ctx];
          slot_pred_taken[slot] = slot_pred_taken[slot] | fe_head_pred_taken[ctx];
          slot_pred_pc[slot*XW+:XW] = slot_pred_pc[slot*XW+:XW] | fe_head_pred_pc[ctx*XW+:XW];
          slot_pred_info[slot*PredW+:PredW] = slot_pred_info[slot*PredW+:PredW]
                                            | fe_head_pred_info[ctx*PredW+:PredW];
        end
      end
    end
  end

  assign is_valid      = slot_valid;
  assign is_ctx        = slot_ctx;
  assign is_pos        = slot_pos;
  assign is_uop        = slot_uop;
  assign is_pc         = slot_pc;
  assign is_seq        = slot_seq;
  assign is_first      = slot_first;
  assign is_last       = slot_last;
  assign is_npos       = slot_npos;
  assign is_pred_taken = slot_pred_taken;
  assign is_pred_pc    = slot_pred_pc;
  assign is_pred_info  = slot_pred_info;
  assign mg_head_pop   = done_now;

  // counter events
  assign cnt_issue     = slot_valid;
  assign cnt_pstall    = |(prim_onehot & head_ok) & ~prim_go;

endmodule
