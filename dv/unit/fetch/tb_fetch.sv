`include "dkd_defs.vh"

module tb_fetch;

  localparam int C = `DKD_NCTX;
  localparam int S = `DKD_NSLOT;
  localparam int U = `DKD_UOP_W;
  localparam int PW = `DKD_PRED_W;
  localparam int NBP = `DKD_DBG_NBP;
  localparam int RunCycles = 1500;
  localparam int WatchdogCycles = 200000;
  localparam bit [31:0] Nop = `DKD_NOP;

  // packet kinds of the test programs
  typedef enum int {
    PK_SEQ,
    PK_BRANCH,
    PK_JUMP,
    PK_CALL,
    PK_RET
  } pkt_kind_e;

  localparam bit [31:0] PrimaryStart = 32'h0000_0000;
  localparam int PrimarySeq = 64;
  localparam bit [31:0] LoopHead = 32'h0000_0400;
  localparam bit [31:0] LoopTail = 32'h0000_0410;
  localparam bit [31:0] Ctx1Start = 32'h0000_1000;
  localparam bit [31:0] Ctx2Start = 32'h0000_2000;
  localparam bit [31:0] Ctx2Outside = 32'h0001_0000;
  localparam bit [31:0] Ctx3Start = 32'h0000_3000;
  localparam bit [31:0] Ctx3Func = 32'h0000_3880;
  localparam bit [31:0] ScratchBase = 32'h0000_8000;
  localparam bit [31:0] EmptiedPacket = Ctx1Start + 32'h10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: fetch test did not finish");
  end

  // dut
  logic [C-1:0] fe_head_valid;
  logic [C*32-1:0] fe_head_pc;
  logic [C*S*U-1:0] fe_head_uop;
  logic [C*32-1:0] fe_head_rmask;
  logic [C-1:0] fe_head_pred_taken;
  logic [C*32-1:0] fe_head_pred_pc;
  logic [C*PW-1:0] fe_head_pred_info;
  logic [C-1:0] fe_head_bp;
  logic [C-1:0] mg_head_pop;
  logic [NBP*28-1:0] bp_addr;
  logic [NBP*C-1:0] bp_mask;
  logic [C-1:0] fe_redirect_valid;
  logic [C*32-1:0] fe_redirect_pc;
  logic [C-1:0] ctx_fetch_en;
  logic [1:0] primary_ctx;
  logic primary_valid;
  logic bp_upd_valid;
  logic [1:0] bp_upd_ctx;
  logic [31:0] bp_upd_pc;
  logic bp_upd_taken;
  logic [31:0] bp_upd_target;
  logic bp_upd_is_call;
  logic bp_upd_is_ret;
  logic bp_upd_is_cond;
  logic bp_upd_mispredict;
  logic [PW-1:0] bp_upd_info;
  logic itcm_dma_req;
  logic itcm_dma_gnt;
  logic itcm_dma_we;
  logic [`DKD_ITCM_AW-1:3] itcm_dma_addr;
  logic [63:0] itcm_dma_wdata;
  logic [7:0] itcm_dma_wstrb;
  logic itcm_dma_rvalid;
  logic [63:0] itcm_dma_rdata;
  logic itcm_dma_rerr;
  logic itcm_dma_wdone;
  logic itcm_dma_werr;
  logic itcm_ecc_en;
  logic itcm_inject_arm;
  logic itcm_inject_double;
  logic itcm_inject_done;
  logic itcm_walk_start;
  logic itcm_walk_busy;
  logic [2:0] itcm_ecc_corr_count;
  logic itcm_ecc_uncorr;
  logic [`DKD_ITCM_AW-1:3] itcm_ecc_addr;

  dkd_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_head_valid     (fe_head_valid),
      .fe_head_pc        (fe_head_pc),
      .fe_head_uop       (fe_head_uop),
      .fe_head_rmask     (fe_head_rmask),
      .fe_head_pred_taken(fe_head_pred_taken),
      .fe_head_pred_pc   (fe_head_pred_pc),
      .fe_head_pred_info (fe_head_pred_info),
      .fe_head_bp        (fe_head_bp),
      .mg_head_pop       (mg_head_pop),
      .bp_addr           (bp_addr),
      .bp_mask           (bp_mask),
      .fe_redirect_valid (fe_redirect_valid),
      .fe_redirect_pc    (fe_redirect_pc),
      .ctx_fetch_en      (ctx_fetch_en),
      .primary_ctx       (primary_ctx),
      .primary_valid     (primary_valid),
      .bp_upd_valid      (bp_upd_valid),
      .bp_upd_ctx        (bp_upd_ctx),
      .bp_upd_pc         (bp_upd_pc),
      .bp_upd_taken      (bp_upd_taken),
      .bp_upd_target     (bp_upd_target),
      .bp_upd_is_call    (bp_upd_is_call),
      .bp_upd_is_ret     (bp_upd_is_ret),
      .bp_upd_is_cond    (bp_upd_is_cond),
      .bp_upd_mispredict (bp_upd_mispredict),
      .bp_upd_info       (bp_upd_info),
      .itcm_dma_req      (itcm_dma_req),
      .itcm_dma_gnt      (itcm_dma_gnt),
      .itcm_dma_we       (itcm_dma_we),
      .itcm_dma_addr     (itcm_dma_addr),
      .itcm_dma_wdata    (itcm_dma_wdata),
      .itcm_dma_wstrb    (itcm_dma_wstrb),
      .itcm_dma_rvalid   (itcm_dma_rvalid),
      .itcm_dma_rdata    (itcm_dma_rdata),
      .itcm_dma_rerr     (itcm_dma_rerr),
      .itcm_dma_wdone    (itcm_dma_wdone),
      .itcm_dma_werr     (itcm_dma_werr),
      .itcm_ecc_en       (itcm_ecc_en),
      .itcm_inject_arm   (itcm_inject_arm),
      .itcm_inject_double(itcm_inject_double),
      .itcm_inject_done  (itcm_inject_done),
      .itcm_walk_start   (itcm_walk_start),
      .itcm_walk_busy    (itcm_walk_busy),
      .itcm_ecc_corr_count(itcm_ecc_corr_count),
      .itcm_ecc_uncorr   (itcm_ecc_uncorr),
      .itcm_ecc_addr     (itcm_ecc_addr),
      .ic_inval          (1'b0),
      .ic_rd_valid       (),
      .ic_rd_ready       (1'b0),
      .ic_rd_slot        (),
      .ic_rd_addr        (),
      .line_beat_valid   (1'b0),
      .line_beat_id      (3'd0),
      .line_beat_index   (2'd0),
      .line_beat_data    (128'd0),
      .line_beat_err     (1'b0),
      .line_beat_last    (1'b0),
      .mpu_fetch_addr    (),
      .mpu_fetch_fault   ('0)
  );

  // memory image and program model, written by the testbench only
  bit [31:0] image[bit [31:0]];
  pkt_kind_e prog_kind[bit [31:0]];
  bit [31:0] prog_target[bit [31:0]];
  bit [11:0] prog_tag[bit [31:0]];

  function automatic bit [31:0] enc_addi(int rd, int imm);
    return (32'(imm & 12'hFFF) << 20) | (32'(rd) << 7) | 32'h13;
  endfunction

  function automatic bit [31:0] enc_beq_zero(bit [31:0] pc, bit [31:0] target);
    bit [31:0] off = target - (pc + 12);
    return {off[12], off[10:5], 5'd0, 5'd0, 3'b000, off[4:1], off[11], 7'h63};
  endfunction

  function automatic bit [31:0] enc_jal(int rd, bit [31:0] pc, bit [31:0] target);
    bit [31:0] off = target - (pc + 12);
    return {off[20], off[10:1], off[11], off[19:12], 5'(rd), 7'h6F};
  endfunction

  localparam bit [31:0] RetInsn = 32'h0000_8067;

  int next_tag = 1;

  function automatic void put_packet(bit [31:0] pc, pkt_kind_e kind, bit [31:0] target = 0);
    bit [31:0] slot3;
    prog_kind[pc] = kind;
    prog_target[pc] = target;
    prog_tag[pc] = 12'(next_tag);
    image[pc] = enc_addi(6, next_tag);
    image[pc+4] = (next_tag % 3 == 0) ? Nop : enc_addi(2, next_tag);
    image[pc+8] = Nop;
    case (kind)
      PK_BRANCH: slot3 = enc_beq_zero(pc, target);
      PK_JUMP: slot3 = enc_jal(0, pc, target);
      PK_CALL: slot3 = enc_jal(1, pc, target);
      PK_RET: slot3 = RetInsn;
      default: slot3 = Nop;
    endcase
    image[pc+12] = slot3;
    next_tag = (next_tag % 2000) + 1;
  endfunction

  function automatic void build_programs();
    // primary: straight code into a two-packet loop
    for (int n = 0; n < PrimarySeq; n++) put_packet(PrimaryStart + 32'(16 * n), PK_SEQ);
    put_packet(LoopHead, PK_SEQ);
    put_packet(LoopTail, PK_BRANCH, LoopHead);
    // context 1: three-packet loop
    put_packet(Ctx1Start, PK_SEQ);
    put_packet(Ctx1Start + 16, PK_SEQ);
    put_packet(Ctx1Start + 32, PK_BRANCH, Ctx1Start);
    // context 2: straight code that jumps out of the i-tcm
    for (int n = 0; n < 6; n++) put_packet(Ctx2Start + 32'(16 * n), PK_SEQ);
    put_packet(Ctx2Start + 96, PK_JUMP, Ctx2Outside);
    // context 3: call and return
    put_packet(Ctx3Start, PK_SEQ);
    put_packet(Ctx3Start + 16, PK_CALL, Ctx3Func);
    put_packet(Ctx3Start + 32, PK_SEQ);
    put_packet(Ctx3Start + 48, PK_JUMP, Ctx3Start);
    put_packet(Ctx3Func, PK_SEQ);
    put_packet(Ctx3Func + 16, PK_RET);
  endfunction

  // cycles in which the write of a partial dma write waits for a fetch port, and restarts
  int rmw_write_waits = 0;
  int rmw_restarts = 0;
  int p_refetches = 0;
  int p_returns = 0;
  int s_returns = 0;

  always @(posedge clk) begin
    if (rst_n && u_fetch.u_itcm.rmw_read_go) rmw_restarts++;
    if (rst_n && u_fetch.u_port_p.pb_live && u_fetch.u_port_p.pb_redo && !u_fetch.u_port_p.pb_back)
      p_refetches++;
    if (rst_n && u_fetch.u_port_p.redo) p_returns++;
    if (rst_n && u_fetch.u_port_s.redo) s_returns++;
    if (rst_n && u_fetch.u_itcm.rmw_state_reg == 3'd4 && !u_fetch.u_itcm.rmw_write_go)
      rmw_write_waits++;
  end

  // dma driver, one access at a time, waiting for its answer
  int dma_answer_cycles;

  task automatic dma_pair(bit we, bit [31:0] addr, bit [63:0] wdata, bit [7:0] strb,
                          output bit [63:0] rdata, output bit err);
    int start;
    @(negedge clk);
    itcm_dma_req = 1'b1;
    itcm_dma_we = we;
    itcm_dma_addr = addr[`DKD_ITCM_AW-1:3];
    itcm_dma_wdata = wdata;
    itcm_dma_wstrb = strb;
    #1;
    while (!itcm_dma_gnt) begin
      @(negedge clk);
      #1;
    end
    start = cycle;
    @(negedge clk);
    itcm_dma_req = 1'b0;
    while (!(itcm_dma_rvalid || itcm_dma_wdone)) @(negedge clk);
    if (itcm_dma_rvalid == we) $fatal(1, "dma answer of the wrong kind for %08h", addr);
    dma_answer_cycles = cycle - start;
    rdata = itcm_dma_rdata;
    err = we ? itcm_dma_werr : itcm_dma_rerr;
  endtask

  // word access through the pair port
  task automatic dma_access(bit we, bit [31:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            output bit [31:0] rdata);
    bit [63:0] pair_rdata;
    bit err;
    dma_pair(we, addr, {wdata, wdata}, addr[2] ? {strb, 4'd0} : {4'd0, strb}, pair_rdata, err);
    if (err) $fatal(1, "dma access %08h answered with an error", addr);
    rdata = addr[2] ? pair_rdata[63:32] : pair_rdata[31:0];
  endtask

  function automatic bit [31:0] image_word(bit [31:0] addr);
    return image.exists(addr) ? image[addr] : Nop;
  endfunction

  task automatic load_image();
    bit [63:0] unused;
    bit err;
    bit [31:0] pairs[$];
    // every pair starts as a valid nop pair, so that random ram contents after reset give no
    // reports outside the planted errors
    for (int pair = 0; pair < 8192; pair++) pair_set(32'(8 * pair), model_words({Nop, Nop}));
    foreach (image[addr]) if (pairs.size() == 0 || pairs[$] != {addr[31:3], 3'd0}) pairs.push_back({addr[31:3], 3'd0});
    foreach (pairs[n]) begin
      dma_pair(1, pairs[n], {image_word(pairs[n] + 4), image_word(pairs[n])}, 8'hFF, unused, err);
      if (err) $fatal(1, "full pair write %08h answered with an error", pairs[n]);
    end
  endtask

  // per-context execution model
  bit unchecked;
  bit greedy;
  bit bad_packets[bit [31:0]];
  int bad_fetch_faults;
  localparam int TraceLen = 160;
  bit [32:0] ecc_trace[C][TraceLen];
  int ecc_trace_cycle;
  bit [31:0] arch_pc[C];
  bit [31:0] call_stack[C][$];
  bit running[C];
  bit secondaries_on;
  bit dma_on;
  int pops[C];
  int mispredicts[C];
  int faults;
  bit [32:0] trace[2][RunCycles];
  int run_index;
  int run_cycle;
  bit measuring;
  bit switching;
  int switches;
  bit [C-1:0] boot_req;
  bit [31:0] boot_pc[C];

  function automatic bit [U-1:0] head_uop(int ctx, int pos);
    return fe_head_uop[(ctx*S+pos)*U+:U];
  endfunction

  // checks the head of ctx and decides the resolution of its packet
  task automatic resolve(int ctx, output bit redirect, output bit [31:0] target, output bit upd,
                         output bit upd_taken, output bit upd_cond, output bit upd_call,
                         output bit upd_ret);
    bit [ 31:0] pc = fe_head_pc[ctx*32+:32];
    bit [ 31:0] pred = fe_head_pred_pc[ctx*32+:32];
    bit [U-1:0] last = head_uop(ctx, 3);
    bit [ 31:0] actual;
    redirect = 0;
    upd = 0;
    upd_taken = 0;
    upd_cond = 0;
    upd_call = 0;
    upd_ret = 0;
    if (unchecked) return;
    if (pc != arch_pc[ctx]) $fatal(1, "ctx %0d head pc %08h, expected %08h", ctx, pc, arch_pc[ctx]);
    if (bad_packets.exists(pc)) begin
      // a packet with an uncorrectable pair traps as a fetch bus error does
      if (!last[`DKD_UOP_V] || !last[`DKD_UOP_ILL] || last[`DKD_UOP_FU] != `DKD_FU_SYS ||
          last[`DKD_UOP_OP] != 5'd1 || last[`DKD_UOP_IMM] != pc || head_uop(ctx, 0) != '0)
        $fatal(1, "ctx %0d packet %08h with an uncorrectable pair is not a fault packet", ctx, pc);
      bad_fetch_faults++;
      redirect = 1;
      target = start_of(ctx);
      arch_pc[ctx] = target;
      return;
    end
    if (!fe_head_pred_taken[ctx] && pred != pc + 16)
      $fatal(1, "ctx %0d not-taken prediction %08h", ctx, pred);
    if (!prog_kind.exists(pc)) begin
      // outside the i-tcm: the fault pseudo-op, trap back to the start
      if (pc < 32'h0001_0000) $fatal(1, "ctx %0d fetched unknown packet %08h", ctx, pc);
      if (!last[`DKD_UOP_V] || !last[`DKD_UOP_ILL] || last[`DKD_UOP_FU] != `DKD_FU_SYS ||
          last[`DKD_UOP_OP] != 5'd1 || last[`DKD_UOP_IMM] != pc || head_uop(
              ctx, 0
          ) != '0) begin
        $fatal(1, "ctx %0d bad fault packet at %08h", ctx, pc);
      end
      faults++;
      redirect = 1;
      target = start_of(ctx);
      arch_pc[ctx] = target;
      return;
    end
    // data check: position 0 carries the packet tag
    if (head_uop(
            ctx, 0
        ) [`DKD_UOP_IMM] != {20'd0, prog_tag[pc]} || head_uop(
            ctx, 0
        ) [`DKD_UOP_RD] != 5'd6) begin
      $fatal(1, "ctx %0d packet %08h position 0 wrong: imm %h rd %0d v %0d ill %0d, tag %h", ctx,
             pc, head_uop(ctx, 0) [`DKD_UOP_IMM], head_uop(ctx, 0) [`DKD_UOP_RD], head_uop(ctx, 0
             ) [`DKD_UOP_V], head_uop(ctx, 3) [`DKD_UOP_ILL], prog_tag[pc]);
    end
    if (pc == EmptiedPacket && head_uop(ctx, 1) [`DKD_UOP_V]) begin
      $fatal(1, "partial dma write did not clear the valid bit");
    end
    case (prog_kind[pc])
      PK_BRANCH: begin
        actual = prog_target[pc];
        upd = 1;
        upd_cond = 1;
        upd_taken = 1;
      end
      PK_JUMP: begin
        actual = prog_target[pc];
        upd = 1;
        upd_taken = 1;
      end
      PK_CALL: begin
        actual = prog_target[pc];
        call_stack[ctx].push_back(pc + 16);
        upd = 1;
        upd_taken = 1;
        upd_call = 1;
      end
      PK_RET: begin
        if (call_stack[ctx].size() == 0) $fatal(1, "ctx %0d return with empty stack", ctx);
        actual = call_stack[ctx].pop_back();
        upd = 1;
        upd_taken = 1;
        upd_ret = 1;
      end
      default: actual = pc + 16;
    endcase
    if (upd && last[`DKD_UOP_FU] != `DKD_FU_BRU)
      $fatal(1, "ctx %0d packet %08h position 3 not a branch", ctx, pc);
    if (pred != actual) begin
      redirect = 1;
      mispredicts[ctx]++;
    end
    target = actual;
    arch_pc[ctx] = actual;
  endtask

  function automatic bit [31:0] start_of(int ctx);
    return (ctx == 0) ? PrimaryStart : (ctx == 1) ? Ctx1Start : (ctx == 2) ? Ctx2Start : Ctx3Start;
  endfunction

  // pops the head of ctx and drives its branch resolution
  task automatic issue(int ctx, inout bit bus_busy);
    bit redirect;
    bit [31:0] target;
    bit upd;
    bit taken;
    bit cond;
    bit call;
    bit ret;
    bit [31:0] pc = fe_head_pc[ctx*32+:32];
    resolve(ctx, redirect, target, upd, taken, cond, call, ret);
    mg_head_pop[ctx] = 1'b1;
    pops[ctx]++;
    if (upd) begin
      bus_busy = 1'b1;
      bp_upd_valid = 1'b1;
      bp_upd_ctx = 2'(ctx);
      bp_upd_pc = pc;
      bp_upd_taken = taken;
      bp_upd_target = target;
      bp_upd_is_cond = cond;
      bp_upd_is_call = call;
      bp_upd_is_ret = ret;
      bp_upd_mispredict = redirect;
      bp_upd_info = fe_head_pred_info[ctx*PW+:PW];
    end
    if (redirect) begin
      fe_redirect_valid[ctx] = 1'b1;
      fe_redirect_pc[ctx*32+:32] = target;
    end
  endtask

  // The breakpoint flag of a head is the compare of its address with the breakpoints that the
  // fetch unit saw at the last rising edge, which are the ones driven before this falling edge.
  int bp_heads;
  int bp_hits;
  int bp_writes;

  function automatic bit bp_expected(int ctx);
    bit [31:0] pc = fe_head_pc[ctx*32+:32];
    for (int point = 0; point < NBP; point++)
      if (bp_mask[point*C+ctx] && bp_addr[point*28+:28] == pc[31:4]) return 1;
    return 0;
  endfunction

  task automatic bp_check_and_write();
    bit [31:0] keys[$];
    int point;
    if (!rst_n) return;
    for (int ctx = 0; ctx < C; ctx++) begin
      if (!fe_head_valid[ctx]) continue;
      if (fe_head_bp[ctx] !== bp_expected(ctx))
        $fatal(1, "ctx %0d head %08h breakpoint flag %b, expected %b", ctx, fe_head_pc[ctx*32+:32],
               fe_head_bp[ctx], bp_expected(ctx));
      bp_heads++;
      if (fe_head_bp[ctx]) bp_hits++;
    end
    // a new breakpoint on a packet of the programs now and then, often on one already buffered
    if ($urandom_range(0, 15) == 0) begin
      point = $urandom_range(0, NBP - 1);
      if ($urandom_range(0, 1) == 0) begin
        for (int ctx = 0; ctx < C; ctx++) if (fe_head_valid[ctx]) keys.push_back(fe_head_pc[ctx*32+:32]);
      end
      if (keys.size() == 0) foreach (prog_kind[a]) keys.push_back(a);
      bp_addr[point*28+:28] = keys[$urandom_range(0, keys.size() - 1)][31:4];
      for (int ctx = 0; ctx < C; ctx++) bp_mask[point*C+ctx] = ($urandom_range(0, 2) != 0);
      bp_writes++;
    end
  endtask

  // merge and branch unit stand-in, inputs driven at the falling edge
  always @(negedge clk) begin
    automatic bit bus_busy = 1'b0;
    bp_check_and_write();
    mg_head_pop = '0;
    fe_redirect_valid = '0;
    bp_upd_valid = 1'b0;
    bp_upd_mispredict = 1'b0;
    if (rst_n) begin
      if (ecc_trace_cycle < TraceLen) begin
        for (int ctx = 0; ctx < C; ctx++)
          ecc_trace[ctx][ecc_trace_cycle] = {fe_head_valid[ctx], fe_head_pc[ctx*32+:32]};
        ecc_trace_cycle++;
      end
      if (measuring && run_cycle < RunCycles) begin
        trace[run_index][run_cycle] = {fe_head_valid[0], fe_head_pc[31:0]};
        run_cycle++;
      end

      // the primary issues its head every cycle
      if (primary_valid && running[primary_ctx] && fe_head_valid[primary_ctx]) begin
        issue(int'(primary_ctx), bus_busy);
      end

      // the others issue at random, one branch resolution per cycle
      for (int ctx = 0; ctx < C; ctx++) begin
        automatic bit is_primary = primary_valid && (ctx == int'(primary_ctx));
        if (secondaries_on && !is_primary && running[ctx]) begin
          if (fe_head_valid[ctx] && (greedy || $urandom_range(0, 2) != 0)) begin
            automatic bit [31:0] pc = fe_head_pc[ctx*32+:32];
            automatic bit is_branch = prog_kind.exists(pc) && prog_kind[pc] != PK_SEQ;
            if (!(is_branch && bus_busy)) issue(ctx, bus_busy);
          end
          // an occasional interrupt-like restart
          if (!greedy && !fe_redirect_valid[ctx] && $urandom_range(0, 199) == 0) begin
            mg_head_pop[ctx] = 1'b0;
            fe_redirect_valid[ctx] = 1'b1;
            fe_redirect_pc[ctx*32+:32] = start_of(ctx);
            arch_pc[ctx] = start_of(ctx);
            call_stack[ctx].delete();
          end
        end
        if (secondaries_on && !greedy && running[ctx] && (switching || ctx != 0)) begin
          ctx_fetch_en[ctx] = ($urandom_range(0, 9) != 0);
        end
      end

      // the primary role moves now and then
      if (switching && $urandom_range(0, 29) == 0) begin
        primary_ctx   = 2'($urandom_range(0, C - 1));
        primary_valid = ($urandom_range(0, 7) != 0);
        switches++;
      end
    end

    // context starts
    for (int ctx = 0; ctx < C; ctx++) begin
      if (boot_req[ctx]) begin
        fe_redirect_valid[ctx] = 1'b1;
        fe_redirect_pc[ctx*32+:32] = boot_pc[ctx];
        boot_req[ctx] = 1'b0;
      end
    end
  end

  // dma traffic in the second run
  bit dma_busy;
  int dma_count;

  task automatic dma_traffic();
    bit [31:0] rdata;
    bit [31:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    bit [31:0] old;
    dma_busy = 1;
    while (dma_on) begin
      case ($urandom_range(
          0, 3
      ))
        0: begin
          // read back code
          automatic bit [31:0] keys[$];
          foreach (image[a]) if (a < ScratchBase) keys.push_back(a);
          addr = keys[$urandom_range(0, keys.size()-1)];
          dma_access(0, addr, 0, 0, rdata);
          if (rdata != image[addr])
            $fatal(1, "dma read %08h got %08h want %08h", addr, rdata, image[addr]);
        end
        1, 2: begin
          // partial or full write into scratch, then read it back
          addr = ScratchBase + 32'($urandom_range(0, 255) * 4);
          data = $urandom;
          strb = 4'($urandom_range(1, 15));
          old  = image.exists(addr) ? image[addr] : 32'd0;
          if (!image.exists(addr)) begin
            // a pair is written whole before a partial write
            automatic bit [63:0] unused;
            automatic bit err;
            automatic bit [31:0] base = {addr[31:3], 3'd0};
            automatic bit [31:0] low = image.exists(base) ? image[base] : 32'd0;
            automatic bit [31:0] high = image.exists(base + 4) ? image[base+4] : 32'd0;
            dma_pair(1, base, {high, low}, 8'hFF, unused, err);
            if (!image.exists(base)) image[base] = 32'd0;
            if (!image.exists(base + 4)) image[base+4] = 32'd0;
          end
          dma_access(1, addr, data, strb, rdata);
          for (int b = 0; b < 4; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
          image[addr] = old;
          dma_access(0, addr, 0, 0, rdata);
          if (rdata != image[addr])
            $fatal(1, "dma rmw %08h got %08h want %08h", addr, rdata, image[addr]);
        end
        default: repeat ($urandom_range(0, 3)) @(negedge clk);
      endcase
      dma_count++;
    end
    dma_busy = 0;
  endtask

  // Hsiao (74,66) code of the testbench, built from the H-matrix rule of the Interface document
  bit [7:0] h_column[66];

  function automatic void build_columns();
    int index = 0;
    for (int value = 0; value < 256 && index < 56; value++)
      if ($countones(value) == 3) h_column[index++] = 8'(value);
    for (int value = 0; value < 256 && index < 66; value++)
      if ($countones(value) == 5) h_column[index++] = 8'(value);
  endfunction

  function automatic bit [7:0] model_check(bit [65:0] code);
    bit [7:0] check = '0;
    for (int i = 0; i < 66; i++) if (code[i]) check ^= h_column[i];
    return check;
  endfunction

  // decode of the lane words of a pair: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int model_decode(bit [77:0] words, output bit [65:0] code);
    bit [7:0] syndrome;
    code = {words[71:39], words[32:0]};
    syndrome = {words[75:72], words[36:33]} ^ model_check(code);
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int i = 0; i < 66; i++) begin
      if (h_column[i] == syndrome) begin
        code[i] ^= 1'b1;
        return 1;
      end
    end
    return 2;
  endfunction

  // a narrow write sets the valid bit of each lane that a strobe reaches and keeps the other
  function automatic bit [77:0] model_merge(bit [65:0] code, bit [63:0] wdata, bit [7:0] strb);
    bit [63:0] ops = {code[64:33], code[31:0]};
    bit [65:0] merged;
    bit [7:0] check;
    for (int b = 0; b < 8; b++) if (strb[b]) ops[b*8+:8] = wdata[b*8+:8];
    merged = {(|strb[7:4]) ? (ops[63:32] != Nop) : code[65], ops[63:32],
              (|strb[3:0]) ? (ops[31:0] != Nop) : code[32], ops[31:0]};
    check = model_check(merged);
    return {2'b00, check[7:4], merged[65:33], 2'b00, check[3:0], merged[32:0]};
  endfunction

  // lane words of a pair as the rams hold them, lower lane first
  function automatic bit [77:0] model_words(bit [63:0] ops);
    bit [65:0] code = {ops[63:32] != Nop, ops[63:32], ops[31:0] != Nop, ops[31:0]};
    bit [ 7:0] check = model_check(code);
    return {2'b00, check[7:4], code[65:33], 2'b00, check[3:0], code[32:0]};
  endfunction

  // codeword bit k of a pair inside its two lane words
  function automatic int word_bit(int k);
    if (k < 33) return k;
    if (k < 66) return 39 + k - 33;
    if (k < 70) return 33 + k - 66;
    return 39 + 33 + k - 70;
  endfunction

  // backdoor into the ram models
  function automatic bit [38:0] ram_get(int b, int l, int r);
    case ({b[0], l[1:0]})
      3'd0: return u_fetch.u_itcm.g_bank[0].g_lane[0].u_ram.mem[r];
      3'd1: return u_fetch.u_itcm.g_bank[0].g_lane[1].u_ram.mem[r];
      3'd2: return u_fetch.u_itcm.g_bank[0].g_lane[2].u_ram.mem[r];
      3'd3: return u_fetch.u_itcm.g_bank[0].g_lane[3].u_ram.mem[r];
      3'd4: return u_fetch.u_itcm.g_bank[1].g_lane[0].u_ram.mem[r];
      3'd5: return u_fetch.u_itcm.g_bank[1].g_lane[1].u_ram.mem[r];
      3'd6: return u_fetch.u_itcm.g_bank[1].g_lane[2].u_ram.mem[r];
      default: return u_fetch.u_itcm.g_bank[1].g_lane[3].u_ram.mem[r];
    endcase
  endfunction

  task automatic ram_set(int b, int l, int r, bit [38:0] value);
    case ({b[0], l[1:0]})
      3'd0: u_fetch.u_itcm.g_bank[0].g_lane[0].u_ram.mem[r] = value;
      3'd1: u_fetch.u_itcm.g_bank[0].g_lane[1].u_ram.mem[r] = value;
      3'd2: u_fetch.u_itcm.g_bank[0].g_lane[2].u_ram.mem[r] = value;
      3'd3: u_fetch.u_itcm.g_bank[0].g_lane[3].u_ram.mem[r] = value;
      3'd4: u_fetch.u_itcm.g_bank[1].g_lane[0].u_ram.mem[r] = value;
      3'd5: u_fetch.u_itcm.g_bank[1].g_lane[1].u_ram.mem[r] = value;
      3'd6: u_fetch.u_itcm.g_bank[1].g_lane[2].u_ram.mem[r] = value;
      default: u_fetch.u_itcm.g_bank[1].g_lane[3].u_ram.mem[r] = value;
    endcase
  endtask

  function automatic bit [77:0] pair_get(bit [31:0] addr);
    int b = int'(addr[4]);
    int r = int'(addr[15:5]);
    int l = 2 * int'(addr[3]);
    return {ram_get(b, l + 1, r), ram_get(b, l, r)};
  endfunction

  task automatic pair_set(bit [31:0] addr, bit [77:0] words);
    int b = int'(addr[4]);
    int r = int'(addr[15:5]);
    int l = 2 * int'(addr[3]);
    ram_set(b, l, r, words[38:0]);
    ram_set(b, l + 1, r, words[77:39]);
  endtask

  // flips codeword bits of the pair at addr
  task automatic plant(bit [31:0] addr, int first, int second = -1);
    bit [77:0] words = pair_get(addr);
    words[word_bit(first)] ^= 1'b1;
    if (second >= 0) words[word_bit(second)] ^= 1'b1;
    pair_set(addr, words);
  endtask

  function automatic bit [63:0] image_pair(bit [31:0] addr);
    bit [31:0] base = {addr[31:3], 3'd0};
    return {image_word(base + 4), image_word(base)};
  endfunction

  // error report, summed while counting is on
  int corr_total;
  int uncorr_total;
  bit [`DKD_ITCM_AW-1:3] last_corr_addr;
  bit [`DKD_ITCM_AW-1:3] last_uncorr_addr;
  int inject_pulses;

  always @(posedge clk) begin
    if (rst_n) begin
      corr_total <= corr_total + int'(itcm_ecc_corr_count);
      if (itcm_ecc_corr_count != 0 && !itcm_ecc_uncorr) last_corr_addr <= itcm_ecc_addr;
      if (itcm_ecc_uncorr) begin
        uncorr_total <= uncorr_total + 1;
        last_uncorr_addr <= itcm_ecc_addr;
      end
      if (itcm_inject_done) inject_pulses <= inject_pulses + 1;
    end
  end

  // the arm bit of the system register, cleared by the pulse
  always @(posedge clk) begin
    if (itcm_inject_done) itcm_inject_arm <= 1'b0;
  end

  task automatic clear_report();
    @(negedge clk);
    corr_total = 0;
    uncorr_total = 0;
    inject_pulses = 0;
  endtask

  // pipelined dma requests, answers collected in order
  typedef struct {
    bit we;
    bit [31:0] addr;
    bit [63:0] wdata;
    bit [7:0] strb;
  } dma_req_t;
  typedef struct {
    bit we;
    bit [63:0] rdata;
    bit err;
    int at;
  } dma_ans_t;

  dma_ans_t answers[$];
  int grant_cycles[$];

  always @(posedge clk) begin
    if (rst_n && (itcm_dma_rvalid || itcm_dma_wdone)) begin
      automatic dma_ans_t ans;
      ans.we = itcm_dma_wdone;
      ans.rdata = itcm_dma_rdata;
      ans.err = itcm_dma_wdone ? itcm_dma_werr : itcm_dma_rerr;
      ans.at = cycle;
      answers.push_back(ans);
    end
  end

  task automatic dma_stream(dma_req_t reqs[$]);
    int n = 0;
    answers.delete();
    grant_cycles.delete();
    while (n < reqs.size()) begin
      @(negedge clk);
      itcm_dma_req = 1'b1;
      itcm_dma_we = reqs[n].we;
      itcm_dma_addr = reqs[n].addr[`DKD_ITCM_AW-1:3];
      itcm_dma_wdata = reqs[n].wdata;
      itcm_dma_wstrb = reqs[n].strb;
      #1;
      if (itcm_dma_gnt) begin
        grant_cycles.push_back(cycle);
        n++;
      end
    end
    @(negedge clk);
    itcm_dma_req = 1'b0;
    while (answers.size() < reqs.size()) @(negedge clk);
    repeat (4) @(negedge clk);
    if (answers.size() != reqs.size())
      $fatal(1, "%0d dma answers for %0d requests", answers.size(), reqs.size());
    foreach (reqs[i])
      if (answers[i].we != reqs[i].we) $fatal(1, "dma answer %0d of the wrong kind", i);
  endtask

  function automatic dma_req_t req(bit we, bit [31:0] addr, bit [63:0] wdata = 0, bit [7:0] strb = 0);
    dma_req_t r;
    r.we = we;
    r.addr = addr;
    r.wdata = wdata;
    r.strb = strb;
    return r;
  endfunction

  function automatic bit [63:0] merge_pair(bit [63:0] old, bit [63:0] wdata, bit [7:0] strb);
    for (int b = 0; b < 8; b++) if (strb[b]) old[b*8+:8] = wdata[b*8+:8];
    return old;
  endfunction

  task automatic expect_pair(bit [31:0] addr, bit [77:0] want, string what);
    bit [77:0] got = pair_get(addr);
    if (got != want) $fatal(1, "%s: pair %08h holds %h, expected %h", what, addr, got, want);
  endtask

  // a short run of the primary on port p and context 2 on port s, both issuing every cycle
  task automatic timing_run();
    rst_n = 1'b0;
    ctx_fetch_en = '0;
    primary_valid = 1'b0;
    secondaries_on = 1'b0;
    for (int ctx = 0; ctx < C; ctx++) begin
      running[ctx] = 0;
      call_stack[ctx].delete();
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    greedy = 1;
    primary_ctx = 2'd0;
    primary_valid = 1'b1;
    ctx_fetch_en = 4'b0101;
    running[0] = 1;
    running[2] = 1;
    arch_pc[0] = PrimaryStart;
    arch_pc[2] = Ctx2Start;
    @(posedge clk);
    boot_req = 4'b0101;
    boot_pc[0] = PrimaryStart;
    boot_pc[2] = Ctx2Start;
    secondaries_on = 1'b1;
    @(negedge clk);
    ecc_trace_cycle = 0;
    wait (ecc_trace_cycle == TraceLen);
    secondaries_on = 1'b0;
    running = '{default: 0};
    ctx_fetch_en = '0;
    greedy = 0;
    repeat (10) @(negedge clk);
  endtask

  // first cycle at which ctx heads pc
  function automatic int first_head(bit [32:0] trace[C][TraceLen], int ctx, bit [31:0] pc);
    for (int t = 0; t < TraceLen; t++) if (trace[ctx][t] == {1'b1, pc}) return t;
    return -1;
  endfunction

  bit [32:0] ref_trace[C][TraceLen];

  // the head stream of ctx equals the reference up to cycle from and two cycles later after it
  task automatic expect_shift(int ctx, int from, int upto, string what);
    for (int t = 0; t < upto; t++) begin
      automatic bit [32:0] want = (t < from) ? ref_trace[ctx][t] : (t < from + 2) ? 33'd0 :
          ref_trace[ctx][t-2];
      if (ecc_trace[ctx][t][32] != want[32] || (want[32] && ecc_trace[ctx][t] != want))
        $fatal(1, "%s: ctx %0d head at cycle %0d is %h, expected %h", what, ctx, t,
               ecc_trace[ctx][t], want);
    end
  endtask

  task automatic fetch_error_tests();
    bit [31:0] p_pkt = PrimaryStart + 16 * 9;
    bit [31:0] s_pkt = Ctx2Start + 16 * 3;
    int from;

    // reference without errors
    timing_run();
    ref_trace = ecc_trace;
    if (first_head(ref_trace, 0, p_pkt) < 0 || first_head(ref_trace, 2, s_pkt) < 0)
      $fatal(1, "timing run does not reach the packets with errors");

    // port s corrects, port p is not disturbed
    clear_report();
    plant(s_pkt + 8, 12);
    timing_run();
    from = first_head(ref_trace, 2, s_pkt);
    expect_shift(2, from, from + 20, "corrected fetch on port s");
    expect_shift(0, TraceLen, TraceLen, "port p during a correction of port s");
    if (corr_total < 1 || last_corr_addr != (s_pkt[`DKD_ITCM_AW-1:3] + 1'b1))
      $fatal(1, "port s correction reported %0d times at %h", corr_total, last_corr_addr);
    expect_pair(s_pkt + 8, model_words(image_pair(s_pkt + 8)), "scrub after port s");
    $display("port s: corrected packet %08h two cycles late, port p unchanged, %0d reported",
             s_pkt, corr_total);

    // port p corrects, a check bit this time
    clear_report();
    plant(p_pkt, 70);
    timing_run();
    from = first_head(ref_trace, 0, p_pkt);
    expect_shift(0, from, TraceLen / 2, "corrected fetch on port p");
    if (corr_total < 1 || last_corr_addr != p_pkt[`DKD_ITCM_AW-1:3])
      $fatal(1, "port p correction reported %0d times at %h", corr_total, last_corr_addr);
    expect_pair(p_pkt, model_words(image_pair(p_pkt)), "scrub after port p");

    // a data bit of slot 0 that the tag check sees
    clear_report();
    plant(p_pkt, 25);
    timing_run();
    expect_shift(0, from, TraceLen / 2, "corrected slot 0 on port p");
    $display("port p: corrected packet %08h two cycles late", p_pkt);

    // uncorrectable pair: fault packet, reported, left as it is
    clear_report();
    bad_fetch_faults = 0;
    plant(s_pkt, 3, 40);
    bad_packets[s_pkt] = 1;
    timing_run();
    if (bad_fetch_faults == 0) $fatal(1, "uncorrectable fetch did not fault");
    if (uncorr_total == 0 || last_uncorr_addr != s_pkt[`DKD_ITCM_AW-1:3])
      $fatal(1, "uncorrectable fetch not reported");
    expect_shift(0, TraceLen, TraceLen, "port p during a fault of port s");
    bad_packets.delete();
    pair_set(s_pkt, model_words(image_pair(s_pkt)));
    $display("uncorrectable fetch: %0d fault packets, %0d reports", bad_fetch_faults, uncorr_total);

    // checking off: data as read, nothing reported, no delay
    clear_report();
    itcm_ecc_en = 1'b0;
    plant(p_pkt, 71);
    timing_run();
    expect_shift(0, TraceLen, TraceLen, "port p with checking off");
    if (corr_total != 0 || uncorr_total != 0) $fatal(1, "report while checking is off");
    expect_pair(p_pkt, model_words(image_pair(p_pkt)) ^ (78'd1 << word_bit(71)),
                "no scrub while checking is off");
    itcm_ecc_en = 1'b1;
    pair_set(p_pkt, model_words(image_pair(p_pkt)));
  endtask

  localparam bit [31:0] DmaBase = 32'h0000_C000;

  task automatic dma_error_tests();
    dma_req_t reqs[$];
    bit [63:0] written[$];
    bit [77:0] stored;
    bit [63:0] data;
    bit [63:0] want;
    bit [31:0] addr;

    // full pairs, one grant per cycle with the banks free
    for (int n = 0; n < 16; n++) reqs.push_back(req(1, DmaBase + 32'(8 * n), {$urandom, $urandom}, 8'hFF));
    dma_stream(reqs);
    for (int n = 1; n < 16; n++)
      if (grant_cycles[n] != grant_cycles[n-1] + 1) $fatal(1, "full pair writes not one per cycle");
    foreach (reqs[n]) begin
      written.push_back(reqs[n].wdata);
      expect_pair(reqs[n].addr, model_words(reqs[n].wdata), "full pair write");
      if (answers[n].err) $fatal(1, "full pair write answered with an error");
    end
    // and read back in one stream
    reqs.delete();
    for (int n = 0; n < 16; n++) reqs.push_back(req(0, DmaBase + 32'(8 * n)));
    dma_stream(reqs);
    for (int n = 1; n < 16; n++)
      if (grant_cycles[n] != grant_cycles[n-1] + 1) $fatal(1, "pair reads not one per cycle");
    for (int n = 0; n < 16; n++)
      if (answers[n].rdata != written[n] || answers[n].err) $fatal(1, "pair read %0d wrong", n);
    if (answers[0].at - grant_cycles[0] < 3) $fatal(1, "read answered too early");
    $display("dma: 16 full pairs written and read at one per cycle, first answer %0d cycles after its grant",
             answers[0].at - grant_cycles[0]);

    // narrow writes into one pair back to back, each byte once (review case E3)
    addr = DmaBase + 32'h100;
    data = {$urandom, $urandom};
    reqs.delete();
    reqs.push_back(req(1, addr, {Nop, Nop}, 8'hFF));
    for (int b = 0; b < 8; b++) reqs.push_back(req(1, addr, data, 8'(1 << b)));
    reqs.push_back(req(0, addr));
    dma_stream(reqs);
    if (answers[9].rdata != data) $fatal(1, "byte writes to one pair gave %h, expected %h", answers[9].rdata, data);
    expect_pair(addr, model_words(data), "byte writes to one pair");
    // halfwords that turn a nop slot into an operation and back
    reqs.delete();
    reqs.push_back(req(1, addr, {Nop, Nop}, 8'hFF));
    reqs.push_back(req(1, addr, {32'h0000_0000, 32'h0000_0093}, 8'h03));
    reqs.push_back(req(1, addr, {32'h0000_0000, 32'h0000_0013}, 8'h01));
    reqs.push_back(req(1, addr, {32'h0012_3456, 32'h0000_0000}, 8'h70));
    dma_stream(reqs);
    expect_pair(addr, model_words({32'h0012_3456, Nop}), "valid bits of narrow writes");
    $display("dma: back-to-back narrow writes into one pair kept every byte");

    // read of a correctable pair: corrected, reported, scrubbed
    addr = DmaBase + 32'h200;
    data = {$urandom, $urandom};
    reqs.delete();
    reqs.push_back(req(1, addr, data, 8'hFF));
    dma_stream(reqs);
    clear_report();
    plant(addr, 50);
    reqs.delete();
    reqs.push_back(req(0, addr));
    dma_stream(reqs);
    if (answers[0].rdata != data || answers[0].err) $fatal(1, "corrected dma read wrong");
    if (corr_total != 1 || last_corr_addr != addr[`DKD_ITCM_AW-1:3]) $fatal(1, "dma read correction not reported");
    expect_pair(addr, model_words(data), "scrub after a dma read");

    // read of an uncorrectable pair
    clear_report();
    plant(addr, 0, 65);
    reqs.delete();
    reqs.push_back(req(0, addr));
    dma_stream(reqs);
    if (!answers[0].err || uncorr_total != 1) $fatal(1, "uncorrectable dma read not flagged");

    // narrow write into it: pair left as it is, write error
    stored = pair_get(addr);
    reqs.delete();
    reqs.push_back(req(1, addr, 64'hFF, 8'h01));
    dma_stream(reqs);
    if (!answers[0].err) $fatal(1, "narrow write into an uncorrectable pair answered without error");
    expect_pair(addr, stored, "narrow write into an uncorrectable pair");

    // narrow write into a correctable pair merges the corrected data
    reqs.delete();
    reqs.push_back(req(1, addr, data, 8'hFF));
    dma_stream(reqs);
    plant(addr, 33);
    clear_report();
    reqs.delete();
    reqs.push_back(req(1, addr, 64'hAB00, 8'h02));
    dma_stream(reqs);
    data[15:8] = 8'hAB;
    if (answers[0].err || corr_total != 1) $fatal(1, "narrow write into a correctable pair");
    expect_pair(addr, model_words(data), "narrow write into a correctable pair");
    $display("dma: corrected and uncorrectable reads and narrow writes as specified");

    // a full write right behind the read that found the error cancels the scrub
    plant(addr, 7);
    reqs.delete();
    reqs.push_back(req(0, addr));
    reqs.push_back(req(1, addr, ~data, 8'hFF));
    dma_stream(reqs);
    repeat (10) @(negedge clk);
    if (answers[0].rdata != data) $fatal(1, "read before the cancelling write wrong");
    expect_pair(addr, model_words(~data), "scrub cancelled by a dma write");
    $display("dma: scrub cancelled by a full write");

    // injection: single into a full write, double into a narrow write
    clear_report();
    itcm_inject_double = 1'b0;
    itcm_inject_arm = 1'b1;
    reqs.delete();
    reqs.push_back(req(1, addr, data, 8'hFF));
    reqs.push_back(req(1, addr + 8, data, 8'hFF));
    dma_stream(reqs);
    if (inject_pulses != 1 || itcm_inject_arm) $fatal(1, "injection pulses %0d", inject_pulses);
    expect_pair(addr, model_words(data) ^ 78'd1, "single injection");
    expect_pair(addr + 8, model_words(data), "write after the injection");
    itcm_inject_double = 1'b1;
    itcm_inject_arm = 1'b1;
    reqs.delete();
    reqs.push_back(req(1, addr + 8, 64'h5A00_0000, 8'h08));
    reqs.push_back(req(0, addr));
    reqs.push_back(req(0, addr + 8));
    dma_stream(reqs);
    want = data;
    want[31:24] = 8'h5A;
    if (answers[1].rdata != data || answers[1].err) $fatal(1, "read of the single injection");
    if (!answers[2].err) $fatal(1, "double injection not detected");
    expect_pair(addr + 8, model_words(want) ^ 78'd3, "double injection");
    if (inject_pulses != 2 || corr_total != 1 || uncorr_total != 1) $fatal(1, "injection report");
    itcm_inject_double = 1'b0;
    $display("dma: single and double injection");

    // narrow writes into pairs never written (review case E1) follow the decode of what they find
    begin
      automatic int kinds[3] = '{0, 0, 0};
      for (int n = 0; n < 24; n++) begin
        automatic bit [77:0] junk = {14'($urandom), $urandom, $urandom};
        automatic bit [65:0] found;
        automatic int kind;
        junk[38:37] = 2'b00;
        junk[77:76] = 2'b00;
        if (n < 3) junk = model_words({$urandom, $urandom}) ^ (n == 0 ? 78'd0 : n == 1 ? 78'd4 : 78'd6);
        if (n == 3) begin
          // a stored valid bit that disagrees with its operation is kept by a write of the other lane
          automatic bit [65:0] code = {1'b0, $urandom | 32'h1, 1'b1, $urandom};
          automatic bit [7:0] check = model_check(code);
          junk = {2'b00, check[7:4], code[65:33], 2'b00, check[3:0], code[32:0]};
        end
        addr = DmaBase + 32'h400 + 32'(8 * n);
        pair_set(addr, junk);
        kind = model_decode(junk, found);
        kinds[kind]++;
        reqs.delete();
        reqs.push_back(req(1, addr, 64'hC3, 8'h01));
        dma_stream(reqs);
        if (answers[0].err != (kind == 2)) $fatal(1, "narrow write into a pair never written: error %0d, decode %0d", answers[0].err, kind);
        if (kind == 2) expect_pair(addr, junk, "uncorrectable pair never written");
        else expect_pair(addr, model_merge(found, 64'hC3, 8'h01), "pair never written");
      end
      $display("dma: narrow writes into pairs never written: %0d clean, %0d corrected, %0d uncorrectable",
               kinds[0], kinds[1], kinds[2]);
    end

    // checking off: raw data, no error, no report, no scrub, narrow writes merge the raw pair
    reqs.delete();
    reqs.push_back(req(1, addr, data, 8'hFF));
    dma_stream(reqs);
    itcm_ecc_en = 1'b0;
    clear_report();
    plant(addr, 9);
    reqs.delete();
    reqs.push_back(req(0, addr));
    dma_stream(reqs);
    repeat (5) @(negedge clk);
    if (answers[0].rdata != (data ^ 64'h200) || answers[0].err) $fatal(1, "read with checking off");
    expect_pair(addr, model_words(data) ^ 78'h200, "no scrub with checking off");
    plant(addr, 60);
    reqs.delete();
    reqs.push_back(req(1, addr, 64'h77, 8'h01));
    dma_stream(reqs);
    want = data ^ 64'h200 ^ (64'd1 << 59);
    want[7:0] = 8'h77;
    if (answers[0].err) $fatal(1, "narrow write with checking off answered with an error");
    expect_pair(addr, model_words(want), "narrow write with checking off");
    if (corr_total != 0 || uncorr_total != 0) $fatal(1, "report with checking off");
    itcm_ecc_en = 1'b1;
    $display("dma: checking off gives raw data and writes fresh check bits");
  endtask

  // walk over both banks, dma waiting, then a reset in the middle of a walk
  task automatic walk_tests();
    dma_req_t reqs[$];
    int start;
    int busy_cycles;
    int fetch_cycles;
    bit [31:0] addr;
    bit [63:0] data;
    bit [77:0] nop_words = model_words({Nop, Nop});
    bit [77:0] kept;

    @(negedge clk);
    itcm_walk_start = 1'b1;
    @(negedge clk);
    itcm_walk_start = 1'b0;
    start = cycle;
    reqs.push_back(req(1, DmaBase, {$urandom, $urandom}, 8'hFF));
    reqs.push_back(req(0, DmaBase));
    fork
      dma_stream(reqs);
      begin
        while (itcm_walk_busy) @(negedge clk);
        busy_cycles = cycle - start;
      end
    join
    if (busy_cycles < 2047 || busy_cycles > 2049) $fatal(1, "walk took %0d cycles", busy_cycles);
    if (answers[0].at < start + 2048) $fatal(1, "dma served during the walk");
    for (int r = 0; r < 2048; r++) begin
      for (int b = 0; b < 2; b++) begin
        for (int j = 0; j < 2; j++) begin
          automatic bit [31:0] a = {16'd0, 11'(r), 1'(b), 1'(j), 3'd0};
          if (a == DmaBase) expect_pair(a, model_words(reqs[0].wdata), "dma write after the walk");
          else if (pair_get(a) != nop_words) $fatal(1, "walk left pair %08h at %h", a, pair_get(a));
        end
      end
    end
    $display("walk: %0d cycles, every pair a nop pair with clear valid bits, dma served after it",
             busy_cycles);

    // a walk while the primary fetches waits in each cycle that a fetch port reads
    start_run(1, 0, 0);
    unchecked = 1;
    repeat (5) @(negedge clk);
    itcm_walk_start = 1'b1;
    @(negedge clk);
    itcm_walk_start = 1'b0;
    start = cycle;
    fetch_cycles = 0;
    while (itcm_walk_busy) begin
      @(posedge clk);
      if (u_fetch.u_itcm.p_req || u_fetch.u_itcm.s_gnt) fetch_cycles++;
      @(negedge clk);
    end
    busy_cycles = cycle - start;
    running[0] = 0;
    ctx_fetch_en = '0;
    unchecked = 0;
    repeat (10) @(negedge clk);
    if (fetch_cycles < 100 || busy_cycles < 2047 + fetch_cycles || busy_cycles > 2049 + fetch_cycles)
      $fatal(1, "walk with fetch took %0d cycles, %0d of them fetch", busy_cycles, fetch_cycles);
    $display("walk: %0d cycles beside %0d primary fetch cycles", busy_cycles, fetch_cycles);

    // a walk that starts between the read and the write of a narrow write sends it back to its read
    rmw_restarts = 0;
    for (int delay = 0; delay <= 2; delay++) begin
      addr = DmaBase + 32'(8 * delay);
      data = {$urandom, $urandom};
      reqs.delete();
      reqs.push_back(req(1, addr, data, 8'h5A));
      fork
        dma_stream(reqs);
        begin
          while (!itcm_dma_gnt) @(posedge clk);
          repeat (delay) @(posedge clk);
          @(negedge clk);
          itcm_walk_start = 1'b1;
          @(negedge clk);
          itcm_walk_start = 1'b0;
        end
      join
      while (itcm_walk_busy) @(negedge clk);
      repeat (10) @(negedge clk);
      if (answers[0].err) $fatal(1, "narrow write across a walk answered with an error");
      expect_pair(addr, model_words(merge_pair({Nop, Nop}, data, 8'h5A)),
                  $sformatf("narrow write with a walk %0d cycles after its grant", delay));
    end
    if (rmw_restarts == 0) $fatal(1, "no narrow write started again after a walk");
    $display("walk: narrow writes met by a walk start again from their read (%0d restarts)",
             rmw_restarts);

    // reset in the middle of a walk ends it, with an access in the first cycle after reset
    pair_set(32'h0000_FFF8, model_words(64'h1234_5678_9ABC_DEF0));
    kept = pair_get(32'h0000_FFF8);
    pair_set(32'h0000_0400, model_words(64'h1234_5678_9ABC_DEF0));
    @(negedge clk);
    itcm_walk_start = 1'b1;
    @(negedge clk);
    itcm_walk_start = 1'b0;
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (itcm_walk_busy) $fatal(1, "walk still busy after reset");
    reqs.delete();
    reqs.push_back(req(0, 32'h0000_FFF8));
    dma_stream(reqs);
    if (answers[0].rdata != 64'h1234_5678_9ABC_DEF0 || answers[0].err)
      $fatal(1, "pair beyond the walk's reset changed");
    expect_pair(32'h0000_FFF8, kept, "row after the reset of a walk");
    expect_pair(32'h0000_0400, nop_words, "row before the reset of a walk");
    $display("walk: reset at %0d cycles ends it, rows beyond kept", 300);
  endtask

  // single errors planted now and then into clean code pairs while a run goes on
  bit planting;
  int planted;

  task automatic plant_traffic(bit with_primary);
    bit [31:0] keys[$];
    foreach (prog_kind[a]) if (with_primary || a >= Ctx1Start) keys.push_back(a);
    while (planting) begin
      automatic bit [31:0] pair = keys[$urandom_range(0, keys.size() - 1)] + 32'(8 * $urandom_range(0, 1));
      repeat ($urandom_range(5, 30)) @(negedge clk);
      if (planting && pair_get(pair) == model_words(image_pair(pair))) begin
        plant(pair, $urandom_range(0, 73));
        planted++;
      end
    end
  endtask

  task automatic restore_image();
    foreach (image[a]) if (a[2] == 1'b0) pair_set(a, model_words(image_pair(a)));
  endtask

  task automatic start_run(int index, bit with_others, bit measure);
    // reset, then boot the primary and maybe the others
    rst_n = 1'b0;
    ctx_fetch_en = '0;
    primary_valid = 1'b0;
    secondaries_on = 1'b0;
    for (int ctx = 0; ctx < C; ctx++) begin
      running[ctx] = 0;
      call_stack[ctx].delete();
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_index = index;
    run_cycle = 0;
    @(negedge clk);
    primary_ctx = 2'd0;
    primary_valid = 1'b1;
    ctx_fetch_en[0] = 1'b1;
    running[0] = 1;
    arch_pc[0] = PrimaryStart;
    measuring = measure;
    @(posedge clk);
    boot_req[0] = 1'b1;
    boot_pc[0]  = PrimaryStart;
    if (with_others) begin
      for (int ctx = 1; ctx < C; ctx++) begin
        running[ctx] = 1;
        ctx_fetch_en[ctx] = 1'b1;
        arch_pc[ctx] = start_of(ctx);
        boot_req[ctx] = 1'b1;
        boot_pc[ctx] = start_of(ctx);
      end
      secondaries_on = 1'b1;
    end
    @(negedge clk);
  endtask

  initial begin
    int seed;
    bit [31:0] unused;
    int first_valid;
    int streak;
    int best_streak;

    seed = 32'hF37C_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    mg_head_pop = '0;
    fe_redirect_valid = '0;
    fe_redirect_pc = '0;
    ctx_fetch_en = '0;
    primary_ctx = 2'd0;
    primary_valid = 1'b0;
    bp_upd_valid = 1'b0;
    bp_upd_ctx = '0;
    bp_upd_pc = '0;
    bp_upd_taken = 1'b0;
    bp_upd_target = '0;
    bp_upd_is_call = 1'b0;
    bp_upd_is_ret = 1'b0;
    bp_upd_is_cond = 1'b0;
    bp_upd_mispredict = 1'b0;
    bp_upd_info = '0;
    bp_addr = '0;
    bp_mask = '0;
    bp_heads = 0;
    bp_hits = 0;
    bp_writes = 0;
    itcm_dma_req = 1'b0;
    itcm_dma_we = 1'b0;
    itcm_dma_addr = '0;
    itcm_dma_wdata = '0;
    itcm_dma_wstrb = '0;
    itcm_ecc_en = 1'b1;
    itcm_inject_arm = 1'b0;
    itcm_inject_double = 1'b0;
    itcm_walk_start = 1'b0;
    greedy = 0;
    unchecked = 0;
    planting = 0;
    planted = 0;
    bad_fetch_faults = 0;
    ecc_trace_cycle = TraceLen;
    corr_total = 0;
    uncorr_total = 0;
    inject_pulses = 0;
    measuring = 0;
    switching = 0;
    switches = 0;
    boot_req = '0;
    secondaries_on = 0;
    dma_on = 0;
    dma_busy = 0;
    dma_count = 0;
    faults = 0;

    build_columns();
    build_programs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load_image();

    // empty one position through two partial writes
    image[EmptiedPacket+4] = Nop;
    dma_access(1, EmptiedPacket + 4, Nop, 4'b0011, unused);
    dma_access(1, EmptiedPacket + 4, Nop, 4'b1100, unused);
    dma_access(0, EmptiedPacket + 4, 0, 0, unused);
    if (unused != Nop) $fatal(1, "partial writes gave %08h", unused);

    // run 0: the primary alone
    start_run(0, 0, 1);
    repeat (RunCycles + 2) @(negedge clk);
    measuring   = 0;

    // straight code arrives one packet per cycle
    first_valid = -1;
    for (int t = 0; t < RunCycles; t++) begin
      if (trace[0][t][32] && first_valid < 0) first_valid = t;
    end
    if (first_valid < 0 || first_valid > 6)
      $fatal(1, "first primary packet late at %0d", first_valid);
    for (int n = 0; n < PrimarySeq + 1; n++) begin
      if (!trace[0][first_valid+n][32] || trace[0][first_valid+n][31:0] != PrimaryStart + 32'(16 * n)) begin
        $fatal(1, "straight code bubble at packet %0d", n);
      end
    end

    // the loop reaches one packet per cycle
    streak = 0;
    best_streak = 0;
    for (int t = RunCycles / 2; t < RunCycles; t++) begin
      if (trace[0][t][32] && trace[0][t-1][32] && trace[0][t][31:0] != trace[0][t-1][31:0]) begin
        streak++;
      end else begin
        streak = 0;
      end
      if (streak > best_streak) best_streak = streak;
    end
    if (best_streak < RunCycles / 2 - 1)
      $fatal(1, "loop not at one packet per cycle (run of %0d)", best_streak);
    $display("primary alone: first packet at cycle %0d, %0d pops, %0d mispredicts", first_valid,
             pops[0], mispredicts[0]);

    // run 1: the same primary with three secondaries and dma traffic
    pops = '{default: 0};
    mispredicts = '{default: 0};
    start_run(1, 1, 1);
    dma_on = 1;
    fork
      dma_traffic();
    join_none
    repeat (RunCycles + 2) @(negedge clk);
    dma_on = 0;
    wait (!dma_busy);
    measuring = 0;
    repeat (20) @(negedge clk);

    for (int t = 0; t < RunCycles; t++) begin
      if (trace[0][t][32] != trace[1][t][32] || (trace[0][t][32] && trace[0][t] != trace[1][t])) begin
        $fatal(1, "primary head differs at cycle %0d: alone %h, shared %h", t, trace[0][t],
               trace[1][t]);
      end
    end
    for (int ctx = 1; ctx < C; ctx++) begin
      if (pops[ctx] < 50) $fatal(1, "ctx %0d made little progress (%0d pops)", ctx, pops[ctx]);
    end
    if (faults == 0) $fatal(1, "no fetch fault seen");
    if (dma_count < 100) $fatal(1, "dma starved (%0d accesses)", dma_count);
    if (rmw_write_waits == 0) $fatal(1, "no partial dma write waited for a fetch port");

    // restarts cost a few mispredicts, a working btb and return stack keep the rest low
    if (mispredicts[1] * 8 > pops[1] || mispredicts[3] * 8 > pops[3])
      $fatal(1, "secondary predictions poor");
    $display("dma accesses in the shared run: %0d, partial write cycles behind a fetch: %0d", dma_count,
             rmw_write_waits);
    $display("shared run: pops %0d %0d %0d %0d, mispredicts %0d %0d %0d %0d, faults %0d", pops[0],
             pops[1], pops[2], pops[3], mispredicts[0], mispredicts[1], mispredicts[2],
             mispredicts[3], faults);

    // run 2: the primary role moves between the four contexts
    pops = '{default: 0};
    mispredicts = '{default: 0};
    start_run(1, 1, 0);
    switching = 1;
    dma_on = 1;
    fork
      dma_traffic();
    join_none
    repeat (RunCycles) @(negedge clk);
    dma_on = 0;
    wait (!dma_busy);
    switching = 0;
    repeat (20) @(negedge clk);
    for (int ctx = 0; ctx < C; ctx++) begin
      if (pops[ctx] < 50)
        $fatal(1, "ctx %0d made little progress after switches (%0d pops)", ctx, pops[ctx]);
    end
    if (switches < 20) $fatal(1, "too few primary switches (%0d)", switches);
    $display("switching run: %0d switches, pops %0d %0d %0d %0d", switches, pops[0], pops[1],
             pops[2], pops[3]);
    if (bp_hits < 100) $fatal(1, "breakpoint flag set on only %0d of %0d heads", bp_hits, bp_heads);
    $display("breakpoints: %0d writes, flag set on %0d of %0d heads checked", bp_writes, bp_hits, bp_heads);

    // run 3: run 1 again with single errors in the secondaries' code, the primary unchanged
    pops = '{default: 0};
    start_run(1, 1, 1);
    clear_report();
    planted = 0;
    planting = 1;
    dma_on = 1;
    fork
      dma_traffic();
      plant_traffic(0);
    join_none
    repeat (RunCycles + 2) @(negedge clk);
    planting = 0;
    dma_on = 0;
    wait (!dma_busy);
    measuring = 0;
    repeat (40) @(negedge clk);
    for (int t = 0; t < RunCycles; t++) begin
      if (trace[0][t][32] != trace[1][t][32] || (trace[0][t][32] && trace[0][t] != trace[1][t])) begin
        $fatal(1, "primary head with secondary errors differs at cycle %0d: alone %h, shared %h", t,
               trace[0][t], trace[1][t]);
      end
    end
    for (int ctx = 1; ctx < C; ctx++)
      if (pops[ctx] < 50) $fatal(1, "ctx %0d made little progress with errors (%0d pops)", ctx, pops[ctx]);
    if (corr_total < 10 || uncorr_total != 0)
      $fatal(1, "%0d planted errors gave %0d corrections, %0d uncorrectable", planted, corr_total,
             uncorr_total);
    $display("errors in the secondaries' code: %0d planted, %0d corrected, primary unchanged", planted,
             corr_total);
    restore_image();

    // run 4: switching primary with single errors in every context's code
    pops = '{default: 0};
    start_run(1, 1, 0);
    clear_report();
    planted = 0;
    planting = 1;
    switching = 1;
    p_returns = 0;
    s_returns = 0;
    p_refetches = 0;
    dma_on = 1;
    fork
      dma_traffic();
      plant_traffic(1);
    join_none
    repeat (RunCycles) @(negedge clk);
    planting = 0;
    dma_on = 0;
    wait (!dma_busy);
    switching = 0;
    repeat (40) @(negedge clk);
    for (int ctx = 0; ctx < C; ctx++)
      if (pops[ctx] < 50) $fatal(1, "ctx %0d made little progress with errors and switches", ctx);
    if (corr_total < 10 || uncorr_total != 0) $fatal(1, "switching run with errors: %0d corrected", corr_total);
    $display("errors with switches: %0d planted, %0d corrected, %0d packets corrected on port p, %0d on port s, %0d fetched again after a primary move",
             planted, corr_total, p_returns, s_returns, p_refetches);
    restore_image();

    // error checking, directed
    fetch_error_tests();
    dma_error_tests();
    walk_tests();
    $display("TEST PASSED");
    $finish;
  end

endmodule
