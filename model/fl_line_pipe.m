-- one tag pipe, cycle by cycle

const
  NUM_LINES: 2;
  NUM_SLOTS: 2;
  NUM_MSHRS: 2;
  MAX_WRITES: 2;
  TWB_SIZE: 2;
  TWB_AGE_LIMIT: 2;
  TWB_AGE_MAX: 7;
  CARRY_EVENTS: true;
  MSHR_RESERVE: 1;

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
    full: boolean;
    ver: ver_t;
    base: ver_t;
  end;

var
  slots: array [slot_t] of slot_r;
  stage: array [2..5] of stage_r;
  bank: tag_r;
  way_ver: ver_t;
  twb: array [twb_t] of twb_r;
  mshrs: array [mshr_t] of mshr_r;
  wbe: wbe_r;
  mem: array [line_t] of ver_t;
  latest: array [line_t] of ver_t;
  arrived: array [line_t] of count_t;
  committed: array [line_t] of count_t;
  stalled: boolean;

function mshr_quota(p: part_t): mshr_opt_t;
begin
  if p = 0 then return 1; else return 2; endif;
end;

function mshr_of(l: line_t): mshr_opt_t;
begin
  for m: mshr_t do
    if mshrs[m].state != M_IDLE & mshrs[m].line = l then return m; endif;
  end;
  return NUM_MSHRS;
end;

function free_mshr(): mshr_opt_t;
begin
  for m: mshr_t do
    if mshrs[m].state = M_IDLE then return m; endif;
  end;
  return NUM_MSHRS;
end;

function mshrs_held(p: part_t): mshr_opt_t;
var n: mshr_opt_t;
begin
  n := 0;
  for m: mshr_t do
    if mshrs[m].state != M_IDLE & mshrs[m].part = p then n := n + 1; endif;
  end;
  return n;
end;

function way_busy(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != M_IDLE & mshrs[m].alloc end;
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
  return exists m: mshr_t do mshrs[m].state = M_ERR end;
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
  clear_stage(5);
  stalled := false;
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

procedure finish(s: slot_t);
begin
  clear_slot(s);
  clear_stage(5);
  stalled := false;
end;

procedure target(s: slot_t; m: mshr_t);
begin
  slots[s].state := S_TARGET;
  slots[s].mshr := m;
  clear_stage(5);
  stalled := false;
end;

-- stage 5: owners re-check the stage-2 lookup, then commit, refuse or wait
procedure demand_commit();
var
  s: slot_t;
  l: line_t;
  p: part_t;
  k: kind_t;
  m: mshr_opt_t;
  n: mshr_opt_t;
  hit: boolean;
  victim_dirty: boolean;
  entry: boolean;
begin
  s := stage[5].slot;
  l := slots[s].line;
  p := slots[s].part;
  k := slots[s].kind;
  m := mshr_of(l);
  entry := wbe.valid & wbe.line = l;

  assert twb_count() = 0 "stage 5 read a tag with a write pending";

  if m != stage[5].mshr then
    refuse(WAKE_MSHR);
    return;
  endif;
  if entry != stage[5].wbe then
    refuse(WAKE_WB);
    return;
  endif;

  if m != NUM_MSHRS then
    if mshrs[m].state != M_WAIT then
      refuse(WAKE_MSHR);
    elsif k = RD then
      target(s, m);
    elsif has_read_target(m) then
      refuse(WAKE_MSHR);
    else
      commit_write(s);
      mshrs[m].merged := true;
      if mshrs[m].alloc & !bank.dirty then tag_write(true, l, true); endif;
      target(s, m);
    endif;
    return;
  endif;

  hit := bank.valid & bank.line = l;
  if hit then
    if k = RD then
      assert way_ver = latest[l] "read hit returned a stale version";
    else
      commit_write(s);
      way_ver := latest[l];
      if !bank.dirty then tag_write(true, l, true); endif;
    endif;
    finish(s);
    return;
  endif;

  if entry & !wbe.full then
    refuse(WAKE_WB);
    return;
  endif;

  if !way_busy() then
    if mshrs_held(p) >= mshr_quota(p) then
      refuse(WAKE_MSHR);
      return;
    endif;
    victim_dirty := bank.valid & bank.dirty;
    n := free_mshr();
    if n = NUM_MSHRS | (victim_dirty & wbe.valid) then
      if fill_side_pending() then
        slots[s].state := S_READY;
        clear_stage(5);
        stalled := false;
      else
        stalled := true;
      endif;
      return;
    endif;
    if victim_dirty then
      wbe.valid := true;
      wbe.line := bank.line;
      wbe.full := true;
      wbe.ver := way_ver;
      undefine wbe.base;
    endif;
    mshrs[n].line := l;
    mshrs[n].part := p;
    mshrs[n].alloc := true;
    mshrs[n].merged := false;
    mshrs[n].base := latest[l];
    if entry then
      -- ownership moves from the buffer entry to the way
      mshrs[n].state := M_FILL;
      mshrs[n].owned := true;
      mshrs[n].data := wbe.ver;
      clear_wbe();
      wake(WAKE_WB);
    else
      mshrs[n].state := M_WAIT;
      mshrs[n].owned := false;
    endif;
    if k = WP then
      commit_write(s);
      mshrs[n].merged := true;
    endif;
    tag_write(true, l, k = WP | entry);
    target(s, n);
    return;
  endif;

  -- no candidate way
  if k = RD then
    if entry then
      assert wbe.ver = latest[l] "buffer forward returned a stale version";
      finish(s);
      return;
    endif;
    if mshrs_held(p) >= mshr_quota(p) then
      refuse(WAKE_MSHR);
      return;
    endif;
    n := free_mshr();
    if n = NUM_MSHRS then
      if fill_side_pending() then
        slots[s].state := S_READY;
        clear_stage(5);
        stalled := false;
      else
        stalled := true;
      endif;
      return;
    endif;
    mshrs[n].state := M_WAIT;
    mshrs[n].line := l;
    mshrs[n].part := p;
    mshrs[n].alloc := false;
    mshrs[n].owned := false;
    mshrs[n].merged := false;
    mshrs[n].base := latest[l];
    target(s, n);
  else
    if entry then
      refuse(WAKE_WB);
      return;
    endif;
    if wbe.valid then
      if fill_side_pending() then
        slots[s].state := S_READY;
        clear_stage(5);
        stalled := false;
      else
        stalled := true;
      endif;
      return;
    endif;
    commit_write(s);
    wbe.valid := true;
    wbe.line := l;
    wbe.full := false;
    wbe.ver := latest[l];
    wbe.base := latest[l] - 1;
    finish(s);
  endif;
end;

-- prefetch probe of partition 1 to the last line, dropped unless it misses with room
procedure probe_commit();
var l: line_t; n: mshr_opt_t; free: mshr_opt_t;
begin
  l := stage[5].line;
  clear_stage(5);
  free := 0;
  for m: mshr_t do
    if mshrs[m].state = M_IDLE then free := free + 1; endif;
  end;
  if mshr_of(l) != NUM_MSHRS | (bank.valid & bank.line = l) | (wbe.valid & wbe.line = l)
     | way_busy() | free <= MSHR_RESERVE | mshrs_held(1) >= mshr_quota(1)
     | (bank.valid & bank.dirty & wbe.valid) then
    return;
  endif;
  if bank.valid & bank.dirty then
    wbe.valid := true;
    wbe.line := bank.line;
    wbe.full := true;
    wbe.ver := way_ver;
    undefine wbe.base;
  endif;
  n := free_mshr();
  mshrs[n].state := M_WAIT;
  mshrs[n].line := l;
  mshrs[n].part := 1;
  mshrs[n].alloc := true;
  mshrs[n].owned := false;
  mshrs[n].merged := false;
  mshrs[n].base := latest[l];
  tag_write(true, l, false);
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

procedure lookup(i: 2..5; s: slot_t);
begin
  stage[i].op := OP_DEMAND;
  stage[i].slot := s;
  stage[i].mshr := mshr_of(slots[s].line);
  stage[i].wbe := wbe.valid & wbe.line = slots[s].line;
  stage[i].saw_mshr_free := false;
  stage[i].saw_wb_free := false;
end;

startstate
begin
  for s: slot_t do clear_slot(s); end;
  for i: 2..5 do clear_stage(i); end;
  undefine bank;
  bank.valid := false;
  undefine way_ver;
  for t: twb_t do undefine twb[t]; twb[t].valid := false; end;
  for m: mshr_t do clear_mshr(m); end;
  clear_wbe();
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
    slots[s].state = S_IDLE & (k = RD | arrived[l] < MAX_WRITES)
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

ruleset m: mshr_t; bad: boolean do
  rule "memory answers a read"
    mshrs[m].state = M_WAIT
  ==>
  begin
    if bad then
      mshrs[m].state := M_ERR;
    else
      mshrs[m].state := M_FILL;
      mshrs[m].data := mem[mshrs[m].line];
    endif;
  end;
end;

rule "write-back entry taken by memory"
  wbe.valid
==>
begin
  if !wbe.full then
    assert mem[wbe.line] = wbe.base "partial write-back merged onto stale memory";
  endif;
  mem[wbe.line] := wbe.ver;
  clear_wbe();
  wake(WAKE_WB);
end;

-- one clock cycle; pick is the stage-1 arbitration outcome
ruleset pick: pick_t do
  rule "clock"
    (pick = PICK_SLOT0 -> slot_pickable(0))
    & (pick = PICK_SLOT1 -> slot_pickable(1))
    & (pick = PICK_FILL_SIDE -> fill_side_pending())
  ==>
  var
    bank_free: boolean;
    forced: boolean;
    blocked: boolean;
    oldest: twb_t;
    found: boolean;
  begin
    -- stage 2 reads the tag bank unless empty
    bank_free := stage[2].op = OP_NONE;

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

    -- fills: bank write, answers, then release
    for m: mshr_t do
      if mshrs[m].state = M_FILL then
        fill_write(m);
        clear_mshr(m);
        wake(WAKE_MSHR);
      endif;
    end;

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

    if !stalled then
      -- advance
      stage[5] := stage[4];
      stage[4] := stage[3];
      stage[3] := stage[2];
      clear_stage(2);

      -- stage 1: set blocking and forced drain
      forced := exists t: twb_t do twb[t].valid & twb[t].age >= TWB_AGE_LIMIT end;
      blocked := set_a_in_flight() | twb_count() > 0;
      if pick != PICK_OTHER_SET & pick != PICK_NONE & blocked & twb_count() > 0 then
        forced := true;
      endif;
      if forced then
      elsif pick = PICK_SLOT0 & !blocked then
        slots[0].state := S_PIPE;
        lookup(2, 0);
      elsif pick = PICK_SLOT1 & !blocked then
        slots[1].state := S_PIPE;
        lookup(2, 1);
      elsif pick = PICK_FILL_SIDE & !blocked then
        for m: mshr_t do
          if stage[2].op = OP_NONE & mshrs[m].state = M_ERR then
            mshrs[m].state := M_ERR_PIPE;
            stage[2].op := OP_FILL_SIDE;
            stage[2].mshr := m;
          endif;
        end;
      elsif pick = PICK_PROBE & !blocked then
        stage[2].op := OP_PROBE;
        stage[2].line := NUM_LINES - 1;
      elsif pick = PICK_OTHER_SET then
        stage[2].op := OP_OTHER_SET;
      endif;
    endif;
  end;
end;

-- properties

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshrs[a].state != M_IDLE & mshrs[b].state != M_IDLE)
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
    if mshrs[m].state != M_IDLE & !mshrs[m].alloc & mshrs[m].merged & mshrs[m].line = l then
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

liveness "every accepted request is answered"
  forall s: slot_t do slots[s].state = S_IDLE end;
