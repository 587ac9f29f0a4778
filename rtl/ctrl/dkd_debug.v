`include "dkd_defs.vh"

module dkd_debug (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            boot_run,
    /* verilator lint_off UNUSEDSIGNAL */
    // word registers, the byte offset is ignored
    input  wire                            rb_valid,
    input  wire                            rb_write,
    input  wire [         `DKD_SYS_AW-1:0] rb_addr,
    input  wire [                    31:0] rb_wdata,
    input  wire [                     3:0] rb_strb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                    31:0] rb_rdata,
    output wire                            rb_err,
    input  wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    output wire [           `DKD_NCTX-1:0] dbg_halt_req,
    output wire [           `DKD_NCTX-1:0] dbg_resume,
    output wire [           `DKD_NCTX-1:0] dbg_pc_we,
    output wire [           `DKD_XLEN-1:0] dbg_pc_wdata
);

  localparam integer NumCtx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer StateW = `DKD_CST_W;
  localparam integer Xlen = `DKD_XLEN;
  localparam [15:0] OffCtx0 = `DKD_SR_DBG_CTX0;
  localparam [31:0] LastCtx = NumCtx - 1;
  localparam integer CtrlHalt = 0;
  localparam integer CtrlResume = 1;
  localparam integer StatusHalted = 0;
  localparam integer StatusState = 4;
  localparam integer CauseRequest = 0;
  localparam integer CauseBoot = 1;

  reg [NumCtx-1:0] halt_pend_reg;
  reg [NumCtx-1:0] resume_reg;
  reg [NumCtx-1:0] pc_we_reg;
  reg [Xlen-1:0] pc_wdata_reg;
  reg [NumCtx-1:0] cause_request_reg;
  reg [NumCtx-1:0] cause_boot_reg;
  reg [31:0] rdata_reg;
  reg err_reg;

  // register access decode, one 256-byte window per context
  wire in_block = rb_valid & (rb_addr[15:12] == OffCtx0[15:12]);
  wire ctx_ok = ({28'd0, rb_addr[11:8]} <= LastCtx);
  wire [CtxW-1:0] ctx = rb_addr[8+:CtxW];
  wire [7:0] offset = {rb_addr[7:2], 2'b00};
  wire sel_ctrl = (offset == `DKD_SR_DBG_CTRL);
  wire sel_status = (offset == `DKD_SR_DBG_STATUS);
  wire sel_pc = (offset == `DKD_SR_DBG_PC);
  wire sel_cause = (offset == `DKD_SR_DBG_CAUSE);
  wire sel_unbuilt = (offset == `DKD_SR_DBG_SEL) | (offset == `DKD_SR_DBG_DATA);
  wire mapped = ctx_ok & (sel_ctrl | sel_status | sel_pc | sel_cause | sel_unbuilt);
  wire read_only = sel_status | sel_cause;
  wire [31:0] byte_mask = {{8{rb_strb[3]}}, {8{rb_strb[2]}}, {8{rb_strb[1]}}, {8{rb_strb[0]}}};

  wire ctrl_we = in_block & rb_write & mapped & sel_ctrl & rb_strb[0];
  wire pc_we = in_block & rb_write & mapped & sel_pc;

  wire [NumCtx-1:0] halted;
  wire [NumCtx-1:0] ctx_hit;

  genvar c;
  generate
    for (c = 0; c < NumCtx; c = c + 1) begin : g_state
      assign halted[c]  = (ctx_state[c*StateW+:StateW] == `DKD_CST_HALT);
      assign ctx_hit[c] = (ctx == c);
    end
  endgenerate

  // halt, resume and pc write
  wire [NumCtx-1:0] halt_write = {NumCtx{ctrl_we & rb_wdata[CtrlHalt]}} & ctx_hit;
  wire [NumCtx-1:0] resume_write = {NumCtx{ctrl_we & ~rb_wdata[CtrlHalt] & rb_wdata[CtrlResume]}}
                                 & ctx_hit;
  wire [NumCtx-1:0] pc_write = {NumCtx{pc_we}} & ctx_hit & halted;
  wire [Xlen-1:0] pc_merged = (rb_wdata & byte_mask) | (ctx_pc[ctx*Xlen+:Xlen] & ~byte_mask);
  wire [NumCtx-1:0] halt_done = halt_pend_reg & halted;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_pend_reg     <= {NumCtx{1'b0}};
      resume_reg        <= {NumCtx{1'b0}};
      pc_we_reg         <= {NumCtx{1'b0}};
      pc_wdata_reg      <= {Xlen{1'b0}};
      cause_request_reg <= {NumCtx{1'b0}};
      cause_boot_reg    <= {{(NumCtx - 1) {1'b0}}, ~boot_run};
    end else begin
      halt_pend_reg <= (halt_pend_reg & ~halt_done & ~resume_write) | halt_write;
      resume_reg    <= resume_write & halted;
      pc_we_reg     <= pc_write;
      if (pc_we) begin
        pc_wdata_reg <= pc_merged;
      end
      cause_request_reg <= (cause_request_reg | halt_done) & halted;
      cause_boot_reg    <= cause_boot_reg & halted;
    end
  end

  // register read
  reg [31:0] read_data;

  always @* begin
    read_data = 32'd0;
    if (sel_status) begin
      read_data[StatusHalted] = halted[ctx];
      read_data[StatusState+:StateW] = ctx_state[ctx*StateW+:StateW];
    end else if (sel_pc) begin
      read_data = ctx_pc[ctx*Xlen+:Xlen];
    end else if (sel_cause) begin
      read_data[CauseRequest] = cause_request_reg[ctx];
      read_data[CauseBoot] = cause_boot_reg[ctx];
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

  assign rb_rdata     = rdata_reg;
  assign rb_err       = err_reg;
  assign dbg_halt_req = halt_pend_reg;
  assign dbg_resume   = resume_reg;
  assign dbg_pc_we    = pc_we_reg;
  assign dbg_pc_wdata = pc_wdata_reg;

endmodule
