-- context 0 is the primary and context 1 a secondary

const
  NWORDS: 1;
  DEPTH: 2;
  BOUND: 6;
  PROGRESS: false;
  VALUES: 2;
  P_OPS: 1;
  S_OPS: 2;
  DMA_OPS: 1;
  ERRORS: 0;
  P_CHOICES: 4 * NWORDS;
  ISSUE_CHOICES: 1 + 14 * NWORDS;
  DMA_CHOICES: 1 + 3 * NWORDS;

type
  ctx_t: 0..1;
  word_t: 0..NWORDS-1;
  lane_t: 0..1;
  bit_t: 0..VALUES-1;
  entry_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  tag_t: 0..DMA_OPS;
  wait_count_t: 0..BOUND;
  bytes_t: array[lane_t] of bit_t;
  strb_t: enum {LANE0, LANE1, FULL};
  kind_t: enum {LOAD, STORE, LR, SC};
  wait_state_t: enum {W_IDLE, W_HOLD, W_RETRY, W_DATA, W_SCWRITE, W_DONE};
  stage_t: enum {RMW_IDLE, RMW_READ, RMW_MERGED};
  writer_t: enum {WR_DRAIN0, WR_DRAIN1, WR_DMA, WR_SCRUB, WR_NONE};
  flags_t: array[ctx_t] of boolean;

  op_t: record
    valid: boolean;
    ctx: ctx_t;
    kind: kind_t;
    word: word_t;
    strb: strb_t;
    value: bit_t;
  end;

  ex2_t: record
    valid: boolean;
    ctx: ctx_t;
    kind: kind_t;
    word: word_t;
    strb: strb_t;
    value: bit_t;
    expect: bytes_t;
    granted: boolean;
    read_ok: boolean;
    ecc: boolean;
  end;

  entry_rec_t: record
    valid: boolean;
    committed: boolean;
    word: word_t;
    strb: strb_t;
    value: bit_t;
    stage: stage_t;
    kept: bytes_t;
  end;

  wait_t: record
    state: wait_state_t;
    kind: kind_t;
    word: word_t;
    strb: strb_t;
    value: bit_t;
    go: boolean;
    sticky: boolean;
  end;

  rmw_t: record
    stage: stage_t;
    kept: bytes_t;
  end;

  scrub_t: record
    valid: boolean;
    word: word_t;
    value: bytes_t;
  end;

  dma_t: record
    valid: boolean;
    write: boolean;
    word: word_t;
    strb: strb_t;
    value: bit_t;
    age: wait_count_t;
    tag: tag_t;
  end;

  resv_t: record
    valid: boolean;
    word: word_t;
  end;

var
  ram: array[word_t] of bytes_t;
  err: array[word_t] of boolean;
  ghost: array[word_t] of bytes_t;
  ex1: op_t;
  ex2: ex2_t;
  wb_valid: boolean;
  wb_ctx: ctx_t;
  wb_wait: boolean;
  wb_store: boolean;
  wb_serial: boolean;
  sb: array[ctx_t] of array[entry_t] of entry_rec_t;
  wt: array[ctx_t] of wait_t;
  drain_age: array[ctx_t] of wait_count_t;
  dma_rmw: rmw_t;
  scrub: scrub_t;
  scrub_cand: scrub_t;
  err_left: 0..ERRORS;
  dma_port: dma_t;
  dma_skid: dma_t;
  dma: dma_t;
  dma_done: tag_t;
  dma_turn: boolean;
  drain_turn: boolean;
  resv: array[ctx_t] of resv_t;
  ghost_link: array[ctx_t] of resv_t;
  retry_age: wait_count_t;
  next_op: op_t;
  ops_left: array[ctx_t] of 0..P_OPS + S_OPS;
  dma_left: 0..DMA_OPS;

-- helpers

function covers(s: strb_t; l: lane_t): boolean;
begin
  return s = FULL | (s = LANE0 & l = 0) | (s = LANE1 & l = 1);
end;

function overlaps(a: strb_t; b: strb_t): boolean;
begin
  return a = FULL | b = FULL | a = b;
end;

function merge(base: bytes_t; s: strb_t; v: bit_t): bytes_t;
var r: bytes_t;
begin
  r := base;
  for l: lane_t do
    if covers(s, l) then
      r[l] := v;
    endif;
  endfor;
  return r;
end;

function used(c: ctx_t): count_t;
var n: count_t;
begin
  n := 0;
  for e: entry_t do
    if sb[c][e].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function uncommitted(c: ctx_t): boolean;
begin
  for e: entry_t do
    if sb[c][e].valid & !sb[c][e].committed then
      return true;
    endif;
  endfor;
  return false;
end;

function committed_any(c: ctx_t): boolean;
begin
  for e: entry_t do
    if sb[c][e].valid & sb[c][e].committed then
      return true;
    endif;
  endfor;
  return false;
end;

-- memory as the context must see it: drained writes, then its own buffered
-- stores oldest first
function own_view(c: ctx_t; w: word_t): bytes_t;
var r: bytes_t;
begin
  r := ghost[w];
  for e: entry_t do
    if sb[c][e].valid & sb[c][e].word = w then
      r := merge(r, sb[c][e].strb, sb[c][e].value);
    endif;
  endfor;
  return r;
end;

function lanes_equal(a: bytes_t; b: bytes_t; s: strb_t): boolean;
begin
  for l: lane_t do
    if covers(s, l) & a[l] != b[l] then
      return false;
    endif;
  endfor;
  return true;
end;

function busy(c: ctx_t): boolean;
begin
  if ex1.valid then
    if ex1.ctx = c then
      return true;
    endif;
  endif;
  if ex2.valid then
    if ex2.ctx = c then
      return true;
    endif;
  endif;
  if wb_valid then
    if wb_ctx = c then
      return true;
    endif;
  endif;
  return wt[c].state != W_IDLE;
end;

function serial_in_flight(c: ctx_t): boolean;
begin
  if ex1.valid then
    if ex1.ctx = c & (ex1.kind = LR | ex1.kind = SC) then
      return true;
    endif;
  endif;
  if ex2.valid then
    if ex2.ctx = c & (ex2.kind = LR | ex2.kind = SC) then
      return true;
    endif;
  endif;
  if wb_valid then
    if wb_ctx = c & wb_serial then
      return true;
    endif;
  endif;
  return false;
end;

function drain_writer(c: ctx_t): writer_t;
begin
  if c = 0 then
    return WR_DRAIN0;
  endif;
  return WR_DRAIN1;
end;

-- an older entry of the context is between its read and its write
function rmw_ahead(c: ctx_t; e: entry_t): boolean;
begin
  for o: entry_t do
    if o < e & sb[c][o].valid & sb[c][o].stage != RMW_IDLE then
      return true;
    endif;
  endfor;
  return false;
end;

function rl_pick(req: flags_t): ctx_t;
begin
  if req[0] then
    return 0;
  endif;
  return 1;
end;

procedure clear_op(var o: op_t);
begin
  o.valid := false;
  undefine o.ctx;
  undefine o.kind;
  undefine o.word;
  undefine o.strb;
  undefine o.value;
end;

procedure clear_wait(c: ctx_t);
begin
  wt[c].state := W_IDLE;
  undefine wt[c].kind;
  undefine wt[c].word;
  undefine wt[c].strb;
  undefine wt[c].value;
  wt[c].go := false;
  wt[c].sticky := false;
end;

procedure clear_rmw(var r: rmw_t);
begin
  r.stage := RMW_IDLE;
  undefine r.kept;
end;

procedure clear_scrub(var x: scrub_t);
begin
  x.valid := false;
  undefine x.word;
  undefine x.value;
end;

procedure clear_entry(var x: entry_rec_t);
begin
  x.valid := false;
  x.committed := false;
  undefine x.word;
  undefine x.strb;
  undefine x.value;
  x.stage := RMW_IDLE;
  undefine x.kept;
end;

procedure clear_dma(var d: dma_t);
begin
  d.valid := false;
  d.write := false;
  undefine d.word;
  undefine d.strb;
  undefine d.value;
  d.age := 0;
  undefine d.tag;
end;

function dma_outstanding(): 0..DMA_OPS + 3;
begin
  return dma_done
    + (dma_port.valid ? 1 : 0)
    + (dma_skid.valid ? 1 : 0)
    + (dma.valid ? 1 : 0);
end;

-- keep the buffer packed, oldest entry first
procedure pack(c: ctx_t);
var k: 0..DEPTH;
var copy: array[entry_t] of entry_rec_t;
begin
  copy := sb[c];
  k := 0;
  for e: entry_t do
    clear_entry(sb[c][e]);
  endfor;
  for e: entry_t do
    if copy[e].valid then
      sb[c][k] := copy[e];
      k := k + 1;
    endif;
  endfor;
end;

-- one clock cycle

procedure cycle(cm: flags_t; kill: flags_t; upset: 0..NWORDS);
var
  ld_req: array[ctx_t] of boolean;
  rl_req: array[ctx_t] of boolean;
  wr_req: array[ctx_t] of boolean;
  wr_hold: array[ctx_t] of boolean;
  wr_entry: array[ctx_t] of entry_t;
  wr_strb: array[ctx_t] of strb_t;
  wr_word: array[ctx_t] of word_t;
  wr_value: array[ctx_t] of bit_t;
  wr_sc: array[ctx_t] of boolean;
  wr_phase: array[ctx_t] of boolean;
  found: boolean;
  dma_req: boolean;
  dma_phase: boolean;
  dma_finish: boolean;
  dma_accept: boolean;
  side_req: boolean;
  sec_req: boolean;
  grant_ld: boolean;
  grant_rl: boolean;
  rl_ctx: ctx_t;
  grant_wr: array[ctx_t] of boolean;
  grant_dma: boolean;
  grant_scrub: boolean;
  contend: boolean;
  drain_contend: boolean;
  primary_took: boolean;
  write_word: word_t;
  write_done: boolean;
  writer: writer_t;
  read_done: boolean;
  read_word: word_t;
  read_value: bytes_t;
  read_err: boolean;
  scrub_full: boolean;
  ld_value: bytes_t;
  young: array[ctx_t] of boolean;
  ex1_kill: boolean;
  ex2_kill: boolean;
  hit: boolean;
  full: boolean;
  hit_value: bit_t;
  forward: boolean;
  ex2_wait: boolean;
  push: boolean;
  overlap: boolean;
  done_wr: array[ctx_t] of boolean;
  new_wb_valid: boolean;
  expect: bytes_t;
  cm_now: array[ctx_t] of array[entry_t] of boolean;
  slot: entry_t;
begin
  -- a stored word turns erroneous
  if upset > 0 then
    err[upset - 1] := true;
  endif;

  -- expected value of the load in ex1: drained writes, then the context's own
  -- older stores, the one in ex2 included
  undefine expect;
  if ex1.valid & (ex1.kind = LOAD | ex1.kind = LR) then
    expect := own_view(ex1.ctx, ex1.word);
    if ex2.valid then
      if ex2.ctx = ex1.ctx & ex2.kind = STORE & ex2.word = ex1.word then
        expect := merge(expect, ex2.strb, ex2.value);
      endif;
    endif;
  endif;

  -- flush: kill_all from the environment, kill_young when a load enters its
  -- wait at wb
  for c: ctx_t do
    young[c] := wb_valid & wb_ctx = c & wb_wait & !kill[c];
  endfor;
  ex1_kill := false;
  if ex1.valid then
    ex1_kill := kill[ex1.ctx] | young[ex1.ctx];
  endif;
  ex2_kill := false;
  if ex2.valid then
    ex2_kill := kill[ex2.ctx] | young[ex2.ctx];
  endif;

  -- commit of the oldest uncommitted entry. an operation at wb forces every
  -- older entry of its context to commit, because its packet commits only after
  -- the older packets. the primary issues whole packets and commits at wb
  for c: ctx_t do
    for e: entry_t do
      cm_now[c][e] := sb[c][e].valid & sb[c][e].committed;
    endfor;
    if !kill[c] then
      if wb_valid & wb_ctx = c then
        for e: entry_t do
          if sb[c][e].valid & !sb[c][e].committed then
            if c = 0 | !(wb_store & (e = DEPTH - 1 | !sb[c][(e + 1) % DEPTH].valid)) then
              cm_now[c][e] := true;
            endif;
          endif;
        endfor;
      endif;
      if cm[c] then
        for e: entry_t do
          if sb[c][e].valid & !cm_now[c][e] & (e = 0 | cm_now[c][e-1]) then
            cm_now[c][e] := true;
          endif;
        endfor;
      endif;
    endif;
  endfor;

  -- bank requests
  for c: ctx_t do
    ld_req[c] := false;
    if ex1.valid then
      ld_req[c] := ex1.ctx = c & (ex1.kind = LOAD | ex1.kind = LR);
    endif;
    wr_sc[c] := false;
    if wt[c].state = W_SCWRITE & resv[c].valid then
      wr_sc[c] := resv[c].word = wt[c].word;
    endif;
    wr_req[c] := false;
    wr_hold[c] := false;
    wr_phase[c] := false;
    wr_entry[c] := 0;
    undefine wr_word[c];
    undefine wr_strb[c];
    undefine wr_value[c];
    if wr_sc[c] then
      wr_req[c] := true;
      wr_phase[c] := true;
      wr_word[c] := wt[c].word;
      wr_strb[c] := FULL;
      wr_value[c] := wt[c].value;
    else
      -- the oldest committed entry that is not merging asks for the bank. an
      -- entry waits while an older one is between its read and its write
      found := false;
      for e: entry_t do
        if !found & sb[c][e].valid & sb[c][e].committed & sb[c][e].stage != RMW_READ
           & !rmw_ahead(c, e) then
          found := true;
          wr_req[c] := true;
          wr_entry[c] := e;
          wr_word[c] := sb[c][e].word;
          wr_strb[c] := sb[c][e].strb;
          wr_value[c] := sb[c][e].value;
          wr_phase[c] := sb[c][e].strb = FULL | sb[c][e].stage = RMW_MERGED;
        endif;
      endfor;
      -- the primary keeps its bank while it merges, so that no writer below it
      -- can restart its read-modify-write
      if !found & c = 0 & sb[c][0].valid & sb[c][0].stage = RMW_READ then
        wr_req[c] := true;
        wr_hold[c] := true;
      endif;
    endif;
    done_wr[c] := false;
    grant_wr[c] := false;
  endfor;
  rl_req[0] := wt[0].state = W_RETRY;
  rl_req[1] := wt[1].state = W_RETRY & !rl_req[0];
  dma_req := false;
  dma_phase := false;
  if dma.valid then
    dma_req := !(dma.write & dma.strb != FULL & dma_rmw.stage = RMW_READ);
    dma_phase := dma.write & (dma.strb = FULL | dma_rmw.stage = RMW_MERGED);
  endif;
  side_req := dma_req | scrub.valid;

  -- arbitration in the order of the rtl. the scrub has the dma rank and goes
  -- when the dma request register does not want the bank
  grant_ld := false;
  grant_rl := false;
  grant_dma := false;
  grant_scrub := false;
  contend := false;
  drain_contend := false;
  undefine rl_ctx;
  sec_req := rl_req[1] | ld_req[1] | wr_req[1];
  if ld_req[0] then
    grant_ld := true;
  elsif rl_req[0] then
    grant_rl := true;
    rl_ctx := 0;
  elsif wr_req[0] then
    grant_wr[0] := true;
  elsif side_req & (dma_turn | !sec_req) then
    if dma_req then
      grant_dma := true;
    else
      grant_scrub := true;
    endif;
    contend := sec_req;
  elsif wr_req[1] & (drain_turn | !(rl_req[1] | ld_req[1])) then
    grant_wr[1] := true;
    contend := side_req;
    drain_contend := rl_req[1] | ld_req[1];
  elsif rl_req[1] then
    grant_rl := true;
    rl_ctx := 1;
    contend := side_req;
    drain_contend := wr_req[1];
  elsif ld_req[1] then
    grant_ld := true;
    contend := side_req;
    drain_contend := wr_req[1];
  endif;
  primary_took := ld_req[0] | rl_req[0] | wr_req[0];

  -- the primary is never held up
  assert (ld_req[0] -> grant_ld) "primary load delayed";
  assert ((wr_req[0] & !ld_req[0] & !rl_req[0]) -> grant_wr[0]) "primary drain delayed";

  -- bank access
  write_done := false;
  writer := WR_NONE;
  read_done := false;
  undefine write_word;
  undefine read_word;
  undefine read_value;
  for c: ctx_t do
    if grant_wr[c] & !wr_hold[c] then
      if wr_phase[c] then
        if wr_sc[c] then
          ram[wr_word[c]] := merge(ram[wr_word[c]], wr_strb[c], wr_value[c]);
        elsif sb[c][wr_entry[c]].stage = RMW_MERGED then
          ram[wr_word[c]] := merge(sb[c][wr_entry[c]].kept, wr_strb[c], wr_value[c]);
        else
          ram[wr_word[c]] := merge(ram[wr_word[c]], wr_strb[c], wr_value[c]);
        endif;
        assert wr_sc[c] | wr_entry[c] = 0 "store drained out of order";
        err[wr_word[c]] := false;
        ghost[wr_word[c]] := merge(ghost[wr_word[c]], wr_strb[c], wr_value[c]);
        write_done := true;
        write_word := wr_word[c];
        writer := drain_writer(c);
        done_wr[c] := true;
        if wr_sc[c] then
          assert ghost_link[c].valid "sc without an intact reservation";
          assert ghost_link[c].word = wr_word[c] "sc with a reservation elsewhere";
        endif;
      else
        read_done := true;
        read_word := wr_word[c];
      endif;
    endif;
  endfor;
  if grant_dma then
    if dma_phase then
      if dma_rmw.stage = RMW_MERGED then
        ram[dma.word] := merge(dma_rmw.kept, dma.strb, dma.value);
      else
        ram[dma.word] := merge(ram[dma.word], dma.strb, dma.value);
      endif;
      err[dma.word] := false;
      ghost[dma.word] := merge(ghost[dma.word], dma.strb, dma.value);
      write_done := true;
      write_word := dma.word;
      writer := WR_DMA;
    else
      read_done := true;
      read_word := dma.word;
    endif;
  endif;
  if grant_scrub then
    assert lanes_equal(scrub.value, ghost[scrub.word], FULL) "scrub wrote a stale value";
    ram[scrub.word] := scrub.value;
    err[scrub.word] := false;
    write_done := true;
    write_word := scrub.word;
    writer := WR_SCRUB;
  endif;
  if grant_ld then
    read_done := true;
    read_word := ex1.word;
  endif;
  if grant_rl then
    read_done := true;
    read_word := wt[rl_ctx].word;
  endif;

  -- a read gives the corrected word, so only the flag tells an error
  read_err := false;
  if read_done then
    read_value := ram[read_word];
    read_err := err[read_word];
  endif;
  undefine ld_value;
  if grant_ld then
    ld_value := read_value;
  endif;

  -- scrub register. the word read in the cycle before is decoded now, and a
  -- write to it in this cycle drops the candidate
  scrub_full := scrub.valid;
  if scrub.valid & write_done & writer != WR_SCRUB & write_word = scrub.word then
    clear_scrub(scrub);
  endif;
  if grant_scrub then
    clear_scrub(scrub);
  endif;
  if scrub_cand.valid & !scrub_full & !(write_done & write_word = scrub_cand.word) then
    scrub := scrub_cand;
  endif;
  clear_scrub(scrub_cand);
  if read_err then
    scrub_cand.valid := true;
    scrub_cand.word := read_word;
    scrub_cand.value := read_value;
  endif;

  -- reservations, set by an lr read without error and cleared by the writes of
  -- other contexts and of dma
  for c: ctx_t do
    if write_done & (writer = WR_DMA | (writer = WR_DRAIN0 & c = 1) | (writer = WR_DRAIN1 & c = 0)) then
      if resv[c].valid then
        if resv[c].word = write_word then
          resv[c].valid := false;
          undefine resv[c].word;
        endif;
      endif;
    endif;
    if write_done & writer != WR_SCRUB & writer != drain_writer(c) then
      if ghost_link[c].valid then
        if ghost_link[c].word = write_word then
          ghost_link[c].valid := false;
          undefine ghost_link[c].word;
        endif;
      endif;
    endif;
  endfor;
  if grant_ld & ex1.kind = LR & !read_err then
    resv[ex1.ctx].valid := true;
    resv[ex1.ctx].word := ex1.word;
    ghost_link[ex1.ctx].valid := true;
    ghost_link[ex1.ctx].word := ex1.word;
  endif;
  if grant_rl then
    if wt[rl_ctx].kind = LR then
      resv[rl_ctx].valid := true;
      resv[rl_ctx].word := wt[rl_ctx].word;
      ghost_link[rl_ctx].valid := true;
      ghost_link[rl_ctx].word := wt[rl_ctx].word;
    endif;
  endif;

  -- read-modify-write state of the drains: read, merge in the next cycle,
  -- write from the cycle after. any write to the word but a scrub in between
  -- sends the entry back to its read
  for c: ctx_t do
    for e: entry_t do
      if sb[c][e].valid & !(done_wr[c] & e = wr_entry[c]) then
        if grant_wr[c] & !wr_hold[c] & !wr_phase[c] & e = wr_entry[c] then
          sb[c][e].stage := RMW_READ;
          sb[c][e].kept := read_value;
        elsif sb[c][e].stage != RMW_IDLE & write_done & writer != WR_SCRUB
              & write_word = sb[c][e].word then
          assert c != 0 "primary read-modify-write restarted";
          sb[c][e].stage := RMW_IDLE;
          undefine sb[c][e].kept;
        elsif sb[c][e].stage = RMW_READ then
          sb[c][e].stage := RMW_MERGED;
        endif;
      endif;
    endfor;
    if !(sb[c][0].valid & sb[c][0].committed) | done_wr[c] then
      drain_age[c] := 0;
    elsif PROGRESS & c = 1 & !primary_took then
      assert drain_age[c] < BOUND "secondary drain starved";
      drain_age[c] := drain_age[c] + 1;
    endif;
  endfor;

  -- the same for the dma request register, which finishes at its write
  dma_finish := grant_dma & (!dma.write | dma_phase);
  if !dma.valid | dma_finish then
    clear_rmw(dma_rmw);
  else
    if grant_dma & !dma_phase then
      dma_rmw.stage := RMW_READ;
      dma_rmw.kept := read_value;
    elsif dma_rmw.stage != RMW_IDLE & write_done & writer != WR_SCRUB
          & write_word = dma.word then
      dma_rmw.stage := RMW_IDLE;
      undefine dma_rmw.kept;
    elsif dma_rmw.stage = RMW_READ then
      dma_rmw.stage := RMW_MERGED;
    endif;
    if PROGRESS & !primary_took then
      assert dma.age < BOUND "dma starved";
      dma.age := dma.age + 1;
    endif;
  endif;
  if contend then
    dma_turn := !(grant_dma | grant_scrub);
  endif;
  if drain_contend then
    drain_turn := !grant_wr[1];
  endif;

  -- dma request and skid registers
  dma_accept := dma_port.valid & !dma_skid.valid;
  if dma_finish then
    assert dma.tag = dma_done "dma out of order";
    dma_done := dma_done + 1;
  endif;
  if !dma.valid | dma_finish then
    if dma_skid.valid then
      dma := dma_skid;
      clear_dma(dma_skid);
    elsif dma_accept then
      dma := dma_port;
      clear_dma(dma_port);
    else
      clear_dma(dma);
    endif;
  elsif dma_accept then
    dma_skid := dma_port;
    clear_dma(dma_port);
  endif;

  -- ex2 answer. a load that read an error waits and is retried, unless every
  -- byte comes from its store buffer
  push := false;
  ex2_wait := false;
  if ex2.valid & (ex2.kind = LOAD | ex2.kind = LR) then
    hit := false;
    full := false;
    undefine hit_value;
    for e: entry_t do
      if sb[ex2.ctx][e].valid then
        if sb[ex2.ctx][e].word = ex2.word & overlaps(sb[ex2.ctx][e].strb, ex2.strb) then
          hit := true;
          full := sb[ex2.ctx][e].strb = FULL | sb[ex2.ctx][e].strb = ex2.strb;
          hit_value := sb[ex2.ctx][e].value;
        endif;
      endif;
    endfor;
    forward := hit & full & ex2.kind = LOAD;
    if forward then
      assert lanes_equal(merge(ex2.expect, FULL, hit_value), ex2.expect, ex2.strb) "forwarded load value";
    elsif !hit & ex2.granted & !ex2.ecc then
      -- the bank was read in ex1
      assert ex2.read_ok "load value from the bank";
    else
      ex2_wait := true;
      assert (ex2.ctx = 0 -> hit | ex2.ecc) "primary load waited without an overlap or an error";
    endif;
  elsif ex2.valid & ex2.kind = SC then
    ex2_wait := true;
  elsif ex2.valid & ex2.kind = STORE then
    push := !ex2_kill;
  endif;

  -- waiting operations
  for c: ctx_t do
    overlap := false;
    for e: entry_t do
      if sb[c][e].valid & cm_now[c][e] & wt[c].state != W_IDLE then
        if sb[c][e].word = wt[c].word & overlaps(sb[c][e].strb, wt[c].strb) then
          overlap := true;
        endif;
      endif;
    endfor;
    if wt[c].state != W_IDLE & !wt[c].sticky & kill[c] then
      clear_wait(c);
    else
      switch wt[c].state
      case W_HOLD:
        if wt[c].go then
          if wt[c].kind != SC & !overlap then
            wt[c].state := W_RETRY;
          elsif wt[c].kind = SC & !committed_any(c) then
            if resv[c].valid & resv[c].word = wt[c].word then
              wt[c].state := W_SCWRITE;
              wt[c].sticky := true;
            else
              wt[c].state := W_DONE;
              resv[c].valid := false;
              undefine resv[c].word;
              ghost_link[c].valid := false;
              undefine ghost_link[c].word;
            endif;
          endif;
        endif;
        wt[c].go := true;
      case W_RETRY:
        if grant_rl & rl_pick(rl_req) = c then
          -- the retry takes the corrected word also when the error is still there
          assert lanes_equal(read_value, own_view(c, wt[c].word), wt[c].strb) "retried load value";
          wt[c].state := W_DATA;
          if c = 1 then
            retry_age := 0;
          endif;
        elsif PROGRESS & c = 1 & !primary_took then
          assert retry_age < BOUND "secondary retry starved";
          retry_age := retry_age + 1;
        endif;
      case W_DATA:
        wt[c].state := W_DONE;
      case W_SCWRITE:
        if done_wr[c] then
          wt[c].state := W_DONE;
        elsif !wr_sc[c] then
          wt[c].state := W_DONE;
        endif;
        if wt[c].state = W_DONE then
          -- every sc clears the reservation
          resv[c].valid := false;
          undefine resv[c].word;
          ghost_link[c].valid := false;
          undefine ghost_link[c].word;
        endif;
      case W_DONE:
        clear_wait(c);
      else
      endswitch;
    endif;
  endfor;

  -- store buffer: commit, kill, drain, then the ex2 store
  for c: ctx_t do
    for e: entry_t do
      if sb[c][e].valid then
        if kill[c] & !cm_now[c][e] then
          clear_entry(sb[c][e]);
        else
          sb[c][e].committed := cm_now[c][e];
        endif;
      endif;
    endfor;
    if done_wr[c] & !wr_sc[c] then
      clear_entry(sb[c][wr_entry[c]]);
    endif;
    pack(c);
  endfor;
  if push then
    assert used(ex2.ctx) < DEPTH "store buffer overflow";
    slot := used(ex2.ctx);
    sb[ex2.ctx][slot].valid := true;
    sb[ex2.ctx][slot].committed := false;
    sb[ex2.ctx][slot].word := ex2.word;
    sb[ex2.ctx][slot].strb := ex2.strb;
    sb[ex2.ctx][slot].value := ex2.value;
    sb[ex2.ctx][slot].stage := RMW_IDLE;
  endif;

  -- a waiting operation starts at the end of ex2
  if ex2_wait & !ex2_kill then
    assert wt[ex2.ctx].state = W_IDLE "second waiting operation";
    wt[ex2.ctx].state := W_HOLD;
    wt[ex2.ctx].kind := ex2.kind;
    wt[ex2.ctx].word := ex2.word;
    wt[ex2.ctx].strb := ex2.strb;
    undefine wt[ex2.ctx].value;
    if ex2.kind = SC then
      wt[ex2.ctx].value := ex2.value;
    endif;
    wt[ex2.ctx].go := false;
    wt[ex2.ctx].sticky := false;
  endif;

  -- advance the pipeline
  new_wb_valid := ex2.valid & !ex2_kill;
  if new_wb_valid then
    wb_ctx := ex2.ctx;
    wb_wait := ex2_wait;
    wb_store := push;
    wb_serial := ex2.kind = LR | ex2.kind = SC;
  else
    undefine wb_ctx;
    wb_wait := false;
    wb_store := false;
    wb_serial := false;
  endif;
  wb_valid := new_wb_valid;
  if ex1.valid & !ex1_kill then
    ex2.valid := true;
    ex2.ctx := ex1.ctx;
    ex2.kind := ex1.kind;
    ex2.word := ex1.word;
    ex2.strb := ex1.strb;
    ex2.granted := grant_ld;
    undefine ex2.value;
    undefine ex2.expect;
    undefine ex2.read_ok;
    undefine ex2.ecc;
    if ex1.kind = STORE | ex1.kind = SC then
      ex2.value := ex1.value;
    else
      ex2.expect := expect;
    endif;
    if grant_ld then
      ex2.read_ok := lanes_equal(ld_value, expect, ex1.strb);
      ex2.ecc := read_err;
    endif;
  else
    ex2.valid := false;
    undefine ex2.ctx;
    undefine ex2.kind;
    undefine ex2.word;
    undefine ex2.strb;
    undefine ex2.value;
    undefine ex2.expect;
    undefine ex2.granted;
    undefine ex2.read_ok;
    undefine ex2.ecc;
  endif;
  ex1 := next_op;
  clear_op(next_op);
end;

-- stores in ex1 and ex2 that have not taken an entry yet
function stores_in_flight(c: ctx_t): count_t;
var n: count_t;
begin
  n := 0;
  if ex1.valid then
    if ex1.ctx = c & ex1.kind = STORE then
      n := n + 1;
    endif;
  endif;
  if ex2.valid then
    if ex2.ctx = c & ex2.kind = STORE then
      n := n + 1;
    endif;
  endif;
  return n;
end;

function may_issue(c: ctx_t; k: kind_t): boolean;
begin
  if wt[c].state != W_IDLE | serial_in_flight(c) then
    return false;
  endif;
  if wb_valid then
    if wb_ctx = c & wb_wait then
      return false;
    endif;
  endif;
  if k = STORE then
    return used(c) + stores_in_flight(c) < DEPTH;
  endif;
  if k = LR | k = SC then
    return !busy(c) & !uncommitted(c);
  endif;
  return true;
end;

procedure reset();
begin
  for w: word_t do
    for l: lane_t do
      ram[w][l] := 0;
      ghost[w][l] := 0;
    endfor;
    err[w] := false;
  endfor;
  clear_op(ex1);
  clear_op(next_op);
  ex2.valid := false;
  wb_valid := false;
  wb_wait := false;
  wb_store := false;
  wb_serial := false;
  for c: ctx_t do
    for e: entry_t do
      clear_entry(sb[c][e]);
    endfor;
    clear_wait(c);
    drain_age[c] := 0;
    resv[c].valid := false;
    ghost_link[c].valid := false;
  endfor;
  clear_rmw(dma_rmw);
  clear_scrub(scrub);
  clear_scrub(scrub_cand);
  err_left := ERRORS;
  clear_dma(dma_port);
  clear_dma(dma_skid);
  clear_dma(dma);
  dma_done := 0;
  dma_turn := true;
  drain_turn := false;
  retry_age := 0;
  ops_left[0] := P_OPS;
  ops_left[1] := S_OPS;
  dma_left := DMA_OPS;
end;

startstate
begin
  reset();
end;

function quiet(): boolean;
begin
  if ex1.valid | ex2.valid | wb_valid | dma_port.valid | dma_skid.valid | dma.valid then
    return false;
  endif;
  if scrub.valid | scrub_cand.valid then
    return false;
  endif;
  for c: ctx_t do
    if wt[c].state != W_IDLE | used(c) > 0 | ops_left[c] > 0 then
      return false;
    endif;
  endfor;
  return dma_left = 0;
end;

-- every scenario ends with all its operations done, and the model starts the
-- next one from reset so that a state with no way forward stands out
rule "restart"
  quiet()
==>
begin
  reset();
end;

-- choices of one cycle: the operation entering ex1, a new dma request, the
-- commit and flush of the environment, and a word that turns erroneous

procedure decode_issue(i: 0..ISSUE_CHOICES-1);
var j: 0..ISSUE_CHOICES;
var t: 0..ISSUE_CHOICES;
begin
  clear_op(next_op);
  if i > 0 then
    next_op.valid := true;
    if i <= P_CHOICES then
      -- the primary loads words and stores the upper lane or whole words
      next_op.ctx := 0;
      j := i - 1;
      next_op.word := j % NWORDS;
      t := j / NWORDS;
      if t = 0 then
        next_op.kind := LOAD;
        next_op.strb := FULL;
      else
        next_op.kind := STORE;
        if t = 3 then
          next_op.strb := FULL;
        else
          next_op.strb := LANE1;
        endif;
        next_op.value := (t + 1) % VALUES;
      endif;
    else
      next_op.ctx := 1;
      j := i - 1 - P_CHOICES;
      next_op.word := j % NWORDS;
      t := j / NWORDS;
      if t = 0 then
        next_op.kind := LOAD;
        next_op.strb := LANE0;
      elsif t = 1 then
        next_op.kind := LOAD;
        next_op.strb := FULL;
      elsif t <= 7 then
        next_op.kind := STORE;
        next_op.value := (t - 2) % VALUES;
        if (t - 2) / 2 = 0 then
          next_op.strb := LANE0;
        elsif (t - 2) / 2 = 1 then
          next_op.strb := LANE1;
        else
          next_op.strb := FULL;
        endif;
      elsif t = 8 then
        next_op.kind := LR;
        next_op.strb := FULL;
      else
        next_op.kind := SC;
        next_op.strb := FULL;
        next_op.value := VALUES - 1;
      endif;
    endif;
  endif;
end;

procedure decode_dma(d: 0..DMA_CHOICES-1);
var t: 0..DMA_CHOICES;
begin
  if d > 0 then
    dma_port.valid := true;
    dma_port.word := (d - 1) % NWORDS;
    t := (d - 1) / NWORDS;
    dma_port.write := t > 0;
    if t = 1 then
      dma_port.strb := LANE0;
    else
      dma_port.strb := FULL;
    endif;
    if t > 0 then
      dma_port.value := VALUES - 1;
    endif;
    dma_port.age := 0;
    dma_port.tag := DMA_OPS - dma_left;
  endif;
end;

function issue_ctx(i: 0..ISSUE_CHOICES-1): ctx_t;
begin
  if i <= P_CHOICES then
    return 0;
  endif;
  return 1;
end;

function issue_kind(i: 0..ISSUE_CHOICES-1): kind_t;
var t: 0..ISSUE_CHOICES;
begin
  if i <= P_CHOICES then
    if (i - 1) / NWORDS = 0 then
      return LOAD;
    endif;
    return STORE;
  endif;
  t := (i - 1 - P_CHOICES) / NWORDS;
  if t <= 1 then
    return LOAD;
  elsif t <= 7 then
    return STORE;
  elsif t = 8 then
    return LR;
  endif;
  return SC;
end;

ruleset i: 0..ISSUE_CHOICES-1; d: 0..DMA_CHOICES-1; e: 0..3; u: 0..NWORDS do
  rule "cycle"
    !quiet()
    & (i = 0 | (ops_left[issue_ctx(i)] > 0 & may_issue(issue_ctx(i), issue_kind(i))))
    & (d = 0 | (!dma_port.valid & dma_left > 0))
    & !(e % 2 = 1 & wt[1].sticky)
    & (u = 0 | err_left > 0)
  ==>
  var cm: flags_t;
  var kill: flags_t;
  begin
    decode_issue(i);
    if i > 0 then
      ops_left[issue_ctx(i)] := ops_left[issue_ctx(i)] - 1;
    endif;
    decode_dma(d);
    if d > 0 then
      dma_left := dma_left - 1;
    endif;
    cm[0] := false;
    cm[1] := e >= 2;
    kill[0] := false;
    kill[1] := e % 2 = 1;
    if u > 0 then
      err_left := err_left - 1;
    endif;
    cycle(cm, kill, u);
  end;
endruleset;

invariant "no write lost"
  forall w: word_t do
    forall l: lane_t do
      ram[w][l] = ghost[w][l]
    endforall
  endforall;

-- every dma request issued is at the port, in a register or done
invariant "dma request lost"
  dma_outstanding() = DMA_OPS - dma_left;

invariant "dma skid ahead of the request register"
  dma_skid.valid -> dma.valid;

-- a scrub writes the value every reader gets, so it clears no reservation
invariant "reservation cleared by a scrub"
  forall c: ctx_t do
    resv[c].valid = ghost_link[c].valid
  endforall;
