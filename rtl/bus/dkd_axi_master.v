`include "dkd_defs.vh"

module dkd_axi_master (
    input wire clk,
    input wire rst_n,

    // device reads
    input  wire                  dr_valid,
    output wire                  dr_ready,
    input  wire [`DKD_CTX_W-1:0] dr_ctx,
    input  wire                  dr_primary,
    input  wire [ `DKD_XLEN-1:0] dr_addr,
    input  wire [           1:0] dr_size,
    output wire                  drr_valid,
    output wire [`DKD_CTX_W-1:0] drr_ctx,
    output wire [ `DKD_XLEN-1:0] drr_data,
    output wire                  drr_err,

    // device writes
    input  wire                  dw_valid,
    output wire                  dw_ready,
    input  wire [`DKD_CTX_W-1:0] dw_ctx,
    input  wire [ `DKD_XLEN-1:0] dw_addr,
    input  wire [           1:0] dw_size,
    input  wire [ `DKD_XLEN-1:0] dw_data,
    input  wire [           3:0] dw_strb,
    output wire                  dwr_valid,
    output wire [`DKD_CTX_W-1:0] dwr_ctx,
    output wire                  dwr_err,

    // axi4 master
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
    /* verilator lint_off UNUSEDSIGNAL */
    // every read is a single beat, so rlast carries nothing new
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready
);

  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer IdW = `DKD_MAXI_IDW;
  localparam integer AddrW = `DKD_AXI_AW;
  localparam integer LaneW = 2;
  localparam integer NumLane = `DKD_MAXI_DW / Xlen;
  localparam integer SizeW = 2;
  localparam integer ReqW = AddrW + SizeW;
  localparam integer TagW = CtxW + LaneW;
  localparam integer WordW = Xlen + 4 + LaneW;
  // every context has at most one device read in flight, so a request queue of
  // four never refuses a read and a secondary read never holds up the primary's
  localparam integer ReqDepth = 4;
  localparam integer TagDepth = 4;
  localparam integer QueueCountW = 3;
  localparam [IdW-1:0] IdPdev = `DKD_RID_PDEV;
  localparam [IdW-1:0] IdSdev = `DKD_RID_SDEV;
  localparam [IdW-1:0] IdWdev = `DKD_WID_DEV;

  // read requests, one queue per requester and one tag queue per read id
  wire            pdev_req_in_ready;
  wire            pdev_req_out_valid;
  wire            pdev_req_out_ready;
  wire [ReqW-1:0] pdev_req_out_data;
  wire            pdev_tag_in_ready;
  wire            pdev_tag_out_valid;
  wire            pdev_tag_out_ready;
  wire [TagW-1:0] pdev_tag_out_data;

  wire            sdev_req_in_ready;
  wire            sdev_req_out_valid;
  wire            sdev_req_out_ready;
  wire [ReqW-1:0] sdev_req_out_data;
  wire            sdev_tag_in_ready;
  wire            sdev_tag_out_valid;
  wire            sdev_tag_out_ready;
  wire [TagW-1:0] sdev_tag_out_data;

  wire [ReqW-1:0] read_req = {dr_addr, dr_size};
  wire [TagW-1:0] read_tag = {dr_addr[3:2], dr_ctx};
  wire            pdev_in = dr_valid & dr_primary;
  wire            sdev_in = dr_valid & ~dr_primary;

  assign dr_ready = rst_n & (dr_primary ? (pdev_req_in_ready & pdev_tag_in_ready)
                                        : (sdev_req_in_ready & sdev_tag_in_ready));

  /* verilator lint_off PINCONNECTEMPTY */
  // occupancy is not needed here
  dkd_fifo #(
      .WIDTH  (ReqW),
      .DEPTH  (ReqDepth),
      .COUNT_W(QueueCountW)
  ) u_pdev_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pdev_in & pdev_tag_in_ready & rst_n),
      .in_ready (pdev_req_in_ready),
      .in_data  (read_req),
      .out_valid(pdev_req_out_valid),
      .out_ready(pdev_req_out_ready),
      .out_data (pdev_req_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (TagW),
      .DEPTH  (TagDepth),
      .COUNT_W(QueueCountW)
  ) u_pdev_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pdev_in & pdev_req_in_ready & rst_n),
      .in_ready (pdev_tag_in_ready),
      .in_data  (read_tag),
      .out_valid(pdev_tag_out_valid),
      .out_ready(pdev_tag_out_ready),
      .out_data (pdev_tag_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (ReqW),
      .DEPTH  (ReqDepth),
      .COUNT_W(QueueCountW)
  ) u_sdev_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sdev_in & sdev_tag_in_ready & rst_n),
      .in_ready (sdev_req_in_ready),
      .in_data  (read_req),
      .out_valid(sdev_req_out_valid),
      .out_ready(sdev_req_out_ready),
      .out_data (sdev_req_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (TagW),
      .DEPTH  (TagDepth),
      .COUNT_W(QueueCountW)
  ) u_sdev_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sdev_in & sdev_req_in_ready & rst_n),
      .in_ready (sdev_tag_in_ready),
      .in_data  (read_tag),
      .out_valid(sdev_tag_out_valid),
      .out_ready(sdev_tag_out_ready),
      .out_data (sdev_tag_out_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read address channel, the primary's reads win
  reg              ar_valid_reg;
  reg  [  IdW-1:0] ar_id_reg;
  reg  [AddrW-1:0] ar_addr_reg;
  reg  [SizeW-1:0] ar_size_reg;

  wire             ar_load = ~ar_valid_reg | m_axi_arready;
  wire             ar_take_pdev = ar_load & pdev_req_out_valid;
  wire             ar_take_sdev = ar_load & ~pdev_req_out_valid & sdev_req_out_valid;

  assign pdev_req_out_ready = ar_take_pdev;
  assign sdev_req_out_ready = ar_take_sdev;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= pdev_req_out_valid | sdev_req_out_valid;
    end
  end

  always @(posedge clk) begin
    if (ar_take_pdev) begin
      ar_id_reg   <= IdPdev;
      ar_addr_reg <= pdev_req_out_data[SizeW+:AddrW];
      ar_size_reg <= pdev_req_out_data[SizeW-1:0];
    end else if (ar_take_sdev) begin
      ar_id_reg   <= IdSdev;
      ar_addr_reg <= sdev_req_out_data[SizeW+:AddrW];
      ar_size_reg <= sdev_req_out_data[SizeW-1:0];
    end
  end

  assign m_axi_arvalid = rst_n & ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = {1'b0, ar_size_reg};
  assign m_axi_arburst = `DKD_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;

  // read responses, in order per id
  wire r_take = rst_n & m_axi_rvalid;
  wire r_pdev = r_take & (m_axi_rid == IdPdev);
  wire r_sdev = r_take & (m_axi_rid == IdSdev);

  assign pdev_tag_out_ready = r_pdev;
  assign sdev_tag_out_ready = r_sdev;
  assign m_axi_rready       = rst_n;

  wire [ TagW-1:0] r_tag = r_pdev ? pdev_tag_out_data : sdev_tag_out_data;
  wire [LaneW-1:0] r_lane = r_tag[CtxW+:LaneW];

  reg              drr_valid_reg;
  reg  [ CtxW-1:0] drr_ctx_reg;
  reg  [ Xlen-1:0] drr_data_reg;
  reg              drr_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drr_valid_reg <= 1'b0;
    end else begin
      drr_valid_reg <= (r_pdev & pdev_tag_out_valid) | (r_sdev & sdev_tag_out_valid);
    end
  end

  always @(posedge clk) begin
    if (r_pdev | r_sdev) begin
      drr_ctx_reg  <= r_tag[CtxW-1:0];
      drr_data_reg <= m_axi_rdata[r_lane*Xlen+:Xlen];
      drr_err_reg  <= m_axi_rresp[1];
    end
  end

  assign drr_valid = drr_valid_reg;
  assign drr_ctx   = drr_ctx_reg;
  assign drr_data  = drr_data_reg;
  assign drr_err   = drr_err_reg;

  // device writes, the address, data and response queues fill together
  wire             aw_in_ready;
  wire             aw_out_valid;
  wire [ ReqW-1:0] aw_out_data;
  wire             w_in_ready;
  wire             w_out_valid;
  wire [WordW-1:0] w_out_data;
  wire             b_in_ready;
  wire             b_out_valid;
  wire             b_out_ready;
  wire [ CtxW-1:0] b_out_data;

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
      .out_ready(m_axi_awready),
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
      .out_ready(m_axi_wready),
      .out_data (w_out_data),
      .count    ()
  );

  dkd_fifo #(
      .WIDTH  (CtxW),
      .DEPTH  (TagDepth),
      .COUNT_W(QueueCountW)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_ok & aw_in_ready & w_in_ready),
      .in_ready (b_in_ready),
      .in_data  (dw_ctx),
      .out_valid(b_out_valid),
      .out_ready(b_out_ready),
      .out_data (b_out_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [LaneW-1:0] w_lane = w_out_data[Xlen+4+:LaneW];
  wire [      3:0] w_strb = w_out_data[Xlen+:4];
  wire [ Xlen-1:0] w_word = w_out_data[Xlen-1:0];

  assign m_axi_awvalid = rst_n & aw_out_valid;
  assign m_axi_awid    = IdWdev;
  assign m_axi_awaddr  = aw_out_data[SizeW+:AddrW];
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = {1'b0, aw_out_data[SizeW-1:0]};
  assign m_axi_awburst = `DKD_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;

  assign m_axi_wvalid  = rst_n & w_out_valid;
  assign m_axi_wdata   = {NumLane{w_word}};
  assign m_axi_wstrb   = {{(NumLane - 1) * 4{1'b0}}, w_strb} << (w_lane * 4);
  assign m_axi_wlast   = 1'b1;

  // write responses, in order
  wire b_dev = rst_n & m_axi_bvalid & (m_axi_bid == IdWdev);

  assign b_out_ready  = b_dev;
  assign m_axi_bready = rst_n;

  reg            dwr_valid_reg;
  reg [CtxW-1:0] dwr_ctx_reg;
  reg            dwr_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dwr_valid_reg <= 1'b0;
    end else begin
      dwr_valid_reg <= b_dev & b_out_valid;
    end
  end

  always @(posedge clk) begin
    if (b_dev) begin
      dwr_ctx_reg <= b_out_data;
      dwr_err_reg <= m_axi_bresp[1];
    end
  end

  assign dwr_valid = dwr_valid_reg;
  assign dwr_ctx   = dwr_ctx_reg;
  assign dwr_err   = dwr_err_reg;

endmodule
