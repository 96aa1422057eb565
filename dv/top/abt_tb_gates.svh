// Gate control list as software programmed it, and the window check of m_eth frames

typedef class abt_r2e_board;

localparam longint GuardAllowanceNs = 128;
localparam longint DropSlackNs = 32;
localparam longint LeadNs = 160;
localparam longint SwitchMarginNs = 8192;
localparam int ShortEntryNs = 17;
localparam int RealignClocks = 85;
localparam longint HoldLeadNs = 128;


localparam string GateCoverClosed = "gate_held_closed";
localparam string GateCoverGuard = "gate_held_guard_band";
localparam string GateCoverDrop = "gate_window_drop";

// Wire time plus the start allowance, in whole ns as egate computes it
function automatic longint abt_gate_need_ns(int len);
  return (longint'(len + 24) * 4 + 4) / 5 + GuardAllowanceNs;
endfunction

// (len + 24) x 0.8 ns in units of 2^-16 ns, rounded up
function automatic abt_tb_time_t abt_wire_time(int len);
  return abt_tb_time_t'((longint'(len + 24) * 4 * 65536 + 4) / 5);
endfunction

// One list in force: gates and entry ends within the cycle, on the grid base + n x cycle_time
class abt_gate_list;
  bit [7:0] gates[$];
  longint unsigned ends[$];
  longint unsigned cycle_time;
  bit [63:0] base;
  bit inexact;

  function new(bit [7:0] bank_gates[64], bit [31:0] bank_intervals[64], int length, longint unsigned cycle_time,
               bit [63:0] base);
    longint unsigned sum;
    longint unsigned start;
    this.cycle_time = cycle_time;
    this.base = base;
    sum = 0;
    for (int i = 0; i < length; i++) begin
      // An entry of interval 0 lasts no time and never closes a run, unless it is the
      // last entry, which runs to the end of the cycle.
      if (bank_intervals[i] == 0 && i != length - 1) continue;
      start = sum;
      sum += bank_intervals[i];
      gates.push_back(bank_gates[i]);
      if (i == length - 1 || sum >= cycle_time) begin
        ends.push_back(cycle_time);
        if (cycle_time - start < ShortEntryNs) inexact = 1;
        break;
      end
      ends.push_back(sum);
      if (bank_intervals[i] < ShortEntryNs) inexact = 1;
    end
  endfunction

  function bit never_closes(int c);
    foreach (gates[k]) if (!gates[k][c]) return 0;
    return 1;
  endfunction

  // Longest open run of a class in ns, counting runs that wrap into the next cycle; -1 if it never closes
  function longint longest_run(int c);
    longint best;
    longint run;
    longint unsigned start;
    if (never_closes(c)) return -1;
    best = 0;
    run = 0;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (gates[k]) begin
        start = k == 0 ? 0 : ends[k-1];
        if (gates[k][c]) run += longint'(ends[k] - start);
        else run = 0;
        if (run > best) best = run;
      end
    end
    return best;
  endfunction

  function bit [79:0] cycle_units();
    return abt_tb_time_t'(cycle_time) << 16;
  endfunction

  // Position of local time t in its cycle, units of 2^-16 ns
  function bit [79:0] offset_of(abt_tb_time_t t);
    bit [79:0] rel;
    bit [79:0] rest;
    rel = t - (abt_tb_time_t'(base) << 16);
    if (!rel[79]) return rel % cycle_units();
    rest = (-rel) % cycle_units();
    return rest == 0 ? 0 : cycle_units() - rest;
  endfunction

  function int entry_at(bit [79:0] offset);
    foreach (ends[k]) if (offset < (abt_tb_time_t'(ends[k]) << 16)) return k;
    return ends.size() - 1;
  endfunction

  function bit open_at(int c, abt_tb_time_t t);
    return gates[entry_at(offset_of(t))][c];
  endfunction

  // Walks the entries from t until the gate of class c changes to want_open, or limit is
  // reached; returns the instant of the change, or limit
  function abt_tb_time_t next_change(int c, abt_tb_time_t t, bit want_open, abt_tb_time_t limit);
    bit [79:0] offset;
    int k;
    abt_tb_time_t at;
    offset = offset_of(t);
    k = entry_at(offset);
    at = t;
    for (int steps = 0; steps < 1_000_000; steps++) begin
      if (gates[k][c] == want_open) return at;
      at = at + ((abt_tb_time_t'(ends[k]) << 16) - offset);
      if (abt_time_diff(at, limit) >= 0) return limit;
      offset = abt_tb_time_t'(ends[k]) << 16;
      k++;
      if (k == ends.size()) begin
        k = 0;
        offset = 0;
      end
    end
    return limit;
  endfunction

  function string describe();
    string s;
    s = $sformatf("base %0d cycle %0d:", base, cycle_time);
    foreach (gates[k]) s = {s, $sformatf(" %02x..%0d", gates[k], ends[k])};
    return s;
  endfunction
endclass

// A stretch of local time with one list in force (null: every gate open)
class abt_gate_segment;
  abt_tb_time_t from;
  abt_gate_list list;
  bit unknown;
  bit is_switch;
  abt_tb_time_t requested_at;
endclass

// Local time runs without a step through one era
class abt_gate_era;
  longint unsigned first_cycle;
  abt_tb_time_t first_local;
  bit after_step;
  abt_tb_time_t committed_until;
  abt_tb_time_t realigned_at;
  abt_gate_segment segments[$];

  function abt_gate_segment segment_at(abt_tb_time_t t);
    abt_gate_segment found;
    found = segments[0];
    foreach (segments[i]) if (abt_time_diff(t, segments[i].from) >= 0) found = segments[i];
    return found;
  endfunction
endclass

class abt_gate_check;
  abt_expect e;
  abt_frame f;
  longint unsigned due_cycle;
endclass

// Follows what software writes on APB and what local time does, and checks each
// m_eth frame against the list that was in force at every instant of its transmission
class abt_gate_model;
  string name;
  virtual abt_ctl_if ctl;
  virtual abt_apb_if apb;
  abt_time_monitor tmon;
  abt_stream_sink sink;
  abt_r2e_board board;

  // registers
  bit enable;
  int unsigned list_length;
  longint unsigned cycle_time;
  bit [31:0] base_staged;
  bit [63:0] base;
  bit [7:0] entry_gates;
  bit [31:0] entry_interval;

  // banks and the change in progress
  bit [7:0] bank_gates[2][64];
  bit [31:0] bank_intervals[2][64];
  bit oper_bank;
  abt_gate_list oper;
  bit pending;
  int unsigned pending_length;
  longint unsigned pending_cycle;
  bit [63:0] pending_base;
  abt_tb_time_t switch_lo;
  abt_tb_time_t switch_hi;
  abt_tb_time_t switch_planned_at;
  bit switch_started;
  bit enable_seen;
  abt_tb_time_t enable_change_at;
  bit enable_changing;
  bit oper_valid;

  // The switch last taken, from the first clock at or past its instant to the block's
  // own switch clock. Frame checks wait while a strobe can still take it back.
  bit switch_open;
  longint unsigned first_cycle_at;
  longint unsigned switch_cycle;
  abt_tb_time_t taken_at;
  abt_gate_list taken_from;
  bit taken_valid;
  abt_gate_era taken_era;
  abt_gate_segment taken_segment;
  abt_tb_time_t strobe_at;
  bit status_checks;

  // time
  bit running;
  abt_tb_time_t now;
  abt_tb_time_t previous;
  abt_tb_time_t increment;
  longint unsigned cycle;
  abt_gate_era eras[$];
  abt_gate_check checks[$];

  // figures
  longint unsigned judged;
  longint unsigned checked;
  longint unsigned exempt_step;
  longint unsigned exempt_unknown;
  longint unsigned chosen_before_request;
  longint unsigned end_unchecked;
  longint unsigned switches;
  longint unsigned steps_seen;
  longint unsigned taken_back[int];
  longint unsigned status_reads_checked;
  bit stalled;
  longint unsigned stall_cycle;

  // When set, only a frame that may have been requested before the change request (or the
  // entry write) leaves as committed, and it is checked against the list before the switch
  bit judge_from_request;
  // Instants before which a test knows a frame cannot have been requested, by uid
  abt_tb_time_t request_floor[int unsigned];

  function new(string name, virtual abt_ctl_if ctl, virtual abt_apb_if apb, abt_time_monitor tmon, abt_stream_sink sink);
    this.name = name;
    this.ctl = ctl;
    this.apb = apb;
    this.tmon = tmon;
    this.sink = sink;
    increment = abt_tb_time_t'(IncrementTb >> 16);
    if (!abt_cover::hits.exists(GateCoverClosed)) abt_cover::hits[GateCoverClosed] = 0;
    if (!abt_cover::hits.exists(GateCoverGuard)) abt_cover::hits[GateCoverGuard] = 0;
    if (!abt_cover::hits.exists(GateCoverDrop)) abt_cover::hits[GateCoverDrop] = 0;
    reset();
  endfunction

  function void reset();
    enable = 0;
    list_length = 1;
    cycle_time = 1_000_000;
    base_staged = 0;
    base = 0;
    entry_gates = 0;
    entry_interval = 0;
    foreach (bank_gates[b, i]) begin
      bank_gates[b][i] = 0;
      bank_intervals[b][i] = 0;
    end
    oper_bank = 0;
    oper = null;
    pending = 0;
    switch_started = 0;
    enable_seen = 0;
    enable_changing = 0;
    oper_valid = 0;
    switch_open = 0;
    switch_cycle = 0;
    running = 0;
    eras = {};
    checks = {};
  endfunction

  function abt_gate_list in_force();
    return enable_seen ? oper : null;
  endfunction

  function abt_gate_list pending_list();
    abt_gate_list list;
    list = new(bank_gates[!oper_bank], bank_intervals[!oper_bank], pending_length, pending_cycle, pending_base);
    return list;
  endfunction

  function abt_tb_time_t clocks(longint n);
    return abt_tb_time_t'(n) * increment;
  endfunction

  function abt_tb_time_t enable_settle();
    return clocks(1) + (abt_tb_time_t'(LeadNs + GuardAllowanceNs) << 16);
  endfunction

  // First cycle start at or after both the base and T + 8,192 ns
  function abt_tb_time_t switch_instant(abt_tb_time_t t);
    bit [63:0] earliest;
    bit [63:0] r;
    earliest = t[79:16] + SwitchMarginNs;
    if (pending_base >= earliest) return abt_tb_time_t'(pending_base) << 16;
    r = (earliest - pending_base) % pending_cycle;
    return abt_tb_time_t'(r == 0 ? earliest : earliest + pending_cycle - r) << 16;
  endfunction

  function void plan_switch(abt_tb_time_t t_lo, abt_tb_time_t t_hi);
    switch_lo = switch_instant(t_lo);
    switch_hi = switch_instant(t_hi);
    switch_started = 0;
    abt_log::note($sformatf("%s switch planned at %s%s", name, abt_time_str(switch_lo),
                            switch_lo == switch_hi ? "" : {" or up to ", abt_time_str(switch_hi)}));
  endfunction

  // Segment changes land in the current era at the given local time
  function void add_segment(abt_tb_time_t from, abt_gate_list list, bit unknown = 0);
    abt_gate_segment s;
    s = new();
    s.from = from;
    s.list = list;
    s.unknown = unknown;
    eras[$].segments.push_back(s);
  endfunction

  // APB write that completes at the coming edge
  function void apb_write(bit [11:0] addr, bit [31:0] data);
    bit strobe;
    strobe = (addr == RegQbvCtrl && data[1]) || (addr == RegQbvEntryCtrl && data[31]);
    if (strobe) strobe_at = now;
    // up to the switch clock a strobe still replaces the pending change
    if (strobe && switch_open && cycle <= switch_cycle) reopen_switch();

    case (addr)
      RegQbvCtrl: begin
        enable_write(data[0], now);
        if (data[1]) change_request(now);
      end
      RegQbvListLength: list_length = data[6:0];
      RegQbvCycleTime: cycle_time = data;
      RegQbvBaseLo: base_staged = data;
      RegQbvBaseHi: base = {data, base_staged};
      RegQbvEntryGates: entry_gates = data[7:0];
      RegQbvEntryInterval: entry_interval = data;
      RegQbvEntryCtrl: if (data[31]) entry_write(data[5:0], now);
      default: ;
    endcase
  endfunction

  function void enable_write(bit value, abt_tb_time_t at);
    if (value != enable) begin
      enable = value;
      enable_changing = 1;
      enable_change_at = at;
    end
  endfunction

  function void entry_write(int index, abt_tb_time_t at);
    bank_gates[!oper_bank][index] = entry_gates;
    bank_intervals[!oper_bank][index] = entry_interval;
    // An entry write to the pending list counts as a new request with the same values, so
    // the switch moves and the run table is built again well before it
    if (pending) begin
      plan_switch(at + clocks(1), at + clocks(1));
      switch_planned_at = at;
      tmon.qbv_requests++;
    end
    if (pending && board != null && enable) board.gate_list_changed(pending_list());
  endfunction

  function void change_request(abt_tb_time_t at);
    // egate ignores a request it cannot run and keeps any switch already pending
    tmon.qbv_requests++;
    if (cycle_time == 0 || cycle_time >= 64'd1 << 30 || list_length == 0 || list_length > 64) return;
    pending = 1;
    pending_length = list_length;
    pending_cycle = cycle_time;
    pending_base = base;
    // the strobe is in the cycle pready is high, and egate takes T in the clock after it
    plan_switch(at + clocks(1), at + clocks(1));
    switch_planned_at = at;
    if (board != null && enable) board.gate_list_changed(pending_list());
  endfunction

  // The block had not switched when the strobe came, so the running list stays in force
  function void reopen_switch();
    if (taken_segment != null) begin
      if (taken_era != eras[$] || eras[$].segments[$] != taken_segment)
        abt_log::error($sformatf("%s switch at %s taken back", name, abt_time_str(taken_at)),
                       "no later change of the list in force", "a later segment");
      else void'(eras[$].segments.pop_back());
    end
    oper = taken_from;
    oper_valid = taken_valid;
    oper_bank = !oper_bank;
    pending = 1;
    switches--;
    switch_open = 0;
    taken_back[cycle - first_cycle_at]++;
    abt_log::note($sformatf("%s switch at %s not taken, the strobe came first", name, abt_time_str(taken_at)));
  endfunction

  // QBV_STATUS as read in the cycle of the read. Reads up to two clocks after the switch
  // clock are left out, because the status may show the swap a clock late.
  function void status_read(bit [31:0] data);
    if (!status_checks || switch_open || (switch_cycle != 0 && cycle <= switch_cycle + 2) || (pending && switch_started))
      return;
    status_reads_checked++;
    abt_log::check(data[2:0] == {oper_valid, pending, oper_bank}, $sformatf("%s QBV_STATUS at %s", name, abt_time_str(now)),
                   $sformatf("OPER_VALID %0d CHANGE_PENDING %0d OPER_BANK %0d", oper_valid, pending, oper_bank),
                   $sformatf("OPER_VALID %0d CHANGE_PENDING %0d OPER_BANK %0d", data[2], data[1], data[0]));
  endfunction

  // A step: new era, realignment of the running list, and a new instant for a pending switch
  function void step_seen();
    abt_gate_era era;
    abt_gate_list list;
    steps_seen++;
    era = new();
    era.first_cycle = cycle;
    era.first_local = now;
    era.after_step = 1;
    era.committed_until = now + (abt_tb_time_t'(LeadNs + GuardAllowanceNs) << 16);
    era.realigned_at = now + clocks(RealignClocks);
    list = eras.size() > 0 ? eras[$].segments[$].list : null;
    eras.push_back(era);
    add_segment(now, list, eras.size() > 1 && eras[$-1].segments[$].unknown);
    if (pending) plan_switch(now, now + clocks(RealignClocks));
  endfunction

  function void new_era_after_reset();
    abt_gate_era era;
    era = new();
    era.first_cycle = cycle;
    era.first_local = now;
    eras.push_back(era);
    add_segment(now, null);
  endfunction

  // Per-cycle update, with values as the clocking blocks see them at the coming edge
  function void tick();
    abt_gate_list list;
    bit [31:0] high_before;
    high_before = previous[79:48];
    if (!running) begin
      running = 1;
      previous = now;
      new_era_after_reset();
      return;
    end
    begin
      bit signed [79:0] delta;
      delta = signed'(now - previous);
      if (delta < 0 || delta > signed'(80'(increment) * 4)) step_seen();
      else if (delta != 0) increment = now - previous;
    end
    previous = now;

    // ENABLE acts in the clock after its write, and frames committed before that leave as committed
    if (enable_changing && abt_time_diff(now, enable_change_at + enable_settle()) < 0 && !eras[$].segments[$].unknown)
      add_segment(enable_change_at, null, 1);
    if (enable_changing && abt_time_diff(now, enable_change_at + enable_settle()) >= 0) begin
      enable_changing = 0;
      enable_seen = enable;
      add_segment(enable_change_at + enable_settle(), in_force());
      if (board != null) board.gate_list_changed(in_force());
    end

    if (pending && !switch_started && abt_time_diff(now, switch_lo) >= 0) begin
      switch_started = 1;
      if (switch_lo != switch_hi) add_segment(switch_lo, null, 1);
    end
    if (switch_open && cycle >= switch_cycle) switch_open = 0;
    if (pending && abt_time_diff(now, switch_hi) >= 0) begin
      // The block switches in the next clock, or a clock later when the high word of the
      // nanoseconds changed into this one, because it compares the high words a clock late
      first_cycle_at = cycle;
      switch_cycle = cycle + 1 + (high_before != now[79:48]);
      taken_at = switch_hi;
      taken_from = oper;
      taken_valid = oper_valid;
      taken_era = eras[$];
      taken_segment = null;
      switch_open = 1;
      list = pending_list();
      oper = list;
      oper_bank = !oper_bank;
      oper_valid = 1;
      pending = 0;
      switches++;
      if (!enable_changing) begin
        add_segment(switch_hi, in_force());
        eras[$].segments[$].is_switch = 1;
        eras[$].segments[$].requested_at = switch_planned_at;
        taken_segment = eras[$].segments[$];
      end
      abt_log::note($sformatf("%s switch at %s to %s", name, abt_time_str(switch_hi), list.describe()));
    end

    while (!switch_open && checks.size() > 0 && checks[0].due_cycle <= cycle) begin
      abt_gate_check c;
      c = checks.pop_front();
      check_now(c.e, c.f);
    end
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      if (ctl.rst_n !== 1'b1) begin
        reset();
        continue;
      end
      cycle = ctl.cycle;
      now = ctl.time_o;
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 && apb.pslverr !== 1'b1)
        apb_write(apb.paddr, apb.pwdata);
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b0 &&
          apb.paddr == RegQbvStatus)
        status_read(apb.prdata);
      tick();
      if (!sink.enabled || sink.stall_left > 0) begin
        stalled = 1;
        stall_cycle = cycle;
      end
    end
  endtask

  function abt_gate_era era_of(longint unsigned at_cycle);
    abt_gate_era found;
    found = null;
    foreach (eras[i]) if (eras[i].first_cycle <= at_cycle) found = eras[i];
    return found;
  endfunction

  function bit step_within(longint unsigned from_cycle, longint unsigned to_cycle);
    foreach (eras[i]) if (eras[i].after_step && eras[i].first_cycle > from_cycle && eras[i].first_cycle <= to_cycle) return 1;
    return 0;
  endfunction

  // Gate of class c over [t0, t1) in one era; returns the first closed instant or t1
  function abt_tb_time_t closed_in(abt_gate_era era, int c, abt_tb_time_t t0, abt_tb_time_t t1, output bit unknown);
    unknown = 0;
    foreach (era.segments[i]) begin
      abt_tb_time_t from;
      abt_tb_time_t upto;
      abt_tb_time_t closed;
      from = era.segments[i].from;
      upto = i + 1 < era.segments.size() ? era.segments[i+1].from : t1;
      if (abt_time_diff(upto, t0) <= 0 || abt_time_diff(from, t1) >= 0) continue;
      if (abt_time_diff(from, t0) < 0) from = t0;
      if (abt_time_diff(upto, t1) > 0) upto = t1;
      if (abt_time_diff(upto, from) <= 0) continue;
      if (era.segments[i].unknown || (era.segments[i].list != null && era.segments[i].list.inexact)) begin
        unknown = 1;
        continue;
      end
      if (era.segments[i].list == null) continue;
      closed = era.segments[i].list.next_change(c, from, 0, upto);
      if (closed != upto) return closed;
    end
    return t1;
  endfunction

  // Queue the check until the frame has left the wire and the list history covers it
  function void check_frame(abt_expect e, abt_frame f);
    abt_gate_check c;
    c = new();
    c.e = e;
    c.f = f;
    c.due_cycle = f.first_cycle + (longint'(e.len + 24) * 800 + ClockPs - 1) / ClockPs + 2;
    checks.push_back(c);
  endfunction

  function void check_now(abt_expect e, abt_frame f);
    abt_gate_era era;
    abt_tb_time_t t0;
    abt_tb_time_t t1;
    abt_tb_time_t closed;
    abt_tb_time_t ready;
    bit unknown;
    int c;

    c = e.tclass;
    t0 = f.first_local;
    // the MAC model paces in real time, so scale the wire time by local time's rate
    t1 = t0 + abt_tb_time_t'((longint'(e.len + 24) * 800 * longint'(increment) + longint'(ClockPs) - 1) / longint'(ClockPs));
    era = era_of(f.first_cycle);
    if (era == null) return;

    // A step cannot be predicted, so frames on the wire at a step and frames that may have
    // been committed before it leave as committed
    if (step_within(f.first_cycle, f.first_cycle + (longint'(e.len + 24) * 800 + ClockPs - 1) / ClockPs) ||
        (era.after_step && abt_time_diff(t0, era.committed_until) < 0)) begin
      exempt_step++;
      abt_cover::hit("gate_frame_at_step");
      return;
    end

    // A frame chosen up to 5 clocks after the change request or the last entry write to the
    // pending list is not judged against the new list. The switch comes at least 8,192 ns
    // after the request, longer than the longest frame, so such a frame must end before it.
    if (judge_from_request) begin
      bit chosen_early;
      abt_tb_time_t switch_at;
      chosen_early = 0;
      foreach (era.segments[i]) begin
        if (!chosen_early && i > 0 && era.segments[i].is_switch && abt_time_diff(era.segments[i].from, t0) > 0 &&
            abt_time_diff(earliest_request(e), era.segments[i].requested_at) <= 0) begin
          chosen_early = 1;
          switch_at = era.segments[i].from;
        end
      end
      if (!chosen_early && pending && era == eras[$] && abt_time_diff(earliest_request(e), switch_planned_at) <= 0) begin
        chosen_early = 1;
        switch_at = switch_lo;
      end
      if (chosen_early) begin
        chosen_before_request++;
        abt_cover::hit("gate_frame_chosen_before_request");
        if (abt_time_diff(switch_at, t1) < 0)
          abt_log::error($sformatf("%s uid %0d class %0d, %0d bytes, chosen before the request", name, e.uid, e.tclass, e.len),
                         $sformatf("off the wire by the switch at %s", abt_time_str(switch_at)),
                         $sformatf("on the wire %s to %s", abt_time_str(t0), abt_time_str(t1)));
      end
    end

    // while the cycle is found again only classes whose gate never closes may start
    if (era.after_step && abt_time_diff(t0, era.realigned_at) < 0) begin
      abt_gate_segment s;
      s = era.segment_at(t0);
      if (s.list != null && !s.list.never_closes(c))
        abt_log::error($sformatf("%s uid %0d class %0d start during realignment", name, e.uid, c),
                       $sformatf("no start before %s", abt_time_str(era.realigned_at)), abt_time_str(t0));
    end

    judged++;
    closed = closed_in(era, c, t0, t1, unknown);
    if (closed != t1) begin
      if (closed == t0)
        abt_log::error($sformatf("%s uid %0d class %0d, %0d bytes, start", name, e.uid, c, e.len),
                       "inside an open window of its class", $sformatf("gate closed at %s", abt_time_str(t0)));
      else if (stalled && stall_cycle + 4096 > f.first_cycle)
        end_unchecked++;
      else
        abt_log::error($sformatf("%s uid %0d class %0d, %0d bytes, end", name, e.uid, c, e.len),
                       $sformatf("on the wire %s to %s, before the gate closes", abt_time_str(t0), abt_time_str(t1)),
                       $sformatf("gate closed at %s", abt_time_str(closed)));
      return;
    end
    if (unknown) begin
      exempt_unknown++;
      abt_cover::hit("gate_frame_in_unknown_window");
      return;
    end
    checked++;

    // held back by a closed gate or by the guard band
    ready = e.arrival_local + clocks(200);
    if (e.hold && abt_time_diff(e.release_sched - tmon.sched_offset, ready) > 0) ready = e.release_sched - tmon.sched_offset;
    if (era_of(e.commit_cycle) == era && abt_time_diff(ready, era.first_local) > 0 && abt_time_diff(t0, ready) > 0) begin
      abt_tb_time_t need_end;
      need_end = ready + (abt_tb_time_t'(abt_gate_need_ns(e.len)) << 16);
      closed = closed_in(era, c, ready, need_end, unknown);
      if (!unknown && closed == ready) abt_cover::hit(GateCoverClosed);
      else if (!unknown && closed != need_end && abt_time_diff(t0, closed) >= 0)
        abt_cover::hit(GateCoverGuard);
    end
  endfunction

  // Hold hands a frame to egate no earlier than S less its lead time, and an ordinary
  // frame cannot be requested before its last beat has entered the block
  function abt_tb_time_t earliest_request(abt_expect e);
    abt_tb_time_t floor;
    if (e.hold) floor = e.release_sched - tmon.sched_offset - (abt_tb_time_t'(HoldLeadNs) << 16);
    else floor = e.arrival_local;
    if (request_floor.exists(e.uid) && abt_time_diff(request_floor[e.uid], floor) > 0) floor = request_floor[e.uid];
    return floor;
  endfunction

  // A frame is dropped when its class's longest window is too short in the list it is
  // judged against, which with a change pending may be either list
  function abt_fate_e window_fate(int c, int len, output bit certain);
    abt_gate_list now_list;
    abt_gate_list next_list;
    bit now_fails;
    bit next_fails;
    certain = 0;
    now_list = enable ? oper : null;
    now_fails = now_list != null && too_long(now_list, c, len);
    if (!pending) begin
      certain = now_fails;
      return now_fails ? FateMaybe : FateSend;
    end
    next_list = enable ? pending_list() : null;
    next_fails = next_list != null && too_long(next_list, c, len);
    if (!next_fails) return FateSend;
    certain = now_fails;
    return FateMaybe;
  endfunction

  static function bit too_long(abt_gate_list list, int c, int len);
    longint run;
    run = list.longest_run(c);
    return run >= 0 && abt_gate_need_ns(len) + DropSlackNs > run;
  endfunction

  // Held frames whose class gate closes in the list at S are not bound by the release target.
  // Nor is a frame that would run past a switch into a list that closes its gate.
  function bit gated_at(int c, abt_tb_time_t s_sched, longint unsigned start_cycle, int len = 0);
    abt_gate_era era;
    abt_gate_segment s;
    abt_tb_time_t s_local;
    era = era_of(start_cycle);
    if (era == null) return 0;
    s_local = s_sched - tmon.sched_offset;
    s = era.segment_at(s_local);
    if (s.unknown || (s.list != null && !s.list.never_closes(c))) return 1;
    if (len == 0) return 0;
    s = era.segment_at(s_local + (abt_tb_time_t'(abt_gate_need_ns(len)) << 16));
    return s.unknown || (s.list != null && !s.list.never_closes(c));
  endfunction

  function void report();
    abt_log::figure($sformatf("%s.frames_checked", name), $sformatf("%0d", checked));
    abt_log::figure($sformatf("%s.frames_left_as_committed_at_a_step", name), $sformatf("%0d", exempt_step));
    abt_log::figure($sformatf("%s.frames_in_an_open_switch_window", name), $sformatf("%0d", exempt_unknown));
    if (judge_from_request)
      abt_log::figure($sformatf("%s.frames_chosen_before_a_request", name), $sformatf("%0d", chosen_before_request));
    abt_log::figure($sformatf("%s.frame_ends_after_mac_stalls", name), $sformatf("%0d", end_unchecked));
    abt_log::figure($sformatf("%s.switches", name), $sformatf("%0d", switches));
    if (taken_back.size() > 0) begin
      string s;
      s = "";
      foreach (taken_back[k]) s = {s, $sformatf(" %0d in clock %0d,", taken_back[k], k)};
      abt_log::figure($sformatf("%s.switches_taken_back_by_a_strobe", name),
                      {s.substr(1, s.len() - 2), " after the first clock at the instant"});
    end
    if (status_checks) abt_log::figure($sformatf("%s.qbv_status_reads_checked", name), $sformatf("%0d", status_reads_checked));
    abt_log::figure($sformatf("%s.steps", name), $sformatf("%0d", steps_seen));
  endfunction
endclass
