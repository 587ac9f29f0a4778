module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];
  integer word;

  // rd_out holds between reads and across writes, as in the simulation model
  // of dkd_ram_sp that the RTL tests run with
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // An unknown enable, write enable or address leaves unknown every word
      // that the access may have written and the read data if it may have
      // read, because an if statement would quietly take one branch.
      if (we_in !== 1'b1) begin
        rd_out <= {39{1'bx}};
      end
      if (we_in !== 1'b0 && ^addr_in === 1'bx) begin
        for (word = 0; word < 2048; word = word + 1) begin
          mem[word] <= {39{1'bx}};
        end
      end else if (we_in !== 1'b0) begin
        mem[addr_in] <= {39{1'bx}};
      end
    end
  end

endmodule
