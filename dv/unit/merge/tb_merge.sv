`include "dkd_defs.vh"

module tb_merge;

  localparam int C = `DKD_NCTX;
  localparam int S = `DKD_NSLOT;
  localparam int U = `DKD_UOP_W;
  localparam int NI = 2;
  localparam int SeqW = `DKD_SEQ_W;
  localparam int PredW = `DKD_PRED_W;
  localparam int StarveAge = 16;
  localparam int AluBound = StarveAge + 7;
  localparam int SlotBound = StarveAge + 3;
  localparam int BoostAluBound = 5;
  localparam int BoostSlotBound = 2;
  localparam int ProgressTarget = 32;
  localparam int WatchdogCycles = 4000;
  localparam int RegRange = 8;
  localparam logic [3:0] FuMul = `DKD_FU_MUL;
  localparam logic [3:0] FuDiv = `DKD_FU_DIV;
  localparam logic [3:0] FuMac = `DKD_FU_MAC;
  localparam logic [3:0] FuLsu = `DKD_FU_LSU;
  localparam logic [3:0] FuBru = `DKD_FU_BRU;
  localparam int LinkSeen = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ports of both instances
  logic [      C-1:0] fe_head_valid     [NI];
  logic [   C*32-1:0] fe_head_pc        [NI];
  logic [  C*4*U-1:0] fe_head_uop       [NI];
  logic [   C*32-1:0] fe_head_rmask     [NI];
  logic [      C-1:0] fe_head_pred_taken[NI];
  logic [   C*32-1:0] fe_head_pred_pc   [NI];
  logic [C*PredW-1:0] fe_head_pred_info [NI];
  logic [      C-1:0] fe_redirect_valid [NI];
  logic [      C-1:0] mg_head_pop       [NI];
  logic [        1:0] primary_ctx;
  logic               primary_valid;
  logic [      C-1:0] ctx_issue_en      [NI];
  logic [    C*4-1:0] prio              [NI];
  logic [      C-1:0] fl_kill_all       [NI];
  logic [      C-1:0] fl_kill_young     [NI];
  logic [ C*SeqW-1:0] fl_seq            [NI];
  logic [    C*3-1:0] sb_free_cnt       [NI];
  logic [      C-1:0] div_busy          [NI];
  logic [   C*32-1:0] wb_busy           [NI];
  logic [      C-1:0] ctx_serial_busy   [NI];
  logic [      C-1:0] irq_hold          [NI];
  logic [      C-1:0] irq_ack           [NI];
  logic [      S-1:0] is_valid          [NI];
  logic [    S*2-1:0] is_ctx            [NI];
  logic [    S*2-1:0] is_pos            [NI];
  logic [    S*U-1:0] is_uop            [NI];
  logic [   S*32-1:0] is_pc             [NI];
  logic [ S*SeqW-1:0] is_seq            [NI];
  logic [      S-1:0] is_first          [NI];
  logic [      S-1:0] is_last           [NI];
  logic [    S*3-1:0] is_npos           [NI];
  logic [      S-1:0] is_pred_taken     [NI];
  logic [   S*32-1:0] is_pred_pc        [NI];
  logic [S*PredW-1:0] is_pred_info      [NI];
  logic [      S-1:0] cnt_issue         [NI];
  logic               cnt_pstall        [NI];

  for (genvar gi = 0; gi < NI; gi++) begin : g_dut
    dkd_merge #(
        .NCTX(C)
    ) u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .fe_head_valid     (fe_head_valid[gi]),
        .fe_head_pc        (fe_head_pc[gi]),
        .fe_head_uop       (fe_head_uop[gi]),
        .fe_head_rmask     (fe_head_rmask[gi]),
        .fe_head_pred_taken(fe_head_pred_taken[gi]),
        .fe_head_pred_pc   (fe_head_pred_pc[gi]),
        .fe_head_pred_info (fe_head_pred_info[gi]),
        .fe_redirect_valid (fe_redirect_valid[gi]),
        .mg_head_pop       (mg_head_pop[gi]),
        .primary_ctx       (primary_ctx),
        .primary_valid     (primary_valid),
        .ctx_issue_en      (ctx_issue_en[gi]),
        .prio              (prio[gi]),
        .fl_kill_all       (fl_kill_all[gi]),
        .fl_kill_young     (fl_kill_young[gi]),
        .fl_seq            (fl_seq[gi]),
        .sb_free_cnt       (sb_free_cnt[gi]),
        .div_busy          (div_busy[gi]),
        .wb_busy           (wb_busy[gi]),
        .ctx_serial_busy   (ctx_serial_busy[gi]),
        .irq_hold          (irq_hold[gi]),
        .irq_entry         (irq_ack[gi]),
        .is_valid          (is_valid[gi]),
        .is_ctx            (is_ctx[gi]),
        .is_pos            (is_pos[gi]),
        .is_uop            (is_uop[gi]),
        .is_pc             (is_pc[gi]),
        .is_seq            (is_seq[gi]),
        .is_first          (is_first[gi]),
        .is_last           (is_last[gi]),
        .is_npos           (is_npos[gi]),
        .is_pred_taken     (is_pred_taken[gi]),
        .is_pred_pc        (is_pred_pc[gi]),
        .is_pred_info      (is_pred_info[gi]),
        .cnt_issue         (cnt_issue[gi]),
        .cnt_pstall        (cnt_pstall[gi])
    );
  end

  // random streams, one per instance and context plus one shared
  logic [63:0] rng  [NI][C];
  logic [63:0] grng;

  function automatic logic [31:0] step(ref logic [63:0] state);
    logic [63:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    state = x;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic logic [31:0] draw(int i, int c);
    return step(rng[i][c]);
  endfunction

  function automatic logic [63:0] mix(logic [63:0] a, logic [63:0] b);
    logic [63:0] x;
    x = a ^ (b * 64'h9E37_79B9_7F4A_7C15) ^ 64'h2545_F491_4F6C_DD1D;
    if (x == 64'd0) x = 64'd1;
    return x;
  endfunction

  // environment per instance and context
  logic              hv                   [NI] [C];
  logic   [   U-1:0] huop                 [NI] [C] [4];
  logic   [    31:0] hpc                  [NI] [C];
  logic              hpt                  [NI] [C];
  logic   [    31:0] hppc                 [NI] [C];
  logic   [    15:0] hpinfo               [NI] [C];
  logic   [    31:0] pc_next              [NI] [C];
  int                gap                  [NI] [C];
  int                en_off               [NI] [C];
  int                irq_left             [NI] [C];
  logic              irq_end_kill         [NI] [C];
  int                wait_left            [NI] [C];
  logic   [     3:0] issue_hist           [NI] [C];
  logic   [    31:0] wbb                  [NI] [C];
  logic   [     2:0] sbf                  [NI] [C];
  logic              divb                 [NI] [C];
  logic   [SeqW-1:0] last_seq             [NI] [C];
  logic              ev_kill_all          [NI] [C];
  logic              ev_kill_young        [NI] [C];
  logic              ev_redirect          [NI] [C];
  logic              ev_irq_ack           [NI] [C];
  logic   [SeqW-1:0] ev_seq               [NI] [C];
  logic   [     3:0] base_prio            [NI] [C];

  // reference model of the issue rules
  logic   [     3:0] m_issued             [NI] [C];
  logic              m_started            [NI] [C];
  logic   [SeqW-1:0] m_seq_next           [NI] [C];
  logic   [SeqW-1:0] m_pkt_seq            [NI] [C];
  logic              m_serial_block       [NI] [C];
  logic              m_boost              [NI] [C];
  logic              r_any                [NI] [C] [2];
  logic              r_alive              [NI] [C] [2];
  logic   [SeqW-1:0] r_seq                [NI] [C] [2];
  logic   [    31:0] r_late               [NI] [C] [2];
  logic   [    31:0] r_div_dst            [NI] [C] [2];
  logic              r_store              [NI] [C] [2];
  logic              r_div                [NI] [C] [2];
  int                wait_cnt             [NI] [C] [4];
  int                wait_max             [NI] [2];
  int                total_cnt            [NI] [C] [4];
  int                total_max            [NI] [2];
  int                boost_wait_max       [NI] [2];
  longint            boost_pkts           [NI];
  longint            boost_mg_cycles      [NI];
  int                boost_pkt_cycles     [NI] [C];
  int                boost_pkt_max        [NI];

  // statistics
  longint            cycle;
  longint            ops_issued           [NI];
  longint            pkts_done            [NI] [C];
  longint            sec_ops              [NI];
  longint            prim_cycles_compared;
  longint            prim_issue_compared;
  longint            last_pop             [NI];
  longint            split_pkts           [NI];
  longint            mid_split_prim;
  logic   [    31:0] link_dst             [NI] [C] [2];
  longint            link_held            [NI];
  longint            link_next            [NI];
  longint            link_prim_next       [NI];
  int                switches_clean;
  int                switches_dirty;
  logic              cmp_active;
  int                prim_off;
  int                cycles_total;
  logic   [    31:0] seed;
  logic              stress;
  int                stress_at;
  int                reset_at;
  int                reset_left;
  int                resets;

  // uop helpers
  function automatic logic [3:0] fu_of(logic [U-1:0] u);
    return u[`DKD_UOP_FU];
  endfunction

  function automatic logic [4:0] op_of(logic [U-1:0] u);
    return u[`DKD_UOP_OP];
  endfunction

  function automatic logic is_jump(logic [U-1:0] u);
    return fu_of(u) == FuBru && (op_of(u) == `DKD_BRU_JAL || op_of(u) == `DKD_BRU_JALR);
  endfunction

  function automatic logic is_late(logic [U-1:0] u);
    logic [3:0] fu;
    logic [4:0] op;
    logic load;
    fu   = fu_of(u);
    op   = op_of(u);
    load = op == `DKD_LSU_LB || op == `DKD_LSU_LH || op == `DKD_LSU_LW;
    load = load || op == `DKD_LSU_LBU || op == `DKD_LSU_LHU || op == `DKD_LSU_LR;
    if (!u[`DKD_UOP_V] || !u[`DKD_UOP_RD_WE]) return 1'b0;
    if (fu == FuMul || fu == FuDiv) return 1'b1;
    if (fu == FuMac) return op == `DKD_MAC_ACCR || op == `DKD_MAC_ACCRH || op == `DKD_MAC_ACCEXT;
    if (fu == FuBru) return is_jump(u);
    return fu == FuLsu && load;
  endfunction

  function automatic logic is_store(logic [U-1:0] u);
    logic [4:0] op;
    op = op_of(u);
    if (!u[`DKD_UOP_V] || fu_of(u) != FuLsu) return 1'b0;
    return op == `DKD_LSU_SB || op == `DKD_LSU_SH || op == `DKD_LSU_SW;
  endfunction

  function automatic logic is_div(logic [U-1:0] u);
    return u[`DKD_UOP_V] && fu_of(u) == FuDiv;
  endfunction

  function automatic logic [3:0] valid_mask(int i, int c);
    logic [3:0] m;
    for (int k = 0; k < 4; k++) m[k] = huop[i][c][k][`DKD_UOP_V];
    return m;
  endfunction

  // registers that the valid ops of a head read or write, as fetch registers them
  function automatic logic [31:0] head_rmask(int i, int c);
    logic [31:0] m;
    logic [U-1:0] u;
    m = '0;
    for (int k = 0; k < 4; k++) begin
      u = huop[i][c][k];
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS1_RE]) m[u[`DKD_UOP_RS1]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS2_RE]) m[u[`DKD_UOP_RS2]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE]) m[u[`DKD_UOP_RD]] = 1'b1;
    end
    m[0] = 1'b0;
    return m;
  endfunction

  function automatic logic young(logic [SeqW-1:0] s, logic [SeqW-1:0] ref_seq);
    logic [SeqW-1:0] d;
    d = s - ref_seq;
    return d >= 1 && d <= 8;
  endfunction

  // packet generator
  task automatic gen_op(int i, int c, int k, ref logic [7:0] rd_used, output logic [U-1:0] u);
    logic [31:0] r;
    logic [31:0] r2;
    logic [4:0] rd;
    logic [3:0] fu;
    logic [4:0] op;
    logic rd_we;
    logic serial;
    logic rs1_re;
    logic rs2_re;
    r = draw(i, c);
    r2 = draw(i, c);
    rd = 5'(r[2:0] % RegRange);
    rd_we = r[3] && rd != 0 && !rd_used[rd];
    rs1_re = r[4];
    rs2_re = r[5];
    serial = 1'b0;
    fu = `DKD_FU_ALU;
    op = 5'(r2[4:0] % 19);
    if (k == 2) begin
      case (r[9:7])
        0, 1, 2: begin
          fu = `DKD_FU_MUL;
          op = 5'(r2[1:0]);
        end
        3: begin
          fu = `DKD_FU_DIV;
          op = 5'(r2[1:0]);
        end
        4, 5: begin
          fu = `DKD_FU_MAC;
          op = r2[0] ? `DKD_MAC_ACCR : (r2[1] ? `DKD_MAC_ACCRH : `DKD_MAC_ACCEXT);
        end
        default: begin
          fu = `DKD_FU_MAC;
          op = `DKD_MAC_DMAC;
          rd_we = 1'b0;
        end
      endcase
    end else if (k == 3) begin
      case (r[12:9])
        0, 1, 2, 3, 4: begin
          fu = `DKD_FU_LSU;
          op = r2[1] ? `DKD_LSU_LW : (r2[0] ? `DKD_LSU_LH : `DKD_LSU_LBU);
          rs1_re = 1'b1;
        end
        5, 6, 7, 8: begin
          fu = `DKD_FU_LSU;
          op = r2[1] ? `DKD_LSU_SW : (r2[0] ? `DKD_LSU_SH : `DKD_LSU_SB);
          rd_we = 1'b0;
          rs1_re = 1'b1;
          rs2_re = 1'b1;
        end
        9, 10, 11: begin
          fu = `DKD_FU_BRU;
          op = r2[2] ? (r2[3] ? `DKD_BRU_JALR : `DKD_BRU_JAL) : `DKD_BRU_BNE;
          rd_we = rd_we && op != `DKD_BRU_BNE;
          if (op == `DKD_BRU_JALR) rs1_re = 1'b1;
        end
        12, 13: begin
          fu = `DKD_FU_CSR;
          op = `DKD_CSR_RW;
          serial = 1'b1;
        end
        14: begin
          fu = `DKD_FU_LSU;
          op = `DKD_LSU_FENCE;
          rd_we = 1'b0;
          serial = 1'b1;
        end
        default: begin
          fu = `DKD_FU_LSU;
          op = `DKD_LSU_LR;
          rs1_re = 1'b1;
          serial = 1'b1;
        end
      endcase
    end
    if (stress) begin
      rd_we  = 1'b0;
      rs1_re = 1'b0;
      rs2_re = 1'b0;
      serial = 1'b0;
      if (fu == `DKD_FU_LSU || fu == `DKD_FU_CSR) begin
        fu = `DKD_FU_BRU;
        op = `DKD_BRU_BNE;
      end
      if (fu == `DKD_FU_DIV) fu = `DKD_FU_MUL;
    end
    if (rd_we) rd_used[rd] = 1'b1;
    u = '0;
    u[`DKD_UOP_V] = 1'b1;
    u[`DKD_UOP_FU] = fu;
    u[`DKD_UOP_OP] = op;
    u[`DKD_UOP_RD] = rd_we ? rd : 5'd0;
    u[`DKD_UOP_RD_WE] = rd_we;
    u[`DKD_UOP_RS1] = 5'(r[15:13] % RegRange);
    u[`DKD_UOP_RS1_RE] = rs1_re;
    u[`DKD_UOP_RS2] = 5'(r[18:16] % RegRange);
    u[`DKD_UOP_RS2_RE] = rs2_re;
    u[`DKD_UOP_IMM] = {r2[31:5], r[31:27]};
    u[`DKD_UOP_SERIAL] = serial;
  endtask

  task automatic gen_packet(int i, int c);
    logic [ 31:0] r;
    logic [  3:0] mask;
    logic [  7:0] rd_used;
    logic [U-1:0] u;
    r = draw(i, c);
    rd_used = 8'd0;
    for (int k = 0; k < 4; k++) huop[i][c][k] = '0;
    if (r[5:0] == 0 && !stress) begin
      u = '0;
      u[`DKD_UOP_V] = 1'b1;
      u[`DKD_UOP_ILL] = 1'b1;
      u[`DKD_UOP_FU] = `DKD_FU_SYS;
      u[`DKD_UOP_OP] = 5'd2;
      u[`DKD_UOP_SERIAL] = 1'b1;
      huop[i][c][3] = u;
    end else begin
      mask = r[9:6];
      if (r[11:10] == 0) mask = 4'b1111;
      if (mask == 0) mask = 4'b0001 << r[13:12];
      for (int k = 0; k < 4; k++) begin
        if (mask[k]) begin
          gen_op(i, c, k, rd_used, u);
          huop[i][c][k] = u;
        end
      end
    end
    hpc[i][c] = pc_next[i][c];
    pc_next[i][c] = pc_next[i][c] + 32'd16;
    hpt[i][c] = r[20];
    hppc[i][c] = r[20] ? {draw(i, c)} & 32'hFFFF_FFF0 : pc_next[i][c];
    hpinfo[i][c] = r[31:16];
  endtask

  // a context's environment starts over, used at reset and at a clean primary switch
  task automatic reset_env(int i, int c, int head_gap);
    hv[i][c] = head_gap == 0;
    gap[i][c] = head_gap;
    en_off[i][c] = 0;
    irq_left[i][c] = 0;
    irq_end_kill[i][c] = 1'b0;
    wait_left[i][c] = 0;
    issue_hist[i][c] = 4'd0;
    wbb[i][c] = 32'd0;
    sbf[i][c] = 3'd4;
    divb[i][c] = 1'b0;
    pc_next[i][c] = 32'h0001_0000 * (c + 1);
    gen_packet(i, c);
  endtask

  // drive the ports from the environment state
  task automatic drive(int i);
    for (int c = 0; c < C; c++) begin
      fe_head_valid[i][c] <= hv[i][c];
      fe_head_pc[i][c*32+:32] <= hpc[i][c];
      for (int k = 0; k < 4; k++) fe_head_uop[i][(c*4+k)*U+:U] <= huop[i][c][k];
      fe_head_rmask[i][c*32+:32] <= head_rmask(i, c);
      fe_head_pred_taken[i][c] <= hpt[i][c];
      fe_head_pred_pc[i][c*32+:32] <= hppc[i][c];
      fe_head_pred_info[i][c*PredW+:PredW] <= hpinfo[i][c];
      fe_redirect_valid[i][c] <= ev_redirect[i][c];
      fl_kill_all[i][c] <= ev_kill_all[i][c];
      irq_ack[i][c] <= ev_irq_ack[i][c];
      fl_kill_young[i][c] <= ev_kill_young[i][c];
      fl_seq[i][c*SeqW+:SeqW] <= ev_seq[i][c];
      ctx_issue_en[i][c] <= (en_off[i][c] == 0);
      irq_hold[i][c] <= (irq_left[i][c] != 0);
      wb_busy[i][c*32+:32] <= wbb[i][c];
      sb_free_cnt[i][c*3+:3] <= sbf[i][c];
      div_busy[i][c] <= divb[i][c];
      ctx_serial_busy[i][c] <= (issue_hist[i][c] != 4'd0) || (wait_left[i][c] != 0);
      prio[i][c*4+:4] <= base_prio[i][c];
    end
  endtask

  // model readiness of a context's head, from the rules alone
  function automatic logic model_start_ok(int i, int c);
    logic [31:0] busy;
    logic [U-1:0] u;
    logic has_serial;
    logic has_store;
    logic has_div;
    int stores;
    busy = wb_busy[i][c*32+:32];
    if (r_alive[i][c][0]) busy = busy | r_late[i][c][0];
    if (r_alive[i][c][1]) busy = busy | r_div_dst[i][c][1];
    busy[0] = 1'b0;
    has_serial = 1'b0;
    has_store = 1'b0;
    has_div = 1'b0;
    for (int k = 0; k < 4; k++) begin
      u = huop[i][c][k];
      if (u[`DKD_UOP_V]) begin
        if (u[`DKD_UOP_RS1_RE] && busy[u[`DKD_UOP_RS1]]) return 1'b0;
        if (u[`DKD_UOP_RS2_RE] && busy[u[`DKD_UOP_RS2]]) return 1'b0;
        if (u[`DKD_UOP_RD_WE] && busy[u[`DKD_UOP_RD]]) return 1'b0;
        has_serial |= u[`DKD_UOP_SERIAL];
        has_store |= is_store(u);
        has_div |= is_div(u);
      end
    end
    if (irq_hold[i][c] || m_serial_block[i][c]) return 1'b0;
    if (has_serial && (ctx_serial_busy[i][c] || r_any[i][c][0])) return 1'b0;
    stores = int'(r_store[i][c][0]) + int'(r_store[i][c][1]);
    if (has_store && int'(sb_free_cnt[i][c*3+:3]) <= stores) return 1'b0;
    if (has_div && (div_busy[i][c] || r_div[i][c][0] || r_div[i][c][1])) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic model_go(int i, int c);
    logic killed;
    killed = fl_kill_all[i][c] || fl_kill_young[i][c] || fe_redirect_valid[i][c];
    if (!ctx_issue_en[i][c] || !fe_head_valid[i][c] || killed) return 1'b0;
    return m_started[i][c] || model_start_ok(i, c);
  endfunction

  function automatic bit slot_fits(int s, int k);
    if (k < 2) return s < 2;
    return s == k;
  endfunction

  // per-cycle check of one instance
  logic [3:0] now_pos[NI][C];
  logic [3:0] now_slot_of_pos[NI][C][4];

  task automatic check(int i);
    logic [3:0] pend;
    logic [3:0] after;
    logic prim_here;
    int p;
    int ctx;
    int pos;
    logic [U-1:0] u;
    int free_alu;
    int ready_alu;
    int sec_alu;
    logic go_c[C];
    logic [S-1:0] prim_slots;

    for (int c = 0; c < C; c++) begin
      now_pos[i][c] = 4'd0;
      go_c[c] = model_go(i, c);
    end

    // every carried op is a pending head op on a slot of its kind
    for (int s = 0; s < S; s++) begin
      if (is_valid[i][s]) begin
        ctx = int'(is_ctx[i][s*2+:2]);
        pos = int'(is_pos[i][s*2+:2]);
        u   = is_uop[i][s*U+:U];
        if (!fe_head_valid[i][ctx] || !go_c[ctx])
          $fatal(
              1, "cycle %0d inst %0d slot %0d: ctx %0d issued while not allowed", cycle, i, s, ctx
          );
        if (!slot_fits(s, pos))
          $fatal(1, "cycle %0d inst %0d: pos %0d on slot %0d", cycle, i, pos, s);
        if (u !== huop[i][ctx][pos] || !u[`DKD_UOP_V])
          $fatal(1, "cycle %0d inst %0d slot %0d: uop differs from head", cycle, i, s);
        if (m_issued[i][ctx][pos])
          $fatal(1, "cycle %0d inst %0d: ctx %0d pos %0d issued twice", cycle, i, ctx, pos);
        if (now_pos[i][ctx][pos])
          $fatal(1, "cycle %0d inst %0d: ctx %0d pos %0d on two slots", cycle, i, ctx, pos);
        now_pos[i][ctx][pos] = 1'b1;
        now_slot_of_pos[i][ctx][pos] = 4'(s);
        if (is_pc[i][s*32+:32] !== hpc[i][ctx] || is_pred_pc[i][s*32+:32] !== hppc[i][ctx]
            || is_pred_taken[i][s] !== hpt[i][ctx] || is_pred_info[i][s*PredW+:PredW] !== hpinfo[i][ctx])
          $fatal(1, "cycle %0d inst %0d slot %0d: packet fields differ", cycle, i, s);
        if (int'(is_npos[i][s*3+:3]) != $countones(valid_mask(i, ctx)))
          $fatal(1, "cycle %0d inst %0d slot %0d: npos wrong", cycle, i, s);
        if (is_first[i][s] !== !m_started[i][ctx])
          $fatal(1, "cycle %0d inst %0d slot %0d: is_first wrong", cycle, i, s);
        if (is_seq[i][s*SeqW+:SeqW] !== (m_started[i][ctx] ? m_pkt_seq[i][ctx] : m_seq_next[i][ctx]))
          $fatal(
              1,
              "cycle %0d inst %0d slot %0d: seq %0d expected %0d",
              cycle,
              i,
              s,
              is_seq[i][s*SeqW+:SeqW],
              m_started[i][ctx] ? m_pkt_seq[i][ctx] : m_seq_next[i][ctx]
          );
      end
    end

    // completion and pops
    for (int c = 0; c < C; c++) begin
      pend  = valid_mask(i, c) & ~m_issued[i][c];
      after = pend & ~now_pos[i][c];
      for (int s = 0; s < S; s++) begin
        if (is_valid[i][s] && int'(is_ctx[i][s*2+:2]) == c && is_last[i][s] !== (after == 4'd0))
          $fatal(1, "cycle %0d inst %0d slot %0d: is_last wrong", cycle, i, s);
      end
      if (mg_head_pop[i][c] !== (now_pos[i][c] != 4'd0 && after == 4'd0))
        $fatal(1, "cycle %0d inst %0d: pop of ctx %0d wrong", cycle, i, c);
    end

    // the primary issues whole, on its own slots, exactly when its rules allow
    p = int'(primary_ctx);
    prim_slots = '0;
    for (int c = 0; c < C; c++) begin
      prim_here = primary_valid && c == p;
      pend = valid_mask(i, c) & ~m_issued[i][c];
      if (c == p && !primary_valid && now_pos[i][c] != 4'd0)
        $fatal(1, "cycle %0d inst %0d: named primary issued while not valid", cycle, i);
      if (prim_here) begin
        if (go_c[c] && now_pos[i][c] != pend)
          $fatal(
              1,
              "cycle %0d inst %0d: primary did not issue whole (%b of %b)",
              cycle,
              i,
              now_pos[i][c],
              pend
          );
        if (!go_c[c] && now_pos[i][c] != 4'd0)
          $fatal(1, "cycle %0d inst %0d: primary issued against the rules", cycle, i);
        for (int k = 0; k < 4; k++) begin
          if (now_pos[i][c][k] && now_slot_of_pos[i][c][k] != 4'(k))
            $fatal(1, "cycle %0d inst %0d: primary pos %0d off its slot", cycle, i, k);
        end
        if (go_c[c]) prim_slots = pend;
        if (go_c[c] && m_started[i][c]) mid_split_prim++;
        if (cnt_pstall[i] !== (fe_head_valid[i][c] && !(fl_kill_all[i][c] || fl_kill_young[i][c]
            || fe_redirect_valid[i][c]) && !go_c[c]))
          $fatal(1, "cycle %0d inst %0d: cnt_pstall wrong", cycle, i);
      end
    end
    if (!primary_valid && cnt_pstall[i])
      $fatal(1, "cycle %0d inst %0d: cnt_pstall without primary", cycle, i);
    if (cnt_issue[i] !== is_valid[i]) $fatal(1, "cycle %0d inst %0d: cnt_issue wrong", cycle, i);

    // secondaries: slot-3 op last, and free slots never left idle
    free_alu  = int'(!prim_slots[0]) + int'(!prim_slots[1]);
    ready_alu = 0;
    sec_alu   = 0;
    for (int c = 0; c < C; c++) begin
      if (c != p) begin
        pend  = valid_mask(i, c) & ~m_issued[i][c];
        after = pend & ~now_pos[i][c];
        if (now_pos[i][c][3] && after != 4'd0)
          $fatal(
              1,
              "cycle %0d inst %0d: secondary slot-3 op issued before its packet's others",
              cycle,
              i
          );
        if (go_c[c]) begin
          ready_alu += int'(pend[0]) + int'(pend[1]);
          if (pend[2] && !prim_slots[2] && !is_valid[i][2])
            $fatal(1, "cycle %0d inst %0d: slot 2 idle with a ready mac op", cycle, i);
          if (pend[3] && after[2:0] == 3'd0 && !prim_slots[3] && !is_valid[i][3])
            $fatal(1, "cycle %0d inst %0d: slot 3 idle with a ready ls op", cycle, i);
        end
        sec_alu += int'(now_pos[i][c][0]) + int'(now_pos[i][c][1]);
      end
    end
    if (sec_alu != ((free_alu < ready_alu) ? free_alu : ready_alu))
      $fatal(
          1,
          "cycle %0d inst %0d: %0d alu ops issued, %0d free slots, %0d ready",
          cycle,
          i,
          sec_alu,
          free_alu,
          ready_alu
      );

    // a ready op loses a free slot only to an op of a higher class: starved
    // ones (16 lost free cycles) first, then boosted ones by age, then the rest
    for (int c = 0; c < C; c++) begin
      pend = valid_mask(i, c) & ~m_issued[i][c];
      after = pend & ~now_pos[i][c];
      for (int k = 0; k < 4; k++) begin
        logic ready;
        logic slot_open;
        ready = c != p && go_c[c] && pend[k] && (k < 3 || after[2:0] == 3'd0);
        slot_open = (k < 2) ? (free_alu > 0) : !prim_slots[k];
        if (ready && slot_open && !now_pos[i][c][k]) begin
          for (int w = 0; w < C; w++) begin
            for (int v = 0; v < 4; v++) begin
              if (w != p && now_pos[i][w][v] && ((k < 2) ? (v < 2) : (v == k))) begin
                if (!outranks(i, w, v, c, k))
                  $fatal(1, "cycle %0d inst %0d: ctx %0d pos %0d lost its slot to ctx %0d pos %0d of a lower class",
                         cycle, i, c, k, w, v);
              end
            end
          end
        end
      end
    end

    // waiting time of every ready secondary op in cycles its slot was free
    for (int c = 0; c < C; c++) begin
      pend  = valid_mask(i, c) & ~m_issued[i][c];
      after = pend & ~now_pos[i][c];
      for (int k = 0; k < 4; k++) begin
        logic ready;
        logic slot_open;
        ready = c != p && go_c[c] && pend[k] && (k < 3 || after[2:0] == 3'd0);
        slot_open = (k < 2) ? (free_alu > 0) : !prim_slots[k];

        // every free cycle, boosted wins included
        if (!ready || now_pos[i][c][k]) begin
          wait_cnt[i][c][k] = 0;
          total_cnt[i][c][k] = 0;
        end else if (slot_open) begin
          wait_cnt[i][c][k]++;
          if (wait_cnt[i][c][k] > ((k < 2) ? AluBound : SlotBound))
            $fatal(1, "cycle %0d inst %0d: ctx %0d pos %0d waited %0d free cycles", cycle, i, c, k,
                   wait_cnt[i][c][k]);
          if (wait_cnt[i][c][k] > ProgressTarget)
            $fatal(1, "cycle %0d inst %0d: ctx %0d pos %0d waited past the progress target", cycle, i, c, k);
          if (wait_cnt[i][c][k] > wait_max[i][k<2?0 : 1]) wait_max[i][k<2?0 : 1] = wait_cnt[i][c][k];
          if (wait_cnt[i][c][k] > total_max[i][k<2?0 : 1]) total_max[i][k<2?0 : 1] = wait_cnt[i][c][k];

          // free cycles lost by a boosted op
          if (m_boost[i][c]) begin
            total_cnt[i][c][k]++;
            if (total_cnt[i][c][k] > ((k < 2) ? BoostAluBound : BoostSlotBound))
              $fatal(1, "cycle %0d inst %0d: boosted ctx %0d pos %0d waited %0d free cycles", cycle, i, c, k,
                     total_cnt[i][c][k]);
            if (total_cnt[i][c][k] > boost_wait_max[i][k<2?0 : 1])
              boost_wait_max[i][k<2?0 : 1] = total_cnt[i][c][k];
          end
        end
      end
    end
  endtask

  // ranking of two ready ops by the wait counts before this cycle
  function automatic logic outranks(int i, int w, int v, int c, int k);
    logic starved_w;
    logic starved_c;
    starved_w = wait_cnt[i][w][v] >= StarveAge;
    starved_c = wait_cnt[i][c][k] >= StarveAge;
    if (starved_w != starved_c) return starved_w;
    if (m_boost[i][w] != m_boost[i][c]) return m_boost[i][w];
    if (m_boost[i][w]) return wait_cnt[i][w][v] >= wait_cnt[i][c][k];
    return 1'b1;
  endfunction

  // A packet that reads the link of a jump issued one cycle earlier must not issue. The
  // counts show that such packets came up and that they issued two cycles after the jump.
  task automatic check_link(int i);
    logic [31:0] reads;
    logic [U-1:0] u;
    logic killed;
    for (int c = 0; c < C; c++) begin
      reads = '0;
      for (int k = 0; k < 4; k++) begin
        u = huop[i][c][k];
        if (u[`DKD_UOP_V] && u[`DKD_UOP_RS1_RE]) reads[u[`DKD_UOP_RS1]] = 1'b1;
        if (u[`DKD_UOP_V] && u[`DKD_UOP_RS2_RE]) reads[u[`DKD_UOP_RS2]] = 1'b1;
      end
      reads[0] = 1'b0;
      killed = fl_kill_all[i][c] || fl_kill_young[i][c] || fe_redirect_valid[i][c];

      if (fe_head_valid[i][c] && !m_started[i][c] && !killed && ctx_issue_en[i][c]) begin
        if ((reads & link_dst[i][c][0]) != '0) begin
          link_held[i]++;
          if (now_pos[i][c] != 4'd0)
            $fatal(
                1, "cycle %0d inst %0d: ctx %0d read a link one cycle after its jump", cycle, i, c
            );
        end else if ((reads & link_dst[i][c][1]) != '0 && now_pos[i][c] != 4'd0) begin
          link_next[i]++;
          if (primary_valid && c == int'(primary_ctx)) link_prim_next[i]++;
        end
      end

      link_dst[i][c][1] = link_dst[i][c][0];
      link_dst[i][c][0] = '0;
      for (int k = 0; k < 4; k++) begin
        u = huop[i][c][k];
        if (now_pos[i][c][k] && is_jump(u) && u[`DKD_UOP_RD_WE])
          link_dst[i][c][0][u[`DKD_UOP_RD]] = 1'b1;
      end
    end
  endtask

  // model state after the cycle
  task automatic update_model(int i);
    logic [3:0] pend;
    logic [3:0] after;
    logic killed;
    logic [U-1:0] u;
    for (int c = 0; c < C; c++) begin
      killed = fl_kill_all[i][c] || fl_kill_young[i][c] || fe_redirect_valid[i][c];
      pend   = valid_mask(i, c) & ~m_issued[i][c];
      after  = pend & ~now_pos[i][c];

      // records age by one cycle, killed ones are dropped
      for (int a = 0; a < 2; a++) begin
        if (fl_kill_all[i][c] || (fl_kill_young[i][c] && young(
                r_seq[i][c][a], fl_seq[i][c*SeqW+:SeqW]
            )))
          r_alive[i][c][a] = 1'b0;
      end
      r_any[i][c][1] = r_any[i][c][0];
      r_alive[i][c][1] = r_alive[i][c][0];
      r_seq[i][c][1] = r_seq[i][c][0];
      r_late[i][c][1] = r_late[i][c][0];
      r_div_dst[i][c][1] = r_div_dst[i][c][0];
      r_store[i][c][1] = r_store[i][c][0];
      r_div[i][c][1] = r_div[i][c][0];
      r_any[i][c][0] = now_pos[i][c] != 4'd0;
      r_alive[i][c][0] = 1'b1;
      r_seq[i][c][0] = m_started[i][c] ? m_pkt_seq[i][c] : m_seq_next[i][c];
      r_late[i][c][0] = 32'd0;
      r_div_dst[i][c][0] = 32'd0;
      r_store[i][c][0] = 1'b0;
      r_div[i][c][0] = 1'b0;
      for (int k = 0; k < 4; k++) begin
        u = huop[i][c][k];
        if (now_pos[i][c][k]) begin
          if (is_late(u)) r_late[i][c][0][u[`DKD_UOP_RD]] = 1'b1;
          if (is_div(u) && u[`DKD_UOP_RD_WE]) r_div_dst[i][c][0][u[`DKD_UOP_RD]] = 1'b1;
          r_store[i][c][0] |= is_store(u);
          r_div[i][c][0] |= is_div(u);
        end
      end

      // serial block
      if (fl_kill_all[i][c]) begin
        m_serial_block[i][c] = 1'b0;
      end else if (now_pos[i][c] != 4'd0 && after == 4'd0 && (|(valid_mask(
              i, c
          ) & serial_mask(
              i, c
          )))) begin
        m_serial_block[i][c] = 1'b1;
      end else if (!ctx_serial_busy[i][c] && !r_any[i][c][1]) begin
        m_serial_block[i][c] = 1'b0;
      end

      // boost and the time a boosted packet spends in mg
      if (m_boost[i][c] && c != int'(primary_ctx) && model_go(i, c)) boost_pkt_cycles[i][c]++;
      if (irq_ack[i][c]) begin
        m_boost[i][c] = 1'b1;
        boost_pkt_cycles[i][c] = 0;
      end else if (m_boost[i][c] && now_pos[i][c] != 4'd0 && after == 4'd0) begin
        m_boost[i][c] = 1'b0;
        if (c != int'(primary_ctx) || !primary_valid) begin
          boost_pkts[i]++;
          boost_mg_cycles[i] += boost_pkt_cycles[i][c];
          if (boost_pkt_cycles[i][c] > boost_pkt_max[i]) boost_pkt_max[i] = boost_pkt_cycles[i][c];
        end
      end

      // packet progress and sequence numbers
      if (killed) begin
        m_issued[i][c]  = 4'd0;
        m_started[i][c] = 1'b0;
        if (fl_kill_young[i][c]) m_seq_next[i][c] = fl_seq[i][c*SeqW+:SeqW] + 1'b1;
      end else if (now_pos[i][c] != 4'd0) begin
        if (!m_started[i][c]) begin
          m_pkt_seq[i][c]  = m_seq_next[i][c];
          m_seq_next[i][c] = m_seq_next[i][c] + 1'b1;
        end
        if (after == 4'd0) begin
          m_issued[i][c]  = 4'd0;
          m_started[i][c] = 1'b0;
          pkts_done[i][c]++;
          last_pop[i] = cycle;
        end else begin
          if (!m_started[i][c] && !(primary_valid && int'(primary_ctx) == c)) split_pkts[i]++;
          m_issued[i][c]  = m_issued[i][c] | now_pos[i][c];
          m_started[i][c] = 1'b1;
        end
      end
    end
  endtask

  function automatic logic [3:0] serial_mask(int i, int c);
    logic [3:0] m;
    for (int k = 0; k < 4; k++) m[k] = huop[i][c][k][`DKD_UOP_SERIAL];
    return m;
  endfunction

  // environment step: heads, events and hazard inputs for the next cycle
  task automatic env_step(int i, int c);
    logic [31:0] r1;
    logic [31:0] r2;
    logic [31:0] r3;
    logic killed;
    r1 = draw(i, c);
    r2 = draw(i, c);
    r3 = draw(i, c);
    killed = fl_kill_all[i][c] || fl_kill_young[i][c] || fe_redirect_valid[i][c];

    // own issue history drives the in-flight indication
    issue_hist[i][c] = {issue_hist[i][c][2:0], now_pos[i][c] != 4'd0};
    for (int s = 0; s < S; s++) begin
      if (is_valid[i][s] && int'(is_ctx[i][s*2+:2]) == c && is_first[i][s])
        last_seq[i][c] = is_seq[i][s*SeqW+:SeqW];
    end

    // head packet
    if (killed) begin
      hv[i][c]  = 1'b0;
      gap[i][c] = 3 + int'(r1[1:0]);
      gen_packet(i, c);
    end else if (mg_head_pop[i][c]) begin
      gap[i][c] = (r1[3:2] == 2'd0) ? 1 + int'(r1[5:4]) : 0;
      hv[i][c]  = gap[i][c] == 0;
      gen_packet(i, c);
    end else if (!hv[i][c]) begin
      if (gap[i][c] > 0) gap[i][c]--;
      hv[i][c] = gap[i][c] == 0;
    end

    ev_irq_ack[i][c] = 1'b0;
    if (stress) begin
      gap[i][c] = 0;
      hv[i][c] = 1'b1;
      ev_kill_all[i][c] = 1'b0;
      ev_kill_young[i][c] = 1'b0;
      ev_redirect[i][c] = 1'b0;
      // the low-priority context takes interrupts now and then
      if (c == C - 1 && r1[5:0] == 6'd0 && !m_boost[i][c]) begin
        ev_kill_all[i][c] = 1'b1;
        ev_redirect[i][c] = 1'b1;
        ev_irq_ack[i][c]  = 1'b1;
      end
      return;
    end

    // hazard inputs
    if (r1[9:6] == 4'd0)
      wbb[i][c] = r1[10] ? 32'd0 : (32'd1 << (1 + int'(r1[13:11]) % (RegRange - 1)));
    if (r1[16:14] == 3'd0) sbf[i][c] = 3'(int'(r1[19:17]) % 5);
    if (r1[23:20] == 4'd0) divb[i][c] = r1[24];
    if (wait_left[i][c] > 0) wait_left[i][c]--;
    else if (r1[31:26] == 6'd0) wait_left[i][c] = 1 + int'(r2[3:0]);

    // interrupt hold, ending in an entry flush or released
    ev_kill_all[i][c] = 1'b0;
    ev_kill_young[i][c] = 1'b0;
    ev_redirect[i][c] = 1'b0;
    ev_seq[i][c] = r3[3:0];
    if (irq_left[i][c] > 0) begin
      irq_left[i][c]--;
      if (irq_left[i][c] == 0 && irq_end_kill[i][c] && !m_started[i][c]) begin
        ev_kill_all[i][c] = 1'b1;
        ev_redirect[i][c] = 1'b1;
        ev_irq_ack[i][c]  = 1'b1;
      end else if (irq_left[i][c] == 0 && m_started[i][c]) begin
        irq_left[i][c] = 1;
      end
    end else if (r2[13:6] == 8'd0) begin
      irq_left[i][c] = 1 + int'(r2[16:14]);
      irq_end_kill[i][c] = r2[17];
    end

    // mispredicts, traps and plain redirects
    if (r3[10:4] == 7'd0) begin
      ev_redirect[i][c] = 1'b1;
      if (r3[11]) begin
        ev_kill_all[i][c] = 1'b1;
      end else begin
        ev_kill_young[i][c] = 1'b1;
        ev_seq[i][c] = last_seq[i][c] - 4'(r3[13:12]);
      end
    end else if (r3[21:14] == 8'd0) begin
      ev_redirect[i][c] = 1'b1;
    end

    // issue enable drops for a while
    if (en_off[i][c] > 0) en_off[i][c]--;
    else if (r3[29:22] == 8'd0) en_off[i][c] = 1 + int'(r2[22:18]);
  endtask

  // model and environment start over, as after a reset of the whole complex
  task automatic restart(logic [63:0] salt, int head_gap);
    for (int i = 0; i < NI; i++) begin
      for (int c = 0; c < C; c++) begin
        // the primary's stream is shared, the secondaries' differ between instances
        rng[i][c] = (c == int'(primary_ctx)) ? mix(salt, {32'd0, seed}) :
            mix(salt + 64'h5EC0_0000 + 64'(i * 16 + c), {32'd0, seed});
        last_seq[i][c] = '0;
        m_issued[i][c] = '0;
        m_started[i][c] = 1'b0;
        m_seq_next[i][c] = '0;
        m_pkt_seq[i][c] = '0;
        m_serial_block[i][c] = 1'b0;
        m_boost[i][c] = 1'b0;
        boost_pkt_cycles[i][c] = 0;
        for (int a = 0; a < 2; a++) begin
          link_dst[i][c][a] = '0;
          r_any[i][c][a] = 1'b0;
          r_alive[i][c][a] = 1'b0;
          r_seq[i][c][a] = '0;
          r_late[i][c][a] = '0;
          r_div_dst[i][c][a] = '0;
          r_store[i][c][a] = 1'b0;
          r_div[i][c][a] = 1'b0;
        end
        for (int k = 0; k < 4; k++) begin
          wait_cnt[i][c][k]  = 0;
          total_cnt[i][c][k] = 0;
        end
        ev_kill_all[i][c] = 1'b0;
        ev_kill_young[i][c] = 1'b0;
        ev_redirect[i][c] = 1'b0;
        ev_irq_ack[i][c] = 1'b0;
        ev_seq[i][c] = '0;
        now_pos[i][c] = '0;
        reset_env(i, c, head_gap);
      end
      last_pop[i] = cycle;
    end
    // the primary's base priority is identical in both instances
    base_prio[1][primary_ctx] = base_prio[0][primary_ctx];
    cmp_active = 1'b1;
  endtask

  // watchdog
  initial begin
    #(10 * 64'd2_000_000);
    $fatal(1, "watchdog: simulation did not finish");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd1;
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 60000;
    if (!$value$plusargs("stress_at=%d", stress_at)) stress_at = 40000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 25000;
    stress = $test$plusargs("stress");
    grng   = mix(64'h1234_5678, {32'd0, seed});
    for (int i = 0; i < NI; i++) begin
      for (int c = 0; c < C; c++) begin
        base_prio[i][c] = 4'(step(grng));
        // stress runs pit one low-priority context against three high ones
        if (stress) base_prio[i][c] = (c == C - 1) ? 4'd0 : 4'd15;
        pkts_done[i][c] = 0;
      end
      ops_issued[i] = 0;
      sec_ops[i] = 0;
      split_pkts[i] = 0;
      wait_max[i][0] = 0;
      wait_max[i][1] = 0;
      total_max[i][0] = 0;
      total_max[i][1] = 0;
      boost_wait_max[i][0] = 0;
      boost_wait_max[i][1] = 0;
      boost_pkts[i] = 0;
      boost_mg_cycles[i] = 0;
      boost_pkt_max[i] = 0;
      link_held[i] = 0;
      link_next[i] = 0;
      link_prim_next[i] = 0;
    end
    primary_ctx = 2'd0;
    reset_left  = 0;
    restart(64'hABCD_0000, 2);
    primary_valid = 1'b1;
    prim_off = 0;
    resets = 0;
    cycle = 0;
    prim_cycles_compared = 0;
    prim_issue_compared = 0;
    mid_split_prim = 0;
    switches_clean = 0;
    switches_dirty = 0;
    for (int i = 0; i < NI; i++) drive(i);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // primary issue of one instance in one cycle, for the isolation compare
  function automatic logic [S*(1+2+U+32+SeqW)-1:0] prim_sig(int i);
    logic [S*(1+2+U+32+SeqW)-1:0] sig;
    sig = '0;
    for (int s = 0; s < S; s++) begin
      if (primary_valid && is_valid[i][s] && is_ctx[i][s*2+:2] == primary_ctx)
        sig[s*(1+2+U+32+SeqW)+:(1+2+U+32+SeqW)] = {
          1'b1, is_pos[i][s*2+:2], is_uop[i][s*U+:U], is_pc[i][s*32+:32], is_seq[i][s*SeqW+:SeqW]
        };
    end
    return sig;
  endfunction

  logic [S*(1+2+U+32+SeqW)-1:0] prim_sig_a;
  logic [S*(1+2+U+32+SeqW)-1:0] prim_sig_b;

  always_comb begin
    prim_sig_a = prim_sig(0);
    prim_sig_b = prim_sig(1);
  end

  a_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_active |-> prim_sig_a == prim_sig_b);

  always @(posedge clk) begin
    if (rst_n) begin
      logic [31:0] g;
      int q;
      int old;
      logic clean;

      for (int i = 0; i < NI; i++) check(i);
      for (int i = 0; i < NI; i++) check_link(i);

      // the primary issues identically whatever the secondaries do
      if (cmp_active) begin
        prim_cycles_compared++;
        if (prim_sig(0) !== prim_sig(1))
          $fatal(1, "cycle %0d: primary issue differs between instances", cycle);
        if (prim_sig(0) != '0) prim_issue_compared++;
      end

      for (int i = 0; i < NI; i++) begin
        for (int s = 0; s < S; s++) begin
          if (is_valid[i][s]) begin
            ops_issued[i]++;
            if (!(primary_valid && is_ctx[i][s*2+:2] == primary_ctx)) sec_ops[i]++;
          end
        end
        update_model(i);
      end

      // the last part of the run pits one low-priority context against three high ones
      if (cycle == longint'(stress_at) && !stress) begin
        stress = 1'b1;
        for (int i = 0; i < NI; i++) begin
          for (int c = 0; c < C; c++) begin
            wbb[i][c] = 32'd0;
            divb[i][c] = 1'b0;
            sbf[i][c] = 3'd4;
            wait_left[i][c] = 0;
            irq_left[i][c] = 0;
            en_off[i][c] = 0;
            base_prio[i][c] = (c == C - 1) ? 4'd0 : 4'd15;
            for (int k = 0; k < 4; k++) begin
              wait_cnt[i][c][k]  = 0;
              total_cnt[i][c][k] = 0;
            end
          end
          $display("inst %0d: longest wait before the stress phase, alu %0d, mac/ls %0d", i,
                   wait_max[i][0], wait_max[i][1]);
          wait_max[i][0] = 0;
          wait_max[i][1] = 0;
        end
      end

      // primary role changes, shared by both instances
      g = step(grng);
      q = int'(g[13:12]);
      old = int'(primary_ctx);
      clean = g[14];
      if (prim_off > 0) begin
        prim_off--;
        if (prim_off == 0) primary_valid <= 1'b1;
      end else if (g[9:0] == 10'd0) begin
        prim_off = 1 + int'(g[19:16]);
        primary_valid <= 1'b0;
      end
      for (int i = 0; i < NI; i++) begin
        for (int c = 0; c < C; c++) env_step(i, c);
      end

      // a clean switch flushes the new primary and restarts its stream in both instances
      if (g[31:21] < 11'd2 && q != old && cycle + 1 != longint'(reset_at)) begin
        primary_ctx <= 2'(q);
        cmp_active  <= clean;
        if (clean) begin
          switches_clean++;
          for (int i = 0; i < NI; i++) begin
            rng[i][q] = mix(64'hC1EA_0000 + 64'(cycle), {32'd0, seed});
            rng[i][old] = mix(64'h0D1F_0000 + 64'(cycle * 4 + i), {32'd0, seed});
            base_prio[i][q] = base_prio[0][q];
            reset_env(i, q, 6);
            ev_kill_all[i][q] = 1'b1;
            ev_kill_young[i][q] = 1'b1;
            ev_redirect[i][q] = 1'b1;
            ev_seq[i][q] = 4'(g[3:0]);
            last_seq[i][q] = 4'(g[3:0]);
          end
        end else begin
          switches_dirty++;
        end
      end

      for (int i = 0; i < NI; i++) begin
        drive(i);
        if (cycle - last_pop[i] > WatchdogCycles)
          $fatal(1, "cycle %0d inst %0d: no packet completed", cycle, i);
      end

      cycle++;
      if (cycle == longint'(cycles_total)) begin
        for (int i = 0; i < NI; i++) begin
          $display("inst %0d: ops %0d (secondary %0d), split packets %0d, packets %0d %0d %0d %0d",
                   i, ops_issued[i], sec_ops[i], split_pkts[i], pkts_done[i][0], pkts_done[i][1],
                   pkts_done[i][2], pkts_done[i][3]);
          $display(
              "inst %0d: longest wait in free cycles, alu %0d (bound %0d), mac/ls %0d (bound %0d)",
              i, wait_max[i][0], AluBound, wait_max[i][1], SlotBound);
          $display("inst %0d: longest wait against the target, alu %0d, mac/ls %0d (target %0d)",
                   i, total_max[i][0], total_max[i][1], ProgressTarget);
          $display(
              "inst %0d: boosted packets %0d, longest wait alu %0d (bound %0d), mac/ls %0d (bound %0d), cycles ready in mg %0d max %0d",
              i, boost_pkts[i], boost_wait_max[i][0], BoostAluBound, boost_wait_max[i][1],
              BoostSlotBound, boost_mg_cycles[i], boost_pkt_max[i]);
          if (boost_pkts[i] < 20) $fatal(1, "inst %0d: only %0d boosted packets", i, boost_pkts[i]);
          $display(
              "inst %0d: link readers held one cycle after the jump %0d, issued two cycles after %0d (primary %0d)",
              i, link_held[i], link_next[i], link_prim_next[i]);
          if (link_held[i] < LinkSeen || link_next[i] < LinkSeen || link_prim_next[i] < LinkSeen)
            $fatal(1, "inst %0d: too few link readers one and two cycles after a jump", i);
          for (int c = 0; c < C; c++) begin
            if (pkts_done[i][c] < 100)
              $fatal(1, "inst %0d ctx %0d completed only %0d packets", i, c, pkts_done[i][c]);
          end
        end
        $display(
            "isolation: %0d cycles compared, %0d primary issue cycles, %0d clean and %0d dirty switches",
            prim_cycles_compared, prim_issue_compared, switches_clean, switches_dirty);
        $display("primary finished a split packet %0d times, %0d resets in mid-traffic",
                 mid_split_prim, resets);
        if (resets == 0 && reset_at < cycles_total)
          $fatal(1, "the reset in mid-traffic did not happen");
        if (prim_issue_compared < 1000) $fatal(1, "too few primary issue cycles compared");
        $display("TEST PASSED");
        $finish;
      end

      // a reset in mid-traffic, heads are valid in the first cycle after it
      if (cycle == longint'(reset_at)) begin
        rst_n <= 1'b0;
        reset_left = 3;
        resets++;
        restart(64'hEE00_0000 + 64'(cycle), 0);
        for (int i = 0; i < NI; i++) drive(i);
      end
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end
  end

endmodule
