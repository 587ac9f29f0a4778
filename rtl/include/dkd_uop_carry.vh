// The uop fields that the operations of a packet position can use. Positions 0 and 1 hold ALU
// operations, position 2 MAC operations with at most a five-bit immediate, and position 3
// load, store, branch and system operations, including the trap pseudo-op.
function automatic [`DKD_UOP_W-1:0] uop_carried;
  input integer pos;
  reg [`DKD_UOP_W-1:0] dropped;
  begin
    dropped = {`DKD_UOP_W{1'b0}};
    if (pos < 3) begin
      dropped[`DKD_UOP_ILL] = 1'b1;
      dropped[`DKD_UOP_SERIAL] = 1'b1;
    end
    if (pos != 2) begin
      dropped[`DKD_UOP_ACC] = {$clog2(`DKD_NACC) {1'b1}};
      dropped[`DKD_UOP_ACC_RE] = 1'b1;
      dropped[`DKD_UOP_ACC_WE] = 1'b1;
    end
    if (pos >= 2) begin
      dropped[`DKD_UOP_IMM_SEL] = 1'b1;
      dropped[`DKD_UOP_PC_SEL]  = 1'b1;
    end
    if (pos == 2) begin
      dropped[`DKD_UOP_IMM] = {{(`DKD_XLEN - 5) {1'b1}}, 5'd0};
    end
    uop_carried = ~dropped;
  end
endfunction
