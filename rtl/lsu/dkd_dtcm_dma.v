`include "dkd_defs.vh"

module dkd_dtcm_dma (
    input wire clk,
    input wire rst_n,

    // dma port
    input  wire                    dtcm_dma_req,
    output wire                    dtcm_dma_gnt,
    input  wire                    dtcm_dma_we,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_dma_addr,
    input  wire [            31:0] dtcm_dma_wdata,
    input  wire [             3:0] dtcm_dma_wstrb,

    // request register, towards the banks
    input  wire                    dma_finish,
    output reg                     dma_valid,
    output reg                     dma_we,
    output reg                     dma_full,
    output reg  [             3:0] dma_sel,
    output reg  [`DKD_DTCM_AW-1:4] dma_index,
    output reg  [            31:0] dma_wdata,
    output reg  [             6:0] dma_check,
    output reg  [             3:0] dma_wstrb
);

  localparam integer Banks = 4;
  localparam integer BankW = 2;
  localparam integer IndexW = `DKD_DTCM_AW - 4;
  localparam integer DataW = 32;
  localparam integer CheckW = 7;
  localparam [3:0] FullStrb = 4'hF;

  // The dma request is registered before the bank arbitration, because the
  // slave's request path through the arbitration to the far bank macros did
  // not close at 400 MHz. The skid register keeps the grant off the arbitration
  // and still takes one word per cycle while the request register drains.
  // Check bits are made at the port, so no encoder sits behind the registers.
  reg skid_valid_reg;
  reg skid_we_reg;
  reg skid_full_reg;
  reg [Banks-1:0] skid_sel_reg;
  reg [IndexW-1:0] skid_index_reg;
  reg [DataW-1:0] skid_wdata_reg;
  reg [CheckW-1:0] skid_check_reg;
  reg [3:0] skid_wstrb_reg;

  wire [CheckW-1:0] port_check;
  wire [Banks-1:0] port_sel = {{(Banks - 1) {1'b0}}, 1'b1} << dtcm_dma_addr[BankW+1:2];
  wire port_full = dtcm_dma_wstrb == FullStrb;
  wire dma_free = ~dma_valid | dma_finish;

  dkd_ecc39_enc u_port_enc (
      .data (dtcm_dma_wdata),
      .check(port_check)
  );

  assign dtcm_dma_gnt = rst_n & dtcm_dma_req & ~skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_valid <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (dma_free) begin
        dma_valid <= skid_valid_reg | dtcm_dma_gnt;
      end
      skid_valid_reg <= ~dma_free & (skid_valid_reg | dtcm_dma_gnt);
    end
  end

  always @(posedge clk) begin
    if (dtcm_dma_gnt) begin
      skid_we_reg    <= dtcm_dma_we;
      skid_full_reg  <= port_full;
      skid_sel_reg   <= port_sel;
      skid_index_reg <= dtcm_dma_addr[`DKD_DTCM_AW-1:BankW+2];
      skid_wdata_reg <= dtcm_dma_wdata;
      skid_check_reg <= port_check;
      skid_wstrb_reg <= dtcm_dma_wstrb;
    end
    if (dma_free && skid_valid_reg) begin
      dma_we    <= skid_we_reg;
      dma_full  <= skid_full_reg;
      dma_sel   <= skid_sel_reg;
      dma_index <= skid_index_reg;
      dma_wdata <= skid_wdata_reg;
      dma_check <= skid_check_reg;
      dma_wstrb <= skid_wstrb_reg;
    end else if (dma_free && dtcm_dma_gnt) begin
      dma_we    <= dtcm_dma_we;
      dma_full  <= port_full;
      dma_sel   <= port_sel;
      dma_index <= dtcm_dma_addr[`DKD_DTCM_AW-1:BankW+2];
      dma_wdata <= dtcm_dma_wdata;
      dma_check <= port_check;
      dma_wstrb <= dtcm_dma_wstrb;
    end
  end

endmodule
