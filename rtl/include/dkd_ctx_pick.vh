// context picks: the primary first, else round robin from a pointer
function automatic [`DKD_NCTX-1:0] round_robin;
  input [`DKD_NCTX-1:0] request;
  input [`DKD_CTX_W-1:0] pointer;
  integer k;
  reg [`DKD_CTX_W-1:0] index;
  reg found;
  begin
    round_robin = {`DKD_NCTX{1'b0}};
    found = 1'b0;
    for (k = 0; k < `DKD_NCTX; k = k + 1) begin
      index = pointer + k[`DKD_CTX_W-1:0];
      if (!found && request[index]) begin
        round_robin[index] = 1'b1;
        found = 1'b1;
      end
    end
  end
endfunction

// the primary, else round robin
function automatic [`DKD_NCTX-1:0] pick;
  input [`DKD_NCTX-1:0] request;
  input [`DKD_NCTX-1:0] primary_mask;
  input [`DKD_CTX_W-1:0] pointer;
  begin
    if ((request & primary_mask) != {`DKD_NCTX{1'b0}}) begin
      pick = request & primary_mask;
    end else begin
      pick = round_robin(request, pointer);
    end
  end
endfunction

function automatic [`DKD_CTX_W-1:0] encode;
  input [`DKD_NCTX-1:0] onehot;
  integer k;
  begin
    encode = {`DKD_CTX_W{1'b0}};
    for (k = 0; k < `DKD_NCTX; k = k + 1) begin
      if (onehot[k]) begin
        encode = k[`DKD_CTX_W-1:0];
      end
    end
  end
endfunction
