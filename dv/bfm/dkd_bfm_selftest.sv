`timescale 1ns / 1ps

module dkd_bfm_selftest;

  import dkd_bfm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int checks = 0;
  int failures = 0;

  task automatic tick();
    realtime start = $realtime;
    do @(posedge clk); while ($realtime == start);
  endtask

  task automatic settle();
    realtime start = $realtime;
    do @(negedge clk); while ($realtime == start);
  endtask

  function automatic void expect_true(string what, bit cond);
    checks++;
    if (!cond) begin
      failures++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // 128-bit master into the memory model, as on the core's master port
  logic [  2:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  2:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  2:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  2:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // the master below is either the dma model or the multi-read driver
  logic [  2:0] dma_arid;
  logic [ 31:0] dma_araddr;
  logic [  7:0] dma_arlen;
  logic [  2:0] dma_arsize;
  logic [  1:0] dma_arburst;
  logic         dma_arvalid;
  logic         dma_rready;
  logic         multi_on = 1'b0;
  logic [  2:0] multi_arid = 0;
  logic [ 31:0] multi_araddr = 0;
  logic         multi_arvalid = 1'b0;

  assign arid = multi_on ? multi_arid : dma_arid;
  assign araddr = multi_on ? multi_araddr : dma_araddr;
  assign arlen = multi_on ? 8'd0 : dma_arlen;
  assign arsize = multi_on ? 3'd2 : dma_arsize;
  assign arburst = multi_on ? BURST_INCR : dma_arburst;
  assign arvalid = multi_on ? multi_arvalid : dma_arvalid;
  assign rready = multi_on ? 1'b1 : dma_rready;

  logic [ 63:0] irq_src;
  logic         irq_write;
  logic [ 63:0] irq_write_data;
  logic         end_valid;
  logic [ 31:0] end_code;

  dkd_axi_dma #(
      .DATA_W(128),
      .ID_W  (3)
  ) u_master (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(dma_arid),
      .araddr(dma_araddr),
      .arlen(dma_arlen),
      .arsize(dma_arsize),
      .arburst(dma_arburst),
      .arvalid(dma_arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid && !multi_on),
      .rready(dma_rready)
  );

  dkd_axi_mem #(
      .DATA_W(128),
      .ID_W  (3)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .irq_level(irq_src),
      .irq_write(irq_write),
      .irq_write_data(irq_write_data),
      .end_valid(end_valid),
      .end_code(end_code)
  );

  axi_master_chk #(
      .ID_W(3),
      .DATA_W(128),
      .NAME("selftest master")
  ) u_master_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  axi_slave_chk #(
      .ID_W(3),
      .DATA_W(128),
      .NAME("selftest memory")
  ) u_slave_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  dkd_irq_src u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .dev_write(irq_write),
      .dev_data(irq_write_data),
      .irq_src(irq_src)
  );

  // apb host against a small register target with wait states
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic [31:0] target_reg;
  int          target_wait;

  dkd_apb_host #(
      .ADDR_W(16)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  apb_slave_chk #(
      .ADDR_W(16),
      .NAME("selftest apb")
  ) u_apb_chk (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      target_reg <= 32'h0;
      target_wait <= 0;
    end else if (psel && penable && !pready) begin
      if (target_wait < 2) target_wait <= target_wait + 1;
      else begin
        pready <= 1'b1;
        pslverr <= (paddr != 16'h0004);
        prdata <= target_reg;
        if (pwrite && paddr == 16'h0004)
          for (int b = 0; b < 4; b++) if (pstrb[b]) target_reg[8*b+:8] <= pwdata[8*b+:8];
      end
    end else begin
      pready <= 1'b0;
      target_wait <= 0;
    end
  end

  // reference bytes for read-back
  bit [7:0] shadow[bit [31:0]];

  task automatic write_and_shadow(bit [2:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                  bit at_once = 0);
    bit [127:0] data[$];
    bit [15:0] strb[$];
    bit [1:0] resp;
    bit ok;
    bit [31:0] beat;
    bit [15:0] lanes;
    for (int n = 0; n <= len; n++) begin
      beat = beat_addr(addr, len, size, burst, n);
      data.push_back({$urandom, $urandom, $urandom, $urandom});
      strb.push_back(beat_lanes(beat, size, 16) & 16'($urandom));
    end
    u_master.write_burst(id, addr, len, size, burst, data, strb, resp, ok, at_once);
    expect_true($sformatf("write %08x len %0d size %0d burst %0d completes okay", addr, len, size, burst),
                ok && resp == RESP_OKAY);
    for (int n = 0; n <= len; n++) begin
      beat = beat_addr(addr, len, size, burst, n);
      lanes = beat_lanes(beat, size, 16) & strb[n];
      for (int b = 0; b < 16; b++) if (lanes[b]) shadow[{beat[31:4], 4'(b)}] = data[n][8*b+:8];
    end
  endtask

  task automatic read_and_compare(bit [2:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    bit [127:0] data[$];
    bit [1:0] resp[$];
    bit ok;
    bit [31:0] beat;
    bit [15:0] lanes;
    bit [7:0] expected;
    int wrong = 0;
    u_master.read_burst(id, addr, len, size, burst, data, resp, ok);
    expect_true($sformatf("read %08x len %0d completes", addr, len), ok && data.size() == int'(len) + 1);
    foreach (data[n]) begin
      beat = beat_addr(addr, len, size, burst, n);
      lanes = beat_lanes(beat, size, 16);
      for (int b = 0; b < 16; b++) begin
        if (!lanes[b]) continue;
        expected = shadow.exists({beat[31:4], 4'(b)}) ? shadow[{beat[31:4], 4'(b)}] : 8'h00;
        if (data[n][8*b+:8] != expected) wrong++;
      end
    end
    expect_true($sformatf("read %08x len %0d size %0d burst %0d returns the written bytes", addr, len, size, burst),
                wrong == 0);
  endtask

  task automatic single_write(bit [31:0] addr, bit [31:0] value, output bit [1:0] resp);
    bit [127:0] data[$];
    bit [15:0] strb[$];
    bit ok;
    data.push_back(128'(value) << (8 * addr[3:0]));
    strb.push_back(16'hF << addr[3:0]);
    u_master.write_burst(3'd0, addr, 8'd0, 3'd2, BURST_INCR, data, strb, resp, ok);
  endtask

  task automatic single_read(bit [31:0] addr, output bit [31:0] value, output bit [1:0] resp);
    bit [127:0] data[$];
    bit [1:0] resps[$];
    bit ok;
    u_master.read_burst(3'd6, addr, 8'd0, 3'd2, BURST_INCR, data, resps, ok);
    value = 32'(data[0] >> (8 * addr[3:0]));
    resp = resps[0];
  endtask

  initial begin
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] apb_data;
    int fd;
    longint start;
    int order_swaps;
    int in_order;
    bit [2:0] seen_ids[$];
    bit [31:0] seen_values[$];
    int last_value[8];
    int train_differs;
    int train_high;
    longint steady_cycles[$];
    int stale;

    u_mem.configure(7, 60, 70, 1, 20, 0);
    u_master.configure(3, 30, 70);
    repeat (5) tick();
    rst_n <= 1'b1;
    tick();

    // bursts of every kind through backpressure and random latency
    for (int i = 0; i < 120; i++) begin
      bit [2:0] size;
      bit [1:0] burst;
      bit [7:0] len;
      bit [31:0] addr;
      size = 3'($urandom_range(0, 4));
      burst = 2'($urandom_range(0, 2));
      len = (burst == BURST_WRAP) ? 8'((2 << $urandom_range(0, 3)) - 1) :
            (burst == BURST_FIXED) ? 8'($urandom_range(0, 7)) : 8'($urandom_range(0, 40));
      addr = 32'h4000_0000 + ($urandom_range(0, 15) << 12) + ($urandom_range(0, 1023) & ~((1 << size) - 1));
      if (burst == BURST_INCR && (addr & 32'hFFF) + (len + 1) * (1 << size) > 4096) len = 0;
      write_and_shadow(3'($urandom_range(0, 7)), addr, len, size, burst);
      read_and_compare(3'($urandom_range(0, 7)), addr, len, size, burst);
      read_and_compare(3'($urandom_range(0, 7)), addr & ~32'hF, 8'd3, 3'd4, BURST_INCR);
    end

    // error windows
    single_write(DEV_SLVERR_LO + 32'h10, 32'h5, resp);
    expect_true("slverr window write", resp == RESP_SLVERR);
    single_read(DEV_DECERR_LO + 32'h24, value, resp);
    expect_true("decerr window read", resp == RESP_DECERR);
    single_read(32'h4000_1000, value, resp);
    expect_true("plain read okay", resp == RESP_OKAY);

    // testbench devices
    single_write(DEV_FIFO, 32'h11, resp);
    single_write(DEV_FIFO, 32'h22, resp);
    single_write(DEV_FIFO, 32'h33, resp);
    single_read(DEV_FIFO_COUNT, value, resp);
    expect_true("fifo count 3", value == 3);
    single_read(DEV_FIFO, value, resp);
    expect_true("fifo pops first entry", value == 32'h11);
    single_read(DEV_FIFO, value, resp);
    expect_true("fifo pops second entry", value == 32'h22);
    single_read(DEV_FIFO, value, resp);
    single_read(DEV_FIFO, value, resp);
    expect_true("empty fifo reads 0", value == 0);
    single_write(DEV_RECORD, 32'hA, resp);
    single_write(DEV_RECORD, 32'hB, resp);
    single_read(DEV_RECORD, value, resp);
    expect_true("record keeps writes in order", value == 2 && u_mem.record_log[0] == 32'hA && u_mem.record_log[1] == 32'hB);
    single_write(DEV_IRQ_HI, 32'h8000_0001, resp);
    repeat (3) settle();
    expect_true($sformatf("irq register drives the sources: %016x", irq_src), irq_src == 64'h8000_0001_0000_0000);
    single_read(DEV_IRQ_HI, value, resp);
    expect_true("irq register reads back", value == 32'h8000_0001);
    fork
      single_write(DEV_TEST_END, 32'h1, resp);
      begin
        do settle(); while (!end_valid);
        expect_true("test end code", end_code == 32'h1);
      end
    join

    // delayed write responses
    u_mem.configure(9, 100, 100, 1, 1, 30);
    start = cycle;
    single_write(32'h4000_2000, 32'h1, resp);
    expect_true($sformatf("write response held %0d cycles", cycle - start), cycle - start >= 30);

    // a write reaches memory with its response
    u_mem.configure(9, 100, 100, 1, 1, 0);
    u_mem.hold_response(32'h4000_2010, 40);
    fork
      single_write(32'h4000_2010, 32'h5A5A_0001, resp);
      begin
        repeat (20) tick();
        expect_true("held write not yet in memory", u_mem.mem_byte(32'h4000_2010) == 8'h00);
      end
    join
    tick();
    expect_true("held write in memory after its response", u_mem.mem_byte(32'h4000_2010) == 8'h01);
    expect_true("one response held", u_mem.b_holds == 1);
    u_mem.hold_response(32'h0, 0);

    // several reads in flight: out of order across ids, in order within one
    for (int i = 0; i < 48; i++) single_write(32'h4000_0000 + 32'h100 * i, i, resp);
    u_mem.configure(11, 100, 100, 1, 40, 0);
    multi_on = 1'b1;
    fork
      begin
        for (int i = 0; i < 48; i++) begin
          multi_arvalid <= 1'b1;
          multi_arid <= 3'(i % 6);
          multi_araddr <= 32'h4000_0000 + 32'h100 * i;
          do settle(); while (!arready);
          tick();
        end
        multi_arvalid <= 1'b0;
      end
      begin
        while (seen_values.size() < 48) begin
          settle();
          if (rvalid) begin
            seen_ids.push_back(rid);
            seen_values.push_back(rdata[31:0]);
          end
        end
      end
    join
    order_swaps = 0;
    in_order = 1;
    for (int i = 0; i < 8; i++) last_value[i] = -1;
    foreach (seen_values[i]) begin
      if (i > 0 && seen_values[i] < seen_values[i-1]) order_swaps++;
      if (int'(seen_values[i]) % 6 != int'(seen_ids[i]) || int'(seen_values[i]) <= last_value[seen_ids[i]]) in_order = 0;
      last_value[seen_ids[i]] = seen_values[i];
    end
    expect_true($sformatf("reads answered out of order across ids (%0d swaps)", order_swaps), order_swaps > 0);
    expect_true("reads answered in order within an id", in_order == 1);
    multi_on = 1'b0;

    // apb with wait states and pslverr
    u_apb.write(16'h0004, 32'hCAFE_F00D);
    u_apb.read(16'h0004, apb_data);
    expect_true("apb read back", apb_data == 32'hCAFE_F00D);
    u_apb.write(16'h0004, 32'h0000_0011, 4'h1);
    u_apb.read(16'h0004, apb_data);
    expect_true("apb byte strobe", apb_data == 32'hCAFE_F011);
    u_apb.read(16'h0008, apb_data, 1'b1);
    expect_true("apb reports no unexpected pslverr", u_apb.errors == 0);
    u_apb.read(16'h0008, apb_data, 1'b0);
    expect_true("apb flags an unexpected pslverr", u_apb.errors == 1);
    u_apb.errors = 0;

    // interrupt schedule from a file
    fd = $fopen("bfm_selftest_irq.txt", "w");
    $fwrite(fd, "%0d 3 1\n%0d 3 0\n%0d 40 1\n", 10, 12, 15);
    $fclose(fd);
    tick();
    rst_n <= 1'b0;
    repeat (3) tick();
    u_irq.load("bfm_selftest_irq.txt");
    tick();
    rst_n <= 1'b1;
    repeat (10) settle();
    expect_true("scheduled level before cycle 10", irq_src[3] == 1'b0);
    settle();
    expect_true($sformatf("scheduled level at cycle 10: %016x", irq_src), irq_src[3] == 1'b1);
    repeat (2) settle();
    expect_true("scheduled drop at cycle 12", irq_src[3] == 1'b0);
    repeat (3) settle();
    expect_true("scheduled source 40", irq_src[40] == 1'b1);

    // a pulse train and the same pulses listed in a schedule, on two sources
    fd = $fopen("bfm_selftest_train.txt", "w");
    for (int k = 0; k < 6; k++) $fwrite(fd, "%0d 12 1\n%0d 12 0\n", 20 + 9 * k, 22 + 9 * k);
    $fclose(fd);
    tick();
    rst_n <= 1'b0;
    repeat (3) tick();
    u_irq.load("bfm_selftest_train.txt");
    u_irq.add_train(13, 20, 9, 2, 6);
    tick();
    rst_n <= 1'b1;
    train_differs = 0;
    train_high = 0;
    repeat (120) begin
      settle();
      if (irq_src[12] != irq_src[13]) train_differs++;
      if (irq_src[13]) train_high++;
    end
    expect_true($sformatf("train follows its schedule: %0d cycles differ, %0d high", train_differs, train_high),
                train_differs == 0 && train_high == 12);

    // read and write error windows apart
    u_mem.configure(9, 100, 100, 1, 1, 0);
    u_mem.add_error(32'h4004_0000, 32'h4004_00FF, RESP_SLVERR, 2'b01);
    u_mem.add_error(32'h4004_0100, 32'h4004_01FF, RESP_SLVERR, 2'b10);
    single_write(32'h4004_0010, 32'h1234_5678, resp);
    expect_true("write into a read error window okay", resp == RESP_OKAY);
    single_read(32'h4004_0010, value, resp);
    expect_true("read of a read error window slverr", resp == RESP_SLVERR);
    single_write(32'h4004_0110, 32'h1234_5678, resp);
    expect_true("write into a write error window slverr", resp == RESP_SLVERR);
    single_read(32'h4004_0110, value, resp);
    expect_true("read of a write error window okay and unwritten", resp == RESP_OKAY && value == 32'h0);

    // a steady read id takes the same cycles whatever the others do
    u_mem.configure(15, 40, 50, 1, 30, 0);
    u_master.configure(5, 0, 100);
    u_mem.steady_reads(5, 17);
    steady_cycles.delete();
    for (int i = 0; i < 6; i++) begin
      bit [127:0] data[$];
      bit [1:0] resps[$];
      bit ok;
      repeat ($urandom_range(0, 5)) tick();
      start = cycle;
      u_master.read_burst(3'd5, 32'h4000_0040, 8'd3, 3'd4, BURST_INCR, data, resps, ok);
      steady_cycles.push_back(cycle - start);
    end
    expect_true($sformatf("steady read id answered in %0d to %0d cycles", steady_cycles.min(), steady_cycles.max()),
                steady_cycles.min() == steady_cycles.max() && steady_cycles[0] >= 17);
    u_mem.steady_reads(-1, 0);
    u_master.configure(3, 30, 70);

    // reset with reads and a write response outstanding, after which none of them is answered
    u_mem.configure(17, 100, 100, 30, 40, 60);
    multi_on = 1'b1;
    for (int i = 0; i < 6; i++) begin
      multi_arvalid <= 1'b1;
      multi_arid <= 3'(i);
      multi_araddr <= 32'h4000_0000 + 32'h100 * i;
      do settle(); while (!arready);
      tick();
    end
    multi_arvalid <= 1'b0;
    multi_on = 1'b0;
    fork
      single_write(32'h4000_3000, 32'h7, resp);
      begin
        repeat (12) tick();
        rst_n <= 1'b0;
      end
    join
    repeat (3) tick();
    rst_n <= 1'b1;
    stale = 0;
    repeat (100) begin
      settle();
      if (rvalid || bvalid) stale++;
    end
    expect_true($sformatf("no response of a transfer from before reset: %0d cycles with one", stale), stale == 0);
    expect_true("write cut by reset left memory alone", u_mem.mem_byte(32'h4000_3000) == 8'h00);

    // reset in the middle of bursts, then an access in the first cycle after it
    u_mem.configure(13, 50, 50, 4, 20, 0);
    fork
      begin
        bit [127:0] data[$];
        bit [15:0] strb[$];
        bit ok;
        for (int n = 0; n < 41; n++) begin
          data.push_back({4{$urandom}});
          strb.push_back(16'hFFFF);
        end
        u_master.write_burst(3'd1, 32'h4001_0000, 8'd40, 3'd4, BURST_INCR, data, strb, resp, ok);
        expect_true("burst cut by reset reports it", !ok);
      end
      begin
        repeat (12) tick();
        rst_n <= 1'b0;
      end
    join
    repeat (4) tick();
    u_mem.configure(13, 100, 100, 1, 1, 0);
    shadow.delete();
    u_mem.clear_memory();
    rst_n <= 1'b1;
    start = u_master.now;
    write_and_shadow(3'd2, 32'h4002_0000, 8'd0, 3'd4, BURST_INCR, 1'b1);
    expect_true($sformatf("write after reset taken at +%0d", u_master.aw_done_at - start),
                u_master.aw_done_at - start <= 2);
    read_and_compare(3'd2, 32'h4002_0000, 8'd0, 3'd4, BURST_INCR);

    expect_true("bus models report no errors", u_master.errors == 0 && u_apb.errors == 0 && u_irq.errors == 0);
    $display("bfm self-test: %0d checks, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "bfm self-test failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "bfm self-test watchdog");
  end

endmodule
