module dkd_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DepthWord = DEPTH;
  localparam [31:0] LastWord = DEPTH - 1;
  localparam [COUNT_W-1:0] Full = DepthWord[COUNT_W-1:0];
  localparam [PtrW-1:0] LastEntry = LastWord[PtrW-1:0];

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [PtrW-1:0] head_reg;
  reg [PtrW-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = in_valid & in_ready;
  wire pop = out_valid & out_ready;

  assign in_ready  = (count_reg != Full);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign out_data  = entry_reg[head_reg];
  assign count     = count_reg;

  // pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PtrW{1'b0}};
      tail_reg  <= {PtrW{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LastEntry) ? {PtrW{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == LastEntry) ? {PtrW{1'b0}} : head_reg + 1'b1;
      end
      if (push & ~pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop & ~push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      entry_reg[tail_reg] <= in_data;
    end
  end

endmodule
