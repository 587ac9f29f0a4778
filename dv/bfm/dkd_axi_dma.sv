module dkd_axi_dma #(
    parameter int DATA_W = 64,
    parameter int ID_W = 4
) (
    input  logic                clk,
    input  logic                rst_n,

    output logic [    ID_W-1:0] awid,
    output logic [        31:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                awvalid,
    input  logic                awready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,
    input  logic [    ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [    ID_W-1:0] arid,
    output logic [        31:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic                arvalid,
    input  logic                arready,
    input  logic [    ID_W-1:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready
);

  import dkd_bfm_pkg::*;

  typedef bit [DATA_W-1:0] data_t;
  typedef bit [DATA_W/8-1:0] strb_t;

  int unsigned rng = 32'h8765_4321;
  int gap_pct = 0;
  int ready_pct = 100;
  int errors = 0;
  bit write_busy = 0;
  bit read_busy = 0;

  // the burst in progress, for hang reports
  string write_state = "idle";
  string read_state = "idle";

  // cycle numbers of the last address handshakes, for the reset tests
  longint now = 0;
  longint aw_done_at = 0;
  longint ar_done_at = 0;

  always @(posedge clk) now <= now + 1;

  initial begin
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awid = 0;
    awaddr = 0;
    awlen = 0;
    awsize = 0;
    awburst = 0;
    wdata = 0;
    wstrb = 0;
    wlast = 0;
    arid = 0;
    araddr = 0;
    arlen = 0;
    arsize = 0;
    arburst = 0;
  end

  function automatic void configure(int unsigned seed, int gap, int ready);
    rng = (seed == 0) ? 32'h8765_4321 : seed * 32'h85EB_CA6B + 7;
    gap_pct = gap;
    ready_pct = ready;
  endfunction

  function automatic bit chance(int pct);
    if (pct >= 100) return 1;
    if (pct <= 0) return 0;
    return (next_random(rng) % 100) < pct;
  endfunction

  function automatic int gap();
    int cycles = 0;
    while (cycles < 8 && chance(gap_pct)) cycles++;
    return cycles;
  endfunction

  // the next rising edge at a later time, because a waiter can otherwise be woken twice in one time step
  task automatic tick();
    realtime start = $realtime;
    do @(posedge clk); while ($realtime == start);
  endtask

  // the middle of the current cycle, where every signal has settled
  task automatic settle();
    realtime start = $realtime;
    do @(negedge clk); while ($realtime == start);
  endtask

  // requests start on a rising edge
  task automatic align();
    if (clk !== 1'b1) tick();
  endtask

  task automatic send_aw(bit [ID_W-1:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                         int wait_cycles, inout bit ok);
    repeat (wait_cycles) tick();
    if (wait_cycles != 0 && !rst_n) begin
      ok = 0;
      return;
    end
    awvalid <= 1'b1;
    awid <= id;
    awaddr <= addr;
    awlen <= len;
    awsize <= size;
    awburst <= burst;
    do settle(); while (rst_n && !awready);
    if (!rst_n) ok = 0;
    tick();
    aw_done_at = now;
    awvalid <= 1'b0;
  endtask

  task automatic send_w(data_t data[$], strb_t strb[$], int first_wait, inout bit ok);
    int wait_cycles = first_wait;
    for (int n = 0; n < data.size(); n++) begin
      repeat (wait_cycles) tick();
      if (!ok || (wait_cycles != 0 && !rst_n)) begin
        ok = 0;
        wvalid <= 1'b0;
        return;
      end
      wvalid <= 1'b1;
      wdata <= data[n];
      wstrb <= strb[n];
      wlast <= (n == data.size() - 1);
      do settle(); while (rst_n && !wready);
      if (!rst_n) begin
        ok = 0;
        wvalid <= 1'b0;
        return;
      end
      tick();

      // a second nonblocking write of wvalid in the same time step can be lost, so only drop it for a gap
      wait_cycles = gap();
      if (wait_cycles != 0 || n == data.size() - 1) wvalid <= 1'b0;
    end
  endtask

  // one write burst, with ok cleared when reset cuts it short
  task automatic write_burst(bit [ID_W-1:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                             data_t data[$], strb_t strb[$], output bit [1:0] resp, output bit ok,
                             input bit at_once = 0);
    bit aw_ok = 1;
    bit w_ok = 1;
    int aw_wait;
    int w_wait;
    resp = RESP_OKAY;
    ok = 1;
    while (write_busy) tick();
    write_busy = 1;
    align();
    aw_wait = at_once ? 0 : gap();
    w_wait = at_once ? 0 : gap();
    if (data.size() != int'(len) + 1 || strb.size() != int'(len) + 1) begin
      $display("ERROR dma write of %0d beats with len %0d", data.size(), len);
      errors++;
    end
    write_state = $sformatf("write id %0d addr %08x len %0d size %0d burst %0d: address and data", id, addr, len,
                            size, burst);
    fork
      send_aw(id, addr, len, size, burst, aw_wait, aw_ok);
      send_w(data, strb, w_wait, w_ok);
    join
    write_state = $sformatf("write id %0d addr %08x len %0d size %0d burst %0d: response", id, addr, len, size,
                            burst);
    if (!aw_ok || !w_ok) ok = 0;
    while (ok) begin
      bready <= chance(ready_pct);
      settle();
      if (!rst_n) begin
        ok = 0;
        break;
      end
      if (bvalid && bready) begin
        if (bid != id) begin
          $display("ERROR dma write id %0d answered with bid %0d", id, bid);
          errors++;
        end
        resp = bresp;
        tick();
        break;
      end
      tick();
    end
    bready <= 1'b0;
    write_state = "idle";
    write_busy = 0;
  endtask

  // one read burst, with one data and resp entry per beat
  task automatic read_burst(bit [ID_W-1:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                            output data_t data[$], output bit [1:0] resp[$], output bit ok,
                            input bit at_once = 0);
    int wait_cycles;
    int beats = 0;
    data.delete();
    resp.delete();
    ok = 1;
    while (read_busy) tick();
    read_busy = 1;
    align();
    wait_cycles = at_once ? 0 : gap();
    repeat (wait_cycles) tick();
    if (wait_cycles != 0 && !rst_n) ok = 0;
    read_state = $sformatf("read id %0d addr %08x len %0d size %0d burst %0d", id, addr, len, size, burst);
    if (ok) begin
      arvalid <= 1'b1;
      arid <= id;
      araddr <= addr;
      arlen <= len;
      arsize <= size;
      arburst <= burst;
      do settle(); while (rst_n && !arready);
      if (!rst_n) ok = 0;
      tick();
      ar_done_at = now;
      arvalid <= 1'b0;
    end
    while (ok && beats <= int'(len)) begin
      rready <= chance(ready_pct);
      settle();
      if (!rst_n) begin
        ok = 0;
        break;
      end
      if (rvalid && rready) begin
        if (rid != id) begin
          $display("ERROR dma read id %0d answered with rid %0d", id, rid);
          errors++;
        end
        if (rlast != (beats == int'(len))) begin
          $display("ERROR dma read of %0d beats: rlast %0d on beat %0d", int'(len) + 1, rlast, beats);
          errors++;
        end
        data.push_back(rdata);
        resp.push_back(rresp);
        beats++;
      end
      tick();
    end
    rready <= 1'b0;
    read_state = "idle";
    read_busy = 0;
  endtask

  // read bursts with each address sent as soon as the one before is accepted. Beats are given to the
  // oldest burst of their id that still expects beats, and data and resp hold every beat in burst order
  task automatic read_bursts(bit [ID_W-1:0] id[$], bit [31:0] addr[$], bit [7:0] len[$], bit [2:0] size[$],
                             bit [1:0] burst[$], output data_t data[$], output bit [1:0] resp[$], output bit ok);
    int first[$];
    int taken[$];
    int total = 0;
    int sent = 0;
    int beats = 0;
    int owner;
    data.delete();
    resp.delete();
    ok = 1;
    foreach (addr[k]) begin
      first.push_back(total);
      taken.push_back(0);
      total += int'(len[k]) + 1;
    end
    repeat (total) begin
      data.push_back('0);
      resp.push_back(2'b00);
    end
    while (read_busy) tick();
    read_busy = 1;
    align();
    read_state = $sformatf("%0d reads from %08x", addr.size(), addr.size() != 0 ? addr[0] : 32'h0);
    fork
      begin
        for (int k = 0; k < addr.size() && ok; k++) begin
          arvalid <= 1'b1;
          arid <= id[k];
          araddr <= addr[k];
          arlen <= len[k];
          arsize <= size[k];
          arburst <= burst[k];
          do settle(); while (rst_n && !arready);
          if (!rst_n) ok = 0;
          else sent = k + 1;
          tick();
          ar_done_at = now;
        end
        arvalid <= 1'b0;
      end
      begin
        while (ok && beats < total) begin
          rready <= chance(ready_pct);
          settle();
          if (!rst_n) begin
            ok = 0;
            break;
          end
          if (rvalid && rready) begin
            owner = -1;
            for (int k = 0; k < sent && owner < 0; k++) if (id[k] == rid && taken[k] <= int'(len[k])) owner = k;
            if (owner < 0) begin
              $display("ERROR dma read beat with rid %0d and no burst of that id open", rid);
              errors++;
            end else begin
              if (rlast != (taken[owner] == int'(len[owner]))) begin
                $display("ERROR dma read %0d of %0d beats at %08x: rlast %0d on beat %0d", owner, int'(len[owner]) + 1,
                         addr[owner], rlast, taken[owner]);
                errors++;
              end
              data[first[owner]+taken[owner]] = rdata;
              resp[first[owner]+taken[owner]] = rresp;
              taken[owner]++;
            end
            beats++;
          end
          tick();
        end
        rready <= 1'b0;
      end
    join
    read_state = "idle";
    read_busy = 0;
  endtask

endmodule
