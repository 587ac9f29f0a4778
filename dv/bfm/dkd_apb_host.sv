module dkd_apb_host #(
    parameter int ADDR_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [      31:0] pwdata,
    output logic [       3:0] pstrb,
    input  logic              pready,
    input  logic [      31:0] prdata,
    input  logic              pslverr
);

  // a resume or primary write waits for a whole walk of 2048 rows
  int timeout = 4000;
  int errors = 0;
  bit busy = 0;
  longint now = 0;
  longint setup_at = 0;
  longint done_at = 0;
  realtime released_at = -1.0;

  always @(posedge clk) now <= now + 1;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
  end

  task automatic tick();
    realtime start = $realtime;
    do @(posedge clk); while ($realtime == start);
  endtask

  task automatic settle();
    realtime start = $realtime;
    do @(negedge clk); while ($realtime == start);
  endtask

  // requests start on a rising edge
  task automatic align();
    if (clk !== 1'b1) tick();
  endtask

  // one transfer, with ok cleared when reset or the time-out cuts it short
  task automatic transfer(bit write, bit [ADDR_W-1:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit slverr, output bit ok);
    int waited = 0;
    ok = 1;
    rdata = 0;
    slverr = 0;
    while (busy) tick();
    busy = 1;
    align();

    // psel dropped in this time step must stay low for a cycle, and a second write of it here can be lost
    if ($realtime == released_at) tick();
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? strb : 4'h0;
    setup_at = now;
    tick();
    if (!rst_n) ok = 0;
    penable <= ok;
    psel <= ok;
    while (ok) begin
      settle();
      if (!rst_n) begin
        ok = 0;
        break;
      end
      if (pready) begin
        rdata = prdata;
        slverr = pslverr;
        tick();
        break;
      end
      tick();
      if (++waited > timeout) begin
        $display("ERROR apb %s of %04x not ready after %0d cycles", write ? "write" : "read", addr, timeout);
        errors++;
        ok = 0;
      end
    end
    done_at = now;
    psel <= 1'b0;
    penable <= 1'b0;
    released_at = $realtime;
    busy = 0;
  endtask

  task automatic write(bit [ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit expect_error = 0);
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    transfer(1'b1, addr, data, strb, rdata, slverr, ok);
    if (ok && slverr != expect_error) begin
      $display("ERROR apb write of %04x: pslverr %0d, expected %0d", addr, slverr, expect_error);
      errors++;
    end
  endtask

  task automatic read(bit [ADDR_W-1:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    bit ok;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr, ok);
    if (ok && slverr != expect_error) begin
      $display("ERROR apb read of %04x: pslverr %0d, expected %0d", addr, slverr, expect_error);
      errors++;
    end
  endtask

endmodule
