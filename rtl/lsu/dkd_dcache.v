`include "dkd_defs.vh"

module dkd_dcache (
    input wire clk,
    input wire rst_n,

    // ex1 lookup, answer in ex2
    input  wire                  lk_valid,
    input  wire [`DKD_CTX_W-1:0] lk_ctx,
    input  wire [          31:2] lk_addr,
    output wire                  lk_gnt,
    output wire                  lk_hit,
    output wire [          31:0] lk_rdata,

    // waiting operations, one per context
    input  wire [             `DKD_NCTX-1:0] rq_valid,
    input  wire [`DKD_NCTX*`DKD_DC_RQ_W-1:0] rq_kind,
    input  wire [          `DKD_NCTX*32-1:0] rq_addr,
    input  wire [          `DKD_NCTX*32-1:0] rq_wdata,
    input  wire [             `DKD_NCTX-1:0] rq_resv,
    output wire [             `DKD_NCTX-1:0] rq_done,
    output wire [          `DKD_NCTX*32-1:0] rq_rdata,
    output wire [             `DKD_NCTX-1:0] rq_fault,

    // store-buffer drains
    input  wire [   `DKD_NCTX-1:0] sd_valid,
    input  wire [`DKD_NCTX*32-1:0] sd_addr,
    input  wire [`DKD_NCTX*32-1:0] sd_data,
    input  wire [ `DKD_NCTX*4-1:0] sd_strb,
    output wire [   `DKD_NCTX-1:0] sd_done,
    output wire [   `DKD_NCTX-1:0] sd_drop,

    // cache writes, for the reservations
    output wire                  cw_valid,
    output wire [`DKD_CTX_W-1:0] cw_ctx,
    output wire [          31:4] cw_addr,

    output wire [`DKD_NCTX-1:0] wb_busy,

    // write-back errors and dropped drains, one report at a time
    output wire                  err_valid,
    input  wire                  err_ready,
    output wire [`DKD_CTX_W-1:0] err_ctx,
    output wire [          31:0] err_addr,

    // axi master
    output wire         dc_rd_valid,
    input  wire         dc_rd_ready,
    output wire [  1:0] dc_rd_mshr,
    output wire [ 31:0] dc_rd_addr,
    input  wire         line_beat_valid,
    input  wire [  2:0] line_beat_id,
    input  wire [  1:0] line_beat_index,
    input  wire [127:0] line_beat_data,
    input  wire         line_beat_err,
    input  wire         line_beat_last,
    output wire         dc_wb_valid,
    input  wire         dc_wb_ready,
    output wire [  1:0] dc_wb_tag,
    output wire [ 31:0] dc_wb_addr,
    output wire [511:0] dc_wb_data,
    input  wire         dc_wb_resp_valid,
    input  wire [  1:0] dc_wb_resp_tag,
    input  wire         dc_wb_resp_err
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Ways = `DKD_DC_WAYS;
  localparam integer WayW = `DKD_DC_WAY_W;
  localparam integer SetW = `DKD_DC_SET_W;
  localparam integer Sets = 1 << SetW;
  localparam integer TagW = `DKD_DC_TAG_W;
  localparam integer LineW = `DKD_DC_LINE_W;
  localparam integer Mshrs = `DKD_DC_MSHRS;
  localparam integer MshrW = `DKD_DC_MSHR_W;
  localparam integer EbW = `DKD_DC_EB_W;
  localparam integer RqW = `DKD_DC_RQ_W;

  // waiting operation states
  localparam [2:0] OpIdle = 3'd0;
  localparam [2:0] OpAsk = 3'd1;
  localparam [2:0] OpC2 = 3'd2;
  localparam [2:0] OpMshr = 3'd3;
  localparam [2:0] OpAny = 3'd4;
  localparam [2:0] OpWrite = 3'd5;
  localparam [2:0] OpDone = 3'd6;

  // drain states
  localparam [2:0] DrIdle = 3'd0;
  localparam [2:0] DrC2 = 3'd1;
  localparam [2:0] DrMshr = 3'd2;
  localparam [2:0] DrAny = 3'd3;
  localparam [2:0] DrWrite = 3'd4;
  localparam [2:0] DrDrop = 3'd5;

  // c2 sources
  localparam [2:0] SrcNone = 3'd0;
  localparam [2:0] SrcLoad = 3'd1;
  localparam [2:0] SrcOp = 3'd2;
  localparam [2:0] SrcDrain = 3'd3;
  localparam [2:0] SrcJob = 3'd4;

  localparam [SetW-1:0] LastSet = {SetW{1'b1}};

  // valid and dirty bits, replacement counter
  reg [Sets*Ways-1:0] valid_reg;
  reg [Sets*Ways-1:0] dirty_reg;
  reg [WayW-1:0] repl_reg;

  // per context operations and drains
  reg [Ctx*3-1:0] op_state_reg;
  reg [Ctx*MshrW-1:0] op_mshr_reg;
  reg [Ctx*SetW-1:0] op_set_reg;
  reg [Ctx*32-1:0] op_rdata_reg;
  reg [Ctx-1:0] op_fault_reg;
  reg [Ctx*3-1:0] dr_state_reg;
  reg [Ctx*MshrW-1:0] dr_mshr_reg;

  // pending store write
  reg pw_valid_reg;
  reg pw_sc_reg;
  reg [CtxW-1:0] pw_ctx_reg;
  reg [31:2] pw_addr_reg;
  reg [WayW-1:0] pw_way_reg;
  reg [31:0] pw_data_reg;

  // write-back read job
  reg job_valid_reg;
  reg [SetW-1:0] job_set_reg;
  reg [WayW-1:0] job_way_reg;
  reg [1:0] job_group_reg;
  reg [EbW-1:0] job_eb_reg;
  reg job_victim_reg;
  reg job_flush_reg;
  reg [MshrW-1:0] job_mshr_reg;

  // c2 stage
  reg [2:0] c2_src_reg;
  reg [CtxW-1:0] c2_ctx_reg;
  reg [31:2] c2_addr_reg;
  reg [RqW-1:0] c2_kind_reg;
  reg [1:0] c2_group_reg;
  reg [WayW-1:0] c2_way_reg;
  reg [EbW-1:0] c2_eb_reg;
  reg c2_last_reg;
  reg c2_victim_reg;
  reg [MshrW-1:0] c2_mshr_reg;

  // mshr and eviction buffer
  wire [Mshrs-1:0] mshr_busy;
  wire [Mshrs*LineW-1:0] mshr_line;
  wire [Mshrs*WayW-1:0] mshr_way;
  wire [Mshrs*64-1:0] mshr_row;
  wire [Mshrs*CtxW-1:0] mshr_ctx;
  wire [Mshrs-1:0] victim_req;
  reg [Mshrs-1:0] victim_done;
  reg [Mshrs-1:0] victim_start;
  wire fill_valid;
  wire [MshrW-1:0] fill_id;
  wire fill_err;
  wire eb_free_any;
  wire [EbW-1:0] eb_free_id;
  reg eb_alloc;
  reg [LineW-1:0] eb_alloc_line;
  reg [SetW-1:0] eb_alloc_set;
  reg [WayW-1:0] eb_alloc_way;
  reg [CtxW-1:0] eb_alloc_ctx;
  reg eb_alloc_cmo;
  reg eb_fill;
  wire [127:0] eb_fill_data;
  reg [SetW-1:0] clash_set;
  reg [WayW-1:0] clash_way;
  wire clash;
  wire cmo_line_in_eb;
  reg alloc_valid;
  reg [MshrW-1:0] alloc_id;
  reg [WayW-1:0] alloc_way;
  reg alloc_victim;
  wire [63:0] alloc_row;
  wire wb_err_valid;
  wire wb_err_taken;
  wire [CtxW-1:0] wb_err_ctx;
  wire [31:0] wb_err_addr;

  // c1 port stage
  wire c1_beat;
  wire c1_write;
  wire c1_load;
  wire c1_job;
  wire c1_victim;
  wire c1_pick;
  wire pick_drain;
  wire [CtxW-1:0] pick_ctx;
  wire [RqW-1:0] pick_kind;
  wire [31:2] look_addr;
  wire [SetW-1:0] beat_set;
  wire [WayW-1:0] beat_way;
  wire [MshrW-1:0] victim_id;
  wire [SetW-1:0] victim_set;
  wire [WayW-1:0] victim_slot;
  wire [TagW-1:0] victim_tag;
  wire victim_dirty;
  wire [Ways*39-1:0] data_rdata;
  wire [127:0] tag_rdata;
  reg [Ctx-1:0] op_ask;
  reg [Ctx-1:0] drain_idle;
  integer c;

  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      op_ask[c] = (op_state_reg[c*3+:3] == OpAsk);
      drain_idle[c] = (dr_state_reg[c*3+:3] == DrIdle);
    end
  end

  // c2 compare stage
  wire [SetW-1:0] c2_set = c2_addr_reg[12:6];
  wire [TagW-1:0] c2_tag = c2_addr_reg[30:13];
  wire [LineW-1:0] c2_line = c2_addr_reg[31:6];
  wire [Ways-1:0] c2_valid = valid_reg[c2_set*Ways+:Ways];
  wire [Ways-1:0] c2_dirty = dirty_reg[c2_set*Ways+:Ways];
  wire c2_hit;
  wire [WayW-1:0] c2_hit_way;
  wire [31:0] c2_hit_word;
  wire c2_hit_dirty;
  wire [31:0] merged;
  wire line_busy;
  wire [MshrW-1:0] line_mshr;
  wire line_finishing;
  wire miss_join;
  wire miss_alloc;
  wire miss_retry;
  wire [MshrW-1:0] miss_mshr;
  wire [WayW-1:0] victim_way;
  wire victim_valid;
  wire walk_none;
  wire [TagW-1:0] walk_tag;
  wire c2_all;
  wire [WayW-1:0] cmo_way;
  wire cmo_dirty;
  wire cmo_flush;

  dkd_dcache_c2 u_c2 (
      .c2_line       (c2_line),
      .c2_word       (c2_addr_reg[3:2]),
      .c2_ctx        (c2_ctx_reg),
      .c2_kind       (c2_kind_reg),
      .c2_way        (c2_way_reg),
      .c2_valid      (c2_valid),
      .c2_dirty      (c2_dirty),
      .tag_rdata     (tag_rdata),
      .data_rdata    (data_rdata),
      .repl          (repl_reg),
      .sd_data       (sd_data),
      .sd_strb       (sd_strb),
      .mshr_busy     (mshr_busy),
      .mshr_line     (mshr_line),
      .fill_valid    (fill_valid),
      .fill_id       (fill_id),
      .hit           (c2_hit),
      .hit_way       (c2_hit_way),
      .hit_word      (c2_hit_word),
      .hit_dirty     (c2_hit_dirty),
      .merged        (merged),
      .line_busy     (line_busy),
      .line_mshr     (line_mshr),
      .line_finishing(line_finishing),
      .miss_join     (miss_join),
      .miss_alloc    (miss_alloc),
      .miss_retry    (miss_retry),
      .miss_mshr     (miss_mshr),
      .victim_way    (victim_way),
      .victim_valid  (victim_valid),
      .victim_row    (alloc_row),
      .walk_none     (walk_none),
      .walk_tag      (walk_tag),
      .cmo_all       (c2_all),
      .cmo_way       (cmo_way),
      .cmo_dirty     (cmo_dirty),
      .cmo_flush     (cmo_flush),
      .group_data    (eb_fill_data)
  );

  // store in flight from its c2 to its write
  wire c2_store = (c2_src_reg == SrcDrain) || ((c2_src_reg == SrcOp) && (c2_kind_reg == `DKD_DC_RQ_SC));
  wire store_in_flight = pw_valid_reg | c2_store;
  wire c2_cmo = (c2_src_reg == SrcOp) && (c2_kind_reg != `DKD_DC_RQ_LOAD) && (c2_kind_reg != `DKD_DC_RQ_SC);

  dkd_dcache_c1 u_c1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_valid       (lk_valid),
      .lk_addr        (lk_addr),
      .op_ask         (op_ask),
      .rq_valid       (rq_valid),
      .rq_kind        (rq_kind),
      .rq_addr        (rq_addr),
      .op_set         (op_set_reg),
      .drain_idle     (drain_idle),
      .sd_valid       (sd_valid),
      .sd_addr        (sd_addr),
      .line_beat_valid(line_beat_valid),
      .line_beat_id   (line_beat_id),
      .line_beat_index(line_beat_index),
      .line_beat_data (line_beat_data),
      .line_beat_last (line_beat_last),
      .fill_err       (fill_err),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .mshr_row       (mshr_row),
      .victim_req     (victim_req),
      .valid          (valid_reg),
      .dirty          (dirty_reg),
      .pw_valid       (pw_valid_reg),
      .pw_addr        (pw_addr_reg[12:2]),
      .pw_way         (pw_way_reg),
      .pw_data        (pw_data_reg),
      .job_valid      (job_valid_reg),
      .job_set        (job_set_reg),
      .job_way        (job_way_reg),
      .job_group      (job_group_reg),
      .store_in_flight(store_in_flight),
      .c2_cmo         (c2_cmo),
      .eb_free_any    (eb_free_any),
      .clash          (clash),
      .c1_beat        (c1_beat),
      .c1_write       (c1_write),
      .c1_load        (c1_load),
      .c1_job         (c1_job),
      .c1_victim      (c1_victim),
      .c1_pick        (c1_pick),
      .pick_drain     (pick_drain),
      .pick_ctx       (pick_ctx),
      .pick_kind      (pick_kind),
      .look_addr      (look_addr),
      .beat_set       (beat_set),
      .beat_way       (beat_way),
      .victim_id      (victim_id),
      .victim_set     (victim_set),
      .victim_slot    (victim_slot),
      .victim_tag     (victim_tag),
      .victim_dirty   (victim_dirty),
      .data_rdata     (data_rdata),
      .tag_rdata      (tag_rdata)
  );

  wire [CtxW-1:0] victim_ctx = mshr_ctx[victim_id*CtxW+:CtxW];

  assign lk_gnt = c1_load;

  // c2 results
  wire [RqW-1:0] op_kind = c2_kind_reg;
  wire c2_op = (c2_src_reg == SrcOp) && (op_state_reg[c2_ctx_reg*3+:3] == OpC2);
  wire c2_drain = (c2_src_reg == SrcDrain);

  wire cmo_can_start = !job_valid_reg && eb_free_any && !clash && !pw_valid_reg;

  always @* begin
    clash_set = c2_cmo ? c2_set : victim_set;
    clash_way = c2_cmo ? cmo_way : victim_slot;
  end

  // error reports
  wire [Ctx-1:0] drain_dropped;
  reg  [Ctx-1:0] drop_valid;

  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      drop_valid[c] = (dr_state_reg[c*3+:3] == DrDrop);
    end
  end

  dkd_dcache_err u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop_valid  (drop_valid),
      .drop_addr   (sd_addr),
      .drop_taken  (drain_dropped),
      .wb_err_valid(wb_err_valid),
      .wb_err_ctx  (wb_err_ctx),
      .wb_err_addr (wb_err_addr),
      .wb_err_taken(wb_err_taken),
      .err_valid   (err_valid),
      .err_ready   (err_ready),
      .err_ctx     (err_ctx),
      .err_addr    (err_addr)
  );

  // next state of the tables
  reg [Sets*Ways-1:0] valid_next;
  reg [Sets*Ways-1:0] dirty_next;
  reg [Ctx*3-1:0] op_state_next;
  reg [Ctx*MshrW-1:0] op_mshr_next;
  reg [Ctx*SetW-1:0] op_set_next;
  reg [Ctx*32-1:0] op_rdata_next;
  reg [Ctx-1:0] op_fault_next;
  reg [Ctx*3-1:0] dr_state_next;
  reg [Ctx*MshrW-1:0] dr_mshr_next;
  reg [Ctx-1:0] drain_written;
  reg pw_set;
  reg pw_sc_next;
  reg [WayW-1:0] pw_way_next;
  reg [31:0] pw_data_next;
  reg job_start;
  reg [SetW-1:0] job_set_next;
  reg [WayW-1:0] job_way_next;
  reg job_victim_next;
  reg [1:0] job_group_first;
  reg repl_step;

  always @* begin
    valid_next = valid_reg;
    dirty_next = dirty_reg;
    op_state_next = op_state_reg;
    op_mshr_next = op_mshr_reg;
    op_set_next = op_set_reg;
    op_rdata_next = op_rdata_reg;
    op_fault_next = op_fault_reg;
    dr_state_next = dr_state_reg;
    dr_mshr_next = dr_mshr_reg;
    drain_written = {Ctx{1'b0}};
    pw_set = 1'b0;
    pw_sc_next = 1'b0;
    pw_way_next = c2_hit_way;
    pw_data_next = merged;
    job_start = 1'b0;
    job_set_next = c2_set;
    job_way_next = cmo_way;
    job_victim_next = 1'b0;
    job_group_first = 2'd0;
    eb_alloc = 1'b0;
    eb_alloc_line = {1'b1, c2_all ? walk_tag : c2_tag, c2_set};
    eb_alloc_set = c2_set;
    eb_alloc_way = cmo_way;
    eb_alloc_ctx = c2_ctx_reg;
    eb_alloc_cmo = 1'b1;
    eb_fill = 1'b0;
    victim_done = {Mshrs{1'b0}};
    victim_start = {Mshrs{1'b0}};
    alloc_valid = 1'b0;
    alloc_id = miss_mshr;
    alloc_way = victim_way;
    alloc_victim = victim_valid;
    repl_step = 1'b0;

    // done and aborted operations
    for (c = 0; c < Ctx; c = c + 1) begin
      if (op_state_reg[c*3+:3] == OpDone) begin
        op_state_next[c*3+:3] = OpIdle;
      end else if (op_state_reg[c*3+:3] == OpIdle) begin
        if (rq_valid[c]) begin
          op_state_next[c*3+:3] = OpAsk;
          op_fault_next[c] = 1'b0;
          op_set_next[c*SetW+:SetW] = {SetW{1'b0}};
        end
      end else if (!rq_valid[c] && op_state_reg[c*3+:3] != OpWrite) begin
        op_state_next[c*3+:3] = OpIdle;
      end
    end

    // c1 grants
    if (c1_pick) begin
      if (pick_drain) begin
        dr_state_next[pick_ctx*3+:3] = DrC2;
      end else begin
        op_state_next[pick_ctx*3+:3] = OpC2;
      end
    end

    // victim start samples and clears the way's bits
    if (c1_victim) begin
      victim_start[victim_id] = 1'b1;
      valid_next[{victim_set, victim_slot}] = 1'b0;
      dirty_next[{victim_set, victim_slot}] = 1'b0;
      if (victim_dirty) begin
        job_start = 1'b1;
        job_set_next = victim_set;
        job_way_next = victim_slot;
        job_victim_next = 1'b1;
        job_group_first = 2'd1;
        eb_alloc = 1'b1;
        eb_alloc_line = {1'b1, victim_tag, victim_set};
        eb_alloc_set = victim_set;
        eb_alloc_way = victim_slot;
        eb_alloc_ctx = victim_ctx;
        eb_alloc_cmo = 1'b0;
      end else begin
        victim_done[victim_id] = 1'b1;
      end
    end

    // a flushed line stays valid until its last group is read, so that no
    // refill can take the way while the write-back still reads it
    if (c1_job && job_group_reg == 2'd3 && job_flush_reg) begin
      valid_next[{job_set_reg, job_way_reg}] = 1'b0;
    end

    // pending write
    if (c1_write) begin
      dirty_next[{pw_addr_reg[12:6], pw_way_reg}] = 1'b1;
      if (pw_sc_reg) begin
        op_state_next[pw_ctx_reg*3+:3]   = OpDone;
        op_rdata_next[pw_ctx_reg*32+:32] = 32'd0;
      end else begin
        drain_written[pw_ctx_reg] = 1'b1;
        dr_state_next[pw_ctx_reg*3+:3] = DrIdle;
      end
    end

    // write-back read in c2
    if (c2_src_reg == SrcJob) begin
      eb_fill = 1'b1;
      if (c2_last_reg && c2_victim_reg) begin
        victim_done[c2_mshr_reg] = 1'b1;
      end
    end

    // operation in c2
    if (c2_op) begin
      case (op_kind)
        `DKD_DC_RQ_LOAD, `DKD_DC_RQ_SC: begin
          if (c2_hit) begin
            if (op_kind == `DKD_DC_RQ_LOAD) begin
              op_state_next[c2_ctx_reg*3+:3]   = OpDone;
              op_rdata_next[c2_ctx_reg*32+:32] = c2_hit_word;
            end else if (rq_resv[c2_ctx_reg]) begin
              op_state_next[c2_ctx_reg*3+:3] = OpWrite;
              pw_set = 1'b1;
              pw_sc_next = 1'b1;
              pw_data_next = rq_wdata[c2_ctx_reg*32+:32];
            end else begin
              op_state_next[c2_ctx_reg*3+:3]   = OpDone;
              op_rdata_next[c2_ctx_reg*32+:32] = 32'd1;
            end
          end else if (miss_retry) begin
            op_state_next[c2_ctx_reg*3+:3] = OpAsk;
          end else if (miss_join || miss_alloc) begin
            op_state_next[c2_ctx_reg*3+:3] = OpMshr;
            op_mshr_next[c2_ctx_reg*MshrW+:MshrW] = miss_mshr;
            alloc_valid = miss_alloc;
          end else begin
            op_state_next[c2_ctx_reg*3+:3] = OpAny;
          end
        end
        `DKD_DC_RQ_INVALALL: begin
          valid_next = {Sets * Ways{1'b0}};
          dirty_next = {Sets * Ways{1'b0}};
          op_state_next[c2_ctx_reg*3+:3] = OpDone;
        end
        `DKD_DC_RQ_CLEANALL, `DKD_DC_RQ_FLUSHALL: begin
          if (walk_none) begin
            if (c2_set == LastSet) begin
              op_state_next[c2_ctx_reg*3+:3] = OpDone;
            end else begin
              op_state_next[c2_ctx_reg*3+:3] = OpAsk;
              op_set_next[c2_ctx_reg*SetW+:SetW] = c2_set + 1'b1;
            end
          end else begin
            op_state_next[c2_ctx_reg*3+:3] = OpAsk;
            if (!cmo_dirty) begin
              valid_next[{c2_set, cmo_way}] = 1'b0;
            end else if (cmo_can_start) begin
              job_start = 1'b1;
              eb_alloc = 1'b1;
              dirty_next[{c2_set, cmo_way}] = 1'b0;
            end
          end
        end
        default: begin
          // clean, invalidate or flush one line. a line whose write-back is
          // unanswered retries, also when it is no longer in the cache
          if (line_busy) begin
            if (line_finishing) begin
              op_state_next[c2_ctx_reg*3+:3] = OpAsk;
            end else begin
              op_state_next[c2_ctx_reg*3+:3] = OpMshr;
              op_mshr_next[c2_ctx_reg*MshrW+:MshrW] = line_mshr;
            end
          end else if (cmo_line_in_eb) begin
            op_state_next[c2_ctx_reg*3+:3] = OpAsk;
          end else if (!c2_hit) begin
            op_state_next[c2_ctx_reg*3+:3] = OpDone;
          end else if (op_kind == `DKD_DC_RQ_INVAL) begin
            valid_next[{c2_set, c2_hit_way}] = 1'b0;
            dirty_next[{c2_set, c2_hit_way}] = 1'b0;
            op_state_next[c2_ctx_reg*3+:3]   = OpDone;
          end else if (!c2_hit_dirty) begin
            if (cmo_flush) begin
              valid_next[{c2_set, c2_hit_way}] = 1'b0;
            end
            op_state_next[c2_ctx_reg*3+:3] = clash ? OpAsk : OpDone;
          end else if (cmo_can_start) begin
            job_start = 1'b1;
            eb_alloc = 1'b1;
            dirty_next[{c2_set, c2_hit_way}] = 1'b0;
            op_state_next[c2_ctx_reg*3+:3] = OpDone;
          end else begin
            op_state_next[c2_ctx_reg*3+:3] = OpAsk;
          end
        end
      endcase
    end

    // drain in c2
    if (c2_drain) begin
      if (c2_hit) begin
        dr_state_next[c2_ctx_reg*3+:3] = DrWrite;
        pw_set = 1'b1;
      end else if (miss_retry) begin
        dr_state_next[c2_ctx_reg*3+:3] = DrIdle;
      end else if (miss_join || miss_alloc) begin
        dr_state_next[c2_ctx_reg*3+:3] = DrMshr;
        dr_mshr_next[c2_ctx_reg*MshrW+:MshrW] = miss_mshr;
        alloc_valid = miss_alloc;
      end else begin
        dr_state_next[c2_ctx_reg*3+:3] = DrAny;
      end
    end

    if (alloc_valid) begin
      repl_step = &c2_valid;
    end

    // refill end, the line becomes valid and the waiters retry
    if (c1_beat && line_beat_last) begin
      valid_next[{beat_set, beat_way}] = ~fill_err;
      dirty_next[{beat_set, beat_way}] = 1'b0;
    end
    if (fill_valid) begin
      for (c = 0; c < Ctx; c = c + 1) begin
        if ((op_state_reg[c*3+:3] == OpMshr && op_mshr_reg[c*MshrW+:MshrW] == fill_id) ||
            op_state_reg[c*3+:3] == OpAny) begin
          if (fill_err && op_state_reg[c*3+:3] == OpMshr &&
              rq_kind[c*RqW+:RqW] == `DKD_DC_RQ_LOAD) begin
            op_state_next[c*3+:3] = OpDone;
            op_fault_next[c] = 1'b1;
            op_rdata_next[c*32+:32] = 32'd0;
          end else if (fill_err && op_state_reg[c*3+:3] == OpMshr &&
                       rq_kind[c*RqW+:RqW] == `DKD_DC_RQ_SC) begin
            op_state_next[c*3+:3]   = OpDone;
            op_rdata_next[c*32+:32] = 32'd1;
          end else if (rq_valid[c]) begin
            op_state_next[c*3+:3] = OpAsk;
          end
        end
        if ((dr_state_reg[c*3+:3] == DrMshr && dr_mshr_reg[c*MshrW+:MshrW] == fill_id) ||
            dr_state_reg[c*3+:3] == DrAny) begin
          if (fill_err && dr_state_reg[c*3+:3] == DrMshr) begin
            dr_state_next[c*3+:3] = DrDrop;
          end else begin
            dr_state_next[c*3+:3] = DrIdle;
          end
        end
      end
    end

    // a dropped drain leaves the store buffer with its report
    for (c = 0; c < Ctx; c = c + 1) begin
      if (drain_dropped[c]) begin
        dr_state_next[c*3+:3] = DrIdle;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Sets * Ways{1'b0}};
      dirty_reg <= {Sets * Ways{1'b0}};
      repl_reg <= {WayW{1'b0}};
      op_state_reg <= {Ctx * 3{1'b0}};
      op_fault_reg <= {Ctx{1'b0}};
      dr_state_reg <= {Ctx * 3{1'b0}};
      pw_valid_reg <= 1'b0;
      job_valid_reg <= 1'b0;
      c2_src_reg <= SrcNone;
    end else begin
      valid_reg <= valid_next;
      dirty_reg <= dirty_next;
      if (repl_step) begin
        repl_reg <= repl_reg + 1'b1;
      end
      op_state_reg <= op_state_next;
      op_fault_reg <= op_fault_next;
      dr_state_reg <= dr_state_next;
      if (pw_set) begin
        pw_valid_reg <= 1'b1;
      end else if (c1_write) begin
        pw_valid_reg <= 1'b0;
      end
      if (job_start) begin
        job_valid_reg <= 1'b1;
      end else if (c1_job && job_group_reg == 2'd3) begin
        job_valid_reg <= 1'b0;
      end
      if (c1_beat || c1_write) begin
        c2_src_reg <= SrcNone;
      end else if (c1_load) begin
        c2_src_reg <= SrcLoad;
      end else if (c1_job || (c1_victim && victim_dirty)) begin
        c2_src_reg <= SrcJob;
      end else if (c1_pick) begin
        c2_src_reg <= pick_drain ? SrcDrain : SrcOp;
      end else begin
        c2_src_reg <= SrcNone;
      end
    end
  end

  always @(posedge clk) begin
    op_mshr_reg  <= op_mshr_next;
    op_set_reg   <= op_set_next;
    op_rdata_reg <= op_rdata_next;
    dr_mshr_reg  <= dr_mshr_next;
    if (pw_set) begin
      pw_sc_reg   <= pw_sc_next;
      pw_ctx_reg  <= c2_ctx_reg;
      pw_addr_reg <= c2_addr_reg[31:2];
      pw_way_reg  <= pw_way_next;
      pw_data_reg <= pw_data_next;
    end
    if (job_start) begin
      job_set_reg <= job_set_next;
      job_way_reg <= job_way_next;
      job_group_reg <= job_group_first;
      job_eb_reg <= eb_free_id;
      job_victim_reg <= job_victim_next;
      job_flush_reg <= cmo_flush & ~job_victim_next;
      job_mshr_reg <= victim_id;
    end else if (c1_job) begin
      job_group_reg <= job_group_reg + 1'b1;
    end
    c2_ctx_reg <= c1_load ? lk_ctx : pick_ctx;
    c2_addr_reg <= look_addr[31:2];
    c2_kind_reg <= pick_drain ? `DKD_DC_RQ_LOAD : pick_kind;
    c2_group_reg <= c1_job ? job_group_reg : 2'd0;
    c2_way_reg <= c1_job ? job_way_reg : victim_slot;
    c2_eb_reg <= c1_job ? job_eb_reg : eb_free_id;
    c2_last_reg <= c1_job && (job_group_reg == 2'd3);
    c2_victim_reg <= c1_job ? job_victim_reg : 1'b1;
    c2_mshr_reg <= c1_job ? job_mshr_reg : victim_id;
  end

  dkd_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_id        (alloc_id),
      .alloc_line      (c2_line),
      .alloc_way       (alloc_way),
      .alloc_ctx       (c2_ctx_reg),
      .alloc_victim    (alloc_victim),
      .alloc_row       (alloc_row),
      .mshr_busy       (mshr_busy),
      .mshr_line       (mshr_line),
      .mshr_way        (mshr_way),
      .mshr_row        (mshr_row),
      .mshr_ctx        (mshr_ctx),
      .victim_req      (victim_req),
      .victim_start    (victim_start),
      .victim_done     (victim_done),
      .fill_valid      (fill_valid),
      .fill_id         (fill_id),
      .fill_err        (fill_err),
      .eb_free_any     (eb_free_any),
      .eb_free_id      (eb_free_id),
      .eb_alloc        (eb_alloc),
      .eb_alloc_line   (eb_alloc_line),
      .eb_alloc_set    (eb_alloc_set),
      .eb_alloc_way    (eb_alloc_way),
      .eb_alloc_ctx    (eb_alloc_ctx),
      .eb_alloc_cmo    (eb_alloc_cmo),
      .eb_fill         (eb_fill),
      .eb_fill_id      (c2_eb_reg),
      .eb_fill_group   (c2_group_reg),
      .eb_fill_data    (eb_fill_data),
      .clash_set       (clash_set),
      .clash_way       (clash_way),
      .clash           (clash),
      .cmo_line        (c2_line),
      .cmo_line_in_eb  (cmo_line_in_eb),
      .wb_busy         (wb_busy),
      .dc_rd_valid     (dc_rd_valid),
      .dc_rd_ready     (dc_rd_ready),
      .dc_rd_mshr      (dc_rd_mshr),
      .dc_rd_addr      (dc_rd_addr),
      .line_beat_valid (line_beat_valid),
      .line_beat_id    (line_beat_id),
      .line_beat_err   (line_beat_err),
      .line_beat_last  (line_beat_last),
      .dc_wb_valid     (dc_wb_valid),
      .dc_wb_ready     (dc_wb_ready),
      .dc_wb_tag       (dc_wb_tag),
      .dc_wb_addr      (dc_wb_addr),
      .dc_wb_data      (dc_wb_data),
      .dc_wb_resp_valid(dc_wb_resp_valid),
      .dc_wb_resp_tag  (dc_wb_resp_tag),
      .dc_wb_resp_err  (dc_wb_resp_err),
      .err_valid       (wb_err_valid),
      .err_taken       (wb_err_taken),
      .err_ctx         (wb_err_ctx),
      .err_addr        (wb_err_addr)
  );

  // outputs
  genvar g;

  assign lk_hit   = (c2_src_reg == SrcLoad) && c2_hit;
  assign lk_rdata = c2_hit_word;

  generate
    for (g = 0; g < Ctx; g = g + 1) begin : g_out
      assign rq_done[g] = (op_state_reg[g*3+:3] == OpDone);
    end
  endgenerate

  assign rq_rdata = op_rdata_reg;
  assign rq_fault = op_fault_reg;
  assign sd_done  = drain_written;
  assign sd_drop  = drain_dropped;

  assign cw_valid = c1_write;
  assign cw_ctx   = pw_ctx_reg;
  assign cw_addr  = pw_addr_reg[31:4];


endmodule
