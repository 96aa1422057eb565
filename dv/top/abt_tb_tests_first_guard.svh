// Guard band while the first gate list is pending

// Same bound as gates_before_switch and for the same reason: tlast on s_radio to the first
// beat on m_eth takes about 65 cycles through parse, bufm, seq and egate, and we allow 360
// (1 us). A frame that waits for its gate gets the same 360 cycles from the gate opening.
localparam longint FirstGuardBoundCycles = 360;

// A best-effort frame reaches its class queue at most 100 clocks after its tlast
localparam longint FirstGuardHeadClocks = 100;

localparam int FirstAtOnce = 0;
localparam int FirstWaits = 1;
localparam int FirstDropped = 2;

// One frame of the test, what the guard band judges it against and where it must start
class abt_first_case;
  string what;
  abt_frame sent;
  int tclass;
  int len;
  bit held;
  abt_tb_time_t s_local;
  int outcome;
  // close of the gate that decides the case, 0 if the gate never closes
  abt_tb_time_t close;
  abt_tb_time_t open_from;
  abt_tb_time_t open_to;
  abt_tb_time_t end_by;
  abt_tb_time_t tlast_local;
endclass

function abt_first_case abt_tests::first_case(string what, int tclass, int len, bit held, int outcome,
                                              abt_tb_time_t close);
  abt_first_case c;
  c = new();
  c.what = $sformatf("%s (class %0d, %0d bytes, best effort)", what, tclass, len);
  if (held) c.what = $sformatf("%s (class %0d, %0d bytes, held)", what, tclass, len);
  c.tclass = tclass;
  c.len = len;
  c.held = held;
  c.outcome = outcome;
  c.close = close;
  first_cases.push_back(c);
  return c;
endfunction

// Held frames go out at once; S lies far enough ahead for hold to take them
task abt_tests::first_guard_held(abt_first_case c, int stream, abt_tb_time_t s_local);
  c.s_local = s_local;
  c.sent = held_frame_at(stream, c.len, s_local);
  send_radio(c.sent);
endtask

// A best-effort frame started on s_radio so that its tlast falls at about tlast_at
task abt_tests::first_guard_best_effort(abt_first_case c, abt_tb_time_t tlast_at);
  abt_tb_time_t launch;
  launch = tlast_at - abt_wire_time(c.len + 16 - 24);
  first_guard_wait(launch);
  abt_log::check(envs[0].sources_idle(), {c.what, " launch"}, "s_radio idle", "busy");
  c.sent = radio_best_effort(c.tclass, c.len);
  send_radio(c.sent);
endtask

task abt_tests::first_guard_wait(abt_tb_time_t at);
  if (abt_time_diff(now_local(), at) > 0)
    abt_log::error("test timeline", $sformatf("reach %s in time", abt_time_str(at)), abt_time_str(now_local()));
  while (abt_time_diff(now_local(), at) < 0) cycles(1);
endtask

// CHANGE with a new base, its strobe in the first clock at or after at
task abt_tests::first_guard_change(bit [63:0] base_ns, abt_tb_time_t at, string what, output abt_tb_time_t strobe);
  abt_block_env env;
  bit [31:0] status;
  env = envs[0];
  env.apb.write(RegQbvBaseLo, base_ns[31:0]);
  env.apb.write(RegQbvBaseHi, base_ns[63:32]);
  timed_write(RegQbvCtrl, 32'h3, at, strobe);
  abt_log::check(abt_time_diff(strobe, at) >= 0 && abt_time_diff(strobe, at) <= 2 * longint'(env.gates.increment),
                 {what, " CHANGE strobe"}, $sformatf("within 2 clocks of %s", abt_time_str(at)), abt_time_str(strobe));
  abt_log::check(env.gates.switch_lo == at_ns(base_ns) && env.gates.switch_hi == at_ns(base_ns),
                 {what, " model switch instant"}, abt_time_str(at_ns(base_ns)), abt_time_str(env.gates.switch_lo));
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b010, {what, " QBV_STATUS after CHANGE"}, "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0",
                 $sformatf("0x%x", status));
endtask

// The premise of each case, from the times the frames really had, then where each started
task abt_tests::first_guard_check();
  abt_block_env env;
  abt_frame f;
  abt_frame found[int unsigned];
  abt_first_case c;
  abt_tb_time_t start;
  abt_tb_time_t head;
  abt_tb_time_t need;
  int unsigned uid;
  longint delay;
  longint units;
  bit fits_early;
  bit fits_late;
  int i;
  env = envs[0];
  while (gate_frames.try_get(f)) if (!f.abort && abt_get_tag(f.data, f.len(), uid)) found[uid] = f;

  for (i = 0; i < first_cases.size(); i++) begin
    c = first_cases[i];
    need = abt_tb_time_t'(abt_gate_need_ns(c.len)) << 16;

    // premise: at once only if the frame passes however late it reached the head
    if (c.close != 0) begin
      if (c.held) begin
        fits_early = abt_time_diff(c.s_local + need, c.close) <= 0;
        fits_late = fits_early;
      end else begin
        c.tlast_local = now_local() - env.gates.clocks(longint'(ctl.cb.cycle - c.sent.last_cycle));
        head = c.tlast_local + env.gates.clocks(FirstGuardHeadClocks);
        fits_early = abt_time_diff(c.tlast_local + need, c.close) <= 0;
        fits_late = abt_time_diff(head + need, c.close) <= 0;
      end
      if (c.outcome == FirstAtOnce)
        abt_log::check(fits_late, {c.what, " placement"}, $sformatf("passes the guard band before %s", abt_time_str(c.close)),
                       "too close to it");
      else
        abt_log::check(!fits_early, {c.what, " placement"}, $sformatf("fails the guard band before %s", abt_time_str(c.close)),
                       "fits");
    end

    if (!found.exists(c.sent.uid)) begin
      if (c.outcome != FirstDropped)
        abt_log::error(c.what, "on m_eth", "never seen");
      continue;
    end
    f = found[c.sent.uid];
    if (c.outcome == FirstDropped) begin
      abt_log::error(c.what, "dropped, too long for every window of the new list",
                     $sformatf("on m_eth at %s", abt_time_str(f.first_local)));
      continue;
    end
    start = f.first_local;

    if (c.outcome == FirstAtOnce && c.held) begin
      units = abt_time_diff(f.first_sched - env.tmon.sched_offset, c.s_local);
      abt_log::check(units >= 0 && units <= 2 * longint'(env.gates.increment), c.what, "first beat within 2 cycles of S",
                     $sformatf("%s after S", abt_time_str(abt_tb_time_t'(units))));
      $display("FIRST %s: first beat %0d ns after S", c.what, units >>> 16);
    end else if (c.outcome == FirstAtOnce) begin
      delay = longint'(f.first_cycle) - longint'(c.sent.last_cycle);
      abt_log::check(delay > 0 && delay <= FirstGuardBoundCycles, c.what,
                     $sformatf("first beat within %0d cycles of its tlast on s_radio", FirstGuardBoundCycles),
                     $sformatf("%0d cycles", delay));
      $display("FIRST %s: first beat %0d cycles after tlast", c.what, delay);
    end else begin
      abt_log::check(abt_time_diff(start, c.open_from) >= 0 && abt_time_diff(start, c.open_to) <= 0, c.what,
                     $sformatf("first beat from %s to %s", abt_time_str(c.open_from), abt_time_str(c.open_to)),
                     abt_time_str(start));
      if (c.held)
        abt_log::check(abt_time_diff(f.first_sched - env.tmon.sched_offset, c.s_local) >= 0, {c.what, " release"},
                       "not before S", abt_time_str(f.first_sched));
      $display("FIRST %s: first beat %0d ns after its gate opened", c.what, abt_time_diff_ns(start, c.open_from));
    end
    if (c.end_by != 0)
      abt_log::check(abt_time_diff(start + abt_wire_time(c.len), c.end_by) <= 0, {c.what, " end"},
                     $sformatf("off the wire by %s", abt_time_str(c.end_by)),
                     abt_time_str(start + abt_wire_time(c.len)));
  end
endtask

task abt_tests::test_gates_first_guard();
  abt_block_env env;
  abt_first_case c;
  abt_tb_time_t called;
  abt_tb_time_t strobe;
  abt_tb_time_t w;
  bit [63:0] p_ns;
  bit [63:0] w_ns;
  bit [31:0] status;
  bit [31:0] drops_before;
  bit [31:0] drops_at;
  int classes[6] = '{0, 2, 3, 4, 5, 7};
  int i;
  env = envs[0];
  env.gates.status_checks = 1;
  gate_setup(0, 0);
  for (i = 0; i < 6; i++) add_streams(1, classes[i], 1, 3'(classes[i]));
  read_gate_drops(0, drops_before);

  // ENABLE alone, and every gate open
  env.apb.write(RegQbvCtrl, 32'h1);
  cycles(10);
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b000, "QBV_STATUS with ENABLE set and no request", "OPER_VALID 0 CHANGE_PENDING 0 OPER_BANK 0",
                 $sformatf("0x%x", status));

  // The new list, cycle 20 us. Class 0 is closed at W and open from W + 3 us to W + 12 us.
  // Classes 2 and 3 are open at W for 3 us and 1 us, then from W + 8 us to W + 12 us.
  // Classes 4 and 5 open only from W + 8 us to W + 12 us, a window too short for 4,777
  // bytes or more. Class 7 never closes.
  qbv_stage('{8'h8C, 8'h84, 8'h81, 8'hFF, 8'h80}, '{32'd1_000, 32'd2_000, 32'd5_000, 32'd4_000, 32'd8_000}, 20_000,
            local_ns() + 1_000_000);

  // A strobe that moves no list measures how far the strobe lies behind the call
  called = now_local();
  env.apb.write(RegQbvEntryCtrl, 32'h8000_0004);
  write_lag = env.gates.strobe_at - called;
  abt_log::check(!env.gates.pending, "entry write with no change pending", "no change pending", "pending");

  // First 75 clocks, W far: held frames due 150, 250 and 350 ns after the CHANGE strobe
  p_ns = local_ns() + 6_000;
  c = first_case("due 150 ns after the first CHANGE", 0, 60, 1, FirstAtOnce, at_ns(p_ns + 8_192));
  first_guard_held(c, 0, at_ns(p_ns + 150));
  c = first_case("due 250 ns after the first CHANGE", 7, 60, 1, FirstAtOnce, 0);
  first_guard_held(c, 7, at_ns(p_ns + 250));
  c = first_case("due 350 ns after the first CHANGE", 5, 60, 1, FirstAtOnce, at_ns(p_ns + 8_192));
  first_guard_held(c, 5, at_ns(p_ns + 350));
  first_guard_change(p_ns + 40_000, at_ns(p_ns), "first", strobe);

  // Next request, W far: a frame too long for the new list reaches its head in the pause
  p_ns = local_ns() + 8_000;
  c = first_case("too long for the new list, at its head 50 ns after a CHANGE", 5, 6_000, 0, FirstAtOnce,
                 at_ns(p_ns + 8_192));
  first_guard_best_effort(c, at_ns(p_ns - 40));
  first_guard_change(p_ns + 40_000, at_ns(p_ns), "second", strobe);

  // Next request with W 8,692 ns ahead: a jumbo of a class closed at W, requested at once
  p_ns = local_ns() + 9_000;
  w_ns = p_ns + 8_692;
  c = first_case("jumbo at its head 50 ns after a CHANGE, W 8,692 ns ahead", 0, 9_212, 0, FirstAtOnce,
                 at_ns(p_ns + 8_192));
  c.end_by = at_ns(w_ns);
  first_guard_best_effort(c, at_ns(p_ns - 40));
  first_guard_change(w_ns, at_ns(p_ns), "third", strobe);

  // The request that comes into force, made before the third instant, with W 40 us ahead
  p_ns = w_ns - 600;
  w_ns = p_ns + 40_000;
  w = at_ns(w_ns);
  c = first_case("held, gate never closes", 7, 1_000, 1, FirstAtOnce, 0);
  first_guard_held(c, 7, w - abt_ns(15_500));
  c = first_case("held, ends 2,693 ns before W", 0, 200, 1, FirstAtOnce, w);
  first_guard_held(c, 0, w - abt_ns(3_000));
  c = first_case("held, due 600 ns before W, runs past it", 0, 1_000, 1, FirstWaits, w);
  c.open_from = w + abt_ns(3_000);
  c.open_to = w + abt_ns(12_000 - abt_gate_need_ns(1_000));
  first_guard_held(c, 0, w - abt_ns(600));
  // S + need exactly at the close passes, and 1 ns later waits
  c = first_case("held, S + need = W + r + 1 ns", 2, 4_700, 1, FirstWaits, w + abt_ns(3_000));
  c.open_from = w + abt_ns(8_000);
  c.open_to = c.open_from + env.gates.clocks(FirstGuardBoundCycles);
  first_guard_held(c, 2, w + abt_ns(3_001 - abt_gate_need_ns(4_700)));
  c = first_case("held, S + need = W", 4, 60, 1, FirstAtOnce, w);
  first_guard_held(c, 4, w - abt_ns(abt_gate_need_ns(60)));
  c = first_case("held, S + need = W + 1 ns", 4, 60, 1, FirstWaits, w);
  c.open_from = w + abt_ns(8_000);
  c.open_to = c.open_from + env.gates.clocks(FirstGuardBoundCycles);
  first_guard_held(c, 4, w + abt_ns(1 - abt_gate_need_ns(60)));
  c = first_case("held, S + need = W + r, runs past W", 3, 1_150, 1, FirstAtOnce, w + abt_ns(1_000));
  first_guard_held(c, 3, w + abt_ns(1_000 - abt_gate_need_ns(1_150)));
  wait_sources();
  first_guard_change(w_ns, at_ns(p_ns), "main", strobe);

  // best effort before W, on s_radio one after the other
  c = first_case("tlast 34 us before W", 0, 1_500, 0, FirstAtOnce, w);
  first_guard_best_effort(c, w - abt_ns(34_000));
  c = first_case("too long for the new list, tlast 27 us before W", 5, 6_000, 0, FirstAtOnce, w);
  first_guard_best_effort(c, w - abt_ns(27_000));
  c = first_case("tlast 20 us before W", 2, 4_000, 0, FirstAtOnce, w + abt_ns(3_000));
  first_guard_best_effort(c, w - abt_ns(20_000));
  c = first_case("jumbo, gate never closes", 7, 9_212, 0, FirstAtOnce, 0);
  first_guard_best_effort(c, w - abt_ns(12_000));
  c = first_case("too long for the new list, 2.8 us before W", 5, 6_000, 0, FirstDropped, w);
  first_guard_best_effort(c, w - abt_ns(2_900));
  c = first_case("at its head 1.1 us before W, runs past it", 0, 2_000, 0, FirstWaits, w);
  c.open_from = w + abt_ns(3_000);
  c.open_to = c.open_from + env.gates.clocks(FirstGuardBoundCycles);
  first_guard_best_effort(c, w - abt_ns(1_200));

  // nothing dropped before the switch
  first_guard_wait(w - abt_ns(300));
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b010, "QBV_STATUS 300 ns before W", "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0",
                 $sformatf("0x%x", status));
  read_gate_drops(0, drops_at);
  abt_log::check(drops_at == drops_before, "R2E_DROP_GATE_WINDOW before the first switch", "unchanged",
                 $sformatf("+%0d", drops_at - drops_before));

  wait_gate_switch();
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b101, "QBV_STATUS after the first switch", "OPER_VALID 1 CHANGE_PENDING 0 OPER_BANK 1",
                 $sformatf("0x%x", status));
  first_guard_wait(w + abt_ns(2_000));
  read_gate_drops(0, drops_at);
  abt_log::check(drops_at == drops_before + 1, "R2E_DROP_GATE_WINDOW 2 us after the first switch", "+1",
                 $sformatf("+%0d", drops_at - drops_before));

  first_guard_wait(w + abt_ns(13_000));
  first_guard_check();
  drain(300_000);
  final_checks();
  abt_log::check(env.gates.switches == 1, "switches in the model", "1", $sformatf("%0d", env.gates.switches));
  abt_log::figure("first_guard_cases", $sformatf("%0d", first_cases.size()));
  require_cover(GateCoverGuard, name);
endtask
