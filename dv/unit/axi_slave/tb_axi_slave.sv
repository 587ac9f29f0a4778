`include "dkd_defs.vh"

module tb_axi_slave;

  localparam int Watchdog = 2000000;
  localparam int ItcmBytes = 1 << `DKD_ITCM_AW;
  localparam int DtcmBytes = 1 << `DKD_DTCM_AW;
  localparam logic [31:0] ItcmBase = `DKD_ITCM_BASE;
  localparam logic [31:0] DtcmBase = `DKD_DTCM_BASE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = '0;
  logic [1:0] awburst = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [63:0] wdata = '0;
  logic [7:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [3:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = '0;
  logic [1:0] arburst = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;

  logic itcm_req;
  logic itcm_gnt = 1'b0;
  logic itcm_we;
  logic [12:0] itcm_addr;
  logic [63:0] itcm_wdata;
  logic [7:0] itcm_wstrb;
  logic itcm_rvalid = 1'b0;
  logic [63:0] itcm_rdata = '0;
  logic itcm_rerr = 1'b0;
  logic itcm_wdone = 1'b0;
  logic itcm_werr = 1'b0;
  logic dtcm_req;
  logic dtcm_gnt = 1'b0;
  logic dtcm_we;
  logic [14:0] dtcm_addr;
  logic [31:0] dtcm_wdata;
  logic [3:0] dtcm_wstrb;
  logic dtcm_rvalid = 1'b0;
  logic [31:0] dtcm_rdata = '0;
  logic dtcm_rerr = 1'b0;
  logic dtcm_wdone = 1'b0;
  logic dtcm_werr = 1'b0;

  logic dbg_req = 1'b0;
  logic dbg_itcm = 1'b0;
  logic dbg_we = 1'b0;
  logic [14:0] dbg_addr = '0;
  logic [31:0] dbg_wdata = '0;
  logic [3:0] dbg_wstrb = '0;
  logic dbg_gnt;
  logic dbg_done;
  logic [31:0] dbg_rdata;
  logic dbg_err;

  dkd_axi_slave dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (awid),
      .s_axi_awaddr   (awaddr),
      .s_axi_awlen    (awlen),
      .s_axi_awsize   (awsize),
      .s_axi_awburst  (awburst),
      .s_axi_awvalid  (awvalid),
      .s_axi_awready  (awready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .s_axi_wlast    (wlast),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_bid      (bid),
      .s_axi_bresp    (bresp),
      .s_axi_bvalid   (bvalid),
      .s_axi_bready   (bready),
      .s_axi_arid     (arid),
      .s_axi_araddr   (araddr),
      .s_axi_arlen    (arlen),
      .s_axi_arsize   (arsize),
      .s_axi_arburst  (arburst),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_rid      (rid),
      .s_axi_rdata    (rdata),
      .s_axi_rresp    (rresp),
      .s_axi_rlast    (rlast),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .itcm_dma_req   (itcm_req),
      .itcm_dma_gnt   (itcm_gnt),
      .itcm_dma_we    (itcm_we),
      .itcm_dma_addr  (itcm_addr),
      .itcm_dma_wdata (itcm_wdata),
      .itcm_dma_wstrb (itcm_wstrb),
      .itcm_dma_rvalid(itcm_rvalid),
      .itcm_dma_rdata (itcm_rdata),
      .itcm_dma_rerr  (itcm_rerr),
      .itcm_dma_wdone (itcm_wdone),
      .itcm_dma_werr  (itcm_werr),
      .dtcm_dma_req   (dtcm_req),
      .dtcm_dma_gnt   (dtcm_gnt),
      .dtcm_dma_we    (dtcm_we),
      .dtcm_dma_addr  (dtcm_addr),
      .dtcm_dma_wdata (dtcm_wdata),
      .dtcm_dma_wstrb (dtcm_wstrb),
      .dtcm_dma_rvalid(dtcm_rvalid),
      .dtcm_dma_rdata (dtcm_rdata),
      .dtcm_dma_rerr  (dtcm_rerr),
      .dtcm_dma_wdone (dtcm_wdone),
      .dtcm_dma_werr  (dtcm_werr),
      .dbg_req        (dbg_req),
      .dbg_itcm       (dbg_itcm),
      .dbg_we         (dbg_we),
      .dbg_addr       (dbg_addr),
      .dbg_wdata      (dbg_wdata),
      .dbg_wstrb      (dbg_wstrb),
      .dbg_gnt        (dbg_gnt),
      .dbg_done       (dbg_done),
      .dbg_rdata      (dbg_rdata),
      .dbg_err        (dbg_err)
  );

  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // tcm models: the array and codeword marks behind each port, and the reference that the
  // testbench keeps. a codeword marked bad reads as uncorrectable until a whole write
  logic [63:0] itcm_mem[ItcmBytes/8];
  logic [31:0] dtcm_mem[DtcmBytes/4];
  bit itcm_bad[ItcmBytes/8];
  bit dtcm_bad[DtcmBytes/4];
  logic [7:0] ref_itcm[ItcmBytes];
  logic [7:0] ref_dtcm[DtcmBytes];
  bit ref_itcm_bad[ItcmBytes/8];
  bit ref_dtcm_bad[DtcmBytes/4];

  int itcm_gnt_percent = 60;
  int dtcm_gnt_percent = 60;
  int itcm_extra_min = 0;
  int itcm_extra_max = 3;
  int dtcm_extra_max = 3;
  int n_tcm_writes = 0;
  int n_tcm_reads = 0;
  int n_reset_writes = 0;
  int n_itcm_access = 0;
  int n_tcm_rerr = 0;
  int n_tcm_werr = 0;
  int itcm_open_most = 0;
  int dtcm_open_most = 0;

  typedef struct {
    logic        we;
    int unsigned addr;
    logic [63:0] wdata;
    logic [7:0]  wstrb;
    int unsigned serial;
    int unsigned bank_cycle;
  } tcm_access_t;

  always @(negedge clk) begin
    #1;
    if (!rst_n && (itcm_req || dtcm_req)) n_reset_writes++;
  end

  // each model grants at random, takes the access to its array after a random wait, a
  // partial write two cycles later, and answers in the next cycle, in the order accepted
  tcm_access_t itcm_queue[$];
  bit itcm_debug_serial[int unsigned];
  int unsigned itcm_accepted = 0;
  int unsigned itcm_answer_serial = 0;
  logic itcm_rvalid_next = 1'b0;
  logic itcm_wdone_next = 1'b0;
  logic itcm_err_next = 1'b0;
  logic [63:0] itcm_rdata_next;
  int unsigned itcm_serial_next;

  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      itcm_queue.delete();
      itcm_gnt = 1'b0;
      itcm_rvalid = 1'b0;
      itcm_wdone = 1'b0;
      itcm_rvalid_next = 1'b0;
      itcm_wdone_next = 1'b0;
    end else begin
      itcm_rvalid = itcm_rvalid_next;
      itcm_wdone = itcm_wdone_next;
      itcm_rdata = itcm_rvalid_next ? itcm_rdata_next : {$urandom, $urandom};
      itcm_rerr = itcm_rvalid_next ? itcm_err_next : 1'($urandom);
      itcm_werr = itcm_wdone_next ? itcm_err_next : 1'($urandom);
      itcm_answer_serial = itcm_serial_next;
      if (itcm_rvalid) n_tcm_reads++;

      itcm_gnt = itcm_req && ($urandom_range(99) < itcm_gnt_percent);
      if (itcm_gnt) begin
        tcm_access_t a;
        a.we = itcm_we;
        a.addr = itcm_addr;
        a.wdata = itcm_wdata;
        a.wstrb = itcm_wstrb;
        a.serial = itcm_accepted++;
        a.bank_cycle = cycle + itcm_extra_min + $urandom_range(itcm_extra_max);
        if (itcm_we && itcm_wstrb != 8'hFF) a.bank_cycle += 2;
        itcm_queue.push_back(a);
        n_itcm_access++;
      end

      if (itcm_queue.size() + int'(itcm_rvalid_next | itcm_wdone_next) > itcm_open_most)
        itcm_open_most = itcm_queue.size() + int'(itcm_rvalid_next | itcm_wdone_next);
      itcm_rvalid_next = 1'b0;
      itcm_wdone_next  = 1'b0;
      if (itcm_queue.size() != 0 && itcm_queue[0].bank_cycle <= cycle) begin
        tcm_access_t a;
        a = itcm_queue.pop_front();
        itcm_err_next = itcm_bad[a.addr];
        if (a.we) begin
          if (a.wstrb == 8'hFF) begin
            itcm_bad[a.addr] = 1'b0;
            itcm_err_next = 1'b0;
          end else if (itcm_bad[a.addr]) begin
            a.wstrb = 8'h00;
          end
          for (int b = 0; b < 8; b++) if (a.wstrb[b]) itcm_mem[a.addr][b*8+:8] = a.wdata[b*8+:8];
          itcm_wdone_next = 1'b1;
          n_tcm_writes++;
        end else begin
          itcm_rdata_next  = itcm_err_next ? {$urandom, $urandom} : itcm_mem[a.addr];
          itcm_rvalid_next = 1'b1;
        end
        if (itcm_err_next) begin
          if (a.we) n_tcm_werr++;
          else n_tcm_rerr++;
        end
        itcm_serial_next = a.serial;
      end
    end
  end

  tcm_access_t dtcm_queue[$];
  bit dtcm_debug_serial[int unsigned];
  int unsigned dtcm_accepted = 0;
  int unsigned dtcm_answer_serial = 0;
  logic dtcm_rvalid_next = 1'b0;
  logic dtcm_wdone_next = 1'b0;
  logic dtcm_err_next = 1'b0;
  logic [31:0] dtcm_rdata_next;
  int unsigned dtcm_serial_next;

  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      dtcm_queue.delete();
      dtcm_gnt = 1'b0;
      dtcm_rvalid = 1'b0;
      dtcm_wdone = 1'b0;
      dtcm_rvalid_next = 1'b0;
      dtcm_wdone_next = 1'b0;
    end else begin
      dtcm_rvalid = dtcm_rvalid_next;
      dtcm_wdone = dtcm_wdone_next;
      dtcm_rdata = dtcm_rvalid_next ? dtcm_rdata_next : $urandom;
      dtcm_rerr = dtcm_rvalid_next ? dtcm_err_next : 1'($urandom);
      dtcm_werr = dtcm_wdone_next ? dtcm_err_next : 1'($urandom);
      dtcm_answer_serial = dtcm_serial_next;
      if (dtcm_rvalid) n_tcm_reads++;

      dtcm_gnt = dtcm_req && ($urandom_range(99) < dtcm_gnt_percent);
      if (dtcm_gnt) begin
        tcm_access_t a;
        a.we = dtcm_we;
        a.addr = dtcm_addr;
        a.wdata = {32'd0, dtcm_wdata};
        a.wstrb = {4'd0, dtcm_wstrb};
        a.serial = dtcm_accepted++;
        a.bank_cycle = cycle + 1 + $urandom_range(dtcm_extra_max);
        if (dtcm_we && dtcm_wstrb != 4'hF) a.bank_cycle++;
        dtcm_queue.push_back(a);
      end

      if (dtcm_queue.size() + int'(dtcm_rvalid_next | dtcm_wdone_next) > dtcm_open_most)
        dtcm_open_most = dtcm_queue.size() + int'(dtcm_rvalid_next | dtcm_wdone_next);
      dtcm_rvalid_next = 1'b0;
      dtcm_wdone_next  = 1'b0;
      if (dtcm_queue.size() != 0 && dtcm_queue[0].bank_cycle <= cycle) begin
        tcm_access_t a;
        a = dtcm_queue.pop_front();
        dtcm_err_next = dtcm_bad[a.addr];
        if (a.we) begin
          if (a.wstrb == 8'h0F) begin
            dtcm_bad[a.addr] = 1'b0;
            dtcm_err_next = 1'b0;
          end else if (dtcm_bad[a.addr]) begin
            a.wstrb = 8'h00;
          end
          for (int b = 0; b < 4; b++) if (a.wstrb[b]) dtcm_mem[a.addr][b*8+:8] = a.wdata[b*8+:8];
          dtcm_wdone_next = 1'b1;
          n_tcm_writes++;
        end else begin
          dtcm_rdata_next  = dtcm_err_next ? $urandom : dtcm_mem[a.addr];
          dtcm_rvalid_next = 1'b1;
        end
        if (dtcm_err_next) begin
          if (a.we) n_tcm_werr++;
          else n_tcm_rerr++;
        end
        dtcm_serial_next = a.serial;
      end
    end
  end

  // a write response leaves only once every write of its burst is in an array
  int n_b_checked = 0;

  always @(negedge clk) begin
    #3;
    if (rst_n && bvalid) begin
      foreach (dtcm_queue[i]) begin
        if (dtcm_queue[i].we && !dtcm_debug_serial.exists(dtcm_queue[i].serial)) begin
          $fatal(1, "write response with the d-tcm write to word %h still open", dtcm_queue[i].addr);
        end
      end
      foreach (itcm_queue[i]) begin
        if (itcm_queue[i].we && !itcm_debug_serial.exists(itcm_queue[i].serial)) begin
          $fatal(1, "write response with the i-tcm write to pair %h still open", itcm_queue[i].addr);
        end
      end
      n_b_checked++;
    end
  end

  // address of beat n and its byte lanes, from the burst rules of AXI4
  function automatic logic [31:0] beat_addr(logic [31:0] start, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst, int n);
    int unsigned bytes = 1 << size;
    int unsigned aligned = start & ~(bytes - 1);
    int unsigned total = bytes * (32'(len) + 1);
    int unsigned boundary = (start / total) * total;
    int unsigned addr;
    if (burst == `DKD_AXI_BURST_FIXED || n == 0) return start;
    addr = aligned + n * bytes;
    if (burst == `DKD_AXI_BURST_WRAP && addr >= boundary + total) addr = addr - total;
    return addr;
  endfunction

  function automatic logic [7:0] beat_lanes(logic [31:0] addr, logic [2:0] size);
    int unsigned bytes = 1 << size;
    int unsigned aligned = addr & ~(bytes - 1);
    int unsigned lower = addr - (addr / 8) * 8;
    int unsigned upper = aligned + bytes - 1 - (addr / 8) * 8;
    logic [7:0] lanes = '0;
    for (int l = 0; l < 8; l++) lanes[l] = (l >= lower) && (l <= upper);
    return lanes;
  endfunction

  function automatic bit in_itcm(logic [31:0] addr);
    return addr < ItcmBase + ItcmBytes;
  endfunction

  function automatic bit in_dtcm(logic [31:0] addr);
    return addr >= DtcmBase && addr < DtcmBase + DtcmBytes;
  endfunction

  function automatic logic [7:0] ref_byte(logic [31:0] addr);
    if (in_itcm(addr)) return ref_itcm[addr-ItcmBase];
    return ref_dtcm[addr-DtcmBase];
  endfunction

  function automatic logic [7:0] mem_byte(logic [31:0] addr);
    if (in_itcm(addr)) return itcm_mem[(addr-ItcmBase)/8][(addr%8)*8+:8];
    return dtcm_mem[(addr-DtcmBase)/4][(addr%4)*8+:8];
  endfunction

  // the codeword holding a byte: an i-tcm lane pair or a d-tcm word
  function automatic bit ref_bad(logic [31:0] addr);
    if (in_itcm(addr)) return ref_itcm_bad[(addr-ItcmBase)/8];
    return ref_dtcm_bad[(addr-DtcmBase)/4];
  endfunction

  // reference write of one beat at its 8-byte base, one codeword in the i-tcm and two in
  // the d-tcm. a partial write into a bad codeword is refused and leaves it as it is
  function automatic bit ref_write(logic [31:0] base, logic [7:0] strobes, logic [63:0] data);
    bit refused = 1'b0;
    if (in_itcm(base)) begin
      int pair = (base - ItcmBase) / 8;
      if (strobes == 8'h00) return 1'b0;
      if (strobes == 8'hFF) ref_itcm_bad[pair] = 1'b0;
      else if (ref_itcm_bad[pair]) return 1'b1;
      for (int l = 0; l < 8; l++) if (strobes[l]) ref_itcm[base-ItcmBase+l] = data[l*8+:8];
    end else begin
      for (int h = 0; h < 2; h++) begin
        int word = (base - DtcmBase) / 4 + h;
        logic [3:0] word_strobes = strobes[h*4+:4];
        if (word_strobes == 4'h0) continue;
        if (word_strobes == 4'hF) ref_dtcm_bad[word] = 1'b0;
        else if (ref_dtcm_bad[word]) begin
          refused = 1'b1;
          continue;
        end
        for (int b = 0; b < 4; b++) if (word_strobes[b]) ref_dtcm[word*4+b] = data[(h*4+b)*8+:8];
      end
    end
    return refused;
  endfunction

  // burst descriptor
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } burst_t;

  // region 0 i-tcm, 1 d-tcm, 2 unmapped; window limits the address range used
  function automatic burst_t random_burst(int region, logic [31:0] window_lo,
                                          logic [31:0] window_hi);
    burst_t b;
    int unsigned bytes;
    int unsigned page_left;
    int kind = $urandom_range(9);
    b.id = 4'($urandom);
    b.size = 3'($urandom_range(3));
    bytes = 1 << b.size;
    b.burst = (kind < 6) ? `DKD_AXI_BURST_INCR : (kind < 8) ? `DKD_AXI_BURST_WRAP : `DKD_AXI_BURST_FIXED;
    if (region == 2) begin
      case ($urandom_range(
          3
      ))
        0: b.addr = 32'h0001_0000 + ($urandom_range(32'hFFFF) & ~32'hFFF);
        1: b.addr = 32'h0004_0000 + ($urandom_range(32'h3FFFF) & ~32'hFFF);
        2: b.addr = 32'h4000_0000 + ($urandom_range(32'hFFFFF) & ~32'hFFF);
        default: b.addr = 32'h8000_0000 | ($urandom & ~32'hFFF);
      endcase
      b.addr = b.addr + $urandom_range(32'hF00);
    end else begin
      b.addr = window_lo + $urandom_range(window_hi - window_lo - 1);
    end
    if (b.burst == `DKD_AXI_BURST_WRAP) begin
      b.len  = 8'((2 << $urandom_range(3)) - 1);
      b.addr = b.addr & ~(bytes - 1);
    end else begin
      b.len = ($urandom_range(9) == 0) ? 8'($urandom_range(255)) : 8'($urandom_range(15));
      if ($urandom_range(3) != 0) b.addr = b.addr & ~(bytes - 1);
    end
    // keep increasing bursts inside their 4 KB page
    if (b.burst == `DKD_AXI_BURST_INCR) begin
      page_left = (4096 - ((b.addr & ~(bytes - 1)) & 32'hFFF)) / bytes;
      if (32'(b.len) >= page_left) b.len = 8'(page_left - 1);
    end
    if (region != 2 && b.burst != `DKD_AXI_BURST_WRAP) begin
      // stay inside the window
      while (beat_addr(
          b.addr, b.len, b.size, b.burst, 32'(b.len)
      ) + bytes > window_hi && b.len > 0)
      b.len--;
      if (b.addr + bytes > window_hi) b.addr = window_hi - bytes;
    end
    return b;
  endfunction

  int n_writes = 0;
  int n_reads = 0;
  int n_read_slverr = 0;
  int n_write_slverr = 0;
  int n_itcm_partial = 0;
  int n_debug_err = 0;
  int itcm_access_expected = 0;
  int n_decerr = 0;
  int n_beats_checked = 0;
  int n_narrow = 0;
  int n_wrap = 0;
  int n_fixed = 0;
  int n_partial_strobe = 0;
  int bready_percent = 70;
  int rready_percent = 70;
  int wvalid_percent = 70;

  // write burst: address and data channels run independently
  task automatic write_burst(burst_t b);
    logic [7:0] strobes[256];
    logic [63:0] beats[256];
    logic [1:0] resp;
    logic [3:0] resp_id;
    bit mapped = in_itcm(b.addr) || in_dtcm(b.addr);
    for (int n = 0; n <= b.len; n++) begin
      logic [31:0] addr = beat_addr(b.addr, b.len, b.size, b.burst, n);
      logic [ 7:0] lanes = beat_lanes(addr, b.size);
      beats[n] = {$urandom, $urandom};
      case ($urandom_range(
          5
      ))
        0: strobes[n] = 8'h00;
        1, 2: strobes[n] = lanes & 8'($urandom);
        default: strobes[n] = lanes;
      endcase
      if (strobes[n] != lanes) n_partial_strobe++;
    end
    fork
      begin
        repeat ($urandom_range(3)) @(negedge clk);
        @(negedge clk);
        awid = b.id;
        awaddr = b.addr;
        awlen = b.len;
        awsize = b.size;
        awburst = b.burst;
        awvalid = 1'b1;
        forever begin
          #2;
          if (awready) begin
            @(negedge clk);
            awvalid = 1'b0;
            break;
          end
          @(negedge clk);
        end
      end
      begin
        for (int n = 0; n <= b.len; n++) begin
          @(negedge clk);
          while ($urandom_range(
              99
          ) >= wvalid_percent) begin
            wvalid = 1'b0;
            @(negedge clk);
          end
          wdata  = beats[n];
          wstrb  = strobes[n];
          wlast  = (n == 32'(b.len));
          wvalid = 1'b1;
          forever begin
            #2;
            if (wready) break;
            @(negedge clk);
          end
        end
        @(negedge clk);
        wvalid = 1'b0;
        wlast  = 1'b0;
      end
    join
    forever begin
      @(negedge clk);
      bready = ($urandom_range(99) < bready_percent);
      #2;
      if (bvalid && bready) begin
        resp = bresp;
        resp_id = bid;
        break;
      end
    end
    @(negedge clk);
    bready = 1'b0;
    if (resp_id !== b.id) $fatal(1, "write response id %h, expected %h", resp_id, b.id);
    if (mapped) begin
      bit refused = 1'b0;
      for (int n = 0; n <= b.len; n++) begin
        logic [31:0] base = beat_addr(b.addr, b.len, b.size, b.burst, n) & ~32'h7;
        if (ref_write(base, strobes[n], beats[n])) refused = 1'b1;
        if (in_itcm(base) && strobes[n] != 8'h00) begin
          itcm_access_expected++;
          if (strobes[n] != 8'hFF) n_itcm_partial++;
        end
      end
      if (resp !== (refused ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_OKAY)) begin
        $fatal(1, "write to %h answered %0d, expected %0d", b.addr, resp,
               refused ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_OKAY);
      end
      if (refused) n_write_slverr++;
      for (int n = 0; n <= b.len; n++) begin
        logic [31:0] base = beat_addr(b.addr, b.len, b.size, b.burst, n) & ~32'h7;
        for (int l = 0; l < 8; l++) begin
          if (strobes[n][l] && mem_byte(base + l) !== ref_byte(base + l)) begin
            $fatal(1, "byte %h not written when its write response came", base + l);
          end
        end
      end
    end else begin
      if (resp !== `DKD_AXI_RESP_DECERR) $fatal(1, "write to %h answered %0d", b.addr, resp);
      n_decerr++;
    end
    if (b.size < 3) n_narrow++;
    if (b.burst == `DKD_AXI_BURST_WRAP) n_wrap++;
    if (b.burst == `DKD_AXI_BURST_FIXED) n_fixed++;
    n_writes++;
  endtask

  // read burst: every beat checked on its active lanes against the reference
  task automatic read_burst(burst_t b);
    bit mapped = in_itcm(b.addr) || in_dtcm(b.addr);
    int n = 0;
    @(negedge clk);
    arid = b.id;
    araddr = b.addr;
    arlen = b.len;
    arsize = b.size;
    arburst = b.burst;
    arvalid = 1'b1;
    forever begin
      #2;
      if (arready) begin
        @(negedge clk);
        arvalid = 1'b0;
        break;
      end
      @(negedge clk);
    end
    while (n <= b.len) begin
      rready = ($urandom_range(99) < rready_percent);
      #2;
      if (rvalid && rready) begin
        check_read_beat(b, n);
        n++;
      end
      @(negedge clk);
    end
    rready = 1'b0;
    n_reads++;
  endtask

  task automatic check_read_beat(burst_t b, int n);
    bit mapped = in_itcm(b.addr) || in_dtcm(b.addr);
    logic [31:0] addr = beat_addr(b.addr, b.len, b.size, b.burst, n);
    logic [7:0] lanes = beat_lanes(addr, b.size);
    logic [31:0] base = addr & ~32'h7;
    bit bad = 1'b0;
    logic [1:0] expected = `DKD_AXI_RESP_DECERR;
    if (rid !== b.id) $fatal(1, "read id %h, expected %h", rid, b.id);
    if (rlast !== (n == 32'(b.len))) $fatal(1, "rlast %b on beat %0d of %0d", rlast, n, b.len);
    if (in_itcm(addr)) begin
      bad = ref_bad(base);
      itcm_access_expected++;
    end else if (mapped) begin
      bad = (b.size == 3'd3) ? (ref_bad(base) || ref_bad(base + 4)) : ref_bad(addr);
    end
    if (mapped) expected = bad ? `DKD_AXI_RESP_SLVERR : `DKD_AXI_RESP_OKAY;
    if (rresp !== expected) begin
      $fatal(1, "read beat %0d of burst at %h (size %0d) answered %0d, expected %0d", n, b.addr,
             b.size, rresp, expected);
    end
    if (bad) n_read_slverr++;
    if (mapped && !bad) begin
      for (int l = 0; l < 8; l++) begin
        if (lanes[l] && rdata[l*8+:8] !== ref_byte(base + l)) begin
          $fatal(1,
                 "read beat %0d of burst at %h (size %0d burst %0d len %0d): byte %h is %h, expected %h",
                 n, b.addr, b.size, b.burst, b.len, base + l, rdata[l*8+:8], ref_byte(base + l));
        end
      end
    end
    n_beats_checked++;
  endtask

  // reads sent back to back across the regions, their beats checked in order
  int n_region_switches = 0;

  task automatic read_stream(int count, logic [31:0] itcm_hi, logic [31:0] dtcm_lo,
                             logic [31:0] dtcm_hi);
    burst_t sent[$];
    fork
      begin
        int last_region = -1;
        for (int i = 0; i < count; i++) begin
          automatic int region = $urandom_range(2);
          automatic burst_t b;
          if (region == 0) b = random_burst(0, ItcmBase, itcm_hi);
          else if (region == 1) b = random_burst(1, dtcm_lo, dtcm_hi);
          else b = random_burst(2, 0, 0);
          if (b.len > 3 && b.burst == `DKD_AXI_BURST_WRAP) b.len = 8'd3;
          else if (b.len > 3) b.len = 8'($urandom_range(3));
          if (region != last_region) n_region_switches++;
          last_region = region;
          @(negedge clk);
          arid = b.id;
          araddr = b.addr;
          arlen = b.len;
          arsize = b.size;
          arburst = b.burst;
          arvalid = 1'b1;
          sent.push_back(b);
          forever begin
            #2;
            if (arready) begin
              @(negedge clk);
              arvalid = 1'b0;
              break;
            end
            @(negedge clk);
          end
        end
      end
      begin
        for (int i = 0; i < count; i++) begin
          int n = 0;
          burst_t b;
          while (sent.size() == 0) @(negedge clk);
          b = sent.pop_front();
          while (n <= b.len) begin
            rready = ($urandom_range(99) < rready_percent);
            #2;
            if (rvalid && rready) begin
              check_read_beat(b, n);
              n++;
            end
            @(negedge clk);
          end
          n_reads++;
        end
        rready = 1'b0;
      end
    join
  endtask

  // beat spacing of a long increasing read with free banks and rready held high. each tcm
  // answers as its own does with its banks free, the i-tcm three cycles after the grant and
  // the d-tcm two, and its port takes one access a cycle. a beat is one lane pair access to
  // the i-tcm and one word access to the d-tcm for each 32-bit half it reads
  localparam int ItcmFreeLatency = 3;
  localparam int DtcmFreeLatency = 2;
  localparam int RateBeats = 256;

  bit rate_record = 1'b0;
  int unsigned rate_beat_cycle[$];
  int n_rate_checks = 0;

  always @(posedge clk) begin
    if (rate_record && rst_n && rvalid && rready) rate_beat_cycle.push_back(cycle);
  end

  task automatic rate_check(logic [31:0] addr, int size);
    automatic burst_t b;
    bit itcm = in_itcm(addr);
    int spacing = (!itcm && size == 3) ? 2 : 1;
    b.id = 4'h9;
    b.addr = addr;
    b.size = 3'(size);
    b.len = 8'(RateBeats - 1);
    b.burst = `DKD_AXI_BURST_INCR;

    itcm_gnt_percent = 100;
    itcm_extra_min = ItcmFreeLatency - 1;
    itcm_extra_max = 0;
    dtcm_gnt_percent = 100;
    dtcm_extra_max = DtcmFreeLatency - 2;
    rready_percent = 100;

    rate_beat_cycle.delete();
    rate_record = 1'b1;
    read_burst(b);
    rate_record = 1'b0;
    if (rate_beat_cycle.size() != RateBeats) begin
      $fatal(1, "rate burst at %h gave %0d beats", addr, rate_beat_cycle.size());
    end
    for (int n = 1; n < RateBeats; n++) begin
      if (rate_beat_cycle[n] - rate_beat_cycle[n-1] > spacing) begin
        $fatal(1,
               "%s read of size %0d at %h: beat %0d came %0d cycles after beat %0d, %0d beats took %0d cycles after the first",
               itcm ? "i-tcm" : "d-tcm", size, addr, n, rate_beat_cycle[n] - rate_beat_cycle[n-1],
               n - 1, RateBeats, rate_beat_cycle[RateBeats-1] - rate_beat_cycle[0]);
      end
    end
    $display("%s read of size %0d: %0d beats in %0d cycles after the first", itcm ? "i-tcm" : "d-tcm",
             size, RateBeats, rate_beat_cycle[RateBeats-1] - rate_beat_cycle[0]);
    n_rate_checks++;

    itcm_gnt_percent = 60;
    itcm_extra_min = 0;
    itcm_extra_max = 3;
    dtcm_gnt_percent = 60;
    dtcm_extra_max = 3;
    rready_percent = 70;
  endtask

  // one debug word at a time, checked against the answer the model gave it
  localparam int DebugWaitLimit = 64;
  int n_debug_itcm = 0;
  int n_debug_dtcm = 0;
  int debug_wait_most = 0;

  task automatic debug_access(logic [31:0] addr, bit write);
    bit itcm = in_itcm(addr);
    logic [31:0] value = $urandom;
    logic [3:0] strobes = (write && $urandom_range(2) == 0) ? 4'($urandom) : 4'hF;
    logic [7:0] pair_strobes = addr[2] ? {strobes, 4'h0} : {4'h0, strobes};
    // an i-tcm debug write is a partial write of its pair, so a bad pair refuses it
    bit bad = ref_bad(addr);
    bit full = !itcm && strobes == 4'hF;
    bit err_expected = bad && !(write && full);
    int unsigned serial = 0;
    int waited = 0;
    @(negedge clk);
    dbg_req = 1'b1;
    dbg_itcm = itcm;
    dbg_we = write;
    dbg_addr = 15'(addr[16:2]);
    dbg_wdata = value;
    dbg_wstrb = strobes;
    forever begin
      #2;
      if (dbg_gnt) break;
      @(negedge clk);
      if (++waited > DebugWaitLimit) $fatal(1, "debug access to %h waited %0d cycles", addr, waited);
    end
    if (waited > debug_wait_most) debug_wait_most = waited;
    if (itcm) begin
      if (itcm_addr !== 13'((addr - ItcmBase) / 8) || itcm_we !== write) begin
        $fatal(1, "i-tcm debug access to %h sent to pair %h", addr, itcm_addr);
      end
      if (write && (itcm_wstrb !== pair_strobes || itcm_wdata[addr[2]*32+:32] !== value)) begin
        $fatal(1, "i-tcm debug write of %h sent with strobes %b", addr, itcm_wstrb);
      end
      serial = itcm_accepted - 1;
      itcm_debug_serial[serial] = 1'b1;
      itcm_access_expected++;
    end else begin
      serial = dtcm_accepted - 1;
      dtcm_debug_serial[serial] = 1'b1;
    end
    @(negedge clk);
    dbg_req = 1'b0;
    dbg_we = 1'b0;
    dbg_wdata = $urandom;
    waited = 1;
    forever begin
      #2;
      if (dbg_done) break;
      @(negedge clk);
      if (++waited > DebugWaitLimit) $fatal(1, "debug access to %h not done", addr);
    end
    if (itcm) begin
      if (itcm_answer_serial != serial || !(write ? itcm_wdone : itcm_rvalid)) begin
        $fatal(1, "debug access %0d to %h done on the i-tcm answer to access %0d", serial, addr,
               itcm_answer_serial);
      end
    end else begin
      if (dtcm_answer_serial != serial || !(write ? dtcm_wdone : dtcm_rvalid)) begin
        $fatal(1, "debug access %0d to %h done on the d-tcm answer to access %0d", serial, addr,
               dtcm_answer_serial);
      end
    end
    if (dbg_err !== err_expected) begin
      $fatal(1, "debug %s of %h ended with error %b, expected %b", write ? "write" : "read", addr,
             dbg_err, err_expected);
    end
    if (err_expected) n_debug_err++;
    if (write && !err_expected) begin
      if (full) ref_dtcm_bad[(addr-DtcmBase)/4] = 1'b0;
      for (int b = 0; b < 4; b++) begin
        if (!strobes[b]) continue;
        if (itcm) ref_itcm[addr-ItcmBase+b] = value[b*8+:8];
        else ref_dtcm[addr-DtcmBase+b] = value[b*8+:8];
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (write && mem_byte(addr + b) !== ref_byte(addr + b)) begin
        $fatal(1, "debug write of %h done before the word was written, or written after an error",
               addr);
      end
      if (!write && !err_expected && dbg_rdata[b*8+:8] !== ref_byte(addr + b)) begin
        $fatal(1, "debug read of %h returned %h", addr, dbg_rdata);
      end
    end
    if (itcm) n_debug_itcm++;
    else n_debug_dtcm++;
  endtask

  // the top kilobyte of each tcm belongs to debug while this runs
  bit debug_run = 1'b0;

  task automatic debug_traffic();
    while (debug_run) begin
      logic [31:0] base = ($urandom_range(1) == 0) ? ItcmBase + ItcmBytes - 1024 : DtcmBase + DtcmBytes - 1024;
      debug_access(base + 4 * $urandom_range(255), $urandom_range(1));
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  function automatic burst_t pick_burst(int percent_unmapped, int tcm);
    int region = ($urandom_range(99) < percent_unmapped) ? 2 : tcm;
    if (region == 0) return random_burst(0, ItcmBase, ItcmBase + ItcmBytes);
    if (region == 1) return random_burst(1, DtcmBase, DtcmBase + DtcmBytes);
    return random_burst(2, 0, 0);
  endfunction

  task automatic compare_memories();
    for (int p = 0; p < ItcmBytes / 8; p++) begin
      if (itcm_bad[p] != ref_itcm_bad[p]) $fatal(1, "i-tcm pair %h marked %b", p * 8, itcm_bad[p]);
      for (int b = 0; b < 8; b++) begin
        if (itcm_mem[p][b*8+:8] !== ref_itcm[p*8+b]) $fatal(1, "i-tcm byte %h differs", p * 8 + b);
      end
    end
    for (int w = 0; w < DtcmBytes / 4; w++) begin
      if (dtcm_bad[w] != ref_dtcm_bad[w])
        $fatal(1, "d-tcm word %h marked %b", DtcmBase + w * 4, dtcm_bad[w]);
      for (int b = 0; b < 4; b++) begin
        if (dtcm_mem[w][b*8+:8] !== ref_dtcm[w*4+b])
          $fatal(1, "d-tcm byte %h differs", DtcmBase + w * 4 + b);
      end
    end
    if (n_itcm_access != itcm_access_expected) begin
      $fatal(1, "%0d i-tcm accesses, expected one a beat and one a debug word, %0d", n_itcm_access,
             itcm_access_expected);
    end
  endtask

  // after a reset in mid-burst the reference takes what reached the arrays
  task automatic resync_reference();
    for (int p = 0; p < ItcmBytes / 8; p++) begin
      ref_itcm_bad[p] = itcm_bad[p];
      for (int b = 0; b < 8; b++) ref_itcm[p*8+b] = itcm_mem[p][b*8+:8];
    end
    for (int w = 0; w < DtcmBytes / 4; w++) begin
      ref_dtcm_bad[w] = dtcm_bad[w];
      for (int b = 0; b < 4; b++) ref_dtcm[w*4+b] = dtcm_mem[w][b*8+:8];
    end
    itcm_access_expected = n_itcm_access;
  endtask

  // every eighth codeword starts out uncorrectable
  task automatic plant_errors(int one_in);
    for (int p = 0; p < ItcmBytes / 8; p++) begin
      itcm_bad[p] = ($urandom_range(one_in - 1) == 0);
      ref_itcm_bad[p] = itcm_bad[p];
    end
    for (int w = 0; w < DtcmBytes / 4; w++) begin
      dtcm_bad[w] = ($urandom_range(one_in - 1) == 0);
      ref_dtcm_bad[w] = dtcm_bad[w];
    end
  endtask

  task automatic idle_bus();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    wlast   = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
  endtask

  initial begin
    void'($urandom(32'h5eed_0001));
    for (int p = 0; p < ItcmBytes / 8; p++) begin
      itcm_mem[p] = {$urandom, $urandom};
      for (int b = 0; b < 8; b++) ref_itcm[p*8+b] = itcm_mem[p][b*8+:8];
    end
    for (int w = 0; w < DtcmBytes / 4; w++) begin
      dtcm_mem[w] = $urandom;
      for (int b = 0; b < 4; b++) ref_dtcm[w*4+b] = dtcm_mem[w][b*8+:8];
    end
    plant_errors(8);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // write then read back, one burst at a time
    for (int i = 0; i < 400; i++) begin
      automatic burst_t b = pick_burst(15, $urandom_range(1));
      write_burst(b);
      b.id = 4'($urandom);
      read_burst(b);
    end
    compare_memories();

    // reads and writes at once, to different halves of the d-tcm and to the i-tcm
    for (int round = 0; round < 4; round++) begin
      itcm_gnt_percent = 20 + 25 * round;
      dtcm_gnt_percent = 95 - 25 * round;
      fork
        for (int i = 0; i < 100; i++) begin
          automatic burst_t b;
          if ($urandom_range(2) == 0) b = random_burst(0, ItcmBase, ItcmBase + ItcmBytes);
          else if ($urandom_range(9) == 0) b = random_burst(2, 0, 0);
          else b = random_burst(1, DtcmBase, DtcmBase + DtcmBytes / 2);
          write_burst(b);
        end
        for (int i = 0; i < 100; i++) begin
          automatic burst_t b;
          if ($urandom_range(9) == 0) b = random_burst(2, 0, 0);
          else b = random_burst(1, DtcmBase + DtcmBytes / 2, DtcmBase + DtcmBytes);
          read_burst(b);
        end
      join
    end
    itcm_gnt_percent = 60;
    dtcm_gnt_percent = 60;
    compare_memories();

    // reads of every region back to back, with short and long waits in both tcms, the
    // longest as a walk would make them
    for (int round = 0; round < 5; round++) begin
      dtcm_extra_max = (round == 4) ? 40 : 3 * round;
      itcm_extra_max = (round == 4) ? 40 : 3 - round % 4;
      dtcm_gnt_percent = (round == 4) ? 100 : 100 - 20 * round;
      itcm_gnt_percent = (round == 4) ? 100 : 60;
      read_stream(150, ItcmBase + ItcmBytes, DtcmBase, DtcmBase + DtcmBytes);
    end
    itcm_extra_max = 3;
    itcm_gnt_percent = 60;

    // bursts and debug words at once, debug on the top kilobyte of each tcm
    for (int round = 0; round < 3; round++) begin
      dtcm_extra_max = 2 * round;
      debug_run = 1'b1;
      fork
        debug_traffic();
        begin
          fork
            for (int i = 0; i < 80; i++) begin
              automatic burst_t b;
              if ($urandom_range(9) == 0) b = random_burst(2, 0, 0);
              else b = random_burst(1, DtcmBase, DtcmBase + DtcmBytes / 2);
              write_burst(b);
            end
            read_stream(120, ItcmBase + ItcmBytes - 1024, DtcmBase + DtcmBytes / 2,
                        DtcmBase + DtcmBytes - 1024);
          join
          debug_run = 1'b0;
        end
      join
    end
    dtcm_extra_max = 3;
    dtcm_gnt_percent = 60;
    compare_memories();

    // one d-tcm word per cycle with free banks and an open read channel
    dtcm_extra_max = 0;
    dtcm_gnt_percent = 100;
    rready_percent = 100;
    for (int size = 2; size <= 3; size++) begin
      automatic burst_t b;
      automatic int unsigned start;
      b.id = 4'h5;
      b.addr = DtcmBase + 32'h2000;
      b.size = 3'(size);
      b.len = (size == 3) ? 8'd31 : 8'd63;
      b.burst = `DKD_AXI_BURST_INCR;
      start = cycle;
      read_burst(b);
      if (cycle - start > 64 + 8) begin
        $fatal(1, "64 d-tcm words of size %0d took %0d cycles", size, cycle - start);
      end
    end
    dtcm_extra_max = 3;
    dtcm_gnt_percent = 60;
    rready_percent = 70;

    // long reads at the rate of each tcm port
    for (int size = 2; size <= 3; size++) begin
      rate_check(ItcmBase + 32'h2000, size);
      rate_check(DtcmBase + 32'h2000, size);
    end

    // reset in the middle of traffic, then an access in the first cycle after it
    for (int round = 0; round < 20; round++) begin
      fork
        begin
          automatic burst_t b = random_burst(1, DtcmBase, DtcmBase + DtcmBytes / 2);
          b.len   = 8'd63;
          b.burst = `DKD_AXI_BURST_INCR;
          b.size  = 3'd3;
          b.addr  = b.addr & ~32'hFFF;
          write_burst(b);
        end
        begin
          automatic burst_t b = random_burst(1, DtcmBase + DtcmBytes / 2, DtcmBase + DtcmBytes);
          b.len   = 8'd63;
          b.burst = `DKD_AXI_BURST_INCR;
          b.size  = 3'd3;
          b.addr  = b.addr & ~32'hFFF;
          read_burst(b);
        end
        begin
          repeat (10 + $urandom_range(60)) @(negedge clk);
        end
      join_any
      disable fork;
      @(negedge clk);
      idle_bus();
      rst_n = 1'b0;
      repeat (1 + $urandom_range(
          3
      )) begin
        #2;
        if (awready || wready || arready || bvalid || rvalid) $fatal(1, "port active in reset");
        @(negedge clk);
      end
      resync_reference();
      rst_n = 1'b1;
      #2;
      if (!awready || !arready) $fatal(1, "not ready in the first cycle after reset");
      if (bvalid || rvalid) $fatal(1, "response survived the reset");
      begin
        automatic burst_t b = pick_burst(10, $urandom_range(1));
        write_burst(b);
        b.id = 4'($urandom);
        read_burst(b);
      end
    end
    compare_memories();
    if (n_reset_writes != 0) $fatal(1, "tcm request while reset was asserted");

    $display("writes %0d, reads %0d, decerr %0d, beats checked %0d", n_writes, n_reads, n_decerr,
             n_beats_checked);
    $display("narrow %0d, wrap %0d, fixed %0d, partial strobes %0d, tcm writes %0d, tcm reads %0d",
             n_narrow, n_wrap, n_fixed, n_partial_strobe, n_tcm_writes, n_tcm_reads);
    $display("region switches %0d, write responses checked %0d, debug words %0d i-tcm %0d d-tcm, longest debug wait %0d",
             n_region_switches, n_b_checked, n_debug_itcm, n_debug_dtcm, debug_wait_most);
    $display("read beats with SLVERR %0d, write bursts with SLVERR %0d, partial i-tcm pair writes %0d, debug errors %0d",
             n_read_slverr, n_write_slverr, n_itcm_partial, n_debug_err);
    $display("tcm answers with an uncorrectable read %0d, refused writes %0d", n_tcm_rerr,
             n_tcm_werr);
    $display("most accesses open, i-tcm %0d, d-tcm %0d", itcm_open_most, dtcm_open_most);
    if (n_decerr < 20 || n_narrow < 100 || n_wrap < 50 || n_fixed < 20 || n_partial_strobe < 100
        || n_region_switches < 300 || n_debug_itcm < 100 || n_debug_dtcm < 100
        || n_read_slverr < 50 || n_write_slverr < 20 || n_itcm_partial < 50 || n_debug_err < 10
        || itcm_open_most != 4 || dtcm_open_most != 4 || n_rate_checks != 4)
    begin
      $fatal(1, "stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
