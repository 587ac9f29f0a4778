`include "dkd_defs.vh"

module dkd_apb_regs (
    input wire clk,
    input wire rst_n,
    input wire boot_run,

    // apb slave
    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    input  wire [`DKD_SYS_AW-1:0] s_apb_paddr,
    input  wire [           31:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    output wire                   s_apb_pready,
    output wire [           31:0] s_apb_prdata,
    output wire                   s_apb_pslverr,

    // core path
    input  wire                   sr_valid,
    output wire                   sr_ready,
    input  wire                   sr_write,
    input  wire [`DKD_SYS_AW-1:0] sr_addr,
    input  wire [           31:0] sr_wdata,
    input  wire [            3:0] sr_strb,
    output wire                   sr_rvalid,
    output wire [           31:0] sr_rdata,
    output wire                   sr_err,

    // scheduler
    input  wire [          `DKD_CTX_W-1:0] primary_ctx,
    output wire                            apb_primary_we,
    output wire [          `DKD_CTX_W-1:0] apb_primary_wdata,
    input  wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [                     4:0] rq_count,
    input  wire [`DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input  wire [           `DKD_NCTX-1:0] loc_sched,

    // bus-write errors
    input  wire                  buserr_set,
    input  wire [`DKD_CTX_W-1:0] buserr_ctx,
    input  wire [ `DKD_XLEN-1:0] buserr_addr,
    output wire [ `DKD_NCTX-1:0] loc_buserr,

    // counter events
    input wire [ `DKD_NSLOT-1:0] cnt_issue,
    input wire                   cnt_pstall,
    input wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    input wire [`DKD_NCTX*3-1:0] cnt_retire_ops,

    // interrupts
    input  wire [                     63:0] irq_src,
    input  wire [            `DKD_NCTX-1:0] irq_ack,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    input  wire [            `DKD_NCTX-1:0] ctx_irq_en,
    output wire [            `DKD_NCTX-1:0] irq_req,
    output wire [          `DKD_NCTX*7-1:0] irq_code,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio,
    output wire [            `DKD_NCTX-1:0] irq_pending_any,

    // debug run control
    input  wire [  `DKD_NCTX-1:0] ctx_quiet,
    input  wire [  `DKD_NCTX-1:0] halt_event,
    input  wire [`DKD_NCTX*3-1:0] halt_code,
    output wire [  `DKD_NCTX-1:0] dbg_halt_req,
    output wire [  `DKD_NCTX-1:0] dbg_resume,
    output wire [  `DKD_NCTX-1:0] dbg_step,
    output wire [  `DKD_NCTX-1:0] dbg_pc_we,
    output wire [  `DKD_XLEN-1:0] dbg_pc_wdata,
    output wire [  `DKD_NCTX-1:0] dbg_cfg_ebreak,
    output wire [  `DKD_NCTX-1:0] dbg_cfg_stepie,

    // debug triggers
    output wire [       `DKD_DBG_NBP*28-1:0] bp_addr,
    output wire [`DKD_DBG_NBP*`DKD_NCTX-1:0] bp_mask,
    output wire [       `DKD_DBG_NWP*30-1:0] wp_addr,
    output wire [`DKD_DBG_NWP*`DKD_NCTX-1:0] wp_mask,
    output wire [          `DKD_DBG_NWP-1:0] wp_load,
    output wire [          `DKD_DBG_NWP-1:0] wp_store,

    // debug items of a halted context
    output wire                  item_valid,
    output wire [`DKD_CTX_W-1:0] item_ctx,
    output wire [          15:0] item_sel,
    output wire                  item_write,
    output wire [          31:0] item_wdata,
    input  wire [          31:0] item_rdata,
    input  wire                  item_err,

    // debug memory words
    output wire                    tcm_req,
    output wire                    tcm_itcm,
    output wire                    tcm_we,
    output wire [`DKD_DTCM_AW-1:2] tcm_addr,
    output wire [            31:0] tcm_wdata,
    output wire [             3:0] tcm_wstrb,
    input  wire                    tcm_gnt,
    input  wire                    tcm_done,
    input  wire [            31:0] tcm_rdata,
    input  wire                    tcm_err,
    output wire                    bus_req,
    output wire                    bus_write,
    output wire [            31:0] bus_addr,
    output wire [            31:0] bus_wdata,
    output wire [             3:0] bus_wstrb,
    input  wire                    bus_accept,
    input  wire                    bus_done,
    input  wire [            31:0] bus_rdata,
    input  wire                    bus_err,

    // tcm error checking
    output wire                    dtcm_ecc_en,
    output wire                    dtcm_inject_arm,
    output wire                    dtcm_inject_double,
    input  wire                    dtcm_inject_done,
    output wire                    dtcm_walk_start,
    input  wire                    dtcm_walk_busy,
    input  wire [             2:0] dtcm_ecc_corr_count,
    input  wire                    dtcm_ecc_uncorr,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_ecc_addr,
    output wire                    itcm_ecc_en,
    output wire                    itcm_inject_arm,
    output wire                    itcm_inject_double,
    input  wire                    itcm_inject_done,
    output wire                    itcm_walk_start,
    input  wire                    itcm_walk_busy,
    input  wire [             2:0] itcm_ecc_corr_count,
    input  wire                    itcm_ecc_uncorr,
    input  wire [`DKD_ITCM_AW-1:3] itcm_ecc_addr,
    output wire                    ecc_corrected,
    output wire                    ecc_uncorrected
);

  localparam integer NumCtx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer StateW = `DKD_CST_W;
  localparam integer AddrW = `DKD_SYS_AW;
  localparam [15:0] LocalBase = `DKD_SR_ID;
  localparam [15:0] CountBase = `DKD_SR_CNT_CTRL;
  localparam [15:0] EccBase = `DKD_SR_ECC_CTRL;
  localparam [15:0] IntcBase = `DKD_SR_INTC_CFG0;
  localparam [15:0] DebugBase = `DKD_SR_DBG_CTX0;
  localparam [15:0] OffId = `DKD_SR_ID;
  localparam [15:0] OffPrimary = `DKD_SR_PRIMARY;
  localparam [15:0] OffBuserr = `DKD_SR_BUSERR;
  localparam [15:0] OffBuserrAddr = `DKD_SR_BUSERR_ADDR;
  localparam [15:0] OffCtxState = `DKD_SR_CTX_STATE;
  localparam [15:0] OffCtxTid = `DKD_SR_CTX_TID;
  localparam [15:0] OffRqCount = `DKD_SR_RQ_COUNT;

  reg               apb_busy_reg;

  reg               req_valid_reg;
  reg               req_apb_reg;
  reg               req_write_reg;
  reg  [ AddrW-1:0] req_addr_reg;
  reg  [      31:0] req_wdata_reg;
  reg  [       3:0] req_strb_reg;

  reg               resp_valid_reg;
  reg               resp_apb_reg;
  reg               resp_long_reg;
  reg  [      31:0] local_rdata_reg;
  reg               local_err_reg;

  reg               primary_we_reg;
  reg  [  CtxW-1:0] primary_wdata_reg;
  reg  [NumCtx-1:0] buserr_reg;
  reg  [      31:0] buserr_addr_reg;

  wire [      31:0] count_rdata;
  wire              count_err;
  wire [      31:0] ecc_rdata;
  wire              ecc_err;
  wire              walk_running;
  wire              apb_hold;
  wire [      31:0] intc_rdata;
  wire              intc_err;
  wire [      31:0] debug_rdata;
  wire              debug_err;
  wire              debug_long;
  wire              long_done;
  wire [      31:0] long_rdata;
  wire              long_err;

  // requesters, the core path first
  wire              apb_access = s_apb_psel & s_apb_penable & ~apb_busy_reg;
  wire              core_go = sr_valid & rst_n;
  wire              apb_go = apb_access & rst_n & ~sr_valid & ~apb_hold;
  // a debug data access answers apb later, with its own data and error
  wire              apb_done = (resp_valid_reg & resp_apb_reg & ~resp_long_reg) | long_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_busy_reg   <= 1'b0;
      req_valid_reg  <= 1'b0;
      req_apb_reg    <= 1'b0;
      resp_valid_reg <= 1'b0;
      resp_apb_reg   <= 1'b0;
      resp_long_reg  <= 1'b0;
    end else begin
      apb_busy_reg   <= (apb_busy_reg & ~apb_done) | apb_go;
      req_valid_reg  <= core_go | apb_go;
      req_apb_reg    <= apb_go;
      resp_valid_reg <= req_valid_reg;
      resp_apb_reg   <= req_apb_reg;
      resp_long_reg  <= req_valid_reg & debug_long;
    end
  end

  always @(posedge clk) begin
    if (core_go) begin
      req_write_reg <= sr_write;
      req_addr_reg  <= sr_addr;
      req_wdata_reg <= sr_wdata;
      req_strb_reg  <= sr_strb;
    end else if (apb_go) begin
      req_write_reg <= s_apb_pwrite;
      req_addr_reg  <= s_apb_paddr;
      req_wdata_reg <= s_apb_pwdata;
      req_strb_reg  <= s_apb_pwrite ? s_apb_pstrb : 4'd0;
    end
  end

  // a resume, a step or a primary select from apb waits until a running walk has ended
  wire [15:0] apb_offset = {s_apb_paddr[15:2], 2'b00};
  wire apb_run_write = s_apb_pwrite & s_apb_pstrb[0];
  wire apb_primary = apb_run_write & (apb_offset == OffPrimary);
  wire apb_in_debug = (apb_offset[15:12] == DebugBase[15:12]) & (apb_offset[11:10] == 2'b00);
  wire apb_ctrl = apb_in_debug & (apb_offset[7:0] == `DKD_SR_DBG_CTRL);
  wire apb_resume = s_apb_pwdata[`DKD_DBG_CTRL_RESUME] | s_apb_pwdata[`DKD_DBG_CTRL_STEP];
  wire apb_run = apb_run_write & apb_ctrl & ~s_apb_pwdata[`DKD_DBG_CTRL_HALT] & apb_resume;
  assign apb_hold = walk_running & (apb_primary | apb_run);

  // local registers
  wire [7:0] offset = {req_addr_reg[7:2], 2'b00};
  wire in_local = req_valid_reg & (req_addr_reg[15:8] == LocalBase[15:8]);
  wire in_count = req_valid_reg & (req_addr_reg[15:8] == CountBase[15:8]);
  wire in_ecc = req_valid_reg & (req_addr_reg[15:8] == EccBase[15:8]);
  wire in_intc = req_valid_reg & (req_addr_reg[15:12] == IntcBase[15:12]);
  wire in_debug = req_valid_reg & (req_addr_reg[15:12] == DebugBase[15:12]);
  wire in_none = req_valid_reg & ~in_local & ~in_count & ~in_ecc & ~in_intc & ~in_debug;
  wire sel_id = (offset == OffId[7:0]);
  wire sel_primary = (offset == OffPrimary[7:0]);
  wire sel_buserr = (offset == OffBuserr[7:0]);
  wire sel_buserr_addr = (offset == OffBuserrAddr[7:0]);
  wire sel_ctx_state = (offset == OffCtxState[7:0]);
  wire sel_rq_count = (offset == OffRqCount[7:0]);
  wire sel_ctx_tid = (offset == OffCtxTid[7:0]);
  wire       local_mapped = sel_id | sel_primary | sel_buserr | sel_buserr_addr | sel_ctx_state
                          | sel_rq_count | sel_ctx_tid;
  wire local_read_only = sel_id | sel_buserr_addr | sel_ctx_state | sel_rq_count | sel_ctx_tid;
  wire local_we = in_local & req_write_reg & req_strb_reg[0];

  reg [31:0] local_read;
  reg [31:0] ctx_state_word;
  integer i;

  always @* begin
    ctx_state_word = 32'd0;
    for (i = 0; i < NumCtx; i = i + 1) begin
      ctx_state_word[i*4+:StateW] = ctx_state[i*StateW+:StateW];
    end

    local_read = 32'd0;
    if (sel_id) begin
      local_read = `DKD_SR_ID_VALUE;
    end else if (sel_primary) begin
      local_read[CtxW-1:0] = primary_ctx;
    end else if (sel_buserr) begin
      local_read[NumCtx-1:0] = buserr_reg;
    end else if (sel_buserr_addr) begin
      local_read = buserr_addr_reg;
    end else if (sel_ctx_state) begin
      local_read = ctx_state_word;
    end else if (sel_rq_count) begin
      local_read[4:0] = rq_count;
    end else if (sel_ctx_tid) begin
      local_read[NumCtx*`DKD_TID_W-1:0] = ctx_tid;
    end
  end

  // a new error wins over a clear of the same bit in one cycle
  wire [NumCtx-1:0] buserr_clear = (local_we & sel_buserr) ? req_wdata_reg[NumCtx-1:0] : {NumCtx{1'b0}};
  wire [NumCtx-1:0] buserr_new;

  genvar c;
  generate
    for (c = 0; c < NumCtx; c = c + 1) begin : g_buserr
      assign buserr_new[c] = buserr_set & (buserr_ctx == c);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      local_rdata_reg   <= 32'd0;
      local_err_reg     <= 1'b0;
      primary_we_reg    <= 1'b0;
      primary_wdata_reg <= {CtxW{1'b0}};
      buserr_reg        <= {NumCtx{1'b0}};
      buserr_addr_reg   <= 32'd0;
    end else begin
      local_rdata_reg <= (in_local & ~req_write_reg & local_mapped) ? local_read : 32'd0;
      local_err_reg   <= (in_local & (~local_mapped | (req_write_reg & local_read_only))) | in_none;
      primary_we_reg  <= local_we & sel_primary;
      if (local_we & sel_primary) begin
        primary_wdata_reg <= req_wdata_reg[CtxW-1:0];
      end
      buserr_reg <= (buserr_reg & ~buserr_clear) | buserr_new;
      if (buserr_set) begin
        buserr_addr_reg <= buserr_addr;
      end
    end
  end

  // register blocks
  dkd_counters u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .rb_valid      (req_valid_reg),
      .rb_write      (req_write_reg),
      .rb_addr       (req_addr_reg),
      .rb_wdata      (req_wdata_reg),
      .rb_strb       (req_strb_reg),
      .rb_rdata      (count_rdata),
      .rb_err        (count_err),
      .cnt_issue     (cnt_issue),
      .cnt_pstall    (cnt_pstall),
      .cnt_retire_pkt(cnt_retire_pkt),
      .cnt_retire_ops(cnt_retire_ops)
  );

  dkd_ecc_regs u_ecc_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .rb_valid           (req_valid_reg),
      .rb_write           (req_write_reg),
      .rb_addr            (req_addr_reg),
      .rb_wdata           (req_wdata_reg),
      .rb_strb            (req_strb_reg),
      .rb_rdata           (ecc_rdata),
      .rb_err             (ecc_err),
      .ctx_state          (ctx_state),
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
      .walk_running       (walk_running),
      .ecc_corrected      (ecc_corrected),
      .ecc_uncorrected    (ecc_uncorrected)
  );

  dkd_intc u_intc (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq_src        (irq_src),
      .rb_valid       (req_valid_reg),
      .rb_write       (req_write_reg),
      .rb_addr        (req_addr_reg),
      .rb_wdata       (req_wdata_reg),
      .rb_strb        (req_strb_reg),
      .rb_rdata       (intc_rdata),
      .rb_err         (intc_err),
      .irq_ack        (irq_ack),
      .ctx_level      (ctx_level),
      .ctx_irq_en     (ctx_irq_en),
      .loc_pending    (buserr_reg | loc_sched),
      .irq_req        (irq_req),
      .irq_code       (irq_code),
      .irq_prio       (irq_prio),
      .irq_pending_any(irq_pending_any)
  );

  dkd_debug u_debug (
      .clk           (clk),
      .rst_n         (rst_n),
      .boot_run      (boot_run),
      .rb_valid      (req_valid_reg),
      .rb_apb        (req_apb_reg),
      .rb_write      (req_write_reg),
      .rb_addr       (req_addr_reg),
      .rb_wdata      (req_wdata_reg),
      .rb_strb       (req_strb_reg),
      .rb_rdata      (debug_rdata),
      .rb_err        (debug_err),
      .rb_long       (debug_long),
      .long_done     (long_done),
      .long_rdata    (long_rdata),
      .long_err      (long_err),
      .ctx_state     (ctx_state),
      .ctx_pc        (ctx_pc),
      .ctx_quiet     (ctx_quiet),
      .halt_event    (halt_event),
      .halt_code     (halt_code),
      .dbg_halt_req  (dbg_halt_req),
      .dbg_resume    (dbg_resume),
      .dbg_step      (dbg_step),
      .dbg_pc_we     (dbg_pc_we),
      .dbg_pc_wdata  (dbg_pc_wdata),
      .dbg_cfg_ebreak(dbg_cfg_ebreak),
      .dbg_cfg_stepie(dbg_cfg_stepie),
      .bp_addr       (bp_addr),
      .bp_mask       (bp_mask),
      .wp_addr       (wp_addr),
      .wp_mask       (wp_mask),
      .wp_load       (wp_load),
      .wp_store      (wp_store),
      .item_valid    (item_valid),
      .item_ctx      (item_ctx),
      .item_sel      (item_sel),
      .item_write    (item_write),
      .item_wdata    (item_wdata),
      .item_rdata    (item_rdata),
      .item_err      (item_err),
      .tcm_req       (tcm_req),
      .tcm_itcm      (tcm_itcm),
      .tcm_we        (tcm_we),
      .tcm_addr      (tcm_addr),
      .tcm_wdata     (tcm_wdata),
      .tcm_wstrb     (tcm_wstrb),
      .tcm_gnt       (tcm_gnt),
      .tcm_done      (tcm_done),
      .tcm_rdata     (tcm_rdata),
      .tcm_err       (tcm_err),
      .bus_req       (bus_req),
      .bus_write     (bus_write),
      .bus_addr      (bus_addr),
      .bus_wdata     (bus_wdata),
      .bus_wstrb     (bus_wstrb),
      .bus_accept    (bus_accept),
      .bus_done      (bus_done),
      .bus_rdata     (bus_rdata),
      .bus_err       (bus_err)
  );

  // responses, every block drives zero when not addressed
  wire [31:0] resp_rdata = local_rdata_reg | count_rdata | ecc_rdata | intc_rdata | debug_rdata;
  wire        resp_err = local_err_reg | count_err | ecc_err | intc_err | debug_err;

  assign s_apb_pready      = rst_n & apb_done;
  assign s_apb_prdata      = long_done ? long_rdata : resp_rdata;
  assign s_apb_pslverr     = rst_n & apb_done & (long_done ? long_err : resp_err);
  assign sr_ready          = rst_n;
  assign sr_rvalid         = rst_n & resp_valid_reg & ~resp_apb_reg;
  assign sr_rdata          = resp_rdata;
  assign sr_err            = resp_err;
  assign apb_primary_we    = primary_we_reg;
  assign apb_primary_wdata = primary_wdata_reg;
  assign loc_buserr        = buserr_reg;

endmodule
