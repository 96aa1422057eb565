-- Hold pipeline of abt_hold, cycle by cycle: admission with offset records,
-- one arbiter over the slot table and next RAM, loader one slot ahead with
-- the walk after a forward step, direct inserts and the exact-time sorter.
-- Time unit is half a slot. Lead time is zero, so a frame is due at S.

const
  NSLOT: 4;        -- wheel slots
  NSORT: 4;        -- sorter entries
  NFR: 2;          -- frames
  LIMIT: 1;        -- slot_limit, so that two frames can overflow a slot
  LT: 1;           -- late tolerance
  MH: 3;           -- max hold, LT + MH <= horizon - 2 slots
  TMAX: 9;         -- last schedule time explored
  FWDMAX: 1;       -- forward steps in one run
  BACKMAX: 3;      -- backward steps in one run
  BIG: 4 * NSLOT;  -- two turns: every held frame is due and keys may alias
  TEND: TMAX + MH + 2;  -- time runs on without arrivals or steps

type
  tval: 0..TMAX + BIG;
  slotnum: 0..(TMAX + BIG) / 2 + 2;
  fid: 1..NFR;
  fptr: 0..NFR;
  sidx: 0..NSLOT - 1;
  pos: 0..NSORT - 1;
  cnt_t: 0..NSORT;
  off_t: 0..BACKMAX;
  where_t: enum { Idle, Pend, List, Sorter, Gone, Dropped };
  op_t: enum { OpNone, OpAdmitRd, OpAdmitWr, OpLoadRd, OpLoadWr, OpWalk };

  frame_t: record
    loc: where_t;
    r: tval;
    s: tval;
  end;

  entry_t: record
    valid: boolean;
    turn: slotnum;
    loaded: boolean;
    cnt: 0..LIMIT;
    head: fptr;
    tail: fptr;
  end;

  record_t: record
    v: boolean;
    b: tval;
    o: off_t;
    t: 0..TMAX + BIG + BACKMAX + LT + 1;
  end;

var
  now: tval;
  off: off_t;
  fwd_steps: 0..FWDMAX;
  back_steps: 0..BACKMAX;
  fr: array[fid] of frame_t;
  tab: array[sidx] of entry_t;
  nxt: array[fid] of fptr;
  srt: array[pos] of fptr;
  srt_n: cnt_t;
  pend: fptr;
  op: op_t;
  op_slot: slotnum;
  op_frame: fptr;
  walk_ptr: fptr;
  walk_left: 0..LIMIT;
  load_slot: slotnum;
  arb_load_turn: boolean;
  flush: boolean;
  flush_left: 0..NSLOT;
  op_flush: boolean;
  op_drain: boolean;
  flush_started: boolean;
  drain: boolean;
  giant: boolean;
  rec: array[0..1] of record_t;
  floor: record_t;
  max_r_v: boolean;
  max_r: tval;
  max_r_new: boolean;

function slot_of(s: tval): slotnum;
begin
  return s / 2;
end;

function cur_slot(): slotnum;
begin
  return now / 2;
end;

-- Offset in force for release time r (floor handled by the caller)
function offset_of(r: tval): off_t;
begin
  if rec[0].v & r <= rec[0].b then return rec[0].o; endif;
  if rec[1].v & r <= rec[1].b then return rec[1].o; endif;
  return off;
end;

function held(f: fid): boolean;
begin
  return fr[f].loc = List | fr[f].loc = Sorter;
end;

procedure sorter_insert(f: fid);
var p: 0..NSORT;
begin
  assert srt_n < NSORT "sorter overflow";
  p := srt_n;
  for i: pos do
    if p = srt_n & i < srt_n then
      if fr[srt[i]].s > fr[f].s then p := i; endif;
    endif;
  endfor;
  for k := NSORT - 1 to 1 by -1 do
    if k > p & k <= srt_n then srt[k] := srt[k - 1]; endif;
  endfor;
  srt[p] := f;
  srt_n := srt_n + 1;
  fr[f].loc := Sorter;
end;

procedure sorter_pop();
begin
  for k: 0..NSORT - 2 do
    if k + 1 < srt_n then srt[k] := srt[k + 1]; endif;
  endfor;
  srt_n := srt_n - 1;
  undefine srt[srt_n];
end;

procedure retire();
begin
  if floor.v & now > floor.t then undefine floor; floor.v := false; endif;
  if rec[0].v & now > rec[0].t then
    rec[0] := rec[1];
    undefine rec[1];
    rec[1].v := false;
  endif;
end;

-- Backward step: record the largest admitted R with the old offset
procedure back_step();
var newest: 0..1;
begin
  if max_r_v then
    if rec[1].v & !max_r_new then
      rec[1].t := rec[1].b + off + 1 + LT;
    elsif rec[0].v & !rec[1].v & !max_r_new then
      rec[0].t := rec[0].b + off + 1 + LT;
    else
      if rec[1].v then
        floor := rec[0];
        rec[0] := rec[1];
        newest := 1;
      elsif rec[0].v then
        newest := 1;
      else
        newest := 0;
      endif;
      rec[newest].v := true;
      rec[newest].b := max_r;
      rec[newest].o := off;
      rec[newest].t := max_r + off + 1 + LT;
    endif;
  endif;
  max_r_new := false;
  off := off + 1;
end;

-- Arrival: R, offset, policies
procedure arrive(f: fid; r: tval);
var s: 0..TMAX + BIG + 2 * BACKMAX;
begin
  fr[f].r := r;
  if floor.v & r <= floor.b then
    fr[f].loc := Dropped;
  else
    s := r + offset_of(r);
    if s > now + MH then
      fr[f].loc := Dropped;
    elsif s + LT < now then
      fr[f].loc := Dropped;
    else
      -- offset(R) monotonic against every earlier admitted frame
      for g: fid do
        if g != f & fr[g].loc != Idle & fr[g].loc != Dropped & !isundefined(fr[g].s) then
          assert (fr[g].r < r -> fr[g].s <= s) & (fr[g].r > r -> fr[g].s >= s)
            "S not monotonic in R";
        endif;
      endfor;
      fr[f].s := s;
      fr[f].loc := Pend;
      pend := f;
      if !max_r_v | r > max_r then
        max_r := r;
        max_r_v := true;
        max_r_new := true;
      endif;
    endif;
  endif;
end;

function entry_live(k: slotnum): boolean;
begin
  return tab[k % NSLOT].valid & tab[k % NSLOT].turn = k / NSLOT;
end;

-- One cycle of the list engine
procedure list_engine();
var k: slotnum; e: entry_t; f: fid; want_load, want_admit: boolean; d: -8..16;
begin
  switch op
  case OpNone:
    want_load := flush | (load_slot <= cur_slot() + 1);
    want_admit := false;
    if pend != 0 then
      d := slot_of(fr[pend].s) - load_slot;
      -- a frame that passed the policies before a flush goes ahead of the
      -- walk if it can; otherwise it waits for the drain
      if drain then
        want_admit := true;
      elsif flush then
        want_admit := !flush_started & d < NSLOT;
        if want_admit then want_load := false; endif;
      else
        want_admit := d < NSLOT;
      endif;
    endif;
    if want_load & (!want_admit | arb_load_turn) then
      op := OpLoadRd;
      op_slot := load_slot;
      op_flush := flush;
      if flush then flush_started := true; endif;
      arb_load_turn := false;
    elsif want_admit then
      op := OpAdmitRd;
      op_frame := pend;
      op_drain := drain;
      pend := 0;
      arb_load_turn := true;
    endif;

  case OpAdmitRd:
    op := OpAdmitWr;

  case OpAdmitWr:
    f := op_frame;
    k := slot_of(fr[f].s);
    e := tab[k % NSLOT];
    if op_drain then
      -- after a flush every earlier frame is due; the slot table is not used
      if srt_n < NSORT then
        sorter_insert(f);
        op := OpNone; undefine op_frame;
      endif;
    else
    if !entry_live(k) then
      e.valid := true; e.turn := k / NSLOT; e.loaded := k < load_slot; e.cnt := 0;
      undefine e.head; undefine e.tail;
    endif;
    if k < load_slot then
      -- a slot passed by a flush is not live; the frame starts a fresh count
      assert (entry_live(k) & e.loaded) | (!tab[k % NSLOT].valid | tab[k % NSLOT].turn < k / NSLOT)
        "direct insert into a slot never loaded";
    endif;
    if e.cnt >= LIMIT then
      fr[f].loc := Dropped;
      op := OpNone; undefine op_frame;
    elsif k < load_slot then
      if srt_n < NSORT then
        e.cnt := e.cnt + 1;
        tab[k % NSLOT] := e;
        sorter_insert(f);
        op := OpNone; undefine op_frame;
      endif;
    else
      if e.cnt = 0 then
        e.head := f;
      else
        nxt[e.tail] := f;
      endif;
      e.tail := f;
      e.cnt := e.cnt + 1;
      tab[k % NSLOT] := e;
      fr[f].loc := List;
      op := OpNone; undefine op_frame;
    endif;
    endif;

  case OpLoadRd:
    op := OpLoadWr;

  case OpLoadWr:
    k := op_slot;
    e := tab[k % NSLOT];
    walk_left := 0;
    if op_flush then
      if e.valid & !e.loaded & e.cnt > 0 then
        walk_ptr := e.head;
        walk_left := e.cnt;
      endif;
      undefine tab[k % NSLOT];
      tab[k % NSLOT].valid := false;
    elsif entry_live(k) then
      assert !e.loaded "slot loaded twice";
      if e.cnt > 0 then
        walk_ptr := e.head;
        walk_left := e.cnt;
      endif;
      tab[k % NSLOT].loaded := true;
      undefine tab[k % NSLOT].head;
      undefine tab[k % NSLOT].tail;
    else
      assert !(e.valid & !e.loaded & e.cnt > 0) "stale list of another turn";
      tab[k % NSLOT].valid := true;
      tab[k % NSLOT].turn := k / NSLOT;
      tab[k % NSLOT].loaded := true;
      tab[k % NSLOT].cnt := 0;
      undefine tab[k % NSLOT].head;
      undefine tab[k % NSLOT].tail;
    endif;
    op := OpWalk;

  case OpWalk:
    if walk_left > 0 then
      if srt_n < NSORT then
        f := walk_ptr;
        sorter_insert(f);
        if walk_left > 1 then walk_ptr := nxt[f]; endif;
        undefine nxt[f];
        walk_left := walk_left - 1;
      endif;
    endif;
    if walk_left = 0 then
      undefine walk_ptr;
      undefine op_slot;
      op := OpNone;
      if op_flush then
        flush_left := flush_left - 1;
        if flush_left = 0 then
          flush := false;
          drain := giant;
          giant := false;
          load_slot := cur_slot();
        else
          load_slot := load_slot + 1;
        endif;
      else
        load_slot := load_slot + 1;
      endif;
    endif;
  endswitch;
end;

startstate
begin
  now := 0;
  off := 0;
  fwd_steps := 0;
  back_steps := 0;
  for f: fid do
    undefine fr[f];
    fr[f].loc := Idle;
    undefine nxt[f];
  endfor;
  for i: sidx do
    undefine tab[i];
    tab[i].valid := false;
  endfor;
  undefine srt;
  srt_n := 0;
  pend := 0;
  op := OpNone;
  undefine op_slot;
  undefine op_frame;
  undefine walk_ptr;
  walk_left := 0;
  load_slot := 0;
  op_flush := false;
  op_drain := false;
  flush_started := false;
  arb_load_turn := false;
  flush := false;
  flush_left := 0;
  drain := false;
  giant := false;
  undefine rec;
  rec[0].v := false;
  rec[1].v := false;
  undefine floor;
  floor.v := false;
  max_r_v := false;
  undefine max_r;
  max_r_new := false;
end;

-- One clock cycle. dt: time advance (0, 1, a forward step of 3 or BIG, or a
-- backward step); a: arriving frame (0 none) with release time r; ready: egate.
ruleset dt: 0..4; a: fptr; rsel: 0..4; ready: boolean do
rule "cycle"
  (dt = 0 | (dt = 1 & now < TEND) | now < TMAX) &
  (dt <= 1 | (dt <= 3 & fwd_steps < FWDMAX) | (dt = 4 & back_steps < BACKMAX)) &
  (a = 0 | (now <= TMAX & fr[a].loc = Idle & pend = 0 & !flush & !drain & now >= off & now - off + rsel >= 2 &
            (a = 1 | fr[a - 1].loc != Idle))) &
  (a != 0 | rsel = 0)
==>
var released: boolean; h: fid;
begin
  -- release of the sorter head
  released := false;
  if srt_n > 0 & ready then
    h := srt[0];
    -- while a slot list is being walked in, only frames of earlier slots leave
    if fr[h].s <= now & (op != OpWalk | walk_left = 0 | slot_of(fr[h].s) < op_slot) then
      for g: fid do
        if held(g) then
          assert fr[g].s >= fr[h].s "release out of S order";
        endif;
      endfor;
      fr[h].loc := Gone;
      sorter_pop();
      released := true;
    endif;
  endif;
  if drain & srt_n = 0 & pend = 0 & op = OpNone then drain := false; endif;
  if giant | drain then
    for i: pos do
      if i < srt_n then assert fr[srt[i]].s <= now "flushed frame not due"; endif;
    endfor;
  endif;

  list_engine();

  -- arrival, offset and policies
  if a != 0 then
    arrive(a, now - off + rsel - 2);
  endif;

  -- time
  if dt = 1 then
    now := now + 1;
  elsif dt = 2 then
    now := now + 3;
    fwd_steps := fwd_steps + 1;
  elsif dt = 3 then
    now := now + BIG;
    fwd_steps := fwd_steps + 1;
  elsif dt = 4 then
    back_step();
    back_steps := back_steps + 1;
  endif;
  if dt = 3 then giant := true; endif;
  if dt = 3 | (cur_slot() + 1 >= load_slot + NSLOT + 1 & !flush) then
    if !flush then
      flush := true;
      flush_left := NSLOT;
      flush_started := false;
    endif;
  endif;
  retire();

end;
end;

-- A finished run starts again, so that only a stuck state stutters
rule "restart"
  now >= TEND & op = OpNone & pend = 0 & srt_n = 0 & !flush & !drain &
  (forall f: fid do !held(f) endforall)
==>
begin
  now := 0;
  off := 0;
  fwd_steps := 0;
  back_steps := 0;
  for f: fid do
    undefine fr[f];
    fr[f].loc := Idle;
    undefine nxt[f];
  endfor;
  for i: sidx do
    undefine tab[i];
    tab[i].valid := false;
  endfor;
  undefine srt;
  srt_n := 0;
  undefine op_slot;
  undefine op_frame;
  undefine walk_ptr;
  walk_left := 0;
  load_slot := 0;
  op_flush := false;
  op_drain := false;
  flush_started := false;
  arb_load_turn := false;
  flush_left := 0;
  flush := false;
  drain := false;
  giant := false;
  undefine rec;
  rec[0].v := false;
  rec[1].v := false;
  undefine floor;
  floor.v := false;
  max_r_v := false;
  undefine max_r;
  max_r_new := false;
end;

-- Ownership: a held frame is in exactly one list or sorter place
invariant "ownership"
  forall f: fid do
    (fr[f].loc = Sorter ->
       (exists i: pos do i < srt_n & srt[i] = f endexists) &
       !(exists i: pos do exists j: pos do i < j & j < srt_n & srt[i] = f & srt[j] = f
         endexists endexists))
    &
    (fr[f].loc != Sorter -> !(exists i: pos do i < srt_n & srt[i] = f endexists))
  endforall;

function list_frames(i: sidx): 0..NFR;
var n: 0..NFR;
begin
  n := 0;
  for f: fid do
    if fr[f].loc = List & slot_of(fr[f].s) % NSLOT = i then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "list counts"
  forall i: sidx do
    (tab[i].valid & !tab[i].loaded) -> tab[i].cnt = list_frames(i)
  endforall;

invariant "sorter order"
  forall i: pos do
    (i + 1 < srt_n) -> fr[srt[i]].s <= fr[srt[i + 1]].s
  endforall;

invariant "sorter room"
  srt_n <= NSORT;
