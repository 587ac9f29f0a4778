`include "dkd_defs.vh"

module dkd_regbank #(
    parameter integer NREAD  = 8,
    parameter integer NWRITE = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [         NREAD*5-1:0] rd_addr,
    output reg  [ NREAD*`DKD_XLEN-1:0] rd_data,
    input  wire [          NWRITE-1:0] wr_en,
    input  wire [        NWRITE*5-1:0] wr_addr,
    input  wire [NWRITE*`DKD_XLEN-1:0] wr_data
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NReg = 32;
  localparam integer RegAddrW = 5;

  reg [XLen-1:0] regs_reg[1:NReg-1];

  integer reg_index;
  integer port;

  // register array, x0 has no storage
  always @(posedge clk) begin
    if (!rst_n) begin
      for (reg_index = 1; reg_index < NReg; reg_index = reg_index + 1) begin
        regs_reg[reg_index] <= {XLen{1'b0}};
      end
    end else begin
      for (port = 0; port < NWRITE; port = port + 1) begin
        if (wr_en[port] && (wr_addr[port*RegAddrW+:RegAddrW] != {RegAddrW{1'b0}})) begin
          regs_reg[wr_addr[port*RegAddrW+:RegAddrW]] <= wr_data[port*XLen+:XLen];
        end
      end
    end
  end

  // read ports with write-through
  integer read_port;
  integer write_port;
  reg [RegAddrW-1:0] addr;
  reg bypass_hit;
  reg [XLen-1:0] bypass_data;

  always @(*) begin
    rd_data = {NREAD * XLen{1'b0}};
    for (read_port = 0; read_port < NREAD; read_port = read_port + 1) begin
      addr = rd_addr[read_port*RegAddrW+:RegAddrW];
      bypass_hit = 1'b0;
      bypass_data = {XLen{1'b0}};
      for (write_port = 0; write_port < NWRITE; write_port = write_port + 1) begin
        if (wr_en[write_port] && (wr_addr[write_port*RegAddrW+:RegAddrW] == addr)) begin
          bypass_hit  = 1'b1;
          bypass_data = bypass_data | wr_data[write_port*XLen+:XLen];
        end
      end
      if (addr == {RegAddrW{1'b0}}) begin
        rd_data[read_port*XLen+:XLen] = {XLen{1'b0}};
      end else if (bypass_hit) begin
        rd_data[read_port*XLen+:XLen] = bypass_data;
      end else begin
        rd_data[read_port*XLen+:XLen] = regs_reg[addr];
      end
    end
  end

endmodule
