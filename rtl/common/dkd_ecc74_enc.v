`include "dkd_ecc_hsiao.vh"

module dkd_ecc74_enc (
    input  wire [65:0] data,
    output wire [ 7:0] check
);

  localparam integer DataW = 66;
  localparam integer CheckW = 8;
  localparam [CheckW*DataW-1:0] Rows = `DKD_ECC74_ROWS;

  genvar j;
  generate
    for (j = 0; j < CheckW; j = j + 1) begin : g_check
      assign check[j] = ^(data & Rows[j*DataW+:DataW]);
    end
  endgenerate

endmodule
