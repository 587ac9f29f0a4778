`include "dkd_defs.vh"

module dkd_axi_master_wr (
    input wire clk,
    input wire rst_n,

    // device writes
    input  wire                  dw_valid,
    output wire                  dw_ready,
    input  wire [`DKD_CTX_W-1:0] dw_ctx,
    input  wire [ `DKD_XLEN-1:0] dw_addr,
    input  wire [           1:0] dw_size,
    input  wire [ `DKD_XLEN-1:0] dw_data,
    input  wire [           3:0] dw_strb,
    input  wire                  dw_debug,
    output wire                  dwr_valid,
    output wire [`DKD_CTX_W-1:0] dwr_ctx,
    output wire                  dwr_debug,
    output wire                  dwr_err,

    // d-cache write-backs
    input  wire         dc_wb_valid,
    output wire         dc_wb_ready,
    input  wire [  1:0] dc_wb_tag,
    input  wire [ 31:0] dc_wb_addr,
    input  wire [511:0] dc_wb_data,
    output wire         dc_wb_resp_valid,
    output wire [  1:0] dc_wb_resp_tag,
    output wire         dc_wb_resp_err,

    // axi4 write channels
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
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 1 alone tells SLVERR and DECERR from OKAY
    input  wire [               1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready
);

  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer IdW = `DKD_MAXI_IDW;
  localparam integer AddrW = `DKD_AXI_AW;
  localparam integer DataW = `DKD_MAXI_DW;
  localparam integer LaneW = 2;
  localparam integer NumLane = DataW / Xlen;
  localparam integer SizeW = 2;
  localparam integer ReqW = AddrW + SizeW;
  localparam integer WordW = Xlen + 4 + LaneW;
  localparam integer BeatW = 2;
  localparam integer ReqDepth = 4;
  localparam integer TagDepth = 4;
  localparam integer QueueCountW = 3;
  // four device writes and one write-back can have an address out without data
  localparam integer OrderDepth = 8;
  localparam integer OrderCountW = 4;
  localparam [IdW-1:0] IdWdev = `DKD_WID_DEV;
  localparam [IdW-1:0] IdWb0 = `DKD_WID_WB0;
  localparam [2:0] SizeLine = 3'd4;
  localparam [7:0] LenLine = 8'd3;

  // device writes, the address, data and response queues fill together
  wire             aw_in_ready;
  wire             aw_out_valid;
  wire             aw_out_ready;
  wire [ ReqW-1:0] aw_out_data;
  wire             w_in_ready;
  wire             w_out_valid;
  wire             w_out_ready;
  wire [WordW-1:0] w_out_data;
  wire             b_in_ready;
  wire             b_out_valid;
  wire             b_out_ready;
  wire [   CtxW:0] b_out_data;

  wire             write_ok = rst_n & dw_valid;

  assign dw_ready = rst_n & aw_in_ready & w_in_ready & b_in_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // occupancy is not needed here
  dkd_fifo #(
      .WIDTH  (ReqW),
      .DEPTH  (ReqDepth),
      .COUNT_W(QueueCountW)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_ok & w_in_ready & b_in_ready),
      .in_ready (aw_in_ready),
      .in_data  ({dw_addr, dw_size}),
      .out_valid(aw_out_valid),
      .out_ready(aw_out_ready),
      .out_data (aw_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (WordW),
      .DEPTH  (ReqDepth),
      .COUNT_W(QueueCountW)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_ok & aw_in_ready & b_in_ready),
      .in_ready (w_in_ready),
      .in_data  ({dw_addr[3:2], dw_strb, dw_data}),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data (w_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (CtxW + 1),
      .DEPTH  (TagDepth),
      .COUNT_W(QueueCountW)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_ok & aw_in_ready & w_in_ready),
      .in_ready (b_in_ready),
      .in_data  ({dw_debug, dw_ctx}),
      .out_valid(b_out_valid),
      .out_ready(b_out_ready),
      .out_data (b_out_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write-back line buffer
  reg                wb_full_reg;
  reg                wb_aw_done_reg;
  reg                wb_w_done_reg;
  reg  [        1:0] wb_tag_reg;
  reg  [  AddrW-1:0] wb_addr_reg;
  reg  [4*DataW-1:0] wb_data_reg;
  reg  [  BeatW-1:0] wb_beat_reg;

  wire               wb_load = rst_n & dc_wb_valid & ~wb_full_reg;
  wire               wb_aw_want = wb_full_reg & ~wb_aw_done_reg;

  assign dc_wb_ready = rst_n & ~wb_full_reg;

  // write address channel: a choice stays until accepted, and its data
  // order is recorded when it is first presented
  reg  aw_hold_reg;
  reg  aw_hold_wb_reg;
  reg  wb_first_reg;

  wire order_in_ready;
  wire order_out_valid;
  wire order_out_ready;
  wire order_out_wb;

  wire aw_pick_wb = wb_aw_want & (~aw_out_valid | wb_first_reg);
  wire aw_new = ~aw_hold_reg & (aw_out_valid | wb_aw_want) & order_in_ready;
  wire aw_valid = rst_n & (aw_hold_reg | aw_new);
  wire aw_is_wb = aw_hold_reg ? aw_hold_wb_reg : aw_pick_wb;
  wire aw_done = aw_valid & m_axi_awready;

  assign aw_out_ready = aw_done & ~aw_is_wb;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_reg    <= 1'b0;
      aw_hold_wb_reg <= 1'b0;
      wb_first_reg   <= 1'b0;
    end else begin
      aw_hold_reg <= aw_valid & ~m_axi_awready;
      if (aw_valid) begin
        aw_hold_wb_reg <= aw_is_wb;
      end
      if (aw_done & aw_is_wb) begin
        wb_first_reg <= 1'b0;
      end else if (aw_done & wb_aw_want) begin
        wb_first_reg <= 1'b1;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // occupancy is not needed here
  dkd_fifo #(
      .WIDTH  (1),
      .DEPTH  (OrderDepth),
      .COUNT_W(OrderCountW)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rst_n & aw_new),
      .in_ready (order_in_ready),
      .in_data  (aw_pick_wb),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data (order_out_wb),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [SizeW-1:0] dev_aw_size = aw_out_data[SizeW-1:0];

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid    = aw_is_wb ? (IdWb0 | {1'b0, wb_tag_reg}) : IdWdev;
  assign m_axi_awaddr  = aw_is_wb ? wb_addr_reg : aw_out_data[SizeW+:AddrW];
  assign m_axi_awlen   = aw_is_wb ? LenLine : 8'd0;
  assign m_axi_awsize  = aw_is_wb ? SizeLine : {1'b0, dev_aw_size};
  assign m_axi_awburst = `DKD_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;

  // write data in address order
  wire w_is_wb = order_out_wb;
  wire w_valid = rst_n & order_out_valid & (w_is_wb ? (wb_full_reg & ~wb_w_done_reg) : w_out_valid);
  wire w_last = ~w_is_wb | (wb_beat_reg == LenLine[BeatW-1:0]);
  wire w_done = w_valid & m_axi_wready;
  wire wb_w_end = w_done & w_is_wb & w_last;
  wire wb_aw_end = aw_done & aw_is_wb;

  assign order_out_ready = w_done & w_last;
  assign w_out_ready     = w_done & ~w_is_wb;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_full_reg    <= 1'b0;
      wb_aw_done_reg <= 1'b0;
      wb_w_done_reg  <= 1'b0;
      wb_beat_reg    <= {BeatW{1'b0}};
    end else if (wb_load) begin
      wb_full_reg    <= 1'b1;
      wb_aw_done_reg <= 1'b0;
      wb_w_done_reg  <= 1'b0;
      wb_beat_reg    <= {BeatW{1'b0}};
    end else begin
      if ((wb_aw_end | wb_aw_done_reg) & (wb_w_end | wb_w_done_reg)) begin
        wb_full_reg <= 1'b0;
      end
      if (wb_aw_end) begin
        wb_aw_done_reg <= 1'b1;
      end
      if (wb_w_end) begin
        wb_w_done_reg <= 1'b1;
      end
      if (w_done & w_is_wb) begin
        wb_beat_reg <= wb_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_load) begin
      wb_tag_reg  <= dc_wb_tag;
      wb_addr_reg <= dc_wb_addr;
      wb_data_reg <= dc_wb_data;
    end
  end

  wire [LaneW-1:0] w_lane = w_out_data[Xlen+4+:LaneW];
  wire [      3:0] w_strb = w_out_data[Xlen+:4];
  wire [ Xlen-1:0] w_word = w_out_data[Xlen-1:0];

  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = w_is_wb ? wb_data_reg[wb_beat_reg*DataW+:DataW] : {NumLane{w_word}};
  assign m_axi_wstrb  = w_is_wb ? {DataW / 8{1'b1}}
                                : {{(NumLane - 1) * 4{1'b0}}, w_strb} << (w_lane * 4);
  assign m_axi_wlast = w_last;

  // write responses, matched by id
  wire b_take = rst_n & m_axi_bvalid;
  wire b_dev = b_take & (m_axi_bid == IdWdev);
  wire b_wb = b_take & m_axi_bid[IdW-1];

  assign b_out_ready  = b_dev;
  assign m_axi_bready = rst_n;

  reg            dwr_valid_reg;
  reg [CtxW-1:0] dwr_ctx_reg;
  reg            dwr_debug_reg;
  reg            dwr_err_reg;
  reg            wb_resp_valid_reg;
  reg [     1:0] wb_resp_tag_reg;
  reg            wb_resp_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dwr_valid_reg     <= 1'b0;
      wb_resp_valid_reg <= 1'b0;
    end else begin
      dwr_valid_reg     <= b_dev & b_out_valid;
      wb_resp_valid_reg <= b_wb;
    end
  end

  always @(posedge clk) begin
    if (b_dev) begin
      dwr_ctx_reg   <= b_out_data[CtxW-1:0];
      dwr_debug_reg <= b_out_data[CtxW];
      dwr_err_reg   <= m_axi_bresp[1];
    end
    if (b_wb) begin
      wb_resp_tag_reg <= m_axi_bid[1:0];
      wb_resp_err_reg <= m_axi_bresp[1];
    end
  end

  assign dwr_valid        = dwr_valid_reg;
  assign dwr_ctx          = dwr_ctx_reg;
  assign dwr_debug        = dwr_debug_reg;
  assign dwr_err          = dwr_err_reg;
  assign dc_wb_resp_valid = wb_resp_valid_reg;
  assign dc_wb_resp_tag   = wb_resp_tag_reg;
  assign dc_wb_resp_err   = wb_resp_err_reg;

endmodule
