`timescale 1ns / 1ps

module tb_gates;

  localparam integer ResetCycles = 8;
  localparam integer IdleCycles = 200;
  localparam integer NControl = 12;
  localparam integer MaxLoad = 65536;
  localparam integer MaxCache = 16384;
  localparam integer MaxDev = 1024;
  localparam integer MaxDtcm = 32768;
  localparam [31:0] TestEnd = 32'h7FFF_FFF0;
  localparam [15:0] DbgCtrl = 16'h2000;
  localparam [15:0] DbgPc = 16'h2008;
  localparam [15:0] EccWalk = 16'h021C;
  localparam integer WalkLimit = 4096;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;
  reg  [ 31:0] boot_addr = 32'h0;

  wire [  2:0] m_axi_awid;
  wire [ 31:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awlock;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_awvalid;
  wire         m_axi_awready;
  wire [127:0] m_axi_wdata;
  wire [ 15:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_wready;
  reg  [  2:0] m_axi_bid = 3'h0;
  wire [  1:0] m_axi_bresp = 2'b00;
  wire         m_axi_bvalid;
  wire         m_axi_bready;
  wire [  2:0] m_axi_arid;
  wire [ 31:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arlock;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_arvalid;
  wire         m_axi_arready;
  reg  [  2:0] m_axi_rid = 3'h0;
  reg  [127:0] m_axi_rdata = 128'h0;
  wire [  1:0] m_axi_rresp = 2'b00;
  wire         m_axi_rlast;
  wire         m_axi_rvalid;
  wire         m_axi_rready;

  reg  [  3:0] s_axi_awid = 4'h0;
  reg  [ 31:0] s_axi_awaddr = 32'h0;
  reg  [  7:0] s_axi_awlen = 8'h0;
  reg  [  2:0] s_axi_awsize = 3'h0;
  reg  [  1:0] s_axi_awburst = 2'h0;
  reg          s_axi_awvalid = 1'b0;
  wire         s_axi_awready;
  reg  [ 63:0] s_axi_wdata = 64'h0;
  reg  [  7:0] s_axi_wstrb = 8'h0;
  reg          s_axi_wlast = 1'b0;
  reg          s_axi_wvalid = 1'b0;
  wire         s_axi_wready;
  wire [  3:0] s_axi_bid;
  wire [  1:0] s_axi_bresp;
  wire         s_axi_bvalid;
  reg          s_axi_bready = 1'b0;
  reg  [  3:0] s_axi_arid = 4'h0;
  reg  [ 31:0] s_axi_araddr = 32'h0;
  reg  [  7:0] s_axi_arlen = 8'h0;
  reg  [  2:0] s_axi_arsize = 3'h0;
  reg  [  1:0] s_axi_arburst = 2'h0;
  reg          s_axi_arvalid = 1'b0;
  wire         s_axi_arready;
  wire [  3:0] s_axi_rid;
  wire [ 63:0] s_axi_rdata;
  wire [  1:0] s_axi_rresp;
  wire         s_axi_rlast;
  wire         s_axi_rvalid;
  reg          s_axi_rready = 1'b0;

  reg          s_apb_psel = 1'b0;
  reg          s_apb_penable = 1'b0;
  reg          s_apb_pwrite = 1'b0;
  reg  [ 15:0] s_apb_paddr = 16'h0;
  reg  [ 31:0] s_apb_pwdata = 32'h0;
  reg  [  3:0] s_apb_pstrb = 4'h0;
  wire         s_apb_pready;
  wire [ 31:0] s_apb_prdata;
  wire         s_apb_pslverr;

  // 400 MHz
  always #1.25 clk = ~clk;

  dkd_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_addr    (boot_addr),
      .boot_run     (1'b0),
      .irq_src      (64'h0),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // expected results from the reference model
  reg     [31:0] load_addr          [ 0:MaxLoad-1];
  reg     [31:0] load_data          [ 0:MaxLoad-1];
  reg     [31:0] cache_addr         [0:MaxCache-1];
  reg     [31:0] cache_data         [0:MaxCache-1];
  reg     [31:0] dev_addr           [  0:MaxDev-1];
  reg     [ 2:0] dev_size           [  0:MaxDev-1];
  reg     [31:0] dev_data           [  0:MaxDev-1];
  reg     [31:0] dtcm_addr          [ 0:MaxDtcm-1];
  reg     [31:0] dtcm_mask          [ 0:MaxDtcm-1];
  reg     [31:0] dtcm_data          [ 0:MaxDtcm-1];
  integer        load_count = 0;
  integer        cache_count = 0;
  integer        dev_count = 0;
  integer        dtcm_count = 0;
  reg     [31:0] expected_end;

  integer        errors = 0;
  integer        cycle = 0;
  reg            checking = 1'b0;
  integer        unknown_cycles = 0;
  integer        reset_errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // design outputs sampled between edges, where they have settled
  reg         aw_valid_s;
  reg [  2:0] aw_id_s;
  reg [ 31:0] aw_addr_s;
  reg [  7:0] aw_len_s;
  reg [  2:0] aw_size_s;
  reg         w_valid_s;
  reg [127:0] w_data_s;
  reg [ 15:0] w_strb_s;
  reg         w_last_s;
  reg         b_ready_s;
  reg         ar_valid_s;
  reg [  2:0] ar_id_s;
  reg [ 31:0] ar_addr_s;
  reg [  7:0] ar_len_s;
  reg         r_ready_s;

  always @(negedge clk) begin
    aw_valid_s <= m_axi_awvalid;
    aw_id_s    <= m_axi_awid;
    aw_addr_s  <= m_axi_awaddr;
    aw_len_s   <= m_axi_awlen;
    aw_size_s  <= m_axi_awsize;
    w_valid_s  <= m_axi_wvalid;
    w_data_s   <= m_axi_wdata;
    w_strb_s   <= m_axi_wstrb;
    w_last_s   <= m_axi_wlast;
    b_ready_s  <= m_axi_bready;
    ar_valid_s <= m_axi_arvalid;
    ar_id_s    <= m_axi_arid;
    ar_addr_s  <= m_axi_araddr;
    ar_len_s   <= m_axi_arlen;
    r_ready_s  <= m_axi_rready;
  end

  // outputs that a neighbour samples without a valid
  wire [NControl-1:0] control = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_apb_pready,
    s_apb_pslverr
  };

  // pslverr is sampled with pready only, so in reset it must be known but may be 1
  wire [NControl-1:0] zero_in_reset = {{(NControl - 1) {1'b1}}, 1'b0};

  task report_control;
    begin
      $display("cycle %0d rst_n %b: m_axi awvalid %b wvalid %b bready %b arvalid %b rready %b",
               cycle, rst_n, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
               m_axi_rready);
      $display(
          "  s_axi awready %b wready %b bvalid %b arready %b rvalid %b, s_apb pready %b pslverr %b",
          s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, s_apb_pready,
          s_apb_pslverr);
    end
  endtask

  // control outputs from the first edge in reset onwards
  always @(negedge clk) begin
    if (checking) begin
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (reset_errors < 10) report_control;
        reset_errors = reset_errors + 1;
      end else if (!rst_n && (control & zero_in_reset) != {NControl{1'b0}}) begin
        if (reset_errors < 10) report_control;
        reset_errors = reset_errors + 1;
      end
    end
  end

  // a valid stays up with its payload until it is taken
  reg aw_wait;
  reg ar_wait;
  reg w_wait;
  reg [31:0] aw_addr_held;
  reg [31:0] ar_addr_held;
  reg [127:0] w_data_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
      ar_wait <= 1'b0;
      w_wait  <= 1'b0;
    end else begin
      if (aw_wait && (!aw_valid_s || aw_addr_s != aw_addr_held)) begin
        $display("ERROR cycle %0d: m_axi awvalid or awaddr changed before awready", cycle);
        errors = errors + 1;
      end
      if (ar_wait && (!ar_valid_s || ar_addr_s != ar_addr_held)) begin
        $display("ERROR cycle %0d: m_axi arvalid or araddr changed before arready", cycle);
        errors = errors + 1;
      end
      if (w_wait && (!w_valid_s || w_data_s != w_data_held)) begin
        $display("ERROR cycle %0d: m_axi wvalid or wdata changed before wready", cycle);
        errors = errors + 1;
      end
      aw_wait <= aw_valid_s && !m_axi_awready;
      ar_wait <= ar_valid_s && !m_axi_arready;
      w_wait <= w_valid_s && !m_axi_wready;
      aw_addr_held <= aw_addr_s;
      ar_addr_held <= ar_addr_s;
      w_data_held <= w_data_s;
    end
  end

  // memory behind the master port, one write and one read burst at a time
  reg             aw_busy;
  reg     [  2:0] aw_id;
  reg     [ 31:0] aw_addr;
  reg     [  2:0] aw_size;
  reg             b_pending;
  reg             ar_busy;
  reg     [ 31:0] ar_addr;
  reg     [  7:0] ar_len;
  reg     [  7:0] r_count;
  integer         dev_seen = 0;
  reg             end_seen = 1'b0;
  reg     [ 31:0] end_value;
  reg     [ 31:0] dev_seen_addr   [0:MaxDev-1];
  reg     [  2:0] dev_seen_size   [0:MaxDev-1];
  reg     [ 31:0] dev_seen_data   [0:MaxDev-1];
  reg     [127:0] lanes;
  reg     [ 31:0] size_mask;

  assign m_axi_awready = rst_n && !aw_busy;
  assign m_axi_wready  = aw_busy && !b_pending;
  assign m_axi_bvalid  = b_pending;
  assign m_axi_arready = rst_n && !ar_busy;
  assign m_axi_rvalid  = ar_busy;
  assign m_axi_rlast   = ar_busy && r_count == ar_len;

  function [31:0] cache_word;
    input [31:0] addr;
    integer i;
    begin
      cache_word = 32'h0;
      for (i = 0; i < cache_count; i = i + 1) if (cache_addr[i] == addr) cache_word = cache_data[i];
    end
  endfunction

  always @(*) begin
    m_axi_rdata = {
      cache_word(ar_addr + 16 * r_count + 12),
      cache_word(ar_addr + 16 * r_count + 8),
      cache_word(ar_addr + 16 * r_count + 4),
      cache_word(ar_addr + 16 * r_count)
    };
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_busy   <= 1'b0;
      b_pending <= 1'b0;
      ar_busy   <= 1'b0;
      r_count   <= 8'd0;
    end else begin
      if (aw_valid_s && m_axi_awready) begin
        aw_busy <= 1'b1;
        aw_id   <= aw_id_s;
        aw_addr <= aw_addr_s;
        aw_size <= aw_size_s;
      end
      if (w_valid_s && m_axi_wready) begin
        if (aw_id < 4) begin
          lanes = w_data_s >> (8 * aw_addr[3:0]);
          size_mask = (aw_size == 0) ? 32'hFF : (aw_size == 1) ? 32'hFFFF : 32'hFFFF_FFFF;
          if (dev_seen < MaxDev) begin
            dev_seen_addr[dev_seen] = aw_addr;
            dev_seen_size[dev_seen] = aw_size;
            dev_seen_data[dev_seen] = lanes[31:0] & size_mask;
          end
          dev_seen = dev_seen + 1;
          if (aw_addr == TestEnd && !end_seen) begin
            end_seen  <= 1'b1;
            end_value <= lanes[31:0];
          end
        end
        if (w_last_s) begin
          b_pending <= 1'b1;
          m_axi_bid <= aw_id;
        end
      end
      if (b_pending && b_ready_s) begin
        b_pending <= 1'b0;
        aw_busy   <= 1'b0;
      end
      if (ar_valid_s && m_axi_arready) begin
        ar_busy   <= 1'b1;
        m_axi_rid <= ar_id_s;
        ar_addr   <= {ar_addr_s[31:4], 4'h0};
        ar_len    <= ar_len_s;
        r_count   <= 8'd0;
      end
      if (ar_busy && r_ready_s) begin
        r_count <= r_count + 1'b1;
        if (r_count == ar_len) ar_busy <= 1'b0;
      end
    end
  end

  // expected results, one record a line
  task read_expect;
    input [8*256-1:0] path;
    integer fd;
    integer fields;
    reg [8*8-1:0] kind;
    reg [31:0] a;
    reg [31:0] b;
    reg [31:0] c;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("ERROR: cannot open %0s", path);
        $finish;
      end
      while (!$feof(
          fd
      )) begin
        fields = $fscanf(fd, "%s %h %h %h\n", kind, a, b, c);
        if (fields == 4) begin
          if (kind == "load") begin
            load_addr[load_count] = a;
            load_data[load_count] = b;
            load_count = load_count + 1;
          end else if (kind == "cache") begin
            cache_addr[cache_count] = a;
            cache_data[cache_count] = b;
            cache_count = cache_count + 1;
          end else if (kind == "dev") begin
            dev_addr[dev_count] = a;
            dev_size[dev_count] = b[2:0];
            dev_data[dev_count] = c;
            dev_count = dev_count + 1;
          end else if (kind == "dtcm") begin
            dtcm_addr[dtcm_count] = a;
            dtcm_mask[dtcm_count] = b;
            dtcm_data[dtcm_count] = c;
            dtcm_count = dtcm_count + 1;
          end else if (kind == "end") begin
            expected_end = a;
          end
        end
      end
      $fclose(fd);
      $display("expected: %0d tcm words, %0d cacheable words, %0d device writes, %0d d-tcm words",
               load_count, cache_count, dev_count, dtcm_count);
    end
  endtask

  // slave port and apb, driven at the falling edge and sampled once settled
  task settle;
    begin
      @(negedge clk);
      #0.1;
    end
  endtask

  reg [63:0] beat_data[0:255];
  reg [ 7:0] beat_strb[0:255];

  task dma_write;
    input [31:0] addr;
    input integer beats;
    integer n;
    begin
      settle;
      s_axi_awaddr  = addr;
      s_axi_awlen   = beats - 1;
      s_axi_awsize  = 3'd3;
      s_axi_awburst = 2'b01;
      s_axi_awvalid = 1'b1;
      while (!s_axi_awready) settle;
      settle;
      s_axi_awvalid = 1'b0;
      for (n = 0; n < beats; n = n + 1) begin
        s_axi_wdata  = beat_data[n];
        s_axi_wstrb  = beat_strb[n];
        s_axi_wlast  = (n == beats - 1);
        s_axi_wvalid = 1'b1;
        while (!s_axi_wready) settle;
        settle;
      end
      s_axi_wvalid = 1'b0;
      s_axi_bready = 1'b1;
      while (!s_axi_bvalid) settle;
      if (s_axi_bresp != 2'b00 || s_axi_bid != s_axi_awid) begin
        $display("ERROR: dma write at %08x answered id %0d resp %0d", addr, s_axi_bid, s_axi_bresp);
        errors = errors + 1;
      end
      settle;
      s_axi_bready = 1'b0;
    end
  endtask

  // tcm words of the image in bursts of up to 256 beats of 8 bytes
  task load_image;
    integer i;
    integer beats;
    reg [31:0] key;
    reg [31:0] start;
    begin
      beats = 0;
      start = 32'h0;
      for (i = 0; i < load_count; i = i + 1) begin
        key = {load_addr[i][31:3], 3'b000};
        if (beats == 0 || key != start + 8 * (beats - 1)) begin
          if (beats != 0 && beats < 256 && key == start + 8 * beats && key[31:12] == start[31:12]) begin
            beats = beats + 1;
          end else begin
            if (beats != 0) dma_write(start, beats);
            start = key;
            beats = 1;
          end
          beat_data[beats-1] = 64'h0;
          beat_strb[beats-1] = 8'h0;
        end
        beat_data[beats-1][32*load_addr[i][2]+:32] = load_data[i];
        beat_strb[beats-1][4*load_addr[i][2]+:4]   = 4'hF;
      end
      if (beats != 0) dma_write(start, beats);
    end
  endtask

  reg [63:0] read_data;

  task dma_read_word;
    input [31:0] addr;
    begin
      settle;
      s_axi_araddr  = {addr[31:3], 3'b000};
      s_axi_arlen   = 8'd0;
      s_axi_arsize  = 3'd3;
      s_axi_arburst = 2'b01;
      s_axi_arvalid = 1'b1;
      while (!s_axi_arready) settle;
      settle;
      s_axi_arvalid = 1'b0;
      s_axi_rready  = 1'b1;
      while (!s_axi_rvalid) settle;
      read_data = s_axi_rdata;
      if (s_axi_rresp != 2'b00 || !s_axi_rlast || s_axi_rid != s_axi_arid) begin
        $display("ERROR: d-tcm read of %08x answered id %0d resp %0d last %b", addr, s_axi_rid,
                 s_axi_rresp, s_axi_rlast);
        errors = errors + 1;
      end
      settle;
      s_axi_rready = 1'b0;
    end
  endtask

  task apb_write;
    input [15:0] addr;
    input [31:0] data;
    begin
      settle;
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b1;
      s_apb_paddr   = addr;
      s_apb_pwdata  = data;
      s_apb_pstrb   = 4'hF;
      settle;
      s_apb_penable = 1'b1;
      while (!s_apb_pready) settle;
      if (s_apb_pslverr) begin
        $display("ERROR: apb write of %04x answered pslverr", addr);
        errors = errors + 1;
      end
      settle;
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  task apb_read;
    input [15:0] addr;
    output [31:0] data;
    begin
      settle;
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      s_apb_paddr   = addr;
      s_apb_pstrb   = 4'h0;
      settle;
      s_apb_penable = 1'b1;
      while (!s_apb_pready) settle;
      data = s_apb_prdata;
      if (s_apb_pslverr) begin
        $display("ERROR: apb read of %04x answered pslverr", addr);
        errors = errors + 1;
      end
      settle;
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  // TCM contents after power-up are undefined, so both TCMs are walked
  // before the image is loaded, as the host must do before partial writes
  task walk_tcms;
    reg [31:0] status;
    integer walk_start;
    begin
      walk_start = cycle;
      apb_write(EccWalk, 32'h3);
      status = 32'h3;
      while (status[1:0] !== 2'b00 && cycle - walk_start < WalkLimit) apb_read(EccWalk, status);
      if (status[1:0] !== 2'b00) begin
        $display("ERROR: ECC_WALK reads %08x after %0d cycles", status, cycle - walk_start);
        errors = errors + 1;
      end else begin
        $display("tcm walks ended after %0d cycles", cycle - walk_start);
      end
    end
  endtask

  task compare_results;
    integer i;
    reg [31:0] seen;
    begin
      if (end_value !== expected_end) begin
        $display("ERROR: test end %08x, the model ends with %08x", end_value, expected_end);
        errors = errors + 1;
      end
      if (dev_seen != dev_count) begin
        $display("ERROR: %0d device writes, the model makes %0d", dev_seen, dev_count);
        errors = errors + 1;
      end
      for (i = 0; i < dev_seen && i < dev_count; i = i + 1) begin
        if (dev_seen_addr[i] !== dev_addr[i] || dev_seen_size[i] !== dev_size[i] ||
            dev_seen_data[i] !== dev_data[i]) begin
          $display("ERROR: device write %0d %08x=%08x size %0d, expected %08x=%08x size %0d", i,
                   dev_seen_addr[i], dev_seen_data[i], 1 << dev_seen_size[i], dev_addr[i],
                   dev_data[i], 1 << dev_size[i]);
          errors = errors + 1;
        end
      end
      for (i = 0; i < dtcm_count; i = i + 1) begin
        dma_read_word(dtcm_addr[i]);
        seen = read_data[32*dtcm_addr[i][2]+:32];
        if ((seen & dtcm_mask[i]) !== dtcm_data[i]) begin
          $display("ERROR: d-tcm %08x: %08x, expected %08x under mask %08x", dtcm_addr[i], seen,
                   dtcm_data[i], dtcm_mask[i]);
          errors = errors + 1;
        end
      end
      $display("device writes: %0d compared, d-tcm: %0d words compared", dev_count, dtcm_count);
    end
  endtask

  reg [8*256-1:0] expect_path;
  integer max_cycles;
  integer started;

  initial begin
    if (!$value$plusargs("expect=%s", expect_path)) begin
      $display("ERROR: no +expect");
      $finish;
    end
    if (!$value$plusargs("boot=%h", boot_addr)) boot_addr = 32'h0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 100000;
    read_expect(expect_path);

    // reset from unknown state, every input idle and known
    @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    repeat (IdleCycles) @(posedge clk);
    $display("reset: %0d cycles in reset, %0d idle after, %0d cycles with a control output unknown",
             ResetCycles, IdleCycles, unknown_cycles);
    if (reset_errors == 0) $display("RESET PASSED");
    else $display("RESET FAILED with %0d errors", reset_errors);

    // the program, against the model
    walk_tcms;
    load_image;
    started = cycle;
    $display("image loaded at cycle %0d", cycle);
    apb_write(DbgPc, boot_addr);
    apb_write(DbgCtrl, 32'h2);
    while (!end_seen && cycle - started < max_cycles) @(posedge clk);
    if (!end_seen) begin
      $display("ERROR: no test end after %0d cycles", max_cycles);
      errors = errors + 1;
    end else begin
      $display("test end %08x after %0d cycles", end_value, cycle - started);
      repeat (64) @(posedge clk);
      compare_results;
    end
    if (reset_errors != 0)
      $display("control outputs: %0d cycles unknown or set in reset", reset_errors);
    if (errors == 0 && reset_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors + reset_errors);
    $finish;
  end

endmodule
