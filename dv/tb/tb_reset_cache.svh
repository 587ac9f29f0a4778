  // reset under cache traffic

  bit reset_polling = 0;
  longint reset_release = -1;
  longint first_fill_ar = -1;
  longint first_refill_ar = -1;
  longint first_dma_aw = -1;
  longint first_dma_ar = -1;
  longint first_apb_setup = -1;
  longint first_apb_done = -1;

  // edges counted from the first one that samples rst_n high, which ends the first cycle after the reset
  bit reset_low_before = 0;
  longint reset_high_edge = -1;

  always @(posedge clk) begin
    longint now;
    if (rst_n && reset_low_before && reset_release >= 0) reset_high_edge = dkd_tb_pkg::cycle;
    reset_low_before = !rst_n;
    now = dkd_tb_pkg::cycle - reset_high_edge;
    if (rst_n && reset_high_edge >= 0) begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (first_fill_ar < 0 && m_axi_arid >= 3'd4 && m_axi_arid <= 3'd5) first_fill_ar = now;
        if (first_refill_ar < 0 && m_axi_arid <= 3'd3) first_refill_ar = now;
      end
      if (first_dma_aw < 0 && s_axi_awvalid && s_axi_awready) first_dma_aw = now;
      if (first_dma_ar < 0 && s_axi_arvalid && s_axi_arready) first_dma_ar = now;
      if (first_apb_setup < 0 && s_apb_psel) first_apb_setup = now;
      if (first_apb_done < 0 && s_apb_psel && s_apb_penable && s_apb_pready) first_apb_done = now;
    end
  end

  function automatic bit cache_traffic_open();
    bit refill = 0;
    bit writeback = 0;
    for (int id = 0; id < 4; id++) if (reads_open[id] > 0) refill = 1;
    for (int id = 4; id < 8; id++) if (write_addrs[id].size() != 0) writeback = 1;
    return refill && writeback && write_addrs[0].size() != 0;
  endfunction

  // cacheable words of the image go back into the memory model once it is emptied
  task automatic reload_cacheable(string path);
    int fd;
    string line;
    bit [31:0] word_addr = 0;
    bit [31:0] value;
    bit [31:0] addr;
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
        addr = word_addr * 4;
        if (region_of(addr) == REGION_CACHE) for (int b = 0; b < 4; b++) u_mem.mem[addr+b] = value[8*b+:8];
        word_addr++;
      end
    end
    $fclose(fd);
  endtask

  // each round resets at a moment of its own
  task automatic test_reset_cache();
    bit [31:0] image_boot = boot_addr;
    int rounds = 1;
    void'($value$plusargs("resets=%d", rounds));
    for (int round = 0; round < rounds; round++) begin
      boot_addr = image_boot;
      reset_release = -1;
      u_mem.clear_memory();
      iss.cmem.delete();
      reset_cache_round(round);
    end
  endtask

  task automatic reset_cache_round(int round);
    bit [31:0] after_boot = 32'h8000_0000;
    bit [31:0] id;
    bit [63:0] wdata[$];
    bit [7:0] wstrb[$];
    bit [63:0] rdata[$];
    bit [1:0] rresp[$];
    bit [1:0] bresp;
    bit wok;
    bit rok;
    bit [31:0] word_addr;
    int waited = 0;
    int value;

    if ($value$plusargs("reset_boot=%h", value)) after_boot = value;
    reset_halted(8);
    load_image(image_path);
    dkd_tb_pkg::checking = 1;
    u_mem.configure(dkd_tb_pkg::seed + 9 + 7 * round, 60, 70, 4, 40, 16);
    start_traffic();
    start_context(0, boot_addr);
    start_secondaries();
    reset_polling = 1;
    fork
      while (reset_polling) apb_read(16'h0108, apb_poll_data);
    join_none
    repeat (300 + random_below(300)) tick();

    // reset while refills, write-backs and device writes are open on the master and dma and apb are busy
    while (!(cache_traffic_open() && u_dma.write_busy && u_dma.read_busy && s_apb_psel) && waited < 50000) begin
      tick();
      waited++;
    end
    if (waited >= 50000) dkd_tb_pkg::fail("the traffic never had every kind of transfer open at once");
    $display("reset %0d at cycle %0d with read ids %0d%0d%0d%0d %0d%0d %0d%0d open, write ids %0d %0d%0d%0d%0d open, dma write %0d, dma read %0d, apb %0d",
             round, dkd_tb_pkg::cycle, reads_open[0], reads_open[1], reads_open[2], reads_open[3], reads_open[4],
             reads_open[5], reads_open[6], reads_open[7], write_addrs[0].size(), write_addrs[4].size(),
             write_addrs[5].size(), write_addrs[6].size(), write_addrs[7].size(), u_dma.write_busy,
             u_dma.read_busy, s_apb_psel);
    traffic_on = 0;
    reset_polling = 0;
    dkd_tb_pkg::checking = 0;
    rst_n <= 1'b0;
    repeat (2 + random_below(6)) tick();
    while (u_dma.write_busy || u_dma.read_busy || u_apb.busy) tick();

    // the memory behind the master starts empty apart from the cacheable code, the model likewise
    u_mem.clear_memory();
    reload_cacheable(image_path);
    iss.forget_dtcm();
    iss.cmem.delete();
    boot_addr = after_boot;
    boot_run = 1'b1;
    iss.reset(1'b1, boot_addr);
    dkd_tb_pkg::drains.delete();
    end_seen = 0;
    first_fill_ar = -1;
    first_refill_ar = -1;
    first_dma_aw = -1;
    first_dma_ar = -1;
    first_apb_setup = -1;
    first_apb_done = -1;
    dkd_tb_pkg::checking = 1;

    // first cycle after reset: dma write and read, apb read, and context 0 fetching and loading
    rst_n <= 1'b1;
    reset_release = dkd_tb_pkg::cycle;
    wdata = '{64'h0F1E_2D3C_4B5A_6978, 64'h8796_A5B4_C3D2_E1F0};
    wstrb = '{8'hFF, 8'hFF};
    fork
      u_dma.write_burst(4'h6, write_lo + 32'h40, 8'd1, 3'd3, BURST_INCR, wdata, wstrb, bresp, wok, 1'b1);
      u_dma.read_burst(4'h9, 32'h100, 8'd3, 3'd3, BURST_INCR, rdata, rresp, rok, 1'b1);
      apb_read(16'h0000, id);
    join
    if (!wok || bresp != RESP_OKAY)
      dkd_tb_pkg::fail($sformatf("first dma write after reset: ok %0d resp %0d", wok, bresp));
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
      iss.dma_write(write_lo + 32'h40 + 8 * n, wdata[n][31:0], 4'hF);
      iss.dma_write(write_lo + 32'h40 + 8 * n + 4, wdata[n][63:32], 4'hF);
    end

    // presented in the first cycle after reset and taken in it
    if (first_dma_aw != 0 || first_dma_ar != 0 || first_apb_setup != 0)
      dkd_tb_pkg::fail($sformatf("first accesses after reset: dma aw taken at edge +%0d, ar at +%0d, apb setup at +%0d, expected +0",
                                 first_dma_aw, first_dma_ar, first_apb_setup));

    wait_end();
    $display("first accesses after reset, in edges from the first that samples rst_n high: dma aw taken at +%0d, ar at +%0d, apb setup at +%0d and done at +%0d, context 0 fill read at +%0d and refill read at +%0d",
             first_dma_aw, first_dma_ar, first_apb_setup, first_apb_done, first_fill_ar, first_refill_ar);
    if (first_fill_ar < 0 || first_refill_ar < 0)
      dkd_tb_pkg::fail("context 0 made no fill or no refill read after reset");
    halt_all();
    final_checks();
  endtask
