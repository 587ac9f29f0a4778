`include "dkd_defs.vh"

module dkd_axi_master_rd (
    input wire clk,
    input wire rst_n,

    // device reads
    input  wire                  dr_valid,
    output wire                  dr_ready,
    input  wire [`DKD_CTX_W-1:0] dr_ctx,
    input  wire                  dr_primary,
    input  wire [ `DKD_XLEN-1:0] dr_addr,
    input  wire [           1:0] dr_size,
    input  wire                  dr_debug,
    output wire                  drr_valid,
    output wire [`DKD_CTX_W-1:0] drr_ctx,
    output wire                  drr_debug,
    output wire [ `DKD_XLEN-1:0] drr_data,
    output wire                  drr_err,

    // i-cache line reads, read ids 4 and 5
    input  wire        ic_rd_valid,
    output wire        ic_rd_ready,
    input  wire        ic_rd_slot,
    input  wire [31:0] ic_rd_addr,

    // d-cache line reads, read ids 0 to 3
    input  wire        dc_rd_valid,
    output wire        dc_rd_ready,
    input  wire [ 1:0] dc_rd_mshr,
    input  wire [31:0] dc_rd_addr,

    // line read beats as the bus returns them
    output wire         line_beat_valid,
    output wire [  2:0] line_beat_id,
    output wire [  1:0] line_beat_index,
    output wire [127:0] line_beat_data,
    output wire         line_beat_err,
    output wire         line_beat_last,

    // axi4 read channels
    output wire [`DKD_MAXI_IDW-1:0] m_axi_arid,
    output wire [  `DKD_AXI_AW-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [`DKD_MAXI_IDW-1:0] m_axi_rid,
    input  wire [ `DKD_MAXI_DW-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 1 alone tells SLVERR and DECERR from OKAY
    input  wire [              1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready
);

  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer IdW = `DKD_MAXI_IDW;
  localparam integer AddrW = `DKD_AXI_AW;
  localparam integer DataW = `DKD_MAXI_DW;
  localparam integer LaneW = 2;
  localparam integer SizeW = 2;
  localparam integer ReqW = AddrW + SizeW;
  // a debug access is tagged apart from the contexts
  localparam integer TagW = 1 + CtxW + LaneW;
  localparam integer BeatW = 2;
  localparam integer NumLineId = 6;
  // every context has at most one device read in flight, so a request queue of
  // four never refuses a read and a secondary read never holds up the primary's
  localparam integer ReqDepth = 4;
  localparam integer TagDepth = 4;
  localparam integer QueueCountW = 3;
  localparam [IdW-1:0] IdMshr0 = `DKD_RID_MSHR0;
  localparam [IdW-1:0] IdIfill0 = `DKD_RID_IFILL0;
  localparam [IdW-1:0] IdPdev = `DKD_RID_PDEV;
  localparam [IdW-1:0] IdSdev = `DKD_RID_SDEV;
  localparam [2:0] SizeLine = 3'd4;
  localparam [7:0] LenLine = 8'd3;
  localparam [1:0] TurnDcache = 2'd0;
  localparam [1:0] TurnIcache = 2'd1;
  localparam [1:0] TurnSdev = 2'd2;

  // device read requests, one queue per requester and one tag queue per read id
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
  wire [TagW-1:0] read_tag = {dr_debug, dr_addr[3:2], dr_ctx};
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

  // read address channel
  reg ar_valid_reg;
  reg [IdW-1:0] ar_id_reg;
  reg [AddrW-1:0] ar_addr_reg;
  reg [2:0] ar_size_reg;
  reg ar_line_reg;
  reg [1:0] ar_turn_reg;

  // the primary's device read goes first, the rest take turns
  wire ar_load = ~ar_valid_reg | m_axi_arready;
  wire ar_other = ar_load & ~pdev_req_out_valid;
  wire dc_first = (ar_turn_reg == TurnDcache);
  wire ic_first = (ar_turn_reg == TurnIcache);
  wire sdev_first = (ar_turn_reg == TurnSdev);

  wire             win_dc = dc_rd_valid & (dc_first | (ic_first & ~ic_rd_valid & ~sdev_req_out_valid)
                                                    | (sdev_first & ~sdev_req_out_valid));
  wire             win_ic = ic_rd_valid & (ic_first | (sdev_first & ~sdev_req_out_valid & ~dc_rd_valid)
                                                    | (dc_first & ~dc_rd_valid));
  wire             win_sdev = sdev_req_out_valid & (sdev_first | (dc_first & ~dc_rd_valid & ~ic_rd_valid)
                                                              | (ic_first & ~ic_rd_valid));

  wire ar_take_pdev = ar_load & pdev_req_out_valid;
  wire ar_take_dc = ar_other & win_dc;
  wire ar_take_ic = ar_other & win_ic;
  wire ar_take_sdev = ar_other & win_sdev;

  assign pdev_req_out_ready = ar_take_pdev;
  assign sdev_req_out_ready = ar_take_sdev;
  assign dc_rd_ready        = rst_n & ar_take_dc;
  assign ic_rd_ready        = rst_n & ar_take_ic;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_turn_reg  <= TurnDcache;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= pdev_req_out_valid | dc_rd_valid | ic_rd_valid | sdev_req_out_valid;
      end
      if (ar_take_dc) begin
        ar_turn_reg <= TurnIcache;
      end else if (ar_take_ic) begin
        ar_turn_reg <= TurnSdev;
      end else if (ar_take_sdev) begin
        ar_turn_reg <= TurnDcache;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take_pdev) begin
      ar_id_reg   <= IdPdev;
      ar_addr_reg <= pdev_req_out_data[SizeW+:AddrW];
      ar_size_reg <= {1'b0, pdev_req_out_data[SizeW-1:0]};
      ar_line_reg <= 1'b0;
    end else if (ar_take_dc) begin
      ar_id_reg   <= IdMshr0 | {1'b0, dc_rd_mshr};
      ar_addr_reg <= dc_rd_addr;
      ar_size_reg <= SizeLine;
      ar_line_reg <= 1'b1;
    end else if (ar_take_ic) begin
      ar_id_reg   <= IdIfill0 | {2'b00, ic_rd_slot};
      ar_addr_reg <= ic_rd_addr;
      ar_size_reg <= SizeLine;
      ar_line_reg <= 1'b1;
    end else if (ar_take_sdev) begin
      ar_id_reg   <= IdSdev;
      ar_addr_reg <= sdev_req_out_data[SizeW+:AddrW];
      ar_size_reg <= {1'b0, sdev_req_out_data[SizeW-1:0]};
      ar_line_reg <= 1'b0;
    end
  end

  assign m_axi_arvalid = rst_n & ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_line_reg ? LenLine : 8'd0;
  assign m_axi_arsize  = ar_size_reg;
  assign m_axi_arburst = `DKD_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;

  // read responses, in order per id and interleaved across ids
  wire r_take = rst_n & m_axi_rvalid;
  wire r_pdev = r_take & (m_axi_rid == IdPdev);
  wire r_sdev = r_take & (m_axi_rid == IdSdev);
  wire r_line = r_take & ~r_pdev & ~r_sdev;

  assign pdev_tag_out_ready = r_pdev;
  assign sdev_tag_out_ready = r_sdev;
  assign m_axi_rready       = rst_n;

  wire [ TagW-1:0] r_tag = r_pdev ? pdev_tag_out_data : sdev_tag_out_data;
  wire [LaneW-1:0] r_lane = r_tag[CtxW+:LaneW];

  reg              drr_valid_reg;
  reg  [ CtxW-1:0] drr_ctx_reg;
  reg              drr_debug_reg;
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
      drr_ctx_reg   <= r_tag[CtxW-1:0];
      drr_debug_reg <= r_tag[TagW-1];
      drr_data_reg  <= m_axi_rdata[r_lane*Xlen+:Xlen];
      drr_err_reg   <= m_axi_rresp[1];
    end
  end

  assign drr_valid = drr_valid_reg;
  assign drr_ctx   = drr_ctx_reg;
  assign drr_debug = drr_debug_reg;
  assign drr_data  = drr_data_reg;
  assign drr_err   = drr_err_reg;

  // line beats, counted per id
  reg  [NumLineId*BeatW-1:0] beat_count_reg;
  reg                        beat_valid_reg;
  reg  [            IdW-1:0] beat_id_reg;
  reg  [          BeatW-1:0] beat_index_reg;
  reg  [          DataW-1:0] beat_data_reg;
  reg                        beat_err_reg;
  reg                        beat_last_reg;

  wire [          BeatW-1:0] r_index = beat_count_reg[m_axi_rid*BeatW+:BeatW];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {NumLineId * BeatW{1'b0}};
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_line;
      if (r_line) begin
        beat_count_reg[m_axi_rid*BeatW+:BeatW] <= m_axi_rlast ? {BeatW{1'b0}} : r_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r_line) begin
      beat_id_reg    <= m_axi_rid;
      beat_index_reg <= r_index;
      beat_data_reg  <= m_axi_rdata;
      beat_err_reg   <= m_axi_rresp[1];
      beat_last_reg  <= m_axi_rlast;
    end
  end

  assign line_beat_valid = beat_valid_reg;
  assign line_beat_id    = beat_id_reg;
  assign line_beat_index = beat_index_reg;
  assign line_beat_data  = beat_data_reg;
  assign line_beat_err   = beat_err_reg;
  assign line_beat_last  = beat_last_reg;

endmodule
