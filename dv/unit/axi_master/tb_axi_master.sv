`include "dkd_defs.vh"

module tb_axi_master;

  localparam int NumCtx = 4;
  localparam int Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic dr_valid = 1'b0;
  logic dr_ready;
  logic [1:0] dr_ctx = '0;
  logic dr_primary = 1'b0;
  logic [31:0] dr_addr = '0;
  logic [1:0] dr_size = '0;
  logic drr_valid;
  logic [1:0] drr_ctx;
  logic [31:0] drr_data;
  logic drr_err;
  logic dw_valid = 1'b0;
  logic dw_ready;
  logic [1:0] dw_ctx = '0;
  logic [31:0] dw_addr = '0;
  logic [1:0] dw_size = '0;
  logic [31:0] dw_data = '0;
  logic [3:0] dw_strb = '0;
  logic dwr_valid;
  logic [1:0] dwr_ctx;
  logic dwr_err;

  logic [2:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready = 1'b0;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b0;
  logic [2:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;
  logic [2:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready = 1'b0;
  logic [2:0] rid = '0;
  logic [127:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  dkd_axi_master dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dr_valid     (dr_valid),
      .dr_ready     (dr_ready),
      .dr_ctx       (dr_ctx),
      .dr_primary   (dr_primary),
      .dr_addr      (dr_addr),
      .dr_size      (dr_size),
      .drr_valid    (drr_valid),
      .drr_ctx      (drr_ctx),
      .drr_data     (drr_data),
      .drr_err      (drr_err),
      .dw_valid     (dw_valid),
      .dw_ready     (dw_ready),
      .dw_ctx       (dw_ctx),
      .dw_addr      (dw_addr),
      .dw_size      (dw_size),
      .dw_data      (dw_data),
      .dw_strb      (dw_strb),
      .dwr_valid    (dwr_valid),
      .dwr_ctx      (dwr_ctx),
      .dwr_err      (dwr_err),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // device model: data is a function of the address, errors on two address bits
  function automatic logic [31:0] word_at(logic [31:0] addr);
    logic [31:0] word = {addr[31:2], 2'b00};
    return word * 32'h9E37_79B9 ^ 32'h5A5A_0F0F;
  endfunction

  function automatic logic [1:0] resp_at(logic [31:0] addr, bit write);
    if (addr[11:8] == 4'hE) return write ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_DECERR;
    if (addr[11:8] == 4'hF) return `DKD_AXI_RESP_SLVERR;
    return `DKD_AXI_RESP_OKAY;
  endfunction

  int arready_percent = 60;
  int awready_percent = 60;
  int wready_percent = 60;
  int rvalid_percent = 50;
  int bvalid_percent = 50;

  typedef struct {
    logic [2:0]  id;
    logic [31:0] addr;
  } read_t;

  read_t pdev_q[$];
  read_t sdev_q[$];
  logic [31:0] ar_order[$];
  logic [31:0] aw_q[$];
  logic [2:0] aw_size_q[$];
  logic [127:0] w_data_q[$];
  logic [15:0] w_strb_q[$];
  int n_ar = 0;
  int n_aw = 0;
  int n_w = 0;

  // address and data channels, checked as they are accepted
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      pdev_q.delete();
      sdev_q.delete();
      aw_q.delete();
      aw_size_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
    end
    arready = ($urandom_range(99) < arready_percent);
    awready = ($urandom_range(99) < awready_percent);
    wready  = ($urandom_range(99) < wready_percent);
    #1;
    if (arvalid && arready) begin
      read_t r;
      if (arlen != 0 || arburst != `DKD_AXI_BURST_INCR || arlock || arcache != 0 || arprot != 0) begin
        $fatal(1, "read attributes len %0d burst %0d lock %b cache %h prot %h", arlen, arburst,
               arlock, arcache, arprot);
      end
      if (arid != `DKD_RID_PDEV && arid != `DKD_RID_SDEV) $fatal(1, "read id %0d", arid);
      r.id   = arid;
      r.addr = araddr;
      if (arid == `DKD_RID_PDEV) pdev_q.push_back(r);
      else sdev_q.push_back(r);
      ar_order.push_back(araddr);
      n_ar++;
    end
    if (awvalid && awready) begin
      if (awlen != 0 || awburst != `DKD_AXI_BURST_INCR || awlock || awcache != 0 || awprot != 0
          || awid != `DKD_WID_DEV) begin
        $fatal(1, "write attributes id %0d len %0d burst %0d", awid, awlen, awburst);
      end
      aw_q.push_back(awaddr);
      aw_size_q.push_back(awsize);
      n_aw++;
    end
    if (wvalid && wready) begin
      if (!wlast) $fatal(1, "wlast missing");
      w_data_q.push_back(wdata);
      w_strb_q.push_back(wstrb);
      n_w++;
    end
  end

  // responses: in order per id, the two read ids interleave freely
  typedef struct {
    logic [31:0]  addr;
    logic [2:0]   size;
    logic [127:0] data;
    logic [15:0]  strb;
  } write_t;

  write_t written[$];

  always @(negedge clk) begin
    #3;
    if (!rst_n) begin
      rvalid = 1'b0;
      bvalid = 1'b0;
    end
    if (rvalid && rready) rvalid = 1'b0;
    if (!rvalid && ($urandom_range(99) < rvalid_percent)) begin
      automatic
      bit
      take_p = (pdev_q.size() != 0) && ((sdev_q.size() == 0) || ($urandom_range(
          1
      ) == 0));
      automatic bit take_s = !take_p && (sdev_q.size() != 0);
      if (take_p || take_s) begin
        automatic read_t r = take_p ? pdev_q.pop_front() : sdev_q.pop_front();
        rid   = r.id;
        rresp = resp_at(r.addr, 1'b0);
        rlast = 1'b1;
        for (int l = 0; l < 4; l++) rdata[l*32+:32] = $urandom;
        rdata[r.addr[3:2]*32+:32] = word_at(r.addr);
        rvalid = 1'b1;
      end
    end
    if (bvalid && bready) bvalid = 1'b0;
    if (!bvalid && aw_q.size() != 0 && w_data_q.size() != 0 && ($urandom_range(
            99
        ) < bvalid_percent)) begin
      write_t w;
      w.addr = aw_q.pop_front();
      w.size = aw_size_q.pop_front();
      w.data = w_data_q.pop_front();
      w.strb = w_strb_q.pop_front();
      written.push_back(w);
      bid = `DKD_WID_DEV;
      bresp = resp_at(w.addr, 1'b1);
      bvalid = 1'b1;
    end
  end

  // load/store side: at most one read per context, writes in order
  typedef struct {
    logic [31:0] addr;
    logic [1:0]  size;
    bit          primary;
    bit          busy;
  } pending_read_t;

  typedef struct {
    logic [1:0]  ctx;
    logic [31:0] addr;
    logic [1:0]  size;
    logic [31:0] data;
    logic [3:0]  strb;
  } sent_write_t;

  pending_read_t pending[NumCtx];
  sent_write_t sent_writes[$];
  int n_reads_done = 0;
  int n_writes_done = 0;
  int n_read_errors = 0;
  int n_write_errors = 0;
  int n_primary = 0;
  int n_reset_rounds = 0;

  function automatic logic [31:0] random_device_addr(logic [1:0] size);
    logic [31:0] addr = `DKD_DEV_BASE | ($urandom & 32'h0000_3FFF);
    if (size == 2'd1) addr[0] = 1'b0;
    if (size == 2'd2) addr[1:0] = 2'b00;
    return addr;
  endfunction

  function automatic logic [3:0] size_strb(logic [31:0] addr, logic [1:0] size);
    logic [3:0] mask = (size == 2'd0) ? 4'b0001 : (size == 2'd1) ? 4'b0011 : 4'b1111;
    return mask << addr[1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pending[c]) pending[c].busy = 1'b0;
      sent_writes.delete();
      written.delete();
    end
    if (rst_n && drr_valid) begin
      automatic logic [1:0] c = drr_ctx;
      automatic logic [31:0] expected = word_at(pending[c].addr);
      automatic bit err = resp_at(pending[c].addr, 1'b0) != `DKD_AXI_RESP_OKAY;
      if (!pending[c].busy) $fatal(1, "read answer for idle context %0d", c);
      if (drr_err !== err) $fatal(1, "context %0d read of %h: err %b", c, pending[c].addr, drr_err);
      if (!err && drr_data !== expected) begin
        $fatal(1, "context %0d read of %h: %h, expected %h", c, pending[c].addr, drr_data,
               expected);
      end
      if (err) n_read_errors++;
      pending[c].busy = 1'b0;
      n_reads_done++;
    end
    if (rst_n && dwr_valid) begin
      sent_write_t s;
      write_t w;
      int lane;
      if (sent_writes.size() == 0 || written.size() == 0) $fatal(1, "write answer without a write");
      s = sent_writes.pop_front();
      w = written.pop_front();
      lane = s.addr[3:2];
      if (dwr_ctx !== s.ctx)
        $fatal(1, "write answer for context %0d, expected %0d", dwr_ctx, s.ctx);
      if (w.addr !== s.addr || w.size !== {1'b0, s.size})
        $fatal(1, "write address %h size %0d", w.addr, w.size);
      if (w.data[lane*32+:32] !== s.data || w.strb !== (16'(s.strb) << (4 * lane))) begin
        $fatal(1, "write to %h: data %h strobes %h", s.addr, w.data, w.strb);
      end
      if (dwr_err !== (resp_at(s.addr, 1'b1) != `DKD_AXI_RESP_OKAY)) $fatal(1, "write error flag");
      if (dwr_err) n_write_errors++;
      n_writes_done++;
    end
  end

  task automatic issue_read(logic [1:0] ctx, bit primary, bit now = 1'b0);
    logic [1:0] size = 2'($urandom_range(2));
    if (!now) @(negedge clk);
    dr_valid = 1'b1;
    dr_ctx = ctx;
    dr_primary = primary;
    dr_size = size;
    dr_addr = random_device_addr(size);
    forever begin
      #2;
      if (dr_ready) break;
      @(negedge clk);
    end
    pending[ctx].addr = dr_addr;
    pending[ctx].size = size;
    pending[ctx].primary = primary;
    pending[ctx].busy = 1'b1;
    if (primary) n_primary++;
    @(negedge clk);
    dr_valid = 1'b0;
  endtask

  task automatic issue_write(logic [1:0] ctx, bit now = 1'b0);
    sent_write_t s;
    s.ctx  = ctx;
    s.size = 2'($urandom_range(2));
    s.addr = random_device_addr(s.size);
    s.data = $urandom;
    s.strb = size_strb(s.addr, s.size);
    if (!now) @(negedge clk);
    dw_valid = 1'b1;
    dw_ctx   = s.ctx;
    dw_addr  = s.addr;
    dw_size  = s.size;
    dw_data  = s.data;
    dw_strb  = s.strb;
    forever begin
      #2;
      if (dw_ready) break;
      @(negedge clk);
    end
    sent_writes.push_back(s);
    @(negedge clk);
    dw_valid = 1'b0;
  endtask

  initial begin
    void'($urandom(32'h0a4c_0001));
    foreach (pending[c]) pending[c].busy = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the primary's queued read passes a queued secondary read on the address channel
    arready_percent = 0;
    issue_read(2'd1, 1'b0);
    issue_read(2'd2, 1'b0);
    issue_read(2'd0, 1'b1);
    repeat (4) @(negedge clk);
    arready_percent = 100;
    wait (n_ar == 3);
    if (ar_order[0] != pending[1].addr || ar_order[1] != pending[0].addr || ar_order[2] != pending[2].addr) begin
      $fatal(1, "read address order %h %h %h", ar_order[0], ar_order[1], ar_order[2]);
    end
    wait (n_reads_done == 3);

    // random traffic under backpressure
    for (int round = 0; round < 6; round++) begin
      arready_percent = 20 + 15 * round;
      awready_percent = 90 - 15 * round;
      wready_percent  = 30 + 10 * round;
      rvalid_percent  = 80 - 10 * round;
      bvalid_percent  = 25 + 10 * round;
      fork
        for (int i = 0; i < 300; i++) begin
          automatic int c = $urandom_range(NumCtx - 1);
          while (pending[c].busy) @(negedge clk);
          issue_read(2'(c), c == 0);
        end
        for (int i = 0; i < 300; i++) begin
          issue_write(2'($urandom_range(NumCtx - 1)));
          repeat ($urandom_range(2)) @(negedge clk);
        end
      join
      wait (sent_writes.size() == 0);
      for (int c = 0; c < NumCtx; c++) wait (!pending[c].busy);
    end

    if (n_reads_done != 1803 || n_writes_done != 1800) $fatal(1, "responses missing");

    // reset in the middle of traffic, then requests in the first cycle after it
    for (int round = 0; round < 12; round++) begin
      arready_percent = 50;
      awready_percent = 50;
      wready_percent  = 50;
      fork
        for (int i = 0; i < 100; i++) begin
          automatic int c = $urandom_range(NumCtx - 1);
          while (pending[c].busy) @(negedge clk);
          issue_read(2'(c), c == 0);
        end
        for (int i = 0; i < 100; i++) issue_write(2'($urandom_range(NumCtx - 1)));
        repeat (10 + $urandom_range(80)) @(negedge clk);
      join_any
      disable fork;
      @(negedge clk);
      dr_valid = 1'b0;
      dw_valid = 1'b0;
      rst_n = 1'b0;
      repeat (1 + $urandom_range(
          3
      )) begin
        #2;
        if (dr_ready || dw_ready || arvalid || awvalid || wvalid || rready || bready) begin
          $fatal(1, "port active in reset");
        end
        @(negedge clk);
      end
      rst_n = 1'b1;
      #2;
      fork
        issue_read(2'(round % NumCtx), round % 2 == 0, 1'b1);
        issue_write(2'((round + 1) % NumCtx), 1'b1);
      join
      wait (sent_writes.size() == 0);
      for (int c = 0; c < NumCtx; c++) wait (!pending[c].busy);
      n_reset_rounds++;
    end

    $display("reads %0d (primary %0d, errors %0d), writes %0d (errors %0d)", n_reads_done,
             n_primary, n_read_errors, n_writes_done, n_write_errors);
    if (n_reset_rounds != 12 || n_read_errors < 50 || n_write_errors < 50) begin
      $fatal(1, "stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
