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
  logic ic_rd_valid = 1'b0;
  logic ic_rd_ready;
  logic ic_rd_slot = 1'b0;
  logic [31:0] ic_rd_addr = '0;
  logic dc_rd_valid = 1'b0;
  logic dc_rd_ready;
  logic [1:0] dc_rd_mshr = '0;
  logic [31:0] dc_rd_addr = '0;
  logic line_beat_valid;
  logic [2:0] line_beat_id;
  logic [1:0] line_beat_index;
  logic [127:0] line_beat_data;
  logic line_beat_err;
  logic line_beat_last;
  logic dc_wb_valid = 1'b0;
  logic dc_wb_ready;
  logic [1:0] dc_wb_tag = '0;
  logic [31:0] dc_wb_addr = '0;
  logic [511:0] dc_wb_data = '0;
  logic dc_wb_resp_valid;
  logic [1:0] dc_wb_resp_tag;
  logic dc_wb_resp_err;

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
      .clk             (clk),
      .rst_n           (rst_n),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_ctx          (dr_ctx),
      .dr_primary      (dr_primary),
      .dr_addr         (dr_addr),
      .dr_size         (dr_size),
      .drr_valid       (drr_valid),
      .drr_ctx         (drr_ctx),
      .drr_data        (drr_data),
      .drr_err         (drr_err),
      .dw_valid        (dw_valid),
      .dw_ready        (dw_ready),
      .dw_ctx          (dw_ctx),
      .dw_addr         (dw_addr),
      .dw_size         (dw_size),
      .dw_data         (dw_data),
      .dw_strb         (dw_strb),
      .dwr_valid       (dwr_valid),
      .dwr_ctx         (dwr_ctx),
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
      .dc_wb_data      (dc_wb_data),
      .dc_wb_resp_valid(dc_wb_resp_valid),
      .dc_wb_resp_tag  (dc_wb_resp_tag),
      .dc_wb_resp_err  (dc_wb_resp_err),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awlock    (awlock),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arlock    (arlock),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready)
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
    int          len;
    int          sent;
    int unsigned at;
  } read_t;

  typedef struct {
    logic [2:0]  id;
    logic [31:0] addr;
    logic [2:0]  size;
    int          len;
  } aw_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [2:0]   id;
    logic [31:0]  addr;
    logic [2:0]   size;
    logic [127:0] data[4];
    logic [15:0]  strb[4];
    int unsigned  at;
  } write_t;

  read_t read_q[8][$];
  logic [31:0] ar_order[$];
  aw_t aw_q[$];
  wbeat_t w_q[$];
  write_t b_q[8][$];
  write_t written[$];
  write_t wb_written[4];
  int n_ar = 0;
  int n_aw = 0;
  int n_w = 0;
  int most_outstanding = 0;
  int n_interleaved = 0;
  int n_out_of_order = 0;
  int n_b_out_of_order = 0;
  int last_beat_id = -1;
  bit last_beat_mid = 1'b0;
  longint ar_seq = 0;
  longint ar_seq_of[8];

  function automatic int outstanding_ids();
    int n = 0;
    for (int i = 0; i < 8; i++) if (read_q[i].size() != 0) n++;
    return n;
  endfunction

  // address and data channels, checked as they are accepted
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      foreach (read_q[i]) read_q[i].delete();
      foreach (b_q[i]) b_q[i].delete();
      aw_q.delete();
      w_q.delete();
    end
    arready = ($urandom_range(99) < arready_percent);
    awready = ($urandom_range(99) < awready_percent);
    wready  = ($urandom_range(99) < wready_percent);
    #1;
    if (arvalid && arready) begin
      automatic read_t r;
      automatic bit line = (arid != `DKD_RID_PDEV) && (arid != `DKD_RID_SDEV);
      if (arburst != `DKD_AXI_BURST_INCR || arlock || arcache != 0 || arprot != 0) begin
        $fatal(1, "read attributes burst %0d lock %b cache %h prot %h", arburst, arlock, arcache,
               arprot);
      end
      if (line && (arlen != 3 || arsize != 3'd4 || araddr[5:0] != 0))
        $fatal(1, "line read id %0d len %0d size %0d addr %h", arid, arlen, arsize, araddr);
      if (!line && arlen != 0) $fatal(1, "device read id %0d len %0d", arid, arlen);
      if (line && read_q[arid].size() != 0) $fatal(1, "line read on busy id %0d", arid);
      r.id   = arid;
      r.addr = araddr;
      r.len  = int'(arlen);
      r.sent = 0;
      r.at   = cycle;
      read_q[arid].push_back(r);
      ar_seq_of[arid] = ar_seq++;
      ar_order.push_back(araddr);
      n_ar++;
      if (outstanding_ids() > most_outstanding) most_outstanding = outstanding_ids();
    end
    if (awvalid && awready) begin
      automatic aw_t a;
      if (awburst != `DKD_AXI_BURST_INCR || awlock || awcache != 0 || awprot != 0) begin
        $fatal(1, "write attributes id %0d len %0d burst %0d", awid, awlen, awburst);
      end
      if (!((awid == `DKD_WID_DEV && awlen == 0) || (awid[2] && awlen == 3 && awsize == 3'd4
                                                    && awaddr[5:0] == 0))) begin
        $fatal(1, "write id %0d len %0d size %0d addr %h", awid, awlen, awsize, awaddr);
      end
      a.id   = awid;
      a.addr = awaddr;
      a.size = awsize;
      a.len  = int'(awlen);
      aw_q.push_back(a);
      n_aw++;
    end
    if (wvalid && wready) begin
      automatic wbeat_t b;
      b.data = wdata;
      b.strb = wstrb;
      b.last = wlast;
      w_q.push_back(b);
      n_w++;
    end
    // a write is complete once its address and all its beats are in
    while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
      automatic aw_t a = aw_q.pop_front();
      automatic write_t w;
      w.id   = a.id;
      w.addr = a.addr;
      w.size = a.size;
      w.at   = cycle;
      for (int n = 0; n <= a.len; n++) begin
        automatic wbeat_t b = w_q.pop_front();
        if (b.last != (n == a.len)) $fatal(1, "wlast %b on beat %0d of %0d", b.last, n, a.len + 1);
        w.data[n] = b.data;
        w.strb[n] = b.strb;
      end
      b_q[a.id].push_back(w);
    end
  end

  // responses: in order per id, out of order across ids, line beats interleaved
  always @(negedge clk) begin
    #3;
    if (!rst_n) begin
      rvalid = 1'b0;
      bvalid = 1'b0;
      last_beat_id = -1;
      last_beat_mid = 1'b0;
    end
    if (rvalid && rready) rvalid = 1'b0;
    if (!rvalid && ($urandom_range(99) < rvalid_percent)) begin
      automatic int ids[$];
      for (int i = 0; i < 8; i++)
      if (read_q[i].size() != 0 && read_q[i][0].at < cycle) ids.push_back(i);
      if (ids.size() != 0) begin
        automatic int id = ids[$urandom_range(ids.size()-1)];
        automatic logic [31:0] beat = read_q[id][0].addr + 32'(16 * read_q[id][0].sent);
        foreach (ids[k])
        if (ar_seq_of[ids[k]] < ar_seq_of[id] && read_q[ids[k]][0].sent == 0 && read_q[id][0].sent == 0)
          n_out_of_order++;
        if (last_beat_mid && last_beat_id != id) n_interleaved++;
        rid   = 3'(id);
        rresp = resp_at(beat, 1'b0);
        rlast = (read_q[id][0].sent == read_q[id][0].len);
        if (read_q[id][0].len == 0) begin
          for (int l = 0; l < 4; l++) rdata[l*32+:32] = $urandom;
          rdata[beat[3:2]*32+:32] = word_at(beat);
        end else begin
          for (int l = 0; l < 4; l++) rdata[l*32+:32] = word_at({beat[31:4], 4'h0} + 32'(4 * l));
        end
        rvalid = 1'b1;
        last_beat_id = id;
        last_beat_mid = !rlast;
        if (rlast) void'(read_q[id].pop_front());
        else read_q[id][0].sent++;
      end
    end
    if (bvalid && bready) bvalid = 1'b0;
    if (!bvalid && ($urandom_range(99) < bvalid_percent)) begin
      automatic int ids[$];
      for (int i = 0; i < 8; i++) if (b_q[i].size() != 0 && b_q[i][0].at < cycle) ids.push_back(i);
      if (ids.size() != 0) begin
        automatic int id = ids[$urandom_range(ids.size()-1)];
        automatic write_t w = b_q[id].pop_front();
        if (ids.size() > 1) n_b_out_of_order++;
        if (id == `DKD_WID_DEV) written.push_back(w);
        else wb_written[id-4] = w;
        bid = 3'(id);
        bresp = resp_at(w.addr, 1'b1);
        bvalid = 1'b1;
      end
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
      if (w.data[0][lane*32+:32] !== s.data || w.strb[0] !== (16'(s.strb) << (4 * lane))) begin
        $fatal(1, "write to %h: data %h strobes %h", s.addr, w.data[0], w.strb[0]);
      end
      if (dwr_err !== (resp_at(s.addr, 1'b1) != `DKD_AXI_RESP_OKAY)) $fatal(1, "write error flag");
      if (dwr_err) n_write_errors++;
      n_writes_done++;
    end
  end


  // cache side: line reads on ids 0 to 5, write-backs on tags 0 to 3
  typedef struct {
    logic [31:0] addr;
    int          next;
    bit          busy;
  } line_read_t;

  typedef struct {
    logic [31:0]  addr;
    logic [511:0] data;
    bit           busy;
  } wb_t;

  line_read_t lines[6];
  wb_t wbs[4];
  int n_lines_done = 0;
  int n_line_errors = 0;
  int n_wbs_done = 0;
  int n_wb_errors = 0;

  function automatic logic [31:0] random_line_addr();
    return `DKD_CACHE_BASE | ($urandom & 32'h0000_3FC0);
  endfunction

  function automatic bit caches_idle();
    foreach (lines[i]) if (lines[i].busy) return 0;
    foreach (wbs[i]) if (wbs[i].busy) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (lines[i]) lines[i].busy = 1'b0;
      foreach (wbs[i]) wbs[i].busy = 1'b0;
    end
    if (rst_n && line_beat_valid) begin
      automatic int id = int'(line_beat_id);
      automatic logic [31:0] beat;
      automatic logic [127:0] expected;
      automatic bit err;
      if (id > 5 || !lines[id].busy) $fatal(1, "line beat on idle id %0d", id);
      if (int'(line_beat_index) != lines[id].next)
        $fatal(1, "id %0d beat index %0d, expected %0d", id, line_beat_index, lines[id].next);
      beat = lines[id].addr + 32'(16 * lines[id].next);
      for (int l = 0; l < 4; l++) expected[l*32+:32] = word_at(beat + 32'(4 * l));
      err = resp_at(beat, 1'b0) != `DKD_AXI_RESP_OKAY;
      if (line_beat_err !== err) $fatal(1, "id %0d beat %h: err %b", id, beat, line_beat_err);
      if (!err && line_beat_data !== expected)
        $fatal(1, "id %0d beat %h: %h, expected %h", id, beat, line_beat_data, expected);
      if (line_beat_last !== (lines[id].next == 3))
        $fatal(1, "id %0d last on beat %0d", id, lines[id].next);
      if (err) n_line_errors++;
      lines[id].next++;
      if (line_beat_last) begin
        lines[id].busy = 1'b0;
        n_lines_done++;
      end
    end
    if (rst_n && dc_wb_resp_valid) begin
      automatic int tag = int'(dc_wb_resp_tag);
      automatic write_t w = wb_written[tag];
      if (!wbs[tag].busy) $fatal(1, "write-back answer for idle tag %0d", tag);
      if (w.addr !== wbs[tag].addr || w.size !== 3'd4 || w.id !== 3'(4 + tag))
        $fatal(1, "write-back tag %0d: id %0d address %h size %0d", tag, w.id, w.addr, w.size);
      for (int n = 0; n < 4; n++)
      if (w.data[n] !== wbs[tag].data[128*n+:128] || w.strb[n] !== 16'hFFFF)
        $fatal(1, "write-back tag %0d beat %0d: %h strobes %h", tag, n, w.data[n], w.strb[n]);
      if (dc_wb_resp_err !== (resp_at(w.addr, 1'b1) != `DKD_AXI_RESP_OKAY))
        $fatal(1, "write-back tag %0d error flag", tag);
      if (dc_wb_resp_err) n_wb_errors++;
      wbs[tag].busy = 1'b0;
      n_wbs_done++;
    end
  end

  task automatic issue_line(int id, bit now = 1'b0);
    logic [31:0] addr = random_line_addr();
    if (!now) @(negedge clk);
    if (id >= 4) begin
      ic_rd_valid = 1'b1;
      ic_rd_slot  = 1'(id - 4);
      ic_rd_addr  = addr;
    end else begin
      dc_rd_valid = 1'b1;
      dc_rd_mshr  = 2'(id);
      dc_rd_addr  = addr;
    end
    forever begin
      #2;
      if ((id >= 4) ? ic_rd_ready : dc_rd_ready) break;
      @(negedge clk);
    end
    lines[id].addr = addr;
    lines[id].next = 0;
    lines[id].busy = 1'b1;
    @(negedge clk);
    if (id >= 4) ic_rd_valid = 1'b0;
    else dc_rd_valid = 1'b0;
  endtask

  // one requester per port, each on any id of its own that is free
  task automatic line_traffic(bit icache, int count);
    for (int i = 0; i < count; i++) begin
      automatic int free[$];
      do begin
        free.delete();
        for (int id = icache ? 4 : 0; id < (icache ? 6 : 4); id++)
        if (!lines[id].busy) free.push_back(id);
        if (free.size() == 0) @(negedge clk);
      end while (free.size() == 0);
      issue_line(free[$urandom_range(free.size()-1)]);
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic issue_wb(int tag, bit now = 1'b0);
    logic [ 31:0] addr = random_line_addr();
    logic [511:0] data;
    for (int k = 0; k < 16; k++) data[32*k+:32] = $urandom;
    if (!now) @(negedge clk);
    dc_wb_valid = 1'b1;
    dc_wb_tag   = 2'(tag);
    dc_wb_addr  = addr;
    dc_wb_data  = data;
    forever begin
      #2;
      if (dc_wb_ready) break;
      @(negedge clk);
    end
    wbs[tag].addr = addr;
    wbs[tag].data = data;
    wbs[tag].busy = 1'b1;
    @(negedge clk);
    dc_wb_valid = 1'b0;
  endtask

  task automatic wb_traffic(int count);
    for (int i = 0; i < count; i++) begin
      automatic int free[$];
      do begin
        free.delete();
        for (int t = 0; t < 4; t++) if (!wbs[t].busy) free.push_back(t);
        if (free.size() == 0) @(negedge clk);
      end while (free.size() == 0);
      issue_wb(free[$urandom_range(free.size()-1)]);
      repeat ($urandom_range(4)) @(negedge clk);
    end
  endtask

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

    // every read id outstanding at once, then answered out of order and interleaved
    rvalid_percent = 0;
    fork
      begin
        issue_read(2'd0, 1'b1);
        issue_read(2'd3, 1'b0);
      end
      for (int id = 4; id < 6; id++) issue_line(id);
      for (int id = 0; id < 4; id++) issue_line(id);
    join
    wait (n_ar == 11);
    repeat (4) @(negedge clk);
    if (outstanding_ids() != 8 || most_outstanding != 8)
      $fatal(1, "%0d read ids outstanding", outstanding_ids());
    rvalid_percent = 100;
    wait (n_reads_done == 5);
    while (!caches_idle()) @(negedge clk);
    $display("eight reads outstanding, answered with %0d interleaved beats", n_interleaved);
    if (n_interleaved == 0 || n_out_of_order == 0) $fatal(1, "responses were not interleaved");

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
        line_traffic(1'b1, 60);
        line_traffic(1'b0, 120);
        wb_traffic(60);
      join
      wait (sent_writes.size() == 0);
      for (int c = 0; c < NumCtx; c++) wait (!pending[c].busy);
      while (!caches_idle()) @(negedge clk);
    end

    if (n_reads_done != 1805 || n_writes_done != 1800 || n_lines_done != 1086 || n_wbs_done != 360)
      $fatal(1, "responses missing");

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
        line_traffic(1'b1, 100);
        line_traffic(1'b0, 100);
        wb_traffic(100);
        repeat (10 + $urandom_range(80)) @(negedge clk);
      join_any
      disable fork;
      @(negedge clk);
      dr_valid = 1'b0;
      dw_valid = 1'b0;
      ic_rd_valid = 1'b0;
      dc_rd_valid = 1'b0;
      dc_wb_valid = 1'b0;
      rst_n = 1'b0;
      repeat (1 + $urandom_range(
          3
      )) begin
        #2;
        if (dr_ready || dw_ready || ic_rd_ready || dc_rd_ready || dc_wb_ready || arvalid || awvalid || wvalid
            || rready || bready) begin
          $fatal(1, "port active in reset");
        end
        @(negedge clk);
      end
      rst_n = 1'b1;
      #2;
      fork
        issue_read(2'(round % NumCtx), round % 2 == 0, 1'b1);
        issue_write(2'((round + 1) % NumCtx), 1'b1);
        issue_line(round % 6, 1'b1);
        issue_wb(round % 4, 1'b1);
      join
      wait (sent_writes.size() == 0);
      for (int c = 0; c < NumCtx; c++) wait (!pending[c].busy);
      while (!caches_idle()) @(negedge clk);
      n_reset_rounds++;
    end

    $display("reads %0d (primary %0d, errors %0d), writes %0d (errors %0d)", n_reads_done,
             n_primary, n_read_errors, n_writes_done, n_write_errors);
    $display("lines %0d (errors %0d), write-backs %0d (errors %0d), interleaved beats %0d",
             n_lines_done, n_line_errors, n_wbs_done, n_wb_errors, n_interleaved);
    $display("reads answered before older ones %0d, write responses out of order %0d",
             n_out_of_order, n_b_out_of_order);
    if (n_reset_rounds != 12 || n_read_errors < 50 || n_write_errors < 50 || n_line_errors < 20
        || n_wb_errors < 5 || n_b_out_of_order == 0 || most_outstanding != 8) begin
      $fatal(1, "stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
