`include "dkd_defs.vh"

module dkd_merge_iso_prove (
    input wire         clk,
    input wire         rst_n,
    input wire         primary_valid,
    input wire [  1:0] prim_head_valid,
    input wire [ 67:0] prim_head_fields,
    input wire [ 22:0] prim_events,
    input wire [  1:0] sec_head_valid,
    input wire [135:0] sec_head_fields,
    input wire [ 45:0] sec_events
);

  localparam integer C = 2;
  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer PredW = `DKD_PRED_W;
  localparam integer EvW = 23;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // the primary context is fixed for the run
  (* anyconst *) reg prim;
  wire [1:0] primary_ctx = {1'b0, prim};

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

  // per copy and context, head and event inputs, shared for the primary context. Heads
  // are free every cycle, which covers every fetch behaviour. Event
  // bits: kill all, kill young, redirect, issue enable, fl_seq, sb_free_cnt, div_busy,
  // wb_busy of x0..x3, ctx_serial_busy, irq_hold, prio, irq_ack.
  wire [    1:0] pop        [0:1];
  wire [EvW-1:0] events     [0:1] [0:1];
  wire [4*U-1:0] fresh_uop  [0:1] [0:1];
  wire           fresh_valid[0:1] [0:1];

  genvar m;
  genvar c;
  genvar k;
  generate
    for (m = 0; m < 2; m = m + 1) begin : g_copy
      for (c = 0; c < C; c = c + 1) begin : g_ctx
        wire is_prim = (c == prim);
        wire [67:0] sec_fields = sec_head_fields[m*68+:68];
        for (k = 0; k < 4; k = k + 1) begin : g_pos
          assign fresh_uop[m][c][k*U+:U] = is_prim ? make_uop(
              prim_head_fields[k*17+:17]
          ) : make_uop(
              sec_fields[k*17+:17]
          );
        end
        assign fresh_valid[m][c] = is_prim ? prim_head_valid[0] : sec_head_valid[m];
        assign events[m][c] = is_prim ? prim_events : sec_events[m*EvW+:EvW];
      end

      wire [S-1:0] is_valid;
      wire [S*2-1:0] is_ctx;
      wire [S*2-1:0] is_pos;
      wire [S*U-1:0] is_uop;
      wire [S*32-1:0] is_pc;
      wire [S*SeqW-1:0] is_seq;
      wire [S-1:0] is_first;
      wire [S-1:0] is_last;
      wire [S*3-1:0] is_npos;
      wire [S-1:0] is_pred_taken;
      wire [S*32-1:0] is_pred_pc;
      wire [S*PredW-1:0] is_pred_info;
      wire [S-1:0] cnt_issue;
      wire cnt_pstall;
      wire [EvW-1:0] ev0 = events[m][0];
      wire [EvW-1:0] ev1 = events[m][1];

      dkd_merge #(
          .NCTX(C)
      ) u_merge (
          .clk               (clk),
          .rst_n             (rst_n),
          .fe_head_valid     ({fresh_valid[m][1], fresh_valid[m][0]}),
          .fe_head_pc        ({C * 32{1'b0}}),
          .fe_head_uop       ({fresh_uop[m][1], fresh_uop[m][0]}),
          .fe_head_rmask     ({make_rmask(fresh_uop[m][1]), make_rmask(fresh_uop[m][0])}),
          .fe_head_pred_taken({C{1'b0}}),
          .fe_head_pred_pc   ({C * 32{1'b0}}),
          .fe_head_pred_info ({C * PredW{1'b0}}),
          .fe_redirect_valid ({ev1[2], ev0[2]}),
          .mg_head_pop       (pop[m]),
          .primary_ctx       (primary_ctx),
          .primary_valid     (primary_valid),
          .ctx_issue_en      ({ev1[3], ev0[3]}),
          .prio              ({ev1[21:18], ev0[21:18]}),
          .fl_kill_all       ({ev1[0], ev0[0]}),
          .fl_kill_young     ({ev1[1], ev0[1]}),
          .fl_seq            ({ev1[7:4], ev0[7:4]}),
          .sb_free_cnt       ({ev1[10:8], ev0[10:8]}),
          .div_busy          ({ev1[11], ev0[11]}),
          .wb_busy           ({{28{1'b0}}, ev1[15:12], {28{1'b0}}, ev0[15:12]}),
          .ctx_serial_busy   ({ev1[16], ev0[16]}),
          .irq_hold          ({ev1[17], ev0[17]}),
          .irq_entry         ({ev1[22], ev0[22]}),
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

      // what the primary put on each slot
      wire [S-1:0] prim_slot;
      for (k = 0; k < S; k = k + 1) begin : g_slot
        assign prim_slot[k] = is_valid[k] && is_ctx[k*2+:2] == primary_ctx;
      end
    end
  endgenerate

  // the primary's issue is the same in both copies
  integer s;
  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (g_copy[0].prim_slot == g_copy[1].prim_slot);
      assert (pop[0][prim] == pop[1][prim]);
      assert (g_copy[0].cnt_pstall == g_copy[1].cnt_pstall);
      for (s = 0; s < S; s = s + 1) begin
        if (g_copy[0].prim_slot[s]) begin
          assert (g_copy[0].is_pos[s*2+:2] == g_copy[1].is_pos[s*2+:2]);
          assert (g_copy[0].is_uop[s*U+:U] == g_copy[1].is_uop[s*U+:U]);
          assert (g_copy[0].is_seq[s*SeqW+:SeqW] == g_copy[1].is_seq[s*SeqW+:SeqW]);
          assert (g_copy[0].is_first[s] == g_copy[1].is_first[s]);
          assert (g_copy[0].is_last[s] == g_copy[1].is_last[s]);
          assert (g_copy[0].is_npos[s*3+:3] == g_copy[1].is_npos[s*3+:3]);
        end
      end
    end
  end

`ifdef DKD_MERGE_COVER
  // secondary issue, pop and flush per copy
  wire sec = !prim;
  wire prim_issue = g_copy[0].prim_slot != {S{1'b0}};
  wire [1:0] sec_issue = {
    (g_copy[1].is_valid & ~g_copy[1].prim_slot) != {S{1'b0}},
    (g_copy[0].is_valid & ~g_copy[0].prim_slot) != {S{1'b0}}
  };
  wire [1:0] sec_pop = {pop[1][sec], pop[0][sec]};
  wire [1:0] sec_kill_all = {sec_events[EvW], sec_events[0]};
  wire [1:0] sec_kill_young = {sec_events[EvW+1], sec_events[1]};
  wire [1:0] sec_redirect = {sec_events[EvW+2], sec_events[2]};
  wire [1:0] sec_entry = {sec_events[EvW+22], sec_events[22]};
  wire [1:0] sec_kill = sec_kill_all | sec_kill_young | sec_redirect;
  reg alu_shared;
  integer j;

  always @(*) begin
    // copy 0, the primary on one alu slot and a secondary op of the same position on the other
    alu_shared = 1'b0;
    for (j = 0; j < 2; j = j + 1) begin
      if (g_copy[0].prim_slot[j] && g_copy[0].is_valid[1-j] && !g_copy[0].prim_slot[1-j]
          && g_copy[0].is_pos[(1-j)*2+:2] == j) begin
        alu_shared = 1'b1;
      end
    end
  end

  // partly issued secondary packets, previous select and entries, packets dropped by a flush
  reg [1:0] open_reg;
  reg [1:0] refetch_reg;
  reg [1:0] entry_prev_reg;
  reg prim_valid_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg            <= 2'b00;
      refetch_reg         <= 2'b00;
      entry_prev_reg      <= 2'b00;
      prim_valid_prev_reg <= 1'b0;
    end else begin
      open_reg            <= (open_reg | sec_issue) & ~sec_pop & ~sec_kill;
      refetch_reg         <= (refetch_reg & ~sec_pop) | (open_reg & sec_kill);
      entry_prev_reg      <= sec_entry;
      prim_valid_prev_reg <= primary_valid;
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      // secondary issue beside the primary, in one copy only
      cover (prim_issue && sec_issue[0] && !sec_issue[1]);
      cover (alu_shared);

      // split secondary packet completes while the primary issues
      cover (open_reg[0] && sec_pop[0] && prim_issue);

      // partly issued secondary packet flushed while the primary issues
      cover (open_reg[0] && prim_issue && sec_kill_all[0] && !sec_kill_young[0]
             && !sec_redirect[0]);
      cover (open_reg[0] && prim_issue && sec_kill_young[0] && !sec_kill_all[0]
             && !sec_redirect[0]);
      cover (open_reg[0] && prim_issue && sec_redirect[0] && !sec_kill_all[0]
             && !sec_kill_young[0]);
      cover (open_reg[0] && sec_kill_all[0] && entry_prev_reg[0]);
      cover (refetch_reg[0] && sec_pop[0]);

      // primary select turns valid or invalid
      cover (!prim_valid_prev_reg && primary_valid && prim_issue && open_reg[0]);
      cover (prim_valid_prev_reg && !primary_valid && sec_issue[0]);
    end
  end
`endif

endmodule
