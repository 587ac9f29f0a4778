`include "dkd_defs.vh"

module dkd_counters (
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
    input  wire [ `DKD_NSLOT-1:0] cnt_issue,
    input  wire                   cnt_pstall,
    input  wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    input  wire [`DKD_NCTX*3-1:0] cnt_retire_ops
);

  localparam integer NumSlot = `DKD_NSLOT;
  localparam integer NumCtx = `DKD_NCTX;
  localparam integer OpsW = 3;
  localparam [15:0] OffCtrl = `DKD_SR_CNT_CTRL;
  localparam [15:0] OffCycleLo = `DKD_SR_CNT_CYCLE_LO;
  localparam [15:0] OffCycleHi = `DKD_SR_CNT_CYCLE_HI;
  localparam [15:0] OffIssue = `DKD_SR_CNT_ISSUE0;
  localparam [15:0] OffRetPkt = `DKD_SR_CNT_RETPKT0;
  localparam [15:0] OffRetOp = `DKD_SR_CNT_RETOP0;
  localparam [15:0] OffPstall = `DKD_SR_CNT_PSTALL;
  localparam integer CtrlEnable = 0;
  localparam integer CtrlClear = 1;

  reg enable_reg;
  reg [63:0] cycle_reg;
  reg [NumSlot*32-1:0] issue_reg;
  reg [NumCtx*32-1:0] retire_pkt_reg;
  reg [NumCtx*32-1:0] retire_ops_reg;
  reg [31:0] pstall_reg;

  reg [NumSlot-1:0] issue_event_reg;
  reg pstall_event_reg;
  reg [NumCtx-1:0] retire_pkt_event_reg;
  reg [NumCtx*OpsW-1:0] retire_ops_event_reg;

  reg [31:0] rdata_reg;
  reg err_reg;

  // register access decode
  wire in_block = rb_valid & (rb_addr[15:8] == OffCtrl[15:8]);
  wire [7:0] offset = {rb_addr[7:2], 2'b00};
  wire sel_ctrl = (offset == OffCtrl[7:0]);
  wire sel_cycle_lo = (offset == OffCycleLo[7:0]);
  wire sel_cycle_hi = (offset == OffCycleHi[7:0]);
  wire sel_issue = (offset[7:4] == OffIssue[7:4]);
  wire sel_retire_pkt = (offset[7:4] == OffRetPkt[7:4]);
  wire sel_retire_ops = (offset[7:4] == OffRetOp[7:4]);
  wire sel_pstall = (offset == OffPstall[7:0]);
  wire       mapped = sel_ctrl | sel_cycle_lo | sel_cycle_hi | sel_issue | sel_retire_pkt
                    | sel_retire_ops | sel_pstall;
  wire [1:0] index = offset[3:2];

  wire ctrl_we = in_block & rb_write & sel_ctrl & rb_strb[0];
  wire clear = ctrl_we & rb_wdata[CtrlClear];

  // event inputs, registered
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_event_reg      <= {NumSlot{1'b0}};
      pstall_event_reg     <= 1'b0;
      retire_pkt_event_reg <= {NumCtx{1'b0}};
      retire_ops_event_reg <= {NumCtx * OpsW{1'b0}};
    end else begin
      issue_event_reg      <= cnt_issue;
      pstall_event_reg     <= cnt_pstall;
      retire_pkt_event_reg <= cnt_retire_pkt;
      retire_ops_event_reg <= cnt_retire_ops;
    end
  end

  // counters
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b1;
      cycle_reg      <= 64'd0;
      issue_reg      <= {NumSlot * 32{1'b0}};
      retire_pkt_reg <= {NumCtx * 32{1'b0}};
      retire_ops_reg <= {NumCtx * 32{1'b0}};
      pstall_reg     <= 32'd0;
    end else begin
      if (ctrl_we) begin
        enable_reg <= rb_wdata[CtrlEnable];
      end

      if (clear) begin
        cycle_reg      <= 64'd0;
        issue_reg      <= {NumSlot * 32{1'b0}};
        retire_pkt_reg <= {NumCtx * 32{1'b0}};
        retire_ops_reg <= {NumCtx * 32{1'b0}};
        pstall_reg     <= 32'd0;
      end else if (enable_reg) begin
        cycle_reg <= cycle_reg + 64'd1;
        for (i = 0; i < NumSlot; i = i + 1) begin
          issue_reg[i*32+:32] <= issue_reg[i*32+:32] + {31'd0, issue_event_reg[i]};
        end
        for (i = 0; i < NumCtx; i = i + 1) begin
          retire_pkt_reg[i*32+:32] <= retire_pkt_reg[i*32+:32] + {31'd0, retire_pkt_event_reg[i]};
          retire_ops_reg[i*32+:32] <= retire_ops_reg[i*32+:32]
                                    + {29'd0, retire_ops_event_reg[i*OpsW+:OpsW]};
        end
        pstall_reg <= pstall_reg + {31'd0, pstall_event_reg};
      end
    end
  end

  // register read
  reg [31:0] read_data;

  always @* begin
    read_data = 32'd0;
    if (sel_ctrl) begin
      read_data[CtrlEnable] = enable_reg;
    end else if (sel_cycle_lo) begin
      read_data = cycle_reg[31:0];
    end else if (sel_cycle_hi) begin
      read_data = cycle_reg[63:32];
    end else if (sel_issue) begin
      read_data = issue_reg[index*32+:32];
    end else if (sel_retire_pkt) begin
      read_data = retire_pkt_reg[index*32+:32];
    end else if (sel_retire_ops) begin
      read_data = retire_ops_reg[index*32+:32];
    end else if (sel_pstall) begin
      read_data = pstall_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      err_reg   <= 1'b0;
    end else begin
      rdata_reg <= (in_block & ~rb_write & mapped) ? read_data : 32'd0;
      err_reg   <= in_block & (~mapped | (rb_write & ~sel_ctrl));
    end
  end

  assign rb_rdata = rdata_reg;
  assign rb_err   = err_reg;

endmodule
