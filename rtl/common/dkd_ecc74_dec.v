`include "dkd_ecc_hsiao.vh"

module dkd_ecc74_dec (
    input  wire [65:0] data,
    input  wire [ 7:0] check,
    output wire [ 7:0] syndrome,
    output wire        correctable,
    output wire        uncorrectable,
    output wire [65:0] data_fixed
);

  localparam integer DataW = 66;
  localparam integer CheckW = 8;
  localparam [CheckW*DataW-1:0] Rows = `DKD_ECC74_ROWS;
  localparam [CheckW-1:0] CheckOne = 1;

  wire [ DataW-1:0] data_hit;
  wire [CheckW-1:0] check_hit;

  genvar i;
  genvar j;
  generate
    // syndrome, one xor tree per check bit with the stored bit as a leaf
    for (j = 0; j < CheckW; j = j + 1) begin : g_syndrome
      assign syndrome[j]  = ^{check[j], data & Rows[j*DataW+:DataW]};
      assign check_hit[j] = (syndrome == (CheckOne << j));
    end

    // data bit whose column equals the syndrome
    for (i = 0; i < DataW; i = i + 1) begin : g_hit
      wire [CheckW-1:0] column;
      for (j = 0; j < CheckW; j = j + 1) begin : g_bit
        assign column[j] = Rows[j*DataW+i];
      end
      assign data_hit[i] = (syndrome == column);
    end
  endgenerate

  assign correctable = (data_hit != {DataW{1'b0}}) || (check_hit != {CheckW{1'b0}});
  assign uncorrectable = (syndrome != {CheckW{1'b0}}) && !correctable;
  assign data_fixed = data ^ data_hit;

endmodule
