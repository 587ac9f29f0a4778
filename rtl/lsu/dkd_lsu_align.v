`include "dkd_defs.vh"

module dkd_lsu_align (
    input  wire [`DKD_OP_W-1:0] op,
    input  wire [          1:0] offset,
    input  wire [         31:0] word,
    output reg  [         31:0] data
);

  localparam [1:0] SizeByte = 2'd0;
  localparam [1:0] SizeHalf = 2'd1;
  localparam integer UnsignedBit = 2;

  wire        is_lr = (op == `DKD_LSU_LR);
  wire [ 1:0] size = is_lr ? 2'd2 : op[1:0];
  wire        zero_ext = op[UnsignedBit] & ~is_lr;

  wire [15:0] half = offset[1] ? word[31:16] : word[15:0];
  wire [ 7:0] byte_data = offset[0] ? half[15:8] : half[7:0];

  always @* begin
    case (size)
      SizeByte: data = {{24{byte_data[7] & ~zero_ext}}, byte_data};
      SizeHalf: data = {{16{half[15] & ~zero_ext}}, half};
      default:  data = word;
    endcase
  end

endmodule
