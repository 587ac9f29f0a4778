module dkd_ram_sp #(
    parameter integer DEPTH  = 2048,
    parameter integer WIDTH  = 39,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef DKD_RAM_MACRO
  // macro tiling, one column of fakeram7 instances selected by the upper address bits
  localparam integer MacroDepth = (WIDTH == 39) ? 2048 : (WIDTH == 256) ? 256 : (WIDTH == 34) ? 256 : 128;
  localparam integer MacroAddrW = (WIDTH == 39) ? 11 : (WIDTH == 64) ? 7 : 8;
  localparam integer Tiles = DEPTH / MacroDepth;
  localparam integer TileW = (Tiles > 1) ? $clog2(Tiles) : 1;

  wire [Tiles*WIDTH-1:0] tile_rdata;
  reg  [      TileW-1:0] tile_sel_reg;

  always @(posedge clk) begin
    if (en) begin
      tile_sel_reg <= (Tiles > 1) ? addr[ADDR_W-1-:TileW] : {TileW{1'b0}};
    end
  end

  genvar tile;
  generate
    for (tile = 0; tile < Tiles; tile = tile + 1) begin : g_tile
      wire tile_hit = (Tiles == 1) || (addr[ADDR_W-1-:TileW] == tile);
      if (WIDTH == 39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en & tile_hit),
            .we_in  (we),
            .addr_in(addr[MacroAddrW-1:0]),
            .wd_in  (wdata),
            .rd_out (tile_rdata[tile*WIDTH+:WIDTH])
        );
      end else if (WIDTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en & tile_hit),
            .we_in  (we),
            .addr_in(addr[MacroAddrW-1:0]),
            .wd_in  (wdata),
            .rd_out (tile_rdata[tile*WIDTH+:WIDTH])
        );
      end else if (WIDTH == 34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (en & tile_hit),
            .we_in  (we),
            .addr_in(addr[MacroAddrW-1:0]),
            .wd_in  (wdata),
            .rd_out (tile_rdata[tile*WIDTH+:WIDTH])
        );
      end else begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en & tile_hit),
            .we_in  (we),
            .addr_in(addr[MacroAddrW-1:0]),
            .wd_in  (wdata),
            .rd_out (tile_rdata[tile*WIDTH+:WIDTH])
        );
      end
    end
  endgenerate

  assign rdata = tile_rdata[tile_sel_reg*WIDTH+:WIDTH];
`else
  // simulation model
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
