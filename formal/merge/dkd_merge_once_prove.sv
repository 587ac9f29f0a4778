`include "dkd_defs.vh"

module dkd_merge_once_prove (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] in_head_valid,
    input wire [135:0] in_head_fields,
    input wire [  1:0] in_redirect,
    input wire [  1:0] primary_ctx,
    input wire         primary_valid,
    input wire [  1:0] ctx_issue_en,
    input wire [  7:0] prio,
    input wire [  1:0] fl_kill_all,
    input wire [  1:0] fl_kill_young,
    input wire [  7:0] fl_seq,
    input wire [  5:0] sb_free_cnt,
    input wire [  1:0] div_busy,
    input wire [  7:0] wb_busy_low,
    input wire [  1:0] ctx_serial_busy,
    input wire [  1:0] irq_hold,
    input wire [  1:0] irq_ack
);

  localparam integer C = 2;
  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // fetch model: the head holds until it is popped or the buffer is emptied
  reg [C-1:0] head_valid_reg;
  reg [4*U-1:0] head_uop_reg[0:C-1];
  reg [31:0] head_rmask_reg[0:C-1];
  wire [C-1:0] pop;
  wire [C-1:0] kill = fl_kill_all | fl_kill_young | in_redirect;

  // register fields cover x0..x3, operation codes cover loads, stores, lr and the
  // long-latency mac reads, the rest of the uop is zero
  function automatic [U-1:0] make_uop(input [16:0] f);
    reg [4:0] op;
    begin
      case (f[6:4])
        3'd0: op = 5'd0;
        3'd1: op = 5'd2;
        3'd2: op = 5'd5;
        3'd3: op = 5'd6;
        3'd4: op = 5'd7;
        3'd5: op = 5'd8;
        3'd6: op = 5'd10;
        default: op = 5'd16;
      endcase
      make_uop = {U{1'b0}};
      make_uop[`DKD_UOP_V] = f[0];
      make_uop[`DKD_UOP_FU] = {1'b0, f[3:1]};
      make_uop[`DKD_UOP_OP] = op;
      make_uop[`DKD_UOP_RD] = {3'b000, f[8:7]};
      make_uop[`DKD_UOP_RD_WE] = f[9] & (f[8:7] != 2'b00);
      make_uop[`DKD_UOP_RS1] = {3'b000, f[11:10]};
      make_uop[`DKD_UOP_RS1_RE] = f[12];
      make_uop[`DKD_UOP_RS2] = {3'b000, f[14:13]};
      make_uop[`DKD_UOP_RS2_RE] = f[15];
      make_uop[`DKD_UOP_SERIAL] = f[16];
    end
  endfunction

  // registers that the valid ops of a packet read or write, x0 left out
  function automatic [31:0] make_rmask(input [4*U-1:0] pkt);
    integer pos;
    reg [U-1:0] u;
    reg [31:0] uses;
    begin
      uses = 32'd0;
      for (pos = 0; pos < 4; pos = pos + 1) begin
        u = pkt[pos*U+:U];
        if (u[`DKD_UOP_V] && u[`DKD_UOP_RS1_RE]) uses = uses | (32'd1 << u[`DKD_UOP_RS1]);
        if (u[`DKD_UOP_V] && u[`DKD_UOP_RS2_RE]) uses = uses | (32'd1 << u[`DKD_UOP_RS2]);
        if (u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE]) uses = uses | (32'd1 << u[`DKD_UOP_RD]);
      end
      make_rmask = {uses[31:1], 1'b0};
    end
  endfunction

  wire [4*U-1:0] fresh_uop[0:C-1];
  genvar c;
  genvar k;
  generate
    for (c = 0; c < C; c = c + 1) begin : g_head
      for (k = 0; k < 4; k = k + 1) begin : g_pos
        assign fresh_uop[c][k*U+:U] = make_uop(in_head_fields[(c*4+k)*17+:17]);
      end
      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg[c] <= 1'b0;
          head_uop_reg[c]   <= {4 * U{1'b0}};
          head_rmask_reg[c] <= 32'd0;
        end else if (!head_valid_reg[c] || pop[c] || kill[c]) begin
          head_valid_reg[c] <= in_head_valid[c];
          head_uop_reg[c]   <= fresh_uop[c];
          head_rmask_reg[c] <= make_rmask(fresh_uop[c]);
        end
      end
    end
  endgenerate

  wire [S-1:0] is_valid;
  wire [S*2-1:0] is_ctx;
  wire [S*2-1:0] is_pos;
  wire [S*U-1:0] is_uop;
  wire [S*32-1:0] is_pc;
  wire [S*`DKD_SEQ_W-1:0] is_seq;
  wire [S-1:0] is_first;
  wire [S-1:0] is_last;
  wire [S*3-1:0] is_npos;
  wire [S-1:0] is_pred_taken;
  wire [S*32-1:0] is_pred_pc;
  wire [S*`DKD_PRED_W-1:0] is_pred_info;
  wire [S-1:0] cnt_issue;
  wire cnt_pstall;
  wire [C*32-1:0] wb_busy = {{28{1'b0}}, wb_busy_low[7:4], {28{1'b0}}, wb_busy_low[3:0]};

  dkd_merge #(
      .NCTX(C)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_head_valid     (head_valid_reg),
      .fe_head_pc        ({C * 32{1'b0}}),
      .fe_head_uop       ({head_uop_reg[1], head_uop_reg[0]}),
      .fe_head_rmask     ({head_rmask_reg[1], head_rmask_reg[0]}),
      .fe_head_pred_taken({C{1'b0}}),
      .fe_head_pred_pc   ({C * 32{1'b0}}),
      .fe_head_pred_info ({C * `DKD_PRED_W{1'b0}}),
      .fe_redirect_valid (in_redirect),
      .mg_head_pop       (pop),
      .primary_ctx       (primary_ctx),
      .primary_valid     (primary_valid),
      .ctx_issue_en      (ctx_issue_en),
      .prio              (prio),
      .fl_kill_all       (fl_kill_all),
      .fl_kill_young     (fl_kill_young),
      .fl_seq            (fl_seq),
      .sb_free_cnt       (sb_free_cnt),
      .div_busy          (div_busy),
      .wb_busy           (wb_busy),
      .ctx_serial_busy   (ctx_serial_busy),
      .irq_hold          (irq_hold),
      .irq_entry         (irq_ack),
      .is_valid          (is_valid),
      .is_ctx            (is_ctx),
      .is_pos            (is_pos),
      .is_uop            (is_uop),
      .is_pc             (is_pc),
      .is_seq            (is_seq),
      .is_first          (is_first),
      .is_last           (is_last),
      .is_npos           (is_npos),
      .is_pred_taken     (is_pred_taken),
      .is_pred_pc        (is_pred_pc),
      .is_pred_info      (is_pred_info),
      .cnt_issue         (cnt_issue),
      .cnt_pstall        (cnt_pstall)
  );

  // ops of the current head issued in earlier cycles
  reg [3:0] done_reg[0:C-1];
  reg [3:0] now_mask[0:C-1];
  wire [3:0] valid_mask[0:C-1];
  integer s;
  integer t;
  integer n;

  generate
    for (c = 0; c < C; c = c + 1) begin : g_valid
      for (k = 0; k < 4; k = k + 1) begin : g_pos
        assign valid_mask[c][k] = head_uop_reg[c][k*U+`DKD_UOP_V];
      end
      always @(posedge clk) begin
        if (!rst_n || pop[c] || kill[c]) begin
          done_reg[c] <= 4'b0000;
        end else begin
          done_reg[c] <= done_reg[c] | now_mask[c];
        end
      end
    end
  endgenerate

  always @(*) begin
    for (n = 0; n < C; n = n + 1) begin
      now_mask[n] = 4'b0000;
    end
    for (s = 0; s < S; s = s + 1) begin
      if (is_valid[s] && is_ctx[s*2+:2] < C) begin
        now_mask[is_ctx[s*2]][is_pos[s*2+:2]] = 1'b1;
      end
    end
  end

  // decode delivers at least one valid op per packet
  always @(*) begin
    for (n = 0; n < C; n = n + 1) begin
      if (head_valid_reg[n]) assume (valid_mask[n] != 4'b0000);
    end
  end

  // every carried op is a valid, not yet issued op of a live head on a slot of its kind
  always @(*) begin
    if (!init_reg && rst_n) begin
      for (s = 0; s < S; s = s + 1) begin
        if (is_valid[s]) begin
          assert (is_ctx[s*2+:2] < C);
          assert (head_valid_reg[is_ctx[s*2]] && !kill[is_ctx[s*2]] && ctx_issue_en[is_ctx[s*2]]);
          assert (valid_mask[is_ctx[s*2]][is_pos[s*2+:2]]);
          assert (!done_reg[is_ctx[s*2]][is_pos[s*2+:2]]);
          assert (is_uop[s*U+:U] == head_uop_reg[is_ctx[s*2]][is_pos[s*2+:2]*U+:U]);
          assert ((is_pos[s*2+:2] < 2) ? (s < 2) : (s == is_pos[s*2+:2]));
          for (t = 0; t < S; t = t + 1) begin
            if (t != s && is_valid[t]) begin
              assert (is_ctx[t*2+:2] != is_ctx[s*2+:2] || is_pos[t*2+:2] != is_pos[s*2+:2]);
            end
          end
        end
      end
      // a head is popped exactly when its last op issues, with all its ops issued once
      for (n = 0; n < C; n = n + 1) begin
        assert (pop[n] == (now_mask[n] != 4'b0000 && (done_reg[n] | now_mask[n]) == valid_mask[n]));
        assert ((done_reg[n] & ~valid_mask[n]) == 4'b0000);
      end
    end
  end

`ifdef DKD_MERGE_COVER
  // role, issue and open packet per context
  reg [C-1:0] prim_now;
  reg [C-1:0] sec_open;
  reg [C-1:0] ctx_now;
  reg alu_shared;
  integer j;
  integer r;

  always @(*) begin
    for (j = 0; j < C; j = j + 1) begin
      prim_now[j] = primary_valid && primary_ctx == j;
      ctx_now[j]  = now_mask[j] != 4'b0000;
      sec_open[j] = !prim_now[j] && done_reg[j] != 4'b0000;
    end

    // the primary on one alu slot and a secondary op of the same position on the other
    alu_shared = 1'b0;
    for (r = 0; r < 2; r = r + 1) begin
      if (is_valid[0] && is_valid[1] && prim_now[is_ctx[r*2]] && !prim_now[is_ctx[(1-r)*2]]
          && is_pos[(1-r)*2+:2] == r) begin
        alu_shared = 1'b1;
      end
    end
  end

  // previous primary select, interrupt entries, packets dropped by a flush
  reg [1:0] prim_ctx_prev_reg;
  reg prim_valid_prev_reg;
  reg [C-1:0] entry_prev_reg;
  reg [C-1:0] refetch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prim_ctx_prev_reg   <= 2'd0;
      prim_valid_prev_reg <= 1'b0;
      entry_prev_reg      <= {C{1'b0}};
      refetch_reg         <= {C{1'b0}};
    end else begin
      prim_ctx_prev_reg   <= primary_ctx;
      prim_valid_prev_reg <= primary_valid;
      entry_prev_reg      <= irq_ack;
      refetch_reg         <= (refetch_reg & ~pop) | (sec_open & kill);
    end
  end

  wire prim_moved = prim_valid_prev_reg && primary_valid && primary_ctx < C
                  && prim_ctx_prev_reg < C && primary_ctx != prim_ctx_prev_reg;

  always @(*) begin
    if (!init_reg && rst_n) begin
      // secondary issue beside the primary
      cover (|(prim_now & ctx_now) && |(~prim_now & ctx_now));
      cover (alu_shared);

      // split secondary packet completes
      cover (|(sec_open & pop));

      // partly issued secondary packet flushed
      cover (|(sec_open & fl_kill_all & ~fl_kill_young & ~in_redirect));
      cover (|(sec_open & fl_kill_young & ~fl_kill_all & ~in_redirect));
      cover (|(sec_open & in_redirect & ~fl_kill_all & ~fl_kill_young));
      cover (|(sec_open & fl_kill_all & entry_prev_reg));
      cover (|(refetch_reg & pop));

      // primary select moves
      cover (prim_moved && ctx_now[primary_ctx[0]]);
      cover (prim_moved && done_reg[primary_ctx[0]] != 4'b0000 && pop[primary_ctx[0]]);
    end
  end
`endif

endmodule
