`include "dkd_defs.vh"

module dkd_fetch (
    input wire clk,
    input wire rst_n,

    // head packets to the merge
    output wire [                      `DKD_NCTX-1:0] fe_head_valid,
    output wire [                   `DKD_NCTX*32-1:0] fe_head_pc,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop,
    output wire [                   `DKD_NCTX*32-1:0] fe_head_rmask,
    output wire [                      `DKD_NCTX-1:0] fe_head_pred_taken,
    output wire [                   `DKD_NCTX*32-1:0] fe_head_pred_pc,
    output wire [          `DKD_NCTX*`DKD_PRED_W-1:0] fe_head_pred_info,
    output wire [                      `DKD_NCTX-1:0] fe_head_bp,
    input  wire [                      `DKD_NCTX-1:0] mg_head_pop,

    // breakpoints
    input wire [       `DKD_DBG_NBP*28-1:0] bp_addr,
    input wire [`DKD_DBG_NBP*`DKD_NCTX-1:0] bp_mask,

    // control
    input wire [   `DKD_NCTX-1:0] fe_redirect_valid,
    input wire [`DKD_NCTX*32-1:0] fe_redirect_pc,
    input wire [   `DKD_NCTX-1:0] ctx_fetch_en,
    input wire [  `DKD_CTX_W-1:0] primary_ctx,
    input wire                    primary_valid,

    // resolved branches
    input wire                   bp_upd_valid,
    input wire [ `DKD_CTX_W-1:0] bp_upd_ctx,
    // packet pcs are aligned, and a misaligned target traps before it is fetched
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           31:0] bp_upd_pc,
    input wire [           31:0] bp_upd_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   bp_upd_taken,
    input wire                   bp_upd_is_call,
    input wire                   bp_upd_is_ret,
    input wire                   bp_upd_is_cond,
    input wire                   bp_upd_mispredict,
    input wire [`DKD_PRED_W-1:0] bp_upd_info,

    // i-tcm dma port, one lane pair per access
    input  wire                    itcm_dma_req,
    output wire                    itcm_dma_gnt,
    input  wire                    itcm_dma_we,
    input  wire [`DKD_ITCM_AW-1:3] itcm_dma_addr,
    input  wire [            63:0] itcm_dma_wdata,
    input  wire [             7:0] itcm_dma_wstrb,
    output wire                    itcm_dma_rvalid,
    output wire [            63:0] itcm_dma_rdata,
    output wire                    itcm_dma_rerr,
    output wire                    itcm_dma_wdone,
    output wire                    itcm_dma_werr,

    // i-tcm error checking control and report
    input  wire                    itcm_ecc_en,
    input  wire                    itcm_inject_arm,
    input  wire                    itcm_inject_double,
    output wire                    itcm_inject_done,
    input  wire                    itcm_walk_start,
    output wire                    itcm_walk_busy,
    output wire [             2:0] itcm_ecc_corr_count,
    output wire                    itcm_ecc_uncorr,
    output wire [`DKD_ITCM_AW-1:3] itcm_ecc_addr,

    // i-cache invalidation and line reads
    input  wire         ic_inval,
    output wire         ic_rd_valid,
    input  wire         ic_rd_ready,
    output wire         ic_rd_slot,
    output wire [ 31:0] ic_rd_addr,
    input  wire         line_beat_valid,
    input  wire [  2:0] line_beat_id,
    input  wire [  1:0] line_beat_index,
    input  wire [127:0] line_beat_data,
    input  wire         line_beat_err,
    input  wire         line_beat_last,

    // mpu execute check of each context's packet in f2
    output wire [`DKD_NCTX*`DKD_MPU_GRAN_W-1:0] mpu_fetch_addr,
    input  wire [                `DKD_NCTX-1:0] mpu_fetch_fault
);

  localparam integer C = `DKD_NCTX;
  localparam integer NBp = `DKD_DBG_NBP;
  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;
  localparam integer PktAw = 28;
  localparam integer HistW = 10;
  localparam integer BtbIdxW = 7;
  localparam integer BtbTagW = 1 + `DKD_ITCM_AW - 4 - BtbIdxW;
  localparam integer PtrW = 3;
  localparam integer BufDepth = 4;
  localparam integer CountW = 3;
  localparam integer InfoHistLsb = 1;
  localparam integer InfoPtrLsb = InfoHistLsb + HistW;
  localparam integer InfoCounterLsb = InfoPtrLsb + PtrW;

  // buffer record: pc, uops, taken, predicted pc, info
  localparam integer RecUopLsb = 32;
  localparam integer RecTaken = RecUopLsb + S * U;
  localparam integer RecPredLsb = RecTaken + 1;
  localparam integer RecInfoLsb = RecPredLsb + 32;
  localparam integer RecW = RecInfoLsb + `DKD_PRED_W;

  `include "dkd_uop_carry.vh"

  function automatic [S*U-1:0] carried_mask;
    input integer unused_arg;
    integer pos;
    begin
      for (pos = 0; pos < S; pos = pos + 1) begin
        carried_mask[pos*U+:U] = uop_carried(pos);
      end
    end
  endfunction

  localparam [S*U-1:0] Carried = carried_mask(0);

  function automatic integer carried_below;
    input integer index;
    integer lower;
    begin
      carried_below = 0;
      for (lower = 0; lower < index; lower = lower + 1) begin
        carried_below = carried_below + Carried[lower];
      end
    end
  endfunction

  // registers x1..x31 that the valid ops of a packet read or write
  function automatic [31:1] packet_rmask;
    input [S*U-1:0] uops;
    integer pos;
    reg [31:0] used;
    // only the valid bit and the register fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    reg [U-1:0] uop;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      used = 32'd0;
      for (pos = 0; pos < S; pos = pos + 1) begin
        uop = uops[pos*U+:U];
        if (uop[`DKD_UOP_V] && uop[`DKD_UOP_RS1_RE]) used = used | (32'd1 << uop[`DKD_UOP_RS1]);
        if (uop[`DKD_UOP_V] && uop[`DKD_UOP_RS2_RE]) used = used | (32'd1 << uop[`DKD_UOP_RS2]);
        if (uop[`DKD_UOP_V] && uop[`DKD_UOP_RD_WE]) used = used | (32'd1 << uop[`DKD_UOP_RD]);
      end
      packet_rmask = used[31:1];
    end
  endfunction

  // A buffer entry leaves out the zero low bits of both addresses and the uop fields that a
  // position never uses, and ends with the register-use mask of its packet without x0.
  localparam integer CarriedW = carried_below(S * U);
  localparam integer BufUopLsb = PktAw;
  localparam integer BufTaken = BufUopLsb + CarriedW;
  localparam integer BufPredLsb = BufTaken + 1;
  localparam integer BufInfoLsb = BufPredLsb + PktAw;
  localparam integer BufMaskLsb = BufInfoLsb + `DKD_PRED_W;
  localparam integer BufW = BufMaskLsb + 31;

  localparam [31:0] ItcmBase = `DKD_ITCM_BASE;
  localparam [31-`DKD_ITCM_AW:0] ItcmTag = ItcmBase[31:`DKD_ITCM_AW];
  localparam [31:0] CacheBase = `DKD_CACHE_BASE;
  localparam [31-`DKD_CACHE_AW:0] CacheTag = CacheBase[31:`DKD_CACHE_AW];
  localparam [31:0] BufDepthWord = BufDepth;
  localparam [CountW-1:0] BufFull = BufDepthWord[CountW-1:0];

  // per-context fetch state
  reg [31:0] pc_reg[0:C-1];
  reg [HistW-1:0] hist_reg[0:C-1];
  reg [C-1:0] fault_stop_reg;
  reg [C-1:0] fresh_reg;
  reg [`DKD_CTX_W-1:0] s_last_reg;

  wire [C-1:0] outside;
  wire [C-1:0] cached;
  wire [C-1:0] ic_wait;
  wire [C-1:0] ic_err;
  wire [C-1:0] bank;
  wire [C-1:0] can_fetch;
  wire [C*CountW-1:0] buf_count;
  wire [C*PktAw-1:0] ras_addr;
  wire [C*PtrW-1:0] ras_ptr;
  wire [C*PktAw-1:0] seq_addr;

  // port outputs
  wire [31:0] p_next_pc;
  wire [HistW-1:0] p_hist_next;
  wire p_ras_push;
  wire p_ras_pop;
  wire [PktAw-1:0] p_ras_push_addr;
  wire p_f2_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // the mpu checks 32-byte granules
  wire [PktAw-1:0] p_f2_addr;
  wire [PktAw-1:0] s_f2_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DKD_CTX_W-1:0] p_f2_ctx;
  wire p_pb_busy;
  wire [`DKD_CTX_W-1:0] p_pb_ctx;
  wire p_pb_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // the buffers drop the bits that are always zero
  wire [RecW-1:0] p_pb_record;
  wire [RecW-1:0] s_pb_record;
  /* verilator lint_on UNUSEDSIGNAL */
  wire p_pb_fix;
  wire [31:0] p_pb_fix_pc;
  wire [HistW-1:0] p_pb_fix_hist;
  wire [PtrW-1:0] p_pb_fix_ptr;

  wire [31:0] s_next_pc;
  wire [HistW-1:0] s_hist_next;
  wire s_ras_push;
  wire s_ras_pop;
  wire [PktAw-1:0] s_ras_push_addr;
  wire s_f2_busy;
  wire [`DKD_CTX_W-1:0] s_f2_ctx;
  wire s_pb_busy;
  wire [`DKD_CTX_W-1:0] s_pb_ctx;
  wire s_pb_push;
  wire s_pb_fix;
  wire [31:0] s_pb_fix_pc;
  wire [HistW-1:0] s_pb_fix_hist;
  wire [PtrW-1:0] s_pb_fix_ptr;

  wire [4*33-1:0] p_rdata;
  wire [4*33-1:0] s_rdata;
  wire [4*33-1:0] p_itcm_rdata;
  wire [4*33-1:0] s_itcm_rdata;
  wire [4*33-1:0] p_itcm_fixed;
  wire [4*33-1:0] s_itcm_fixed;
  wire p_itcm_corr;
  wire p_itcm_uncorr;
  wire s_itcm_corr;
  wire s_itcm_uncorr;
  wire p_hold;
  wire s_hold;
  wire [4*33-1:0] ic_rdata;
  wire ic_hit;
  wire ic_fill_write;
  wire p_pb_miss;
  wire s_pb_miss;
  // port s never asks for a bank that port p holds, the checker watches the grant
  /* verilator lint_off UNUSEDSIGNAL */
  wire s_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] s_yield;

  // kills
  wire [C-1:0] fix;
  wire [C-1:0] kill_young = fe_redirect_valid | fix;

  // resolved branch fields
  wire [HistW-1:0] upd_hist = bp_upd_info[InfoHistLsb+:HistW];
  wire [PtrW-1:0] upd_ptr = bp_upd_info[InfoPtrLsb+:PtrW];
  wire upd_half = bp_upd_info[0];
  wire [1:0] upd_counter = bp_upd_info[InfoCounterLsb+:2];
  wire [HistW-1:0] repair_hist = bp_upd_is_cond ? {upd_hist[HistW-2:0], bp_upd_taken} : upd_hist;
  wire [PktAw-1:0] upd_addr = bp_upd_pc[31:4];
  wire [PktAw-1:0] upd_link = upd_addr + 1'b1;

  // per-context status and credit
  genvar ctx;
  generate
    for (ctx = 0; ctx < C; ctx = ctx + 1) begin : g_status
      wire [2:0] inflight = {2'd0, p_f2_busy & (p_f2_ctx == ctx)} + {2'd0, s_f2_busy & (s_f2_ctx == ctx)} +
          {2'd0, p_pb_busy & (p_pb_ctx == ctx)} + {2'd0, s_pb_busy & (s_pb_ctx == ctx)};
      wire [CountW:0] used = {1'b0, buf_count[ctx*CountW+:CountW]} + {1'b0, inflight};

      wire in_itcm = (pc_reg[ctx][31:`DKD_ITCM_AW] == ItcmTag);
      wire in_cache = (pc_reg[ctx][31:`DKD_CACHE_AW] == CacheTag);

      assign outside[ctx] = ~in_itcm & (~in_cache | ic_err[ctx]);
      assign cached[ctx] = in_cache & ~ic_err[ctx];
      assign bank[ctx] = pc_reg[ctx][4];
      assign seq_addr[ctx*PktAw+:PktAw] = pc_reg[ctx][31:4] + 1'b1;
      assign can_fetch[ctx] = ctx_fetch_en[ctx] & ~fault_stop_reg[ctx] & ~ic_wait[ctx] & (used < {1'b0, BufFull});
      assign fix[ctx] = (p_pb_fix & (p_pb_ctx == ctx)) | (s_pb_fix & (s_pb_ctx == ctx));
    end
  endgenerate

  // port p serves the primary alone. a fill that writes the i-cache holds off both ports' lookups
  wire [`DKD_CTX_W-1:0] p_ctx = primary_ctx;
  wire p_fire = primary_valid & can_fetch[p_ctx] & ~(cached[p_ctx] & ic_fill_write) & ~p_hold;
  wire p_itcm = p_fire & ~outside[p_ctx] & ~cached[p_ctx];
  wire p_cache = p_fire & cached[p_ctx];

  // port s, round robin over the others, a freshly redirected context first.
  // the first fetch after a redirect does not yield its bank to a waiting dma,
  // so an interrupt handler on a secondary is not held up by dma traffic.
  // The choice is made for every possible primary and for none, and the primary then
  // selects one of them, because primary_ctx arrives late and the choice feeds the
  // predictor lookup of port s.
  localparam integer NChoice = C + 1;
  localparam integer CtxW = `DKD_CTX_W;

  wire [NChoice-1:0] choice_fire;
  wire [NChoice*CtxW-1:0] choice_ctx;

  genvar choice;
  generate
    for (choice = 0; choice < NChoice; choice = choice + 1) begin : g_choice
      wire guess_itcm;
      wire guess_taken;
      wire guess_bank;
      reg [C-1:0] cand_ok;
      reg [C-1:0] pick;
      reg found;
      reg [CtxW-1:0] pick_ctx;
      reg [CtxW-1:0] index;
      integer cand;
      integer offset;

      if (choice < C) begin : g_primary
        wire guess_fire = can_fetch[choice] & ~(cached[choice] & ic_fill_write);

        assign guess_itcm  = guess_fire & ~outside[choice] & ~cached[choice];
        assign guess_taken = (guess_fire & cached[choice]) | ic_fill_write;
        assign guess_bank  = bank[choice];
      end else begin : g_none
        assign guess_itcm  = 1'b0;
        assign guess_taken = ic_fill_write;
        assign guess_bank  = 1'b0;
      end

      always @(*) begin
        for (cand = 0; cand < C; cand = cand + 1) begin
          cand_ok[cand] = can_fetch[cand] & (cand != choice) &
              (outside[cand] | (cached[cand] & ~guess_taken) |
               (~cached[cand] & (~guess_itcm | (bank[cand] != guess_bank)) &
                (~s_yield[bank[cand]] | fresh_reg[cand])));
        end
        pick = (|(cand_ok & fresh_reg)) ? (cand_ok & fresh_reg) : cand_ok;
        found = 1'b0;
        pick_ctx = s_last_reg;
        for (offset = 1; offset <= C; offset = offset + 1) begin
          index = s_last_reg + offset[CtxW-1:0];
          if (!found && pick[index]) begin
            found = 1'b1;
            pick_ctx = index;
          end
        end
      end

      assign choice_fire[choice] = found;
      assign choice_ctx[choice*CtxW+:CtxW] = pick_ctx;
    end
  endgenerate

  wire [C-1:0] primary_fire = choice_fire[C-1:0];
  wire s_fire = (primary_valid ? primary_fire[p_ctx] : choice_fire[C]) & ~s_hold;
  wire [CtxW-1:0] s_ctx = primary_valid ? choice_ctx[p_ctx*CtxW+:CtxW] : choice_ctx[C*CtxW+:CtxW];

  wire s_itcm = s_fire & ~outside[s_ctx] & ~cached[s_ctx];
  wire s_cache = s_fire & cached[s_ctx];

  // f2 data source of each port
  reg p_f2_cache_reg;
  reg s_f2_cache_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_f2_cache_reg <= 1'b0;
      s_f2_cache_reg <= 1'b0;
    end else begin
      p_f2_cache_reg <= p_cache;
      s_f2_cache_reg <= s_cache;
    end
  end

  assign p_rdata = p_f2_cache_reg ? ic_rdata : p_itcm_rdata;
  assign s_rdata = s_f2_cache_reg ? ic_rdata : s_itcm_rdata;

  // per-context fetch state update
  generate
    for (ctx = 0; ctx < C; ctx = ctx + 1) begin : g_state
      wire p_here = p_fire & (p_ctx == ctx);
      wire s_here = s_fire & (s_ctx == ctx);
      wire repair = bp_upd_valid & bp_upd_mispredict & (bp_upd_ctx == ctx);

      always @(posedge clk) begin
        if (!rst_n) begin
          pc_reg[ctx] <= 32'd0;
        end else if (fe_redirect_valid[ctx]) begin
          pc_reg[ctx] <= fe_redirect_pc[ctx*32+:32];
        end else if (fix[ctx]) begin
          pc_reg[ctx] <= p_pb_fix & (p_pb_ctx == ctx) ? p_pb_fix_pc : s_pb_fix_pc;
        end else if (p_here) begin
          pc_reg[ctx] <= p_next_pc;
        end else if (s_here) begin
          pc_reg[ctx] <= s_next_pc;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          hist_reg[ctx] <= {HistW{1'b0}};
        end else if (repair) begin
          hist_reg[ctx] <= repair_hist;
        end else if (fe_redirect_valid[ctx]) begin
          hist_reg[ctx] <= hist_reg[ctx];
        end else if (fix[ctx]) begin
          hist_reg[ctx] <= p_pb_fix & (p_pb_ctx == ctx) ? p_pb_fix_hist : s_pb_fix_hist;
        end else if (p_here) begin
          hist_reg[ctx] <= p_hist_next;
        end else if (s_here) begin
          hist_reg[ctx] <= s_hist_next;
        end
      end

      // a fault packet ends fetch until the trap redirects
      always @(posedge clk) begin
        if (!rst_n) begin
          fault_stop_reg[ctx] <= 1'b0;
          fresh_reg[ctx] <= 1'b0;
        end else if (kill_young[ctx]) begin
          fault_stop_reg[ctx] <= 1'b0;
          fresh_reg[ctx] <= fe_redirect_valid[ctx];
        end else if (p_here | s_here) begin
          fault_stop_reg[ctx] <= outside[ctx];
          fresh_reg[ctx] <= 1'b0;
        end
      end

      wire fix_p = p_pb_fix & (p_pb_ctx == ctx);

      dkd_ras #(
          .PKT_AW(PktAw),
          .PTR_W (PtrW)
      ) u_ras (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (~kill_young[ctx] & ((p_here & p_ras_push) | (s_here & s_ras_push))),
          .pop        (~kill_young[ctx] & ((p_here & p_ras_pop) | (s_here & s_ras_pop))),
          .push_addr  (p_here ? p_ras_push_addr : s_ras_push_addr),
          .repair     (repair | (fix[ctx] & ~fe_redirect_valid[ctx])),
          .repair_ptr (repair ? upd_ptr : fix_p ? p_pb_fix_ptr : s_pb_fix_ptr),
          .repair_push(repair & bp_upd_is_call),
          .repair_pop (repair & bp_upd_is_ret),
          .repair_addr(upd_link),
          .top_addr   (ras_addr[ctx*PktAw+:PktAw]),
          .top_ptr    (ras_ptr[ctx*PtrW+:PtrW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s_last_reg <= {`DKD_CTX_W{1'b0}};
    end else if (s_fire) begin
      s_last_reg <= s_ctx;
    end
  end

  // i-tcm
  dkd_itcm u_itcm (
      .clk            (clk),
      .rst_n          (rst_n),
      .p_req          (p_itcm),
      .p_addr         (pc_reg[p_ctx][`DKD_ITCM_AW-1:4]),
      .p_rdata        (p_itcm_rdata),
      .p_rdata_fixed  (p_itcm_fixed),
      .p_ecc_corr     (p_itcm_corr),
      .p_ecc_uncorr   (p_itcm_uncorr),
      .s_req          (s_itcm),
      .s_addr         (pc_reg[s_ctx][`DKD_ITCM_AW-1:4]),
      .s_gnt          (s_gnt),
      .s_rdata        (s_itcm_rdata),
      .s_rdata_fixed  (s_itcm_fixed),
      .s_ecc_corr     (s_itcm_corr),
      .s_ecc_uncorr   (s_itcm_uncorr),
      .s_yield        (s_yield),
      .itcm_dma_req   (itcm_dma_req),
      .itcm_dma_gnt   (itcm_dma_gnt),
      .itcm_dma_we    (itcm_dma_we),
      .itcm_dma_addr  (itcm_dma_addr),
      .itcm_dma_wdata (itcm_dma_wdata),
      .itcm_dma_wstrb (itcm_dma_wstrb),
      .itcm_dma_rvalid(itcm_dma_rvalid),
      .itcm_dma_rdata (itcm_dma_rdata),
      .itcm_dma_rerr  (itcm_dma_rerr),
      .itcm_dma_wdone (itcm_dma_wdone),
      .itcm_dma_werr  (itcm_dma_werr),
      .ecc_en         (itcm_ecc_en),
      .inject_arm     (itcm_inject_arm),
      .inject_double  (itcm_inject_double),
      .inject_done    (itcm_inject_done),
      .walk_start     (itcm_walk_start),
      .walk_busy      (itcm_walk_busy),
      .ecc_corr_count (itcm_ecc_corr_count),
      .ecc_uncorr     (itcm_ecc_uncorr),
      .ecc_addr       (itcm_ecc_addr)
  );

  // i-cache, one lookup per cycle and at most one miss
  wire [C-1:0] ic_err_taken;

  generate
    for (ctx = 0; ctx < C; ctx = ctx + 1) begin : g_err
      assign ic_err_taken[ctx] = ic_err[ctx] & ((p_fire & (p_ctx == ctx)) | (s_fire & (s_ctx == ctx)));
    end
  endgenerate

  dkd_icache u_icache (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_valid       (p_cache | s_cache),
      .lk_addr        (p_cache ? pc_reg[p_ctx][31:4] : pc_reg[s_ctx][31:4]),
      .fill_write     (ic_fill_write),
      .f2_hit         (ic_hit),
      .f2_rdata       (ic_rdata),
      .miss_valid     (p_pb_miss | s_pb_miss),
      .miss_ctx       (p_pb_miss ? p_pb_ctx : s_pb_ctx),
      .miss_line      (p_pb_miss ? p_pb_fix_pc[31:6] : s_pb_fix_pc[31:6]),
      .ctx_kill       (fe_redirect_valid),
      .err_taken      (ic_err_taken),
      .ctx_wait       (ic_wait),
      .ctx_err        (ic_err),
      .inval          (ic_inval),
      .ic_rd_valid    (ic_rd_valid),
      .ic_rd_ready    (ic_rd_ready),
      .ic_rd_slot     (ic_rd_slot),
      .ic_rd_addr     (ic_rd_addr),
      .line_beat_valid(line_beat_valid),
      .line_beat_id   (line_beat_id),
      .line_beat_index(line_beat_index),
      .line_beat_data (line_beat_data),
      .line_beat_err  (line_beat_err),
      .line_beat_last (line_beat_last)
  );

  // fetch ports
  // a port serves one context in f2, and the two ports never serve the same one
  genvar mpu_ctx;
  generate
    for (mpu_ctx = 0; mpu_ctx < C; mpu_ctx = mpu_ctx + 1) begin : g_mpu
      wire on_p = p_f2_busy & (p_f2_ctx == mpu_ctx);
      assign mpu_fetch_addr[mpu_ctx*(PktAw-1)+:PktAw-1] = on_p ? p_f2_addr[PktAw-1:1] : s_f2_addr[PktAw-1:1];
    end
  endgenerate

  dkd_fetch_port #(
      .HALF     (0),
      .PKT_AW   (PktAw),
      .HIST_W   (HistW),
      .BTB_IDX_W(BtbIdxW),
      .BTB_TAG_W(BtbTagW),
      .PTR_W    (PtrW),
      .REC_W    (RecW)
  ) u_port_p (
      .clk             (clk),
      .rst_n           (rst_n),
      .f1_valid        (p_fire),
      .f1_ctx          (p_ctx),
      .f1_pc           (pc_reg[p_ctx]),
      .f1_seq_addr     (seq_addr[p_ctx*PktAw+:PktAw]),
      .f1_fault        (outside[p_ctx]),
      .f1_hist         (hist_reg[p_ctx]),
      .f1_ras_addr     (ras_addr[p_ctx*PktAw+:PktAw]),
      .f1_ras_ptr      (ras_ptr[p_ctx*PtrW+:PtrW]),
      .f1_next_pc      (p_next_pc),
      .f1_hist_next    (p_hist_next),
      .f1_ras_push     (p_ras_push),
      .f1_ras_pop      (p_ras_pop),
      .f1_ras_push_addr(p_ras_push_addr),
      .f2_rdata        (p_rdata),
      .f2_rdata_fixed  (p_itcm_fixed),
      .f2_ecc_corr     (p_itcm_corr),
      .f2_ecc_uncorr   (p_itcm_uncorr),
      .f2_mpu_fault    (mpu_fetch_fault[p_f2_ctx]),
      .f2_addr         (p_f2_addr),
      .f2_miss         (p_f2_cache_reg & ~ic_hit),
      .kill_young      (kill_young),
      .kill_all        (fe_redirect_valid),
      .upd_valid       (bp_upd_valid & ~upd_half),
      .upd_addr        (upd_addr),
      .upd_hist        (upd_hist),
      .upd_taken       (bp_upd_taken),
      .upd_counter     (upd_counter),
      .upd_target      (bp_upd_target[31:4]),
      .upd_is_cond     (bp_upd_is_cond),
      .upd_is_call     (bp_upd_is_call),
      .upd_is_ret      (bp_upd_is_ret),
      .pb_back_ok      (primary_valid & (p_pb_ctx == primary_ctx)),
      .f1_hold         (p_hold),
      .f2_busy         (p_f2_busy),
      .f2_ctx          (p_f2_ctx),
      .pb_busy         (p_pb_busy),
      .pb_ctx          (p_pb_ctx),
      .pb_push         (p_pb_push),
      .pb_miss         (p_pb_miss),
      .pb_record       (p_pb_record),
      .pb_fix          (p_pb_fix),
      .pb_fix_pc       (p_pb_fix_pc),
      .pb_fix_hist     (p_pb_fix_hist),
      .pb_fix_ptr      (p_pb_fix_ptr)
  );

  dkd_fetch_port #(
      .HALF     (1),
      .PKT_AW   (PktAw),
      .HIST_W   (HistW),
      .BTB_IDX_W(BtbIdxW),
      .BTB_TAG_W(BtbTagW),
      .PTR_W    (PtrW),
      .REC_W    (RecW)
  ) u_port_s (
      .clk             (clk),
      .rst_n           (rst_n),
      .f1_valid        (s_fire),
      .f1_ctx          (s_ctx),
      .f1_pc           (pc_reg[s_ctx]),
      .f1_seq_addr     (seq_addr[s_ctx*PktAw+:PktAw]),
      .f1_fault        (outside[s_ctx]),
      .f1_hist         (hist_reg[s_ctx]),
      .f1_ras_addr     (ras_addr[s_ctx*PktAw+:PktAw]),
      .f1_ras_ptr      (ras_ptr[s_ctx*PtrW+:PtrW]),
      .f1_next_pc      (s_next_pc),
      .f1_hist_next    (s_hist_next),
      .f1_ras_push     (s_ras_push),
      .f1_ras_pop      (s_ras_pop),
      .f1_ras_push_addr(s_ras_push_addr),
      .f2_rdata        (s_rdata),
      .f2_rdata_fixed  (s_itcm_fixed),
      .f2_ecc_corr     (s_itcm_corr),
      .f2_ecc_uncorr   (s_itcm_uncorr),
      .f2_mpu_fault    (mpu_fetch_fault[s_f2_ctx]),
      .f2_addr         (s_f2_addr),
      .f2_miss         (s_f2_cache_reg & ~ic_hit),
      .kill_young      (kill_young),
      .kill_all        (fe_redirect_valid),
      .upd_valid       (bp_upd_valid & upd_half),
      .upd_addr        (upd_addr),
      .upd_hist        (upd_hist),
      .upd_taken       (bp_upd_taken),
      .upd_counter     (upd_counter),
      .upd_target      (bp_upd_target[31:4]),
      .upd_is_cond     (bp_upd_is_cond),
      .upd_is_call     (bp_upd_is_call),
      .upd_is_ret      (bp_upd_is_ret),
      .pb_back_ok      (1'b1),
      .f1_hold         (s_hold),
      .f2_busy         (s_f2_busy),
      .f2_ctx          (s_f2_ctx),
      .pb_busy         (s_pb_busy),
      .pb_ctx          (s_pb_ctx),
      .pb_push         (s_pb_push),
      .pb_miss         (s_pb_miss),
      .pb_record       (s_pb_record),
      .pb_fix          (s_pb_fix),
      .pb_fix_pc       (s_pb_fix_pc),
      .pb_fix_hist     (s_pb_fix_hist),
      .pb_fix_ptr      (s_pb_fix_ptr)
  );

  // buffer entries
  wire [BufW-1:0] p_pb_entry;
  wire [BufW-1:0] s_pb_entry;

  assign p_pb_entry[PktAw-1:0] = p_pb_record[31:4];
  assign p_pb_entry[BufTaken] = p_pb_record[RecTaken];
  assign p_pb_entry[BufPredLsb+:PktAw] = p_pb_record[RecPredLsb+4+:PktAw];
  assign p_pb_entry[BufInfoLsb+:`DKD_PRED_W] = p_pb_record[RecInfoLsb+:`DKD_PRED_W];
  assign s_pb_entry[PktAw-1:0] = s_pb_record[31:4];
  assign s_pb_entry[BufTaken] = s_pb_record[RecTaken];
  assign s_pb_entry[BufPredLsb+:PktAw] = s_pb_record[RecPredLsb+4+:PktAw];
  assign s_pb_entry[BufInfoLsb+:`DKD_PRED_W] = s_pb_record[RecInfoLsb+:`DKD_PRED_W];

  // The register-use mask is decoded once per port and stored in the entry. Decoding it from
  // the next head would put a decoder behind each buffer's read and its late pop select.
  assign p_pb_entry[BufMaskLsb+:31] = packet_rmask(p_pb_record[RecUopLsb+:S*U]);
  assign s_pb_entry[BufMaskLsb+:31] = packet_rmask(s_pb_record[RecUopLsb+:S*U]);

  genvar uop_bit;
  generate
    for (uop_bit = 0; uop_bit < S * U; uop_bit = uop_bit + 1) begin : g_entry
      if (Carried[uop_bit]) begin : g_carried
        // a function call in a select is evaluated by Verilator on every cycle, a localparam once
        localparam integer EntryBit = BufUopLsb + carried_below(uop_bit);
        assign p_pb_entry[EntryBit] = p_pb_record[RecUopLsb+uop_bit];
        assign s_pb_entry[EntryBit] = s_pb_record[RecUopLsb+uop_bit];
      end
    end
  endgenerate

  // packet buffers
  generate
    for (ctx = 0; ctx < C; ctx = ctx + 1) begin : g_buf
      wire                push_p = p_pb_push & (p_pb_ctx == ctx);
      wire                push_s = s_pb_push & (s_pb_ctx == ctx);
      wire    [ BufW-1:0] head;
      wire    [PktAw-1:0] head_next;
      reg                 head_bp_reg;
      reg                 bp_match;
      integer             point;

      dkd_pktbuf #(
          .WIDTH  (BufW),
          .DEPTH  (BufDepth),
          .COUNT_W(CountW),
          .NEXT_W (PktAw)
      ) u_pktbuf (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (fe_redirect_valid[ctx]),
          .push      (push_p | push_s),
          .push_data (push_p ? p_pb_entry : s_pb_entry),
          .pop       (mg_head_pop[ctx]),
          .head_valid(fe_head_valid[ctx]),
          .head_data (head),
          .head_next (head_next),
          .count     (buf_count[ctx*CountW+:CountW])
      );

      // The breakpoints are compared with the packet that will be the head in the next cycle,
      // which keeps the compare out of MG. A buffered packet is compared again every cycle, so a
      // breakpoint write reaches it as well.
      always @(*) begin
        bp_match = 1'b0;
        for (point = 0; point < NBp; point = point + 1) begin
          if (bp_mask[point*C+ctx] && (bp_addr[point*PktAw+:PktAw] == head_next)) begin
            bp_match = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          head_bp_reg <= 1'b0;
        end else begin
          head_bp_reg <= bp_match;
        end
      end

      assign fe_head_bp[ctx] = head_bp_reg;

      assign fe_head_pc[ctx*32+:32] = {head[PktAw-1:0], 4'd0};
      assign fe_head_pred_taken[ctx] = head[BufTaken];
      assign fe_head_pred_pc[ctx*32+:32] = {head[BufPredLsb+:PktAw], 4'd0};
      assign fe_head_pred_info[ctx*`DKD_PRED_W+:`DKD_PRED_W] = head[BufInfoLsb+:`DKD_PRED_W];
      assign fe_head_rmask[ctx*32+:32] = {head[BufMaskLsb+:31], 1'b0};

      for (uop_bit = 0; uop_bit < S * U; uop_bit = uop_bit + 1) begin : g_uop
        if (Carried[uop_bit]) begin : g_carried
          localparam integer EntryBit = BufUopLsb + carried_below(uop_bit);
          assign fe_head_uop[ctx*S*U+uop_bit] = head[EntryBit];
        end else begin : g_zero
          assign fe_head_uop[ctx*S*U+uop_bit] = 1'b0;
        end
      end
    end
  endgenerate

endmodule
