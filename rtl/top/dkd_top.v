`include "dkd_defs.vh"

module dkd_top (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] boot_addr,
    input wire        boot_run,
    input wire [63:0] irq_src,

    // axi4 master, 128 bits
    output wire [ `DKD_MAXI_IDW-1:0] m_axi_awid,
    output wire [   `DKD_AXI_AW-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [  `DKD_MAXI_DW-1:0] m_axi_wdata,
    output wire [`DKD_MAXI_DW/8-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [ `DKD_MAXI_IDW-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [ `DKD_MAXI_IDW-1:0] m_axi_arid,
    output wire [   `DKD_AXI_AW-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [ `DKD_MAXI_IDW-1:0] m_axi_rid,
    input  wire [  `DKD_MAXI_DW-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,

    // axi4 slave, 64 bits, into both tcms
    input  wire [ `DKD_SAXI_IDW-1:0] s_axi_awid,
    input  wire [   `DKD_AXI_AW-1:0] s_axi_awaddr,
    input  wire [               7:0] s_axi_awlen,
    input  wire [               2:0] s_axi_awsize,
    input  wire [               1:0] s_axi_awburst,
    input  wire                      s_axi_awvalid,
    output wire                      s_axi_awready,
    input  wire [  `DKD_SAXI_DW-1:0] s_axi_wdata,
    input  wire [`DKD_SAXI_DW/8-1:0] s_axi_wstrb,
    input  wire                      s_axi_wlast,
    input  wire                      s_axi_wvalid,
    output wire                      s_axi_wready,
    output wire [ `DKD_SAXI_IDW-1:0] s_axi_bid,
    output wire [               1:0] s_axi_bresp,
    output wire                      s_axi_bvalid,
    input  wire                      s_axi_bready,
    input  wire [ `DKD_SAXI_IDW-1:0] s_axi_arid,
    input  wire [   `DKD_AXI_AW-1:0] s_axi_araddr,
    input  wire [               7:0] s_axi_arlen,
    input  wire [               2:0] s_axi_arsize,
    input  wire [               1:0] s_axi_arburst,
    input  wire                      s_axi_arvalid,
    output wire                      s_axi_arready,
    output wire [ `DKD_SAXI_IDW-1:0] s_axi_rid,
    output wire [  `DKD_SAXI_DW-1:0] s_axi_rdata,
    output wire [               1:0] s_axi_rresp,
    output wire                      s_axi_rlast,
    output wire                      s_axi_rvalid,
    input  wire                      s_axi_rready,

    // apb slave, system registers
    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    input  wire [`DKD_SYS_AW-1:0] s_apb_paddr,
    input  wire [           31:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    output wire                   s_apb_pready,
    output wire [           31:0] s_apb_prdata,
    output wire                   s_apb_pslverr,

    // tcm error status, for the soc's fault collection
    output wire ecc_corrected,
    output wire ecc_uncorrected
);

  // frontend to merge
  wire [                      `DKD_NCTX-1:0] fe_head_valid;
  wire [                   `DKD_NCTX*32-1:0] fe_head_pc;
  wire [                      `DKD_NCTX-1:0] fe_head_bp;
  wire [`DKD_NCTX*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop;
  wire [                   `DKD_NCTX*32-1:0] fe_head_rmask;
  wire [                      `DKD_NCTX-1:0] fe_head_pred_taken;
  wire [                   `DKD_NCTX*32-1:0] fe_head_pred_pc;
  wire [          `DKD_NCTX*`DKD_PRED_W-1:0] fe_head_pred_info;
  wire [                      `DKD_NCTX-1:0] mg_head_pop;
  wire [                      `DKD_NCTX-1:0] fe_redirect_valid;
  wire [                   `DKD_NCTX*32-1:0] fe_redirect_pc;

  // branch prediction update
  wire                                       bp_upd_valid;
  wire [                     `DKD_CTX_W-1:0] bp_upd_ctx;
  wire [                               31:0] bp_upd_pc;
  wire                                       bp_upd_taken;
  wire [                               31:0] bp_upd_target;
  wire                                       bp_upd_is_call;
  wire                                       bp_upd_is_ret;
  wire                                       bp_upd_is_cond;
  wire                                       bp_upd_mispredict;
  wire [                    `DKD_PRED_W-1:0] bp_upd_info;

  // issue bundle
  wire [                     `DKD_NSLOT-1:0] is_valid;
  wire [          `DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx;
  wire [                   `DKD_NSLOT*2-1:0] is_pos;
  wire [          `DKD_NSLOT*`DKD_UOP_W-1:0] is_uop;
  wire [                  `DKD_NSLOT*32-1:0] is_pc;
  wire [          `DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq;
  wire [                     `DKD_NSLOT-1:0] is_first;
  wire [                     `DKD_NSLOT-1:0] is_last;
  wire [                   `DKD_NSLOT*3-1:0] is_npos;
  wire [                     `DKD_NSLOT-1:0] is_pred_taken;
  wire [                  `DKD_NSLOT*32-1:0] is_pred_pc;
  wire [         `DKD_NSLOT*`DKD_PRED_W-1:0] is_pred_info;

  // flush and hazards
  wire [                      `DKD_NCTX-1:0] fl_kill_all;
  wire [                      `DKD_NCTX-1:0] fl_kill_young;
  wire [           `DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq;
  wire [                      `DKD_NCTX-1:0] mg_kill_all;
  wire [                      `DKD_NCTX-1:0] mg_kill_young;
  wire [           `DKD_NCTX*`DKD_SEQ_W-1:0] mg_kill_seq;
  wire [                      `DKD_NCTX-1:0] mg_redirect;
  wire [                   `DKD_NCTX*32-1:0] wb_busy;
  wire [                      `DKD_NCTX-1:0] ctx_serial_busy;
  wire [                      `DKD_NCTX-1:0] irq_hold;
  wire [                      `DKD_NCTX-1:0] div_busy;
  wire [                    `DKD_NCTX*3-1:0] sb_free_cnt;
  wire [                      `DKD_NCTX-1:0] sb_empty;
  wire [                      `DKD_NCTX-1:0] dev_wr_idle;

  // load/store request and response
  wire                                       ls_valid;
  wire [                     `DKD_CTX_W-1:0] ls_ctx;
  wire [                     `DKD_SEQ_W-1:0] ls_seq;
  wire [                      `DKD_OP_W-1:0] ls_op;
  wire                                       ls_cmo;
  wire [                               31:0] ls_base;
  wire [                               31:0] ls_imm;
  wire [                               31:0] ls_wdata;
  wire                                       ls_primary;
  wire                                       ls_ex2_valid;
  wire                                       ls_ex2_done;
  wire [                               31:0] ls_ex2_rdata;
  wire                                       ls_ex2_wait;
  wire                                       ls_ex2_fault;
  wire [                   `DKD_CAUSE_W-1:0] ls_ex2_cause;
  wire [                               31:0] ls_ex2_tval;
  wire [                      `DKD_NCTX-1:0] ls_wb_done;
  wire [                   `DKD_NCTX*32-1:0] ls_wb_rdata;
  wire [                      `DKD_NCTX-1:0] ls_wb_fault;
  wire [         `DKD_NCTX*`DKD_CAUSE_W-1:0] ls_wb_cause;
  wire [                   `DKD_NCTX*32-1:0] ls_wb_tval;
  wire [                      `DKD_NCTX-1:0] ls_wb_irrevocable;
  wire [                      `DKD_NCTX-1:0] ls_wb_go;
  wire                                       ls_wb_retry;
  wire [                      `DKD_NCTX-1:0] cm_valid;
  wire [           `DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq;

  // device and system register paths
  wire                                       dr_valid;
  wire [                     `DKD_CTX_W-1:0] dr_ctx;
  wire                                       dr_primary;
  wire [                               31:0] dr_addr;
  wire [                                1:0] dr_size;
  wire [                     `DKD_CTX_W-1:0] drr_ctx;
  wire [                               31:0] drr_data;
  wire                                       drr_err;
  wire                                       dw_valid;
  wire                                       dw_ready;
  wire [                     `DKD_CTX_W-1:0] dw_ctx;
  wire [                               31:0] dw_addr;
  wire [                                1:0] dw_size;
  wire [                               31:0] dw_data;
  wire [                                3:0] dw_strb;
  wire [                     `DKD_CTX_W-1:0] dwr_ctx;
  wire                                       dwr_err;
  wire                                       sr_valid;
  wire                                       sr_ready;
  wire                                       sr_write;
  wire [                    `DKD_SYS_AW-1:0] sr_addr;
  wire [                               31:0] sr_wdata;
  wire [                                3:0] sr_strb;
  wire                                       sr_rvalid;
  wire [                               31:0] sr_rdata;
  wire                                       sr_err;
  wire                                       buserr_set;
  wire [                     `DKD_CTX_W-1:0] buserr_ctx;
  wire [                               31:0] buserr_addr;

  // tcm dma ports
  wire                                       itcm_dma_req;
  wire                                       itcm_dma_gnt;
  wire                                       itcm_dma_we;
  wire [                   `DKD_ITCM_AW-1:3] itcm_dma_addr;
  wire [                               63:0] itcm_dma_wdata;
  wire [                                7:0] itcm_dma_wstrb;
  wire                                       itcm_dma_rvalid;
  wire [                               63:0] itcm_dma_rdata;
  wire                                       itcm_dma_rerr;
  wire                                       itcm_dma_wdone;
  wire                                       itcm_dma_werr;

  // cache line reads
  wire                                       ic_inval;
  wire                                       ic_rd_valid;
  wire                                       ic_rd_ready;
  wire                                       ic_rd_slot;
  wire [                               31:0] ic_rd_addr;
  wire                                       line_beat_valid;
  wire [                                2:0] line_beat_id;
  wire [                                1:0] line_beat_index;
  wire [                              127:0] line_beat_data;
  wire                                       line_beat_err;
  wire                                       line_beat_last;
  wire                                       dtcm_dma_req;
  wire                                       dtcm_dma_gnt;
  wire                                       dtcm_dma_we;
  wire [                   `DKD_DTCM_AW-1:2] dtcm_dma_addr;
  wire [                               31:0] dtcm_dma_wdata;
  wire [                                3:0] dtcm_dma_wstrb;
  wire                                       dtcm_dma_rvalid;
  wire [                               31:0] dtcm_dma_rdata;
  wire                                       dtcm_dma_rerr;
  wire                                       dtcm_dma_wdone;
  wire                                       dtcm_dma_werr;

  // tcm error checking control and report
  wire                                       dtcm_ecc_en;
  wire                                       dtcm_inject_arm;
  wire                                       dtcm_inject_double;
  wire                                       dtcm_inject_done;
  wire                                       dtcm_walk_start;
  wire                                       dtcm_walk_busy;
  wire [                                2:0] dtcm_ecc_corr_count;
  wire                                       dtcm_ecc_uncorr;
  wire [                   `DKD_DTCM_AW-1:2] dtcm_ecc_addr;
  wire                                       itcm_ecc_en;
  wire                                       itcm_inject_arm;
  wire                                       itcm_inject_double;
  wire                                       itcm_inject_done;
  wire                                       itcm_walk_start;
  wire                                       itcm_walk_busy;
  wire [                                2:0] itcm_ecc_corr_count;
  wire                                       itcm_ecc_uncorr;
  wire [                   `DKD_ITCM_AW-1:3] itcm_ecc_addr;

  // scheduler, interrupts and debug
  wire [           `DKD_NCTX*`DKD_CST_W-1:0] ctx_state;
  wire [                      `DKD_NCTX-1:0] ctx_fetch_en;
  wire [                      `DKD_NCTX-1:0] ctx_issue_en;
  wire [                     `DKD_CTX_W-1:0] primary_ctx;
  wire                                       primary_valid;
  wire [                      `DKD_NCTX-1:0] sched_start_valid;
  wire [                   `DKD_NCTX*32-1:0] sched_start_pc;
  wire [           `DKD_NCTX*`DKD_TID_W-1:0] ctx_tid;
  wire [                      `DKD_NCTX-1:0] halt_req;
  wire [                      `DKD_NCTX-1:0] wake;
  wire [                      `DKD_NCTX-1:0] loc_sched;
  wire [                      `DKD_NCTX-1:0] loc_buserr;
  wire [                      `DKD_NCTX-1:0] halt_done;
  wire [                      `DKD_NCTX-1:0] wfi_sleep;
  wire [                   `DKD_NCTX*32-1:0] ctx_pc;
  wire [          `DKD_NCTX*`DKD_PRIO_W-1:0] prio;
  wire [          `DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level;
  wire [                      `DKD_NCTX-1:0] ctx_irq_en;
  wire                                       csr_primary_we;
  wire [                     `DKD_CTX_W-1:0] csr_primary_wdata;
  wire                                       apb_primary_we;
  wire [                     `DKD_CTX_W-1:0] apb_primary_wdata;
  wire [                      `DKD_NCTX-1:0] irq_req;
  wire [                    `DKD_NCTX*7-1:0] irq_code;
  wire [          `DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio;
  wire [                      `DKD_NCTX-1:0] irq_ack;
  wire [                      `DKD_NCTX-1:0] irq_entry;
  wire [                      `DKD_NCTX-1:0] irq_pending_any;
  wire [                      `DKD_NCTX-1:0] dbg_halt_req;
  wire [                      `DKD_NCTX-1:0] dbg_resume;
  wire [                      `DKD_NCTX-1:0] dbg_pc_we;
  wire [                               31:0] dbg_pc_wdata;
  wire [                      `DKD_NCTX-1:0] dbg_step;
  wire [                      `DKD_NCTX-1:0] dbg_cfg_ebreak;
  wire [                      `DKD_NCTX-1:0] dbg_cfg_stepie;
  wire [                      `DKD_NCTX-1:0] ctx_quiet;
  wire [                      `DKD_NCTX-1:0] halt_event;
  wire [                    `DKD_NCTX*3-1:0] halt_code;
  wire [                      `DKD_NCTX-1:0] trig_skip;
  wire [           `DKD_NCTX*`DKD_SEQ_W-1:0] trig_skip_seq;

  // debug triggers
  wire [                `DKD_DBG_NBP*28-1:0] bp_addr;
  wire [         `DKD_DBG_NBP*`DKD_NCTX-1:0] bp_mask;
  wire [                `DKD_DBG_NWP*30-1:0] wp_addr;
  wire [         `DKD_DBG_NWP*`DKD_NCTX-1:0] wp_mask;
  wire [                   `DKD_DBG_NWP-1:0] wp_load;
  wire [                   `DKD_DBG_NWP-1:0] wp_store;

  // debug items and memory words
  wire                                       item_valid;
  wire [                     `DKD_CTX_W-1:0] item_ctx;
  wire [                               15:0] item_sel;
  wire                                       item_write;
  wire [                               31:0] item_wdata;
  wire [                               31:0] item_rdata;
  wire                                       item_err;
  wire                                       dbg_tcm_req;
  wire                                       dbg_tcm_itcm;
  wire                                       dbg_tcm_we;
  wire [                   `DKD_DTCM_AW-1:2] dbg_tcm_addr;
  wire [                               31:0] dbg_tcm_wdata;
  wire [                                3:0] dbg_tcm_wstrb;
  wire                                       dbg_tcm_gnt;
  wire                                       dbg_tcm_done;
  wire [                               31:0] dbg_tcm_rdata;
  wire                                       dbg_tcm_err;
  wire                                       dbg_bus_req;
  wire                                       dbg_bus_write;
  wire [                               31:0] dbg_bus_addr;
  wire [                               31:0] dbg_bus_wdata;
  wire [                                3:0] dbg_bus_wstrb;
  wire                                       dbg_bus_accept;
  wire                                       dbg_bus_done;
  wire [                               31:0] dbg_bus_rdata;
  wire                                       dbg_bus_err;
  wire                                       bus_dr_valid;
  wire                                       bus_dr_ready;
  wire                                       bus_drr_valid;
  wire                                       bus_drr_debug;
  wire                                       bus_dw_valid;
  wire                                       bus_dwr_valid;
  wire                                       bus_dwr_debug;

  // mpu checks
  wire [      `DKD_NCTX*`DKD_MPU_GRAN_W-1:0] mpu_fetch_addr;
  wire [                      `DKD_NCTX-1:0] mpu_fetch_fault;
  wire [                      `DKD_MPU_ADDR] mpu_data_addr;
  wire [                      `DKD_NCTX-1:0] mpu_load_fault;
  wire [                      `DKD_NCTX-1:0] mpu_store_fault;
  wire [                      `DKD_NCTX-1:0] csr_pend;
  wire [                      `DKD_NCTX-1:0] trap_event;
  wire [                      `DKD_NCTX-1:0] resv_drop;

  // counter events
  wire [                     `DKD_NSLOT-1:0] cnt_issue;
  wire                                       cnt_pstall;
  wire [                      `DKD_NCTX-1:0] cnt_retire_pkt;
  wire [                    `DKD_NCTX*3-1:0] cnt_retire_ops;

  // thread operations
  wire [                  `DKD_RQ_CNT_W-1:0] rq_count;
  wire                                       thr_valid;
  wire [                     `DKD_CTX_W-1:0] thr_ctx;
  wire [                      `DKD_OP_W-1:0] thr_op;
  wire [                               31:0] thr_rs1;
  wire [                               31:0] thr_rs2;
  wire [                    `DKD_PRIO_W-1:0] thr_prio;
  wire [                      `DKD_NCTX-1:0] thr_req;
  wire [                      `DKD_NCTX-1:0] thr_done;
  wire [           `DKD_NCTX*`DKD_TID_W-1:0] thr_result;
  wire [                      `DKD_NCTX-1:0] div_cancel;
  wire [                      `DKD_NCTX-1:0] irq_ready;
  wire [                    `DKD_NCTX*2-1:0] ctx_priv;
  wire [                      `DKD_NCTX-1:0] start_thread;
  wire [                   `DKD_NCTX*32-1:0] start_arg;
  wire [          `DKD_NCTX*`DKD_PRIO_W-1:0] start_prio;
  wire [                      `DKD_NCTX-1:0] start_mmode;

  dkd_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_head_valid      (fe_head_valid),
      .fe_head_pc         (fe_head_pc),
      .fe_head_uop        (fe_head_uop),
      .fe_head_rmask      (fe_head_rmask),
      .fe_head_pred_taken (fe_head_pred_taken),
      .fe_head_pred_pc    (fe_head_pred_pc),
      .fe_head_pred_info  (fe_head_pred_info),
      .fe_head_bp         (fe_head_bp),
      .mg_head_pop        (mg_head_pop),
      .bp_addr            (bp_addr),
      .bp_mask            (bp_mask),
      .fe_redirect_valid  (fe_redirect_valid),
      .fe_redirect_pc     (fe_redirect_pc),
      .ctx_fetch_en       (ctx_fetch_en & ~csr_pend),
      .primary_ctx        (primary_ctx),
      .primary_valid      (primary_valid),
      .bp_upd_valid       (bp_upd_valid),
      .bp_upd_ctx         (bp_upd_ctx),
      .bp_upd_pc          (bp_upd_pc),
      .bp_upd_taken       (bp_upd_taken),
      .bp_upd_target      (bp_upd_target),
      .bp_upd_is_call     (bp_upd_is_call),
      .bp_upd_is_ret      (bp_upd_is_ret),
      .bp_upd_is_cond     (bp_upd_is_cond),
      .bp_upd_mispredict  (bp_upd_mispredict),
      .bp_upd_info        (bp_upd_info),
      .itcm_dma_req       (itcm_dma_req),
      .itcm_dma_gnt       (itcm_dma_gnt),
      .itcm_dma_we        (itcm_dma_we),
      .itcm_dma_addr      (itcm_dma_addr),
      .itcm_dma_wdata     (itcm_dma_wdata),
      .itcm_dma_wstrb     (itcm_dma_wstrb),
      .itcm_dma_rvalid    (itcm_dma_rvalid),
      .itcm_dma_rdata     (itcm_dma_rdata),
      .itcm_dma_rerr      (itcm_dma_rerr),
      .itcm_dma_wdone     (itcm_dma_wdone),
      .itcm_dma_werr      (itcm_dma_werr),
      .itcm_ecc_en        (itcm_ecc_en),
      .itcm_inject_arm    (itcm_inject_arm),
      .itcm_inject_double (itcm_inject_double),
      .itcm_inject_done   (itcm_inject_done),
      .itcm_walk_start    (itcm_walk_start),
      .itcm_walk_busy     (itcm_walk_busy),
      .itcm_ecc_corr_count(itcm_ecc_corr_count),
      .itcm_ecc_uncorr    (itcm_ecc_uncorr),
      .itcm_ecc_addr      (itcm_ecc_addr),
      .ic_inval           (ic_inval),
      .ic_rd_valid        (ic_rd_valid),
      .ic_rd_ready        (ic_rd_ready),
      .ic_rd_slot         (ic_rd_slot),
      .ic_rd_addr         (ic_rd_addr),
      .line_beat_valid    (line_beat_valid),
      .line_beat_id       (line_beat_id),
      .line_beat_index    (line_beat_index),
      .line_beat_data     (line_beat_data),
      .line_beat_err      (line_beat_err),
      .line_beat_last     (line_beat_last),
      .mpu_fetch_addr     (mpu_fetch_addr),
      .mpu_fetch_fault    (mpu_fetch_fault)
  );

  dkd_merge u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_head_valid     (fe_head_valid),
      .fe_head_pc        (fe_head_pc),
      .fe_head_uop       (fe_head_uop),
      .fe_head_rmask     (fe_head_rmask),
      .fe_head_pred_taken(fe_head_pred_taken),
      .fe_head_pred_pc   (fe_head_pred_pc),
      .fe_head_pred_info (fe_head_pred_info),
      .fe_redirect_valid (mg_redirect),
      .mg_head_pop       (mg_head_pop),
      .primary_ctx       (primary_ctx),
      .primary_valid     (primary_valid),
      .ctx_issue_en      (ctx_issue_en),
      .prio              (prio),
      .fl_kill_all       (mg_kill_all),
      .fl_kill_young     (mg_kill_young),
      .fl_seq            (mg_kill_seq),
      .sb_free_cnt       (sb_free_cnt),
      .div_busy          (div_busy),
      .wb_busy           (wb_busy),
      .ctx_serial_busy   (ctx_serial_busy),
      .irq_hold          (irq_hold),
      .irq_entry         (irq_entry),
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

  dkd_pipe u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .boot_addr        (boot_addr),
      .is_valid         (is_valid),
      .is_ctx           (is_ctx),
      .is_pos           (is_pos),
      .is_uop           (is_uop),
      .is_pc            (is_pc),
      .is_seq           (is_seq),
      .is_first         (is_first),
      .is_last          (is_last),
      .is_npos          (is_npos),
      .is_pred_taken    (is_pred_taken),
      .is_pred_pc       (is_pred_pc),
      .is_pred_info     (is_pred_info),
      .fe_head_uop      (fe_head_uop),
      .fe_redirect_valid(fe_redirect_valid),
      .fe_redirect_pc   (fe_redirect_pc),
      .bp_upd_valid     (bp_upd_valid),
      .bp_upd_ctx       (bp_upd_ctx),
      .bp_upd_pc        (bp_upd_pc),
      .bp_upd_taken     (bp_upd_taken),
      .bp_upd_target    (bp_upd_target),
      .bp_upd_is_call   (bp_upd_is_call),
      .bp_upd_is_ret    (bp_upd_is_ret),
      .bp_upd_is_cond   (bp_upd_is_cond),
      .bp_upd_mispredict(bp_upd_mispredict),
      .bp_upd_info      (bp_upd_info),
      .ls_valid         (ls_valid),
      .ls_ctx           (ls_ctx),
      .ls_seq           (ls_seq),
      .ls_op            (ls_op),
      .ls_cmo           (ls_cmo),
      .ls_base          (ls_base),
      .ls_imm           (ls_imm),
      .ls_wdata         (ls_wdata),
      .ls_primary       (ls_primary),
      .ls_ex2_valid     (ls_ex2_valid),
      .ls_ex2_done      (ls_ex2_done),
      .ls_ex2_rdata     (ls_ex2_rdata),
      .ls_ex2_wait      (ls_ex2_wait),
      .ls_ex2_fault     (ls_ex2_fault),
      .ls_ex2_cause     (ls_ex2_cause),
      .ls_ex2_tval      (ls_ex2_tval),
      .ls_wb_done       (ls_wb_done),
      .ls_wb_rdata      (ls_wb_rdata),
      .ls_wb_fault      (ls_wb_fault),
      .ls_wb_cause      (ls_wb_cause),
      .ls_wb_tval       (ls_wb_tval),
      .ls_wb_irrevocable(ls_wb_irrevocable),
      .ls_wb_go         (ls_wb_go),
      .ls_wb_retry      (ls_wb_retry),
      .cm_valid         (cm_valid),
      .cm_seq           (cm_seq),
      .fl_kill_all      (fl_kill_all),
      .fl_kill_young    (fl_kill_young),
      .fl_seq           (fl_seq),
      .mg_kill_all      (mg_kill_all),
      .mg_kill_young    (mg_kill_young),
      .mg_kill_seq      (mg_kill_seq),
      .mg_redirect      (mg_redirect),
      .wb_busy          (wb_busy),
      .ctx_serial_busy  (ctx_serial_busy),
      .irq_hold         (irq_hold),
      .div_busy         (div_busy),
      .irq_req          (irq_req),
      .irq_code         (irq_code),
      .irq_prio         (irq_prio),
      .irq_ack          (irq_ack),
      .irq_entry        (irq_entry),
      .loc_buserr       (loc_buserr),
      .loc_sched        (loc_sched),
      .ctx_state        (ctx_state),
      .halt_req         (halt_req),
      .wake             (wake),
      .halt_done        (halt_done),
      .wfi_sleep        (wfi_sleep),
      .ctx_pc           (ctx_pc),
      .sched_start_valid(sched_start_valid),
      .sched_start_pc   (sched_start_pc),
      .start_thread     (start_thread),
      .start_arg        (start_arg),
      .start_prio       (start_prio),
      .start_mmode      (start_mmode),
      .primary_ctx      (primary_ctx),
      .primary_valid    (primary_valid),
      .thr_valid        (thr_valid),
      .thr_ctx          (thr_ctx),
      .thr_op           (thr_op),
      .thr_rs1          (thr_rs1),
      .thr_rs2          (thr_rs2),
      .thr_prio         (thr_prio),
      .thr_req          (thr_req),
      .irq_ready        (irq_ready),
      .thr_done         (thr_done),
      .thr_result       (thr_result),
      .div_cancel       (div_cancel),
      .prio             (prio),
      .ctx_level        (ctx_level),
      .ctx_irq_en       (ctx_irq_en),
      .csr_primary_we   (csr_primary_we),
      .csr_primary_wdata(csr_primary_wdata),
      .ctx_tid          (ctx_tid),
      .ctx_priv         (ctx_priv),
      .cnt_retire_pkt   (cnt_retire_pkt),
      .cnt_retire_ops   (cnt_retire_ops),
      .ic_inval         (ic_inval),
      .mpu_fetch_addr   (mpu_fetch_addr),
      .mpu_fetch_fault  (mpu_fetch_fault),
      .mpu_data_addr    (mpu_data_addr),
      .mpu_load_fault   (mpu_load_fault),
      .mpu_store_fault  (mpu_store_fault),
      .csr_pend         (csr_pend),
      .trap_event       (trap_event),
      .fe_head_valid    (fe_head_valid),
      .fe_head_bp       (fe_head_bp),
      .dbg_step         (dbg_step),
      .dbg_cfg_ebreak   (dbg_cfg_ebreak),
      .dbg_cfg_stepie   (dbg_cfg_stepie),
      .halt_event       (halt_event),
      .halt_code        (halt_code),
      .ctx_quiet        (ctx_quiet),
      .trig_skip        (trig_skip),
      .trig_skip_seq    (trig_skip_seq),
      .item_valid       (item_valid),
      .item_ctx         (item_ctx),
      .item_sel         (item_sel),
      .item_write       (item_write),
      .item_wdata       (item_wdata),
      .item_rdata       (item_rdata),
      .item_err         (item_err)
  );

  // d-cache refills and write-backs
  wire         dc_rd_valid;
  wire         dc_rd_ready;
  wire [  1:0] dc_rd_mshr;
  wire [ 31:0] dc_rd_addr;
  wire         dc_wb_valid;
  wire         dc_wb_ready;
  wire [  1:0] dc_wb_tag;
  wire [ 31:0] dc_wb_addr;
  wire [511:0] dc_wb_data;
  wire         dc_wb_resp_valid;
  wire [  1:0] dc_wb_resp_tag;
  wire         dc_wb_resp_err;

  dkd_lsu u_lsu (
      .clk                (clk),
      .rst_n              (rst_n),
      .primary_ctx        (primary_ctx),
      .primary_valid      (primary_valid),
      .ls_valid           (ls_valid),
      .ls_ctx             (ls_ctx),
      .ls_seq             (ls_seq),
      .ls_op              (ls_op),
      .ls_cmo             (ls_cmo),
      .ls_base            (ls_base),
      .ls_imm             (ls_imm),
      .ls_wdata           (ls_wdata),
      .ls_primary         (ls_primary),
      .mpu_data_addr      (mpu_data_addr),
      .mpu_load_fault     (mpu_load_fault),
      .mpu_store_fault    (mpu_store_fault),
      .wp_addr            (wp_addr),
      .wp_mask            (wp_mask),
      .wp_load            (wp_load),
      .wp_store           (wp_store),
      .trig_skip          (trig_skip),
      .trig_skip_seq      (trig_skip_seq),
      .ls_ex2_valid       (ls_ex2_valid),
      .ls_ex2_done        (ls_ex2_done),
      .ls_ex2_rdata       (ls_ex2_rdata),
      .ls_ex2_wait        (ls_ex2_wait),
      .ls_ex2_fault       (ls_ex2_fault),
      .ls_ex2_cause       (ls_ex2_cause),
      .ls_ex2_tval        (ls_ex2_tval),
      .ls_wb_done         (ls_wb_done),
      .ls_wb_rdata        (ls_wb_rdata),
      .ls_wb_fault        (ls_wb_fault),
      .ls_wb_cause        (ls_wb_cause),
      .ls_wb_tval         (ls_wb_tval),
      .ls_wb_irrevocable  (ls_wb_irrevocable),
      .ls_wb_go           (ls_wb_go),
      .ls_wb_retry        (ls_wb_retry),
      .cm_valid           (cm_valid),
      .cm_seq             (cm_seq),
      .fl_kill_all        (fl_kill_all),
      .fl_kill_young      (fl_kill_young),
      .fl_seq             (fl_seq),
      .resv_drop          (resv_drop),
      .sb_free_cnt        (sb_free_cnt),
      .sb_empty           (sb_empty),
      .dev_wr_idle        (dev_wr_idle),
      .dr_valid           (dr_valid),
      .dr_ready           (bus_dr_ready),
      .dr_ctx             (dr_ctx),
      .dr_primary         (dr_primary),
      .dr_addr            (dr_addr),
      .dr_size            (dr_size),
      .drr_valid          (bus_drr_valid & ~bus_drr_debug),
      .drr_ctx            (drr_ctx),
      .drr_data           (drr_data),
      .drr_err            (drr_err),
      .dw_valid           (dw_valid),
      .dw_ready           (dw_ready),
      .dw_ctx             (dw_ctx),
      .dw_addr            (dw_addr),
      .dw_size            (dw_size),
      .dw_data            (dw_data),
      .dw_strb            (dw_strb),
      .dwr_valid          (bus_dwr_valid & ~bus_dwr_debug),
      .dwr_ctx            (dwr_ctx),
      .dwr_err            (dwr_err),
      .sr_valid           (sr_valid),
      .sr_ready           (sr_ready),
      .sr_write           (sr_write),
      .sr_addr            (sr_addr),
      .sr_wdata           (sr_wdata),
      .sr_strb            (sr_strb),
      .sr_rvalid          (sr_rvalid),
      .sr_rdata           (sr_rdata),
      .sr_err             (sr_err),
      .dtcm_dma_req       (dtcm_dma_req),
      .dtcm_dma_gnt       (dtcm_dma_gnt),
      .dtcm_dma_we        (dtcm_dma_we),
      .dtcm_dma_addr      (dtcm_dma_addr),
      .dtcm_dma_wdata     (dtcm_dma_wdata),
      .dtcm_dma_wstrb     (dtcm_dma_wstrb),
      .dtcm_dma_rvalid    (dtcm_dma_rvalid),
      .dtcm_dma_rdata     (dtcm_dma_rdata),
      .dtcm_dma_rerr      (dtcm_dma_rerr),
      .dtcm_dma_wdone     (dtcm_dma_wdone),
      .dtcm_dma_werr      (dtcm_dma_werr),
      .dtcm_ecc_en        (dtcm_ecc_en),
      .dtcm_inject_arm    (dtcm_inject_arm),
      .dtcm_inject_double (dtcm_inject_double),
      .dtcm_inject_done   (dtcm_inject_done),
      .dtcm_walk_start    (dtcm_walk_start),
      .dtcm_walk_busy     (dtcm_walk_busy),
      .dtcm_ecc_corr_count(dtcm_ecc_corr_count),
      .dtcm_ecc_uncorr    (dtcm_ecc_uncorr),
      .dtcm_ecc_addr      (dtcm_ecc_addr),
      .buserr_set         (buserr_set),
      .buserr_ctx         (buserr_ctx),
      .dc_rd_valid        (dc_rd_valid),
      .dc_rd_ready        (dc_rd_ready),
      .dc_rd_mshr         (dc_rd_mshr),
      .dc_rd_addr         (dc_rd_addr),
      .line_beat_valid    (line_beat_valid),
      .line_beat_id       (line_beat_id),
      .line_beat_index    (line_beat_index),
      .line_beat_data     (line_beat_data),
      .line_beat_err      (line_beat_err),
      .line_beat_last     (line_beat_last),
      .dc_wb_valid        (dc_wb_valid),
      .dc_wb_ready        (dc_wb_ready),
      .dc_wb_tag          (dc_wb_tag),
      .dc_wb_addr         (dc_wb_addr),
      .dc_wb_data         (dc_wb_data),
      .dc_wb_resp_valid   (dc_wb_resp_valid),
      .dc_wb_resp_tag     (dc_wb_resp_tag),
      .dc_wb_resp_err     (dc_wb_resp_err),
      .buserr_addr        (buserr_addr)
  );

  dkd_sched u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .boot_addr         (boot_addr),
      .boot_run          (boot_run),
      .csr_primary_we    (csr_primary_we),
      .csr_primary_wdata (csr_primary_wdata),
      .apb_primary_we    (apb_primary_we),
      .apb_primary_wdata (apb_primary_wdata),
      .dbg_halt_req      (dbg_halt_req),
      .dbg_resume        (dbg_resume),
      .dbg_pc_we         (dbg_pc_we),
      .dbg_pc_wdata      (dbg_pc_wdata),
      .halt_done         (halt_done),
      .wfi_sleep         (wfi_sleep),
      .irq_pending_any   (irq_pending_any),
      .irq_ready         (irq_ready),
      .ctx_pc            (ctx_pc),
      .thr_valid         (thr_valid),
      .thr_ctx           (thr_ctx),
      .thr_op            (thr_op),
      .thr_rs1           (thr_rs1),
      .thr_rs2           (thr_rs2),
      .thr_prio          (thr_prio),
      .priv              (ctx_priv),
      .thr_req           (thr_req),
      .ctx_drained       (sb_empty & dev_wr_idle),
      .thr_done          (thr_done),
      .thr_result        (thr_result),
      .div_cancel        (div_cancel),
      .ctx_state         (ctx_state),
      .ctx_fetch_en      (ctx_fetch_en),
      .ctx_issue_en      (ctx_issue_en),
      .primary_ctx       (primary_ctx),
      .primary_valid     (primary_valid),
      .sched_start_valid (sched_start_valid),
      .sched_start_pc    (sched_start_pc),
      .sched_start_thread(start_thread),
      .sched_start_arg   (start_arg),
      .sched_start_prio  (start_prio),
      .sched_start_mmode (start_mmode),
      .ctx_tid           (ctx_tid),
      .rq_count          (rq_count),
      .halt_req          (halt_req),
      .wake              (wake),
      .loc_sched         (loc_sched)
  );

  dkd_apb_regs u_apb_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .boot_run           (boot_run),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
      .sr_valid           (sr_valid),
      .sr_ready           (sr_ready),
      .sr_write           (sr_write),
      .sr_addr            (sr_addr),
      .sr_wdata           (sr_wdata),
      .sr_strb            (sr_strb),
      .sr_rvalid          (sr_rvalid),
      .sr_rdata           (sr_rdata),
      .sr_err             (sr_err),
      .primary_ctx        (primary_ctx),
      .apb_primary_we     (apb_primary_we),
      .apb_primary_wdata  (apb_primary_wdata),
      .ctx_state          (ctx_state),
      .rq_count           (rq_count),
      .ctx_tid            (ctx_tid),
      .ctx_pc             (ctx_pc),
      .loc_sched          (loc_sched),
      .buserr_set         (buserr_set),
      .buserr_ctx         (buserr_ctx),
      .buserr_addr        (buserr_addr),
      .loc_buserr         (loc_buserr),
      .cnt_issue          (cnt_issue),
      .cnt_pstall         (cnt_pstall),
      .cnt_retire_pkt     (cnt_retire_pkt),
      .cnt_retire_ops     (cnt_retire_ops),
      .irq_src            (irq_src),
      .irq_ack            (irq_ack),
      .ctx_level          (ctx_level),
      .ctx_irq_en         (ctx_irq_en),
      .irq_req            (irq_req),
      .irq_code           (irq_code),
      .irq_prio           (irq_prio),
      .irq_pending_any    (irq_pending_any),
      .ctx_quiet          (ctx_quiet),
      .halt_event         (halt_event),
      .halt_code          (halt_code),
      .dbg_halt_req       (dbg_halt_req),
      .dbg_resume         (dbg_resume),
      .dbg_step           (dbg_step),
      .dbg_pc_we          (dbg_pc_we),
      .dbg_pc_wdata       (dbg_pc_wdata),
      .dbg_cfg_ebreak     (dbg_cfg_ebreak),
      .dbg_cfg_stepie     (dbg_cfg_stepie),
      .bp_addr            (bp_addr),
      .bp_mask            (bp_mask),
      .wp_addr            (wp_addr),
      .wp_mask            (wp_mask),
      .wp_load            (wp_load),
      .wp_store           (wp_store),
      .item_valid         (item_valid),
      .item_ctx           (item_ctx),
      .item_sel           (item_sel),
      .item_write         (item_write),
      .item_wdata         (item_wdata),
      .item_rdata         (item_rdata),
      .item_err           (item_err),
      .tcm_req            (dbg_tcm_req),
      .tcm_itcm           (dbg_tcm_itcm),
      .tcm_we             (dbg_tcm_we),
      .tcm_addr           (dbg_tcm_addr),
      .tcm_wdata          (dbg_tcm_wdata),
      .tcm_wstrb          (dbg_tcm_wstrb),
      .tcm_gnt            (dbg_tcm_gnt),
      .tcm_done           (dbg_tcm_done),
      .tcm_rdata          (dbg_tcm_rdata),
      .tcm_err            (dbg_tcm_err),
      .bus_req            (dbg_bus_req),
      .bus_write          (dbg_bus_write),
      .bus_addr           (dbg_bus_addr),
      .bus_wdata          (dbg_bus_wdata),
      .bus_wstrb          (dbg_bus_wstrb),
      .bus_accept         (dbg_bus_accept),
      .bus_done           (dbg_bus_done),
      .bus_rdata          (dbg_bus_rdata),
      .bus_err            (dbg_bus_err),
      .dtcm_ecc_en        (dtcm_ecc_en),
      .dtcm_inject_arm    (dtcm_inject_arm),
      .dtcm_inject_double (dtcm_inject_double),
      .dtcm_inject_done   (dtcm_inject_done),
      .dtcm_walk_start    (dtcm_walk_start),
      .dtcm_walk_busy     (dtcm_walk_busy),
      .dtcm_ecc_corr_count(dtcm_ecc_corr_count),
      .dtcm_ecc_uncorr    (dtcm_ecc_uncorr),
      .dtcm_ecc_addr      (dtcm_ecc_addr),
      .itcm_ecc_en        (itcm_ecc_en),
      .itcm_inject_arm    (itcm_inject_arm),
      .itcm_inject_double (itcm_inject_double),
      .itcm_inject_done   (itcm_inject_done),
      .itcm_walk_start    (itcm_walk_start),
      .itcm_walk_busy     (itcm_walk_busy),
      .itcm_ecc_corr_count(itcm_ecc_corr_count),
      .itcm_ecc_uncorr    (itcm_ecc_uncorr),
      .itcm_ecc_addr      (itcm_ecc_addr),
      .ecc_corrected      (ecc_corrected),
      .ecc_uncorrected    (ecc_uncorrected)
  );

  // a thread start, a pc written into a halted context, a trap entry and a
  // return drop the context's lr.w reservation
  genvar r;
  generate
    for (r = 0; r < `DKD_NCTX; r = r + 1) begin : g_resv_drop
      assign resv_drop[r] = trap_event[r] | start_thread[r] |
          (dbg_pc_we[r] & (ctx_state[r*`DKD_CST_W+:`DKD_CST_W] == `DKD_CST_HALT));
    end
  endgenerate

  // debug words use the device paths only in cycles the load/store unit leaves them idle
  wire dbg_read_go = dbg_bus_req & ~dbg_bus_write & ~dr_valid;
  wire dbg_write_go = dbg_bus_req & dbg_bus_write & ~dw_valid;
  wire dbg_read_done = bus_drr_valid & bus_drr_debug;

  assign bus_dr_valid   = dr_valid | dbg_read_go;
  assign bus_dw_valid   = dw_valid | dbg_write_go;
  assign dbg_bus_accept = (dbg_read_go & bus_dr_ready) | (dbg_write_go & dw_ready);
  assign dbg_bus_done   = dbg_read_done | (bus_dwr_valid & bus_dwr_debug);
  assign dbg_bus_rdata  = drr_data;
  assign dbg_bus_err    = dbg_read_done ? drr_err : dwr_err;

  dkd_axi_master u_axi_master (
      .clk             (clk),
      .rst_n           (rst_n),
      .dr_valid        (bus_dr_valid),
      .dr_ready        (bus_dr_ready),
      .dr_ctx          (dr_ctx),
      .dr_primary      (dr_primary & dr_valid),
      .dr_addr         (dr_valid ? dr_addr : dbg_bus_addr),
      .dr_size         (dr_valid ? dr_size : 2'd2),
      .dr_debug        (~dr_valid),
      .drr_valid       (bus_drr_valid),
      .drr_ctx         (drr_ctx),
      .drr_debug       (bus_drr_debug),
      .drr_data        (drr_data),
      .drr_err         (drr_err),
      .dw_valid        (bus_dw_valid),
      .dw_ready        (dw_ready),
      .dw_ctx          (dw_ctx),
      .dw_addr         (dw_valid ? dw_addr : dbg_bus_addr),
      .dw_size         (dw_valid ? dw_size : 2'd2),
      .dw_data         (dw_valid ? dw_data : dbg_bus_wdata),
      .dw_strb         (dw_valid ? dw_strb : dbg_bus_wstrb),
      .dw_debug        (~dw_valid),
      .dwr_valid       (bus_dwr_valid),
      .dwr_ctx         (dwr_ctx),
      .dwr_debug       (bus_dwr_debug),
      .dwr_err         (dwr_err),
      .ic_rd_valid     (ic_rd_valid),
      .ic_rd_ready     (ic_rd_ready),
      .ic_rd_slot      (ic_rd_slot),
      .ic_rd_addr      (ic_rd_addr),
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
      .dc_wb_resp_err  (dc_wb_resp_err),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  dkd_axi_slave u_axi_slave (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .dtcm_dma_req   (dtcm_dma_req),
      .dtcm_dma_gnt   (dtcm_dma_gnt),
      .dtcm_dma_we    (dtcm_dma_we),
      .dtcm_dma_addr  (dtcm_dma_addr),
      .dtcm_dma_wdata (dtcm_dma_wdata),
      .dtcm_dma_wstrb (dtcm_dma_wstrb),
      .dtcm_dma_rvalid(dtcm_dma_rvalid),
      .dtcm_dma_rdata (dtcm_dma_rdata),
      .dtcm_dma_rerr  (dtcm_dma_rerr),
      .dtcm_dma_wdone (dtcm_dma_wdone),
      .dtcm_dma_werr  (dtcm_dma_werr),
      .dbg_req        (dbg_tcm_req),
      .dbg_itcm       (dbg_tcm_itcm),
      .dbg_we         (dbg_tcm_we),
      .dbg_addr       (dbg_tcm_addr),
      .dbg_wdata      (dbg_tcm_wdata),
      .dbg_wstrb      (dbg_tcm_wstrb),
      .dbg_gnt        (dbg_tcm_gnt),
      .dbg_done       (dbg_tcm_done),
      .dbg_rdata      (dbg_tcm_rdata),
      .dbg_err        (dbg_tcm_err),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready)
  );

endmodule
