  // dma bursts with a size wider than the 64-bit slave, which carries them out
  // at size 3, against the model of the same bursts at size 3
  task automatic wide_burst(bit [31:0] lo, bit [31:0] hi, output bit [31:0] addr, output bit [7:0] len,
                            output bit [1:0] burst);
    burst = 2'(random_below(3));
    len = (burst == BURST_WRAP) ? 8'((2 << random_below(3)) - 1) :
          (burst == BURST_FIXED) ? 8'(random_below(4)) : 8'(random_below(24));
    addr = lo + (random_below(hi - lo) & ~32'h7);
    if (burst == BURST_INCR && (addr & 32'hFFF) + (len + 1) * 8 > 4096) len = 0;
  endtask

  task automatic test_dma_wide();
    bit [31:0] addr;
    bit [7:0] len;
    bit [1:0] burst;
    int wide;
    int bursts = 48;
    reset_halted(8);
    dkd_tb_pkg::checking = 1;
    for (int i = 0; i < bursts; i++) begin
      wide = 4 + int'(random_below(4));
      wide_burst((i % 2 == 0) ? 32'h0002_0000 : 32'h0000_8000, (i % 2 == 0) ? 32'h0004_0000 : 32'h0001_0000, addr, len,
                 burst);
      checked_write(addr, len, 3'd3, burst, 4000, wide);
      checked_read(addr, len, 3'd3, burst, 4000, 4 + int'(random_below(4)));
      checked_read(addr & ~32'h7F, 8'd15, 3'd3, BURST_INCR, 4000);
    end
    $display("dma: %0d bursts of size 4 to 7, carried out at size 3", traffic_bursts);
    if (u_dma.errors != 0) dkd_tb_pkg::fail($sformatf("dma model reported %0d errors", u_dma.errors));
  endtask
