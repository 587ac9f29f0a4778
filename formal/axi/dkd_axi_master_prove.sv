`include "dkd_defs.vh"

module dkd_axi_master_prove (
    input wire         clk,
    input wire         rst_n,
    input wire         dr_valid,
    input wire [  1:0] dr_ctx,
    input wire         dr_primary,
    input wire [ 31:0] dr_addr,
    input wire [  1:0] dr_size,
    input wire         dr_debug,
    input wire         dw_valid,
    input wire [  1:0] dw_ctx,
    input wire [ 31:0] dw_addr,
    input wire [  1:0] dw_size,
    input wire [ 31:0] dw_data,
    input wire [  3:0] dw_strb,
    input wire         dw_debug,
    input wire         ic_rd_valid,
    input wire         ic_rd_slot,
    input wire [ 31:0] ic_rd_addr,
    input wire         dc_rd_valid,
    input wire [  1:0] dc_rd_mshr,
    input wire [ 31:0] dc_rd_addr,
    input wire         dc_wb_valid,
    input wire [  1:0] dc_wb_tag,
    input wire [ 31:0] dc_wb_addr,
    input wire         m_axi_awready,
    input wire         m_axi_wready,
    input wire [  2:0] m_axi_bid,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_arready,
    input wire [  2:0] m_axi_rid,
    input wire [127:0] m_axi_rdata,
    input wire [  1:0] m_axi_rresp,
    input wire         m_axi_rlast,
    input wire         m_axi_rvalid,
    input wire         watch_read,
    input wire         watch_write
);

  localparam [2:0] IdPdev = `DKD_RID_PDEV;
  localparam [2:0] IdSdev = `DKD_RID_SDEV;
  localparam [2:0] IdWdev = `DKD_WID_DEV;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  wire dr_ready;
  wire drr_valid;
  wire [1:0] drr_ctx;
  wire drr_debug;
  wire [31:0] drr_data;
  wire drr_err;
  wire dw_ready;
  wire dwr_valid;
  wire [1:0] dwr_ctx;
  wire dwr_debug;
  wire dwr_err;
  wire ic_rd_ready;
  wire dc_rd_ready;
  wire line_beat_valid;
  wire [2:0] line_beat_id;
  wire [1:0] line_beat_index;
  wire [127:0] line_beat_data;
  wire line_beat_err;
  wire line_beat_last;
  wire dc_wb_ready;
  wire dc_wb_resp_valid;
  wire [1:0] dc_wb_resp_tag;
  wire dc_wb_resp_err;
  wire [2:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [2:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;

  dkd_axi_master u_master (
      .clk             (clk),
      .rst_n           (rst_n),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_ctx          (dr_ctx),
      .dr_primary      (dr_primary),
      .dr_addr         (dr_addr),
      .dr_size         (dr_size),
      .dr_debug        (dr_debug),
      .drr_valid       (drr_valid),
      .drr_ctx         (drr_ctx),
      .drr_debug       (drr_debug),
      .drr_data        (drr_data),
      .drr_err         (drr_err),
      .dw_valid        (dw_valid),
      .dw_ready        (dw_ready),
      .dw_ctx          (dw_ctx),
      .dw_addr         (dw_addr),
      .dw_size         (dw_size),
      .dw_data         (dw_data),
      .dw_strb         (dw_strb),
      .dw_debug        (dw_debug),
      .dwr_valid       (dwr_valid),
      .dwr_ctx         (dwr_ctx),
      .dwr_debug       (dwr_debug),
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
      .dc_wb_data      (512'd0),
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

  // handshakes
  wire dr_hs = dr_valid && dr_ready;
  wire dw_hs = dw_valid && dw_ready;
  wire dc_hs = dc_rd_valid && dc_rd_ready;
  wire ic_hs = ic_rd_valid && ic_rd_ready;
  wire wb_hs = dc_wb_valid && dc_wb_ready;
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire b_hs = m_axi_bvalid && m_axi_bready;
  wire [2:0] dc_id = {1'b0, dc_rd_mshr};
  wire [2:0] ic_id = {2'b10, ic_rd_slot};

  // line reads per id: accepted from a cache, sent on AR, beats received, and
  // the last beat passed back to the cache
  reg [5:0] line_asked_reg;
  reg [5:0] line_sent_reg;
  reg [5:0] line_busy_reg;
  reg [1:0] line_beat_reg[0:7];
  reg [31:0] line_addr_reg[0:7];

  // device reads per id: accepted and not yet sent, sent and not yet answered
  reg [2:0] dev_asked_reg[0:7];
  reg [2:0] dev_sent_reg[0:7];

  // device reads in flight per requester, contexts 0 to 3 and debug 4
  reg [4:0] reader_busy_reg;
  wire [2:0] dr_who = dr_debug ? 3'd4 : {1'b0, dr_ctx};
  wire [2:0] drr_who = drr_debug ? 3'd4 : {1'b0, drr_ctx};

  // device writes accepted and not answered, and write-back tags in use
  reg [3:0] dev_writes_reg;
  reg [3:0] dev_aw_reg;
  reg [3:0] wb_busy_reg;
  reg [3:0] wb_aw_reg;

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_asked_reg <= 6'd0;
      line_sent_reg <= 6'd0;
      line_busy_reg <= 6'd0;
      dev_asked_reg[6] <= 3'd0;
      dev_asked_reg[7] <= 3'd0;
      dev_sent_reg[6] <= 3'd0;
      dev_sent_reg[7] <= 3'd0;
      reader_busy_reg <= 5'd0;
      dev_writes_reg <= 4'd0;
      dev_aw_reg <= 4'd0;
      wb_busy_reg <= 4'd0;
      wb_aw_reg <= 4'd0;
      for (i = 0; i < 6; i = i + 1) line_beat_reg[i] <= 2'd0;
    end else begin
      if (dc_hs) begin
        line_asked_reg[dc_id] <= 1'b1;
        line_busy_reg[dc_id] <= 1'b1;
        line_addr_reg[dc_id] <= dc_rd_addr;
      end
      if (ic_hs) begin
        line_asked_reg[ic_id] <= 1'b1;
        line_busy_reg[ic_id] <= 1'b1;
        line_addr_reg[ic_id] <= ic_rd_addr;
      end
      if (ar_hs && m_axi_arid < 3'd6) begin
        line_asked_reg[m_axi_arid] <= 1'b0;
        line_sent_reg[m_axi_arid]  <= 1'b1;
      end
      if (r_hs && m_axi_rid < 3'd6) begin
        line_beat_reg[m_axi_rid] <= line_beat_reg[m_axi_rid] + 1'b1;
        if (m_axi_rlast) line_sent_reg[m_axi_rid] <= 1'b0;
      end
      if (line_beat_valid && line_beat_last) line_busy_reg[line_beat_id] <= 1'b0;
      for (i = 6; i < 8; i = i + 1) begin
        dev_asked_reg[i] <= dev_asked_reg[i] + (dr_hs && (dr_primary ? 6 : 7) == i) -
            (ar_hs && m_axi_arid == i);
        dev_sent_reg[i] <= dev_sent_reg[i] + (ar_hs && m_axi_arid == i) - (r_hs && m_axi_rid == i);
      end
      if (dr_hs) reader_busy_reg[dr_who] <= 1'b1;
      if (drr_valid) reader_busy_reg[drr_who] <= 1'b0;
      dev_writes_reg <= dev_writes_reg + dw_hs - (b_hs && m_axi_bid == IdWdev);
      dev_aw_reg <= dev_aw_reg + (aw_hs && m_axi_awid == IdWdev) - (b_hs && m_axi_bid == IdWdev);
      if (wb_hs) wb_busy_reg[dc_wb_tag] <= 1'b1;
      if (dc_wb_resp_valid) wb_busy_reg[dc_wb_resp_tag] <= 1'b0;
      if (aw_hs && m_axi_awid[2]) wb_aw_reg[m_axi_awid[1:0]] <= 1'b1;
      if (b_hs && m_axi_bid[2]) wb_aw_reg[m_axi_bid[1:0]] <= 1'b0;
    end
  end

  // requests held last cycle without being taken
  reg dr_wait_reg;
  reg dw_wait_reg;
  reg dc_wait_reg;
  reg ic_wait_reg;
  reg wb_wait_reg;
  reg [38:0] dr_prev;
  reg [72:0] dw_prev;
  reg [33:0] dc_prev;
  reg [32:0] ic_prev;
  reg [33:0] wb_prev;
  wire [38:0] dr_now = {dr_ctx, dr_primary, dr_addr, dr_size, dr_debug};
  wire [72:0] dw_now = {dw_ctx, dw_addr, dw_size, dw_data, dw_strb};
  wire [33:0] dc_now = {dc_rd_mshr, dc_rd_addr};
  wire [32:0] ic_now = {ic_rd_slot, ic_rd_addr};
  wire [33:0] wb_now = {dc_wb_tag, dc_wb_addr};

  always @(posedge clk) begin
    if (!rst_n) begin
      dr_wait_reg <= 1'b0;
      dw_wait_reg <= 1'b0;
      dc_wait_reg <= 1'b0;
      ic_wait_reg <= 1'b0;
      wb_wait_reg <= 1'b0;
    end else begin
      dr_wait_reg <= dr_valid && !dr_ready;
      dw_wait_reg <= dw_valid && !dw_ready;
      dc_wait_reg <= dc_rd_valid && !dc_rd_ready;
      ic_wait_reg <= ic_rd_valid && !ic_rd_ready;
      wb_wait_reg <= dc_wb_valid && !dc_wb_ready;
    end
    dr_prev <= dr_now;
    dw_prev <= dw_now;
    dc_prev <= dc_now;
    ic_prev <= ic_now;
    wb_prev <= wb_now;
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      // every requester holds its request unchanged until it is taken
      if (dr_wait_reg) assume (dr_valid && dr_now == dr_prev);
      if (dw_wait_reg) assume (dw_valid && dw_now == dw_prev);
      if (dc_wait_reg) assume (dc_rd_valid && dc_now == dc_prev);
      if (ic_wait_reg) assume (ic_rd_valid && ic_now == ic_prev);
      if (wb_wait_reg) assume (dc_wb_valid && wb_now == wb_prev);
      // a context or debug has one device read in flight, and debug reads are
      // secondary reads
      if (dr_valid && !dr_wait_reg) assume (!reader_busy_reg[dr_who]);
      if (dr_debug) assume (!dr_primary);
      // an MSHR, a fill slot or a write-back tag is asked again only once its
      // last beat or its response has been passed back
      if (dc_rd_valid && !dc_wait_reg) assume (!line_busy_reg[dc_id]);
      if (ic_rd_valid && !ic_wait_reg) assume (!line_busy_reg[ic_id]);
      if (dc_wb_valid && !wb_wait_reg) assume (!wb_busy_reg[dc_wb_tag]);
      // the slave answers only sent reads and writes, the beats of a line in
      // order with the last one marked
      if (m_axi_rvalid && m_axi_rid < 3'd6) begin
        assume (line_sent_reg[m_axi_rid] && m_axi_rlast == (line_beat_reg[m_axi_rid] == 2'd3));
      end
      if (m_axi_rvalid && m_axi_rid >= 3'd6) assume (dev_sent_reg[m_axi_rid] != 3'd0 && m_axi_rlast);
      if (m_axi_bvalid) begin
        assume (m_axi_bid == IdWdev || m_axi_bid[2]);
        if (m_axi_bid == IdWdev) assume (dev_aw_reg != 4'd0);
        if (m_axi_bid[2]) assume (wb_aw_reg[m_axi_bid[1:0]]);
      end
    end
  end

  // last cycle's R and B beats
  reg r_prev;
  reg [2:0] rid_prev;
  reg [127:0] rdata_prev;
  reg rerr_prev;
  reg rlast_prev;
  reg [1:0] rindex_prev;
  reg b_prev;
  reg [2:0] bid_prev;
  reg berr_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_prev <= 1'b0;
      b_prev <= 1'b0;
    end else begin
      r_prev <= r_hs;
      b_prev <= b_hs;
    end
    rid_prev <= m_axi_rid;
    rdata_prev <= m_axi_rdata;
    rerr_prev <= m_axi_rresp[1];
    rlast_prev <= m_axi_rlast;
    rindex_prev <= (m_axi_rid < 3'd6) ? line_beat_reg[m_axi_rid] : 2'd0;
    bid_prev <= m_axi_bid;
    berr_prev <= m_axi_bresp[1];
  end

  // one watched device read, from its acceptance to its data
  reg rd_armed_reg;
  reg rd_watch_reg;
  reg rd_sent_reg;
  reg rd_last_reg;
  reg [2:0] rd_id_reg;
  reg [2:0] rd_who_reg;
  reg [1:0] rd_lane_reg;
  reg [2:0] rd_ahead_reg;
  reg [3:0] rd_resp_ahead_reg;
  reg [2:0] rd_earlier_reg;
  reg [1:0] rd_passed_reg;
  reg rd_overtaken_reg;

  wire [2:0] dr_id = dr_primary ? IdPdev : IdSdev;
  wire rd_start = watch_read && dr_hs && !rd_armed_reg;
  wire rd_ar_own = ar_hs && m_axi_arid == rd_id_reg;
  wire rd_r_own = r_hs && m_axi_rid == rd_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_armed_reg <= 1'b0;
      rd_watch_reg <= 1'b0;
      rd_last_reg <= 1'b0;
      rd_overtaken_reg <= 1'b0;
      rd_passed_reg <= 2'd0;
    end else begin
      rd_last_reg <= 1'b0;
      if (rd_start) begin
        rd_armed_reg <= 1'b1;
        rd_watch_reg <= 1'b1;
        rd_sent_reg <= 1'b0;
        rd_id_reg <= dr_id;
        rd_who_reg <= dr_who;
        rd_lane_reg <= dr_addr[3:2];
        rd_ahead_reg <= dev_asked_reg[dr_id] - (ar_hs && m_axi_arid == dr_id);
        rd_resp_ahead_reg <= dev_asked_reg[dr_id] + dev_sent_reg[dr_id] - (r_hs && m_axi_rid == dr_id);
        rd_earlier_reg <= dev_asked_reg[IdSdev] - (ar_hs && m_axi_arid == IdSdev);
        rd_passed_reg <= 2'd0;
      end else if (rd_watch_reg) begin
        if (!rd_sent_reg && ar_hs) begin
          if (rd_ar_own) begin
            if (rd_ahead_reg == 3'd0) rd_sent_reg <= 1'b1;
            else rd_ahead_reg <= rd_ahead_reg - 1'b1;
          end else if (rd_id_reg == IdPdev && rd_passed_reg != 2'd3) begin
            rd_passed_reg <= rd_passed_reg + 1'b1;
          end
          if (m_axi_arid == IdSdev && rd_id_reg == IdPdev) begin
            if (rd_earlier_reg != 3'd0) rd_earlier_reg <= rd_earlier_reg - 1'b1;
            else rd_overtaken_reg <= 1'b1;
          end
        end
        if (rd_r_own) begin
          if (rd_resp_ahead_reg == 4'd0) begin
            rd_watch_reg <= 1'b0;
            rd_last_reg  <= 1'b1;
          end else begin
            rd_resp_ahead_reg <= rd_resp_ahead_reg - 1'b1;
          end
        end
      end
    end
  end

  // one watched device write, from its acceptance to its response
  reg wr_armed_reg;
  reg wr_watch_reg;
  reg wr_last_reg;
  reg [2:0] wr_who_reg;
  reg [3:0] wr_ahead_reg;
  wire [2:0] dw_who = dw_debug ? 3'd4 : {1'b0, dw_ctx};
  wire [2:0] dwr_who = dwr_debug ? 3'd4 : {1'b0, dwr_ctx};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_armed_reg <= 1'b0;
      wr_watch_reg <= 1'b0;
      wr_last_reg  <= 1'b0;
    end else begin
      wr_last_reg <= 1'b0;
      if (watch_write && dw_hs && !wr_armed_reg) begin
        wr_armed_reg <= 1'b1;
        wr_watch_reg <= 1'b1;
        wr_who_reg <= dw_who;
        wr_ahead_reg <= dev_writes_reg - (b_hs && m_axi_bid == IdWdev);
      end else if (wr_watch_reg && b_hs && m_axi_bid == IdWdev) begin
        if (wr_ahead_reg == 4'd0) begin
          wr_watch_reg <= 1'b0;
          wr_last_reg  <= 1'b1;
        end else begin
          wr_ahead_reg <= wr_ahead_reg - 1'b1;
        end
      end
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      // a read id goes out once per request, and a line id only while no
      // burst of it is outstanding
      if (ar_hs && m_axi_arid < 3'd6) begin
        assert (line_asked_reg[m_axi_arid] && !line_sent_reg[m_axi_arid]);
        assert (m_axi_araddr == line_addr_reg[m_axi_arid] && m_axi_arlen == 8'd3);
      end
      if (ar_hs && m_axi_arid >= 3'd6) begin
        assert (dev_asked_reg[m_axi_arid] != 3'd0 && dev_sent_reg[m_axi_arid] < 3'd4);
        assert (m_axi_arlen == 8'd0);
      end
      // line beats go back as they came, with their id and index
      assert (line_beat_valid == (r_prev && rid_prev < 3'd6));
      if (line_beat_valid) begin
        assert (line_beat_id == rid_prev && line_beat_index == rindex_prev);
        assert (line_beat_last == rlast_prev && line_beat_err == rerr_prev);
        assert (line_beat_data == rdata_prev);
      end
      // device data goes back to the requester of the read
      assert (drr_valid == (r_prev && rid_prev >= 3'd6));
      if (rd_last_reg) begin
        assert (drr_valid && drr_who == rd_who_reg && drr_err == rerr_prev);
        assert (drr_data == rdata_prev[rd_lane_reg*32+:32]);
      end
      // write responses go back by id, device ones to the writer
      assert (dc_wb_resp_valid == (b_prev && bid_prev[2]));
      if (dc_wb_resp_valid) assert (dc_wb_resp_tag == bid_prev[1:0] && dc_wb_resp_err == berr_prev);
      assert (dwr_valid == (b_prev && bid_prev == IdWdev));
      if (wr_last_reg) assert (dwr_valid && dwr_who == wr_who_reg && dwr_err == berr_prev);
      // a primary read waits for at most one other read on AR, and no
      // secondary read accepted after it goes out before it
      assert (rd_passed_reg <= 2'd1);
      assert (!rd_overtaken_reg);
    end
  end

`ifdef DKD_AXI_COVER
  // a primary read behind a presented read, a device read answered behind
  // another of its id, a write answered, and two line reads interleaved
  reg [5:0] beats_open;
  always @(*) begin
    for (i = 0; i < 6; i = i + 1) beats_open[i] = line_beat_reg[i] != 2'd0;
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      cover (rd_watch_reg && rd_sent_reg && rd_id_reg == IdPdev && rd_passed_reg == 2'd1);
      cover (rd_last_reg && rd_id_reg == IdSdev && drr_who == 3'd4);
      cover (wr_last_reg && wr_who_reg == 3'd3);
      cover (line_beat_valid && line_beat_last && (beats_open & ~(6'd1 << line_beat_id)) != 6'd0);
    end
  end
`endif

endmodule
