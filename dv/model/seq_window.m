-- Sequence window of abt_seq under a radio channel and a restarting sender.
-- Run: rumur seq_window.m -o seq_window.c && cc -O2 -mcx16 -o seq_window seq_window.c -lpthread && ./seq_window
-- (dv/model/run.sh runs every model of this folder the same way).
--
-- Stream A comes from a sender over a channel that reorders (slots of a
-- scalarset), duplicates, loses and truncates frames. Frames of stream 0xFFF
-- bypass the window. With STREAMS 2, a stream B without a sender offers any
-- number, so that forwarding has a second stream to tell apart; that size
-- does not finish within five minutes, so the model runs with STREAMS 1. The receiver is the RTL pipeline, cycle by
-- cycle: s0 reads the RAM, s1 selects the state (RAM or s4 forward), s2
-- decides, s3 builds the new state and s4 writes it back. Beside it runs a
-- reference of the window rule written with sets of numbers, stepped
-- atomically when a frame leaves s1.

const
  M: 8;          -- sequence modulus (2^16)
  W: 2;          -- window (64)
  F: 3;          -- forward limit, F > W so a jump can pass the window
  R: 2;          -- resync run
  T: 2;          -- time slice modulus (2^32 slices of 65,536 ns)
  TMO: 1;        -- timeout in slices
  CHAN: 2;       -- frames on the radio at once
  AGE: 1;        -- sends a frame may stay on the radio (2F + AGE < M)
  STREAMS: 1;    -- stream 0 is A, stream 1 is B
  GAPMAX: 4;     -- W + F - 1

type
  seq_t: 0..M-1;
  epoch_t: 0..1;
  time_t: 0..T-1;
  count_t: 0..R;
  gap_t: 0..GAPMAX;
  stream_t: 0..STREAMS-1;
  age_t: 0..AGE;

  dec_t: enum {DecFirst, DecWindow, DecSlide, DecTimeout, DecResync,
               DecDuplicate, DecOutOfWindow, DecBypass};

  -- window state, as stored in the RAM
  state_t: record
    valid: boolean;
    high: seq_t;
    hist: array [0..W-1] of boolean;  -- hist[i]: high - i seen
    span: 0..W-1;                     -- high - base, saturated
    count: count_t;
    last: time_t;
  end;

  -- reference state, numbers kept as a set
  ref_t: record
    valid: boolean;
    high: seq_t;
    seen: array [seq_t] of boolean;
    span: 0..W-1;
    count: count_t;
    last: time_t;
  end;

  frame_t: record
    bypass: boolean;
    stream: stream_t;
    n: seq_t;
    e: epoch_t;      -- sender epoch (ghost, stream A only)
  end;

  slot_t: scalarset(CHAN);

  flight_t: record
    used: boolean;
    n: seq_t;
    e: epoch_t;
    age: age_t;
  end;

  s1_t: record
    valid: boolean;
    f: frame_t;
    stalled: boolean;  -- ghost: stalled last cycle
  end;

  s2_t: record
    valid: boolean;
    f: frame_t;
    st: state_t;
    d: seq_t;
    b: seq_t;
    elapsed: time_t;
    t: time_t;         -- time at s1, stamped on acceptance
    want: dec_t;       -- ghost: reference decision
    want_gap: gap_t;
  end;

  s3_t: record
    valid: boolean;
    f: frame_t;
    st: state_t;
    d: seq_t;
    b: seq_t;
    t: time_t;
    dec: dec_t;
    want: dec_t;
    want_gap: gap_t;
  end;

  s4_t: record
    valid: boolean;
    f: frame_t;
    st: state_t;
    dec: dec_t;
    gap: gap_t;
    want: dec_t;
    want_gap: gap_t;
  end;

var
  -- sender and radio
  chan: array [slot_t] of flight_t;

  -- receiver
  now: time_t;
  ram: array [stream_t] of state_t;
  rdata: state_t;
  s1: s1_t;
  s2: s2_t;
  s3: s3_t;
  s4: s4_t;

  -- ghosts
  ref: array [stream_t] of ref_t;
  taken: array [epoch_t] of array [seq_t] of boolean;  -- stream A instances accepted since its last re-base

function sub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + M - b) % M;
end;

function tsub(a: time_t; b: time_t): time_t;
begin
  return (a + T - b) % T;
end;

function is_accept(dec: dec_t): boolean;
begin
  return dec = DecFirst | dec = DecWindow | dec = DecSlide | dec = DecTimeout |
         dec = DecResync | dec = DecBypass;
end;

function is_rebase(dec: dec_t): boolean;
begin
  return dec = DecFirst | dec = DecTimeout | dec = DecResync;
end;

function chan_count(): 0..CHAN;
var c: 0..CHAN;
begin
  c := 0;
  for i: slot_t do
    if chan[i].used then
      c := c + 1;
    endif;
  endfor;
  return c;
end;

procedure chan_remove(i: slot_t);
begin
  undefine chan[i];
  chan[i].used := false;
end;

-- Forget instances with no copy left on the radio or in the pipeline
procedure tidy();
var live: boolean;
begin
  for e: epoch_t do
    for k: seq_t do
      if taken[e][k] then
        live := exists i: slot_t do chan[i].used & chan[i].n = k & chan[i].e = e endexists;
        if s1.valid then
          if !s1.f.bypass & s1.f.stream = 0 & s1.f.n = k & s1.f.e = e then
            live := true;
          endif;
        endif;
        if !live then
          taken[e][k] := false;
        endif;
      endif;
    endfor;
  endfor;
end;

function pipe_empty(): boolean;
begin
  return !s1.valid & !s2.valid & !s3.valid & !s4.valid;
end;

-- Reference: the window rule on a set of numbers
procedure ref_step(f: frame_t; var dec: dec_t; var gap: gap_t);
var r: ref_t; b: seq_t; d: seq_t; expired: boolean; k: seq_t;
    was_in: boolean; now_in: boolean; count: 0..R+1;
begin
  gap := 0;
  if f.bypass then
    dec := DecBypass;
    return;
  endif;
  r := ref[f.stream];
  if !r.valid then
    dec := DecFirst;
  else
    b := sub(r.high, f.n);
    d := sub(f.n, r.high);
    expired := TMO > 0 & tsub(now, r.last) >= TMO;
    if b < W & !r.seen[f.n] then
      dec := DecWindow;
    elsif b >= W & d >= 1 & d <= F then
      dec := DecSlide;
    elsif expired then
      dec := DecTimeout;
    elsif b < W then
      dec := DecDuplicate;
    elsif r.count + 1 >= R then
      dec := DecResync;
    else
      dec := DecOutOfWindow;
    endif;
  endif;

  -- order independence and no second acceptance within the window
  if r.valid & sub(r.high, f.n) < W then
    if !r.seen[f.n] & dec != DecWindow then
      error "unseen number in the window not accepted";
    endif;
    if r.seen[f.n] & (dec != DecDuplicate & dec != DecTimeout) then
      error "seen number in the window not dropped";
    endif;
  endif;

  switch dec
  case DecFirst, DecTimeout, DecResync:
    for k: seq_t do
      r.seen[k] := false;
    endfor;
    r.valid := true;
    r.high := f.n;
    r.seen[f.n] := true;
    r.span := 0;
    r.count := 0;
    r.last := now;
  case DecWindow:
    r.seen[f.n] := true;
    r.count := 0;
    r.last := now;
  case DecSlide:
    -- numbers that leave the window unseen, and numbers jumped over
    for k: seq_t do
      was_in := sub(r.high, k) < W;
      now_in := sub(f.n, k) < W;
      if was_in & !now_in & !r.seen[k] & sub(r.high, k) <= r.span then
        gap := gap + 1;
      endif;
      if !was_in & !now_in & sub(k, r.high) >= 1 & sub(k, r.high) < sub(f.n, r.high) then
        gap := gap + 1;
      endif;
      if !now_in then
        r.seen[k] := false;
      endif;
    endfor;
    if r.span + d >= W - 1 then
      r.span := W - 1;
    else
      r.span := r.span + d;
    endif;
    r.high := f.n;
    r.seen[f.n] := true;
    r.count := 0;
    r.last := now;
  case DecOutOfWindow:
    r.count := r.count + 1;
  else
  endswitch;
  ref[f.stream] := r;

  -- resync run and timeout bounds
  if (dec = DecDuplicate | dec = DecOutOfWindow) & TMO > 0 & tsub(now, r.last) >= TMO then
    error "frame dropped after the timeout";
  endif;
  if r.count >= R then
    error "resync run exceeded";
  endif;

  -- exactly once, per sent frame, while the window is valid
  if !f.bypass & f.stream = 0 then
    if is_rebase(dec) then
      for k: seq_t do
        taken[0][k] := false;
        taken[1][k] := false;
      endfor;
    endif;
    if is_accept(dec) then
      if taken[f.e][f.n] then
        error "sent frame accepted twice";
      endif;
      taken[f.e][f.n] := true;
    endif;
  endif;
end;

-- Pipeline stage s2: classify and decide
function decide(x: s2_t): dec_t;
var behind: boolean; ahead: boolean; expired: boolean;
begin
  if x.f.bypass then
    return DecBypass;
  endif;
  if !x.st.valid then
    return DecFirst;
  endif;
  behind := x.b < W;
  ahead := !behind & x.d <= F;
  expired := TMO > 0 & x.elapsed >= TMO;
  if behind then
    if !x.st.hist[x.b] then
      return DecWindow;
    endif;
  endif;
  if ahead then
    return DecSlide;
  endif;
  if expired then
    return DecTimeout;
  endif;
  if behind then
    return DecDuplicate;
  endif;
  if x.st.count + 1 >= R then
    return DecResync;
  endif;
  return DecOutOfWindow;
end;

-- Clock: one cycle of the whole receiver
procedure clock(take: boolean; f: frame_t);
var n1: s1_t; n2: s2_t; n3: s3_t; n4: s4_t; st: state_t; i: 0..W-1;
    stall: boolean; forward: boolean; write: boolean; dec: dec_t; gap: gap_t;
    rdata_next: state_t; rd: boolean;
begin
  -- s4: write back and report
  write := s4.valid & !s4.f.bypass;
  if s4.valid then
    if s4.dec != s4.want then
      error "pipeline decision differs from the reference";
    endif;
    if s4.gap != s4.want_gap then
      error "pipeline gap count differs from the reference";
    endif;
  endif;

  -- s1 hazard: same stream in s2 or s3
  stall := s1.valid & !s1.f.bypass &
           ((s2.valid & !s2.f.bypass & s2.f.stream = s1.f.stream) |
            (s3.valid & !s3.f.bypass & s3.f.stream = s1.f.stream));
  forward := s1.valid & !s1.f.bypass & s4.valid & !s4.f.bypass &
             s4.f.stream = s1.f.stream;
  if s1.valid & s1.stalled & !stall & !forward then
    error "stalled frame resumed on stale RAM data";
  endif;

  -- s3 -> s4: new state and gap
  undefine n4;
  n4.valid := s3.valid;
  if s3.valid & s3.f.bypass then
    n4.f := s3.f;
    n4.dec := s3.dec;
    n4.want := s3.want;
    n4.want_gap := s3.want_gap;
    n4.gap := 0;
  elsif s3.valid then
    n4.f := s3.f;
    n4.dec := s3.dec;
    n4.want := s3.want;
    n4.want_gap := s3.want_gap;
    n4.gap := 0;
    if s3.dec != DecFirst then
      st := s3.st;
    else
      undefine st;
    endif;
    switch s3.dec
    case DecFirst, DecTimeout, DecResync:
      st.valid := true;
      st.high := s3.f.n;
      for i: 0..W-1 do
        st.hist[i] := (i = 0);
      endfor;
      st.span := 0;
      st.count := 0;
      st.last := s3.t;
    case DecWindow:
      st.hist[s3.b] := true;
      st.count := 0;
      st.last := s3.t;
    case DecSlide:
      for i: 0..W-1 do
        if i + s3.d >= W & i <= s3.st.span & !s3.st.hist[i] then
          n4.gap := n4.gap + 1;
        endif;
      endfor;
      if s3.d > W then
        n4.gap := n4.gap + s3.d - W;
      endif;
      for i: 0..W-1 do
        if i = 0 then
          st.hist[i] := true;
        elsif i >= s3.d then
          st.hist[i] := s3.st.hist[i - s3.d];
        else
          st.hist[i] := false;
        endif;
      endfor;
      if s3.st.span + s3.d >= W - 1 then
        st.span := W - 1;
      else
        st.span := s3.st.span + s3.d;
      endif;
      st.high := s3.f.n;
      st.count := 0;
      st.last := s3.t;
    case DecOutOfWindow:
      st.count := st.count + 1;
    else
    endswitch;
    n4.st := st;
  endif;
  if !n4.valid then
    undefine n4;
    n4.valid := false;
  endif;

  -- s2 -> s3: decision
  undefine n3;
  n3.valid := s2.valid;
  if s2.valid then
    n3.f := s2.f;
    if !s2.f.bypass & s2.st.valid then
      n3.st := s2.st;
      n3.d := s2.d;
      n3.b := s2.b;
    endif;
    n3.t := s2.t;
    n3.dec := decide(s2);
    n3.want := s2.want;
    n3.want_gap := s2.want_gap;
  else
    undefine n3;
    n3.valid := false;
  endif;

  -- s1 -> s2: select, differences, elapsed time, reference step
  undefine n2;
  n2.valid := s1.valid & !stall;
  if n2.valid then
    n2.f := s1.f;
    n2.t := now;
    if !s1.f.bypass then
      if forward then
        n2.st := s4.st;
      else
        n2.st := rdata;
      endif;
      if n2.st.valid then
        n2.d := sub(s1.f.n, n2.st.high);
        n2.b := sub(n2.st.high, s1.f.n);
        n2.elapsed := tsub(now, n2.st.last);
      else
        undefine n2.st;
        n2.st.valid := false;
      endif;
    endif;
    ref_step(s1.f, dec, gap);
    n2.want := dec;
    n2.want_gap := gap;
  else
    undefine n2;
    n2.valid := false;
  endif;

  -- s0 -> s1: commit and RAM read
  rd := false;
  if stall then
    n1 := s1;
    n1.stalled := true;
  elsif take then
    n1.valid := true;
    n1.f := f;
    n1.stalled := false;
    rd := !f.bypass;
  else
    undefine n1;
    n1.valid := false;
  endif;

  -- RAM: one access a cycle, write first, read of the old data
  if write & rd then
    error "RAM read and write in one cycle";
  endif;
  -- The read data of a write cycle, and any read data not taken by s1 in
  -- the next cycle, is left undefined: a stage that used it would stop the
  -- model on a read of an undefined value.
  undefine rdata_next;
  if write then
    ram[s4.f.stream] := s4.st;
  elsif rd then
    rdata_next := ram[f.stream];
  endif;

  rdata := rdata_next;
  s1 := n1;
  s2 := n2;
  s3 := n3;
  s4 := n4;
  tidy();
end;

function commit_ready(): boolean;
var stall: boolean;
begin
  stall := s1.valid & !s1.f.bypass &
           ((s2.valid & !s2.f.bypass & s2.f.stream = s1.f.stream) |
            (s3.valid & !s3.f.bypass & s3.f.stream = s1.f.stream));
  return !stall & !(s4.valid & !s4.f.bypass);
end;

startstate
var k: seq_t; s: stream_t;
begin
  for j: slot_t do
    undefine chan[j];
    chan[j].used := false;
  endfor;
  now := 0;
  for s: stream_t do
    undefine ram[s];
    ram[s].valid := false;
    undefine ref[s];
    ref[s].valid := false;
  endfor;
  undefine rdata;
  undefine s1; s1.valid := false;
  undefine s2; s2.valid := false;
  undefine s3; s3.valid := false;
  undefine s4; s4.valid := false;
  for k: seq_t do
    taken[0][k] := false;
    taken[1][k] := false;
  endfor;
end;

-- Numbers are kept relative to the sender: its next number is always 0,
-- and every stored number moves back by k when the sender moves on.
function back(x: seq_t; k: seq_t): seq_t;
begin
  return (x + M - k) % M;
end;

procedure rotate_state(var st: state_t; k: seq_t);
begin
  if st.valid then
    st.high := back(st.high, k);
  endif;
end;

procedure rotate(k: seq_t);
var seen: array [seq_t] of boolean; tk: array [epoch_t] of array [seq_t] of boolean;
begin
  for i: slot_t do
    if chan[i].used then
      chan[i].n := back(chan[i].n, k);
    endif;
  endfor;
  for s: stream_t do
    rotate_state(ram[s], k);
    if ref[s].valid then
      ref[s].high := back(ref[s].high, k);
      for n: seq_t do
        seen[back(n, k)] := ref[s].seen[n];
      endfor;
      ref[s].seen := seen;
    endif;
  endfor;
  if !isundefined(rdata.valid) then
    rotate_state(rdata, k);
  endif;
  if s1.valid then
    if !s1.f.bypass then
      s1.f.n := back(s1.f.n, k);
    endif;
  endif;
  if s2.valid then
    if !s2.f.bypass then
      s2.f.n := back(s2.f.n, k);
      rotate_state(s2.st, k);
    endif;
  endif;
  if s3.valid then
    if !s3.f.bypass then
      s3.f.n := back(s3.f.n, k);
      if s3.dec != DecFirst then
        rotate_state(s3.st, k);
      endif;
    endif;
  endif;
  if s4.valid then
    if !s4.f.bypass then
      s4.f.n := back(s4.f.n, k);
      rotate_state(s4.st, k);
    endif;
  endif;
  for e: epoch_t do
    for n: seq_t do
      tk[e][back(n, k)] := taken[e][n];
    endfor;
  endfor;
  taken := tk;
end;

-- Sender
ruleset j: slot_t do
rule "send"
  !chan[j].used &
  forall i: slot_t do !chan[i].used | chan[i].age < AGE endforall &
  pipe_empty()
==>
begin
  for i: slot_t do
    if chan[i].used then
      chan[i].age := chan[i].age + 1;
    endif;
  endfor;
  chan[j].used := true;
  chan[j].n := 0;
  chan[j].e := 0;
  chan[j].age := 0;
  taken[0][0] := false;
  rotate(1);
end;
end;

-- The restart number is free relative to the numbers in flight, so every
-- rotation is tried. The old epoch becomes epoch 1.
ruleset k: seq_t do
rule "sender restarts"
  forall i: slot_t do !chan[i].used | chan[i].e = 0 endforall
==>
var n: seq_t;
begin
  for i: slot_t do
    if chan[i].used then
      chan[i].e := 1;
    endif;
  endfor;
  if s1.valid then
    if !s1.f.bypass & s1.f.stream = 0 then
      s1.f.e := 1;
    endif;
  endif;
  if s2.valid then
    if !s2.f.bypass & s2.f.stream = 0 then
      s2.f.e := 1;
    endif;
  endif;
  if s3.valid then
    if !s3.f.bypass & s3.f.stream = 0 then
      s3.f.e := 1;
    endif;
  endif;
  if s4.valid then
    if !s4.f.bypass & s4.f.stream = 0 then
      s4.f.e := 1;
    endif;
  endif;
  for n: seq_t do
    taken[1][n] := taken[0][n];
    taken[0][n] := false;
  endfor;
  rotate(k);
end;
end;

-- Radio
ruleset i: slot_t; j: slot_t do
  rule "radio duplicates"
    chan[i].used & !chan[j].used
  ==>
  begin
    chan[j] := chan[i];
  end;
end;

ruleset i: slot_t do
  rule "radio loses or truncates"
    chan[i].used
  ==>
  begin
    chan_remove(i);
    tidy();
  end;
end;

-- Time
-- Time is kept relative: now stays 0 and every stored time moves back
-- one slice. Only differences are compared, so this loses nothing, and a
-- stream may not idle for a whole turn of the slice counter.
function older(x: time_t): time_t;
begin
  return (x + T - 1) % T;
end;

rule "time passes"
  forall s: stream_t do !ref[s].valid | tsub(now, ref[s].last) < T - 1 endforall
==>
begin
  for s: stream_t do
    if ref[s].valid then
      ref[s].last := older(ref[s].last);
    endif;
    if ram[s].valid then
      ram[s].last := older(ram[s].last);
    endif;
  endfor;
  if !isundefined(rdata.valid) then
    if rdata.valid then
      rdata.last := older(rdata.last);
    endif;
  endif;
  if s2.valid then
    s2.t := older(s2.t);
    if !s2.f.bypass then
      if s2.st.valid then
        s2.st.last := older(s2.st.last);
      endif;
    endif;
  endif;
  if s3.valid then
    s3.t := older(s3.t);
    if !s3.f.bypass & s3.dec != DecFirst then
      s3.st.last := older(s3.st.last);
    endif;
  endif;
  if s4.valid then
    if !s4.f.bypass then
      s4.st.last := older(s4.st.last);
    endif;
  endif;
end;

-- Receiver
rule "cycle, no commit"
  true
==>
var f: frame_t;
begin
  undefine f;
  clock(false, f);
end;

ruleset i: slot_t do
  rule "cycle, commit of stream A"
    chan[i].used & commit_ready()
  ==>
  var f: frame_t;
  begin
    f.bypass := false;
    f.stream := 0;
    f.n := chan[i].n;
    f.e := chan[i].e;
    chan_remove(i);
    clock(true, f);
  end;
end;

ruleset n: seq_t do
  rule "cycle, commit of stream B"
    STREAMS > 1 & commit_ready()
  ==>
  var f: frame_t;
  begin
    f.bypass := false;
    f.stream := 1;
    f.n := n;
    f.e := 0;
    clock(true, f);
  end;
end;

-- One bypass frame at a time, and only next to a frame of stream A: they
-- never touch the window, and more of them only multiply the states.
rule "cycle, commit of stream 0xFFF"
  commit_ready() & !pipe_empty() &
  !(s2.valid & s2.f.bypass) & !(s3.valid & s3.f.bypass) & !(s4.valid & s4.f.bypass)
==>
var f: frame_t;
begin
  undefine f;
  f.bypass := true;
  f.stream := 0;
  clock(true, f);
end;

-- RAM agrees with the reference once the pipeline has drained
invariant "RAM matches the reference when idle"
  !pipe_empty() |
  forall s: stream_t do
    ram[s].valid = ref[s].valid &
    (!ram[s].valid |
     (ram[s].high = ref[s].high & ram[s].count = ref[s].count & ram[s].last = ref[s].last &
      ram[s].span = ref[s].span &
      forall i: 0..W-1 do ram[s].hist[i] = ref[s].seen[(ref[s].high + M - i) % M] endforall))
  endforall;

invariant "reference keeps only numbers of its window"
  forall s: stream_t do
    !ref[s].valid |
    forall k: seq_t do !ref[s].seen[k] | sub(ref[s].high, k) < W endforall
  endforall;
