-- Hold pipeline of abt_hold, cycle by cycle. Time unit is half a slot, and
-- the lead time is zero, so a frame is due at S.

const
  NSLOT: 4;        -- wheel slots, one turn is 2 * NSLOT half slots
  ABSMOD: 8 * NSLOT;    -- slot numbers run modulo eight turns
  KEYMOD: 2 * ABSMOD;   -- sorter keys in half slots, exact within four turns
  NSORT: 2;        -- sorter entries, slot_limit is at most half of them
  NFR: 2;          -- frames in the unit at once
  NARRIVE: 2;      -- frames in one run, a frame that has left can come again
  LIMIT: 1;        -- slot_limit, so that two frames can overflow a slot
  LT: 1;           -- late tolerance
  LTSLOT: LT / 2;  -- late tolerance in whole slots, as the restart slot uses it
  MH: 3;           -- max hold, LT + MH <= horizon - 2 slots
  TMAX: 6;         -- last time at which frames arrive or steps come, less forward steps
  FWDMAX: 1;       -- forward steps in one run
  WALKMAX: 1;      -- of which walk steps
  SMALLMAX: 1;     -- steps just under a turn
  TURNMAX: 0;      -- turn steps
  GIANTMAX: 0;     -- giant steps
  BACKMAX: 1;      -- backward steps in one run
  LATENCY: 8;      -- cycles from the commit to the cycle that raises the event
  EARLY: 0;        -- 1: the event may also come earlier
  BUSYSTART: 2;    -- cycle after the commit from which busy holds the unit
  LIVE: 0;         -- 1: check that hold is always ready again, slow
  WALKSTEP: 3;     -- forward step that the loader walks
  SMALLSTEP: 7;    -- forward step just under a turn
  TURNSTEP: 12;    -- turn step, 1.5 turns: lag sweep
  BIG: 4 * NSLOT;  -- two turns: sweep and drain
  TURN: 2 * NSLOT;
  TEND: TMAX + MH + 2;  -- time runs on without arrivals or steps, less forward steps
  FWDTOP: WALKMAX * WALKSTEP + SMALLMAX * SMALLSTEP + TURNMAX * TURNSTEP + GIANTMAX * BIG;
  SWEEPMAX: TURNMAX + GIANTMAX;

type
  tval: 0..TEND + FWDTOP + 2;
  slotnum: 0..ABSMOD - 1;
  keynum: 0..KEYMOD - 1;
  fid: 1..NFR;
  fptr: 0..NFR;
  sidx: 0..NSLOT - 1;
  pos: 0..NSORT - 1;
  cnt_t: 0..NSORT;
  off_t: 0..BACKMAX;
  where_t: enum { Idle, Judged, Pend, Queue, Replay, List, Sorter, Gone, Dropped };
  op_t: enum { OpIdle, OpAdmit, OpLoad, OpWalk, OpFetch, OpCapture, OpDrop };
  step_t: enum { NoStep, WalkStep, SmallStep, TurnStep, GiantStep, BackStep };

  frame_t: record
    loc: where_t;
    r: tval;
    s: tval;
    st: boolean;     -- judged before a turn step or a sweep start
    dq: boolean;     -- queued to go straight into the sorter
  end;

  entry_t: record
    valid: boolean;
    turn: 0..7;
    loaded: boolean;
    cnt: 0..LIMIT;
    head: fptr;
    tail: fptr;
  end;

  record_t: record
    v: boolean;
    b: tval;
    o: off_t;
    t: 0..TEND + FWDTOP + BACKMAX + LT + 1;
  end;

var
  now: tval;
  off: off_t;
  fwd_steps: 0..FWDMAX;
  walk_steps: 0..WALKMAX;
  small_steps: 0..SMALLMAX;
  turn_steps: 0..TURNMAX;
  giant_steps: 0..GIANTMAX;
  fwd_size: 0..FWDTOP;    -- forward steps taken in this run
  back_steps: 0..BACKMAX;
  arrivals: 0..NARRIVE;
  committed: step_t;      -- step committed by tbase, its event not yet raised
  commit_age: 0..LATENCY;
  turn_pulse: boolean;    -- step of a turn or more, seen with the new time
  giant_pulse: boolean;   -- step of two turns or more
  fwd_pulse: boolean;     -- forward step of any size
  event_seen: boolean;    -- step event of any kind, busy still high
  fr: array[fid] of frame_t;
  tab: array[sidx] of entry_t;
  nxt: array[fid] of fptr;
  srt: array[pos] of fptr;
  srt_n: cnt_t;
  hst: fptr;              -- stage H: judged, on its way to the pend register
  pend: fptr;             -- pend register, held until its operation ends
  op: op_t;
  op_frame: fptr;
  op_slot: slotnum;
  op_drain: boolean;
  op_replay: boolean;
  op_flush: boolean;
  walk_ptr: fptr;
  walk_left: 0..LIMIT;
  load_slot: slotnum;
  load_turn: boolean;
  flush: boolean;
  flush_started: boolean;
  flush_left: 0..NSLOT;
  restart: slotnum;
  sweep_giant: boolean;
  drain: boolean;
  q_first: fptr;
  q_tail: fptr;
  q_count: 0..NFR;
  rec: array[0..1] of record_t;
  floor: record_t;
  max_r_v: boolean;
  max_r: tval;
  max_r_new: boolean;

-- Slot numbers and keys as the unit keeps them, with wrap-safe distances
function slot_of(s: tval): slotnum;
begin
  return (s / 2) % ABSMOD;
end;

function cur_slot(): slotnum;
begin
  return slot_of(now);
end;

function key_of(s: tval): keynum;
begin
  return s % KEYMOD;
end;

function dist(a: slotnum; b: slotnum): slotnum;
begin
  return (a + ABSMOD - b) % ABSMOD;
end;

function behind(a: slotnum; b: slotnum): boolean;
begin
  return dist(a, b) >= ABSMOD / 2;
end;

-- Key a sorts before key b
function key_before(a: keynum; b: keynum): boolean;
begin
  return (a + KEYMOD - b) % KEYMOD >= KEYMOD / 2;
end;

function key_due(f: fid): boolean;
begin
  return key_before(key_of(fr[f].s), key_of(now + 1));
end;

function stale(f: fid): boolean;
begin
  return fr[f].st;
end;

-- Offset in force for release time r (the floor is handled by the caller)
function offset_of(r: tval): off_t;
begin
  if rec[0].v & r <= rec[0].b then return rec[0].o; endif;
  if rec[1].v & r <= rec[1].b then return rec[1].o; endif;
  return off;
end;

-- Release without the due test, in the sweep and drain of a giant step
function forced_due(): boolean;
begin
  return drain | (flush & sweep_giant);
end;

-- Admitted and not yet released
function held(f: fid): boolean;
begin
  return fr[f].loc = Queue | fr[f].loc = Replay | fr[f].loc = List | fr[f].loc = Sorter;
end;

procedure sorter_insert(f: fid);
var p: 0..NSORT;
begin
  assert srt_n < NSORT "sorter overflow";
  p := srt_n;
  for i: pos do
    if p = srt_n & i < srt_n then
      if key_before(key_of(fr[f].s), key_of(fr[srt[i]].s)) then p := i; endif;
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

-- Arrival: R, offset and the too-early and late policies, into stage H
procedure arrive(f: fid; r: tval);
var s: 0..TEND + FWDTOP + 2 * BACKMAX;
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
      fr[f].st := false;
      fr[f].dq := false;
      fr[f].loc := Judged;
      hst := f;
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

-- Admission operation on the slot entry read in the grant cycle
procedure admit_op();
var f: fid; k: slotnum; e: entry_t; live, direct: boolean; count: 0..LIMIT;
begin
  f := op_frame;
  k := slot_of(fr[f].s);
  e := tab[k % NSLOT];
  live := entry_live(k);
  if live then count := e.cnt; else count := 0; endif;
  direct := behind(k, load_slot);
  if !op_drain & count >= LIMIT then
    -- overflow; a queued frame reads its free request from the info RAM
    fr[f].loc := Dropped;
    if op_replay then op := OpFetch; else op := OpIdle; endif;
  elsif op_drain | direct then
    if srt_n < NSORT then
      if !op_drain then
        assert !op_replay "queued frame finds its slot passed";
        if !live then
          e.valid := true;
          e.turn := k / NSLOT;
          e.loaded := true;
          undefine e.head;
          undefine e.tail;
        endif;
        e.cnt := count + 1;
        tab[k % NSLOT] := e;
      endif;
      sorter_insert(f);
      op := OpIdle;
    endif;
  else
    if live then
      assert !e.loaded "append to a loaded slot";
    else
      e.valid := true;
      e.turn := k / NSLOT;
      e.loaded := false;
    endif;
    if count = 0 then
      e.head := f;
    else
      nxt[e.tail] := f;
    endif;
    e.tail := f;
    e.cnt := count + 1;
    tab[k % NSLOT] := e;
    fr[f].loc := List;
    op := OpIdle;
  endif;
  if op != OpAdmit then
    if !op_replay then pend := 0; endif;
    op_replay := false;
    op_drain := false;
    undefine op_frame;
  endif;
end;

-- Load: read the entry, mark it loaded (or invalid in a sweep), then walk
procedure load_op();
var k: slotnum; e: entry_t;
begin
  k := op_slot;
  e := tab[k % NSLOT];
  walk_left := 0;
  if op_flush then
    -- a sweep walks any list, and the walk slot takes the list's own turn
    if e.valid & !e.loaded & e.cnt > 0 then
      walk_ptr := e.head;
      walk_left := e.cnt;
      op_slot := e.turn * NSLOT + k % NSLOT;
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
end;

-- End of a walk: the next slot, or the restart slot after a sweep
procedure walk_end();
begin
  undefine walk_ptr;
  undefine op_slot;
  op := OpIdle;
  if op_flush then
    if flush_left = 1 then
      flush := false;
      flush_left := 0;
      drain := drain | sweep_giant;
      load_slot := restart;
    else
      flush_left := flush_left - 1;
      load_slot := (load_slot + 1) % ABSMOD;
    endif;
  else
    load_slot := (load_slot + 1) % ABSMOD;
  endif;
end;

startstate
begin
  now := 0;
  off := 0;
  fwd_steps := 0;
  walk_steps := 0;
  small_steps := 0;
  turn_steps := 0;
  giant_steps := 0;
  fwd_size := 0;
  back_steps := 0;
  arrivals := 0;
  committed := NoStep;
  commit_age := 0;
  turn_pulse := false;
  giant_pulse := false;
  fwd_pulse := false;
  event_seen := false;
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
  hst := 0;
  pend := 0;
  op := OpIdle;
  undefine op_frame;
  undefine op_slot;
  op_drain := false;
  op_replay := false;
  op_flush := false;
  undefine walk_ptr;
  walk_left := 0;
  load_slot := 0;
  load_turn := false;
  flush := false;
  flush_started := false;
  flush_left := 0;
  undefine restart;
  sweep_giant := false;
  drain := false;
  q_first := 0;
  q_tail := 0;
  q_count := 0;
  undefine rec;
  rec[0].v := false;
  rec[1].v := false;
  undefine floor;
  floor.v := false;
  max_r_v := false;
  undefine max_r;
  max_r_new := false;
end;

-- A due head holds time and steps up once it is more than the late
-- tolerance and half a slot behind, because egate takes every frame within
-- a few cycles and a half slot lasts 46.
function head_taken(): boolean;
begin
  return srt_n = 0 | !key_before(key_of(fr[srt[0]].s), (now % KEYMOD + KEYMOD - LT - 1) % KEYMOD);
end;

-- Time moves on once the loader has loaded the slot that time moves into,
-- as the unit sees it
function time_may_advance(): boolean;
begin
  return behind(slot_of(now + 1), load_slot) & head_taken();
end;

function stale_waiting(): boolean;
begin
  return (hst != 0 & stale(hst)) | (pend != 0 & stale(pend));
end;

-- tbase_step_busy as the list engine sees it, registered in the unit
function step_busy(): boolean;
begin
  return (committed != NoStep & commit_age >= BUSYSTART) | event_seen;
end;

function loader_lags(): boolean;
begin
  return dist((cur_slot() + 1) % ABSMOD, load_slot) < ABSMOD / 2;
end;

-- hold_tbase_ready. The step flags count too, because a step of four turns
-- or more leaves the loader reading as ahead in the cycle of its event.
function hold_ready(): boolean;
begin
  return !flush & q_count = 0 & !drain & !stale_waiting() & !loader_lags() &
         !event_seen;
end;

-- Steps tbase may commit. The loader has caught up, so only the limits of
-- the run and the head taken by egate remain.
function step_allowed(kind: step_t): boolean;
begin
  if !hold_ready() | committed != NoStep | !head_taken() | now - fwd_size >= TMAX then
    return false;
  endif;
  switch kind
  case NoStep:
    return false;
  case WalkStep:
    return fwd_steps < FWDMAX & walk_steps < WALKMAX;
  case SmallStep:
    return fwd_steps < FWDMAX & small_steps < SMALLMAX;
  case TurnStep:
    return fwd_steps < FWDMAX & turn_steps < TURNMAX;
  case GiantStep:
    return fwd_steps < FWDMAX & giant_steps < GIANTMAX;
  case BackStep:
    return back_steps < BACKMAX;
  endswitch;
end;

function act_step(act: 2..12): step_t;
begin
  switch act
  case 2, 8: return WalkStep;
  case 3, 9: return SmallStep;
  case 4, 10: return TurnStep;
  case 5, 11: return GiantStep;
  else return BackStep;
  endswitch;
end;

-- One clock cycle. act: 0 time stands, 1 it moves on half a slot, 2 to 6
-- tbase commits a step of that kind, 7 the committed step's event comes
-- early, 8 to 12 a commit as 2 to 6 while time moves on. The event comes
-- LATENCY cycles after the commit at the latest, and time stands in its
-- cycle. a: arriving frame (0 none) with release time local + rsel - 1;
-- ready: egate takes a frame.
ruleset act: 0..12; a: fptr; rsel: 0..MH + 1; ready: boolean do
rule "cycle"
  (a != 0 | rsel = 0) & (!ready | srt_n > 0) &
  ((act != 1 & act < 8) | !(committed != NoStep & commit_age = LATENCY)) &
  (act != 7 | (EARLY = 1 & committed != NoStep & commit_age < LATENCY)) &
  (act < 2 | act = 7 | step_allowed(act_step(act))) &
  ((act != 1 & act < 8) |
   ((now - fwd_size < TEND & time_may_advance() & !flush & q_count = 0 & !drain) |
    (now - fwd_size < TMAX & fwd_steps = 0))) &
  (a = 0 | (now - fwd_size <= TMAX & now >= off & now - off + rsel >= 1 &
            ((fr[a].loc = Idle & (a = 1 | fr[a - 1].loc != Idle)) |
             ((fr[a].loc = Gone | fr[a].loc = Dropped) & arrivals < NARRIVE &
              !(exists g: fid do fr[g].loc = Idle endexists)))))
==>
var
  h: fid;
  k: slotnum;
  adm: boolean; f: fid; stl: boolean;
  listable, queueable, queue_open, frozen, ahead, sweep_wait: boolean;
  want_load, want_replay, want_admit: boolean;
  grant_load, grant_replay, grant_admit: boolean;
  lag: slotnum; lag_behind: boolean;
  force_due, h_move, fetch, trigger, drain_done, lag_turn: boolean;
  giant_now, turn_now, hold_head, busy: boolean;
  kind, event: step_t;
begin
  -- Signals at the start of the cycle
  giant_now := giant_pulse;
  turn_now := turn_pulse;
  busy := step_busy();
  force_due := forced_due();
  fetch := op = OpFetch;
  h_move := hst != 0 & pend = 0 & !fetch;
  lag := dist((cur_slot() + 1) % ABSMOD, load_slot);
  lag_behind := lag < ABSMOD / 2;
  lag_turn := lag_behind & lag > NSLOT;
  drain_done := drain & srt_n = 0 & q_count = 0 & op = OpIdle & !stale_waiting();
  -- Busy keeps the loader where it is and a lag from starting a sweep, but
  -- the forward step's own event may start one
  trigger := !flush & q_count = 0 & (giant_now | (lag_turn & (!busy | fwd_pulse)));
  hold_head := !flush & srt_n < NSORT &
               ((op = OpAdmit & op_drain) | (q_count != 0 & fr[q_first].dq));

  -- Release of the sorter head. The admission write and a free-request read
  -- of the info RAM go first. While a list is walked, only frames of earlier
  -- slots leave, and while stale frames of the queue go into the sorter the
  -- head waits.
  -- Egate may stall, but outside a giant step's sweep and drain, where time
  -- stands, it takes a head that is more than the late tolerance and half a
  -- slot past its S, because its queues take every frame
  if srt_n > 0 & (ready | (!force_due & fr[srt[0]].s + LT + 1 < now)) & !h_move & !fetch & !hold_head then
    h := srt[0];
    if (force_due | key_due(h)) &
       (op != OpWalk | walk_left = 0 | behind(slot_of(fr[h].s), op_slot)) then
      assert fr[h].s <= now "frame released before its S";
      for g: fid do
        if held(g) then
          assert fr[g].s >= fr[h].s "release out of S order";
        endif;
      endfor;
      fr[h].loc := Gone;
      sorter_pop();
    endif;
  endif;

  -- Arbiter and list operations
  switch op
  case OpIdle:
    adm := pend != 0;
    want_admit := false;
    if adm then
      f := pend;
      k := slot_of(fr[f].s);
      stl := stale(f);
      listable := behind(k, load_slot) | dist(k, load_slot) < NSLOT;
    endif;
    queue_open := flush | q_count != 0;
    if adm & queue_open then
      queueable := stl | dist(k, restart) < NSLOT;
    endif;
    frozen := drain | q_count != 0;
    ahead := flush & !flush_started & adm & stl & listable;
    sweep_wait := !flush_started & ((hst != 0 & stale(hst)) | (adm & stl));
    if flush then
      want_load := !sweep_wait;
    else
      want_load := lag_behind & !frozen & !busy;
    endif;
    want_replay := !flush & q_count != 0;
    if adm then
      if ahead then
        want_admit := true;
      elsif queue_open then
        want_admit := queueable;
      elsif stl then
        want_admit := true;
      elsif frozen then
        want_admit := dist(k, load_slot) < NSLOT;
      else
        want_admit := listable;
      endif;
    endif;
    grant_load := want_load & (!want_admit | load_turn);
    grant_replay := want_replay & (!want_admit | load_turn);
    grant_admit := want_admit & !grant_load & !grant_replay;
    if grant_load then
      op := OpLoad;
      op_slot := load_slot;
      op_flush := flush;
      load_turn := false;
      if flush then flush_started := true; endif;
    elsif grant_replay then
      op := OpAdmit;
      op_replay := true;
      op_frame := q_first;
      op_drain := fr[q_first].dq;
      fr[q_first].dq := false;
      fr[q_first].loc := Replay;
      if q_count = 1 then
        q_first := 0;
        q_tail := 0;
      else
        q_first := nxt[q_first];
        undefine nxt[op_frame];
      endif;
      q_count := q_count - 1;
      load_turn := false;
    elsif grant_admit then
      load_turn := true;
      if queue_open & !ahead then
        -- Append to the sweep queue in one cycle
        if q_count = 0 then
          q_first := f;
        else
          nxt[q_tail] := f;
        endif;
        q_tail := f;
        q_count := q_count + 1;
        fr[f].loc := Queue;
        fr[f].dq := stl & (sweep_giant | behind(k, restart));
        pend := 0;
      else
        op := OpAdmit;
        op_replay := false;
        op_drain := stl & !ahead & !listable;
        op_frame := f;
      endif;
    endif;

  case OpAdmit:
    admit_op();

  case OpLoad:
    load_op();

  case OpWalk:
    if walk_left > 0 then
      if srt_n < NSORT then
        f := walk_ptr;
        sorter_insert(f);
        if walk_left > 1 then walk_ptr := nxt[f]; endif;
        undefine nxt[f];
        walk_left := walk_left - 1;
      endif;
    else
      walk_end();
    endif;

  case OpFetch:
    op := OpCapture;

  case OpCapture:
    op := OpDrop;

  case OpDrop:
    op := OpIdle;
  endswitch;
  if op != OpLoad & op != OpWalk then
    op_flush := false;
  endif;

  -- Turn step taken up or sweep started: frames in stage H and the pend
  -- register are stale
  if turn_now | trigger then
    if hst != 0 then fr[hst].st := true; endif;
    if pend != 0 then fr[pend].st := true; endif;
  endif;

  -- Sweep trigger and drain
  if trigger then
    flush := true;
    flush_started := false;
    flush_left := NSLOT;
    restart := (cur_slot() + ABSMOD - LTSLOT - 2) % ABSMOD;
    sweep_giant := giant_now;
  endif;
  if drain_done then drain := false; endif;
  if !flush & !trigger & q_count = 0 then
    sweep_giant := false;
    undefine restart;
  endif;

  -- Stage H to the pend register, then a new arrival into stage H, which
  -- is closed while busy
  if h_move then
    pend := hst;
    fr[pend].loc := Pend;
    hst := 0;
  endif;
  if a != 0 & hst = 0 & !busy then
    arrive(a, now - off + rsel - 1);
    arrivals := arrivals + 1;
  endif;

  -- Commit and event of a step
  if act >= 2 & act != 7 then kind := act_step(act); else kind := NoStep; endif;
  if kind != NoStep then
    committed := kind;
    commit_age := 0;
  elsif committed != NoStep then
    commit_age := commit_age + 1;
  endif;
  event := NoStep;
  if committed != NoStep & (act = 7 | commit_age = LATENCY) then
    event := committed;
    committed := NoStep;
    commit_age := 0;
  endif;
  if event != NoStep then
    assert !flush & q_count = 0 & !drain & !stale_waiting() & !event_seen
      "step event while one is handled";
    cover "step event with a frame in admission" hst != 0 | pend != 0;
  endif;

  -- Time
  turn_pulse := false;
  giant_pulse := false;
  fwd_pulse := false;
  event_seen := event != NoStep;
  switch event
  case NoStep:
    if act = 1 | act >= 8 then now := now + 1; endif;
  case WalkStep:
    now := now + WALKSTEP;
    fwd_steps := fwd_steps + 1;
    walk_steps := walk_steps + 1;
    fwd_size := fwd_size + WALKSTEP;
    fwd_pulse := true;
  case SmallStep:
    now := now + SMALLSTEP;
    fwd_steps := fwd_steps + 1;
    small_steps := small_steps + 1;
    fwd_size := fwd_size + SMALLSTEP;
    fwd_pulse := true;
  case TurnStep:
    now := now + TURNSTEP;
    fwd_steps := fwd_steps + 1;
    turn_steps := turn_steps + 1;
    fwd_size := fwd_size + TURNSTEP;
    fwd_pulse := true;
    turn_pulse := true;
  case GiantStep:
    now := now + BIG;
    fwd_steps := fwd_steps + 1;
    giant_steps := giant_steps + 1;
    fwd_size := fwd_size + BIG;
    fwd_pulse := true;
    turn_pulse := true;
    giant_pulse := true;
  case BackStep:
    back_step();
    back_steps := back_steps + 1;
  endswitch;
  retire();

  -- Without the due test every sorter entry is due
  if forced_due() then
    for i: pos do
      if i < srt_n then assert fr[srt[i]].s <= now "frame released without the due test not due"; endif;
    endfor;
  endif;
end;
end;

rule "restart"
  now - fwd_size >= TEND & op = OpIdle & hst = 0 & pend = 0 & srt_n = 0 & q_count = 0 & !flush & !drain &
  committed = NoStep & !event_seen & (forall f: fid do !held(f) endforall)
==>
begin
  now := 0;
  off := 0;
  fwd_steps := 0;
  walk_steps := 0;
  small_steps := 0;
  turn_steps := 0;
  giant_steps := 0;
  fwd_size := 0;
  back_steps := 0;
  arrivals := 0;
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
  undefine op_frame;
  undefine op_slot;
  undefine walk_ptr;
  walk_left := 0;
  load_slot := 0;
  load_turn := false;
  flush_started := false;
  flush_left := 0;
  q_first := 0;
  q_tail := 0;
  undefine rec;
  rec[0].v := false;
  rec[1].v := false;
  undefine floor;
  floor.v := false;
  max_r_v := false;
  undefine max_r;
  max_r_new := false;
end;

-- Queue and list membership, following the next RAM
function in_chain(first: fptr; len: 0..NFR; f: fid): boolean;
var p: fptr; found: boolean;
begin
  found := false;
  p := first;
  for i: 1..NFR do
    if i <= len then
      if p = f then found := true; endif;
      if i < len then p := nxt[p]; endif;
    endif;
  endfor;
  return found;
end;

function in_walk(f: fid): boolean;
begin
  return op = OpWalk & walk_left > 0 & in_chain(walk_ptr, walk_left, f);
end;

function in_slot_list(i: sidx; f: fid): boolean;
begin
  return tab[i].valid & !tab[i].loaded & tab[i].cnt > 0 & in_chain(tab[i].head, tab[i].cnt, f);
end;

function in_list(f: fid): boolean;
begin
  return exists i: sidx do in_slot_list(i, f) endexists;
end;

-- Ownership: every frame is in exactly one place
invariant "ownership"
  forall f: fid do
    ((fr[f].loc = Sorter) = (exists i: pos do i < srt_n & srt[i] = f endexists)) &
    (fr[f].loc = Sorter ->
       !(exists i: pos do exists j: pos do i < j & j < srt_n & srt[i] = f & srt[j] = f
         endexists endexists)) &
    ((fr[f].loc = Judged) = (hst = f)) &
    ((fr[f].loc = Pend) = (pend = f)) &
    ((fr[f].loc = Replay) = (op = OpAdmit & op_replay & op_frame = f)) &
    ((fr[f].loc = Queue) = (q_count > 0 & in_chain(q_first, q_count, f))) &
    (fr[f].loc = List -> (in_walk(f) != in_list(f))) &
    (fr[f].loc = List & !in_walk(f) -> in_slot_list(slot_of(fr[f].s) % NSLOT, f)) &
    (fr[f].loc != List -> !in_walk(f) & !in_list(f))
  endforall;

function list_frames(i: sidx): 0..NFR;
var n: 0..NFR;
begin
  n := 0;
  for f: fid do
    if fr[f].loc = List & slot_of(fr[f].s) % NSLOT = i & !in_walk(f) then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "list counts"
  forall i: sidx do
    (tab[i].valid & !tab[i].loaded) -> tab[i].cnt = list_frames(i)
  endforall;

function queue_frames(): 0..NFR;
var n: 0..NFR;
begin
  n := 0;
  for f: fid do
    if fr[f].loc = Queue then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "queue count"
  q_count = queue_frames();

-- A unit with nothing to do holds no frame that is due
invariant "due frame left while the unit is idle"
  (op = OpIdle & hst = 0 & pend = 0 & !flush & q_count = 0 & !drain & !event_seen & !step_busy() &
   behind((cur_slot() + 1) % ABSMOD, load_slot) & (srt_n = 0 | !key_due(srt[0]))) ->
  forall f: fid do held(f) -> fr[f].s > now endforall;

invariant "sorter order"
  forall i: pos do
    (i + 1 < srt_n) -> fr[srt[i]].s <= fr[srt[i + 1]].s
  endforall;

-- Reached states, printed with their counts
cover "record live" BACKMAX = 0 | rec[0].v;
cover "sorter full" srt_n = NSORT;
cover "walk of a skipped slot" WALKMAX + SMALLMAX = 0 | op = OpWalk & walk_left > 0 & !op_flush & dist(cur_slot(), op_slot) >= 2 &
  dist(cur_slot(), op_slot) < NSLOT;
cover "lag sweep" TURNMAX = 0 | flush & !sweep_giant & flush_started;
cover "giant sweep" GIANTMAX = 0 | flush & sweep_giant & flush_started;
cover "stale frame ahead of the sweep" SWEEPMAX = 0 | NFR < 3 | flush & (exists f: fid do fr[f].loc = List & stale(f) endexists);
cover "frame queued in a sweep" SWEEPMAX = 0 | flush & q_count > 0;
cover "two frames queued" SWEEPMAX = 0 | q_count = 2;
cover "queued frame admitted" SWEEPMAX = 0 | op = OpAdmit & op_replay & !op_drain;
cover "queued frame overflows" SWEEPMAX = 0 | op = OpFetch;
cover "new frame waits behind the queue" SWEEPMAX = 0 | !flush & q_count > 0 & pend != 0;
cover "walk from the restart slot" SWEEPMAX = 0 | !flush & q_count = 0 & !drain & dist(cur_slot(), load_slot) >= LTSLOT + 2 &
  dist(cur_slot(), load_slot) < NSLOT;
cover "drain" GIANTMAX = 0 | drain & srt_n > 0;
cover "load under way as busy rises" FWDMAX = 0 | committed != NoStep & commit_age = BUSYSTART &
  (op = OpLoad | op = OpWalk);
cover "two forward steps" FWDMAX < 2 | fwd_steps = 2;
cover "two sweeps" SWEEPMAX < 2 | FWDMAX < 2 | turn_steps + giant_steps = 2;
cover "two records live" BACKMAX < 2 | rec[1].v;
cover "floor live" BACKMAX < 3 | floor.v;

-- Every step is taken up in full, so tbase can always commit the next one
liveness "ready again" LIVE = 0 | hold_ready();
