// Packet sequence numbers wrap, and at most half of their range is in flight in one context.
// seq is younger than ref_seq when seq - ref_seq, taken modulo the range, lies in the lower half.
function automatic younger;
  input [`DKD_SEQ_W-1:0] seq;
  input [`DKD_SEQ_W-1:0] ref_seq;
  reg [`DKD_SEQ_W-1:0] distance;
  begin
    distance = seq - ref_seq;
    younger  = (distance != {`DKD_SEQ_W{1'b0}}) && (distance <= {1'b1, {(`DKD_SEQ_W - 1) {1'b0}}});
  end
endfunction
