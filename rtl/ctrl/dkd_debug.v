`include "dkd_defs.vh"

module dkd_debug (
    input wire clk,
    input wire rst_n,
    input wire boot_run,

    // register block port, word registers
    input  wire                   rb_valid,
    input  wire                   rb_apb,
    input  wire                   rb_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte offset is ignored
    input  wire [`DKD_SYS_AW-1:0] rb_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           31:0] rb_wdata,
    input  wire [            3:0] rb_strb,
    output wire [           31:0] rb_rdata,
    output wire                   rb_err,
    output wire                   rb_long,
    output wire                   long_done,
    output wire [           31:0] long_rdata,
    output wire                   long_err,

    // context state
    input wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    input wire [           `DKD_NCTX-1:0] ctx_quiet,
    input wire [           `DKD_NCTX-1:0] halt_event,
    input wire [         `DKD_NCTX*3-1:0] halt_code,

    // run control
    output wire [`DKD_NCTX-1:0] dbg_halt_req,
    output wire [`DKD_NCTX-1:0] dbg_resume,
    output wire [`DKD_NCTX-1:0] dbg_step,
    output wire [`DKD_NCTX-1:0] dbg_pc_we,
    output wire [`DKD_XLEN-1:0] dbg_pc_wdata,
    output wire [`DKD_NCTX-1:0] dbg_cfg_ebreak,
    output wire [`DKD_NCTX-1:0] dbg_cfg_stepie,

    // triggers
    output wire [       `DKD_DBG_NBP*28-1:0] bp_addr,
    output wire [`DKD_DBG_NBP*`DKD_NCTX-1:0] bp_mask,
    output wire [       `DKD_DBG_NWP*30-1:0] wp_addr,
    output wire [`DKD_DBG_NWP*`DKD_NCTX-1:0] wp_mask,
    output wire [          `DKD_DBG_NWP-1:0] wp_load,
    output wire [          `DKD_DBG_NWP-1:0] wp_store,

    // register, accumulator and csr items of a halted context
    output wire                  item_valid,
    output wire [`DKD_CTX_W-1:0] item_ctx,
    output wire [          15:0] item_sel,
    output wire                  item_write,
    output wire [          31:0] item_wdata,
    input  wire [          31:0] item_rdata,
    input  wire                  item_err,

    // tcm words through the dma path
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

    // device and cacheable words over the axi master
    output wire        bus_req,
    output wire        bus_write,
    output wire [31:0] bus_addr,
    output wire [31:0] bus_wdata,
    output wire [ 3:0] bus_wstrb,
    input  wire        bus_accept,
    input  wire        bus_done,
    input  wire [31:0] bus_rdata,
    input  wire        bus_err
);

  localparam integer NumCtx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer StateW = `DKD_CST_W;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer NumBp = `DKD_DBG_NBP;
  localparam integer NumWp = `DKD_DBG_NWP;
  localparam integer CauseW = 6;
  localparam integer TcmAw = `DKD_DTCM_AW;
  localparam [15:0] OffCtx0 = `DKD_SR_DBG_CTX0;
  localparam [15:0] OffBp0 = `DKD_SR_DBG_BP0;
  localparam [15:0] OffWp0 = `DKD_SR_DBG_WP0;
  localparam [15:0] OffMemAddr = `DKD_SR_DBG_MEM_ADDR;
  localparam [15:0] OffMemData = `DKD_SR_DBG_MEM_DATA;
  localparam [31:0] ItcmBase = `DKD_ITCM_BASE;
  localparam [31:0] DtcmBase = `DKD_DTCM_BASE;
  localparam [31:0] DevBase = `DKD_DEV_BASE;
  localparam [31:0] CacheBase = `DKD_CACHE_BASE;
  localparam integer StatusState = 4;

  // long operations
  localparam [2:0] OpIdle = 3'd0;
  localparam [2:0] OpItemRead = 3'd1;
  localparam [2:0] OpItemWrite = 3'd2;
  localparam [2:0] OpTcm = 3'd3;
  localparam [2:0] OpTcmData = 3'd4;
  localparam [2:0] OpBus = 3'd5;
  localparam [2:0] OpBusWait = 3'd6;
  localparam [2:0] OpDone = 3'd7;

  reg [NumCtx-1:0] halt_pend_reg;
  reg [NumCtx-1:0] resume_reg;
  reg [NumCtx-1:0] step_reg;
  reg [NumCtx-1:0] pc_we_reg;
  reg [Xlen-1:0] pc_wdata_reg;
  reg [NumCtx-1:0] pc_set_reg;
  reg [Xlen-1:0] pc_value_reg[0:NumCtx-1];
  reg [CauseW-1:0] cause_reg[0:NumCtx-1];
  reg [NumCtx-1:0] event_last_reg;
  reg [NumCtx-1:0] was_halted_reg;
  reg [NumCtx-1:0] cfg_ebreak_reg;
  reg [NumCtx-1:0] cfg_stepie_reg;
  reg [15:0] sel_reg[0:NumCtx-1];
  reg [27:0] bp_addr_reg[0:NumBp-1];
  reg [NumCtx-1:0] bp_mask_reg[0:NumBp-1];
  reg [29:0] wp_addr_reg[0:NumWp-1];
  reg [NumCtx-1:0] wp_mask_reg[0:NumWp-1];
  reg [NumWp-1:0] wp_load_reg;
  reg [NumWp-1:0] wp_store_reg;
  reg [29:0] mem_addr_reg;
  reg [31:0] rdata_reg;
  reg err_reg;

  reg [2:0] op_reg;
  reg [CtxW-1:0] op_ctx_reg;
  reg [15:0] op_sel_reg;
  reg op_write_reg;
  reg [31:0] op_wdata_reg;
  reg [3:0] op_strb_reg;
  reg [31:0] op_data_reg;
  reg op_err_reg;
  reg op_itcm_reg;
  reg [29:0] op_addr_reg;

  wire [NumCtx-1:0] halted;
  wire [NumCtx-1:0] ready;

  genvar c;
  generate
    for (c = 0; c < NumCtx; c = c + 1) begin : g_state
      assign halted[c] = (ctx_state[c*StateW+:StateW] == `DKD_CST_HALT);
      assign ready[c]  = halted[c] & ctx_quiet[c];
    end
  endgenerate

  // decode, one 256-byte window per context and the shared trigger window
  wire in_block = rb_valid & (rb_addr[15:12] == OffCtx0[15:12]);
  wire in_ctx = in_block & (rb_addr[11:10] == 2'b00);
  wire in_shared = in_block & (rb_addr[11:8] == OffBp0[11:8]);
  wire [CtxW-1:0] ctx = rb_addr[8+:CtxW];
  wire [7:0] offset = {rb_addr[7:2], 2'b00};
  wire sel_ctrl = in_ctx & (offset == `DKD_SR_DBG_CTRL);
  wire sel_status = in_ctx & (offset == `DKD_SR_DBG_STATUS);
  wire sel_pc = in_ctx & (offset == `DKD_SR_DBG_PC);
  wire sel_cause = in_ctx & (offset == `DKD_SR_DBG_CAUSE);
  wire sel_sel = in_ctx & (offset == `DKD_SR_DBG_SEL);
  wire sel_data = in_ctx & (offset == `DKD_SR_DBG_DATA);
  wire sel_cfg = in_ctx & (offset == `DKD_SR_DBG_CFG);
  wire sel_bp = in_shared & (offset[7:5] == OffBp0[7:5]);
  wire sel_wp = in_shared & (offset[7:4] == OffWp0[7:4]);
  wire sel_mem_addr = in_shared & (offset == OffMemAddr[7:0]);
  wire sel_mem_data = in_shared & (offset == OffMemData[7:0]);
  wire [1:0] bp_index = offset[4:3];
  wire wp_index = offset[3];
  wire trig_ctrl = offset[2];
  wire mapped = sel_ctrl | sel_status | sel_pc | sel_cause | sel_sel | sel_data | sel_cfg | sel_bp
              | sel_wp | sel_mem_addr | sel_mem_data;
  wire read_only = sel_status | sel_cause;
  wire [31:0] byte_mask = {{8{rb_strb[3]}}, {8{rb_strb[2]}}, {8{rb_strb[1]}}, {8{rb_strb[0]}}};

  wire ctrl_we = rb_write & sel_ctrl & rb_strb[0];
  wire step_bad = ctrl_we & rb_wdata[`DKD_DBG_CTRL_STEP] & ~rb_wdata[`DKD_DBG_CTRL_HALT] & ~halted[ctx];
  wire item_bad = (sel_sel | sel_data) & ~ready[ctx];

  // memory word region, registers and unmapped addresses fail
  wire mem_itcm = mem_addr_reg[29:`DKD_ITCM_AW-2] == ItcmBase[31:`DKD_ITCM_AW];
  wire mem_dtcm = mem_addr_reg[29:TcmAw-2] == DtcmBase[31:TcmAw];
  wire mem_bus = (mem_addr_reg[29:`DKD_DEV_AW-2] == DevBase[31:`DKD_DEV_AW])
               | (mem_addr_reg[29] == CacheBase[31]);
  wire mem_bad = sel_mem_data & ~(mem_itcm | mem_dtcm | mem_bus);

  // the long registers are reached only from apb
  wire long_sel = sel_data | sel_mem_data;
  wire core_long = long_sel & ~rb_apb;
  wire bad = in_block & (~mapped | (rb_write & read_only) | step_bad | item_bad | mem_bad | core_long);
  wire start = in_block & long_sel & ~bad;
  wire start_item = start & sel_data;
  wire start_mem = start & sel_mem_data;

  // run control
  wire [NumCtx-1:0] ctx_hit = {{(NumCtx - 1) {1'b0}}, 1'b1} << ctx;
  wire halt_bit = rb_wdata[`DKD_DBG_CTRL_HALT];
  wire resume_bit = rb_wdata[`DKD_DBG_CTRL_RESUME] | rb_wdata[`DKD_DBG_CTRL_STEP];
  wire [NumCtx-1:0] halt_write = {NumCtx{ctrl_we & ~bad & halt_bit}} & ctx_hit;
  wire [NumCtx-1:0] resume_write = {NumCtx{ctrl_we & ~bad & ~halt_bit & resume_bit}} & ctx_hit;
  wire [NumCtx-1:0] step_write = {NumCtx{rb_wdata[`DKD_DBG_CTRL_STEP]}} & resume_write;
  wire [NumCtx-1:0] pc_write = {NumCtx{rb_write & sel_pc}} & ctx_hit & halted;
  wire [Xlen-1:0] pc_now = pc_set_reg[ctx] ? pc_value_reg[ctx] : ctx_pc[ctx*Xlen+:Xlen];
  wire [Xlen-1:0] pc_merged = (rb_wdata & byte_mask) | (pc_now & ~byte_mask);
  wire [NumCtx-1:0] halt_done = halt_pend_reg & halted;
  wire [NumCtx-1:0] entering = halted & ~was_halted_reg;

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_pend_reg  <= {NumCtx{1'b0}};
      resume_reg     <= {NumCtx{1'b0}};
      step_reg       <= {NumCtx{1'b0}};
      pc_we_reg      <= {NumCtx{1'b0}};
      pc_wdata_reg   <= {Xlen{1'b0}};
      pc_set_reg     <= {NumCtx{1'b0}};
      event_last_reg <= {NumCtx{1'b0}};
      was_halted_reg <= {{(NumCtx - 1) {1'b0}}, ~boot_run};
      for (k = 0; k < NumCtx; k = k + 1) begin
        pc_value_reg[k] <= {Xlen{1'b0}};
        cause_reg[k]    <= {CauseW{1'b0}};
      end
      cause_reg[0][`DKD_DBG_CAUSE_BOOT] <= ~boot_run;
    end else begin
      halt_pend_reg  <= (halt_pend_reg & ~halt_done & ~resume_write) | halt_write;
      resume_reg     <= resume_write & halted;
      step_reg       <= step_write & halted;
      pc_we_reg      <= pc_write;
      event_last_reg <= halt_event;
      was_halted_reg <= halted;
      if (rb_write & sel_pc) begin
        pc_wdata_reg <= pc_merged;
      end
      for (k = 0; k < NumCtx; k = k + 1) begin
        if (pc_write[k]) begin
          pc_set_reg[k]   <= 1'b1;
          pc_value_reg[k] <= pc_merged;
        end else if (resume_reg[k] | ~halted[k]) begin
          pc_set_reg[k] <= 1'b0;
        end
        // a halt without a pipeline event is a request to a free context
        if (halt_event[k]) begin
          cause_reg[k] <= {{(CauseW - 1) {1'b0}}, 1'b1} << halt_code[k*3+:3];
        end else if (entering[k] & ~event_last_reg[k]) begin
          cause_reg[k] <= {{(CauseW - 1) {1'b0}}, 1'b1} << `DKD_DBG_CAUSE_REQ;
        end
      end
    end
  end

  // configuration and triggers, byte strobes apply
  wire cfg_we = rb_write & sel_cfg & rb_strb[0] & ~bad;
  wire sel_we = rb_write & sel_sel & ~bad;
  wire bp_we = rb_write & sel_bp & ~bad;
  wire wp_we = rb_write & sel_wp & ~bad;
  wire mem_addr_we = rb_write & sel_mem_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_ebreak_reg <= {NumCtx{1'b0}};
      cfg_stepie_reg <= {NumCtx{1'b0}};
      wp_load_reg    <= {NumWp{1'b0}};
      wp_store_reg   <= {NumWp{1'b0}};
      mem_addr_reg   <= 30'd0;
      for (k = 0; k < NumCtx; k = k + 1) begin
        sel_reg[k] <= 16'd0;
      end
      for (k = 0; k < NumBp; k = k + 1) begin
        bp_addr_reg[k] <= 28'd0;
        bp_mask_reg[k] <= {NumCtx{1'b0}};
      end
      for (k = 0; k < NumWp; k = k + 1) begin
        wp_addr_reg[k] <= 30'd0;
        wp_mask_reg[k] <= {NumCtx{1'b0}};
      end
    end else begin
      if (cfg_we) begin
        cfg_ebreak_reg[ctx] <= rb_wdata[`DKD_DBG_CFG_EBREAK];
        cfg_stepie_reg[ctx] <= rb_wdata[`DKD_DBG_CFG_STEPIE];
      end
      if (sel_we) begin
        sel_reg[ctx] <= (rb_wdata[15:0] & byte_mask[15:0]) | (sel_reg[ctx] & ~byte_mask[15:0]);
      end
      if (bp_we & ~trig_ctrl) begin
        bp_addr_reg[bp_index] <= (rb_wdata[31:4] & byte_mask[31:4])
                               | (bp_addr_reg[bp_index] & ~byte_mask[31:4]);
      end
      if (bp_we & trig_ctrl & rb_strb[0]) begin
        bp_mask_reg[bp_index] <= rb_wdata[`DKD_DBG_TRIG_MASK];
      end
      if (wp_we & ~trig_ctrl) begin
        wp_addr_reg[wp_index] <= (rb_wdata[31:2] & byte_mask[31:2])
                               | (wp_addr_reg[wp_index] & ~byte_mask[31:2]);
      end
      if (wp_we & trig_ctrl & rb_strb[0]) begin
        wp_mask_reg[wp_index] <= rb_wdata[`DKD_DBG_TRIG_MASK];
      end
      if (wp_we & trig_ctrl & rb_strb[1]) begin
        wp_load_reg[wp_index]  <= rb_wdata[`DKD_DBG_WP_LOAD];
        wp_store_reg[wp_index] <= rb_wdata[`DKD_DBG_WP_STORE];
      end
      if (mem_addr_we) begin
        mem_addr_reg <= (rb_wdata[31:2] & byte_mask[31:2]) | (mem_addr_reg & ~byte_mask[31:2]);
      end
    end
  end

  // short reads
  reg [31:0] read_data;

  always @* begin
    read_data = 32'd0;
    if (sel_status) begin
      read_data[0] = ready[ctx];
      read_data[StatusState+:StateW] = ctx_state[ctx*StateW+:StateW];
    end else if (sel_pc) begin
      read_data = pc_now;
    end else if (sel_cause) begin
      read_data[CauseW-1:0] = cause_reg[ctx];
    end else if (sel_sel) begin
      read_data[15:0] = sel_reg[ctx];
    end else if (sel_cfg) begin
      read_data[`DKD_DBG_CFG_EBREAK] = cfg_ebreak_reg[ctx];
      read_data[`DKD_DBG_CFG_STEPIE] = cfg_stepie_reg[ctx];
    end else if (sel_bp & ~trig_ctrl) begin
      read_data[31:4] = bp_addr_reg[bp_index];
    end else if (sel_bp) begin
      read_data[`DKD_DBG_TRIG_MASK] = bp_mask_reg[bp_index];
    end else if (sel_wp & ~trig_ctrl) begin
      read_data[31:2] = wp_addr_reg[wp_index];
    end else if (sel_wp) begin
      read_data[`DKD_DBG_TRIG_MASK] = wp_mask_reg[wp_index];
      read_data[`DKD_DBG_WP_LOAD]   = wp_load_reg[wp_index];
      read_data[`DKD_DBG_WP_STORE]  = wp_store_reg[wp_index];
    end else if (sel_mem_addr) begin
      read_data[31:2] = mem_addr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      err_reg   <= 1'b0;
    end else begin
      rdata_reg <= (in_block & ~rb_write & mapped & ~bad & ~long_sel) ? read_data : 32'd0;
      err_reg   <= bad;
    end
  end

  // long operations: item read, merge and write, or one memory word
  wire [31:0] op_mask = {
    {8{op_strb_reg[3]}}, {8{op_strb_reg[2]}}, {8{op_strb_reg[1]}}, {8{op_strb_reg[0]}}
  };
  wire op_ready = ready[op_ctx_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg     <= OpIdle;
      op_err_reg <= 1'b0;
    end else begin
      case (op_reg)
        OpIdle: begin
          op_err_reg <= 1'b0;
          if (start_item) begin
            op_reg <= OpItemRead;
          end else if (start_mem & rb_write & (rb_strb == 4'd0)) begin
            op_reg <= OpDone;
          end else if (start_mem & mem_bus) begin
            op_reg <= OpBus;
          end else if (start_mem) begin
            op_reg <= OpTcm;
          end
        end
        OpItemRead: begin
          if (~op_ready | item_err) begin
            op_err_reg <= 1'b1;
            op_reg <= OpDone;
          end else begin
            op_reg <= op_write_reg ? OpItemWrite : OpDone;
          end
        end
        OpItemWrite: begin
          op_err_reg <= ~op_ready;
          op_reg <= OpDone;
        end
        OpTcm: begin
          if (tcm_gnt) begin
            op_reg <= OpTcmData;
          end
        end
        OpTcmData: begin
          if (tcm_done) begin
            op_err_reg <= tcm_err;
            op_reg <= OpDone;
          end
        end
        OpBus: begin
          if (bus_accept) begin
            op_reg <= OpBusWait;
          end
        end
        OpBusWait: begin
          if (bus_done) begin
            op_err_reg <= bus_err;
            op_reg <= OpDone;
          end
        end
        default: op_reg <= OpIdle;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      op_ctx_reg   <= ctx;
      op_sel_reg   <= sel_reg[ctx];
      op_write_reg <= rb_write;
      op_wdata_reg <= rb_wdata;
      op_strb_reg  <= rb_write ? rb_strb : 4'd0;
      op_itcm_reg  <= mem_itcm;
      op_addr_reg  <= mem_addr_reg;
    end
    if (op_reg == OpItemRead) begin
      op_data_reg <= op_write_reg ? ((op_wdata_reg & op_mask) | (item_rdata & ~op_mask)) : item_rdata;
    end else if ((op_reg == OpTcmData) & tcm_done) begin
      op_data_reg <= tcm_rdata;
    end else if ((op_reg == OpBusWait) & bus_done) begin
      op_data_reg <= bus_rdata;
    end
  end

  assign rb_rdata       = rdata_reg;
  assign rb_err         = err_reg;
  assign rb_long        = start;
  assign long_done      = (op_reg == OpDone);
  assign long_rdata     = (op_reg == OpDone) & ~op_write_reg & ~op_err_reg ? op_data_reg : 32'd0;
  assign long_err       = (op_reg == OpDone) & op_err_reg;

  assign dbg_halt_req   = halt_pend_reg;
  assign dbg_resume     = resume_reg;
  assign dbg_step       = step_reg;
  assign dbg_pc_we      = pc_we_reg;
  assign dbg_pc_wdata   = pc_wdata_reg;
  assign dbg_cfg_ebreak = cfg_ebreak_reg;
  assign dbg_cfg_stepie = cfg_stepie_reg;

  generate
    for (c = 0; c < NumBp; c = c + 1) begin : g_bp
      assign bp_addr[c*28+:28] = bp_addr_reg[c];
      assign bp_mask[c*NumCtx+:NumCtx] = bp_mask_reg[c];
    end
    for (c = 0; c < NumWp; c = c + 1) begin : g_wp
      assign wp_addr[c*30+:30] = wp_addr_reg[c];
      assign wp_mask[c*NumCtx+:NumCtx] = wp_mask_reg[c];
    end
  endgenerate

  assign wp_load    = wp_load_reg;
  assign wp_store   = wp_store_reg;

  assign item_valid = (op_reg == OpItemRead) | (op_reg == OpItemWrite);
  assign item_ctx   = op_ctx_reg;
  assign item_sel   = op_sel_reg;
  assign item_write = (op_reg == OpItemWrite) & op_ready;
  assign item_wdata = op_data_reg;

  assign tcm_req    = (op_reg == OpTcm);
  assign tcm_itcm   = op_itcm_reg;
  assign tcm_we     = op_write_reg;
  assign tcm_addr   = op_addr_reg[TcmAw-3:0];
  assign tcm_wdata  = op_wdata_reg;
  assign tcm_wstrb  = op_strb_reg;

  assign bus_req    = (op_reg == OpBus);
  assign bus_write  = op_write_reg;
  assign bus_addr   = {op_addr_reg, 2'b00};
  assign bus_wdata  = op_wdata_reg;
  assign bus_wstrb  = op_strb_reg;

endmodule
