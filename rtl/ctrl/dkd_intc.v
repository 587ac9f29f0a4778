`include "dkd_defs.vh"

module dkd_intc (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                     63:0] irq_src,
    /* verilator lint_off UNUSEDSIGNAL */
    // word registers, the byte offset is ignored
    input  wire                             rb_valid,
    input  wire                             rb_write,
    input  wire [          `DKD_SYS_AW-1:0] rb_addr,
    input  wire [                     31:0] rb_wdata,
    input  wire [                      3:0] rb_strb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                     31:0] rb_rdata,
    output wire                             rb_err,
    input  wire [            `DKD_NCTX-1:0] irq_ack,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    input  wire [            `DKD_NCTX-1:0] ctx_irq_en,
    input  wire [            `DKD_NCTX-1:0] loc_pending,
    output wire [            `DKD_NCTX-1:0] irq_req,
    output wire [          `DKD_NCTX*7-1:0] irq_code,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio,
    output wire [            `DKD_NCTX-1:0] irq_pending_any
);

  localparam integer NumSrc = 64;
  localparam integer SrcW = 6;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer NumCtx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer CandW = PrioW + SrcW;
  localparam integer GroupSize = 8;
  localparam integer NumGroup = NumSrc / GroupSize;
  localparam integer GroupW = 3;
  localparam integer EntryW = PrioW + SrcW - GroupW;
  localparam integer CodeW = 7;
  localparam [CodeW-1:0] CodeBase = `DKD_IRQ_SRC_BASE;

  // register offsets inside the block
  localparam [15:0] OffCfg = `DKD_SR_INTC_CFG0;
  localparam [15:0] OffPendLo = `DKD_SR_INTC_PEND_LO;
  localparam [15:0] OffPendHi = `DKD_SR_INTC_PEND_HI;
  localparam [15:0] OffThresh = `DKD_SR_INTC_THRESH0;
  localparam [15:0] OffLevelLo = `DKD_SR_INTC_LEVEL_LO;
  localparam [15:0] OffLevelHi = `DKD_SR_INTC_LEVEL_HI;

  reg [                NumSrc-1:0] src_reg;
  reg [                NumSrc-1:0] src_prev_reg;
  reg [                NumSrc-1:0] edge_pend_reg;
  reg [                NumSrc-1:0] clear_d1_reg;
  reg [                NumSrc-1:0] clear_d2_reg;

  reg [          NumSrc*PrioW-1:0] cfg_prio_reg;
  reg [                NumSrc-1:0] cfg_edge_reg;
  reg [                NumSrc-1:0] cfg_en_reg;
  reg [           NumSrc*CtxW-1:0] cfg_target_reg;
  reg [          NumCtx*PrioW-1:0] thresh_reg;

  reg [NumCtx*NumGroup*EntryW-1:0] group_best_reg;
  reg [                NumCtx-1:0] any_reg;
  reg [          NumCtx*CandW-1:0] win_reg;

  reg [                      31:0] rdata_reg;
  reg                              err_reg;

  // best candidate of two, the lower source number wins a tie
  function automatic [CandW-1:0] pick;
    input [CandW-1:0] low;
    input [CandW-1:0] high;
    begin
      pick = (high[CandW-1-:PrioW] > low[CandW-1-:PrioW]) ? high : low;
    end
  endfunction

  // Within a group the highest priority is found one bit at a time from the top,
  // dropping every source that lacks a bit the others have. This takes less
  // logic than a tree of comparisons and gives the same winner. The group number
  // is added back in stage 2.
  function automatic [EntryW-1:0] group_winner;
    input [GroupSize*PrioW-1:0] prio;
    reg [GroupSize-1:0] alive;
    reg [PrioW-1:0] best;
    reg [2:0] first;
    reg found;
    integer bit_index;
    integer k;
    begin
      alive = {GroupSize{1'b1}};
      best  = {PrioW{1'b0}};
      for (bit_index = PrioW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        for (k = 0; k < GroupSize; k = k + 1) begin
          best[bit_index] = best[bit_index] | (alive[k] & prio[k*PrioW+bit_index]);
        end
        for (k = 0; k < GroupSize; k = k + 1) begin
          alive[k] = alive[k] & (prio[k*PrioW+bit_index] | ~best[bit_index]);
        end
      end
      first = 3'd0;
      found = 1'b0;
      for (k = 0; k < GroupSize; k = k + 1) begin
        if (!found && alive[k]) begin
          first = k[2:0];
          found = 1'b1;
        end
      end
      group_winner = (best != {PrioW{1'b0}}) ? {best, first} : {EntryW{1'b0}};
    end
  endfunction

  function automatic [CandW-1:0] best_of_group;
    input [GroupSize*CandW-1:0] cand;
    reg [CandW-1:0] level1[0:3];
    reg [CandW-1:0] level2[0:1];
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1) begin
        level1[k] = pick(cand[(2*k)*CandW+:CandW], cand[(2*k+1)*CandW+:CandW]);
      end
      level2[0] = pick(level1[0], level1[1]);
      level2[1] = pick(level1[2], level1[3]);
      best_of_group = pick(level2[0], level2[1]);
    end
  endfunction

  // register access decode
  wire in_block = rb_valid & (rb_addr[15:12] == OffCfg[15:12]);
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire sel_cfg = (offset[11:8] == OffCfg[11:8]);
  wire sel_pend_lo = (offset == OffPendLo[11:0]);
  wire sel_pend_hi = (offset == OffPendHi[11:0]);
  wire sel_thresh = (offset[11:4] == OffThresh[11:4]);
  wire sel_level_lo = (offset == OffLevelLo[11:0]);
  wire sel_level_hi = (offset == OffLevelHi[11:0]);
  wire mapped = sel_cfg | sel_pend_lo | sel_pend_hi | sel_thresh | sel_level_lo | sel_level_hi;
  wire read_only = sel_level_lo | sel_level_hi;
  wire [SrcW-1:0] cfg_index = offset[SrcW+1:2];
  wire [CtxW-1:0] thresh_index = offset[CtxW+1:2];
  wire [31:0] byte_mask = {{8{rb_strb[3]}}, {8{rb_strb[2]}}, {8{rb_strb[1]}}, {8{rb_strb[0]}}};

  wire cfg_we = in_block & rb_write & sel_cfg;
  wire thresh_we = in_block & rb_write & sel_thresh & rb_strb[0];
  wire [NumSrc-1:0] w1c_mask = {
    (in_block & rb_write & sel_pend_hi) ? (rb_wdata & byte_mask) : 32'd0,
    (in_block & rb_write & sel_pend_lo) ? (rb_wdata & byte_mask) : 32'd0
  };

  // pending view, an edge is seen in the cycle it is sampled
  wire [NumSrc-1:0] rise = src_reg & ~src_prev_reg;
  wire [NumSrc-1:0] pend = (cfg_edge_reg & (edge_pend_reg | rise)) | (~cfg_edge_reg & src_reg);

  // per-context winners on the output side
  wire [NumCtx-1:0] win_valid;
  wire [NumCtx-1:0] win_stale;
  // the winners lag the pending bits by two cycles, so a source cleared in either of the
  // last two cycles is masked here rather than presented again from stale state
  wire [NumSrc-1:0] recent_clear = clear_d1_reg | clear_d2_reg;
  wire [NumSrc-1:0] ack_clear;
  wire [NumCtx*NumSrc-1:0] src_onehot;

  genvar c;
  generate
    for (c = 0; c < NumCtx; c = c + 1) begin : g_out
      wire [PrioW-1:0] prio = win_reg[c*CandW+SrcW+:PrioW];
      wire [ SrcW-1:0] src = win_reg[c*CandW+:SrcW];
      wire [PrioW-1:0] level = ctx_level[c*PrioW+:PrioW];

      assign win_valid[c] = (prio != {PrioW{1'b0}});
      assign src_onehot[c*NumSrc+:NumSrc] = {{(NumSrc - 1) {1'b0}}, 1'b1} << src;
      assign win_stale[c] = recent_clear[src];
      assign irq_req[c] = win_valid[c] & ~win_stale[c] & (prio > level) & ctx_irq_en[c];
      assign irq_code[c*CodeW+:CodeW] = CodeBase + {1'b0, src};
      assign irq_prio[c*PrioW+:PrioW] = prio;
      assign irq_pending_any[c] = any_reg[c] | loc_pending[c];
    end

  endgenerate

  // the acknowledged source is the one presented in the same cycle
  reg [NumSrc-1:0] ack_clear_any;
  integer ack_ctx;

  always @* begin
    ack_clear_any = {NumSrc{1'b0}};
    for (ack_ctx = 0; ack_ctx < NumCtx; ack_ctx = ack_ctx + 1) begin
      if (irq_ack[ack_ctx] & win_valid[ack_ctx] & ~win_stale[ack_ctx]) begin
        ack_clear_any = ack_clear_any | src_onehot[ack_ctx*NumSrc+:NumSrc];
      end
    end
  end

  assign ack_clear = ack_clear_any;

  wire [NumSrc-1:0] clear_now = (ack_clear | w1c_mask) & cfg_edge_reg;

  // sampling and edge state
  always @(posedge clk) begin
    if (!rst_n) begin
      src_reg       <= {NumSrc{1'b0}};
      src_prev_reg  <= {NumSrc{1'b0}};
      edge_pend_reg <= {NumSrc{1'b0}};
      clear_d1_reg  <= {NumSrc{1'b0}};
      clear_d2_reg  <= {NumSrc{1'b0}};
    end else begin
      src_reg       <= irq_src;
      src_prev_reg  <= src_reg;
      edge_pend_reg <= cfg_edge_reg & (rise | (edge_pend_reg & ~clear_now));
      clear_d1_reg  <= clear_now;
      clear_d2_reg  <= clear_d1_reg;
    end
  end

  // configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_prio_reg   <= {NumSrc * PrioW{1'b0}};
      cfg_edge_reg   <= {NumSrc{1'b0}};
      cfg_en_reg     <= {NumSrc{1'b0}};
      cfg_target_reg <= {NumSrc * CtxW{1'b0}};
      thresh_reg     <= {NumCtx * PrioW{1'b0}};
    end else begin
      if (cfg_we & rb_strb[0]) begin
        cfg_prio_reg[cfg_index*PrioW+:PrioW] <= rb_wdata[`DKD_INTC_PRIO];
        cfg_edge_reg[cfg_index]              <= rb_wdata[`DKD_INTC_EDGE];
        cfg_en_reg[cfg_index]                <= rb_wdata[`DKD_INTC_EN];
      end
      if (cfg_we & rb_strb[1]) begin
        cfg_target_reg[cfg_index*CtxW+:CtxW] <= rb_wdata[`DKD_INTC_TARGET];
      end
      if (thresh_we) begin
        thresh_reg[thresh_index*PrioW+:PrioW] <= rb_wdata[PrioW-1:0];
      end
    end
  end

  // stage 1, eligibility and groups of eight
  reg     [NumCtx*NumGroup*EntryW-1:0] group_best_next;
  reg     [                NumCtx-1:0] any_next;
  reg     [       GroupSize*PrioW-1:0] group_prio;
  reg     [                 PrioW-1:0] src_prio;
  reg     [                  CtxW-1:0] src_target;
  reg                                  eligible;
  integer                              ci;
  integer                              gi;
  integer                              si;

  // a source is compared once, against the threshold of its own target
  reg     [                NumSrc-1:0] src_eligible;
  integer                              ei;

  always @* begin
    for (ei = 0; ei < NumSrc; ei = ei + 1) begin
      src_target = cfg_target_reg[ei*CtxW+:CtxW];
      src_eligible[ei] = pend[ei] & cfg_en_reg[ei]
          & (cfg_prio_reg[ei*PrioW+:PrioW] > thresh_reg[src_target*PrioW+:PrioW]);
    end
  end

  always @* begin
    any_next = {NumCtx{1'b0}};
    group_best_next = {NumCtx * NumGroup * EntryW{1'b0}};
    group_prio = {GroupSize * PrioW{1'b0}};
    for (ci = 0; ci < NumCtx; ci = ci + 1) begin
      for (gi = 0; gi < NumGroup; gi = gi + 1) begin
        for (si = 0; si < GroupSize; si = si + 1) begin
          src_prio = cfg_prio_reg[(gi*GroupSize+si)*PrioW+:PrioW];
          eligible = src_eligible[gi*GroupSize+si]
                   & (cfg_target_reg[(gi*GroupSize+si)*CtxW+:CtxW] == ci[CtxW-1:0]);
          group_prio[si*PrioW+:PrioW] = eligible ? src_prio : {PrioW{1'b0}};
          any_next[ci] = any_next[ci] | eligible;
        end
        group_best_next[(ci*NumGroup+gi)*EntryW+:EntryW] = group_winner(group_prio);
      end
    end
  end

  // stage 2, best of the eight group winners. A group without a candidate has priority 0 and
  // wins only when every group is empty, and then group 0 gives the all-zero winner.
  wire [NumCtx*CandW-1:0] win_next;
  wire [NumCtx*NumGroup*CandW-1:0] group_cand;

  genvar g;
  generate
    for (c = 0; c < NumCtx; c = c + 1) begin : g_stage2
      for (g = 0; g < NumGroup; g = g + 1) begin : g_group
        localparam [GroupW-1:0] GroupId = g;
        wire [EntryW-1:0] entry = group_best_reg[(c*NumGroup+g)*EntryW+:EntryW];

        assign group_cand[(c*NumGroup+g)*CandW+:CandW] = {
          entry[EntryW-1-:PrioW], GroupId, entry[SrcW-GroupW-1:0]
        };
      end
      assign win_next[c*CandW+:CandW] = best_of_group(group_cand[c*NumGroup*CandW+:NumGroup*CandW]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      group_best_reg <= {NumCtx * NumGroup * EntryW{1'b0}};
      any_reg        <= {NumCtx{1'b0}};
      win_reg        <= {NumCtx * CandW{1'b0}};
    end else begin
      group_best_reg <= group_best_next;
      any_reg        <= any_next;
      win_reg        <= win_next;
    end
  end

  // register read
  reg [31:0] read_data;

  always @* begin
    read_data = 32'd0;
    if (sel_cfg) begin
      read_data[`DKD_INTC_PRIO]   = cfg_prio_reg[cfg_index*PrioW+:PrioW];
      read_data[`DKD_INTC_EDGE]   = cfg_edge_reg[cfg_index];
      read_data[`DKD_INTC_EN]     = cfg_en_reg[cfg_index];
      read_data[`DKD_INTC_TARGET] = cfg_target_reg[cfg_index*CtxW+:CtxW];
    end else if (sel_pend_lo) begin
      read_data = pend[31:0];
    end else if (sel_pend_hi) begin
      read_data = pend[63:32];
    end else if (sel_thresh) begin
      read_data[PrioW-1:0] = thresh_reg[thresh_index*PrioW+:PrioW];
    end else if (sel_level_lo) begin
      read_data = src_reg[31:0];
    end else if (sel_level_hi) begin
      read_data = src_reg[63:32];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      err_reg   <= 1'b0;
    end else begin
      rdata_reg <= (in_block & ~rb_write & mapped) ? read_data : 32'd0;
      err_reg   <= in_block & (~mapped | (rb_write & read_only));
    end
  end

  assign rb_rdata = rdata_reg;
  assign rb_err   = err_reg;

endmodule
