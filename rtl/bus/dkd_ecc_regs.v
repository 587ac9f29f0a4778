`include "dkd_defs.vh"

module dkd_ecc_regs (
    input  wire                   clk,
    input  wire                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // word registers, the byte offset is ignored
    input  wire                   rb_valid,
    input  wire                   rb_write,
    input  wire [`DKD_SYS_AW-1:0] rb_addr,
    input  wire [           31:0] rb_wdata,
    input  wire [            3:0] rb_strb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           31:0] rb_rdata,
    output wire                   rb_err,

    // context states, for the walk start
    input wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,

    // d-tcm control and report
    output wire                    dtcm_ecc_en,
    output wire                    dtcm_inject_arm,
    output wire                    dtcm_inject_double,
    input  wire                    dtcm_inject_done,
    output wire                    dtcm_walk_start,
    input  wire                    dtcm_walk_busy,
    input  wire [             2:0] dtcm_ecc_corr_count,
    input  wire                    dtcm_ecc_uncorr,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_ecc_addr,

    // i-tcm control and report
    output wire                    itcm_ecc_en,
    output wire                    itcm_inject_arm,
    output wire                    itcm_inject_double,
    input  wire                    itcm_inject_done,
    output wire                    itcm_walk_start,
    input  wire                    itcm_walk_busy,
    input  wire [             2:0] itcm_ecc_corr_count,
    input  wire                    itcm_ecc_uncorr,
    input  wire [`DKD_ITCM_AW-1:3] itcm_ecc_addr,

    output wire walk_running,
    output wire ecc_corrected,
    output wire ecc_uncorrected
);

  localparam integer NumCtx = `DKD_NCTX;
  localparam integer StateW = `DKD_CST_W;
  localparam integer CountW = `DKD_ECC_CNT_W;
  localparam integer DtcmAw = `DKD_DTCM_AW;
  localparam integer ItcmAw = `DKD_ITCM_AW;
  localparam [15:0] OffCtrl = `DKD_SR_ECC_CTRL;
  localparam [15:0] OffStatus = `DKD_SR_ECC_STATUS;
  localparam [15:0] OffDtcmAddr = `DKD_SR_ECC_DTCM_ADDR;
  localparam [15:0] OffItcmAddr = `DKD_SR_ECC_ITCM_ADDR;
  localparam [15:0] OffDtcmCount = `DKD_SR_ECC_DTCM_COUNT;
  localparam [15:0] OffItcmCount = `DKD_SR_ECC_ITCM_COUNT;
  localparam [15:0] OffInject = `DKD_SR_ECC_INJECT;
  localparam [15:0] OffWalk = `DKD_SR_ECC_WALK;
  localparam [31:0] DtcmBase = `DKD_DTCM_BASE;
  localparam [31:0] ItcmBase = `DKD_ITCM_BASE;
  localparam [CountW-1:0] CountMax = {CountW{1'b1}};

  reg [1:0] enable_reg;
  reg [3:0] status_reg;
  reg [31:0] dtcm_addr_reg;
  reg [31:0] itcm_addr_reg;
  reg [CountW-1:0] dtcm_count_reg;
  reg [CountW-1:0] itcm_count_reg;
  reg [1:0] arm_reg;
  reg [1:0] double_reg;
  reg [1:0] walk_start_reg;
  reg [1:0] walk_pend_reg;
  reg [31:0] rdata_reg;
  reg err_reg;

  // register access decode
  wire in_block = rb_valid & (rb_addr[15:8] == OffCtrl[15:8]);
  wire [7:0] offset = {rb_addr[7:2], 2'b00};
  wire sel_ctrl = (offset == OffCtrl[7:0]);
  wire sel_status = (offset == OffStatus[7:0]);
  wire sel_dtcm_addr = (offset == OffDtcmAddr[7:0]);
  wire sel_itcm_addr = (offset == OffItcmAddr[7:0]);
  wire sel_dtcm_count = (offset == OffDtcmCount[7:0]);
  wire sel_itcm_count = (offset == OffItcmCount[7:0]);
  wire sel_inject = (offset == OffInject[7:0]);
  wire sel_walk = (offset == OffWalk[7:0]);
  wire       mapped = sel_ctrl | sel_status | sel_dtcm_addr | sel_itcm_addr | sel_dtcm_count
                    | sel_itcm_count | sel_inject | sel_walk;
  wire read_only = sel_dtcm_addr | sel_itcm_addr;
  wire write = in_block & rb_write & mapped & ~read_only;
  wire [15:0] byte_mask = {{8{rb_strb[1]}}, {8{rb_strb[0]}}};

  // a walk starts only while every context is free or halted
  reg contexts_idle;
  integer i;

  always @* begin
    contexts_idle = 1'b1;
    for (i = 0; i < NumCtx; i = i + 1) begin
      if ((ctx_state[i*StateW+:StateW] != `DKD_CST_FREE)
          && (ctx_state[i*StateW+:StateW] != `DKD_CST_HALT)) begin
        contexts_idle = 1'b0;
      end
    end
  end

  wire [1:0] walk_bits = {rb_wdata[`DKD_ECC_WALK_ITCM], rb_wdata[`DKD_ECC_WALK_DTCM]};
  wire walk_write = write & sel_walk & rb_strb[0];
  wire walk_refused = walk_write & (|walk_bits) & ~contexts_idle;
  wire [1:0] walk_busy = {itcm_walk_busy, dtcm_walk_busy};
  wire [1:0] walk_now = walk_start_reg | walk_pend_reg | walk_busy;
  wire [1:0] walk_go = {2{walk_write & ~walk_refused}} & walk_bits & ~walk_now;

  // control, injection and walk
  wire ctrl_we = write & sel_ctrl & rb_strb[0];
  wire inject_we = write & sel_inject & rb_strb[0];
  wire [1:0] inject_done = {itcm_inject_done, dtcm_inject_done};

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 2'b11;
      arm_reg        <= 2'b00;
      double_reg     <= 2'b00;
      walk_start_reg <= 2'b00;
      walk_pend_reg  <= 2'b00;
    end else begin
      if (ctrl_we) begin
        enable_reg <= {rb_wdata[`DKD_ECC_CTRL_ITCM], rb_wdata[`DKD_ECC_CTRL_DTCM]};
      end
      // a new arming wins over the done of the earlier one
      if (inject_we) begin
        arm_reg    <= {rb_wdata[`DKD_ECC_INJ_ITCM], rb_wdata[`DKD_ECC_INJ_DTCM]};
        double_reg <= {rb_wdata[`DKD_ECC_INJ_IDOUBLE], rb_wdata[`DKD_ECC_INJ_DDOUBLE]};
      end else begin
        arm_reg <= arm_reg & ~inject_done;
      end
      // the start is remembered until the tcm shows its walk busy
      walk_start_reg <= walk_go;
      walk_pend_reg  <= (walk_pend_reg | walk_start_reg) & ~walk_busy;
    end
  end

  // reports: status, address and count
  wire dtcm_corr = (dtcm_ecc_corr_count != 3'd0);
  wire itcm_corr = (itcm_ecc_corr_count != 3'd0);
  wire [3:0] status_new = {itcm_ecc_uncorr, itcm_corr, dtcm_ecc_uncorr, dtcm_corr};
  wire [3:0] status_clear = (write & sel_status & rb_strb[0]) ? rb_wdata[3:0] : 4'd0;
  wire dtcm_keep = status_reg[`DKD_ECC_ST_DUNCORR] & ~status_clear[`DKD_ECC_ST_DUNCORR];
  wire itcm_keep = status_reg[`DKD_ECC_ST_IUNCORR] & ~status_clear[`DKD_ECC_ST_IUNCORR];
  wire dtcm_report = dtcm_corr | dtcm_ecc_uncorr;
  wire itcm_report = itcm_corr | itcm_ecc_uncorr;

  wire [CountW:0] dtcm_sum = {1'b0, dtcm_count_reg} + {{(CountW - 2) {1'b0}}, dtcm_ecc_corr_count};
  wire [CountW:0] itcm_sum = {1'b0, itcm_count_reg} + {{(CountW - 2) {1'b0}}, itcm_ecc_corr_count};
  wire [CountW-1:0] dtcm_count_next = dtcm_sum[CountW] ? CountMax : dtcm_sum[CountW-1:0];
  wire [CountW-1:0] itcm_count_next = itcm_sum[CountW] ? CountMax : itcm_sum[CountW-1:0];
  wire dtcm_count_we = write & sel_dtcm_count & (|rb_strb[1:0]);
  wire itcm_count_we = write & sel_itcm_count & (|rb_strb[1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg     <= 4'd0;
      dtcm_addr_reg  <= 32'd0;
      itcm_addr_reg  <= 32'd0;
      dtcm_count_reg <= {CountW{1'b0}};
      itcm_count_reg <= {CountW{1'b0}};
    end else begin
      // a new report wins over a clear of the same bit
      status_reg <= (status_reg & ~status_clear) | status_new;
      if (dtcm_report & ~dtcm_keep) begin
        dtcm_addr_reg <= DtcmBase | {{(32 - DtcmAw) {1'b0}}, dtcm_ecc_addr, 2'b00};
      end
      if (itcm_report & ~itcm_keep) begin
        itcm_addr_reg <= ItcmBase | {{(32 - ItcmAw) {1'b0}}, itcm_ecc_addr, 3'b000};
      end
      // a write sets the count, a correction in the same cycle is not added
      if (dtcm_count_we) begin
        dtcm_count_reg <= (rb_wdata[CountW-1:0] & byte_mask) | (dtcm_count_reg & ~byte_mask);
      end else begin
        dtcm_count_reg <= dtcm_count_next;
      end
      if (itcm_count_we) begin
        itcm_count_reg <= (rb_wdata[CountW-1:0] & byte_mask) | (itcm_count_reg & ~byte_mask);
      end else begin
        itcm_count_reg <= itcm_count_next;
      end
    end
  end

  // register read
  reg [31:0] read_data;

  always @* begin
    read_data = 32'd0;
    if (sel_ctrl) begin
      read_data[1:0] = enable_reg;
    end else if (sel_status) begin
      read_data[3:0] = status_reg;
    end else if (sel_dtcm_addr) begin
      read_data = dtcm_addr_reg;
    end else if (sel_itcm_addr) begin
      read_data = itcm_addr_reg;
    end else if (sel_dtcm_count) begin
      read_data[CountW-1:0] = dtcm_count_reg;
    end else if (sel_itcm_count) begin
      read_data[CountW-1:0] = itcm_count_reg;
    end else if (sel_inject) begin
      read_data[`DKD_ECC_INJ_DTCM]    = arm_reg[0];
      read_data[`DKD_ECC_INJ_ITCM]    = arm_reg[1];
      read_data[`DKD_ECC_INJ_DDOUBLE] = double_reg[0];
      read_data[`DKD_ECC_INJ_IDOUBLE] = double_reg[1];
    end else if (sel_walk) begin
      read_data[1:0] = walk_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      err_reg   <= 1'b0;
    end else begin
      rdata_reg <= (in_block & ~rb_write & mapped) ? read_data : 32'd0;
      err_reg   <= in_block & (~mapped | (rb_write & read_only) | walk_refused);
    end
  end

  assign rb_rdata           = rdata_reg;
  assign rb_err             = err_reg;

  assign dtcm_ecc_en        = enable_reg[0];
  assign itcm_ecc_en        = enable_reg[1];
  assign dtcm_inject_arm    = arm_reg[0];
  assign itcm_inject_arm    = arm_reg[1];
  assign dtcm_inject_double = double_reg[0];
  assign itcm_inject_double = double_reg[1];
  assign dtcm_walk_start    = walk_start_reg[0];
  assign itcm_walk_start    = walk_start_reg[1];
  assign walk_running       = |walk_now;

  assign ecc_corrected      = status_reg[`DKD_ECC_ST_DCORR] | status_reg[`DKD_ECC_ST_ICORR];
  assign ecc_uncorrected    = status_reg[`DKD_ECC_ST_DUNCORR] | status_reg[`DKD_ECC_ST_IUNCORR];

endmodule
