`include "dkd_defs.vh"

module dkd_lsu (
    input wire clk,
    input wire rst_n,

    input wire [`DKD_CTX_W-1:0] primary_ctx,
    input wire                  primary_valid,

    // ex1 request
    input wire                  ls_valid,
    input wire [`DKD_CTX_W-1:0] ls_ctx,
    input wire [`DKD_SEQ_W-1:0] ls_seq,
    input wire [ `DKD_OP_W-1:0] ls_op,
    input wire                  ls_cmo,
    input wire [          31:0] ls_base,
    input wire [          31:0] ls_imm,
    input wire [          31:0] ls_wdata,
    input wire                  ls_primary,

    // protection of the ex2 access, watchpoints of the ex1 access
    output wire [             `DKD_MPU_ADDR] mpu_data_addr,
    input  wire [             `DKD_NCTX-1:0] mpu_load_fault,
    input  wire [             `DKD_NCTX-1:0] mpu_store_fault,
    input  wire [       `DKD_DBG_NWP*30-1:0] wp_addr,
    input  wire [`DKD_DBG_NWP*`DKD_NCTX-1:0] wp_mask,
    input  wire [          `DKD_DBG_NWP-1:0] wp_load,
    input  wire [          `DKD_DBG_NWP-1:0] wp_store,
    input  wire [             `DKD_NCTX-1:0] trig_skip,
    input  wire [  `DKD_NCTX*`DKD_SEQ_W-1:0] trig_skip_seq,

    // ex2 response
    output wire                    ls_ex2_valid,
    output wire                    ls_ex2_done,
    output wire [            31:0] ls_ex2_rdata,
    output wire                    ls_ex2_wait,
    output wire                    ls_ex2_fault,
    output wire [`DKD_CAUSE_W-1:0] ls_ex2_cause,
    output wire [            31:0] ls_ex2_tval,

    // completion at wb
    output wire [             `DKD_NCTX-1:0] ls_wb_done,
    output wire [          `DKD_NCTX*32-1:0] ls_wb_rdata,
    output wire [             `DKD_NCTX-1:0] ls_wb_fault,
    output wire [`DKD_NCTX*`DKD_CAUSE_W-1:0] ls_wb_cause,
    output wire [          `DKD_NCTX*32-1:0] ls_wb_tval,
    output wire [             `DKD_NCTX-1:0] ls_wb_irrevocable,
    input  wire [             `DKD_NCTX-1:0] ls_wb_go,
    output wire                              ls_wb_retry,

    // commit and flush
    input wire [           `DKD_NCTX-1:0] cm_valid,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input wire [           `DKD_NCTX-1:0] resv_drop,

    // store buffer status
    output wire [`DKD_NCTX*3-1:0] sb_free_cnt,
    output wire [  `DKD_NCTX-1:0] sb_empty,
    output wire [  `DKD_NCTX-1:0] dev_wr_idle,

    // device reads
    output wire                  dr_valid,
    input  wire                  dr_ready,
    output wire [`DKD_CTX_W-1:0] dr_ctx,
    output wire                  dr_primary,
    output wire [          31:0] dr_addr,
    output wire [           1:0] dr_size,
    input  wire                  drr_valid,
    input  wire [`DKD_CTX_W-1:0] drr_ctx,
    input  wire [          31:0] drr_data,
    input  wire                  drr_err,

    // device writes
    output wire                  dw_valid,
    input  wire                  dw_ready,
    output wire [`DKD_CTX_W-1:0] dw_ctx,
    output wire [          31:0] dw_addr,
    output wire [           1:0] dw_size,
    output wire [          31:0] dw_data,
    output wire [           3:0] dw_strb,
    input  wire                  dwr_valid,
    input  wire [`DKD_CTX_W-1:0] dwr_ctx,
    input  wire                  dwr_err,

    // system registers
    output wire                   sr_valid,
    input  wire                   sr_ready,
    output wire                   sr_write,
    output wire [`DKD_SYS_AW-1:0] sr_addr,
    output wire [           31:0] sr_wdata,
    output wire [            3:0] sr_strb,
    input  wire                   sr_rvalid,
    input  wire [           31:0] sr_rdata,
    input  wire                   sr_err,

    // d-tcm dma
    input  wire                    dtcm_dma_req,
    output wire                    dtcm_dma_gnt,
    input  wire                    dtcm_dma_we,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_dma_addr,
    input  wire [            31:0] dtcm_dma_wdata,
    input  wire [             3:0] dtcm_dma_wstrb,
    output wire                    dtcm_dma_rvalid,
    output wire [            31:0] dtcm_dma_rdata,
    output wire                    dtcm_dma_wdone,
    output wire                    dtcm_dma_rerr,
    output wire                    dtcm_dma_werr,

    // d-tcm error checking control and report
    input  wire                    dtcm_ecc_en,
    input  wire                    dtcm_inject_arm,
    input  wire                    dtcm_inject_double,
    output wire                    dtcm_inject_done,
    input  wire                    dtcm_walk_start,
    output wire                    dtcm_walk_busy,
    output wire [             2:0] dtcm_ecc_corr_count,
    output wire                    dtcm_ecc_uncorr,
    output wire [`DKD_DTCM_AW-1:2] dtcm_ecc_addr,

    // d-cache refills and write-backs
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
    input  wire         dc_wb_resp_err,

    // bus write error
    output wire                  buserr_set,
    output wire [`DKD_CTX_W-1:0] buserr_ctx,
    output wire [          31:0] buserr_addr
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer TcmAw = `DKD_DTCM_AW;
  localparam integer WordW = TcmAw - 2;
  localparam integer GranW = 28;
  localparam integer RqW = `DKD_DC_RQ_W;
  localparam integer CheckW = `DKD_ECC_D_CHECK_W;

  // region codes, bit 1 marks the device-like regions
  localparam [1:0] RegionTcm = 2'b00;
  localparam [1:0] RegionCache = 2'b01;
  localparam [1:0] RegionSys = 2'b10;
  localparam [1:0] RegionDev = 2'b11;

  localparam [3:0] FullStrb = 4'hF;

  localparam [31:0] DtcmBase = `DKD_DTCM_BASE;
  localparam [31:0] SysBase = `DKD_SYS_BASE;
  localparam [31:0] DevBase = `DKD_DEV_BASE;

  `include "dkd_ctx_pick.vh"
  `include "dkd_seq.vh"

  // every region is at least 64 KB, so the upper half decides
  function automatic [1:0] region_of;
    input [31:16] address;
    begin
      if (address[31:TcmAw] == DtcmBase[31:TcmAw]) begin
        region_of = RegionTcm;
      end else if (address[31:`DKD_SYS_AW] == SysBase[31:`DKD_SYS_AW]) begin
        region_of = RegionSys;
      end else if (address[31:`DKD_DEV_AW] == DevBase[31:`DKD_DEV_AW]) begin
        region_of = RegionDev;
      end else begin
        region_of = RegionCache;
      end
    end
  endfunction

  wire [Ctx-1:0] primary_mask = primary_valid ? ({{(Ctx - 1) {1'b0}}, 1'b1} << primary_ctx) : {Ctx{1'b0}};

  // access stages
  wire [31:2] ex1_word_addr;
  wire ex1_lr;
  wire ld_valid;
  wire ld_gnt;
  wire [31:0] ld_rdata;
  wire ld_ecc_corr;
  wire ld_ecc_uncorr;
  wire lk_valid;
  wire lk_gnt;
  wire lk_hit;
  wire [31:0] lk_rdata;
  wire [Ctx-1:0] fwd_hit;
  wire [Ctx-1:0] fwd_full;
  wire [Ctx*32-1:0] fwd_data;
  wire [CtxW-1:0] ex2_ctx;
  wire [SeqW-1:0] ex2_seq;
  wire [`DKD_OP_W-1:0] ex2_op;
  wire [31:0] ex2_addr;
  wire [1:0] ex2_region;
  wire [1:0] ex2_size;
  wire [3:0] ex2_strb;
  wire [31:0] ex2_lanes;
  wire ex2_push;
  wire ex2_claim;
  wire ex2_start;
  wire ex2_load_wait;
  wire ex2_io_wait;
  wire ex2_sc_wait;
  wire ex2_fence_wait;
  wire ex2_cache_wait;
  wire [RqW-1:0] ex2_cache_kind;
  wire ex2_lr_set;
  wire ex2_lr_tcm;
  wire wb_retry;
  wire wb_retry_uncorr;
  wire [CtxW-1:0] wb_ctx;
  wire [SeqW-1:0] wb_seq;
  wire [`DKD_OP_W-1:0] wb_op;
  wire [31:0] wb_addr;
  wire [3:0] wb_strb;

  dkd_lsu_ex u_ex (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_valid       (ls_valid),
      .ls_ctx         (ls_ctx),
      .ls_seq         (ls_seq),
      .ls_op          (ls_op),
      .ls_cmo         (ls_cmo),
      .ls_base        (ls_base),
      .ls_imm         (ls_imm),
      .ls_wdata       (ls_wdata),
      .mpu_data_addr  (mpu_data_addr),
      .mpu_load_fault (mpu_load_fault),
      .mpu_store_fault(mpu_store_fault),
      .wp_addr        (wp_addr),
      .wp_mask        (wp_mask),
      .wp_load        (wp_load),
      .wp_store       (wp_store),
      .trig_skip      (trig_skip),
      .trig_skip_seq  (trig_skip_seq),
      .fl_kill_all    (fl_kill_all),
      .fl_kill_young  (fl_kill_young),
      .fl_seq         (fl_seq),
      .ex1_word_addr  (ex1_word_addr),
      .ex1_lr         (ex1_lr),
      .ld_valid       (ld_valid),
      .ld_gnt         (ld_gnt),
      .ld_rdata       (ld_rdata),
      .ld_ecc_corr    (ld_ecc_corr),
      .ld_ecc_uncorr  (ld_ecc_uncorr),
      .lk_valid       (lk_valid),
      .lk_gnt         (lk_gnt),
      .lk_hit         (lk_hit),
      .lk_rdata       (lk_rdata),
      .fwd_hit        (fwd_hit),
      .fwd_full       (fwd_full),
      .fwd_data       (fwd_data),
      .ls_ex2_valid   (ls_ex2_valid),
      .ls_ex2_done    (ls_ex2_done),
      .ls_ex2_rdata   (ls_ex2_rdata),
      .ls_ex2_wait    (ls_ex2_wait),
      .ls_ex2_fault   (ls_ex2_fault),
      .ls_ex2_cause   (ls_ex2_cause),
      .ls_ex2_tval    (ls_ex2_tval),
      .ex2_ctx        (ex2_ctx),
      .ex2_seq        (ex2_seq),
      .ex2_op         (ex2_op),
      .ex2_addr       (ex2_addr),
      .ex2_region     (ex2_region),
      .ex2_size       (ex2_size),
      .ex2_strb       (ex2_strb),
      .ex2_lanes      (ex2_lanes),
      .ex2_push       (ex2_push),
      .ex2_claim      (ex2_claim),
      .ex2_start      (ex2_start),
      .ex2_load_wait  (ex2_load_wait),
      .ex2_io_wait    (ex2_io_wait),
      .ex2_sc_wait    (ex2_sc_wait),
      .ex2_fence_wait (ex2_fence_wait),
      .ex2_cache_wait (ex2_cache_wait),
      .ex2_cache_kind (ex2_cache_kind),
      .ex2_lr_set     (ex2_lr_set),
      .ex2_lr_tcm     (ex2_lr_tcm),
      .wb_retry       (wb_retry),
      .wb_retry_uncorr(wb_retry_uncorr),
      .wb_ctx         (wb_ctx),
      .wb_seq         (wb_seq),
      .wb_op          (wb_op),
      .wb_addr        (wb_addr),
      .wb_strb        (wb_strb)
  );

  // check bits of a whole-word store or sc.w, kept with the entry so that no
  // encoder sits between the drain registers and the d-tcm macros
  wire [CheckW-1:0] ex2_check;

  dkd_ecc39_enc u_ex2_enc (
      .data (ex2_lanes),
      .check(ex2_check)
  );

  // a load retried from wb takes the wait record of its context
  wire wb_kill = fl_kill_all[wb_ctx] | (fl_kill_young[wb_ctx] & younger(
      wb_seq, fl_seq[wb_ctx*SeqW+:SeqW]
  ));
  wire wb_start = wb_retry & ~wb_kill;

  assign ls_wb_retry = wb_retry;

  // per context store buffer and waiting operation
  wire [Ctx-1:0] head_valid;
  wire [Ctx*2-1:0] head_region;
  wire [Ctx*32-1:0] head_addr;
  wire [Ctx*32-1:0] head_data;
  wire [Ctx*4-1:0] head_strb;
  wire [Ctx*2-1:0] head_size;
  wire [Ctx*CheckW-1:0] head_check;
  wire [Ctx-1:0] sb_pop;
  wire [Ctx-1:0] sb_overlap;
  wire [Ctx-1:0] sb_cm_any;
  wire [Ctx-1:0] sb_cm_io;
  wire [Ctx*3-1:0] stbuf_free;

  wire [Ctx*`DKD_OP_W-1:0] wait_op;
  wire [Ctx*32-1:0] wait_addr;
  wire [Ctx*4-1:0] wait_strb;
  wire [Ctx*32-1:0] wait_wdata;
  wire [Ctx*CheckW-1:0] wait_check;
  wire [Ctx-1:0] wait_rl_req;
  wire [Ctx-1:0] wait_io_req;
  wire [Ctx-1:0] wait_sc_req;
  wire [Ctx-1:0] wait_resv_set;
  wire [Ctx-1:0] wait_resv_late;
  wire [Ctx-1:0] wait_resv_clear;
  wire [Ctx*SeqW-1:0] wait_seq;
  wire [Ctx-1:0] wait_fault;

  wire [Ctx-1:0] rl_pick;
  wire rl_gnt;
  wire [31:0] rl_rdata;
  wire [31:0] rl_rdata_fixed;
  wire rl_ecc_corr;
  wire rl_ecc_uncorr;
  wire [Ctx-1:0] io_pick;
  wire [Ctx-1:0] io_accept;
  wire [Ctx-1:0] io_resp;
  wire [Ctx*32-1:0] io_rdata;
  wire [Ctx-1:0] io_err;
  wire [Ctx-1:0] wr_done;
  wire [Ctx-1:0] wr_drop;
  wire [Ctx-1:0] stbuf_empty;
  reg [Ctx-1:0] drop_pend_reg;
  wire [Ctx-1:0] resv_ok;
  wire [Ctx-1:0] io_pop;

  wire [Ctx-1:0] rq_valid;
  wire [Ctx*RqW-1:0] rq_kind;
  wire [Ctx-1:0] rq_done;
  wire [Ctx*32-1:0] rq_rdata;
  wire [Ctx-1:0] rq_fault;
  wire [Ctx-1:0] sd_done;
  wire [Ctx-1:0] sd_drop;
  wire [Ctx-1:0] dc_wb_busy;
  wire cw_valid;
  wire [CtxW-1:0] cw_ctx;
  wire [31:4] cw_addr;

  genvar c;
  generate
    for (c = 0; c < Ctx; c = c + 1) begin : g_ctx
      dkd_stbuf u_stbuf (
          .clk          (clk),
          .rst_n        (rst_n),
          .push         (ex2_push && (ex2_ctx == c)),
          .push_seq     (ex2_seq),
          .push_region  (ex2_region),
          .push_addr    (ex2_addr),
          .push_data    (ex2_lanes),
          .push_strb    (ex2_strb),
          .push_size    (ex2_size),
          .push_check   (ex2_check),
          .cm_valid     (cm_valid[c]),
          .cm_seq       (cm_seq[c*SeqW+:SeqW]),
          .fl_kill_all  (fl_kill_all[c]),
          .fl_kill_young(fl_kill_young[c]),
          .fl_seq       (fl_seq[c*SeqW+:SeqW]),
          .pop          (sb_pop[c]),
          .head_valid   (head_valid[c]),
          .head_region  (head_region[c*2+:2]),
          .head_addr    (head_addr[c*32+:32]),
          .head_data    (head_data[c*32+:32]),
          .head_strb    (head_strb[c*4+:4]),
          .head_size    (head_size[c*2+:2]),
          .head_check   (head_check[c*CheckW+:CheckW]),
          .fwd_addr     (ex2_addr[31:2]),
          .fwd_strb     (ex2_strb),
          .fwd_hit      (fwd_hit[c]),
          .fwd_full     (fwd_full[c]),
          .fwd_data     (fwd_data[c*32+:32]),
          .wait_addr    (wait_addr[c*32+2+:30]),
          .wait_strb    (wait_strb[c*4+:4]),
          .wait_overlap (sb_overlap[c]),
          .free_cnt     (stbuf_free[c*3+:3]),
          .empty        (stbuf_empty[c]),
          .cm_any       (sb_cm_any[c]),
          .cm_io        (sb_cm_io[c])
      );

      // the load at wb belongs to the oldest packet of its context, so a
      // younger operation of the context in ex2 is flushed in the same cycle
      wire wb_here = wb_start && (wb_ctx == c);

      dkd_lsu_wait u_wait (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (wb_here || (ex2_start && (ex2_ctx == c))),
          .start_load    (wb_here ? ~wb_retry_uncorr : ex2_load_wait),
          .start_io      (ex2_io_wait && !wb_here),
          .start_sc      (ex2_sc_wait && !wb_here),
          .start_fence   (ex2_fence_wait && !wb_here),
          .start_cache   (ex2_cache_wait && !wb_here),
          .start_uncorr  (wb_here && wb_retry_uncorr),
          .start_kind    (ex2_cache_kind),
          .start_seq     (wb_here ? wb_seq : ex2_seq),
          .start_op      (wb_here ? wb_op : ex2_op),
          .start_addr    (wb_here ? wb_addr : ex2_addr),
          .start_strb    (wb_here ? wb_strb : ex2_strb),
          .start_wdata   (ex2_lanes),
          .start_check   (ex2_check),
          .fl_kill_all   (fl_kill_all[c]),
          .fl_kill_young (fl_kill_young[c]),
          .fl_seq        (fl_seq[c*SeqW+:SeqW]),
          .go            (ls_wb_go[c]),
          .sb_cm_any     (sb_cm_any[c]),
          .sb_cm_io      (sb_cm_io[c]),
          .sb_overlap    (sb_overlap[c]),
          .dev_idle      (dev_wr_idle[c]),
          .wb_idle       (~dc_wb_busy[c] & ~drop_pend_reg[c]),
          .resv_ok       (resv_ok[c]),
          .rl_req        (wait_rl_req[c]),
          .rl_gnt        (rl_gnt && rl_pick[c]),
          .rl_rdata      (rl_rdata),
          .rl_rdata_fixed(rl_rdata_fixed),
          .rl_ecc_corr   (rl_ecc_corr),
          .rl_ecc_uncorr (rl_ecc_uncorr),
          .io_req        (wait_io_req[c]),
          .io_pick       (io_pick[c]),
          .io_accept     (io_accept[c]),
          .io_resp       (io_resp[c]),
          .io_rdata      (io_rdata[c*32+:32]),
          .io_err        (io_err[c]),
          .sc_req        (wait_sc_req[c]),
          .sc_done       (wr_done[c] && wait_sc_req[c]),
          .dc_req        (rq_valid[c]),
          .dc_kind       (rq_kind[c*RqW+:RqW]),
          .dc_done       (rq_done[c]),
          .dc_rdata      (rq_rdata[c*32+:32]),
          .dc_fault      (rq_fault[c]),
          .op            (wait_op[c*`DKD_OP_W+:`DKD_OP_W]),
          .addr          (wait_addr[c*32+:32]),
          .strb          (wait_strb[c*4+:4]),
          .wdata         (wait_wdata[c*32+:32]),
          .check         (wait_check[c*CheckW+:CheckW]),
          .resv_set      (wait_resv_set[c]),
          .resv_late     (wait_resv_late[c]),
          .resv_clear    (wait_resv_clear[c]),
          .seq           (wait_seq[c*SeqW+:SeqW]),
          .done          (ls_wb_done[c]),
          .rdata         (ls_wb_rdata[c*32+:32]),
          .fault         (wait_fault[c]),
          .irrevocable   (ls_wb_irrevocable[c])
      );

      // the store in ex2 takes its entry at the end of this cycle, and issue
      // counts only the stores still in rd and ex1
      wire ex2_store_here = ex2_claim && (ex2_ctx == c);
      wire [2:0] free_here = stbuf_free[c*3+:3];
      assign sb_free_cnt[c*3+:3] = (ex2_store_here && (free_here != 3'd0)) ? free_here - 3'd1 : free_here;

      assign sb_empty[c] = stbuf_empty[c] & ~drop_pend_reg[c];

      assign ls_wb_fault[c] = wait_fault[c];
      assign ls_wb_cause[c*CauseW+:CauseW] = wait_fault[c] ? `DKD_EXC_LOAD_FAULT : {CauseW{1'b0}};
      assign ls_wb_tval[c*32+:32] = wait_fault[c] ? wait_addr[c*32+:32] : 32'd0;
    end
  endgenerate

  // d-tcm drain ports, sc borrows its own context's port. A context's drain
  // waits while its last dropped store is not yet reported.
  reg [Ctx-1:0] wr_valid;
  reg [Ctx*WordW-1:0] wr_addr;
  reg [Ctx*32-1:0] wr_data;
  reg [Ctx*4-1:0] wr_strb;
  reg [Ctx*CheckW-1:0] wr_check;
  integer i;

  always @* begin
    for (i = 0; i < Ctx; i = i + 1) begin
      if (wait_sc_req[i]) begin
        wr_valid[i] = 1'b1;
        wr_addr[i*WordW+:WordW] = wait_addr[i*32+2+:WordW];
        wr_data[i*32+:32] = wait_wdata[i*32+:32];
        wr_strb[i*4+:4] = FullStrb;
        wr_check[i*CheckW+:CheckW] = wait_check[i*CheckW+:CheckW];
      end else begin
        wr_valid[i] = head_valid[i] & (head_region[i*2+:2] == RegionTcm) & ~drop_pend_reg[i];
        wr_addr[i*WordW+:WordW] = head_addr[i*32+2+:WordW];
        wr_data[i*32+:32] = head_data[i*32+:32];
        wr_strb[i*4+:4] = head_strb[i*4+:4];
        wr_check[i*CheckW+:CheckW] = head_check[i*CheckW+:CheckW];
      end
    end
  end

  // a dropped drain wrote nothing and clears no reservation
  wire [ Ctx-1:0] wr_written = wr_done & ~wr_drop;

  // retry port, one waiting load per cycle
  reg  [CtxW-1:0] rl_ptr_reg;
  assign rl_pick = pick(wait_rl_req, primary_mask, rl_ptr_reg);
  wire [CtxW-1:0] rl_ctx = encode(rl_pick);
  wire rl_valid = |wait_rl_req;
  wire rl_primary = |(rl_pick & primary_mask);

  always @(posedge clk) begin
    if (!rst_n) begin
      rl_ptr_reg <= {CtxW{1'b0}};
    end else if (rl_gnt) begin
      rl_ptr_reg <= rl_ctx + 1'b1;
    end
  end

  wire             dma_bank_write;
  wire [TcmAw-1:4] dma_bank_index;

  /* verilator lint_off PINCONNECTEMPTY */
  // the first try uses the raw word, a correction comes from the retry
  dkd_dtcm u_dtcm (
      .clk            (clk),
      .rst_n          (rst_n),
      .primary_ctx    (primary_ctx),
      .primary_valid  (primary_valid),
      .ld_valid       (ld_valid),
      .ld_primary     (ls_primary),
      .ld_addr        (ex1_word_addr[TcmAw-1:2]),
      .ld_gnt         (ld_gnt),
      .ld_rdata       (ld_rdata),
      .ld_rdata_fixed (),
      .ld_ecc_corr    (ld_ecc_corr),
      .ld_ecc_uncorr  (ld_ecc_uncorr),
      .rl_valid       (rl_valid),
      .rl_primary     (rl_primary),
      .rl_addr        (wait_addr[rl_ctx*32+2+:WordW]),
      .rl_gnt         (rl_gnt),
      .rl_rdata       (rl_rdata),
      .rl_rdata_fixed (rl_rdata_fixed),
      .rl_ecc_corr    (rl_ecc_corr),
      .rl_ecc_uncorr  (rl_ecc_uncorr),
      .wr_valid       (wr_valid),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_check       (wr_check),
      .wr_done        (wr_done),
      .wr_drop        (wr_drop),
      .dtcm_dma_req   (dtcm_dma_req),
      .dtcm_dma_gnt   (dtcm_dma_gnt),
      .dtcm_dma_we    (dtcm_dma_we),
      .dtcm_dma_addr  (dtcm_dma_addr),
      .dtcm_dma_wdata (dtcm_dma_wdata),
      .dtcm_dma_wstrb (dtcm_dma_wstrb),
      .dtcm_dma_rvalid(dtcm_dma_rvalid),
      .dtcm_dma_rdata (dtcm_dma_rdata),
      .dtcm_dma_wdone (dtcm_dma_wdone),
      .dtcm_dma_rerr  (dtcm_dma_rerr),
      .dtcm_dma_werr  (dtcm_dma_werr),
      .dma_bank_write (dma_bank_write),
      .dma_bank_index (dma_bank_index),
      .ecc_en         (dtcm_ecc_en),
      .inject_arm     (dtcm_inject_arm),
      .inject_double  (dtcm_inject_double),
      .inject_done    (dtcm_inject_done),
      .walk_start     (dtcm_walk_start),
      .walk_busy      (dtcm_walk_busy),
      .ecc_corr_count (dtcm_ecc_corr_count),
      .ecc_uncorr     (dtcm_ecc_uncorr),
      .ecc_addr       (dtcm_ecc_addr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reservations
  reg [Ctx*(TcmAw-4)-1:0] wr_index;
  reg [Ctx*GranW-1:0] wait_gran;

  always @* begin
    for (i = 0; i < Ctx; i = i + 1) begin
      wr_index[i*(TcmAw-4)+:TcmAw-4] = wr_addr[i*WordW+2+:TcmAw-4];
      wait_gran[i*GranW+:GranW] = wait_addr[i*32+4+:GranW];
    end
  end

  dkd_lsu_resv u_resv (
      .clk          (clk),
      .rst_n        (rst_n),
      .lr_read      (ld_gnt & ex1_lr),
      .lr_ctx       (ls_ctx),
      .lr_index     (ex1_word_addr[TcmAw-1:4]),
      .set_valid    (ex2_lr_set),
      .set_tcm      (ex2_lr_tcm),
      .set_ctx      (ex2_ctx),
      .set_gran     (ex2_addr[31:4]),
      .set_seq      (ex2_seq),
      .wait_set     (wait_resv_set),
      .wait_late    (wait_resv_late),
      .wait_clear   (wait_resv_clear),
      .wait_gran    (wait_gran),
      .wait_seq     (wait_seq),
      .cm_valid     (cm_valid),
      .cm_seq       (cm_seq),
      .fl_kill_all  (fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq       (fl_seq),
      .resv_drop    (resv_drop),
      .dma_write    (dma_bank_write),
      .dma_index    (dma_bank_index),
      .wr_done      (wr_written),
      .wr_index     (wr_index),
      .cw_valid     (cw_valid),
      .cw_ctx       (cw_ctx),
      .cw_addr      (cw_addr),
      .resv_ok      (resv_ok)
  );

  // d-cache
  reg [Ctx-1:0] sd_valid;
  always @* begin
    for (i = 0; i < Ctx; i = i + 1) begin
      sd_valid[i] = head_valid[i] & (head_region[i*2+:2] == RegionCache);
    end
  end

  wire dc_err_valid;
  wire dc_err_ready;
  wire [CtxW-1:0] dc_err_ctx;
  wire [31:0] dc_err_addr;

  dkd_dcache u_dcache (
      .clk             (clk),
      .rst_n           (rst_n),
      .lk_valid        (lk_valid),
      .lk_ctx          (ls_ctx),
      .lk_addr         (ex1_word_addr),
      .lk_gnt          (lk_gnt),
      .lk_hit          (lk_hit),
      .lk_rdata        (lk_rdata),
      .rq_valid        (rq_valid),
      .rq_kind         (rq_kind),
      .rq_addr         (wait_addr),
      .rq_wdata        (wait_wdata),
      .rq_resv         (resv_ok),
      .rq_done         (rq_done),
      .rq_rdata        (rq_rdata),
      .rq_fault        (rq_fault),
      .sd_valid        (sd_valid),
      .sd_addr         (head_addr),
      .sd_data         (head_data),
      .sd_strb         (head_strb),
      .sd_done         (sd_done),
      .sd_drop         (sd_drop),
      .cw_valid        (cw_valid),
      .cw_ctx          (cw_ctx),
      .cw_addr         (cw_addr),
      .wb_busy         (dc_wb_busy),
      .err_valid       (dc_err_valid),
      .err_ready       (dc_err_ready),
      .err_ctx         (dc_err_ctx),
      .err_addr        (dc_err_addr),
      .dc_rd_valid     (dc_rd_valid),
      .dc_rd_ready     (dc_rd_ready),
      .dc_rd_mshr      (dc_rd_mshr),
      .dc_rd_addr      (dc_rd_addr),
      .line_beat_valid (line_beat_valid),
      .line_beat_id    (line_beat_id),
      .line_beat_index (line_beat_index),
      .line_beat_data  (line_beat_data),
      .line_beat_err   (line_beat_err),
      .line_beat_last  (line_beat_last),
      .dc_wb_valid     (dc_wb_valid),
      .dc_wb_ready     (dc_wb_ready),
      .dc_wb_tag       (dc_wb_tag),
      .dc_wb_addr      (dc_wb_addr),
      .dc_wb_data      (dc_wb_data),
      .dc_wb_resp_valid(dc_wb_resp_valid),
      .dc_wb_resp_tag  (dc_wb_resp_tag),
      .dc_wb_resp_err  (dc_wb_resp_err)
  );

  // d-tcm drains dropped on an uncorrectable read, one report per context
  // waiting at most, reported like a dropped cacheable store
  wire io_err_set;
  wire [CtxW-1:0] io_err_ctx;
  wire [31:0] io_err_addr;

  reg [Ctx*32-1:0] drop_addr_reg;
  reg [CtxW-1:0] drop_ptr_reg;
  wire [Ctx-1:0] drop_pick = round_robin(drop_pend_reg, drop_ptr_reg);
  wire [CtxW-1:0] drop_ctx = encode(drop_pick);
  wire drop_valid = |drop_pend_reg;
  wire [Ctx-1:0] drop_taken = io_err_set ? {Ctx{1'b0}} : drop_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_pend_reg <= {Ctx{1'b0}};
      drop_ptr_reg  <= {CtxW{1'b0}};
    end else begin
      drop_pend_reg <= (drop_pend_reg & ~drop_taken) | (wr_done & wr_drop);
      if (drop_valid && !io_err_set) begin
        drop_ptr_reg <= drop_ctx + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < Ctx; i = i + 1) begin
      if (wr_done[i] && wr_drop[i]) begin
        drop_addr_reg[i*32+:32] <= head_addr[i*32+:32];
      end
    end
  end

  // bus write errors: device errors first, then dropped d-tcm drains, then the d-cache
  assign dc_err_ready = ~io_err_set & ~drop_valid;
  assign buserr_set = io_err_set | drop_valid | dc_err_valid;
  assign buserr_ctx = io_err_set ? io_err_ctx : drop_valid ? drop_ctx : dc_err_ctx;
  assign buserr_addr = io_err_set ? io_err_addr :
      drop_valid ? drop_addr_reg[drop_ctx*32+:32] : dc_err_addr;

  // device-like requests
  reg [Ctx-1:0] dev_rd_req;
  reg [Ctx-1:0] sys_rd_req;
  reg [Ctx-1:0] sys_wr_req;
  reg [Ctx-1:0] dev_wr_req;

  always @* begin
    for (i = 0; i < Ctx; i = i + 1) begin
      dev_rd_req[i] = wait_io_req[i] & (region_of(wait_addr[i*32+16+:16]) == RegionDev);
      sys_rd_req[i] = wait_io_req[i] & (region_of(wait_addr[i*32+16+:16]) == RegionSys);
      sys_wr_req[i] = head_valid[i] & (head_region[i*2+:2] == RegionSys);
      dev_wr_req[i] = head_valid[i] & (head_region[i*2+:2] == RegionDev);
    end
  end

  dkd_lsu_io u_io (
      .clk          (clk),
      .rst_n        (rst_n),
      .primary_ctx  (primary_ctx),
      .primary_valid(primary_valid),
      .dev_rd_req   (dev_rd_req),
      .sys_rd_req   (sys_rd_req),
      .dev_wr_req   (dev_wr_req),
      .sys_wr_req   (sys_wr_req),
      .wait_addr    (wait_addr),
      .wait_op      (wait_op),
      .head_addr    (head_addr),
      .head_data    (head_data),
      .head_strb    (head_strb),
      .head_size    (head_size),
      .io_pick      (io_pick),
      .io_accept    (io_accept),
      .io_resp      (io_resp),
      .io_rdata     (io_rdata),
      .io_err       (io_err),
      .io_pop       (io_pop),
      .dev_wr_idle  (dev_wr_idle),
      .dr_valid     (dr_valid),
      .dr_ready     (dr_ready),
      .dr_ctx       (dr_ctx),
      .dr_primary   (dr_primary),
      .dr_addr      (dr_addr),
      .dr_size      (dr_size),
      .drr_valid    (drr_valid),
      .drr_ctx      (drr_ctx),
      .drr_data     (drr_data),
      .drr_err      (drr_err),
      .dw_valid     (dw_valid),
      .dw_ready     (dw_ready),
      .dw_ctx       (dw_ctx),
      .dw_addr      (dw_addr),
      .dw_size      (dw_size),
      .dw_data      (dw_data),
      .dw_strb      (dw_strb),
      .dwr_valid    (dwr_valid),
      .dwr_ctx      (dwr_ctx),
      .dwr_err      (dwr_err),
      .sr_valid     (sr_valid),
      .sr_ready     (sr_ready),
      .sr_write     (sr_write),
      .sr_addr      (sr_addr),
      .sr_wdata     (sr_wdata),
      .sr_strb      (sr_strb),
      .sr_rvalid    (sr_rvalid),
      .sr_rdata     (sr_rdata),
      .sr_err       (sr_err),
      .buserr_set   (io_err_set),
      .buserr_ctx   (io_err_ctx),
      .buserr_addr  (io_err_addr)
  );

  assign sb_pop = (wr_done & ~wait_sc_req) | io_pop | sd_done | sd_drop;

endmodule
