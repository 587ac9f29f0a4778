module dkd_axi_master_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         dr_ready,
    input logic         dw_ready,
    input logic         drr_valid,
    input logic         dwr_valid,
    input logic [  2:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  2:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  2:0] m_axi_bid,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  2:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         pdev_tag_out_valid,
    input logic         sdev_tag_out_valid,
    input logic         b_out_valid,
    input logic         r_pdev,
    input logic         r_sdev,
    input logic         b_dev,
    input logic         b_wb,
    input logic         line_beat_valid,
    input logic [  2:0] line_beat_id,
    input logic         line_beat_last,
    input logic         dc_wb_valid,
    input logic         dc_wb_ready,
    input logic         dc_wb_resp_valid,
    input logic         dr_valid,
    input logic         dr_primary,
    input logic [  1:0] dr_ctx,
    input logic         dr_debug,
    input logic [  1:0] drr_ctx,
    input logic         drr_debug,
    input logic         dw_valid,
    input logic [  1:0] dw_ctx,
    input logic         dw_debug,
    input logic [  1:0] dwr_ctx,
    input logic         dwr_debug,
    input logic [  1:0] dc_wb_resp_tag
);

  localparam logic [2:0] IdPdev = 3'd6;
  localparam logic [2:0] IdSdev = 3'd7;
  localparam logic [2:0] IdWdev = 3'd0;

  // nothing moves while reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready
                 && !dr_ready && !dw_ready);

  // requests stay unchanged until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arsize
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awsize
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));
  // line reads are four beats of 16 bytes from a line base, device reads one beat
  a_ar_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && (m_axi_arid != IdPdev) && (m_axi_arid != IdSdev) |->
      m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 && m_axi_araddr[5:0] == 6'd0);
  a_ar_dev :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && ((m_axi_arid == IdPdev) || (m_axi_arid == IdSdev)) |-> m_axi_arlen == 8'd0);
  a_aw_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid == IdWdev && m_axi_awlen == 8'd0)
                        || (m_axi_awid[2] && m_axi_awlen == 8'd3 && m_axi_awsize == 3'd4
                            && m_axi_awaddr[5:0] == 6'd0));

  // a line read id is reused only after its last beat, and beats arrive only on busy ids
  logic [5:0] line_busy;
  logic [3:0] wb_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_busy <= '0;
      wb_busy   <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid < 3'd6) begin
        a_line_id_free :
        assert (!line_busy[m_axi_arid])
        else $error("line read on busy id %0d", m_axi_arid);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid < 3'd6) begin
        a_line_beat_busy :
        assert (line_busy[m_axi_rid])
        else $error("line beat on idle id %0d", m_axi_rid);
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid[2]) begin
        a_wb_id_free :
        assert (!wb_busy[m_axi_awid[1:0]])
        else $error("write-back on busy id %0d", m_axi_awid);
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid[2]) begin
        a_wb_resp_busy :
        assert (wb_busy[m_axi_bid[1:0]])
        else $error("write-back response on idle id %0d", m_axi_bid);
      end
      for (int i = 0; i < 6; i++) begin
        if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == i) line_busy[i] <= 1'b1;
        else if (m_axi_rvalid && m_axi_rready && m_axi_rlast && int'(m_axi_rid) == i)
          line_busy[i] <= 1'b0;
      end
      for (int i = 0; i < 4; i++) begin
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == 3'(4 + i)) wb_busy[i] <= 1'b1;
        else if (m_axi_bvalid && m_axi_bready && m_axi_bid == 3'(4 + i)) wb_busy[i] <= 1'b0;
      end
    end
  end

  // every device response finds its requester waiting
  a_r_pdev_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && (m_axi_rid == IdPdev) |-> pdev_tag_out_valid && m_axi_rlast);
  a_r_sdev_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && (m_axi_rid == IdSdev) |-> sdev_tag_out_valid && m_axi_rlast);
  a_b_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && (m_axi_bid == IdWdev) |-> b_out_valid);

  // one answer per response beat, one cycle later
  a_drr_source :
  assert property (@(posedge clk) disable iff (!rst_n) drr_valid |-> $past(r_pdev || r_sdev));
  a_dwr_source :
  assert property (@(posedge clk) disable iff (!rst_n) dwr_valid |-> $past(b_dev));
  a_line_source :
  assert property (@(posedge clk) disable iff (!rst_n) line_beat_valid |-> $past(
      m_axi_rvalid
  ) && $past(
      m_axi_rid
  ) == line_beat_id && $past(
      m_axi_rlast
  ) == line_beat_last);
  a_wb_resp_source :
  assert property (@(posedge clk) disable iff (!rst_n) dc_wb_resp_valid |-> $past(b_wb));

  // owners of the device ids and the primary's claim on AR, also proved in
  // formal/axi. Each queued secondary read keeps the number of primary reads
  // accepted before it, and must not go out before they have.
  logic [2:0] pdev_owner[$];
  logic [2:0] sdev_owner[$];
  logic [2:0] dev_writer[$];
  int unsigned sdev_behind[$];
  int unsigned primary_taken;
  int unsigned primary_sent;
  int unsigned primary_passed;
  logic [2:0] pdev_front;
  logic [2:0] sdev_front;
  logic [2:0] writer_front;
  int unsigned sdev_needed;
  wire ar_hs = m_axi_arvalid && m_axi_arready;

  always_comb begin
    pdev_front = pdev_owner.size() != 0 ? pdev_owner[0] : 3'd0;
    sdev_front = sdev_owner.size() != 0 ? sdev_owner[0] : 3'd0;
    writer_front = dev_writer.size() != 0 ? dev_writer[0] : 3'd0;
    sdev_needed = sdev_behind.size() != 0 ? sdev_behind[0] : 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pdev_owner.delete();
      sdev_owner.delete();
      dev_writer.delete();
      sdev_behind.delete();
      primary_taken <= 0;
      primary_sent <= 0;
      primary_passed <= 0;
    end else begin
      if (dr_valid && dr_ready && dr_primary) begin
        pdev_owner.push_back({dr_debug, dr_ctx});
        primary_taken <= primary_taken + 1;
      end
      if (dr_valid && dr_ready && !dr_primary) begin
        sdev_owner.push_back({dr_debug, dr_ctx});
        sdev_behind.push_back(primary_taken);
      end
      if (dw_valid && dw_ready) dev_writer.push_back({dw_debug, dw_ctx});
      if (r_pdev && pdev_owner.size() != 0) void'(pdev_owner.pop_front());
      if (r_sdev && sdev_owner.size() != 0) void'(sdev_owner.pop_front());
      if (b_dev && dev_writer.size() != 0) void'(dev_writer.pop_front());
      if (ar_hs && m_axi_arid == IdSdev && sdev_behind.size() != 0) void'(sdev_behind.pop_front());
      if (ar_hs && m_axi_arid == IdPdev) begin
        primary_sent <= primary_sent + 1;
        primary_passed <= 0;
      end else if (ar_hs && primary_sent != primary_taken) begin
        primary_passed <= primary_passed + 1;
      end
    end
  end

  a_pdev_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_pdev |=> drr_valid && {drr_debug, drr_ctx} == $past(pdev_front));
  a_sdev_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_sdev |=> drr_valid && {drr_debug, drr_ctx} == $past(sdev_front));
  a_writer_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_dev |=> dwr_valid && {dwr_debug, dwr_ctx} == $past(writer_front));
  a_wb_resp_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_wb |=> dc_wb_resp_valid && dc_wb_resp_tag == $past(m_axi_bid[1:0]));
  a_primary_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_hs && m_axi_arid == IdSdev |-> primary_sent >= sdev_needed);
  a_primary_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) primary_passed <= 1);

endmodule

bind dkd_axi_master dkd_axi_master_chk u_axi_master_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dr_ready          (dr_ready),
    .dw_ready          (dw_ready),
    .drr_valid         (drr_valid),
    .dwr_valid         (dwr_valid),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .pdev_tag_out_valid(u_read.pdev_tag_out_valid),
    .sdev_tag_out_valid(u_read.sdev_tag_out_valid),
    .b_out_valid       (u_write.b_out_valid),
    .r_pdev            (u_read.r_pdev),
    .r_sdev            (u_read.r_sdev),
    .b_dev             (u_write.b_dev),
    .b_wb              (u_write.b_wb),
    .line_beat_valid   (line_beat_valid),
    .line_beat_id      (line_beat_id),
    .line_beat_last    (line_beat_last),
    .dc_wb_valid       (dc_wb_valid),
    .dc_wb_ready       (dc_wb_ready),
    .dc_wb_resp_valid  (dc_wb_resp_valid),
    .dr_valid          (dr_valid),
    .dr_primary        (dr_primary),
    .dr_ctx            (dr_ctx),
    .dr_debug          (dr_debug),
    .drr_ctx           (drr_ctx),
    .drr_debug         (drr_debug),
    .dw_valid          (dw_valid),
    .dw_ctx            (dw_ctx),
    .dw_debug          (dw_debug),
    .dwr_ctx           (dwr_ctx),
    .dwr_debug         (dwr_debug),
    .dc_wb_resp_tag    (dc_wb_resp_tag)
);
