`include "dkd_defs.vh"

module dkd_accbank (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [$clog2(`DKD_NACC)-1:0] rd_index,
    output wire [       `DKD_ACC_W-1:0] rd_data,
    input  wire                         wr_en,
    input  wire [$clog2(`DKD_NACC)-1:0] wr_index,
    input  wire [       `DKD_ACC_W-1:0] wr_data,
    input  wire [$clog2(`DKD_NACC)-1:0] dbg_index,
    output wire [       `DKD_ACC_W-1:0] dbg_data
);

  localparam integer AccW = `DKD_ACC_W;
  localparam integer NAcc = `DKD_NACC;

  reg [AccW-1:0] acc_reg[0:NAcc-1];

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < NAcc; index = index + 1) begin
        acc_reg[index] <= {AccW{1'b0}};
      end
    end else if (wr_en) begin
      acc_reg[wr_index] <= wr_data;
    end
  end

  assign rd_data  = acc_reg[rd_index];
  assign dbg_data = acc_reg[dbg_index];

endmodule
