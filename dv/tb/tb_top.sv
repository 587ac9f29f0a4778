`timescale 1ns / 1ps

`define MERGE_WAIT u_dut.u_merge.u_merge_wait_chk

module tb_top;

  import dkd_model_pkg::*;
  import dkd_bfm_pkg::*;
  import dkd_asm_pkg::addi;
  import dkd_asm_pkg::slli;
  import dkd_asm_pkg::lui;
  import dkd_asm_pkg::sw;
  import dkd_asm_pkg::lw;
  import dkd_asm_pkg::bne;
  import dkd_asm_pkg::jal;
  import dkd_asm_pkg::csrrw;
  import dkd_asm_pkg::csrrsi;
  import dkd_asm_pkg::mret;
  import dkd_asm_pkg::rel;
  import dkd_asm_pkg::mul;
  import dkd_asm_pkg::beq;
  import dkd_asm_pkg::csrrs;
  import dkd_asm_pkg::ebreak;

  localparam bit [31:0] OP_NOP = 32'h0000_0013;
  localparam bit [15:0] SYS_DBG = 16'h2000;
  localparam int LATENCY_TARGET = 14;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [ 31:0] boot_addr = 32'h0;
  logic         boot_run = 1'b0;
  logic [ 63:0] irq_src;
  logic [ 63:0] irq_driven;
  logic         ar_stall_start;
  int           ar_stall_source = -1;

  logic [  2:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  2:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  2:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  2:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [  3:0] s_axi_awid;
  logic [ 31:0] s_axi_awaddr;
  logic [  7:0] s_axi_awlen;
  logic [  2:0] s_axi_awsize;
  logic [  1:0] s_axi_awburst;
  logic         s_axi_awvalid;
  logic         s_axi_awready;
  logic [ 63:0] s_axi_wdata;
  logic [  7:0] s_axi_wstrb;
  logic         s_axi_wlast;
  logic         s_axi_wvalid;
  logic         s_axi_wready;
  logic [  3:0] s_axi_bid;
  logic [  1:0] s_axi_bresp;
  logic         s_axi_bvalid;
  logic         s_axi_bready;
  logic [  3:0] s_axi_arid;
  logic [ 31:0] s_axi_araddr;
  logic [  7:0] s_axi_arlen;
  logic [  2:0] s_axi_arsize;
  logic [  1:0] s_axi_arburst;
  logic         s_axi_arvalid;
  logic         s_axi_arready;
  logic [  3:0] s_axi_rid;
  logic [ 63:0] s_axi_rdata;
  logic [  1:0] s_axi_rresp;
  logic         s_axi_rlast;
  logic         s_axi_rvalid;
  logic         s_axi_rready;

  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [ 15:0] s_apb_paddr;
  logic [ 31:0] s_apb_pwdata;
  logic [  3:0] s_apb_pstrb;
  logic         s_apb_pready;
  logic [ 31:0] s_apb_prdata;
  logic         s_apb_pslverr;
  logic         ecc_corrected;
  logic         ecc_uncorrected;

  logic         dev_irq_write;
  logic [ 63:0] dev_irq_data;
  logic         end_valid;
  logic [ 31:0] end_code;

  // 400 MHz
  always #1.25 clk = ~clk;
  always @(posedge clk) dkd_tb_pkg::cycle <= dkd_tb_pkg::cycle + 1;

  dkd_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .boot_run(boot_run),
      .irq_src(irq_src),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrected(ecc_uncorrected)
  );

  dkd_axi_mem #(
      .DATA_W(128),
      .ID_W  (3)
  ) u_mem (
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
      .ar_stall_start(ar_stall_start),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .irq_level(irq_src),
      .irq_write(dev_irq_write),
      .irq_write_data(dev_irq_data),
      .end_valid(end_valid),
      .end_code(end_code)
  );

  dkd_axi_dma #(
      .DATA_W(64),
      .ID_W  (4)
  ) u_dma (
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

  dkd_apb_host #(
      .ADDR_W(16)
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

  dkd_irq_src u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .dev_write(dev_irq_write),
      .dev_data(dev_irq_data),
      .irq_src(irq_driven)
  );

  // an edge in the first cycle of a stalled read, so that the entry meets the read before it is accepted
  assign irq_src = irq_driven | ((ar_stall_start && ar_stall_source >= 0) ? (64'd1 << ar_stall_source) : 64'd0);

  dkd_iss iss;
  string image_path = "";
  string retire_prefix = "";
  string irq_path = "";
  longint max_cycles = 200000;
  bit backpressure = 0;
  bit end_seen = 0;
  bit [31:0] end_value = 0;
  string phase = "starting";
  bit traffic_on = 0;
  bit traffic_wrap = 1;
  bit [31:0] write_lo = 32'h0003_0000;
  bit [31:0] write_hi = 32'h0003_4000;
  bit [31:0] itcm_write_lo = 32'h0000_C000;
  bit [31:0] itcm_write_hi = 32'h0001_0000;
  longint traffic_bursts = 0;
  bit [31:0] start_pc[NCTX];
  bit start_ctx[NCTX];
  int unsigned rng = 1;

  task automatic tick();
    realtime start = $realtime;
    do @(posedge clk); while ($realtime == start);
  endtask

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : next_random(rng) % limit;
  endfunction

  // testbench-side traffic into the model
  always @(posedge clk) begin
    beat_t entry;
    dev_read_t read;
    if (iss != null) begin
      while (u_mem.read_log.size() != 0) begin
        entry = u_mem.read_log.pop_front();
        if (entry.id != 8'(RID_PDEV) && entry.id != 8'(RID_SDEV)) continue;
        read.addr = entry.addr;
        read.size = entry.size;
        read.id = entry.id[2:0];
        read.data = entry.data;
        read.resp = entry.resp;
        iss.dev_reads.push_back(read);
      end
      if (rst_n) iss.sample_irq(irq_src, dkd_tb_pkg::cycle);
      if (iss.irq_late != "") begin
        if (dkd_tb_pkg::checking) dkd_tb_pkg::fail({"interrupt entry late:", iss.irq_late});
        iss.irq_late = "";
      end
    end
    if (end_valid && !end_seen) begin
      end_seen <= 1'b1;
      end_value <= end_code;
    end
  end

  // i-cache fills on read ids 4 and 5
  bit two_fills_expected = 0;
  longint fills = 0;
  longint two_fill_cycles = 0;
  bit [1:0] fill_busy = 0;

  always @(posedge clk) begin
    if (!rst_n) fill_busy <= 0;
    else begin
      if (fill_busy == 2'b11) two_fill_cycles++;
      for (int slot = 0; slot < 2; slot++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == 3'(4 + slot)) begin
          fill_busy[slot] <= 1'b1;
          fills++;
        end else if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 3'(4 + slot))
          fill_busy[slot] <= 1'b0;
      end
    end
  end

  // a primary device read goes out only after every device write of the context has its response
  longint write_responses = 0;

  always @(posedge clk) begin
    if (!rst_n) write_responses <= 0;
    else begin
      if (m_axi_bvalid && m_axi_bready) write_responses <= write_responses + 1;
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 3'd6 && dkd_tb_pkg::checking &&
          write_responses < iss.dev_store_count[iss.primary])
        dkd_tb_pkg::fail($sformatf("primary device read of %08x sent with %0d device writes answered of %0d committed",
                                   m_axi_araddr, write_responses, iss.dev_store_count[iss.primary]));
    end
  end

  // read ids outstanding at once on the master port, the peak taken only
  // while an interrupt latency is measured
  int reads_open[8];
  int read_ids_open = 0;
  int read_ids_peak = 0;
  int window_peak = 0;
  int loaded_interrupts = 0;
  int min_read_ids = 0;
  bit latency_measuring = 0;

  always @(posedge clk) begin
    int open_ids;
    if (!rst_n) foreach (reads_open[i]) reads_open[i] = 0;
    else begin
      if (m_axi_arvalid && m_axi_arready) reads_open[m_axi_arid]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_open[m_axi_rid]--;
      open_ids = 0;
      foreach (reads_open[i]) if (reads_open[i] > 0) open_ids++;
      read_ids_open = open_ids;
      if (latency_measuring && open_ids > window_peak) window_peak = open_ids;
    end
  end

  // every device write to one flag address must come after the response of
  // one more d-cache write-back (write ids 4 to 7)
  bit [31:0] fence_flag = 0;
  int writeback_answers = 0;
  int flag_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      writeback_answers <= 0;
      flag_writes <= 0;
    end else if (fence_flag != 0) begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bid >= 3'd4) writeback_answers <= writeback_answers + 1;
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr == fence_flag) begin
        flag_writes <= flag_writes + 1;
        if (writeback_answers < flag_writes + 1 && dkd_tb_pkg::checking)
          dkd_tb_pkg::fail($sformatf("device flag write %0d sent with %0d write-backs answered", flag_writes + 1,
                                     writeback_answers));
      end
    end
  end

  // Every apb transfer goes through this one process, because the simulator
  // expands a task at each of its call sites and the host's transfer at every
  // call made the testbench slow to compile.
  typedef struct packed {
    bit write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
  } apb_request_t;

  typedef struct packed {
    bit [31:0] rdata;
    bit slverr;
    bit ok;
  } apb_response_t;

  mailbox #(apb_request_t) apb_requests = new();
  mailbox #(apb_response_t) apb_responses = new();
  semaphore apb_turn = new(1);

  initial begin
    apb_request_t request;
    apb_response_t response;
    forever begin
      apb_requests.get(request);
      u_apb.transfer(request.write, request.addr, request.wdata, request.strb, response.rdata, response.slverr,
                     response.ok);
      apb_responses.put(response);
    end
  end

  task automatic apb_call(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                          output bit slverr, output bit ok);
    apb_request_t request;
    apb_response_t response;
    request.write = write;
    request.addr = addr;
    request.wdata = wdata;
    request.strb = strb;
    apb_turn.get(1);
    apb_requests.put(request);
    apb_responses.get(response);
    apb_turn.put(1);
    rdata = response.rdata;
    slverr = response.slverr;
    ok = response.ok;
  endtask

  // system registers over apb, mirrored into the model
  task automatic apb_write(bit [15:0] offset, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit expect_error = !(sys_offset_mapped(offset) && sys_offset_writable(offset)) ||
        iss.sys_write_refused(offset, data, strb);
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    apb_call(1'b1, offset, data, strb, rdata, slverr, ok);
    if (ok && slverr != expect_error)
      dkd_tb_pkg::fail($sformatf("apb write of %04x: pslverr %0d, expected %0d", offset, slverr, expect_error));
    if (!expect_error) iss.sys_write(offset, data, strb);
  endtask

  task automatic apb_read(bit [15:0] offset, output bit [31:0] data);
    bit expect_error = !sys_offset_mapped(offset);
    bit slverr;
    bit ok;
    apb_call(1'b0, offset, 32'h0, 4'h0, data, slverr, ok);
    if (ok && slverr != expect_error)
      dkd_tb_pkg::fail($sformatf("apb read of %04x: pslverr %0d, expected %0d", offset, slverr, expect_error));
  endtask

  task automatic apb_expect(bit [15:0] offset, bit [31:0] mask, bit [31:0] expected);
    bit [31:0] data;
    apb_read(offset, data);
    if ((data & mask) != expected)
      dkd_tb_pkg::fail($sformatf("apb read of %04x: %08x, expected %08x under mask %08x", offset, data, expected,
                                 mask));
  endtask

  task automatic reset_register_checks();
    apb_expect(16'h0000, 32'hFFFF_FFFF, 32'h444B_0100);
    apb_expect(16'h0004, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h0008, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h000C, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h0010, 32'h0000_7777, {29'd0, boot_run ? 3'd1 : 3'd4});
    apb_expect(16'h0014, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h0100, 32'h0000_0001, 32'h1);
    apb_expect(16'h1000, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h10FC, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h1110, 32'hFFFF_FFFF, 32'h0);
    apb_expect(SYS_DBG + 16'h0004, 32'h0000_0071, boot_run ? 32'h10 : 32'h41);
    if (!boot_run) apb_expect(SYS_DBG + 16'h000C, 32'h0000_0003, 32'h2);

    // errors and strobes
    apb_write(16'h0000, 32'h1234_5678);
    apb_write(16'h0220, 32'h1);
    apb_expect(16'h0000, 32'hFFFF_FFFF, 32'h444B_0100);
    apb_write(16'h1004, 32'h0000_033F, 4'h1);
    apb_expect(16'h1004, 32'hFFFF_FFFF, 32'h0000_003F);
    apb_write(16'h1004, 32'h0000_0100, 4'h2);
    apb_expect(16'h1004, 32'hFFFF_FFFF, 32'h0000_013F);
    apb_write(16'h1004, 32'h0);
    apb_expect(16'h1004, 32'hFFFF_FFFF, 32'h0);
    register_sweep();
  endtask

  // every register of the map once, with its reset value, then written and read back
  task automatic register_sweep();
    bit [31:0] value;
    bit [31:0] first;
    bit [31:0] second;

    for (int n = 0; n < 64; n++) begin
      value = {22'd0, n[1:0], 2'd0, 1'b1, n[2], 4'd0};
      apb_expect(16'h1000 + 16'(4 * n), 32'hFFFF_FFFF, 32'h0);
      apb_write(16'h1000 + 16'(4 * n), value);
      apb_expect(16'h1000 + 16'(4 * n), 32'hFFFF_FFFF, value);
      apb_write(16'h1000 + 16'(4 * n), 32'h0);
    end
    for (int c = 0; c < 4; c++) begin
      apb_expect(16'h1110 + 16'(4 * c), 32'hFFFF_FFFF, 32'h0);
      apb_write(16'h1110 + 16'(4 * c), 32'(c + 9));
      apb_expect(16'h1110 + 16'(4 * c), 32'hFFFF_FFFF, 32'(c + 9));
      apb_write(16'h1110 + 16'(4 * c), 32'h0);
    end
    apb_expect(16'h1100, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h1104, 32'hFFFF_FFFF, 32'h0);
    apb_write(16'h1100, 32'hFFFF_FFFF);
    apb_write(16'h1104, 32'hFFFF_FFFF);
    apb_expect(16'h1100, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h1104, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h1120, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h1124, 32'hFFFF_FFFF, 32'h0);
    apb_write(16'h1120, 32'h1);

    // counters run on cycles alone while every context is halted or free
    for (int s = 0; s < 4; s++) apb_expect(16'h0110 + 16'(4 * s), 32'hFFFF_FFFF, 32'h0);
    for (int c = 0; c < 4; c++) begin
      apb_expect(16'h0120 + 16'(4 * c), 32'hFFFF_FFFF, 32'h0);
      apb_expect(16'h0130 + 16'(4 * c), 32'hFFFF_FFFF, 32'h0);
    end
    apb_expect(16'h0140, 32'hFFFF_FFFF, 32'h0);
    apb_expect(16'h010C, 32'hFFFF_FFFF, 32'h0);
    apb_read(16'h0108, first);
    apb_read(16'h0108, second);
    if (second <= first) dkd_tb_pkg::fail($sformatf("cycle counter did not advance: %08x then %08x", first, second));
    apb_write(16'h0108, 32'h0);
    apb_write(16'h0100, 32'h3);
    apb_read(16'h0108, first);
    if (first >= second) dkd_tb_pkg::fail($sformatf("cycle counter not cleared: %08x after %08x", first, second));
    apb_expect(16'h0100, 32'h0000_0001, 32'h1);
    apb_write(16'h0100, 32'h0);
    apb_read(16'h0108, first);
    apb_read(16'h0108, second);
    if (second != first) dkd_tb_pkg::fail($sformatf("cycle counter ran while disabled: %08x then %08x", first, second));
    apb_write(16'h0100, 32'h1);

    // primary select and the context states of free contexts
    apb_write(16'h0004, 32'h2);
    apb_expect(16'h0004, 32'h0000_0003, 32'h2);
    apb_write(16'h0004, 32'h0);
    apb_expect(16'h0004, 32'h0000_0003, 32'h0);
    apb_expect(16'h0010, 32'h0000_7770, 32'h0);
    apb_write(16'h0010, 32'h1);
    apb_write(16'h0014, 32'h1);
    apb_write(16'h000C, 32'h1);
    for (int c = 1; c < 4; c++) begin
      apb_expect(SYS_DBG + 16'(256 * c) + 16'h0004, 32'h0000_0071, 32'h0);
      apb_expect(SYS_DBG + 16'(256 * c) + 16'h000C, 32'h0000_0003, 32'h0);
    end
  endtask

  // program images go in through the dma port, eight bytes a beat
  task automatic dma_write_words(bit [31:0] words[bit [31:0]]);
    bit [63:0] dword_data[bit [31:0]];
    bit [7:0] dword_strb[bit [31:0]];
    bit [31:0] keys[$];
    bit [31:0] key;
    bit [31:0] start;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    int i = 0;
    foreach (words[addr]) begin
      key = {addr[31:3], 3'b000};
      if (!dword_data.exists(key)) begin
        dword_data[key] = 0;
        dword_strb[key] = 0;
      end
      dword_data[key][32*addr[2]+:32] = words[addr];
      dword_strb[key][4*addr[2]+:4] = 4'hF;
    end
    foreach (dword_data[k]) keys.push_back(k);
    while (i < keys.size()) begin
      start = keys[i];
      data.delete();
      strb.delete();
      do begin
        data.push_back(dword_data[keys[i]]);
        strb.push_back(dword_strb[keys[i]]);
        i++;
      end while (i < keys.size() && keys[i] == start + 8 * data.size() && keys[i][31:12] == start[31:12] &&
                 data.size() < 256);
      u_dma.write_burst(4'(random_below(16)), start, 8'(data.size() - 1), 3'd3, BURST_INCR, data, strb, resp, ok);
      if (!ok || resp != RESP_OKAY)
        dkd_tb_pkg::fail($sformatf("image load burst at %08x: ok %0d resp %0d", start, ok, resp));
    end
  endtask

  task automatic load_image(string path);
    bit [31:0] words[bit [31:0]];
    int fd;
    string line;
    bit [31:0] word_addr = 0;
    bit [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      dkd_tb_pkg::fail($sformatf("cannot open image %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "\n" || line[0] == "/" || line[0] == "#") continue;
      if (line[0] == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", word_addr));
        continue;
      end
      if ($sscanf(line, "%h", value) == 1) begin
        words[word_addr*4] = value;
        word_addr++;
      end
    end
    $fclose(fd);
    if (words.size() == 0) dkd_tb_pkg::fail($sformatf("image %s holds no words", path));
    load_words(words);
  endtask

  // tcm words go in over dma, cacheable words straight into the memory model
  task automatic load_words(bit [31:0] words[bit [31:0]]);
    bit [31:0] tcm_words[bit [31:0]];
    foreach (words[addr]) begin
      iss.write_word(addr, words[addr]);
      // every tcm word of an image is written whole, or its pair merged, with fresh check bits
      if (region_of(addr) == REGION_DTCM) iss.d_written(addr[16:2], dkd_tb_pkg::cycle);
      if (region_of(addr) == REGION_ITCM) iss.i_written(addr[15:3]);
      if (region_of(addr) != REGION_CACHE) tcm_words[addr] = words[addr];
      else for (int b = 0; b < 4; b++) u_mem.mem[{addr[31:2], 2'b00}+b] = words[addr][8*b+:8];
    end
    if (tcm_words.size() != 0) dma_write_words(tcm_words);
  endtask

  // reset with boot_run low, so that context 0 waits halted for the image
  task automatic reset_halted(int cycles);
    tick();
    rst_n <= 1'b0;
    boot_run <= 1'b0;
    repeat (cycles) tick();
    tcm_preload();
    rst_n <= 1'b1;
    iss.reset(1'b0, boot_addr);
    dkd_tb_pkg::drains.delete();
    end_seen = 0;
    tick();
  endtask

  task automatic start_context(int c, bit [31:0] pc);
    bit [31:0] status;
    bit [15:0] dbg = SYS_DBG + 16'(256 * c);
    // a free context is halted first where the design allows it, then given its pc and resumed
    if (c != 0) begin
      apb_write(dbg, 32'h1);
      for (int i = 0; i < 8; i++) begin
        apb_read(dbg + 16'h4, status);
        if (status[0]) break;
      end
    end
    apb_write(dbg + 16'h8, pc);
    apb_write(dbg, 32'h2);
    apb_read(dbg + 16'h4, status);
    if (status[6:4] != 3'(ST_RUN) || status[0])
      dkd_tb_pkg::fail($sformatf("context %0d not running after resume, DBG_STATUS %08x", c, status));
  endtask

  task automatic wait_end();
    phase = "running";
    while (!end_seen) tick();
  endtask

  // one-packet loops at the end of a program keep an i-tcm bank busy, and dma
  // into that bank waits for a free cycle, so every context is halted first
  task automatic halt_all();
    bit running[NCTX];
    phase = "halting";
    for (int c = 0; c < NCTX; c++) begin
      running[c] = !iss.is_halted(c) && iss.state[c] != ST_FREE;
      if (running[c]) apb_write(SYS_DBG + 16'(256 * c), 32'h1);
    end
    for (int c = 0; c < NCTX; c++) if (running[c] || iss.halt_unseen[c]) dbg_wait_halted(c, 200);
  endtask

  // one-word dma writes asked for by the program through the testbench registers
  initial begin
    bit [67:0] request;
    bit [31:0] addr;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    bit dropped;
    forever begin
      tick();
      if (!rst_n || u_mem.dma_requests.size() == 0) continue;
      request = u_mem.dma_requests.pop_front();
      addr = {request[31:2], 2'b00};
      // a cacheable word is written into memory behind the master port, as another bus master would
      if (addr >= CACHE_BASE) begin
        for (int b = 0; b < 4; b++) if (request[32+b]) u_mem.mem[addr+b] = request[36+8*b+:8];
        iss.write_word(addr, request[67:36], request[35:32]);
        u_mem.dma_done++;
        continue;
      end
      data = '{{request[67:36], request[67:36]}};
      strb = '{addr[2] ? {request[35:32], 4'h0} : {4'h0, request[35:32]}};
      u_dma.write_burst(4'h1, addr, 8'd0, 3'd2, BURST_INCR, data, strb, resp, ok);
      dropped = iss.ecc_dma_beat(addr, data[0], strb[0]);
      if (!ok || resp != (dropped ? RESP_SLVERR : RESP_OKAY))
        dkd_tb_pkg::fail($sformatf("requested dma write of %08x: ok %0d resp %0d, model %s", addr, ok, resp,
                                   dropped ? "SLVERR" : "OKAY"));
      u_mem.dma_done++;
    end
  end

  task automatic match_device_writes();
    beat_t beat;
    bit [127:0] lanes;
    bit [31:0] mask;
    bit [31:0] value;
    bit found;
    dev_store_t head;
    while (u_mem.write_log.size() != 0) begin
      beat = u_mem.write_log.pop_front();
      if (beat.id >= 4) continue;
      lanes = beat.data >> (8 * beat.addr[3:0]);
      mask = (beat.size == 0) ? 32'hFF : (beat.size == 1) ? 32'hFFFF : 32'hFFFF_FFFF;
      value = lanes[31:0] & mask;
      found = 0;
      for (int c = 0; c < NCTX && !found; c++) begin
        if (iss.dev_stores[c].size() == 0) continue;
        head = iss.dev_stores[c][0];
        if (head.addr == beat.addr && head.size == beat.size && (head.data & mask) == value) begin
          void'(iss.dev_stores[c].pop_front());
          found = 1;
        end
      end
      if (!found)
        dkd_tb_pkg::fail($sformatf("device write %08x=%08x size %0d matches no context's next device store",
                                   beat.addr, value, 1 << beat.size));
    end
    for (int c = 0; c < NCTX; c++)
      foreach (iss.dev_stores[c][i])
        dkd_tb_pkg::fail($sformatf("ctx %0d device store %08x=%08x of packet %08x never reached the bus", c,
                                   iss.dev_stores[c][i].addr, iss.dev_stores[c][i].data, iss.dev_stores[c][i].pc));
  endtask

  // every byte the model knows is read back through the dma port
  task automatic compare_dtcm();
    int word = 0;
    int first;
    int beats;
    bit [31:0] addr;
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit [31:0] seen;
    bit [31:0] mask;
    int compared = 0;
    while (word < DTCM_WORDS) begin
      if (iss.dtcm_valid[word] == 0) begin
        word++;
        continue;
      end
      first = word & ~1;
      beats = 0;
      while (word < DTCM_WORDS && (iss.dtcm_valid[word] != 0 || iss.dtcm_valid[word|1] != 0) && beats < 256 &&
             ((DTCM_BASE + 4 * word) >> 12) == ((DTCM_BASE + 4 * first) >> 12)) begin
        beats++;
        word = (word | 1) + 1;
      end
      addr = DTCM_BASE + 4 * first;
      u_dma.read_burst(4'(random_below(16)), addr, 8'(beats - 1), 3'd3, BURST_INCR, data, resp, ok);
      if (!ok) dkd_tb_pkg::fail($sformatf("d-tcm read-back at %08x cut short", addr));
      for (int n = 0; n < data.size(); n++) begin
        if (iss.ecc_dma_read(addr + 8 * n, 8'hFF)) begin
          if (resp[n] != RESP_SLVERR)
            dkd_tb_pkg::fail($sformatf("d-tcm read-back at %08x answered %0d over an uncorrectable word", addr + 8 * n,
                                       resp[n]));
          continue;
        end
        if (resp[n] != RESP_OKAY) dkd_tb_pkg::fail($sformatf("d-tcm read-back at %08x answered %0d", addr, resp[n]));
        for (int half = 0; half < 2; half++) begin
          int index = first + 2 * n + half;
          for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{iss.dtcm_valid[index][b]}};
          seen = data[n][32*half+:32];
          if (mask != 0) compared++;
          if ((seen & mask) != (iss.dtcm[index] & mask))
            dkd_tb_pkg::fail($sformatf("d-tcm %08x: %08x, expected %08x under mask %08x", DTCM_BASE + 4 * index,
                                       seen, iss.dtcm[index], mask));
        end
      end
    end
    $display("d-tcm: %0d words compared with the model", compared);
  endtask

  task automatic final_checks();
    phase = "final checks";
    repeat (64) tick();
    if (end_value != 1) dkd_tb_pkg::fail($sformatf("program ended with code %08x", end_value));
    dkd_tb_pkg::apply_drains(1);
    for (int c = 0; c < NCTX; c++)
      foreach (iss.sb[c][i])
        dkd_tb_pkg::fail($sformatf("ctx %0d store %08x of packet %08x never drained", c, iss.sb[c][i].addr,
                                   iss.sb[c][i].pc));
    for (int c = 0; c < NCTX; c++)
      foreach (iss.div_queue[c][i])
        dkd_tb_pkg::fail($sformatf("ctx %0d divide of packet %08x to x%0d never written", c, iss.div_queue[c][i].pc,
                                   iss.div_queue[c][i].rd));
    foreach (iss.dev_reads[i])
      dkd_tb_pkg::fail($sformatf("device read of %08x id %0d with no retired load", iss.dev_reads[i].addr,
                                 iss.dev_reads[i].id));
    match_device_writes();
    compare_dtcm();
    if (u_mem.b_hold_cycles != 0) begin
      $display("write responses held %0d cycles for %08x: %0d", u_mem.b_hold_cycles, u_mem.b_hold_addr, u_mem.b_holds);
      if (u_mem.b_holds == 0) dkd_tb_pkg::fail($sformatf("no device write to the held address %08x", u_mem.b_hold_addr));
    end
    if (u_mem.ar_stall_id >= 0) begin
      $display("reads of id %0d stalled %0d cycles with an edge on source %0d: %0d", u_mem.ar_stall_id,
               u_mem.ar_stall_cycles, ar_stall_source, u_mem.ar_stalls);
      if (u_mem.ar_stalls == 0) dkd_tb_pkg::fail($sformatf("no read of id %0d to stall", u_mem.ar_stall_id));
    end
    if (fills != 0 || two_fills_expected) begin
      $display("i-cache fills %0d, cycles with both fill ids outstanding %0d", fills, two_fill_cycles);
      if (two_fills_expected && two_fill_cycles == 0) dkd_tb_pkg::fail("no cycle with two i-cache fills outstanding");
    end
    if (fence_flag != 0) begin
      $display("fence: %0d device flag writes, each after a held write-back response, %0d write-backs answered",
               flag_writes, writeback_answers);
      if (flag_writes == 0) dkd_tb_pkg::fail("no device flag write seen");
    end
    if (min_read_ids > 0) begin
      $display("read ids outstanding at once during latency measurements: at most %0d (required %0d), reached by %0d interrupts",
               read_ids_peak, min_read_ids, loaded_interrupts);
      if (read_ids_peak < min_read_ids)
        dkd_tb_pkg::fail($sformatf("at most %0d read ids were outstanding at once during a latency measurement, %0d required",
                                   read_ids_peak, min_read_ids));
    end
    if (u_dma.errors + u_apb.errors + u_irq.errors != 0)
      dkd_tb_pkg::fail($sformatf("bus models reported %0d errors", u_dma.errors + u_apb.errors + u_irq.errors));
  endtask

  task automatic report_pass();
    for (int c = 0; c < NCTX; c++)
      if (iss.retired[c] + iss.traps[c] + iss.irqs[c] != 0)
        $display("ctx %0d: %0d packets, %0d traps, %0d interrupts", c, iss.retired[c], iss.traps[c], iss.irqs[c]);
    $display("model: %0d timing-dependent reads accepted, %0d d-tcm or cacheable reads that saw a write of another context late, %0d empty packets passed over",
             iss.free_values, iss.older_views, iss.empty_skipped);
    if (iss.creates + iss.exits + iss.joins_slept != 0)
      $display("threads: %0d created, %0d exits, %0d joins slept, %0d left queued", iss.creates, iss.exits,
               iss.joins_slept, iss.ready.size());
    if (dkd_tb_pkg::errors != 0) $fatal(1, "%0d errors", dkd_tb_pkg::errors);
    dkd_tb_pkg::close_logs();
    $display("TEST PASSED %s", dkd_tb_pkg::test_name);
    $finish;
  endtask

  // dma traffic into windows that the programs leave alone
  task automatic traffic_writer();
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] beat;
    bit [15:0] lanes;
    bit dropped;
    while (traffic_on) begin
      if (random_below(2) == 0) begin
        lo = write_lo;
        hi = write_hi;
      end else begin
        lo = itcm_write_lo;
        hi = itcm_write_hi;
      end
      size = 3'(random_below(4));
      burst = 2'(random_below(traffic_wrap ? 3 : 2));
      len = (burst == BURST_WRAP) ? 8'((2 << random_below(4)) - 1) :
            (burst == BURST_FIXED) ? 8'(random_below(4)) : 8'(random_below(24));
      addr = lo + ((random_below(hi - lo) & ~32'hFFF) | (random_below(2048) & ~((32'd1 << size) - 1)));
      if (burst == BURST_INCR && (addr & 32'hFFF) + (len + 1) * (1 << size) > 4096) len = 0;
      data.delete();
      strb.delete();
      for (int n = 0; n <= len; n++) begin
        beat = beat_addr(addr, len, size, burst, n);
        data.push_back({next_random(rng), next_random(rng)});
        strb.push_back(8'(beat_lanes(beat, size, 8)) & 8'(next_random(rng) | 32'h1));
      end
      u_dma.write_burst(4'(random_below(16)), addr, len, size, burst, data, strb, resp, ok);
      if (!ok) continue;
      traffic_bursts++;
      dropped = 0;
      for (int n = 0; n <= len; n++) begin
        beat = beat_addr(addr, len, size, burst, n);
        lanes = beat_lanes(beat, size, 8) & strb[n];
        if (iss.ecc_dma_beat(beat, data[n], lanes[7:0])) dropped = 1;
      end
      if (resp != (dropped ? RESP_SLVERR : RESP_OKAY))
        dkd_tb_pkg::fail($sformatf("dma write at %08x answered %0d, model %s", addr, resp, dropped ? "SLVERR" : "OKAY"));
    end
  endtask

  task automatic traffic_reader();
    bit [31:0] addr;
    bit [7:0] len;
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit [31:0] word_addr;
    while (traffic_on) begin
      addr = (random_below(32'h0000_4000) & ~32'h7) + 32'h100;
      len = 8'(random_below(32));
      if ((addr & 32'hFFF) + (len + 1) * 8 > 4096) len = 0;
      u_dma.read_burst(4'(random_below(16)), addr, len, 3'd3, BURST_INCR, data, resp, ok);
      if (!ok) continue;
      traffic_bursts++;
      foreach (data[n]) begin
        if (iss.ecc_dma_read(addr + 8 * n, 8'hFF)) begin
          if (resp[n] != RESP_SLVERR)
            dkd_tb_pkg::fail($sformatf("dma read at %08x answered %0d over an uncorrectable pair", addr + 8 * n,
                                       resp[n]));
          continue;
        end
        if (resp[n] != RESP_OKAY) dkd_tb_pkg::fail($sformatf("dma read at %08x answered %0d", addr, resp[n]));
        for (int half = 0; half < 2; half++) begin
          word_addr = addr + 8 * n + 4 * half;
          if (iss.itcm_loaded[word_addr[15:2]] && data[n][32*half+:32] != iss.itcm[word_addr[15:2]])
            dkd_tb_pkg::fail($sformatf("dma read of i-tcm %08x: %08x, expected %08x", word_addr,
                                       data[n][32*half+:32], iss.itcm[word_addr[15:2]]));
        end
      end
    end
  endtask

  task automatic start_traffic();
    traffic_on = 1;
    fork
      traffic_writer();
      traffic_reader();
    join_none
  endtask

  task automatic stop_traffic();
    phase = "draining dma traffic";
    traffic_on = 0;
    while (u_dma.write_busy || u_dma.read_busy) tick();
  endtask

  task automatic start_secondaries();
    for (int c = 1; c < NCTX; c++) if (start_ctx[c]) start_context(c, start_pc[c]);
  endtask

  task automatic run_program();
    reset_halted(8);
    reset_register_checks();
    load_image(image_path);
    if (ecc_random_count > 0) ecc_plant_random(ecc_random_count);
    dkd_tb_pkg::checking = 1;
    if (traffic_on) start_traffic();
    start_context(0, boot_addr);
    start_secondaries();
    if (latency_ctx >= 0)
      fork
        if (latency_local) watch_local_latency();
        else drive_latency_pulses();
      join_none
    wait_end();
    halt_all();
    stop_traffic();
    final_checks();
    if (ecc_random_count > 0) ecc_report_random();
    if (latency_ctx >= 0) report_latency();
    if (progress_on) report_progress();
    if (sched_latency_count > 0) report_sched_latency();
  endtask

  // the primary alone, then with the secondaries under dma traffic and backpressure
  task automatic test_isolation();
    longint alone_cycles[$];
    bit [31:0] alone_pcs[$];
    int differ = 0;
    int compared;
    string first = "";

    dkd_tb_pkg::record_on = 0;
    reset_halted(8);
    load_image(image_path);
    dkd_tb_pkg::checking = 1;
    iss.touch_ctx = 0;
    start_context(0, boot_addr);
    dkd_tb_pkg::record_base = dkd_tb_pkg::cycle;
    dkd_tb_pkg::record_on = 1;
    wait_end();
    halt_all();
    final_checks();
    alone_cycles = dkd_tb_pkg::record_cycles;
    alone_pcs = dkd_tb_pkg::record_pcs;

    dkd_tb_pkg::record_on = 0;
    dkd_tb_pkg::record_done = 0;
    dkd_tb_pkg::record_cycles.delete();
    dkd_tb_pkg::record_pcs.delete();
    dkd_tb_pkg::checking = 0;
    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    reset_halted(8);
    u_mem.configure(dkd_tb_pkg::seed + 17, 50, 60, 1, 32, 12);
    load_image(image_path);
    iss.touch_ctx = -1;
    if ($test$plusargs("ecc_errors")) ecc_plant_isolation();
    dkd_tb_pkg::checking = 1;
    start_traffic();
    repeat (50) tick();
    start_context(0, boot_addr);
    dkd_tb_pkg::record_base = dkd_tb_pkg::cycle;
    dkd_tb_pkg::record_on = 1;
    start_secondaries();
    if ($test$plusargs("debug_traffic")) begin
      debug_traffic_on = 1;
      fork
        debug_traffic();
      join_none
    end
    wait_end();
    stop_debug_traffic();
    halt_all();
    stop_traffic();
    final_checks();

    compared = (alone_cycles.size() < dkd_tb_pkg::record_cycles.size()) ? alone_cycles.size() :
        dkd_tb_pkg::record_cycles.size();
    for (int i = 0; i < compared; i++) begin
      if (alone_pcs[i] != dkd_tb_pkg::record_pcs[i] || alone_cycles[i] != dkd_tb_pkg::record_cycles[i]) begin
        if (differ == 0)
          first = $sformatf("packet %0d at %08x retired at +%0d alone and %08x at +%0d under traffic", i,
                            alone_pcs[i], alone_cycles[i], dkd_tb_pkg::record_pcs[i], dkd_tb_pkg::record_cycles[i]);
        differ++;
      end
    end
    if (alone_cycles.size() != dkd_tb_pkg::record_cycles.size()) differ++;
    $display("timing isolation: %0d primary packets compared between a run alone and a run with %0d secondaries, %0d retire cycles differ, %0d dma bursts, %0d device reads, %0d device writes (requirement: 0 differ)",
             compared, start_ctx.sum() with (int'(item)), differ, traffic_bursts, u_mem.reads_accepted, u_mem.writes_done);
    if ($test$plusargs("debug_traffic") || $test$plusargs("mpu_faults")) begin
      $display("timing isolation: secondaries halted %0d times and stepped %0d times over %0d debug accesses, %0d mpu faults on the secondaries",
               debug_halts, debug_steps, debug_accesses, iss.mpu_faults[1] + iss.mpu_faults[2] + iss.mpu_faults[3]);
      if ($test$plusargs("debug_traffic") && debug_steps == 0) dkd_tb_pkg::fail("timing isolation: no debug step");
      if ($test$plusargs("mpu_faults") && iss.mpu_faults[1] + iss.mpu_faults[2] + iss.mpu_faults[3] == 0)
        dkd_tb_pkg::fail("timing isolation: no mpu fault on a secondary");
    end
    if ($test$plusargs("ecc_errors")) begin
      $display("timing isolation: %0d error reports, %0d faults and %0d dropped stores in the model with errors planted",
               iss.ecc_reports, iss.ecc_faults, iss.ecc_drops);
      if (iss.ecc_reports == 0) dkd_tb_pkg::fail("timing isolation: no planted error was read");
    end
    if (start_ctx.sum() with (int'(item)) == 0) dkd_tb_pkg::fail("timing isolation: no secondary started");
    if (compared == 0) dkd_tb_pkg::fail("timing isolation: no primary packet retired");
    if (differ != 0) dkd_tb_pkg::fail({"timing isolation: ", first});
  endtask

  // primary interrupt latency on an edge source with a vectored handler
  localparam int LATENCY_SOURCE = 5;
  localparam int LATENCY_COUNT = 8;
  localparam bit [31:0] LATENCY_BOOT = 32'h0000_0100;
  localparam bit [31:0] LATENCY_MTVEC = 32'h0000_1000;

  longint sample_cycle = -1;
  bit latency_source_prev = 0;

  int latency_source = LATENCY_SOURCE;

  always @(posedge clk) begin
    if (irq_src[latency_source] && !latency_source_prev) sample_cycle = dkd_tb_pkg::cycle;
    latency_source_prev = irq_src[latency_source];
  end

  function automatic void put_packet(ref bit [31:0] words[bit [31:0]], input bit [31:0] addr, input bit [31:0] op0,
                                     input bit [31:0] op1, input bit [31:0] op2, input bit [31:0] op3);
    words[addr] = op0;
    words[addr+4] = op1;
    words[addr+8] = op2;
    words[addr+12] = op3;
  endfunction

  task automatic test_irq_latency();
    bit [31:0] words[bit [31:0]];
    bit [31:0] handler = LATENCY_MTVEC + 64 * (16 + LATENCY_SOURCE);
    longint latency;
    longint worst = 0;
    longint best = 1000;
    int taken = 0;
    int waited;
    int first;

    put_packet(words, 32'h0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0, 32'h0)));
    put_packet(words, LATENCY_BOOT + 32'h00, lui(1, 20'h1), addi(7, 0, LATENCY_COUNT), OP_NOP, OP_NOP);
    put_packet(words, LATENCY_BOOT + 32'h10, addi(1, 1, 1), addi(2, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, LATENCY_BOOT + 32'h20, slli(2, 2, 11), OP_NOP, OP_NOP, csrrw(0, CSR_MTVEC, 1));
    put_packet(words, LATENCY_BOOT + 32'h30, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MIE, 2));
    put_packet(words, LATENCY_BOOT + 32'h40, OP_NOP, OP_NOP, OP_NOP, csrrsi(0, CSR_MSTATUS, 5'd8));
    put_packet(words, LATENCY_BOOT + 32'h50, addi(5, 5, 1), OP_NOP, OP_NOP,
               bne(6, 7, rel(LATENCY_BOOT + 32'h50, LATENCY_BOOT + 32'h50)));
    put_packet(words, LATENCY_BOOT + 32'h60, lui(8, 20'h80000), addi(9, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, LATENCY_BOOT + 32'h70, OP_NOP, OP_NOP, OP_NOP, sw(9, 8, -16));
    put_packet(words, LATENCY_BOOT + 32'h80, OP_NOP, OP_NOP, OP_NOP,
               jal(0, rel(LATENCY_BOOT + 32'h80, LATENCY_BOOT + 32'h80)));
    put_packet(words, LATENCY_MTVEC, lui(8, 20'h80000), addi(9, 0, 3), OP_NOP, OP_NOP);
    put_packet(words, LATENCY_MTVEC + 32'h10, OP_NOP, OP_NOP, OP_NOP, sw(9, 8, -16));
    put_packet(words, LATENCY_MTVEC + 32'h20, OP_NOP, OP_NOP, OP_NOP,
               jal(0, rel(LATENCY_MTVEC + 32'h20, LATENCY_MTVEC + 32'h20)));
    put_packet(words, handler, addi(6, 6, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, handler + 32'h10, OP_NOP, OP_NOP, OP_NOP, mret());

    boot_addr = LATENCY_BOOT;
    reset_halted(8);
    load_words(words);
    apb_write(16'h1000 + 16'(4 * LATENCY_SOURCE), 32'h0000_0033);
    dkd_tb_pkg::checking = 1;
    dkd_tb_pkg::handler_ctx = 0;
    dkd_tb_pkg::handler_pc = handler;
    dkd_tb_pkg::handler_armed = 1;
    if (traffic_on) start_traffic();
    start_context(0, boot_addr);
    repeat (100) tick();

    for (int i = 0; i < LATENCY_COUNT; i++) begin
      repeat (30 + random_below(50)) tick();
      dkd_tb_pkg::handler_retire_cycle = -1;
      dkd_tb_pkg::irq_entry_cycle = -1;
      sample_cycle = -1;
      first = `MERGE_WAIT.first_issue_cycles[0].size();
      u_irq.set_level(LATENCY_SOURCE, 1'b1);
      repeat (3) tick();
      u_irq.set_level(LATENCY_SOURCE, 1'b0);
      waited = 0;
      while (dkd_tb_pkg::handler_retire_cycle < 0 && waited < 400) begin
        tick();
        waited++;
      end
      if (dkd_tb_pkg::handler_retire_cycle < 0 || sample_cycle < 0 ||
          `MERGE_WAIT.first_issue_cycles[0].size() == first) begin
        dkd_tb_pkg::fail($sformatf("interrupt %0d on source %0d: handler never ran", i, LATENCY_SOURCE));
        continue;
      end
      latency = `MERGE_WAIT.first_issue_cycles[0][first] - sample_cycle;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      taken++;
    end
    wait_end();
    halt_all();
    stop_traffic();
    final_checks();
    $display("interrupt latency, primary: %0d to %0d cycles over %0d interrupts (requirement: at most %0d)", best,
             worst, taken, LATENCY_TARGET);
    if (worst > LATENCY_TARGET)
      dkd_tb_pkg::fail($sformatf("primary interrupt latency %0d cycles, requirement %0d", worst, LATENCY_TARGET));
  endtask

  // reset in the middle of traffic on every port, then accesses in the first cycle after it
  task automatic device_loop(ref bit [31:0] words[bit [31:0]], input int iterations);
    put_packet(words, 32'h0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0, 32'h0)));
    put_packet(words, 32'h100, lui(10, 20'h40001), addi(11, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, 32'h110, addi(14, 0, iterations), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h120, addi(11, 11, 1), OP_NOP, OP_NOP, sw(11, 10, 0));
    put_packet(words, 32'h130, OP_NOP, OP_NOP, OP_NOP, lw(12, 10, 0));
    put_packet(words, 32'h140, addi(13, 12, 0), OP_NOP, OP_NOP, bne(11, 14, rel(32'h140, 32'h120)));
    put_packet(words, 32'h150, lui(8, 20'h80000), addi(9, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, 32'h160, OP_NOP, OP_NOP, OP_NOP, sw(9, 8, -16));
    put_packet(words, 32'h170, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h170, 32'h170)));
  endtask

  // static, so that the polling thread sees the stop
  bit apb_polling = 0;
  bit [31:0] apb_poll_data;

  task automatic test_reset_traffic();
    bit [31:0] words[bit [31:0]];
    bit [31:0] id;
    bit [63:0] wdata[$];
    bit [7:0] wstrb[$];
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit [1:0] bresp;
    bit wok;
    bit rok;
    longint release_cycle;
    longint release_dma;
    longint release_apb;
    bit [31:0] word_addr;
    bit [31:0] status;

    boot_addr = 32'h100;
    device_loop(words, 100000);
    reset_halted(8);
    load_words(words);
    dkd_tb_pkg::checking = 1;
    u_mem.configure(dkd_tb_pkg::seed + 5, 70, 80, 1, 12, 4);
    start_traffic();
    start_context(0, boot_addr);
    apb_polling = 1;
    fork
      while (apb_polling) apb_read(16'h0108, apb_poll_data);
    join_none
    repeat (200 + random_below(400)) tick();

    // reset while every port is busy
    while (!(u_dma.write_busy && u_dma.read_busy && s_apb_psel && m_axi_rvalid)) tick();
    $display("reset under traffic at cycle %0d: dma write %0d, dma read %0d, apb %0d, device reads %0d, writes %0d",
             dkd_tb_pkg::cycle, u_dma.write_busy, u_dma.read_busy, s_apb_psel, u_mem.reads_accepted,
             u_mem.writes_done);
    traffic_on = 0;
    apb_polling = 0;
    dkd_tb_pkg::checking = 0;
    rst_n <= 1'b0;
    repeat (2 + random_below(6)) tick();
    while (u_dma.write_busy || u_dma.read_busy || u_apb.busy) tick();

    // first cycle after reset on the dma and apb ports
    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    iss.reset(1'b0, boot_addr);
    dkd_tb_pkg::drains.delete();
    rst_n <= 1'b1;
    release_cycle = dkd_tb_pkg::cycle;
    release_dma = u_dma.now;
    wdata = '{64'h0123_4567_89AB_CDEF, 64'hFEDC_BA98_7654_3210};
    wstrb = '{8'hFF, 8'hFF};
    fork
      u_dma.write_burst(4'h3, write_lo, 8'd1, 3'd3, BURST_INCR, wdata, wstrb, bresp, wok, 1'b1);
      u_dma.read_burst(4'h5, 32'h100, 8'd3, 3'd3, BURST_INCR, rdata, rresp, rok, 1'b1);
      begin
        apb_read(16'h0000, id);
        release_apb = dkd_tb_pkg::cycle;
      end
    join
    if (!wok || bresp != RESP_OKAY) dkd_tb_pkg::fail($sformatf("first dma write after reset: ok %0d resp %0d", wok, bresp));
    if (!rok) dkd_tb_pkg::fail("first dma read after reset cut short");
    foreach (rdata[n]) begin
      for (int half = 0; half < 2; half++) begin
        word_addr = 32'h100 + 8 * n + 4 * half;
        if (rresp[n] != RESP_OKAY || rdata[n][32*half+:32] != iss.itcm[word_addr[15:2]])
          dkd_tb_pkg::fail($sformatf("first dma read after reset, %08x: %08x resp %0d, expected %08x", word_addr,
                                     rdata[n][32*half+:32], rresp[n], iss.itcm[word_addr[15:2]]));
      end
    end
    if (id != 32'h444B_0100) dkd_tb_pkg::fail($sformatf("first apb read after reset: ID %08x", id));
    for (int n = 0; n < 2; n++) begin
      iss.dma_write(write_lo + 8 * n, wdata[n][31:0], 4'hF);
      iss.dma_write(write_lo + 8 * n + 4, wdata[n][63:32], 4'hF);
    end
    $display("first accesses after reset: aw taken at +%0d, ar at +%0d, apb done at +%0d cycles",
             u_dma.aw_done_at - release_dma, u_dma.ar_done_at - release_dma, release_apb - release_cycle);

    // the same program, run to its end after the reset
    words.delete();
    device_loop(words, 24);
    load_words(words);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    wait_end();
    halt_all();
    final_checks();
  endtask

  // dma bursts of every kind into both tcms with the core halted, each read back
  task automatic random_burst(bit [31:0] lo, bit [31:0] hi, output bit [31:0] addr, output bit [7:0] len,
                              output bit [2:0] size, output bit [1:0] burst);
    size = 3'(random_below(4));
    burst = 2'(random_below(traffic_wrap ? 3 : 2));
    len = (burst == BURST_WRAP) ? 8'((2 << random_below(4)) - 1) :
          (burst == BURST_FIXED) ? 8'(random_below(16)) : 8'(random_below(64));
    addr = lo + ((random_below(hi - lo) & ~32'hFFF) | (random_below(4096) & ~((32'd1 << size) - 1)));
    if (burst == BURST_INCR && (addr & 32'hFFF) + (len + 1) * (1 << size) > 4096) len = 0;
    if (burst == BURST_WRAP && (addr & 32'hFFF) + (len + 1) * (1 << size) > 4096) addr = addr & ~32'h7FF;
  endtask

  // bus_size, when given, is the size sent on the bus, and size the one the slave carries out
  task automatic checked_write(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, int limit,
                               int bus_size = -1);
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    bit ok;
    bit done = 0;
    bit dropped = 0;
    bit [31:0] beat;
    bit [15:0] lanes;
    for (int n = 0; n <= len; n++) begin
      beat = beat_addr(addr, len, size, burst, n);
      data.push_back({next_random(rng), next_random(rng)});
      strb.push_back(8'(beat_lanes(beat, size, 8)) & 8'(next_random(rng)));
    end
    fork
      begin
        u_dma.write_burst(4'(random_below(16)), addr, len, (bus_size < 0) ? size : 3'(bus_size), burst, data, strb,
                          resp, ok);
        done = 1;
      end
      begin
        for (int i = 0; i < limit && !done; i++) tick();
      end
    join_any
    if (!done) dkd_tb_pkg::fail($sformatf("dma hang: %s", u_dma.write_state));
    for (int n = 0; n <= len; n++) begin
      beat = beat_addr(addr, len, size, burst, n);
      lanes = beat_lanes(beat, size, 8) & strb[n];
      if (iss.ecc_dma_beat(beat, data[n], lanes[7:0])) dropped = 1;
    end
    if (!ok || resp != (dropped ? RESP_SLVERR : RESP_OKAY))
      dkd_tb_pkg::fail($sformatf("dma write %08x len %0d size %0d burst %0d: ok %0d resp %0d, model %s", addr, len,
                                 size, burst, ok, resp, dropped ? "SLVERR" : "OKAY"));
    traffic_bursts++;
  endtask

  task automatic checked_read(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, int limit,
                              int bus_size = -1);
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit done = 0;
    bit [31:0] beat;
    bit [15:0] lanes;
    bit [31:0] word;
    fork
      begin
        u_dma.read_burst(4'(random_below(16)), addr, len, (bus_size < 0) ? size : 3'(bus_size), burst, data, resp,
                         ok);
        done = 1;
      end
      begin
        for (int i = 0; i < limit && !done; i++) tick();
      end
    join_any
    if (!done) dkd_tb_pkg::fail($sformatf("dma hang: %s", u_dma.read_state));
    if (!ok) dkd_tb_pkg::fail($sformatf("dma read %08x cut short", addr));
    foreach (data[n]) begin
      beat = beat_addr(addr, len, size, burst, n);
      lanes = beat_lanes(beat, size, 8);
      if (iss.ecc_dma_read(beat, lanes[7:0])) begin
        if (resp[n] != RESP_SLVERR)
          dkd_tb_pkg::fail($sformatf("dma read %08x beat %0d answered %0d over an uncorrectable codeword", addr, n,
                                     resp[n]));
        continue;
      end
      if (resp[n] != RESP_OKAY) dkd_tb_pkg::fail($sformatf("dma read %08x beat %0d answered %0d", addr, n, resp[n]));
      for (int b = 0; b < 8; b++) begin
        if (!lanes[b]) continue;
        word = iss.read_word({beat[31:3], 3'b000} + 4 * (b / 4));
        if (known_byte({beat[31:3], 3'b000} + b) && data[n][8*b+:8] != word[8*(b%4)+:8])
          dkd_tb_pkg::fail($sformatf("dma read %08x len %0d size %0d burst %0d, beat %0d byte %08x: %02x, expected %02x",
                                     addr, len, size, burst, n, {beat[31:3], 3'b000} + b, data[n][8*b+:8],
                                     word[8*(b%4)+:8]));
      end
    end
    traffic_bursts++;
  endtask

  function automatic bit known_byte(bit [31:0] addr);
    if (region_of(addr) == REGION_DTCM) return iss.dtcm_valid[addr[16:2]][addr[1:0]];
    if (region_of(addr) == REGION_ITCM) return iss.itcm_valid[addr[15:2]][addr[1:0]];
    return 0;
  endfunction

  task automatic test_dma();
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [31:0] lo;
    bit [31:0] hi;
    int bursts = 400;
    void'($value$plusargs("bursts=%d", bursts));
    reset_halted(8);
    dkd_tb_pkg::checking = 1;

    // one at a time
    for (int i = 0; i < bursts; i++) begin
      lo = random_below(2) ? 32'h0000_8000 : 32'h0002_0000;
      hi = (lo == 32'h0000_8000) ? 32'h0001_0000 : 32'h0004_0000;
      random_burst(lo, hi, addr, len, size, burst);
      checked_write(addr, len, size, burst, 4000);
      len = (burst == BURST_INCR) ? len : 8'd15;
      if (((addr & ~32'h7) & 32'hFFF) + (len + 1) * (1 << size) > 4096) len = 0;
      checked_read(addr & ~32'h7, len, size, BURST_INCR, 4000);
      checked_read(addr & ~32'h7F, 8'd15, 3'd3, BURST_INCR, 4000);
    end
    $display("dma: %0d bursts one at a time", traffic_bursts);

    // a reader and a writer at once, in separate windows
    fork
      for (int i = 0; i < bursts; i++) begin
        random_burst(32'h0002_0000, 32'h0003_0000, addr, len, size, burst);
        checked_write(addr, len, size, burst, 4000);
      end
      for (int i = 0; i < bursts; i++) begin
        bit [31:0] raddr;
        bit [7:0] rlen;
        bit [2:0] rsize;
        bit [1:0] rburst;
        random_burst(32'h0003_0000, 32'h0004_0000, raddr, rlen, rsize, rburst);
        checked_read(raddr, rlen, rsize, rburst, 4000);
      end
    join
    $display("dma: %0d bursts with a d-tcm reader and writer at once", traffic_bursts);

    // the same in the i-tcm
    fork
      for (int i = 0; i < bursts; i++) begin
        random_burst(32'h0000_8000, 32'h0000_C000, addr, len, size, burst);
        checked_write(addr, len, size, burst, 4000);
      end
      for (int i = 0; i < bursts; i++) begin
        bit [31:0] raddr;
        bit [7:0] rlen;
        bit [2:0] rsize;
        bit [1:0] rburst;
        random_burst(32'h0000_C000, 32'h0001_0000, raddr, rlen, rsize, rburst);
        checked_read(raddr, rlen, rsize, rburst, 4000);
      end
    join
    $display("dma: %0d bursts in all", traffic_bursts);
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask


  // interrupt latency on one context of a program, pulses sent while it sleeps in wfi
  int latency_ctx = -1;
  int latency_limit = 20;
  int latency_count = 24;
  longint latency_worst = -1;
  longint latency_worst_at = -1;
  longint latency_best = 1000;
  int latency_taken = 0;
  int latency_awake = 0;
  bit latency_sleeping = 1;
  int latency_state = ST_WFI;

  task automatic drive_latency_pulses();
    longint latency;
    int first;
    int waited;
    bit asleep;
    for (int i = 0; i < latency_count && !end_seen; i++) begin
      waited = 0;
      while (latency_sleeping && iss.state[latency_ctx] != latency_state && waited < 5000 && !end_seen) begin
        tick();
        waited++;
      end
      repeat (20 + random_below(60)) tick();

      // with +min_read_ids the pulse waits for that many read ids in flight
      waited = 0;
      while (read_ids_open < min_read_ids && waited < 2000 && !end_seen) begin
        tick();
        waited++;
      end
      if (end_seen) break;

      asleep = (iss.state[latency_ctx] == latency_state);
      first = `MERGE_WAIT.first_issue_cycles[latency_ctx].size();
      sample_cycle = -1;
      window_peak = 0;
      latency_measuring = 1;
      u_irq.set_level(latency_source, 1'b1);
      repeat (3) tick();
      u_irq.set_level(latency_source, 1'b0);
      waited = 0;
      while (`MERGE_WAIT.first_issue_cycles[latency_ctx].size() == first && waited < 400) begin
        tick();
        waited++;
      end
      latency_measuring = 0;
      if (`MERGE_WAIT.first_issue_cycles[latency_ctx].size() == first || sample_cycle < 0) begin
        dkd_tb_pkg::fail($sformatf("interrupt %0d on source %0d: no handler packet on context %0d", i,
                                   latency_source, latency_ctx));
        continue;
      end
      if (latency_sleeping && !asleep) begin
        latency_awake++;
        continue;
      end
      if (!`MERGE_WAIT.first_issue_boosted[latency_ctx][first])
        dkd_tb_pkg::fail($sformatf("interrupt %0d: first handler packet on context %0d issued without the boost", i,
                                   latency_ctx));
      latency = `MERGE_WAIT.first_issue_cycles[latency_ctx][first] - sample_cycle;
      if (latency > latency_worst) begin
        latency_worst = latency;
        latency_worst_at = sample_cycle;
      end
      if (latency < latency_best) latency_best = latency;
      if (window_peak > read_ids_peak) read_ids_peak = window_peak;
      if (min_read_ids > 0 && window_peak >= min_read_ids) loaded_interrupts++;
      latency_taken++;
    end
  endtask

  // bus-error local interrupts that the program raises itself, timed from the
  // cycle the context's local request rises and from the last error response
  // on the write channel before it
  bit latency_local = 0;
  bit local_prev = 0;
  int local_rises = 0;
  longint local_rise_cycle = -1;
  bit local_rise_asleep = 0;
  int local_first = 0;
  longint write_error_cycle = -1;
  longint local_error_cycle = -1;
  longint response_best = 1000;
  longint response_worst = -1;

  always @(posedge clk) begin
    if (latency_local && latency_ctx >= 0 && rst_n) begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) write_error_cycle = dkd_tb_pkg::cycle;
      if (u_dut.loc_buserr[latency_ctx] && !local_prev) begin
        local_rises++;
        local_rise_cycle = dkd_tb_pkg::cycle;
        local_error_cycle = write_error_cycle;
        local_rise_asleep = (iss.state[latency_ctx] == ST_WFI);
        local_first = `MERGE_WAIT.first_issue_cycles[latency_ctx].size();
      end
      local_prev = u_dut.loc_buserr[latency_ctx];
    end
  end

  task automatic watch_local_latency();
    longint latency;
    longint response;
    int seen = 0;
    int first;
    int waited;
    for (int i = 0; i < latency_count && !end_seen; i++) begin
      waited = 0;
      while (local_rises == seen && waited < 5000 && !end_seen) begin
        tick();
        waited++;
      end
      if (end_seen) break;
      if (local_rises == seen) begin
        dkd_tb_pkg::fail($sformatf("no bus-error interrupt on context %0d", latency_ctx));
        break;
      end
      seen  = local_rises;
      first = local_first;
      response = local_error_cycle;
      waited = 0;
      while (`MERGE_WAIT.first_issue_cycles[latency_ctx].size() == first && waited < 400) begin
        tick();
        waited++;
      end
      if (`MERGE_WAIT.first_issue_cycles[latency_ctx].size() == first) begin
        dkd_tb_pkg::fail($sformatf("bus-error interrupt %0d: no handler packet on context %0d", i, latency_ctx));
        continue;
      end
      if (latency_sleeping && !local_rise_asleep) begin
        latency_awake++;
        continue;
      end
      if (!`MERGE_WAIT.first_issue_boosted[latency_ctx][first])
        dkd_tb_pkg::fail($sformatf("bus-error interrupt %0d: first handler packet on context %0d issued without the boost",
                                   i, latency_ctx));
      latency = `MERGE_WAIT.first_issue_cycles[latency_ctx][first] - local_rise_cycle;
      if (latency > latency_worst) begin
        latency_worst = latency;
        latency_worst_at = local_rise_cycle;
      end
      if (latency < latency_best) latency_best = latency;
      if (response < 0 || response > local_rise_cycle) begin
        dkd_tb_pkg::fail($sformatf("bus-error interrupt %0d on context %0d: no error response before the request rose",
                                   i, latency_ctx));
        continue;
      end
      response = `MERGE_WAIT.first_issue_cycles[latency_ctx][first] - response;
      if (response > response_worst) response_worst = response;
      if (response < response_best) response_best = response;
      latency_taken++;
    end
  endtask

  task automatic report_latency();
    string state = "running";
    if (latency_sleeping) state = (latency_state == ST_JOIN) ? "asleep in a join" : "asleep in wfi";
    $display("interrupt latency, context %0d %s while the others run: %0d to %0d cycles from %s to the first issue of the handler over %0d interrupts, %0d more while it was awake (requirement: at most %0d)",
             latency_ctx, state, latency_best, latency_worst,
             latency_local ? "the bus-error request" : "sampling", latency_taken, latency_awake, latency_limit);
    if (latency_local)
      $display("interrupt latency, context %0d %s: %0d to %0d cycles from the error response to the first issue of the handler (requirement: at most %0d)",
               latency_ctx, state, response_best, response_worst, latency_limit);
    if (latency_taken < latency_count)
      dkd_tb_pkg::fail($sformatf("only %0d of %0d interrupts measured on context %0d", latency_taken,
                                 latency_count, latency_ctx));
    if (latency_local && response_worst > latency_limit)
      dkd_tb_pkg::fail($sformatf("bus-error interrupt latency %0d cycles from the error response on context %0d, requirement %0d",
                                 response_worst, latency_ctx, latency_limit));
    if (latency_worst > latency_limit)
      dkd_tb_pkg::fail($sformatf("interrupt latency %0d cycles on context %0d for the edge sampled at cycle %0d, requirement %0d",
                                 latency_worst, latency_ctx, latency_worst_at, latency_limit));
  endtask

  // slot counters over apb, frozen while they are read
  localparam int UTIL_TARGET = 70;
  localparam int UTIL_SETTLE = 400;
  localparam int UTIL_WINDOW = 4000;

  task automatic measure_slots(int window, output longint issued[4], output longint cycles);
    bit [31:0] data;
    apb_write(16'h0100, 32'h3);
    repeat (window) tick();
    apb_write(16'h0100, 32'h0);
    apb_read(16'h0108, data);
    cycles = data;
    for (int s = 0; s < 4; s++) begin
      apb_read(16'h0110 + 16'(4 * s), data);
      issued[s] = data;
    end
    apb_write(16'h0100, 32'h1);
    if (cycles < window) dkd_tb_pkg::fail($sformatf("CNT_CYCLE %0d over a window of %0d cycles", cycles, window));
  endtask

  function automatic string slot_rates(longint issued[4], longint cycles);
    string text = "";
    for (int s = 0; s < 4; s++) begin
      if (s != 0) text = {text, ", "};
      text = {text, $sformatf("slot %0d %.2f", s, real'(issued[s]) / real'(cycles))};
    end
    return text;
  endfunction

  // each kernel alone gives its per-slot bound, then all of them together are measured
  task automatic test_utilization();
    longint issued[4];
    longint cycles;
    real bound[4];
    real reachable = 0.0;
    real used;

    foreach (bound[s]) bound[s] = 0.0;
    for (int c = 0; c < NCTX; c++) begin
      if (c != 0 && !start_ctx[c]) continue;
      u_mem.clear_memory();
      iss.forget_dtcm();
      reset_halted(8);
      load_image(image_path);
      dkd_tb_pkg::checking = 1;
      start_context(c, c == 0 ? boot_addr : start_pc[c]);
      repeat (UTIL_SETTLE) tick();
      measure_slots(UTIL_WINDOW, issued, cycles);
      $display("utilization bound, kernel of context %0d alone: %s operations per cycle over %0d cycles", c,
               slot_rates(issued, cycles), cycles);
      for (int s = 0; s < 4; s++) bound[s] += real'(issued[s]) / real'(cycles);
      if (end_seen) dkd_tb_pkg::fail($sformatf("kernel of context %0d ended before its window did", c));
      halt_all();
      dkd_tb_pkg::checking = 0;
    end
    for (int s = 0; s < 4; s++) reachable += (bound[s] > 1.0) ? 1.0 : bound[s];
    $display("utilization bound, all kernels: %.1f%% of slot-cycles at best (requirement: at least %0d%%)",
             25.0 * reachable, UTIL_TARGET);

    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    reset_halted(8);
    load_image(image_path);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    start_secondaries();
    repeat (UTIL_SETTLE) tick();
    measure_slots(UTIL_WINDOW, issued, cycles);
    if (end_seen) dkd_tb_pkg::fail("primary kernel ended before the utilization window did");
    used = 25.0 * real'(issued[0] + issued[1] + issued[2] + issued[3]) / real'(cycles);
    $display("utilization: %.1f%% of slot-cycles issued an operation, %s operations per cycle over %0d cycles (requirement: at least %0d%%)",
             used, slot_rates(issued, cycles), cycles, UTIL_TARGET);
    wait_end();
    halt_all();
    final_checks();
    if (used < real'(UTIL_TARGET))
      dkd_tb_pkg::fail($sformatf("utilization %.1f%%, requirement at least %0d%%", used, UTIL_TARGET));
  endtask

  // progress from the merge checker, which counts for every ready secondary
  // operation the free cycles of its slot kind until it issues
  localparam int PROGRESS_LIMIT = 32;
  bit progress_on = 0;

  task automatic report_progress();
    int unsigned worst[3];
    int unsigned issued[3];
    string kind_name[3] = '{"alu", "mac", "load/store"};
    for (int k = 0; k < 3; k++) begin
      worst[k]  = `MERGE_WAIT.worst_wait[k];
      issued[k] = `MERGE_WAIT.issued_ops[k];
    end
    $display("progress: worst wait %0d free cycles on the alu slots over %0d operations, %0d on the mac slot over %0d, %0d on the load/store slot over %0d (requirement: at most %0d)",
             worst[0], issued[0], worst[1], issued[1], worst[2], issued[2], PROGRESS_LIMIT);
    for (int k = 0; k < 3; k++) begin
      if (issued[k] == 0) dkd_tb_pkg::fail($sformatf("progress: no secondary %s operation issued", kind_name[k]));
      if (worst[k] > PROGRESS_LIMIT)
        dkd_tb_pkg::fail($sformatf("progress: a %s operation waited %0d free cycles, requirement %0d", kind_name[k],
                                   worst[k], PROGRESS_LIMIT));
    end
  endtask

  `include "tb_debug.svh"
  `include "tb_debug_cases.svh"
  `include "tb_bus_checks.svh"
  `include "tb_reset_cache.svh"
  `include "tb_debug_split.svh"
  `include "tb_debug_bp_buffer.svh"
  `include "tb_dcache.svh"
  `include "tb_dma_wide.svh"
  `include "tb_threads.svh"
  `include "tb_split_hold.svh"
  `include "tb_lrsc.svh"
  `include "tb_randdbg.svh"
  `include "tb_dtcm_dma.svh"
  `include "tb_dtcm_debug.svh"
  `include "tb_ecc_infra.svh"
  `include "tb_ecc_prog.svh"
  `include "tb_ecc_dtcm.svh"
  `include "tb_ecc_itcm.svh"
  `include "tb_ecc_ctrl.svh"
  `include "tb_ecc_iso.svh"
  `include "tb_ecc_split.svh"
  `include "tb_slave_rate.svh"

  // Every test body runs in a process of its own, named by the test or by the
  // start of its name. The simulator expands each task at every call site, so
  // one process holding every body made a single function too large to compile.
  bit test_go = 0;
  int test_claims = 0;

  function automatic bit name_starts(string name, string prefix);
    return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

`define TB_TEST(NAME) \
  initial begin \
    wait (test_go); \
    if (dkd_tb_pkg::test_name == `"NAME`") begin \
      test_claims++; \
      test_``NAME(); \
      report_pass(); \
    end \
  end

`define TB_TEST_FAMILY(PREFIX, BODY) \
  initial begin \
    wait (test_go); \
    if (name_starts(dkd_tb_pkg::test_name, `"PREFIX`")) begin \
      test_claims++; \
      BODY(); \
      report_pass(); \
    end \
  end

  `TB_TEST(irq_latency)
  `TB_TEST(reset_traffic)
  `TB_TEST(dma)
  `TB_TEST(dma_wide)
  `TB_TEST_FAMILY(isolation, test_isolation)
  `TB_TEST_FAMILY(target_util, test_utilization)
  `TB_TEST(debug_halt)
  `TB_TEST(debug_break)
  `TB_TEST(debug_watch)
  `TB_TEST(debug_mem)
  `TB_TEST(debug_step_irq)
  `TB_TEST(debug_reset)
  `TB_TEST(debug_step)
  `TB_TEST(debug_items)
  `TB_TEST(debug_step_race)
  `TB_TEST(debug_points)
  `TB_TEST(debug_watch_mpu)
  `TB_TEST(debug_mem_order)
  `TB_TEST(reset_cache)
  `TB_TEST(debug_split)
  `TB_TEST(debug_bp_buffer)
  `TB_TEST_FAMILY(buserr_, test_buserr_reports)
  `TB_TEST(dcache_drain_rate)
  `TB_TEST(thread_join_halt)
  `TB_TEST_FAMILY(split_hold_, test_split_hold)
  `TB_TEST(lrsc_meet)
  `TB_TEST_FAMILY(randdbg_, test_randdbg)
  `TB_TEST_FAMILY(dtcm_traffic, test_dtcm_traffic)
  `TB_TEST(dtcm_rate)
  `TB_TEST_FAMILY(dtcm_debug_resume, test_dtcm_debug_resume)
  `TB_TEST_FAMILY(dtcm_debug_mix, test_dtcm_debug_mix)
  `TB_TEST_FAMILY(ecc_dtcm_, test_ecc_dtcm)
  `TB_TEST(ecc_itcm_readers)
  `TB_TEST_FAMILY(ecc_ctrl_, test_ecc_ctrl)
  `TB_TEST_FAMILY(ecc_iso_, test_ecc_iso)
  `TB_TEST(ecc_split_step)
  `TB_TEST(slave_rate)

  initial begin
    string text;
    int value;
    int number;
    iss = new();
    iss.drain_on_commit = 0;
    dkd_tb_pkg::iss = iss;
    foreach (start_ctx[c]) begin
      start_ctx[c] = 0;
      start_pc[c] = 0;
    end

    if ($value$plusargs("image=%s", text)) image_path = text;
    if ($value$plusargs("boot=%h", value)) boot_addr = value;
    if ($value$plusargs("test=%s", text)) dkd_tb_pkg::test_name = text;
    if ($value$plusargs("seed=%d", value)) dkd_tb_pkg::seed = value;
    if ($value$plusargs("cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("retire_log=%s", text)) retire_prefix = text;
    if ($value$plusargs("irq_file=%s", text)) irq_path = text;
    if ($value$plusargs("max_errors=%d", value)) dkd_tb_pkg::max_errors = value;
    if ($test$plusargs("backpressure")) backpressure = 1;
    if ($test$plusargs("dma_traffic")) traffic_on = 1;
    if ($test$plusargs("dma_no_wrap")) traffic_wrap = 0;
    if ($test$plusargs("progress")) progress_on = 1;
    if ($test$plusargs("ecc_no_preload")) ecc_preload = 0;
    if ($value$plusargs("ecc_random=%d", value)) ecc_random_count = value;
    if ($value$plusargs("latency_ctx=%d", value)) begin
      latency_ctx = value;
      dkd_tb_pkg::entry_ctx = value;
    end
    if ($value$plusargs("latency_source=%d", value)) latency_source = value;
    if ($value$plusargs("latency_limit=%d", value)) latency_limit = value;
    if ($value$plusargs("latency_count=%d", value)) latency_count = value;
    if ($test$plusargs("latency_running")) latency_sleeping = 0;
    if ($test$plusargs("latency_join")) latency_state = ST_JOIN;
    if ($test$plusargs("latency_local")) latency_local = 1;
    if ($value$plusargs("sched_latency=%d", value)) sched_latency_count = value;
    for (int c = 1; c < NCTX; c++)
      if ($value$plusargs($sformatf("start%0d=%%h", c), value)) begin
        start_ctx[c] = 1;
        start_pc[c] = value;
      end

    rng = dkd_tb_pkg::seed * 32'h2545_F491 + 3;
    u_mem.configure(dkd_tb_pkg::seed, 100, 100, 1, 3, 0);
    if (backpressure) u_mem.configure(dkd_tb_pkg::seed, 50, 60, 1, 32, 12);
    if ($value$plusargs("b_hold_addr=%s", text) && $sscanf(text, "%h,%d", value, number) == 2)
      u_mem.hold_response(value, number);
    if ($value$plusargs("ar_stall=%s", text)) begin
      int id;
      if ($sscanf(text, "%d,%d,%d", id, number, value) == 3) begin
        u_mem.stall_reads(id, number);
        ar_stall_source = value;
      end else dkd_tb_pkg::fail($sformatf("+ar_stall=%s, expected id,cycles,source", text));
    end
    if ($value$plusargs("axi_error=%s", text)) begin
      if ($sscanf(text, "%h,%h", value, number) == 2) begin
        u_mem.add_error(value, number, RESP_SLVERR);
        iss.add_err_window(value, number, RESP_SLVERR);
      end else dkd_tb_pkg::fail($sformatf("+axi_error=%s, expected lo,hi", text));
    end
    if ($test$plusargs("two_fills")) two_fills_expected = 1;
    u_dma.configure(dkd_tb_pkg::seed + 1, 20, 80);
    iss.add_err_window(DEV_SLVERR_LO, DEV_SLVERR_HI, RESP_SLVERR);
    iss.add_err_window(DEV_DECERR_LO, DEV_DECERR_HI, RESP_DECERR);
    if (irq_path != "") u_irq.load(irq_path);
    if (retire_prefix != "") dkd_tb_pkg::open_logs(retire_prefix);

    if ($value$plusargs("min_read_ids=%d", value)) min_read_ids = value;
    if ($value$plusargs("fence_flag=%h", value)) fence_flag = value;

    // a test body that claims the name starts in this time step, any other name runs its image
    test_go = 1;
    tick();
    if (test_claims > 1) dkd_tb_pkg::fail($sformatf("%0d test bodies claim the name", test_claims));
    if (test_claims == 0) begin
      if (image_path == "") dkd_tb_pkg::fail("no +image given");
      run_program();
      report_pass();
    end
  end

  // watchdog
  initial begin
    repeat (8) tick();
    while (dkd_tb_pkg::cycle < max_cycles) tick();
    $display("ERROR %s seed %0d: watchdog after %0d cycles while %s%s", dkd_tb_pkg::test_name, dkd_tb_pkg::seed,
             max_cycles, phase, end_seen ? $sformatf(", test end code %08x seen", end_value) : "");
    for (int c = 0; c < NCTX; c++)
      $display("ctx %0d: model pc %08x, %0d packets retired, %0d device stores not yet on the bus", c, iss.pc[c],
               iss.retired[c], iss.dev_stores[c].size());
    $display("device bus: %0d reads, %0d writes; dma: %0d bursts", u_mem.reads_accepted, u_mem.writes_done,
             traffic_bursts);
    $display("dma %s; %s; apb busy %0d", u_dma.write_state, u_dma.read_state, u_apb.busy);
    foreach (u_mem.write_log[i])
      $display("device write %08x data %032x strb %04x resp %0d at %0d", u_mem.write_log[i].addr,
               u_mem.write_log[i].data, u_mem.write_log[i].strb, u_mem.write_log[i].resp, u_mem.write_log[i].cycle);
    $fatal(1, "watchdog");
  end

endmodule
