-- two contexts, two lines of one set and a cache of one way, so that the
-- lines evict each other

const
  OPS: 2;
  VALUES: 2;
  BEATS: 2;
  NMSHR: 2;
  NEB: 2;
  READ_ERR: false;
  WRITE_ERR: false;
  CMO: true;
  SC_OPS: true;

type
  ctx_t: 0..1;
  line_t: 0..1;
  val_t: 0..VALUES-1;
  mshr_t: 0..NMSHR-1;
  eb_t: 0..NEB-1;
  beat_t: 0..BEATS;
  owner_t: 0..2;
  kind_t: enum {K_LOAD, K_LR, K_SC, K_CLEAN, K_FLUSH, K_INVAL, K_FENCE};
  ctx_state_t: enum {C_IDLE, C_REQ, C_WAIT, C_HELD};
  drain_state_t: enum {D_READY, D_WAIT};
  mshr_state_t: enum {M_FREE, M_EVICT, M_HOLD, M_READ};
  ar_state_t: enum {AR_NONE, AR_PENDING, AR_SERVED};
  eb_state_t: enum {E_FREE, E_SENT, E_WRITTEN};

  line_rec_t: record
    valid: boolean;
    dirty: boolean;
    line: line_t;
    data: val_t;
  end;

  ctx_rec_t: record
    state: ctx_state_t;
    kind: kind_t;
    line: line_t;
    value: val_t;
    mshr: mshr_t;
    err: boolean;
  end;

  sb_rec_t: record
    valid: boolean;
    state: drain_state_t;
    line: line_t;
    value: val_t;
    mshr: mshr_t;
    err: boolean;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    err: boolean;
    beats: beat_t;
  end;

  ar_rec_t: record
    state: ar_state_t;
    line: line_t;
    data: val_t;
    sent: beat_t;
  end;

  eb_rec_t: record
    state: eb_state_t;
    line: line_t;
    data: val_t;
    owner: owner_t;
  end;

  resv_rec_t: record
    valid: boolean;
    armed: boolean;
    line: line_t;
    ghost: boolean;
  end;

  clean_rec_t: record
    valid: boolean;
    value: val_t;
  end;

var
  cache: line_rec_t;
  mem: array[line_t] of val_t;
  ghost: array[line_t] of val_t;
  cx: array[ctx_t] of ctx_rec_t;
  sb: array[ctx_t] of sb_rec_t;
  mshr: array[mshr_t] of mshr_rec_t;
  ar: array[mshr_t] of ar_rec_t;
  eb: array[eb_t] of eb_rec_t;
  resv: array[ctx_t] of resv_rec_t;
  cleaned: array[ctx_t] of array[line_t] of clean_rec_t;
  ops_left: array[ctx_t] of 0..OPS;
  buserr: boolean;
  lost: array[line_t] of boolean;

-- helpers

function hit(l: line_t): boolean;
begin
  if cache.valid then
    return cache.line = l;
  endif;
  return false;
end;

function mshr_of(l: line_t): 0..NMSHR;
begin
  for m: mshr_t do
    if mshr[m].state != M_FREE then
      if mshr[m].line = l then
        return m;
      endif;
    endif;
  endfor;
  return NMSHR;
end;

-- every line maps to the one set, and a set has at most one mshr
function set_busy(): boolean;
begin
  for m: mshr_t do
    if mshr[m].state != M_FREE then
      return true;
    endif;
  endfor;
  return false;
end;

function free_mshr(): 0..NMSHR;
begin
  for m: mshr_t do
    if mshr[m].state = M_FREE & ar[m].state = AR_NONE then
      return m;
    endif;
  endfor;
  return NMSHR;
end;

function free_eb(): 0..NEB;
begin
  for e: eb_t do
    if eb[e].state = E_FREE then
      return e;
    endif;
  endfor;
  return NEB;
end;

function eb_holds(l: line_t): boolean;
begin
  for e: eb_t do
    if eb[e].state != E_FREE then
      if eb[e].line = l then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function owns_writeback(c: ctx_t): boolean;
begin
  for e: eb_t do
    if eb[e].state != E_FREE then
      if eb[e].owner = c then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- what memory holds once every write-back in flight for the line is answered
function settled(l: line_t): val_t;
begin
  for e: eb_t do
    if eb[e].state = E_SENT then
      if eb[e].line = l then
        return eb[e].data;
      endif;
    endif;
  endfor;
  return mem[l];
end;

function quiet(): boolean;
begin
  for c: ctx_t do
    if cx[c].state != C_IDLE | sb[c].valid | ops_left[c] > 0 then
      return false;
    endif;
  endfor;
  for m: mshr_t do
    if mshr[m].state != M_FREE | ar[m].state != AR_NONE then
      return false;
    endif;
  endfor;
  for e: eb_t do
    if eb[e].state != E_FREE then
      return false;
    endif;
  endfor;
  return true;
end;

procedure clear_ctx(c: ctx_t);
begin
  cx[c].state := C_IDLE;
  undefine cx[c].kind;
  undefine cx[c].line;
  undefine cx[c].value;
  undefine cx[c].mshr;
  cx[c].err := false;
end;

procedure clear_sb(c: ctx_t);
begin
  sb[c].valid := false;
  sb[c].state := D_READY;
  undefine sb[c].line;
  undefine sb[c].value;
  undefine sb[c].mshr;
  sb[c].err := false;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := M_FREE;
  undefine mshr[m].line;
  mshr[m].err := false;
  mshr[m].beats := 0;
end;

procedure clear_ar(m: mshr_t);
begin
  ar[m].state := AR_NONE;
  undefine ar[m].line;
  undefine ar[m].data;
  ar[m].sent := 0;
end;

procedure clear_eb(e: eb_t);
begin
  eb[e].state := E_FREE;
  undefine eb[e].line;
  undefine eb[e].data;
  undefine eb[e].owner;
end;

procedure clear_resv(c: ctx_t);
begin
  resv[c].valid := false;
  resv[c].armed := false;
  undefine resv[c].line;
  resv[c].ghost := false;
end;

procedure reset();
begin
  cache.valid := false;
  cache.dirty := false;
  undefine cache.line;
  undefine cache.data;
  for l: line_t do
    mem[l] := 0;
    ghost[l] := 0;
  endfor;
  for c: ctx_t do
    clear_ctx(c);
    clear_sb(c);
    clear_resv(c);
    for l: line_t do
      cleaned[c][l].valid := false;
      undefine cleaned[c][l].value;
    endfor;
    ops_left[c] := OPS;
  endfor;
  for l: line_t do
    lost[l] := false;
  endfor;
  for m: mshr_t do
    clear_mshr(m);
    clear_ar(m);
  endfor;
  for e: eb_t do
    clear_eb(e);
  endfor;
  buserr := false;
end;

-- a store, sc or refill changed what a line holds
procedure written(c: owner_t; l: line_t);
begin
  for d: ctx_t do
    if d != c & !isundefined(resv[d].line) then
      if resv[d].line = l then
        resv[d].ghost := false;
        resv[d].armed := false;
        resv[d].valid := false;
      endif;
    endif;
    if cleaned[d][l].valid then
      cleaned[d][l].valid := false;
      undefine cleaned[d][l].value;
    endif;
  endfor;
end;

-- a miss joins the line's mshr, takes a free one, or is retried later
-- (returns NMSHR when it must retry)
function miss(l: line_t): 0..NMSHR;
var m: 0..NMSHR;
begin
  m := mshr_of(l);
  if m < NMSHR then
    return m;
  endif;
  if set_busy() then
    return NMSHR;
  endif;
  m := free_mshr();
  if m = NMSHR then
    return NMSHR;
  endif;
  mshr[m].state := M_EVICT;
  mshr[m].line := l;
  mshr[m].err := false;
  mshr[m].beats := 0;
  return m;
end;

startstate "reset"
  reset();
end;

-- environment: a context issues an operation

ruleset c: ctx_t; k: kind_t; l: line_t; v: val_t do
  rule "issue"
    cx[c].state = C_IDLE & ops_left[c] > 0
    & (k = K_SC | v = 0)
    & (SC_OPS | (k != K_LR & k != K_SC))
    & (CMO | (k != K_CLEAN & k != K_FLUSH & k != K_INVAL))
  ==>
  begin
    ops_left[c] := ops_left[c] - 1;
    cx[c].state := C_REQ;
    cx[c].kind := k;
    cx[c].line := l;
    cx[c].value := v;
    cx[c].err := false;
    if k = K_FENCE then
      undefine cx[c].line;
    endif;
    if k != K_SC then
      undefine cx[c].value;
    endif;
  end;
endruleset;

ruleset c: ctx_t; l: line_t; v: val_t do
  rule "store enters the buffer"
    cx[c].state = C_IDLE & ops_left[c] > 0 & !sb[c].valid
  ==>
  begin
    ops_left[c] := ops_left[c] - 1;
    sb[c].valid := true;
    sb[c].state := D_READY;
    sb[c].line := l;
    sb[c].value := v;
    sb[c].err := false;
  end;
endruleset;

-- loads and lr

ruleset c: ctx_t do
  rule "load forwarded"
    cx[c].state = C_REQ & (cx[c].kind = K_LOAD) & sb[c].valid
    & sb[c].line = cx[c].line
  ==>
  begin
    clear_ctx(c);
  end;

  rule "load lookup"
    cx[c].state = C_REQ & (cx[c].kind = K_LOAD | cx[c].kind = K_LR)
    & !(sb[c].valid & sb[c].line = cx[c].line)
  ==>
  var m: 0..NMSHR;
  begin
    if hit(cx[c].line) then
      assert cache.data = ghost[cx[c].line] | lost[cx[c].line] "load value";
      if cx[c].kind = K_LR then
        cx[c].state := C_HELD;
        resv[c].valid := false;
        resv[c].armed := true;
        resv[c].line := cx[c].line;
        resv[c].ghost := true;
      else
        clear_ctx(c);
      endif;
    else
      m := miss(cx[c].line);
      if m < NMSHR then
        cx[c].state := C_WAIT;
        cx[c].mshr := m;
      endif;
    endif;
  end;

  -- lr reads first and arms its reservation, and the reservation holds only
  -- when its packet commits with no write from another context in between
  rule "lr commits"
    cx[c].state = C_HELD
  ==>
  begin
    resv[c].valid := resv[c].armed;
    clear_ctx(c);
  end;

  rule "lr flushed"
    cx[c].state = C_HELD
  ==>
  begin
    clear_resv(c);
    clear_ctx(c);
  end;
endruleset;

-- store-buffer drain

ruleset c: ctx_t do
  rule "drain"
    sb[c].valid & sb[c].state = D_READY
  ==>
  var m: 0..NMSHR;
  begin
    if hit(sb[c].line) then
      cache.data := sb[c].value;
      cache.dirty := true;
      ghost[sb[c].line] := sb[c].value;
      written(c, sb[c].line);
      clear_sb(c);
    else
      m := miss(sb[c].line);
      if m < NMSHR then
        sb[c].state := D_WAIT;
        sb[c].mshr := m;
      endif;
    endif;
  end;

  -- a drain whose refill failed is dropped and reported
  rule "drain dropped"
    sb[c].valid & sb[c].state = D_READY & sb[c].err
  ==>
  begin
    buserr := true;
    clear_sb(c);
  end;
endruleset;

-- sc

ruleset c: ctx_t do
  rule "sc"
    cx[c].state = C_REQ & cx[c].kind = K_SC & !sb[c].valid
  ==>
  var ok: boolean;
  var m: 0..NMSHR;
  begin
    ok := resv[c].valid;
    if ok then
      ok := resv[c].line = cx[c].line;
    endif;
    if !ok then
      clear_resv(c);
      clear_ctx(c);
    elsif hit(cx[c].line) then
      assert resv[c].ghost "sc wrote after another context's write";
      cache.data := cx[c].value;
      cache.dirty := true;
      ghost[cx[c].line] := cx[c].value;
      written(c, cx[c].line);
      clear_resv(c);
      clear_ctx(c);
    else
      m := miss(cx[c].line);
      if m < NMSHR then
        cx[c].state := C_WAIT;
        cx[c].mshr := m;
      endif;
    endif;
  end;
endruleset;

-- cache maintenance by address and fence

ruleset c: ctx_t do
  rule "cmo"
    cx[c].state = C_REQ & !sb[c].valid
    & (cx[c].kind = K_CLEAN | cx[c].kind = K_FLUSH | cx[c].kind = K_INVAL)
  ==>
  var m: 0..NMSHR;
  var e: 0..NEB;
  var l: line_t;
  begin
    l := cx[c].line;
    m := mshr_of(l);
    e := free_eb();
    if m < NMSHR then
      -- the line is being filled, wait for it
      cx[c].state := C_WAIT;
      cx[c].mshr := m;
    elsif eb_holds(l) then
      -- a second write-back of the line could pass the first one on axi
    elsif !hit(l) then
      clear_ctx(c);
    elsif cx[c].kind = K_INVAL then
      if cache.dirty then
        ghost[l] := settled(l);
        written(2, l);
      endif;
      cache.valid := false;
      cache.dirty := false;
      undefine cache.line;
      undefine cache.data;
      clear_ctx(c);
    elsif !cache.dirty then
      if cx[c].kind = K_FLUSH then
        cache.valid := false;
        undefine cache.line;
        undefine cache.data;
      endif;
      cleaned[c][l].valid := true;
      cleaned[c][l].value := ghost[l];
      clear_ctx(c);
    elsif e < NEB then
      eb[e].state := E_SENT;
      eb[e].line := l;
      eb[e].data := cache.data;
      eb[e].owner := c;
      cache.dirty := false;
      if cx[c].kind = K_FLUSH then
        cache.valid := false;
        undefine cache.line;
        undefine cache.data;
      endif;
      cleaned[c][l].valid := true;
      cleaned[c][l].value := ghost[l];
      clear_ctx(c);
    endif;
  end;

  rule "fence"
    cx[c].state = C_REQ & cx[c].kind = K_FENCE & !sb[c].valid
    & !owns_writeback(c)
  ==>
  begin
    for l: line_t do
      if cleaned[c][l].valid then
        assert lost[l] | mem[l] = cleaned[c][l].value "fence before the clean landed";
        cleaned[c][l].valid := false;
        undefine cleaned[c][l].value;
      endif;
    endfor;
    clear_ctx(c);
  end;
endruleset;

-- mshr: victim, then the wait for write-backs of the line, then the read

ruleset m: mshr_t do
  rule "victim"
    mshr[m].state = M_EVICT
    & (!cache.valid | !cache.dirty | (free_eb() < NEB & !eb_holds(cache.line)))
  ==>
  var e: 0..NEB;
  begin
    if cache.valid & cache.dirty then
      e := free_eb();
      eb[e].state := E_SENT;
      eb[e].line := cache.line;
      eb[e].data := cache.data;
      eb[e].owner := 2;
    endif;
    cache.valid := false;
    cache.dirty := false;
    undefine cache.line;
    undefine cache.data;
    mshr[m].state := M_HOLD;
  end;

  rule "read address"
    mshr[m].state = M_HOLD & !eb_holds(mshr[m].line)
  ==>
  begin
    if ar[m].state != AR_NONE then
      error "read id reused before its last beat";
    endif;
    mshr[m].state := M_READ;
    ar[m].state := AR_PENDING;
    ar[m].line := mshr[m].line;
    ar[m].sent := 0;
  end;
endruleset;

-- axi slave: reads and writes of different ids in any order

ruleset m: mshr_t do
  rule "memory reads"
    ar[m].state = AR_PENDING
  ==>
  begin
    ar[m].state := AR_SERVED;
    ar[m].data := mem[ar[m].line];
  end;
endruleset;

ruleset m: mshr_t; err: boolean do
  rule "read beat"
    ar[m].state = AR_SERVED & (READ_ERR | !err)
  ==>
  var last: boolean;
  var l: line_t;
  begin
    ar[m].sent := ar[m].sent + 1;
    last := ar[m].sent = BEATS;

    -- the cache side
    if mshr[m].state != M_READ then
      error "read beat for an mshr that is not reading";
    endif;
    l := mshr[m].line;
    if ar[m].line != l then
      error "read beat for another line";
    endif;
    mshr[m].err := mshr[m].err | err;
    mshr[m].beats := mshr[m].beats + 1;
    if last then
      if !mshr[m].err then
        assert ar[m].data = ghost[l] | lost[l] "refill value";
        if cache.valid then
          error "refill of a way that is valid";
        endif;
        cache.valid := true;
        cache.dirty := false;
        cache.line := l;
        cache.data := ar[m].data;
      endif;
      for c: ctx_t do
        if cx[c].state = C_WAIT then
          if cx[c].mshr = m then
            cx[c].state := C_REQ;
            undefine cx[c].mshr;
            if mshr[m].err & (cx[c].kind = K_LOAD | cx[c].kind = K_LR) then
              -- precise load fault
              clear_ctx(c);
            elsif mshr[m].err & cx[c].kind = K_SC then
              clear_resv(c);
              clear_ctx(c);
            endif;
          endif;
        endif;
        if sb[c].valid & sb[c].state = D_WAIT then
          if sb[c].mshr = m then
            sb[c].state := D_READY;
            undefine sb[c].mshr;
            sb[c].err := mshr[m].err;
          endif;
        endif;
      endfor;
      clear_mshr(m);
      clear_ar(m);
    endif;
  end;
endruleset;

ruleset e: eb_t do
  rule "memory writes"
    eb[e].state = E_SENT
  ==>
  begin
    mem[eb[e].line] := eb[e].data;
    eb[e].state := E_WRITTEN;
  end;
endruleset;

ruleset e: eb_t; err: boolean do
  rule "write response"
    eb[e].state = E_WRITTEN & (WRITE_ERR | !err)
  ==>
  begin
    if eb[e].state != E_WRITTEN then
      error "write response for an entry not sent";
    endif;
    if err then
      -- the write was dropped by the slave, memory keeps its old value
      buserr := true;
      lost[eb[e].line] := true;
    endif;
    clear_eb(e);
  end;
endruleset;

rule "restart"
  quiet()
==>
begin
  reset();
end;

-- ownership and data

invariant "one mshr per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE)
    -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "line not both cached and being filled"
  forall m: mshr_t do
    (mshr[m].state = M_READ & cache.valid) -> cache.line != mshr[m].line
  endforall;

invariant "one write-back per line in flight"
  forall a: eb_t do forall b: eb_t do
    (a != b & eb[a].state != E_FREE & eb[b].state != E_FREE)
    -> eb[a].line != eb[b].line
  endforall endforall;

invariant "clean line matches the ghost"
  cache.valid -> (cache.dirty | cache.data = ghost[cache.line] | lost[cache.line]);

invariant "dirty line holds the ghost"
  (cache.valid & cache.dirty) -> (cache.data = ghost[cache.line] | lost[cache.line]);

invariant "memory holds the ghost"
  forall l: line_t do
    (!hit(l) & !eb_holds(l) & !lost[l]) -> (mem[l] = ghost[l])
  endforall;
