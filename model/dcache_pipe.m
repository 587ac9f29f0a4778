-- two contexts, two lines of one set and a set of one way, one clock cycle
-- per rule; the axi slave runs between cycles

const
  OPS: 2;
  VALUES: 2;
  NMSHR: 2;
  NEB: 1;
  GROUPS: 2;
  BEATS: 2;

type
  ctx_t: 0..1;
  line_t: 0..1;
  val_t: 0..VALUES-1;
  mshr_t: 0..NMSHR-1;
  eb_t: 0..NEB-1;
  group_t: 0..GROUPS-1;
  beat_t: 0..BEATS;
  src_t: enum {S_NONE, S_LOAD, S_RETRY, S_DRAIN, S_VICTIM};
  wait_state_t: enum {W_IDLE, W_RETRY, W_MSHR};
  drain_state_t: enum {D_READY, D_MSHR};
  mshr_state_t: enum {M_FREE, M_VICTIM, M_READING, M_HOLD, M_READ};
  ar_state_t: enum {AR_NONE, AR_PENDING, AR_SERVED};
  eb_state_t: enum {E_FREE, E_FILL, E_SENT, E_WRITTEN};

  -- the one way: tag and data in ram, valid and dirty in flops
  way_t: record
    valid: boolean;
    dirty: boolean;
    tag: line_t;
    data: val_t;
  end;

  -- port stage c2, fed by the ram read of c1
  c2_t: record
    src: src_t;
    ctx: ctx_t;
    line: line_t;
    mshr: mshr_t;
    group: group_t;
    tag: line_t;
    data: val_t;
    expect: val_t;
  end;

  pending_t: record
    valid: boolean;
    ctx: ctx_t;
    line: line_t;
    value: val_t;
  end;

  wait_t: record
    state: wait_state_t;
    line: line_t;
    mshr: mshr_t;
  end;

  sb_t: record
    valid: boolean;
    state: drain_state_t;
    line: line_t;
    value: val_t;
    mshr: mshr_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    group: group_t;
    eb: eb_t;
  end;

  ar_t: record
    state: ar_state_t;
    line: line_t;
    data: val_t;
    sent: beat_t;
  end;

  eb_rec_t: record
    state: eb_state_t;
    line: line_t;
    data: val_t;
  end;

var
  way: way_t;
  c2: c2_t;
  pw: pending_t;
  wt: array[ctx_t] of wait_t;
  sb: array[ctx_t] of sb_t;
  mshr: array[mshr_t] of mshr_rec_t;
  ar: array[mshr_t] of ar_t;
  eb: array[eb_t] of eb_rec_t;
  mem: array[line_t] of val_t;
  ghost: array[line_t] of val_t;
  ops_left: array[ctx_t] of 0..OPS;

-- helpers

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

-- a store has left its buffer for the ram and not yet written it
function store_in_flight(): boolean;
begin
  return pw.valid | c2.src = S_DRAIN;
end;

function busy(c: ctx_t): boolean;
begin
  if c2.src = S_LOAD | c2.src = S_RETRY then
    if c2.ctx = c then
      return true;
    endif;
  endif;
  return wt[c].state != W_IDLE;
end;

-- a load sees its own buffered store first
function view(c: ctx_t; l: line_t): val_t;
begin
  if sb[c].valid then
    if sb[c].line = l then
      return sb[c].value;
    endif;
  endif;
  return ghost[l];
end;

function quiet(): boolean;
begin
  if c2.src != S_NONE | pw.valid then
    return false;
  endif;
  for c: ctx_t do
    if wt[c].state != W_IDLE | sb[c].valid | ops_left[c] > 0 then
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

-- ways a beat can take: one per served read with beats left, or none
function beat_ok(b: 0..NMSHR): boolean;
begin
  if b = NMSHR then
    return true;
  endif;
  return ar[b].state = AR_SERVED & ar[b].sent < BEATS;
end;

-- queue requesters in c1: 0..1 wait units, 2..3 drains, 4.. victims
function queue_req(q: 0..3+NMSHR): boolean;
begin
  if q <= 1 then
    -- a waiting load retries only once no own buffered store overlaps it
    return wt[q].state = W_RETRY & !(sb[q].valid & sb[q].line = wt[q].line);
  elsif q <= 3 then
    return sb[q-2].valid & sb[q-2].state = D_READY & !store_in_flight();
  endif;
  return mshr[q-4].state = M_VICTIM & !store_in_flight()
         & (mshr[q-4].group != 0 | free_eb() < NEB);
end;

function queue_any(): boolean;
begin
  for q: 0..3+NMSHR do
    if queue_req(q) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure clear_c2();
begin
  c2.src := S_NONE;
  undefine c2.ctx;
  undefine c2.line;
  undefine c2.mshr;
  undefine c2.group;
  undefine c2.tag;
  undefine c2.data;
  undefine c2.expect;
end;

procedure clear_wait(c: ctx_t);
begin
  wt[c].state := W_IDLE;
  undefine wt[c].line;
  undefine wt[c].mshr;
end;

procedure clear_sb(c: ctx_t);
begin
  sb[c].valid := false;
  sb[c].state := D_READY;
  undefine sb[c].line;
  undefine sb[c].value;
  undefine sb[c].mshr;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := M_FREE;
  undefine mshr[m].line;
  undefine mshr[m].group;
  undefine mshr[m].eb;
end;

procedure clear_pw();
begin
  pw.valid := false;
  undefine pw.ctx;
  undefine pw.line;
  undefine pw.value;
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
end;

procedure reset();
begin
  way.valid := false;
  way.dirty := false;
  undefine way.tag;
  undefine way.data;
  clear_c2();
  clear_pw();
  for c: ctx_t do
    clear_wait(c);
    clear_sb(c);
    ops_left[c] := OPS;
  endfor;
  for m: mshr_t do
    clear_mshr(m);
    clear_ar(m);
  endfor;
  for e: eb_t do
    clear_eb(e);
  endfor;
  for l: line_t do
    mem[l] := 0;
    ghost[l] := 0;
  endfor;
end;

-- c2 miss: join the line's mshr unless it finishes in this cycle, take a
-- free mshr when the set has none, or retry; returns NMSHR to retry
function miss(l: line_t; finishing: 0..NMSHR): 0..NMSHR;
var m: 0..NMSHR;
begin
  m := mshr_of(l);
  if m < NMSHR then
    if m = finishing then
      return NMSHR;
    endif;
    return m;
  endif;
  if set_busy() then
    return NMSHR;
  endif;
  m := free_mshr();
  if m < NMSHR then
    mshr[m].state := M_VICTIM;
    mshr[m].line := l;
    mshr[m].group := 0;
    undefine mshr[m].eb;
  endif;
  return m;
end;

-- one clock cycle
--   i: 0 nothing enters ex1, 1..2 a load of context i-1 to line 0 or 1 by
--      j, 3..4 a store of context i-3
--   j: line and value of the new operation
--   b: the read id whose beat arrives, NMSHR for none
--   q: the queue requester that c1 grants when the port is free to it

procedure cycle(i: 0..4; j: 0..3; b: 0..NMSHR; q: 0..4+NMSHR);
var
  finishing: 0..NMSHR;
  m: 0..NMSHR;
  e: 0..NEB;
  c: ctx_t;
  l: line_t;
  hit: boolean;
  port: boolean;
  next: c2_t;
  pw_now: pending_t;
  wt_now: array[ctx_t] of wait_t;
  sb_now: array[ctx_t] of sb_t;
  granted: boolean;
begin
  granted := false;
  if q < 4 + NMSHR then
    granted := queue_req(q);
  endif;

  -- registered state as c1 sees it in this cycle
  pw_now := pw;
  wt_now := wt;
  sb_now := sb;

  finishing := NMSHR;
  if b < NMSHR then
    if ar[b].sent + 1 = BEATS then
      finishing := b;
    endif;
  endif;
  port := false;
  next.src := S_NONE;

  -- c2: compare with the flops as they are in this cycle
  switch c2.src
  case S_LOAD, S_RETRY:
    c := c2.ctx;
    l := c2.line;
    hit := way.valid & c2.tag = l;
    if sb[c].valid & sb[c].line = l & c2.src = S_LOAD then
      -- forwarded from the own store buffer in ex2
      clear_wait(c);
    elsif hit then
      assert c2.data = c2.expect "load value";
      clear_wait(c);
    else
      m := miss(l, finishing);
      wt[c].line := l;
      if m < NMSHR then
        wt[c].state := W_MSHR;
        wt[c].mshr := m;
      else
        wt[c].state := W_RETRY;
        undefine wt[c].mshr;
      endif;
    endif;
  case S_DRAIN:
    c := c2.ctx;
    l := c2.line;
    hit := way.valid & c2.tag = l;
    if hit then
      if pw.valid then
        error "second store in flight";
      endif;
      pw.valid := true;
      pw.ctx := c;
      pw.line := l;
      pw.value := sb[c].value;
    else
      m := miss(l, finishing);
      if m < NMSHR then
        sb[c].state := D_MSHR;
        sb[c].mshr := m;
      endif;
    endif;
  case S_VICTIM:
    m := c2.mshr;
    e := mshr[m].eb;
    eb[e].data := c2.data;
    if c2.group = GROUPS - 1 then
      eb[e].state := E_SENT;
      mshr[m].state := M_HOLD;
      undefine mshr[m].group;
      undefine mshr[m].eb;
    endif;
  endswitch;

  -- c1: a beat, then the pending store write, then the ex1 load, then the
  -- queue
  if b < NMSHR then
    port := true;
    m := b;
    if mshr[m].state != M_READ then
      error "beat for an mshr that is not reading";
    endif;
    if way.valid then
      error "beat written into a valid way";
    endif;
    ar[m].sent := ar[m].sent + 1;
    way.data := ar[m].data;
    if ar[m].sent = BEATS then
      assert ar[m].data = ghost[mshr[m].line] "refill value";
      way.valid := true;
      way.dirty := false;
      way.tag := mshr[m].line;
      for d: ctx_t do
        if wt_now[d].state = W_MSHR then
          if wt_now[d].mshr = m then
            wt[d].state := W_RETRY;
            undefine wt[d].mshr;
          endif;
        endif;
        if sb_now[d].valid & sb_now[d].state = D_MSHR then
          if sb_now[d].mshr = m then
            sb[d].state := D_READY;
            undefine sb[d].mshr;
          endif;
        endif;
      endfor;
      clear_mshr(m);
      clear_ar(m);
    endif;
  elsif pw_now.valid then
    port := true;
    if !way.valid | way.tag != pw_now.line then
      error "store written into a line it did not look up";
    endif;
    way.data := pw_now.value;
    way.dirty := true;
    ghost[pw_now.line] := pw_now.value;
    clear_sb(pw_now.ctx);
    clear_pw();
  endif;

  if i >= 1 & i <= 2 then
    c := i - 1;
    l := j % 2;
    if port then
      -- lost the port, the load waits at wb and retries
      wt[c].state := W_RETRY;
      wt[c].line := l;
    else
      port := true;
      next.src := S_LOAD;
      next.ctx := c;
      next.line := l;
      if !isundefined(way.tag) then
        next.tag := way.tag;
      endif;
      if !isundefined(way.data) then
        next.data := way.data;
      endif;
      next.expect := view(c, l);
    endif;
  elsif i >= 3 then
    c := i - 3;
    sb[c].valid := true;
    sb[c].state := D_READY;
    sb[c].line := j % 2;
    sb[c].value := j / 2;
  endif;

  if !port & q < 4 + NMSHR then
    if granted then
      port := true;
      if q <= 1 then
        next.src := S_RETRY;
        next.ctx := q;
        next.line := wt[q].line;
        if !isundefined(way.tag) then
          next.tag := way.tag;
        endif;
        if !isundefined(way.data) then
          next.data := way.data;
        endif;
        next.expect := view(q, wt[q].line);
        clear_wait(q);
        wt[q].state := W_IDLE;
      elsif q <= 3 then
        next.src := S_DRAIN;
        next.ctx := q - 2;
        next.line := sb[q-2].line;
        if !isundefined(way.tag) then
          next.tag := way.tag;
        endif;
        if !isundefined(way.data) then
          next.data := way.data;
        endif;
      else
        m := q - 4;
        if mshr[m].group = 0 then
          -- the victim's flops are sampled and cleared at its first read
          if way.valid & way.dirty then
            e := free_eb();
            eb[e].state := E_FILL;
            eb[e].line := way.tag;
            mshr[m].eb := e;
            next.src := S_VICTIM;
            next.mshr := m;
            next.group := 0;
            if !isundefined(way.data) then
              next.data := way.data;
            endif;
            mshr[m].group := 1;
          else
            mshr[m].state := M_HOLD;
            undefine mshr[m].group;
          endif;
          way.valid := false;
          way.dirty := false;
        else
          next.src := S_VICTIM;
          next.mshr := m;
          next.group := mshr[m].group;
          if !isundefined(way.data) then
            next.data := way.data;
          endif;
          if mshr[m].group = GROUPS - 1 then
            mshr[m].state := M_READING;
          else
            mshr[m].group := mshr[m].group + 1;
          endif;
        endif;
      endif;
    endif;
  endif;

  c2 := next;
  if c2.src = S_NONE then
    clear_c2();
  endif;
end;

startstate "reset"
  reset();
end;

ruleset i: 0..4; j: 0..3; b: 0..NMSHR; q: 0..4+NMSHR do
  rule "cycle"
    !quiet()
    & (i = 0 | (ops_left[(i - 1) % 2] > 0))
    & (i < 1 | i > 2 | (!busy(i - 1) & j < 2))
    & (i < 3 | (!sb[i - 3].valid & !busy(i - 3)))
    & (i < 3 | j < 2 * VALUES)
    & (i != 0 | j = 0)
    & beat_ok(b)
    & ((q = 4 + NMSHR & !queue_any()) | (q < 4 + NMSHR & queue_req(q)))
  ==>
  begin
    if i > 0 then
      ops_left[(i - 1) % 2] := ops_left[(i - 1) % 2] - 1;
    endif;
    cycle(i, j, b, q);
  end;
endruleset;

-- mshr sends its read once no write-back of the line is unanswered

ruleset m: mshr_t do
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

  rule "memory reads"
    ar[m].state = AR_PENDING
  ==>
  begin
    ar[m].state := AR_SERVED;
    ar[m].data := mem[ar[m].line];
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

  rule "write response"
    eb[e].state = E_WRITTEN
  ==>
  begin
    clear_eb(e);
  end;
endruleset;

rule "restart"
  quiet()
==>
begin
  reset();
end;

invariant "one mshr per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE)
    -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "valid line holds the ghost"
  way.valid -> way.data = ghost[way.tag];

invariant "dirty only when valid"
  way.dirty -> way.valid;

invariant "memory holds the ghost"
  forall l: line_t do
    (!(way.valid & way.tag = l & way.dirty) & !eb_holds(l)
     & !(pw.valid & pw.line = l))
    -> mem[l] = ghost[l]
  endforall;
