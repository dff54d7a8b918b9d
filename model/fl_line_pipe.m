-- one tag pipe, cycle by cycle

const
  NUM_LINES: 2;
  NUM_SLOTS: 2;
  NUM_MSHRS: 2;
  MAX_WRITES: 1;
  TWB_SIZE: 2;
  TWB_AGE_LIMIT: 2;
  TWB_AGE_MAX: 7;
  MSHR_RESERVE: 1;
  WRITES: true;
  PROBES: true;
  OTHER_SET_HITS: false;
  OTHER_PIPE: false;
  BANK_SLOTS: true;
  WB_ROOM: true;
  TOKENS: true;

  -- rule switches, each false only in a run that shows what the rule prevents
  CARRY_EVENTS: true;
  FREEZE_MERGE: true;
  RELEASE_EVENT: true;
  HIT_MERGE_ANSWER: true;

type
  line_t: 0..NUM_LINES-1;
  part_t: 0..1;
  slot_t: 0..NUM_SLOTS-1;
  mshr_t: 0..NUM_MSHRS-1;
  mshr_opt_t: 0..NUM_MSHRS;
  twb_t: 0..TWB_SIZE-1;
  twb_count_t: 0..TWB_SIZE;
  age_t: 0..TWB_AGE_MAX;
  ver_t: 0..MAX_WRITES;
  count_t: 0..MAX_WRITES;

  kind_t: enum {RD, WP};
  slot_state_t: enum {S_IDLE, S_READY, S_PIPE, S_PARK, S_TARGET};
  wake_t: enum {WAKE_MSHR, WAKE_WB};
  mshr_state_t: enum {M_IDLE, M_WAIT, M_FILL, M_ERR, M_ERR_PIPE};
  op_t: enum {OP_NONE, OP_DEMAND, OP_OTHER_SET, OP_FILL_SIDE, OP_PROBE};
  pick_t: enum {PICK_SLOT0, PICK_SLOT1, PICK_OTHER_SET, PICK_FILL_SIDE, PICK_PROBE,
                PICK_NONE};
  nak_t: enum {NOT_ASKED, NAK_NONE, NAK_POOL, NAK_PART, NAK_TOKEN, NAK_LINE};
  decision_t: enum {D_HIT, D_MERGE, D_ALLOC, D_NOALLOC, D_COPY, D_PUSH, D_REFUSE_WB,
                    D_DROP};
  other_t: enum {O_NONE, O_PART0, O_PART1, O_PROBE};

  slot_r: record
    state: slot_state_t;
    kind: kind_t;
    line: line_t;
    part: part_t;
    wake: wake_t;
    mshr: mshr_t;
    ticket: count_t;
  end;

  -- lookup results taken in stage 2, and free events seen since
  stage_r: record
    op: op_t;
    slot: slot_t;
    line: line_t;
    mshr: mshr_opt_t;
    wbe: boolean;
    saw_mshr_free: boolean;
    saw_wb_free: boolean;
  end;

  -- stage-4 decision and the owners' answers registered for stage 5
  commit_r: record
    decision: decision_t;
    push: boolean;
    mnak: nak_t;
    midx: mshr_t;
    bnak: nak_t;
    pnak: nak_t;
  end;

  -- stage 5 of the other pipe, an allocation for a line of another set
  other_r: record
    valid: boolean;
    part: part_t;
    probe: boolean;
    mnak: nak_t;
    midx: mshr_t;
  end;

  tag_r: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
  end;

  twb_r: record
    valid: boolean;
    tag: tag_r;
    age: age_t;
  end;

  mshr_r: record
    state: mshr_state_t;
    far: boolean;
    line: line_t;
    part: part_t;
    alloc: boolean;
    owned: boolean;
    merged: boolean;
    base: ver_t;
    data: ver_t;
  end;

  wbe_r: record
    valid: boolean;
    line: line_t;
    part: part_t;
    full: boolean;
    ver: ver_t;
    base: ver_t;
  end;

var
  slots: array [slot_t] of slot_r;
  stage: array [2..5] of stage_r;
  s5: commit_r;
  other: other_r;
  bank: tag_r;
  way_ver: ver_t;
  twb: array [twb_t] of twb_r;
  mshrs: array [mshr_t] of mshr_r;
  wbe: wbe_r;
  credit: boolean;
  dop_free: boolean;
  tokens: 0..1;
  flight: boolean;
  flight_part: part_t;
  mem: array [line_t] of ver_t;
  latest: array [line_t] of ver_t;
  arrived: array [line_t] of count_t;
  committed: array [line_t] of count_t;
  stalled: boolean;

function mshr_quota(p: part_t): mshr_opt_t;
begin
  if p = 0 then return 1; else return 2; endif;
end;

function live_for(m: mshr_t; l: line_t): boolean;
begin
  return mshrs[m].state != M_IDLE & !mshrs[m].far & mshrs[m].line = l;
end;

function mshr_of(l: line_t): mshr_opt_t;
begin
  for m: mshr_t do
    if live_for(m, l) then return m; endif;
  end;
  return NUM_MSHRS;
end;

function set_a_request(): boolean;
begin
  return stage[5].op = OP_DEMAND | stage[5].op = OP_PROBE;
end;

-- promises
function alloc_promised(n: mshr_t): boolean;
begin
  return set_a_request() & s5.mnak = NAK_NONE & stage[5].mshr = NUM_MSHRS & s5.midx = n;
end;

function other_promised(n: mshr_t): boolean;
begin
  return other.valid & other.mnak = NAK_NONE & other.midx = n;
end;

function merge_promised(m: mshr_t): boolean;
begin
  return set_a_request() & s5.mnak = NAK_NONE & stage[5].mshr = m;
end;

function entry_promised(): boolean;
begin
  return set_a_request() & s5.bnak = NAK_NONE;
end;

function mshr_free(n: mshr_t): boolean;
begin
  return mshrs[n].state = M_IDLE & !alloc_promised(n) & !other_promised(n);
end;

function free_count(): mshr_opt_t;
var k: mshr_opt_t;
begin
  k := 0;
  for n: mshr_t do
    if mshr_free(n) then k := k + 1; endif;
  end;
  return k;
end;

function first_free(): mshr_t;
var found: boolean; f: mshr_t;
begin
  found := false;
  for n: mshr_t do
    if !found & mshr_free(n) then f := n; found := true; endif;
  end;
  return f;
end;

function mshrs_held(p: part_t): mshr_opt_t;
var k: mshr_opt_t;
begin
  k := 0;
  for m: mshr_t do
    if mshrs[m].state != M_IDLE & mshrs[m].part = p then k := k + 1; endif;
  end;
  return k;
end;

function mshrs_promised(p: part_t): mshr_opt_t;
var k: mshr_opt_t;
begin
  k := 0;
  for m: mshr_t do
    if (alloc_promised(m) & stage[5].op = OP_DEMAND & slots[stage[5].slot].part = p)
       | (alloc_promised(m) & p = 1 & stage[5].op = OP_PROBE)
       | (other_promised(m) & other.part = p) then
      k := k + 1;
    endif;
  end;
  return k;
end;

function tokens_promised(): 0..2;
var k: 0..2;
begin
  k := 0;
  if stage[5].op = OP_PROBE & s5.mnak = NAK_NONE then k := k + 1; endif;
  if other.valid & other.probe & other.mnak = NAK_NONE then k := k + 1; endif;
  return k;
end;

-- write-back quota of one per partition, held from the push to the B
function wb_room(p: part_t): boolean;
begin
  return !WB_ROOM | (!(wbe.valid & wbe.part = p) & !(flight & flight_part = p));
end;

function request_part(): part_t;
begin
  if stage[5].op = OP_PROBE then return 1; else return slots[stage[5].slot].part; endif;
end;

-- commands of the stage-5 decision
function uses_mshr(): boolean;
begin
  return s5.decision = D_MERGE | s5.decision = D_ALLOC | s5.decision = D_NOALLOC
         | s5.decision = D_COPY;
end;

function uses_entry(): boolean;
begin
  return stage[5].wbe & (s5.decision = D_ALLOC | s5.decision = D_COPY);
end;

function uses_bank(): boolean;
begin
  return BANK_SLOTS
         & ((s5.decision = D_HIT & stage[5].op = OP_DEMAND & slots[stage[5].slot].kind = WP)
            | (s5.decision = D_ALLOC & s5.push));
end;

function way_busy(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != M_IDLE & !mshrs[m].far & mshrs[m].alloc end;
end;

function has_read_target(m: mshr_t): boolean;
begin
  return exists s: slot_t do
    slots[s].state = S_TARGET & slots[s].mshr = m & slots[s].kind = RD end;
end;

function twb_count(): twb_count_t;
var n: twb_count_t;
begin
  n := 0;
  for t: twb_t do
    if twb[t].valid then n := n + 1; endif;
  end;
  return n;
end;

-- every request of set A or the fill-side update holds set A
function set_a_in_flight(): boolean;
begin
  return exists i: 2..5 do
    stage[i].op = OP_DEMAND | stage[i].op = OP_FILL_SIDE | stage[i].op = OP_PROBE end;
end;

function fill_side_pending(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = M_ERR & !merge_promised(m) end;
end;

function older_write_open(s: slot_t): boolean;
begin
  return exists j: slot_t do
    j != s
    & (slots[j].state = S_READY | slots[j].state = S_PIPE | slots[j].state = S_PARK)
    & slots[j].kind = WP & slots[j].line = slots[s].line
    & slots[j].ticket < slots[s].ticket end;
end;

function slot_pickable(s: slot_t): boolean;
begin
  return slots[s].state = S_READY & !(slots[s].kind = WP & older_write_open(s));
end;

procedure clear_stage(i: 2..5);
begin
  undefine stage[i];
  stage[i].op := OP_NONE;
end;

procedure clear_s5();
begin
  undefine s5;
  s5.mnak := NOT_ASKED;
  s5.bnak := NOT_ASKED;
  s5.pnak := NOT_ASKED;
end;

procedure clear_other();
begin
  undefine other;
  other.valid := false;
end;

procedure clear_slot(s: slot_t);
begin
  undefine slots[s];
  slots[s].state := S_IDLE;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := M_IDLE;
end;

procedure clear_wbe();
begin
  undefine wbe;
  wbe.valid := false;
end;

procedure wake(w: wake_t);
begin
  for s: slot_t do
    if slots[s].state = S_PARK & slots[s].wake = w then
      slots[s].state := S_READY;
      undefine slots[s].wake;
    endif;
  end;
  for i: 2..5 do
    if stage[i].op = OP_DEMAND then
      if w = WAKE_MSHR then stage[i].saw_mshr_free := true; endif;
      if w = WAKE_WB then stage[i].saw_wb_free := true; endif;
    endif;
  end;
end;

-- promises that end unused are given back with the owner's free event
procedure end_stage5(used: boolean; pushed: boolean);
var released: boolean; room_back: boolean;
begin
  released := set_a_request() & s5.mnak = NAK_NONE & stage[5].mshr = NUM_MSHRS & !used;
  room_back := set_a_request() & s5.pnak = NAK_NONE & !pushed;
  clear_stage(5);
  clear_s5();
  stalled := false;
  if released & RELEASE_EVENT then wake(WAKE_MSHR); endif;
  if room_back & WB_ROOM then wake(WAKE_WB); endif;
end;

-- a free event seen since stage 2 makes the retry immediate
procedure refuse(w: wake_t);
var s: slot_t; seen: boolean;
begin
  s := stage[5].slot;
  if w = WAKE_MSHR then seen := stage[5].saw_mshr_free; else seen := stage[5].saw_wb_free; endif;
  if seen & CARRY_EVENTS then
    slots[s].state := S_READY;
  else
    slots[s].state := S_PARK;
    slots[s].wake := w;
  endif;
  end_stage5(false, false);
end;

procedure retry();
begin
  slots[stage[5].slot].state := S_READY;
  end_stage5(false, false);
end;

procedure tag_write(valid: boolean; l: line_t; dirty: boolean);
var done: boolean;
begin
  done := false;
  for t: twb_t do
    if !done & !twb[t].valid then
      twb[t].valid := true;
      twb[t].tag.valid := valid;
      if valid then
        twb[t].tag.line := l;
        twb[t].tag.dirty := dirty;
      else
        undefine twb[t].tag.line;
        undefine twb[t].tag.dirty;
      endif;
      twb[t].age := 0;
      done := true;
    endif;
  end;
  assert done "tag write buffer overflow";
end;

procedure commit_write(s: slot_t);
var l: line_t;
begin
  l := slots[s].line;
  assert slots[s].ticket = committed[l] "writes to one line committed out of arrival order";
  committed[l] := committed[l] + 1;
  latest[l] := latest[l] + 1;
end;

procedure push_victim(p: part_t);
begin
  assert credit & !wbe.valid "victim pushed without a credit";
  assert wb_room(p) "push beyond the partition's write-back room";
  credit := false;
  wbe.valid := true;
  wbe.line := bank.line;
  wbe.part := p;
  wbe.full := true;
  wbe.ver := way_ver;
  undefine wbe.base;
end;

procedure allocate(n: mshr_t; l: line_t; p: part_t; alloc: boolean);
begin
  assert mshrs[n].state = M_IDLE & !other_promised(n) "promised MSHR given twice";
  mshrs[n].state := M_WAIT;
  mshrs[n].far := false;
  mshrs[n].line := l;
  mshrs[n].part := p;
  mshrs[n].alloc := alloc;
  mshrs[n].owned := false;
  mshrs[n].merged := false;
  mshrs[n].base := latest[l];
  undefine mshrs[n].data;
end;

procedure target(s: slot_t; m: mshr_t; used: boolean; pushed: boolean);
begin
  slots[s].state := S_TARGET;
  slots[s].mshr := m;
  end_stage5(used, pushed);
end;

procedure finish(s: slot_t; pushed: boolean);
begin
  clear_slot(s);
  end_stage5(false, pushed);
end;

procedure spend_bank();
begin
  if uses_bank() then
    assert dop_free "bank operation fired without a queue slot";
    dop_free := false;
  endif;
end;

-- stage-4 decision, taken on the state as the request enters stage 5
procedure decide();
var l: line_t; hit: boolean; busy: boolean; live: boolean; k: kind_t;
begin
  l := stage[5].line;
  hit := bank.valid & bank.line = l;
  busy := way_busy();
  live := wbe.valid & wbe.line = l;
  s5.push := false;
  if stage[5].op = OP_PROBE then
    if stage[5].mshr != NUM_MSHRS | hit | stage[5].wbe | busy then
      s5.decision := D_DROP;
    else
      s5.decision := D_ALLOC;
      s5.push := bank.valid & bank.dirty;
    endif;
    return;
  endif;

  k := slots[stage[5].slot].kind;
  if stage[5].mshr != NUM_MSHRS then
    s5.decision := D_MERGE;
  elsif hit then
    s5.decision := D_HIT;
  elsif stage[5].wbe & !(live & wbe.full) then
    s5.decision := D_REFUSE_WB;
  elsif !busy then
    s5.push := bank.valid & bank.dirty;
    -- one buffer command per commit, so a take beside a dirty victim is refused
    if stage[5].wbe & s5.push then
      s5.decision := D_REFUSE_WB;
    else
      s5.decision := D_ALLOC;
    endif;
  elsif k = RD then
    if stage[5].wbe then s5.decision := D_COPY; else s5.decision := D_NOALLOC; endif;
  elsif stage[5].wbe then
    s5.decision := D_REFUSE_WB;
  else
    s5.decision := D_PUSH;
    s5.push := true;
  endif;
end;

-- MSHR answer, made on the owner's state after the cycle's own events
procedure answer_mshr(held: boolean);
var l: line_t; m: mshr_t; p: part_t; hit: boolean;
begin
  l := stage[5].line;
  hit := bank.valid & bank.line = l;
  s5.mnak := NOT_ASKED;
  undefine s5.midx;
  if stage[5].mshr != NUM_MSHRS then
    if stage[5].op = OP_PROBE then return; endif;
    m := stage[5].mshr;
    -- a candidate that hit in the tags is not asked, and its stage 5 finds NAK_POOL
    if hit & !held & !HIT_MERGE_ANSWER then
      s5.mnak := NAK_POOL;
      return;
    endif;
    if mshrs[m].state != M_WAIT | mshrs[m].far then
      s5.mnak := NAK_LINE;
    elsif mshrs[m].line != l then
      s5.mnak := NAK_LINE;
    elsif stage[5].op = OP_DEMAND & slots[stage[5].slot].kind = WP & has_read_target(m) then
      s5.mnak := NAK_LINE;
    else
      s5.mnak := NAK_NONE;
      s5.midx := m;
    endif;
    return;
  endif;
  if hit then return; endif;

  p := request_part();
  if free_count() = 0 | (stage[5].op = OP_PROBE & free_count() <= MSHR_RESERVE) then
    s5.mnak := NAK_POOL;
  elsif mshrs_held(p) >= mshr_quota(p) then
    s5.mnak := NAK_PART;
  elsif mshrs_held(p) + mshrs_promised(p) >= mshr_quota(p) then
    s5.mnak := NAK_POOL;
  elsif stage[5].op = OP_PROBE & TOKENS & tokens <= tokens_promised() then
    s5.mnak := NAK_TOKEN;
  else
    s5.midx := first_free();
    s5.mnak := NAK_NONE;
  endif;
end;

-- buffer answers: the entry named by the lookup, and room for a push on any miss
procedure answer_wbb();
var l: line_t;
begin
  l := stage[5].line;
  if !stage[5].wbe then
    s5.bnak := NOT_ASKED;
  elsif wbe.valid & wbe.line = l then
    s5.bnak := NAK_NONE;
  else
    s5.bnak := NAK_LINE;
  endif;
  if bank.valid & bank.line = l then
    s5.pnak := NOT_ASKED;
  elsif wb_room(request_part()) then
    s5.pnak := NAK_NONE;
  else
    s5.pnak := NAK_PART;
  endif;
end;

procedure answer_other();
var p: part_t;
begin
  p := other.part;
  other.mnak := NAK_POOL;
  undefine other.midx;
  if free_count() = 0 | (other.probe & free_count() <= MSHR_RESERVE) then
    other.mnak := NAK_POOL;
  elsif mshrs_held(p) >= mshr_quota(p) then
    other.mnak := NAK_PART;
  elsif mshrs_held(p) + mshrs_promised(p) >= mshr_quota(p) then
    other.mnak := NAK_POOL;
  elsif other.probe & tokens <= tokens_promised() then
    other.mnak := NAK_TOKEN;
  else
    other.midx := first_free();
    other.mnak := NAK_NONE;
  endif;
end;

-- stage 5 of a demand request, from the registered answers and the credits
procedure demand_commit();
var s: slot_t; l: line_t; p: part_t; k: kind_t; m: mshr_t; n: mshr_t;
begin
  s := stage[5].slot;
  l := slots[s].line;
  p := slots[s].part;
  k := slots[s].kind;

  assert twb_count() = 0 "stage 5 read a tag with a write pending";

  if s5.decision = D_REFUSE_WB then
    refuse(WAKE_WB);
    return;
  endif;

  -- refusal causes
  if uses_mshr() & (s5.mnak = NAK_PART | s5.mnak = NAK_LINE) then
    refuse(WAKE_MSHR);
    return;
  endif;
  if uses_entry() & s5.bnak = NAK_LINE then
    refuse(WAKE_WB);
    return;
  endif;
  if s5.push & s5.pnak = NAK_PART then
    refuse(WAKE_WB);
    return;
  endif;

  -- waits
  if (uses_mshr() & s5.mnak = NAK_POOL) | (s5.push & !credit) then
    if fill_side_pending() then retry(); else stalled := true; endif;
    return;
  endif;
  if uses_bank() & !dop_free then
    stalled := true;
    return;
  endif;

  assert !uses_mshr() | s5.mnak = NAK_NONE "MSHR command fired without a promise";
  spend_bank();

  switch s5.decision
  case D_HIT:
    if k = RD then
      assert way_ver = latest[l] "read hit returned a stale version";
    else
      commit_write(s);
      way_ver := latest[l];
      if !bank.dirty then tag_write(true, l, true); endif;
    endif;
    finish(s, false);

  case D_MERGE:
    m := stage[5].mshr;
    assert live_for(m, l) "merge into an MSHR that no longer holds the line";
    if k = WP then
      commit_write(s);
      mshrs[m].merged := true;
      if mshrs[m].alloc & !bank.dirty then tag_write(true, l, true); endif;
    endif;
    target(s, m, true, false);

  case D_PUSH:
    assert credit & !wbe.valid "write pushed without a credit";
    assert wb_room(p) "push beyond the partition's write-back room";
    credit := false;
    commit_write(s);
    wbe.valid := true;
    wbe.line := l;
    wbe.part := p;
    wbe.full := false;
    wbe.ver := latest[l];
    wbe.base := latest[l] - 1;
    finish(s, true);

  case D_COPY:
    -- no-allocate MSHR filled from the entry, which stays live
    n := s5.midx;
    allocate(n, l, p, false);
    mshrs[n].state := M_FILL;
    mshrs[n].data := wbe.ver;
    target(s, n, true, false);

  case D_NOALLOC:
    n := s5.midx;
    allocate(n, l, p, false);
    target(s, n, true, false);

  case D_ALLOC:
    n := s5.midx;
    if s5.push then push_victim(p); endif;
    allocate(n, l, p, true);
    if stage[5].wbe then
      -- ownership moves from the buffer entry to the way
      mshrs[n].state := M_FILL;
      mshrs[n].owned := true;
      mshrs[n].data := wbe.ver;
      clear_wbe();
      wake(WAKE_WB);
    endif;
    if k = WP then
      commit_write(s);
      mshrs[n].merged := true;
    endif;
    tag_write(true, l, k = WP | stage[5].wbe);
    target(s, n, true, s5.push);
  endswitch;
end;

-- prefetch probe of partition 1 to the last line
procedure probe_commit();
var l: line_t; n: mshr_t;
begin
  l := stage[5].line;
  if s5.decision = D_DROP | s5.mnak != NAK_NONE | (s5.push & s5.pnak = NAK_PART) then
    end_stage5(false, false);
    return;
  endif;
  if (s5.push & !credit) | (uses_bank() & !dop_free) then
    stalled := true;
    return;
  endif;

  spend_bank();
  if TOKENS then
    assert tokens > 0 "probe allocated without a prefetch token";
    tokens := tokens - 1;
  endif;
  n := s5.midx;
  if s5.push then push_victim(1); endif;
  allocate(n, l, 1, true);
  tag_write(true, l, false);
  end_stage5(true, s5.push);
end;

-- fill-side update: invalidate the way, fail the targets, then release
procedure fill_side_commit();
var m: mshr_t; l: line_t;
begin
  m := stage[5].mshr;
  l := mshrs[m].line;
  latest[l] := mshrs[m].base;
  for s: slot_t do
    if slots[s].state = S_TARGET & slots[s].mshr = m then clear_slot(s); endif;
  end;
  if mshrs[m].alloc then
    assert bank.valid & bank.line = l "allocated way lost before its fill";
    tag_write(false, l, false);
  endif;
  clear_mshr(m);
  clear_stage(5);
  wake(WAKE_MSHR);
end;

procedure fill_write(m: mshr_t);
var l: line_t; result: ver_t;
begin
  l := mshrs[m].line;
  if mshrs[m].merged then
    assert mshrs[m].data = mshrs[m].base "fill merged over a stale line";
    result := latest[l];
  else
    result := mshrs[m].data;
  endif;
  for s: slot_t do
    if slots[s].state = S_TARGET & slots[s].mshr = m then
      assert slots[s].line = l "target answered from another line's MSHR";
      if slots[s].kind = RD then
        assert result = latest[l] "fill answered a read with a stale version";
      endif;
      clear_slot(s);
    endif;
  end;
  if mshrs[m].alloc then
    way_ver := result;
  endif;
end;

procedure lookup(i: 2..5; op: op_t; l: line_t);
begin
  stage[i].op := op;
  stage[i].line := l;
  stage[i].mshr := mshr_of(l);
  stage[i].wbe := wbe.valid & wbe.line = l;
  if op = OP_DEMAND then
    stage[i].saw_mshr_free := false;
    stage[i].saw_wb_free := false;
  endif;
end;

startstate
begin
  for s: slot_t do clear_slot(s); end;
  for i: 2..5 do clear_stage(i); end;
  clear_s5();
  clear_other();
  undefine bank;
  bank.valid := false;
  undefine way_ver;
  for t: twb_t do undefine twb[t]; twb[t].valid := false; end;
  for m: mshr_t do clear_mshr(m); end;
  clear_wbe();
  credit := true;
  dop_free := true;
  tokens := 1;
  flight := false;
  undefine flight_part;
  for l: line_t do
    mem[l] := 0;
    latest[l] := 0;
    arrived[l] := 0;
    committed[l] := 0;
  end;
  stalled := false;
end;

-- environment

-- slot 0 belongs to partition 0 and slot 1 to partition 1
ruleset s: slot_t; k: kind_t; l: line_t do
  rule "request arrives"
    slots[s].state = S_IDLE & (k = RD | (WRITES & arrived[l] < MAX_WRITES))
  ==>
  begin
    slots[s].state := S_READY;
    slots[s].kind := k;
    slots[s].line := l;
    slots[s].part := s;
    if k = WP then
      slots[s].ticket := arrived[l];
      arrived[l] := arrived[l] + 1;
    endif;
  end;
end;

-- a response for a promised merge waits in the input buffer, modelled by the
-- clock leaving the MSHR alone
ruleset m: mshr_t; bad: boolean do
  rule "memory answers a read"
    mshrs[m].state = M_WAIT & !(bad & mshrs[m].far)
  ==>
  begin
    if bad then
      mshrs[m].state := M_ERR;
    else
      mshrs[m].state := M_FILL;
      if !mshrs[m].far then mshrs[m].data := mem[mshrs[m].line]; endif;
    endif;
  end;
end;

-- one memory write in flight at a time
rule "write-back entry taken by memory"
  wbe.valid & !entry_promised() & !flight
==>
begin
  if !wbe.full then
    assert mem[wbe.line] = wbe.base "partial write-back merged onto stale memory";
  endif;
  mem[wbe.line] := wbe.ver;
  if WB_ROOM then
    flight := true;
    flight_part := wbe.part;
  endif;
  clear_wbe();
  wake(WAKE_WB);
end;

rule "memory answers a write-back"
  flight
==>
begin
  flight := false;
  undefine flight_part;
  wake(WAKE_WB);
end;

rule "bank issues a queued operation"
  !dop_free
==>
begin
  dop_free := true;
end;

rule "token window ends"
  TOKENS & tokens = 0
==>
begin
  tokens := 1;
end;

-- one clock cycle; pick is the stage-1 arbitration outcome, next the other
-- pipe's candidate, leave whether its stage 5 leaves, first the pipe the
-- owners judge first
ruleset pick: pick_t; next: other_t; leave: boolean; first: 0..1 do
  rule "clock"
    (pick = PICK_SLOT0 -> slot_pickable(0))
    & (pick = PICK_SLOT1 -> slot_pickable(1))
    & (pick = PICK_FILL_SIDE -> fill_side_pending())
    & (pick = PICK_PROBE -> PROBES)
    & (pick = PICK_OTHER_SET -> OTHER_SET_HITS)
    & (!OTHER_PIPE -> (next = O_NONE & !leave & first = 0))
    & (next = O_PROBE -> TOKENS)
    & (leave -> (other.valid & other.mnak = NAK_NONE))
  ==>
  var
    bank_free: boolean;
    forced: boolean;
    blocked: boolean;
    oldest: twb_t;
    found: boolean;
    grant: boolean;
    fresh: boolean;
    n: mshr_t;
    other_held: boolean;
    other_fresh: boolean;
    this_held: boolean;
  begin
    -- stage 2 reads the tag bank unless empty
    bank_free := stage[2].op = OP_NONE;
    grant := !credit & !wbe.valid;

    -- fills not frozen by a merge promise
    for m: mshr_t do
      if mshrs[m].state = M_FILL & !(FREEZE_MERGE & merge_promised(m)) then
        if !mshrs[m].far then fill_write(m); endif;
        clear_mshr(m);
        wake(WAKE_MSHR);
      endif;
    end;

    -- stage 5
    if stage[5].op = OP_DEMAND then
      demand_commit();
    elsif stage[5].op = OP_FILL_SIDE then
      fill_side_commit();
    elsif stage[5].op = OP_PROBE then
      probe_commit();
    elsif stage[5].op = OP_OTHER_SET then
      clear_stage(5);
    endif;

    -- other pipe's stage 5
    other_held := false;
    if other.valid then
      if other.mnak = NAK_NONE & !leave then
        n := other.midx;
        if other.probe then
          assert tokens > 0 "probe allocated without a prefetch token";
          tokens := tokens - 1;
        endif;
        undefine mshrs[n];
        mshrs[n].state := M_WAIT;
        mshrs[n].far := true;
        mshrs[n].part := other.part;
        clear_other();
      elsif other.mnak = NAK_POOL & !other.probe then
        other_held := true;
      elsif other.mnak = NAK_NONE & RELEASE_EVENT then
        clear_other();
        wake(WAKE_MSHR);
      else
        clear_other();
      endif;
    endif;

    -- tag write buffer ages and drains into an idle bank
    found := false;
    for t: twb_t do
      if twb[t].valid then
        if !found then oldest := t; found := true;
        elsif twb[t].age > twb[oldest].age then oldest := t;
        endif;
        if twb[t].age < TWB_AGE_MAX then twb[t].age := twb[t].age + 1; endif;
      endif;
    end;
    if found & bank_free then
      bank := twb[oldest].tag;
      undefine twb[oldest];
      twb[oldest].valid := false;
    endif;
    for t: twb_t do
      assert !twb[t].valid | twb[t].age < TWB_AGE_MAX "tag write starved in the tag write buffer";
    end;

    fresh := false;
    if !stalled then
      -- advance
      stage[5] := stage[4];
      stage[4] := stage[3];
      stage[3] := stage[2];
      clear_stage(2);
      fresh := set_a_request();

      -- stage 1: set blocking and forced drain
      forced := exists t: twb_t do twb[t].valid & twb[t].age >= TWB_AGE_LIMIT end;
      blocked := set_a_in_flight() | twb_count() > 0;
      if pick != PICK_OTHER_SET & pick != PICK_NONE & blocked & twb_count() > 0 then
        forced := true;
      endif;
      if forced then
      elsif pick = PICK_SLOT0 & !blocked then
        slots[0].state := S_PIPE;
        lookup(2, OP_DEMAND, slots[0].line);
        stage[2].slot := 0;
      elsif pick = PICK_SLOT1 & !blocked then
        slots[1].state := S_PIPE;
        lookup(2, OP_DEMAND, slots[1].line);
        stage[2].slot := 1;
      elsif pick = PICK_FILL_SIDE & !blocked then
        for m: mshr_t do
          if stage[2].op = OP_NONE & mshrs[m].state = M_ERR & !mshrs[m].far then
            mshrs[m].state := M_ERR_PIPE;
            stage[2].op := OP_FILL_SIDE;
            stage[2].mshr := m;
          endif;
        end;
      elsif pick = PICK_PROBE & !blocked then
        lookup(2, OP_PROBE, NUM_LINES - 1);
      elsif pick = PICK_OTHER_SET then
        stage[2].op := OP_OTHER_SET;
      endif;
    endif;

    -- other pipe's next candidate
    other_fresh := false;
    if !other_held & next != O_NONE then
      other.valid := true;
      if next = O_PART0 then other.part := 0; else other.part := 1; endif;
      other.probe := next = O_PROBE;
      other.mnak := NAK_POOL;
      other_fresh := true;
    endif;

    -- owners register their answers, a waiting stage 5 ahead of new candidates
    this_held := stalled & s5.mnak = NAK_POOL;
    if first = 0 then
      if this_held then answer_mshr(true); endif;
      if other_held then answer_other(); endif;
    else
      if other_held then answer_other(); endif;
      if this_held then answer_mshr(true); endif;
    endif;
    if fresh then
      decide();
      answer_wbb();
    endif;
    if first = 0 then
      if fresh then answer_mshr(false); endif;
      if other_fresh then answer_other(); endif;
    else
      if other_fresh then answer_other(); endif;
      if fresh then answer_mshr(false); endif;
    endif;

    if grant then credit := true; endif;
  end;
end;

-- properties

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshrs[a].state != M_IDLE & mshrs[b].state != M_IDLE
     & !mshrs[a].far & !mshrs[b].far)
      -> mshrs[a].line != mshrs[b].line
  end end;

function tag_now(): tag_r;
var t: tag_r; y: age_t; found: boolean;
begin
  t := bank;
  found := false;
  for i: twb_t do
    if twb[i].valid & (!found | twb[i].age < y) then
      t := twb[i].tag;
      y := twb[i].age;
      found := true;
    endif;
  end;
  return t;
end;

function dirty_copies(l: line_t): 0..3;
var n: 0..3; t: tag_r;
begin
  n := 0;
  t := tag_now();
  if t.valid & t.line = l & t.dirty then n := n + 1; endif;
  for m: mshr_t do
    if live_for(m, l) & !mshrs[m].alloc & mshrs[m].merged then
      n := n + 1;
    endif;
  end;
  if wbe.valid & wbe.line = l then n := n + 1; endif;
  return n;
end;

invariant "never two dirty copies"
  forall l: line_t do dirty_copies(l) <= 1 end;

invariant "memory is current when no dirty copy exists"
  forall l: line_t do
    (dirty_copies(l) = 0 & mshr_of(l) = NUM_MSHRS) -> mem[l] = latest[l]
  end;

invariant "a promised MSHR is free and promised once"
  forall n: mshr_t do
    ((alloc_promised(n) | other_promised(n)) -> mshrs[n].state = M_IDLE)
    & !(alloc_promised(n) & other_promised(n))
  end;

invariant "no partition holds and is promised more MSHRs than its quota"
  forall p: part_t do mshrs_held(p) + mshrs_promised(p) <= mshr_quota(p) end;

invariant "a merge promise keeps its MSHR on its line and unfilled"
  forall m: mshr_t do
    merge_promised(m) -> (live_for(m, stage[5].line) & mshrs[m].state != M_ERR_PIPE)
  end;

invariant "a promised buffer entry stays live"
  entry_promised() -> (wbe.valid & wbe.line = stage[5].line);

-- a parked request needs an entry that will free, or a promise that will end
invariant "every parked request has a wake event to come"
  forall s: slot_t do
    (slots[s].state = S_PARK & slots[s].wake = WAKE_MSHR)
      -> ((exists m: mshr_t do mshrs[m].state != M_IDLE end)
          | (set_a_request() & s5.mnak = NAK_NONE & stage[5].mshr = NUM_MSHRS)
          | (other.valid & other.mnak = NAK_NONE))
  end
  & forall s: slot_t do
    (slots[s].state = S_PARK & slots[s].wake = WAKE_WB)
      -> (wbe.valid | flight | (set_a_request() & s5.pnak = NAK_NONE))
  end;

invariant "no prefetch token is promised twice"
  tokens_promised() <= tokens;

liveness "every accepted request is answered"
  forall s: slot_t do slots[s].state = S_IDLE end;
