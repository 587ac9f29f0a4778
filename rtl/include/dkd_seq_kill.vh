// an operation of context ctx and packet seq is killed by a flush of its context
function automatic killed;
  input [`DKD_CTX_W-1:0] ctx;
  input [`DKD_SEQ_W-1:0] seq;
  input [`DKD_NCTX-1:0] kill_all;
  input [`DKD_NCTX-1:0] kill_young;
  input [`DKD_NCTX*`DKD_SEQ_W-1:0] kill_seq;
  begin
    killed = kill_all[ctx] ||
        (kill_young[ctx] && younger(seq, kill_seq[ctx*`DKD_SEQ_W+:`DKD_SEQ_W]));
  end
endfunction
