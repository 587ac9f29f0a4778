module tb_regbank;

  localparam int NRead = 8;
  localparam int NWrite = 4;
  localparam int NReg = 32;
  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 100000;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [  NRead*5-1:0] rd_addr = '0;
  logic [ NRead*32-1:0] rd_data;
  logic [   NWrite-1:0] wr_en = '0;
  logic [ NWrite*5-1:0] wr_addr = '0;
  logic [NWrite*32-1:0] wr_data = '0;

  dkd_regbank #(
      .NREAD (NRead),
      .NWRITE(NWrite)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  always #5 clk = ~clk;

  // reference model: x0 is zero, writes land at the clock edge, reads see this cycle's writes
  logic [31:0] model[NReg];
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  function automatic logic [31:0] expect_read(input logic [4:0] addr);
    logic [31:0] value;
    if (addr == 5'd0) return 32'd0;
    value = model[addr];
    for (int port = 0; port < NWrite; port++) begin
      if (wr_en[port] && wr_addr[port*5+:5] == addr) value = wr_data[port*32+:32];
    end
    return value;
  endfunction

  task automatic check_reads(input string what);
    for (int port = 0; port < NRead; port++) begin
      logic [31:0] want;
      want = expect_read(rd_addr[port*5+:5]);
      checks++;
      if (rd_data[port*32+:32] !== want) begin
        errors++;
        $display("%s: cycle %0d read port %0d x%0d got %08x want %08x", what, cycle, port,
                 rd_addr[port*5+:5], rd_data[port*32+:32], want);
      end
    end
  endtask

  // sample in the middle of the low phase, then commit the model at the edge
  task automatic step(input string what);
    #2;
    check_reads(what);
    @(posedge clk);
    if (rst_n) begin
      for (int port = 0; port < NWrite; port++) begin
        if (wr_en[port] && wr_addr[port*5+:5] != 5'd0)
          model[wr_addr[port*5+:5]] = wr_data[port*32+:32];
      end
    end else begin
      for (int index = 0; index < NReg; index++) model[index] = 32'd0;
    end
    cycle++;
    #1;
  endtask

  task automatic idle_ports();
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;
    rd_addr = '0;
  endtask

  // distinct destinations per cycle, as the packet rules guarantee
  task automatic random_writes(input int percent);
    logic [NReg-1:0] used;
    used = '0;
    for (int port = 0; port < NWrite; port++) begin
      logic [4:0] addr;
      wr_en[port] = ($urandom_range(99) < percent);
      do addr = 5'($urandom_range(31)); while (used[addr] && addr != 5'd0);
      used[addr] = 1'b1;
      wr_addr[port*5+:5] = addr;
      wr_data[port*32+:32] = $urandom;
    end
  endtask

  task automatic random_reads();
    for (int port = 0; port < NRead; port++) begin
      if ($urandom_range(3) == 0 && wr_en != '0) begin
        int wport;
        wport = $urandom_range(NWrite - 1);
        rd_addr[port*5+:5] = wr_addr[wport*5+:5];
      end else begin
        rd_addr[port*5+:5] = 5'($urandom_range(31));
      end
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) step("reset");
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int index = 0; index < NReg; index++) model[index] = 32'd0;

    apply_reset(3);

    // every register reads zero after reset, on every port
    idle_ports();
    for (int reg_index = 0; reg_index < NReg; reg_index++) begin
      for (int port = 0; port < NRead; port++) rd_addr[port*5+:5] = 5'(reg_index);
      step("after reset");
    end

    // each write port to each register, read back on every read port
    for (int port = 0; port < NWrite; port++) begin
      for (int reg_index = 1; reg_index < NReg; reg_index++) begin
        idle_ports();
        wr_en[port] = 1'b1;
        wr_addr[port*5+:5] = 5'(reg_index);
        wr_data[port*32+:32] = {8'(port), 8'(reg_index), 16'hA5C3};
        for (int rport = 0; rport < NRead; rport++) rd_addr[rport*5+:5] = 5'(reg_index);
        step("write-through");
        idle_ports();
        for (int rport = 0; rport < NRead; rport++) rd_addr[rport*5+:5] = 5'(reg_index);
        step("read back");
      end
    end

    // writes to x0 are dropped, also when read in the same cycle
    idle_ports();
    for (int port = 0; port < NWrite; port++) begin
      wr_en[port] = 1'b1;
      wr_addr[port*5+:5] = (port == 0) ? 5'd0 : 5'(port + 10);
      wr_data[port*32+:32] = 32'hFFFF_FFFF;
    end
    step("x0 write");
    idle_ports();
    step("x0 read");

    // four writes and eight reads in one cycle
    idle_ports();
    for (int port = 0; port < NWrite; port++) begin
      wr_en[port] = 1'b1;
      wr_addr[port*5+:5] = 5'(port * 7 + 3);
      wr_data[port*32+:32] = $urandom;
      rd_addr[(2*port)*5+:5] = 5'(port * 7 + 3);
      rd_addr[(2*port+1)*5+:5] = 5'(port * 7 + 4);
    end
    step("all ports");

    // random traffic with resets in mid-traffic and an access right after each
    for (int iter = 0; iter < RandomCycles; iter++) begin
      random_writes(60);
      random_reads();
      if (iter % 5000 == 4999) begin
        apply_reset(1 + (iter / 5000));
        random_writes(100);
        random_reads();
        step("first after reset");
      end else begin
        step("random");
      end
    end

    if (errors != 0) $fatal(1, "%0d of %0d read checks failed", errors, checks);
    $display("%0d read checks", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
