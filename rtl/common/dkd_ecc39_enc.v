`include "dkd_ecc_hsiao.vh"

module dkd_ecc39_enc (
    input  wire [31:0] data,
    output wire [ 6:0] check
);

  localparam integer DataW = 32;
  localparam integer CheckW = 7;
  localparam [CheckW*DataW-1:0] Rows = `DKD_ECC39_ROWS;

  genvar j;
  generate
    for (j = 0; j < CheckW; j = j + 1) begin : g_check
      assign check[j] = ^(data & Rows[j*DataW+:DataW]);
    end
  endgenerate

endmodule
