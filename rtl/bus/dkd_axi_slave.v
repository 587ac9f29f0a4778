`include "dkd_defs.vh"

module dkd_axi_slave (
    input wire clk,
    input wire rst_n,

    // axi4 slave
    input  wire [ `DKD_SAXI_IDW-1:0] s_axi_awid,
    input  wire [   `DKD_AXI_AW-1:0] s_axi_awaddr,
    input  wire [               7:0] s_axi_awlen,
    input  wire [               2:0] s_axi_awsize,
    input  wire [               1:0] s_axi_awburst,
    input  wire                      s_axi_awvalid,
    output wire                      s_axi_awready,
    input  wire [  `DKD_SAXI_DW-1:0] s_axi_wdata,
    input  wire [`DKD_SAXI_DW/8-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // the last beat is counted from awlen
    input  wire                      s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // i-tcm dma port, one lane pair per access
    output wire                      itcm_dma_req,
    input  wire                      itcm_dma_gnt,
    output wire                      itcm_dma_we,
    output wire [  `DKD_ITCM_AW-1:3] itcm_dma_addr,
    output wire [  `DKD_SAXI_DW-1:0] itcm_dma_wdata,
    output wire [`DKD_SAXI_DW/8-1:0] itcm_dma_wstrb,
    input  wire                      itcm_dma_rvalid,
    input  wire [  `DKD_SAXI_DW-1:0] itcm_dma_rdata,
    input  wire                      itcm_dma_rerr,
    input  wire                      itcm_dma_wdone,
    input  wire                      itcm_dma_werr,

    // d-tcm dma port
    output wire                    dtcm_dma_req,
    input  wire                    dtcm_dma_gnt,
    output wire                    dtcm_dma_we,
    output wire [`DKD_DTCM_AW-1:2] dtcm_dma_addr,
    output wire [   `DKD_XLEN-1:0] dtcm_dma_wdata,
    output wire [             3:0] dtcm_dma_wstrb,
    input  wire                    dtcm_dma_rvalid,
    input  wire [   `DKD_XLEN-1:0] dtcm_dma_rdata,
    input  wire                    dtcm_dma_rerr,
    input  wire                    dtcm_dma_wdone,
    input  wire                    dtcm_dma_werr,

    // debug words, ahead of the bursts
    input  wire                    dbg_req,
    input  wire                    dbg_itcm,
    input  wire                    dbg_we,
    input  wire [`DKD_DTCM_AW-1:2] dbg_addr,
    input  wire [   `DKD_XLEN-1:0] dbg_wdata,
    input  wire [             3:0] dbg_wstrb,
    output wire                    dbg_gnt,
    output wire                    dbg_done,
    output wire [   `DKD_XLEN-1:0] dbg_rdata,
    output wire                    dbg_err
);

  localparam integer IdW = `DKD_SAXI_IDW;
  localparam integer DataW = `DKD_SAXI_DW;
  localparam integer StrbW = DataW / 8;
  localparam integer AddrW = `DKD_AXI_AW;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer ItcmAw = `DKD_ITCM_AW;
  localparam integer DtcmAw = `DKD_DTCM_AW;
  localparam integer PageW = 12;
  localparam integer WordAddrW = DtcmAw - 2;
  localparam integer WqW = 1 + StrbW + DataW;
  localparam integer WqDepth = 2;
  localparam integer RqW = IdW + 1 + 2 + DataW;
  localparam integer RqDepth = 5;
  localparam integer DtcmAnsW = 4 + IdW;
  localparam integer ItcmAnsW = 2 + IdW;
  localparam integer AnsDepth = 4;
  localparam integer CountW = $clog2(RqDepth + 1);
  localparam [2:0] SizeMax = 3'd3;
  localparam [CountW-1:0] RqDepthWord = RqDepth[CountW-1:0];
  localparam [AddrW-1:0] ItcmBase = `DKD_ITCM_BASE;
  localparam [AddrW-1:0] DtcmBase = `DKD_DTCM_BASE;

  // byte lanes 2^size wide from addr up to the end of its aligned container
  function automatic [StrbW-1:0] lane_mask;
    input [2:0] addr;
    input [2:0] size;
    reg [3:0] first;
    reg [3:0] limit;
    reg [3:0] bytes;
    integer lane;
    begin
      bytes = 4'd1 << size;
      first = {1'b0, addr};
      limit = ({1'b0, addr} & ~(bytes - 4'd1)) + bytes;
      for (lane = 0; lane < StrbW; lane = lane + 1) begin
        lane_mask[lane] = (lane[3:0] >= first) && (lane[3:0] < limit);
      end
    end
  endfunction

  // address of the next beat inside the 4 KB page
  function automatic [PageW-1:0] next_addr;
    input [PageW-1:0] addr;
    input [2:0] size;
    input [1:0] burst;
    input [PageW-1:0] wrap_mask;
    reg [PageW-1:0] bytes;
    reg [PageW-1:0] step;
    begin
      bytes = {{(PageW - 1) {1'b0}}, 1'b1} << size;
      step  = (addr & ~(bytes - 1'b1)) + bytes;
      if (burst == `DKD_AXI_BURST_FIXED) begin
        next_addr = addr;
      end else if (burst == `DKD_AXI_BURST_WRAP) begin
        next_addr = (addr & ~wrap_mask) | (step & wrap_mask);
      end else begin
        next_addr = step;
      end
    end
  endfunction

  function automatic [PageW-1:0] wrap_bytes_mask;
    input [7:0] len;
    input [2:0] size;
    begin
      wrap_bytes_mask = ({4'd0, len} << size) | (({{(PageW - 1) {1'b0}}, 1'b1} << size) - 1'b1);
    end
  endfunction

  // target of a burst, bit 0 i-tcm and bit 1 d-tcm
  wire [1:0] aw_region = {
    s_axi_awaddr[AddrW-1:DtcmAw] == DtcmBase[AddrW-1:DtcmAw],
    s_axi_awaddr[AddrW-1:ItcmAw] == ItcmBase[AddrW-1:ItcmAw]
  };
  wire [1:0] ar_region = {
    s_axi_araddr[AddrW-1:DtcmAw] == DtcmBase[AddrW-1:DtcmAw],
    s_axi_araddr[AddrW-1:ItcmAw] == ItcmBase[AddrW-1:ItcmAw]
  };
  wire [2:0] aw_size = (s_axi_awsize > SizeMax) ? SizeMax : s_axi_awsize;
  wire [2:0] ar_size = (s_axi_arsize > SizeMax) ? SizeMax : s_axi_arsize;

  // write burst state
  reg wr_busy_reg;
  reg wr_resp_reg;
  reg [IdW-1:0] wr_id_reg;
  reg [DtcmAw-1:0] wr_addr_reg;
  reg [2:0] wr_size_reg;
  reg [1:0] wr_burst_reg;
  reg [PageW-1:0] wr_wrap_reg;
  reg [1:0] wr_region_reg;
  reg [7:0] wr_accept_left_reg;
  reg wr_accept_done_reg;
  reg wr_upper_reg;

  wire aw_go = s_axi_awvalid & s_axi_awready;

  // write data queue
  wire wq_in_ready;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [WqW-1:0] wq_out_data;
  wire w_go = s_axi_wvalid & s_axi_wready;
  wire w_last = (wr_accept_left_reg == 8'd0);

  assign s_axi_awready = rst_n & ~wr_busy_reg & ~wr_resp_reg;
  assign s_axi_wready  = rst_n & wr_busy_reg & ~wr_accept_done_reg & wq_in_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // occupancy is not needed for the write data
  dkd_fifo #(
      .WIDTH  (WqW),
      .DEPTH  (WqDepth),
      .COUNT_W(CountW)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_go),
      .in_ready (wq_in_ready),
      .in_data  ({w_last, s_axi_wstrb, s_axi_wdata}),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write beat: one lane pair access to the i-tcm, one or two word accesses to the d-tcm. an
  // access without strobes is skipped
  wire [DataW-1:0] wq_data = wq_out_data[DataW-1:0];
  wire [StrbW-1:0] wq_strb = wq_out_data[DataW+:StrbW] & lane_mask(wr_addr_reg[2:0], wr_size_reg);
  wire wq_last = wq_out_data[DataW+StrbW];
  wire wr_to_tcm = |wr_region_reg;
  wire wr_need_lower = wr_region_reg[0] ? (|wq_strb) : (wr_region_reg[1] & (|wq_strb[3:0]));
  wire wr_need_upper = wr_region_reg[1] & (|wq_strb[7:4]);
  wire wr_at_upper = wr_upper_reg | ~wr_need_lower;
  wire wr_need = wq_out_valid & (wr_at_upper ? wr_need_upper : 1'b1);
  wire wr_gnt;
  wire wr_beat_done = wq_out_valid & (~wr_need | (wr_gnt & (wr_at_upper | ~wr_need_upper)));
  wire [WordAddrW-1:0] wr_word_addr = {wr_addr_reg[DtcmAw-1:3], wr_at_upper};
  wire [Xlen-1:0] wr_word_data = wr_at_upper ? wq_data[DataW-1:Xlen] : wq_data[Xlen-1:0];
  wire [3:0] wr_word_strb = wr_at_upper ? wq_strb[7:4] : wq_strb[3:0];

  assign wq_out_ready = wr_beat_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_busy_reg        <= 1'b0;
      wr_resp_reg        <= 1'b0;
      wr_accept_done_reg <= 1'b0;
      wr_upper_reg       <= 1'b0;
    end else begin
      if (aw_go) begin
        wr_busy_reg        <= 1'b1;
        wr_accept_done_reg <= 1'b0;
      end else if (wr_beat_done & wq_last) begin
        wr_busy_reg <= 1'b0;
      end
      if (wr_beat_done & wq_last) begin
        wr_resp_reg <= 1'b1;
      end else if (s_axi_bvalid & s_axi_bready) begin
        wr_resp_reg <= 1'b0;
      end
      if (w_go & w_last) begin
        wr_accept_done_reg <= 1'b1;
      end
      if (wr_beat_done) begin
        wr_upper_reg <= 1'b0;
      end else if (wr_gnt & ~wr_at_upper) begin
        wr_upper_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_go) begin
      wr_id_reg          <= s_axi_awid;
      wr_addr_reg        <= s_axi_awaddr[DtcmAw-1:0];
      wr_size_reg        <= aw_size;
      wr_burst_reg       <= s_axi_awburst;
      wr_wrap_reg        <= wrap_bytes_mask(s_axi_awlen, aw_size);
      wr_region_reg      <= aw_region;
      wr_accept_left_reg <= s_axi_awlen;
    end else begin
      if (w_go) begin
        wr_accept_left_reg <= wr_accept_left_reg - 8'd1;
      end
      if (wr_beat_done) begin
        wr_addr_reg[PageW-1:0] <=
            next_addr(wr_addr_reg[PageW-1:0], wr_size_reg, wr_burst_reg, wr_wrap_reg);
      end
    end
  end

  // the response waits until every write of the burst is answered, and is SLVERR when a
  // read-modify-write met an uncorrectable word or pair
  reg [CountW-1:0] wr_dtcm_open_reg;
  reg [CountW-1:0] wr_itcm_open_reg;
  reg wr_err_reg;

  wire [1:0] wr_tcm_resp = wr_err_reg ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_OKAY;

  assign s_axi_bvalid = rst_n & wr_resp_reg & (wr_dtcm_open_reg == 3'd0)
                      & (wr_itcm_open_reg == 3'd0);
  assign s_axi_bid = wr_id_reg;
  assign s_axi_bresp = wr_to_tcm ? wr_tcm_resp : `DKD_AXI_RESP_DECERR;

  // read burst state
  reg               rd_busy_reg;
  reg  [   IdW-1:0] rd_id_reg;
  reg  [DtcmAw-1:0] rd_addr_reg;
  reg  [       2:0] rd_size_reg;
  reg  [       1:0] rd_burst_reg;
  reg  [ PageW-1:0] rd_wrap_reg;
  reg  [       1:0] rd_region_reg;
  reg  [       7:0] rd_left_reg;
  reg               rd_upper_reg;
  reg  [CountW-1:0] rd_pending_reg;
  reg  [CountW-1:0] rd_dtcm_open_reg;
  reg  [CountW-1:0] rd_itcm_open_reg;

  wire              ar_go = s_axi_arvalid & s_axi_arready;
  wire [CountW-1:0] rq_count;
  wire              rq_push;

  assign s_axi_arready = rst_n & ~rd_busy_reg;

  // a beat starts only when the response queue has room for it. a word of one tcm, or a
  // decerr beat, waits until the other tcm has answered every read before it, so the
  // beats leave in order
  wire rd_to_tcm = |rd_region_reg;
  wire rd_two_words = rd_region_reg[1] & (rd_size_reg == SizeMax);
  wire rd_room = ({1'b0, rq_count} + {1'b0, rd_pending_reg}) < {1'b0, RqDepthWord};
  wire rd_start_ok = rd_upper_reg | rd_room;
  wire rd_itcm_clear = (rd_itcm_open_reg == 3'd0);
  wire rd_dtcm_clear = (rd_dtcm_open_reg == 3'd0);
  wire rd_order_ok = (rd_region_reg[0] | rd_itcm_clear) & (rd_region_reg[1] | rd_dtcm_clear);
  wire rd_at_upper = rd_two_words ? rd_upper_reg : rd_addr_reg[2];
  wire rd_last_word = ~rd_two_words | rd_upper_reg;
  wire rd_need = rd_busy_reg & rd_to_tcm & rd_start_ok & rd_order_ok;
  wire rd_gnt;
  wire rd_decerr_go = rd_busy_reg & ~rd_to_tcm & rd_room & rd_order_ok;
  wire rd_word_go = rd_gnt | rd_decerr_go;
  wire rd_beat_start = rd_word_go & ~rd_upper_reg;
  wire rd_beat_done = rd_word_go & rd_last_word;
  wire rd_burst_done = rd_beat_done & (rd_left_reg == 8'd0);
  wire [WordAddrW-1:0] rd_word_addr = {rd_addr_reg[DtcmAw-1:3], rd_at_upper};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg    <= 1'b0;
      rd_upper_reg   <= 1'b0;
      rd_pending_reg <= {CountW{1'b0}};
    end else begin
      if (ar_go) begin
        rd_busy_reg <= 1'b1;
      end else if (rd_burst_done) begin
        rd_busy_reg <= 1'b0;
      end
      if (rd_beat_done) begin
        rd_upper_reg <= 1'b0;
      end else if (rd_word_go) begin
        rd_upper_reg <= 1'b1;
      end
      rd_pending_reg <= rd_pending_reg + {{(CountW - 1) {1'b0}}, rd_beat_start}
                      - {{(CountW - 1) {1'b0}}, rq_push};
    end
  end

  always @(posedge clk) begin
    if (ar_go) begin
      rd_id_reg     <= s_axi_arid;
      rd_addr_reg   <= s_axi_araddr[DtcmAw-1:0];
      rd_size_reg   <= ar_size;
      rd_burst_reg  <= s_axi_arburst;
      rd_wrap_reg   <= wrap_bytes_mask(s_axi_arlen, ar_size);
      rd_region_reg <= ar_region;
      rd_left_reg   <= s_axi_arlen;
    end else if (rd_beat_done) begin
      rd_addr_reg[PageW-1:0] <= next_addr(
          rd_addr_reg[PageW-1:0], rd_size_reg, rd_burst_reg, rd_wrap_reg
      );
      rd_left_reg <= rd_left_reg - 8'd1;
    end
  end

  // answer records, one a granted access, so that no more accesses are open than they hold
  wire itcm_room;
  wire dtcm_room;

  // tcm ports, a request is held until granted and the other engine goes next
  reg  itcm_wr_first_reg;
  reg  dtcm_wr_first_reg;

  wire wr_itcm = wr_need & wr_region_reg[0] & itcm_room;
  wire wr_dtcm = wr_need & wr_region_reg[1] & dtcm_room;
  wire rd_itcm = rd_need & rd_region_reg[0] & itcm_room;
  wire rd_dtcm = rd_need & rd_region_reg[1] & dtcm_room;
  wire itcm_sel_wr = wr_itcm & (~rd_itcm | itcm_wr_first_reg);
  wire dtcm_sel_wr = wr_dtcm & (~rd_dtcm | dtcm_wr_first_reg);

  // debug takes a port only between burst words, because a waiting word must stay on the port
  reg  itcm_held_reg;
  reg  dtcm_held_reg;

  wire itcm_dbg = dbg_req & dbg_itcm & ~itcm_held_reg & itcm_room;
  wire dtcm_dbg = dbg_req & ~dbg_itcm & ~dtcm_held_reg & dtcm_room;
  wire itcm_burst_gnt = itcm_dma_gnt & ~itcm_dbg;
  wire dtcm_burst_gnt = dtcm_dma_gnt & ~dtcm_dbg;

  wire wr_itcm_gnt = itcm_burst_gnt & itcm_sel_wr;
  wire rd_itcm_gnt = itcm_burst_gnt & rd_itcm & ~itcm_sel_wr;
  wire wr_dtcm_gnt = dtcm_burst_gnt & dtcm_sel_wr;
  wire rd_dtcm_gnt = dtcm_burst_gnt & rd_dtcm & ~dtcm_sel_wr;

  assign wr_gnt = wr_itcm_gnt | wr_dtcm_gnt;
  assign rd_gnt = rd_itcm_gnt | rd_dtcm_gnt;

  always @(posedge clk) begin
    if (!rst_n) begin
      itcm_wr_first_reg <= 1'b0;
      dtcm_wr_first_reg <= 1'b0;
      itcm_held_reg     <= 1'b0;
      dtcm_held_reg     <= 1'b0;
    end else begin
      itcm_held_reg <= (wr_itcm | rd_itcm) & ~itcm_dbg & ~itcm_dma_gnt;
      dtcm_held_reg <= (wr_dtcm | rd_dtcm) & ~dtcm_dbg & ~dtcm_dma_gnt;
      if ((wr_itcm | rd_itcm) & ~itcm_dbg) begin
        itcm_wr_first_reg <= itcm_dma_gnt ? ~itcm_sel_wr : itcm_sel_wr;
      end
      if ((wr_dtcm | rd_dtcm) & ~dtcm_dbg) begin
        dtcm_wr_first_reg <= dtcm_dma_gnt ? ~dtcm_sel_wr : dtcm_sel_wr;
      end
    end
  end

  // a debug word goes to the i-tcm as its lane pair with the strobes of that word only
  wire [StrbW-1:0] dbg_pair_strb = dbg_addr[2] ? {dbg_wstrb, 4'd0} : {4'd0, dbg_wstrb};

  assign itcm_dma_req = rst_n & (wr_itcm | rd_itcm | itcm_dbg);
  assign itcm_dma_we = itcm_dbg ? dbg_we : itcm_sel_wr;
  assign itcm_dma_addr = itcm_dbg ? dbg_addr[ItcmAw-1:3]
                       : itcm_sel_wr ? wr_addr_reg[ItcmAw-1:3] : rd_addr_reg[ItcmAw-1:3];
  assign itcm_dma_wdata = itcm_dbg ? {dbg_wdata, dbg_wdata} : wq_data;
  assign itcm_dma_wstrb = itcm_dbg ? dbg_pair_strb : wq_strb;

  assign dtcm_dma_req = rst_n & (wr_dtcm | rd_dtcm | dtcm_dbg);
  assign dtcm_dma_we = dtcm_dbg ? dbg_we : dtcm_sel_wr;
  assign dtcm_dma_addr = dtcm_dbg ? dbg_addr : dtcm_sel_wr ? wr_word_addr : rd_word_addr;
  assign dtcm_dma_wdata = dtcm_dbg ? dbg_wdata : wr_word_data;
  assign dtcm_dma_wstrb = dtcm_dbg ? dbg_wstrb : wr_word_strb;

  // each tcm answers in the order its port accepted the accesses
  wire                dtcm_answer = dtcm_dma_rvalid | dtcm_dma_wdone;
  wire                itcm_answer = itcm_dma_rvalid | itcm_dma_wdone;
  /* verilator lint_off UNUSEDSIGNAL */
  // an answer always finds its record, the checker watches them
  wire                dtcm_ans_valid;
  wire                itcm_ans_valid;
  wire [  CountW-1:0] dtcm_ans_count;
  wire [  CountW-1:0] itcm_ans_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DtcmAnsW-1:0] dtcm_ans_data;
  wire [ItcmAnsW-1:0] itcm_ans_data;

  dkd_fifo #(
      .WIDTH  (DtcmAnsW),
      .DEPTH  (AnsDepth),
      .COUNT_W(CountW)
  ) u_dtcm_ans (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dtcm_dma_gnt),
      .in_ready (dtcm_room),
      .in_data  ({dtcm_dbg, rd_last_word, ~rd_two_words, rd_left_reg == 8'd0, rd_id_reg}),
      .out_valid(dtcm_ans_valid),
      .out_ready(dtcm_answer),
      .out_data (dtcm_ans_data),
      .count    (dtcm_ans_count)
  );

  dkd_fifo #(
      .WIDTH  (ItcmAnsW),
      .DEPTH  (AnsDepth),
      .COUNT_W(CountW)
  ) u_itcm_ans (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (itcm_dma_gnt),
      .in_ready (itcm_room),
      .in_data  ({itcm_dbg, rd_left_reg == 8'd0, rd_id_reg}),
      .out_valid(itcm_ans_valid),
      .out_ready(itcm_answer),
      .out_data (itcm_ans_data),
      .count    (itcm_ans_count)
  );

  wire dtcm_ans_dbg = dtcm_ans_data[DtcmAnsW-1];
  wire dtcm_ans_last_word = dtcm_ans_data[DtcmAnsW-2];
  wire dtcm_ans_single = dtcm_ans_data[DtcmAnsW-3];
  wire dtcm_ans_last_beat = dtcm_ans_data[DtcmAnsW-4];
  wire [IdW-1:0] dtcm_ans_id = dtcm_ans_data[IdW-1:0];
  wire itcm_ans_dbg = itcm_ans_data[ItcmAnsW-1];
  wire itcm_ans_last_beat = itcm_ans_data[ItcmAnsW-2];
  wire [IdW-1:0] itcm_ans_id = itcm_ans_data[IdW-1:0];
  wire dtcm_burst_rvalid = dtcm_dma_rvalid & ~dtcm_ans_dbg;
  wire dtcm_burst_wdone = dtcm_dma_wdone & ~dtcm_ans_dbg;
  wire itcm_burst_rvalid = itcm_dma_rvalid & ~itcm_ans_dbg;
  wire itcm_burst_wdone = itcm_dma_wdone & ~itcm_ans_dbg;
  wire burst_werr = (dtcm_burst_wdone & dtcm_dma_werr) | (itcm_burst_wdone & itcm_dma_werr);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_dtcm_open_reg <= 3'd0;
      rd_itcm_open_reg <= 3'd0;
      wr_dtcm_open_reg <= 3'd0;
      wr_itcm_open_reg <= 3'd0;
      wr_err_reg       <= 1'b0;
    end else begin
      rd_dtcm_open_reg <= rd_dtcm_open_reg + {2'b00, rd_dtcm_gnt} - {2'b00, dtcm_burst_rvalid};
      rd_itcm_open_reg <= rd_itcm_open_reg + {2'b00, rd_itcm_gnt} - {2'b00, itcm_burst_rvalid};
      wr_dtcm_open_reg <= wr_dtcm_open_reg + {2'b00, wr_dtcm_gnt} - {2'b00, dtcm_burst_wdone};
      wr_itcm_open_reg <= wr_itcm_open_reg + {2'b00, wr_itcm_gnt} - {2'b00, itcm_burst_wdone};
      if (aw_go) begin
        wr_err_reg <= 1'b0;
      end else if (burst_werr) begin
        wr_err_reg <= 1'b1;
      end
    end
  end

  // debug completion at its answer, the i-tcm word taken from its pair
  reg dbg_upper_reg;

  always @(posedge clk) begin
    if (itcm_dbg & itcm_dma_gnt) begin
      dbg_upper_reg <= dbg_addr[2];
    end
  end

  wire dtcm_dbg_done = dtcm_answer & dtcm_ans_dbg;
  wire itcm_dbg_done = itcm_answer & itcm_ans_dbg;
  wire [Xlen-1:0] itcm_dbg_word = dbg_upper_reg ? itcm_dma_rdata[DataW-1:Xlen]
                                : itcm_dma_rdata[Xlen-1:0];

  assign dbg_gnt = (itcm_dbg & itcm_dma_gnt) | (dtcm_dbg & dtcm_dma_gnt);
  assign dbg_done = dtcm_dbg_done | itcm_dbg_done;
  assign dbg_rdata = itcm_dbg_done ? itcm_dbg_word : dtcm_dma_rdata;
  assign dbg_err = itcm_dbg_done ? ((itcm_dma_rvalid & itcm_dma_rerr) | (itcm_dma_wdone & itcm_dma_werr))
                 : dtcm_dbg_done & ((dtcm_dma_rvalid & dtcm_dma_rerr) | (dtcm_dma_wdone & dtcm_dma_werr));

  // decerr beats return one cycle after they start
  reg           ret_fast_reg;
  reg           ret_last_beat_reg;
  reg [IdW-1:0] ret_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_fast_reg <= 1'b0;
    end else begin
      ret_fast_reg <= rd_decerr_go;
    end
  end

  always @(posedge clk) begin
    if (rd_decerr_go) begin
      ret_last_beat_reg <= rd_left_reg == 8'd0;
      ret_id_reg        <= rd_id_reg;
    end
  end

  // returned word or pair, from a decerr beat or a tcm answer
  reg [Xlen-1:0] ret_lower_reg;
  reg ret_lower_err_reg;

  wire ret_valid = ret_fast_reg | dtcm_burst_rvalid | itcm_burst_rvalid;
  wire ret_last_word = ~dtcm_burst_rvalid | dtcm_ans_last_word;
  wire                 ret_last_beat = ret_fast_reg ? ret_last_beat_reg
                                     : itcm_burst_rvalid ? itcm_ans_last_beat : dtcm_ans_last_beat;
  wire [IdW-1:0] ret_id = ret_fast_reg ? ret_id_reg : itcm_burst_rvalid ? itcm_ans_id : dtcm_ans_id;
  wire [Xlen-1:0] ret_word = dtcm_dma_rdata;
  wire ret_word_err = dtcm_dma_rerr | (~dtcm_ans_single & ret_lower_err_reg);

  always @(posedge clk) begin
    if (dtcm_burst_rvalid & ~dtcm_ans_last_word) begin
      ret_lower_reg     <= ret_word;
      ret_lower_err_reg <= dtcm_dma_rerr;
    end
  end

  wire [DataW-1:0] dtcm_beat = dtcm_ans_single ? {ret_word, ret_word} : {ret_word, ret_lower_reg};
  wire [DataW-1:0] ret_beat = ret_fast_reg ? {DataW{1'b0}}
                            : itcm_burst_rvalid ? itcm_dma_rdata : dtcm_beat;
  wire ret_err = itcm_burst_rvalid ? itcm_dma_rerr : ret_word_err;
  wire [1:0] ret_resp = ret_fast_reg ?
  `DKD_AXI_RESP_DECERR
  : ret_err ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_OKAY;

  assign rq_push = ret_valid & ret_last_word;

  // read response queue
  /* verilator lint_off UNUSEDSIGNAL */
  // the start credit keeps the queue from overflowing, the checker watches it
  wire           rq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire           rq_out_valid;
  wire [RqW-1:0] rq_out_data;

  dkd_fifo #(
      .WIDTH  (RqW),
      .DEPTH  (RqDepth),
      .COUNT_W(CountW)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_push),
      .in_ready (rq_in_ready),
      .in_data  ({ret_id, ret_last_beat, ret_resp, ret_beat}),
      .out_valid(rq_out_valid),
      .out_ready(s_axi_rready & rst_n),
      .out_data (rq_out_data),
      .count    (rq_count)
  );

  assign s_axi_rvalid = rst_n & rq_out_valid;
  assign s_axi_rdata  = rq_out_data[DataW-1:0];
  assign s_axi_rresp  = rq_out_data[DataW+:2];
  assign s_axi_rlast  = rq_out_data[DataW+2];
  assign s_axi_rid    = rq_out_data[DataW+3+:IdW];

endmodule
