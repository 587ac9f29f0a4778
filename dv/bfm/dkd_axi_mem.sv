module dkd_axi_mem #(
    parameter int DATA_W = 128,
    parameter int ID_W = 3
) (
    input  logic                clk,
    input  logic                rst_n,

    input  logic [    ID_W-1:0] awid,
    input  logic [        31:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [        31:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic                ar_stall_start,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready,

    input  logic [        63:0] irq_level,
    output logic                irq_write,
    output logic [        63:0] irq_write_data,
    output logic                end_valid,
    output logic [        31:0] end_code
);

  import dkd_bfm_pkg::*;

  localparam int BUS_BYTES = DATA_W / 8;
  localparam int NID = 1 << ID_W;

  typedef struct packed {
    bit [ID_W-1:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
  } request_t;

  typedef struct packed {
    bit [DATA_W-1:0] data;
    bit [DATA_W/8-1:0] strb;
    bit last;
  } wbeat_t;

  typedef struct packed {
    longint ready_at;
    bit [DATA_W-1:0] data;
    bit [1:0] resp;
    bit last;
  } rbeat_t;

  typedef struct packed {
    longint ready_at;
    bit [1:0] resp;
    int effects;
  } bresp_t;

  // a write reaches memory or a register when its response is given
  typedef struct packed {
    bit [31:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit register;
  } effect_t;

  // settings
  int unsigned rng = 32'h1234_5678;
  int ready_pct = 100;
  int valid_pct = 100;
  int latency_min = 1;
  int latency_max = 1;
  int b_delay = 0;
  bit interleave = 1;
  bit b_hold = 0;
  bit [31:0] b_hold_addr = 0;
  int b_hold_cycles = 0;
  int b_holds = 0;

  // arready stall for one read id, from the first cycle of arvalid
  int ar_stall_id = -1;
  int ar_stall_cycles = 0;
  logic ar_stalling = 0;
  int ar_stall_left = 0;
  int ar_stalls = 0;
  logic arready_random;
  logic ar_blocked;

  // one read id answered at a fixed latency ahead of the others, with the read
  // address channel always ready, so that its reads take the same cycles
  // whatever the other ids do
  int steady_id = -1;
  int steady_latency = 0;

  // contents and testbench devices
  bit [7:0] mem[bit [31:0]];
  bit [31:0] err_lo[$];
  bit [31:0] err_hi[$];
  bit [1:0] err_resp[$];
  bit [1:0] err_dirs[$];
  bit [31:0] fifo[$];
  bit [31:0] record_log[$];

  // one-word dma writes that a program asks for, carried out by the testbench
  bit [31:0] dma_addr;
  bit [31:0] dma_data;
  bit [67:0] dma_requests[$];
  bit [31:0] dma_done;

  // traffic seen, for the scoreboards
  beat_t read_log[$];
  beat_t write_log[$];
  longint reads_accepted;
  longint writes_done;

  // register side effects, driven once per edge
  bit end_pulse;
  bit [31:0] end_value;
  bit irq_pulse;
  bit [63:0] irq_value;

  longint now;
  request_t aw_queue[$];
  wbeat_t w_queue[$];
  rbeat_t r_queue[NID][$];
  bresp_t b_queue[NID][$];
  effect_t e_queue[NID][$];
  longint b_last[NID];
  int read_owner;

  function automatic void configure(int unsigned seed, int ready, int valid, int lat_min, int lat_max, int bdelay);
    rng = (seed == 0) ? 32'h1234_5678 : seed * 32'h9E37_79B9 + 1;
    ready_pct = ready;
    valid_pct = valid;
    latency_min = lat_min;
    latency_max = (lat_max < lat_min) ? lat_min : lat_max;
    b_delay = bdelay;
  endfunction

  function automatic void hold_response(bit [31:0] addr, int cycles);
    b_hold_addr = {addr[31:2], 2'b00};
    b_hold_cycles = cycles;
  endfunction

  function automatic void stall_reads(int id, int cycles);
    ar_stall_id = id;
    ar_stall_cycles = cycles;
  endfunction

  // dirs bit 0 for reads, bit 1 for writes
  function automatic void add_error(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp, bit [1:0] dirs = 2'b11);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
    err_resp.push_back(resp);
    err_dirs.push_back(dirs);
  endfunction

  function automatic void steady_reads(int id, int cycles);
    steady_id = id;
    steady_latency = cycles;
  endfunction

  function automatic void clear_memory();
    mem.delete();
    fifo.delete();
    record_log.delete();
    dma_requests.delete();
    dma_addr = 0;
    dma_data = 0;
    dma_done = 0;
    read_log.delete();
    write_log.delete();
  endfunction

  function automatic bit chance(int pct);
    if (pct >= 100) return 1;
    return (next_random(rng) % 100) < pct;
  endfunction

  function automatic int latency();
    return latency_min + int'(next_random(rng) % (latency_max - latency_min + 1));
  endfunction

  function automatic bit [1:0] error_of(bit [31:0] addr, bit write);
    foreach (err_lo[i]) if (err_dirs[i][write] && addr >= err_lo[i] && addr <= err_hi[i]) return err_resp[i];
    return RESP_OKAY;
  endfunction

  function automatic bit [7:0] mem_byte(bit [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit is_register(bit [31:0] addr);
    bit [31:0] word = {addr[31:2], 2'b00};
    return word == DEV_TEST_END || word == DEV_IRQ_LO || word == DEV_IRQ_HI || word == DEV_FIFO ||
        word == DEV_RECORD || word == DEV_FIFO_COUNT || word == DEV_DMA_ADDR || word == DEV_DMA_DATA ||
        word == DEV_DMA_STRB || word == DEV_DMA_DONE;
  endfunction

  // reads of the fifo pop it, so registers are read once per beat at acceptance
  function automatic bit [31:0] register_read(bit [31:0] addr);
    bit [31:0] word = {addr[31:2], 2'b00};
    case (word)
      DEV_IRQ_LO: return irq_level[31:0];
      DEV_IRQ_HI: return irq_level[63:32];
      DEV_FIFO: return (fifo.size() != 0) ? fifo.pop_front() : 32'h0;
      DEV_RECORD: return record_log.size();
      DEV_FIFO_COUNT: return fifo.size();
      DEV_DMA_ADDR: return dma_addr;
      DEV_DMA_DATA: return dma_data;
      DEV_DMA_DONE: return dma_done;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] strobe_word(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic void register_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] word = {addr[31:2], 2'b00};
    bit [63:0] irq_next = irq_pulse ? irq_value : irq_level;
    case (word)
      DEV_TEST_END: begin
        end_pulse = 1;
        end_value = data;
      end
      DEV_IRQ_LO, DEV_IRQ_HI: begin
        for (int b = 0; b < 4; b++)
          if (strb[b]) irq_next[(word == DEV_IRQ_HI ? 32 : 0)+8*b+:8] = data[8*b+:8];
        irq_pulse = 1;
        irq_value = irq_next;
      end
      DEV_FIFO: fifo.push_back(data);
      DEV_RECORD: record_log.push_back(data);
      DEV_DMA_ADDR: dma_addr = strobe_word(dma_addr, data, strb);
      DEV_DMA_DATA: dma_data = strobe_word(dma_data, data, strb);
      DEV_DMA_STRB: dma_requests.push_back({dma_data, data[3:0], dma_addr});
      default: ;
    endcase
  endfunction

  function automatic void accept_read(request_t request);
    rbeat_t beat;
    beat_t entry;
    bit [31:0] addr;
    bit [15:0] lanes;
    bit [31:0] value;
    int word_lane;
    longint ready_at = (int'(request.id) == steady_id) ? now + steady_latency : now + latency();
    for (int n = 0; n <= int'(request.len); n++) begin
      addr = beat_addr(request.addr, request.len, request.size, request.burst, n);
      lanes = beat_lanes(addr, request.size, BUS_BYTES);
      beat = '0;
      beat.resp = error_of(addr, 1'b0);
      if (beat.resp == RESP_OKAY && is_register(addr) && request.size <= 2) begin
        value = register_read(addr);
        word_lane = int'(addr) & ~3 & (BUS_BYTES - 1);
        for (int b = 0; b < 4; b++) if (lanes[word_lane+b]) beat.data[8*(word_lane+b)+:8] = value[8*b+:8];
      end else if (beat.resp == RESP_OKAY) begin
        for (int b = 0; b < BUS_BYTES; b++)
          if (lanes[b]) beat.data[8*b+:8] = mem_byte({addr[31:$clog2(BUS_BYTES)], $clog2(BUS_BYTES)'(b)});
      end
      beat.last = (n == int'(request.len));
      beat.ready_at = ready_at + n;
      r_queue[request.id].push_back(beat);
      entry = '0;
      entry.cycle = now;
      entry.addr = addr;
      entry.size = request.size;
      entry.len = request.len;
      entry.id = 8'(request.id);
      entry.data = 128'(beat.data);
      entry.strb = 16'(lanes);
      entry.resp = beat.resp;
      read_log.push_back(entry);
    end
    reads_accepted++;
  endfunction

  function automatic void complete_write(request_t request);
    wbeat_t wbeat;
    beat_t entry;
    bit [31:0] addr;
    bit [15:0] lanes;
    bit [1:0] resp = RESP_OKAY;
    bit [31:0] word_data;
    bit [3:0] word_strb;
    int word_lane;
    bresp_t response;
    effect_t effect;
    int effects = 0;
    longint hold = 0;
    for (int n = 0; n <= int'(request.len); n++) begin
      addr = beat_addr(request.addr, request.len, request.size, request.burst, n);
      if (error_of(addr, 1'b1) != RESP_OKAY) resp = error_of(addr, 1'b1);
      if (b_hold_cycles != 0 && {addr[31:2], 2'b00} == b_hold_addr) hold = b_hold_cycles;
    end
    for (int n = 0; n <= int'(request.len); n++) begin
      wbeat = w_queue.pop_front();
      addr = beat_addr(request.addr, request.len, request.size, request.burst, n);
      lanes = beat_lanes(addr, request.size, BUS_BYTES) & 16'(wbeat.strb);
      entry = '0;
      entry.cycle = now;
      entry.addr = addr;
      entry.size = request.size;
      entry.len = request.len;
      entry.id = 8'(request.id);
      entry.data = 128'(wbeat.data);
      entry.strb = 16'(wbeat.strb);
      entry.resp = resp;
      write_log.push_back(entry);
      if (resp != RESP_OKAY) continue;
      if (is_register(addr) && request.size <= 2) begin
        word_lane = int'(addr) & ~3 & (BUS_BYTES - 1);
        for (int b = 0; b < 4; b++) begin
          word_strb[b] = lanes[word_lane+b];
          word_data[8*b+:8] = wbeat.data[8*(word_lane+b)+:8];
        end
        effect.addr = addr;
        effect.data = word_data;
        effect.strb = word_strb;
        effect.register = 1;
        e_queue[request.id].push_back(effect);
        effects++;
      end else begin
        for (int w = 0; w < BUS_BYTES / 4; w++) begin
          word_lane = 4 * w;
          for (int b = 0; b < 4; b++) begin
            word_strb[b] = lanes[word_lane+b];
            word_data[8*b+:8] = wbeat.data[8*(word_lane+b)+:8];
          end
          if (word_strb == 0) continue;
          effect.addr = {addr[31:$clog2(BUS_BYTES)], $clog2(BUS_BYTES)'(word_lane)};
          effect.data = word_data;
          effect.strb = word_strb;
          effect.register = 0;
          e_queue[request.id].push_back(effect);
          effects++;
        end
      end
    end
    response.resp = resp;
    response.effects = effects;
    response.ready_at = now + latency() + b_delay + hold;
    if (hold != 0) b_holds++;
    if (response.ready_at < b_last[request.id]) response.ready_at = b_last[request.id];
    b_last[request.id] = response.ready_at;
    b_queue[request.id].push_back(response);
    writes_done++;
  endfunction

  function automatic void give_response(int id);
    bresp_t response = b_queue[id].pop_front();
    effect_t effect;
    for (int i = 0; i < response.effects; i++) begin
      effect = e_queue[id].pop_front();
      if (effect.register) register_write(effect.addr, effect.data, effect.strb);
      else
        for (int b = 0; b < 4; b++) if (effect.strb[b]) mem[{effect.addr[31:2], 2'(b)}] = effect.data[8*b+:8];
    end
  endfunction

  function automatic int pick_id_r();
    int candidates[$];
    if (steady_id >= 0 && r_queue[steady_id].size() != 0 && r_queue[steady_id][0].ready_at <= now) return steady_id;
    for (int i = 0; i < NID; i++)
      if (r_queue[i].size() != 0 && r_queue[i][0].ready_at <= now) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[next_random(rng) % candidates.size()];
  endfunction

  function automatic int pick_id_b();
    int candidates[$];
    for (int i = 0; i < NID; i++)
      if (b_queue[i].size() != 0 && b_queue[i][0].ready_at <= now) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[next_random(rng) % candidates.size()];
  endfunction

  function automatic void flush();
    aw_queue.delete();
    w_queue.delete();
    for (int i = 0; i < NID; i++) begin
      r_queue[i].delete();
      b_queue[i].delete();
      e_queue[i].delete();
      b_last[i] = 0;
    end
    read_owner = -1;
  endfunction

  assign ar_stall_start = ar_stall_id >= 0 && arvalid && int'(arid) == ar_stall_id && !ar_stalling;
  assign ar_blocked = ar_stall_id >= 0 && arvalid && int'(arid) == ar_stall_id && (!ar_stalling || ar_stall_left > 0);
  assign arready = arready_random && !ar_blocked;

  initial begin
    awready = 0;
    wready = 0;
    arready_random = 0;
    bvalid = 0;
    rvalid = 0;
    bid = 0;
    bresp = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
    irq_write = 0;
    irq_write_data = 0;
    end_valid = 0;
    end_code = 0;
    now = 0;
    reads_accepted = 0;
    writes_done = 0;
    flush();
    dma_addr = 0;
    dma_data = 0;
    dma_done = 0;
    add_error(DEV_SLVERR_LO, DEV_SLVERR_HI, RESP_SLVERR);
    add_error(DEV_DECERR_LO, DEV_DECERR_HI, RESP_DECERR);
  end

  always @(posedge clk) begin
    int pick;
    request_t request;
    wbeat_t wbeat;
    rbeat_t rbeat;
    now++;
    end_pulse = 0;
    irq_pulse = 0;
    if (!rst_n) begin
      flush();
      awready <= 1'b0;
      wready <= 1'b0;
      arready_random <= 1'b0;
      ar_stalling <= 1'b0;
      ar_stall_left <= 0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
    end else begin
      // requests taken at this edge
      if (awvalid && awready) begin
        request.id = awid;
        request.addr = awaddr;
        request.len = awlen;
        request.size = awsize;
        request.burst = awburst;
        aw_queue.push_back(request);
      end
      if (wvalid && wready) begin
        wbeat.data = wdata;
        wbeat.strb = wstrb;
        wbeat.last = wlast;
        w_queue.push_back(wbeat);
      end
      if (ar_stall_start) begin
        ar_stalls++;
        ar_stalling <= 1'b1;
        ar_stall_left <= ar_stall_cycles - 1;
      end else if (ar_stall_left > 0) ar_stall_left <= ar_stall_left - 1;
      if (arvalid && arready) begin
        ar_stalling <= 1'b0;
        request.id = arid;
        request.addr = araddr;
        request.len = arlen;
        request.size = arsize;
        request.burst = arburst;
        accept_read(request);
      end
      while (aw_queue.size() != 0 && w_queue.size() > int'(aw_queue[0].len)) complete_write(aw_queue.pop_front());

      // responses taken at this edge
      if (bvalid && bready) give_response(int'(bid));
      if (rvalid && rready) begin
        rbeat = r_queue[rid].pop_front();
        if (rbeat.last) read_owner = -1;
      end

      // write response for the next cycle
      if (!(bvalid && !bready)) begin
        pick = b_hold ? -1 : pick_id_b();
        if (pick >= 0 && chance(valid_pct)) begin
          bvalid <= 1'b1;
          bid <= ID_W'(pick);
          bresp <= b_queue[pick][0].resp;
        end else bvalid <= 1'b0;
      end

      // read data for the next cycle, beats of different ids interleaved
      if (!(rvalid && !rready)) begin
        if (read_owner < 0 || interleave) read_owner = pick_id_r();
        if (read_owner >= 0 && r_queue[read_owner].size() != 0 && r_queue[read_owner][0].ready_at <= now &&
            (read_owner == steady_id || chance(valid_pct))) begin
          rvalid <= 1'b1;
          rid <= ID_W'(read_owner);
          rdata <= r_queue[read_owner][0].data;
          rresp <= r_queue[read_owner][0].resp;
          rlast <= r_queue[read_owner][0].last;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      awready <= chance(ready_pct);
      wready <= chance(ready_pct);
      arready_random <= chance(ready_pct) || steady_id >= 0;
    end
    end_valid <= end_pulse;
    if (end_pulse) end_code <= end_value;
    irq_write <= irq_pulse;
    if (irq_pulse) irq_write_data <= irq_value;
  end

endmodule
