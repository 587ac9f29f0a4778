// Proof model of the RAM wrapper. The data arrays read free values, because
// no property looks at line data. The tag array keeps the rows of sets 0 and
// 1 only, and a proof fails if any other row is addressed after the reset
// cycle, in which the cache state is still free.
module dkd_ram_sp #(
    parameter integer DEPTH = 2048,
    parameter integer WIDTH = 39,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  generate
    if (WIDTH == 64) begin : g_tag
      reg [WIDTH-1:0] row_reg[0:1];
      reg [WIDTH-1:0] rdata_reg;
      reg started_reg = 1'b0;

      always @(posedge clk) started_reg <= 1'b1;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            row_reg[addr[0]] <= wdata;
          end else begin
            rdata_reg <= row_reg[addr[0]];
          end
        end
      end

      always @(*) begin
        if (started_reg && en) assert (addr[ADDR_W-1:1] == {(ADDR_W - 1) {1'b0}});
      end

      assign rdata = rdata_reg;
    end else begin : g_data
      assign rdata = $anyseq;
    end
  endgenerate

endmodule
