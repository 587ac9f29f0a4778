`include "dkd_defs.vh"

module dkd_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] boot_addr,
    input logic         boot_run,
    input logic [ 63:0] irq_src,

    input logic [  2:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awlock,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  2:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  2:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  2:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,

    input logic [  3:0] s_axi_awid,
    input logic [ 31:0] s_axi_awaddr,
    input logic [  7:0] s_axi_awlen,
    input logic [  2:0] s_axi_awsize,
    input logic [  1:0] s_axi_awburst,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic [ 63:0] s_axi_wdata,
    input logic [  7:0] s_axi_wstrb,
    input logic         s_axi_wlast,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic [  3:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  3:0] s_axi_arid,
    input logic [ 31:0] s_axi_araddr,
    input logic [  7:0] s_axi_arlen,
    input logic [  2:0] s_axi_arsize,
    input logic [  1:0] s_axi_arburst,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  3:0] s_axi_rid,
    input logic [ 63:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,

    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 15:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pslverr,

    // internal nets of dkd_top
    input logic                [`DKD_NSLOT-1:0] is_valid,
    input logic     [`DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    input logic     [`DKD_NSLOT*`DKD_UOP_W-1:0] is_uop,
    input logic             [`DKD_NSLOT*32-1:0] is_pc,
    input logic     [`DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input logic                [`DKD_NSLOT-1:0] is_first,
    input logic                [`DKD_NSLOT-1:0] is_last,
    input logic                [`DKD_CTX_W-1:0] primary_ctx,
    input logic                                 primary_valid,
    input logic                 [`DKD_NCTX-1:0] cm_valid,
    input logic      [`DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,
    input logic                 [`DKD_NCTX-1:0] irq_ready,
    input logic                 [`DKD_NCTX-1:0] fe_head_valid,
    input logic [`DKD_NCTX*`DKD_NSLOT*`DKD_UOP_W-1:0] fe_head_uop,
    input logic              [`DKD_NCTX*32-1:0] fe_head_rmask
);

  localparam int MAX_DEVICE_READS = 4;
  localparam int MAX_DEVICE_WRITES = 4;

  // generic protocol rules on both sides of every port
  axi_master_chk #(
      .ID_W(3),
      .DATA_W(128),
      .NAME("m_axi master")
  ) u_m_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  axi_slave_chk #(
      .ID_W(3),
      .DATA_W(128),
      .NAME("m_axi memory")
  ) u_m_axi_slave (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  axi_master_chk #(
      .ID_W(4),
      .DATA_W(64),
      .NAME("s_axi dma"),
      .WIDE_SIZES(1'b1)
  ) u_s_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready)
  );

  axi_slave_chk #(
      .ID_W(4),
      .DATA_W(64),
      .NAME("s_axi tcm port")
  ) u_s_axi_slave (
      .clk(clk),
      .rst_n(rst_n),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready)
  );

  apb_slave_chk #(
      .ADDR_W(16),
      .NAME("s_apb")
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pready(s_apb_pready),
      .prdata(s_apb_prdata),
      .pslverr(s_apb_pslverr)
  );

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;
  wire in_reset = !rst_n && reset_seen;

  // every valid and ready of the complex is low in reset
  a_reset_outputs: assert property (@(posedge clk) in_reset |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid && !s_apb_pready)
    else $error("dkd_top: output valid or ready in reset");

  function automatic bit device_address(bit [31:0] addr);
    return addr >= 32'h4000_0000 && addr < 32'h8000_0000;
  endfunction

  // debug words of the cacheable region also go out as single uncached beats
  function automatic bit word_address(bit [31:0] addr);
    return addr >= 32'h4000_0000;
  endfunction

  function automatic bit cache_line(bit [31:0] addr, bit [7:0] len, bit [2:0] size);
    return addr >= 32'h8000_0000 && addr[5:0] == 6'd0 && len == 8'd3 && size == 3'd4;
  endfunction

  // device accesses are single uncached beats of 1, 2 or 4 bytes, on ids 6 and 7 for reads
  // and 0 for writes, and so are debug words. cache lines are four beats of 16 bytes, on the
  // other ids
  a_m_aw_shape: assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awburst == 2'b01 && !m_axi_awlock && m_axi_awcache == 4'd0 && m_axi_awprot == 3'd0 &&
      ((m_axi_awid == 3'd0 && m_axi_awlen == 8'd0 && m_axi_awsize <= 3'd2 && word_address(m_axi_awaddr)) ||
       (m_axi_awid[2] && cache_line(m_axi_awaddr, m_axi_awlen, m_axi_awsize))))
    else $error("m_axi: write id %0d addr %08x len %0d size %0d burst %0d lock %0d cache %0d prot %0d",
                m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
                m_axi_awcache, m_axi_awprot);
  a_m_ar_shape: assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arburst == 2'b01 && !m_axi_arlock && m_axi_arcache == 4'd0 && m_axi_arprot == 3'd0 &&
      ((((m_axi_arid == 3'd6 && device_address(m_axi_araddr)) || (m_axi_arid == 3'd7 && word_address(m_axi_araddr)))
        && m_axi_arlen == 8'd0 && m_axi_arsize <= 3'd2) ||
       (m_axi_arid < 3'd6 && cache_line(m_axi_araddr, m_axi_arlen, m_axi_arsize))))
    else $error("m_axi: read id %0d addr %08x len %0d size %0d burst %0d lock %0d cache %0d prot %0d",
                m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
                m_axi_arcache, m_axi_arprot);
  a_m_ar_aligned: assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_araddr & ((32'd1 << m_axi_arsize) - 1)) == 0)
    else $error("m_axi: misaligned device read %08x size %0d", m_axi_araddr, m_axi_arsize);
  a_m_aw_aligned: assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awaddr & ((32'd1 << m_axi_awsize) - 1)) == 0)
    else $error("m_axi: misaligned device write %08x size %0d", m_axi_awaddr, m_axi_awsize);

  // write strobes on the lanes of the address, outstanding limits
  bit [15:0] aw_lanes[$];
  bit [15:0] w_strobes[$];
  int reads_open;
  int writes_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lanes.delete();
      w_strobes.delete();
      reads_open = 0;
      writes_open = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        for (int n = 0; n <= int'(m_axi_awlen); n++)
          aw_lanes.push_back(m_axi_awid[2] ? 16'hFFFF : ((16'd1 << (1 << m_axi_awsize)) - 16'd1) << m_axi_awaddr[3:0]);
        if (!m_axi_awid[2]) writes_open++;
      end
      if (m_axi_wvalid && m_axi_wready) w_strobes.push_back(m_axi_wstrb);
      // a debug word write keeps the byte enables of its APB write, so the strobes of a 4-byte
      // device write may be any nonzero part of its lanes
      while (aw_lanes.size() != 0 && w_strobes.size() != 0) begin
        a_m_w_lanes: assert (aw_lanes[0] == w_strobes[0] || ($countones(aw_lanes[0]) == 4 && w_strobes[0] != '0
                                                               && (w_strobes[0] & ~aw_lanes[0]) == '0))
        else $error("m_axi: device write strobes %04x, address lanes %04x", w_strobes[0], aw_lanes[0]);
        void'(aw_lanes.pop_front());
        void'(w_strobes.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready && !m_axi_bid[2]) writes_open--;
      if (m_axi_arvalid && m_axi_arready && m_axi_arid >= 3'd6) reads_open++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid >= 3'd6) reads_open--;
      a_m_reads_open: assert (reads_open <= MAX_DEVICE_READS)
      else $error("m_axi: %0d device reads outstanding", reads_open);
      a_m_writes_open: assert (writes_open <= MAX_DEVICE_WRITES)
      else $error("m_axi: %0d device writes outstanding", writes_open);
    end
  end

  // tcm port answers okay inside a tcm and decerr outside both
  function automatic int tcm_of(bit [31:0] addr);
    if (addr < 32'h0001_0000) return 1;
    if (addr >= 32'h0002_0000 && addr < 32'h0004_0000) return 2;
    return 0;
  endfunction

  // a size above the 64-bit bus is carried out as size 3
  function automatic int expected_resp(bit [31:0] addr, bit [7:0] len, bit [2:0] size);
    bit [31:0] last = addr + (int'(len) + 1) * (1 << ((size > 3'd3) ? 3'd3 : size)) - 1;
    if (tcm_of(addr) != 0 && tcm_of(addr) == tcm_of(last)) return 0;
    if (tcm_of(addr) == 0 && tcm_of(last) == 0) return 3;
    return -1;
  endfunction

  int s_write_resp[$];
  int s_read_resp[16][$];
  int s_read_beats[16][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      s_write_resp.delete();
      for (int i = 0; i < 16; i++) begin
        s_read_resp[i].delete();
        s_read_beats[i].delete();
      end
    end else begin
      if (s_axi_bvalid && s_axi_bready && s_write_resp.size() != 0) begin
        if (s_write_resp[0] >= 0) begin
          // a tcm burst may also end with slverr after an uncorrectable codeword
          a_s_bresp: assert (int'(s_axi_bresp) == s_write_resp[0] ||
                             (s_write_resp[0] == 0 && s_axi_bresp == `DKD_AXI_RESP_SLVERR))
          else $error("s_axi: write response %0d, expected %0d", s_axi_bresp, s_write_resp[0]);
        end
        void'(s_write_resp.pop_front());
      end
      if (s_axi_rvalid && s_axi_rready && s_read_resp[s_axi_rid].size() != 0) begin
        if (s_read_resp[s_axi_rid][0] >= 0) begin
          a_s_rresp: assert (int'(s_axi_rresp) == s_read_resp[s_axi_rid][0] ||
                             (s_read_resp[s_axi_rid][0] == 0 && s_axi_rresp == `DKD_AXI_RESP_SLVERR))
          else $error("s_axi: read response %0d, expected %0d", s_axi_rresp, s_read_resp[s_axi_rid][0]);
        end
        s_read_beats[s_axi_rid][0]--;
        if (s_read_beats[s_axi_rid][0] == 0) begin
          void'(s_read_resp[s_axi_rid].pop_front());
          void'(s_read_beats[s_axi_rid].pop_front());
        end
      end
      if (s_axi_awvalid && s_axi_awready)
        s_write_resp.push_back(expected_resp(s_axi_awaddr, s_axi_awlen, s_axi_awsize));
      if (s_axi_arvalid && s_axi_arready) begin
        s_read_resp[s_axi_arid].push_back(expected_resp(s_axi_araddr, s_axi_arlen, s_axi_arsize));
        s_read_beats[s_axi_arid].push_back(int'(s_axi_arlen) + 1);
      end
    end
  end

  // cover points of the test plan

  localparam int NSlot = `DKD_NSLOT;
  localparam int NCtx = `DKD_NCTX;
  localparam int CtxW = `DKD_CTX_W;
  localparam int UopW = `DKD_UOP_W;
  localparam int SeqW = `DKD_SEQ_W;
  localparam int LsSlot = 3;

  function automatic bit secondary(logic [CtxW-1:0] ctx);
    return !primary_valid || ctx != primary_ctx;
  endfunction

  // registers written by the part of each context's packet issued so far
  logic [31:0] packet_writes[NCtx];
  logic split_war;

  always_comb begin
    split_war = 1'b0;
    for (int s = 0; s < NSlot; s++) begin
      logic [UopW-1:0] uop;
      logic [CtxW-1:0] ctx;
      logic [4:0] rs1;
      logic [4:0] rs2;
      uop = is_uop[s*UopW+:UopW];
      ctx = is_ctx[s*CtxW+:CtxW];
      rs1 = uop[`DKD_UOP_RS1];
      rs2 = uop[`DKD_UOP_RS2];
      if (is_valid[s] && !is_first[s] && secondary(ctx)) begin
        if (uop[`DKD_UOP_RS1_RE] && rs1 != 5'd0 && packet_writes[ctx][rs1]) split_war = 1'b1;
        if (uop[`DKD_UOP_RS2_RE] && rs2 != 5'd0 && packet_writes[ctx][rs2]) split_war = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCtx; c++) begin
      logic [31:0] writes;
      logic issued;
      logic first;
      writes = '0;
      issued = 1'b0;
      first  = 1'b0;
      for (int s = 0; s < NSlot; s++) begin
        logic [UopW-1:0] uop;
        uop = is_uop[s*UopW+:UopW];
        if (is_valid[s] && is_ctx[s*CtxW+:CtxW] == CtxW'(c)) begin
          issued = 1'b1;
          first |= is_first[s];
          if (uop[`DKD_UOP_RD_WE]) writes[uop[`DKD_UOP_RD]] = 1'b1;
        end
      end
      if (!rst_n) packet_writes[c] <= '0;
      else if (issued) packet_writes[c] <= (first ? '0 : packet_writes[c]) | writes;
    end
  end

  c_split_war: cover property (@(posedge clk) disable iff (!rst_n) split_war);

  // a split packet whose slot-3 operation issues alone after the others.
  // the record is kept until that packet commits, because younger packets
  // of the context issue before the trap is taken
  logic [NCtx-1:0] last_alone;
  logic [31:0] last_alone_pc[NCtx];
  logic [SeqW-1:0] last_alone_seq[NCtx];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCtx; c++) begin
      logic others;
      logic reissue;
      others  = 1'b0;
      reissue = 1'b0;
      for (int s = 0; s < NSlot; s++) begin
        if (is_valid[s] && is_ctx[s*CtxW+:CtxW] == CtxW'(c)) begin
          if (s != LsSlot) others = 1'b1;
          if (is_first[s] && is_pc[s*32+:32] == last_alone_pc[c]) reissue = 1'b1;
        end
      end
      if (!rst_n) begin
        last_alone[c] <= 1'b0;
      end else if (is_valid[LsSlot] && is_ctx[LsSlot*CtxW+:CtxW] == CtxW'(c) && is_last[LsSlot]
                   && !is_first[LsSlot] && !others && secondary(CtxW'(c))) begin
        last_alone[c] <= 1'b1;
        last_alone_pc[c] <= is_pc[LsSlot*32+:32];
        last_alone_seq[c] <= is_seq[LsSlot*SeqW+:SeqW];
      end else if ((cm_valid[c] && cm_seq[c*SeqW+:SeqW] == last_alone_seq[c]) || reissue) begin
        last_alone[c] <= 1'b0;
      end
    end
  end

  // exceptions only, and not an illegal instruction, which any slot can raise
  wire trap_exception = u_pipe.trap_valid && !u_pipe.trap_cause[31] && u_pipe.trap_cause != 32'd2;

  c_split_last_trap: cover property (@(posedge clk) disable iff (!rst_n)
      trap_exception && last_alone[u_pipe.trap_ctx]
      && u_pipe.trap_epc == last_alone_pc[u_pipe.trap_ctx]);

  // the new primary has part of its packet issued as a secondary
  logic [CtxW-1:0] primary_before;
  always_ff @(posedge clk) primary_before <= primary_ctx;

  c_primary_move_split: cover property (@(posedge clk) disable iff (!rst_n)
      primary_valid && primary_ctx != primary_before && u_merge.started_reg[primary_ctx]);

  // a primary device read on AR while its context has an interrupt due
  c_dev_read_held: cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arid == `DKD_RID_PDEV && primary_valid && irq_ready[primary_ctx]);

  // an interrupt entry of a context between its step and the halt that ends it
  logic [NCtx-1:0] stepping;

  always_ff @(posedge clk) begin
    if (!rst_n) stepping <= '0;
    else stepping <= (stepping | u_pipe.dbg_step) & ~u_pipe.halt_event;
  end

  c_irq_during_step: cover property (@(posedge clk) disable iff (!rst_n)
      u_pipe.trap_valid && u_pipe.trap_cause[31] && stepping[u_pipe.trap_ctx]);

  // register-use mask of each head packet, x0 left out
  function automatic logic [31:0] packet_uses(logic [NSlot*UopW-1:0] uops);
    logic [31:0] uses;
    uses = '0;
    for (int pos = 0; pos < NSlot; pos++) begin
      logic [UopW-1:0] u;
      u = uops[pos*UopW+:UopW];
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS1_RE]) uses[u[`DKD_UOP_RS1]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RS2_RE]) uses[u[`DKD_UOP_RS2]] = 1'b1;
      if (u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE]) uses[u[`DKD_UOP_RD]] = 1'b1;
    end
    uses[0] = 1'b0;
    return uses;
  endfunction

  for (genvar c = 0; c < NCtx; c++) begin : g_head
    a_head_rmask: assert property (@(posedge clk) disable iff (!rst_n)
        fe_head_valid[c] |-> fe_head_rmask[c*32+:32]
        == packet_uses(fe_head_uop[c*NSlot*UopW+:NSlot*UopW]));
  end

endmodule

bind dkd_top dkd_top_chk u_top_chk (.*);
