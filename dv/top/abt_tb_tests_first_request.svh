// First gate list requested while ENABLE is already set

// Times of the case: a load to 5 s, the CHANGE strobe about
// 299.6 us ahead of the base W, and an 859-byte class 0 frame whose tlast comes 3 us after it.
localparam longint FirstRequestLoadNs = 64'd5_000_000_000;
localparam longint FirstRequestChangeNs = 64'd5_000_084_444;
localparam longint FirstRequestTlastNs = 64'd5_000_087_541;
localparam longint FirstRequestBaseNs = 64'd5_000_384_000;
localparam longint FirstRequestCycleNs = 20_000;
localparam longint FirstRequestOpenNs = 14_000;
localparam longint FirstRequestStrobeSlackNs = 50;

// The new list closes every class but 7 at W, so a frame held back by it would wait until
// W + 14,000 ns, hundreds of microseconds. The before-switch bound of 360 cycles covers the
// path latency of about 65 cycles.
localparam longint FirstRequestBoundCycles = BeforeSwitchBoundCycles;

// Classes 0 to 6 are open only from 14,000 ns to the end of each cycle of the new list
function bit abt_tests::first_request_open(int tclass, abt_tb_time_t t);
  longint offset;
  if (tclass == 7) return 1;
  offset = abt_time_diff(t, abt_ns(FirstRequestBaseNs)) % (FirstRequestCycleNs << 16);
  return offset >= (FirstRequestOpenNs << 16);
endfunction

// Earliest instant at or after t at which a frame of len bytes passes the guard band under the new list
function abt_tb_time_t abt_tests::first_request_fit(int tclass, int len, abt_tb_time_t t);
  longint offset;
  longint need;
  longint cycle;
  longint open_from;
  if (tclass == 7) return t;
  cycle = FirstRequestCycleNs << 16;
  open_from = FirstRequestOpenNs << 16;
  need = abt_gate_need_ns(len) << 16;
  offset = abt_time_diff(t, abt_ns(FirstRequestBaseNs)) % cycle;
  if (offset < open_from) return t + abt_tb_time_t'(open_from - offset);
  if (offset + need <= cycle) return t;
  return t + abt_tb_time_t'(cycle - offset + open_from);
endfunction

// One best-effort frame alone on the path after the switch, checked against the new list's windows
task abt_tests::after_switch_frame(abt_frame sent, int tclass, output longint delay);
  abt_block_env env;
  abt_frame found;
  abt_frame f;
  abt_tb_time_t tlast;
  abt_tb_time_t fit;
  abt_tb_time_t wire_end;
  longint offset;
  longint late;
  string what;
  env = envs[0];
  delay = -1;
  what = $sformatf("after the switch: class %0d frame of %0d bytes (uid %0d)", tclass, sent.len() - 16, sent.uid);

  while (gate_frames.try_get(f)) ;
  send_radio(sent);
  wait_gate_frame(sent.uid, 60_000, found);
  if (found == null) return;
  tlast = time_at(env, sent.last_cycle);

  // inside a window of its class and off the wire by its end
  offset = abt_time_diff(found.first_local, abt_ns(FirstRequestBaseNs)) % (FirstRequestCycleNs << 16);
  wire_end = found.first_local + abt_wire_time(found.len());
  if (tclass != 7) begin
    abt_log::check(first_request_open(tclass, found.first_local) &&
                   offset + longint'(abt_wire_time(found.len())) <= (FirstRequestCycleNs << 16), what,
                   $sformatf("on the wire from %0d ns to %0d ns of its cycle", FirstRequestOpenNs, FirstRequestCycleNs),
                   $sformatf("first beat at %s, %0d ns into the cycle, last at %s", abt_time_str(found.first_local),
                             offset >>> 16, abt_time_str(wire_end)));
  end

  // no later than the first window that still fits, seen from 1 us after tlast
  fit = first_request_fit(tclass, found.len(), tlast + env.gates.clocks(FirstRequestBoundCycles));
  late = abt_time_diff(found.first_local, fit);
  abt_log::check(late <= longint'(env.gates.clocks(FirstRequestBoundCycles)), what,
                 $sformatf("first beat by %s (window that fits, plus %0d cycles)",
                           abt_time_str(fit + env.gates.clocks(FirstRequestBoundCycles)), FirstRequestBoundCycles),
                 abt_time_str(found.first_local));
  delay = abt_time_diff(found.first_local, tlast) >>> 16;
  $display("AFTER class %0d, %0d bytes, tlast %s, first beat %0d ns into the cycle, %0d ns after tlast", tclass,
           found.len(), abt_time_str(tlast), offset >>> 16, delay);
  cycles(200);
endtask

task abt_tests::test_gates_first_request();
  abt_block_env env;
  abt_frame sent;
  abt_frame found;
  bit [31:0] status;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [63:0] s_ns;
  abt_tb_time_t strobe;
  abt_tb_time_t tlast;
  abt_tb_time_t crossing_tlast;
  int order[8];
  int swap;
  int tclass;
  int len;
  int status_reads;
  int class_zero_after;
  int i;
  int k;
  longint delay;
  longint worst_best_effort;
  longint worst_held;
  longint unsigned checked_before;
  string phase;
  env = envs[0];
  env.gates.judge_from_request = 1;
  env.gates.status_checks = 1;
  gate_frames = env.eth_out_monitor.subscribe();
  bring_up(abt_ns(FirstRequestLoadNs));
  env.write(RegR2ePcpMap, 32'h7654_3210);
  add_streams(1, 1, 1, 5);
  add_streams(1, 2, 1, 0);
  add_streams(1, 3, 1, 7);
  prime_ports();
  read_gate_drops(0, drops_before);
  worst_best_effort = 0;
  worst_held = 0;
  status_reads = 0;
  for (i = 0; i < 8; i++) order[i] = i;

  // ENABLE alone, every class and the three held streams
  env.apb.write(RegQbvCtrl, 32'h1);
  cycles(10);
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b000, "QBV_STATUS with ENABLE set and no request",
                 "OPER_VALID 0 CHANGE_PENDING 0 OPER_BANK 0", $sformatf("0x%x", status));
  phase = "enabled, no list";
  for (i = 7; i > 0; i--) begin
    k = rng.below(i + 1);
    swap = order[i];
    order[i] = order[k];
    order[k] = swap;
  end
  for (i = 0; i < 8; i++) begin
    tclass = order[i];
    before_switch_frame(radio_best_effort(tclass, rng.range(60, 1514)), tclass, 0, 0, phase, delay);
    if (delay > worst_best_effort) worst_best_effort = delay;
  end
  for (i = 1; i <= 3; i++) begin
    len = rng.range(60, 1514);
    s_ns = local_ns() + 4_000 + 64'((len + 40) * 4 / 5);
    before_switch_frame(held_frame_at(i, len, at_ns(s_ns)), i == 1 ? 5 : i == 2 ? 0 : 7, 1, s_ns, phase, delay);
    if (delay > worst_held) worst_held = delay;
  end

  // the first list, CHANGE strobe near 5,000,084,444 ns
  abt_log::check(local_ns() + 1_000 < FirstRequestChangeNs, "local time before the CHANGE write",
                 $sformatf("before %0d ns", FirstRequestChangeNs - 1_000), $sformatf("%0d ns", local_ns()));
  qbv_stage('{8'h80, 8'hFF}, '{32'd14_000, 32'd6_000}, FirstRequestCycleNs, FirstRequestBaseNs);
  timed_write(RegQbvCtrl, 32'h3, abt_ns(FirstRequestChangeNs), strobe);
  abt_log::figure("change_strobe_local_ns", $sformatf("%0d", strobe[79:16]));
  abt_log::check(abt_time_diff(strobe, abt_ns(FirstRequestChangeNs)) >= 0 &&
                 abt_time_diff(strobe, abt_ns(FirstRequestChangeNs + FirstRequestStrobeSlackNs)) <= 0,
                 "CHANGE strobe", $sformatf("within %0d ns after %0d ns", FirstRequestStrobeSlackNs, FirstRequestChangeNs),
                 abt_time_str(strobe));
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b010, "QBV_STATUS just after the CHANGE write",
                 "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0", $sformatf("0x%x", status));
  abt_log::check(env.gates.switch_lo == abt_ns(FirstRequestBaseNs) && env.gates.switch_hi == abt_ns(FirstRequestBaseNs),
                 "model switch instant", abt_time_str(abt_ns(FirstRequestBaseNs)), abt_time_str(env.gates.switch_lo));

  // the 859-byte class 0 frame with tlast near 5,000,087,541 ns
  phase = "CHANGE written, switch pending";
  // The source runs at 10 Gb/s, so tlast comes (len + 12) x 0.8 ns after the send.
  sent = radio_best_effort(0, 859);
  while (abt_time_diff(now_local() + abt_wire_time(sent.len() - 12), abt_ns(FirstRequestTlastNs)) < 0) cycles(1);
  before_switch_frame(sent, 0, 0, 0, phase, delay);
  if (delay > worst_best_effort) worst_best_effort = delay;
  tlast = time_at(env, sent.last_cycle);
  abt_log::figure("class_0_859_tlast_local_ns", $sformatf("%0d", tlast[79:16]));
  abt_log::figure("class_0_859_cycles_after_tlast", $sformatf("%0d", delay));
  abt_log::check(abt_time_diff(tlast, abt_ns(FirstRequestTlastNs)) >= 0 &&
                 abt_time_diff(tlast, abt_ns(FirstRequestTlastNs + 100)) <= 0, "tlast of the 859-byte frame",
                 $sformatf("within 100 ns after %0d ns", FirstRequestTlastNs), abt_time_str(tlast));

  // held class 5 with S 8 us after its tlast, class 7 both ways, held class 0
  len = rng.range(60, 1514);
  s_ns = local_ns() + 8_000 + 64'((len + 40) * 4 / 5);
  before_switch_frame(held_frame_at(1, len, at_ns(s_ns)), 5, 1, s_ns, phase, delay);
  if (delay > worst_held) worst_held = delay;
  before_switch_frame(radio_best_effort(7, rng.range(60, 1514)), 7, 0, 0, phase, delay);
  if (delay > worst_best_effort) worst_best_effort = delay;
  len = rng.range(60, 1514);
  s_ns = local_ns() + 8_000 + 64'((len + 40) * 4 / 5);
  before_switch_frame(held_frame_at(3, len, at_ns(s_ns)), 7, 1, s_ns, phase, delay);
  if (delay > worst_held) worst_held = delay;
  len = rng.range(60, 1514);
  s_ns = local_ns() + 8_000 + 64'((len + 40) * 4 / 5);
  before_switch_frame(held_frame_at(2, len, at_ns(s_ns)), 0, 1, s_ns, phase, delay);
  if (delay > worst_held) worst_held = delay;
  env.apb.read(RegQbvStatus, status);
  status_reads++;
  abt_log::check(status[2:0] == 3'b010, $sformatf("QBV_STATUS %0d ns before the switch", FirstRequestBaseNs - local_ns()),
                 "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0", $sformatf("0x%x", status));

  // every class again while the switch is pending
  for (i = 7; i > 0; i--) begin
    k = rng.below(i + 1);
    swap = order[i];
    order[i] = order[k];
    order[k] = swap;
  end
  for (i = 0; i < 8; i++) begin
    tclass = order[i];
    before_switch_frame(radio_best_effort(tclass, traffic.random_len(60, 1514)), tclass, 0, 0, phase, delay);
    if (delay > worst_best_effort) worst_best_effort = delay;
    env.apb.read(RegQbvStatus, status);
    status_reads++;
    abt_log::check(status[2:0] == 3'b010, $sformatf("QBV_STATUS %0d ns before the switch", FirstRequestBaseNs - local_ns()),
                   "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0", $sformatf("0x%x", status));
  end

  // A held 1,000-byte class 0 frame whose S lies 3 us ahead of the latest start that fits
  // before W (need 948 ns), so it ends about 3.1 us before the switch.
  len = 1_000;
  s_ns = FirstRequestBaseNs - abt_gate_need_ns(len) - 3_000;
  abt_log::check(local_ns() + 6_000 < s_ns, "local time before the last held frame", $sformatf("before %0d ns", s_ns - 6_000),
                 $sformatf("%0d ns", local_ns()));
  while (local_ns() + 5_000 < s_ns) cycles(4);
  before_switch_frame(held_frame_at(2, len, at_ns(s_ns)), 0, 1, s_ns, "just before the switch", delay);
  if (delay > worst_held) worst_held = delay;
  read_gate_drops(0, drops_after);
  abt_log::check(drops_after == drops_before, "R2E_DROP_GATE_WINDOW before the first switch", "unchanged",
                 $sformatf("+%0d", drops_after - drops_before));

  // A 1,500-byte class 0 frame whose tlast comes 800 ns before W. It would run past W, where
  // the new list closes class 0 for 14 us, so it waits for W + 14,000 ns.
  sent = radio_best_effort(0, 1_500);
  abt_log::check(local_ns() + 64'(abt_wire_time(sent.len() - 12) >> 16) < FirstRequestBaseNs - 800,
                 "local time before the frame across W",
                 $sformatf("before %0d ns", FirstRequestBaseNs - 800 - (abt_wire_time(sent.len() - 12) >> 16)),
                 $sformatf("%0d ns", local_ns()));
  while (abt_time_diff(now_local() + abt_wire_time(sent.len() - 12), abt_ns(FirstRequestBaseNs - 800)) < 0) cycles(1);
  while (gate_frames.try_get(found)) ;
  send_radio(sent);

  wait_gate_switch();
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b101, "QBV_STATUS after the first switch", "OPER_VALID 1 CHANGE_PENDING 0 OPER_BANK 1",
                 $sformatf("0x%x", status));

  wait_gate_frame(sent.uid, 40_000, found);
  if (found != null) begin
    crossing_tlast = time_at(env, sent.last_cycle);
    abt_log::figure("crossing_tlast_before_w_ns", $sformatf("%0d", abt_time_diff(abt_ns(FirstRequestBaseNs),
                                                                                  crossing_tlast) >>> 16));
    abt_log::figure("crossing_first_beat_after_w_ns",
                    $sformatf("%0d", abt_time_diff(found.first_local, abt_ns(FirstRequestBaseNs)) >>> 16));
    abt_log::check(abt_time_diff(found.first_local, abt_ns(FirstRequestBaseNs + FirstRequestOpenNs)) >= 0 &&
                   abt_time_diff(found.first_local, abt_ns(FirstRequestBaseNs + FirstRequestOpenNs) +
                                 env.gates.clocks(FirstRequestBoundCycles)) <= 0,
                   $sformatf("class 0 frame of 1,500 bytes (uid %0d) with tlast %0d ns before W", sent.uid,
                             abt_time_diff(abt_ns(FirstRequestBaseNs), crossing_tlast) >>> 16),
                   $sformatf("first beat from W + %0d ns to %0d cycles later", FirstRequestOpenNs, FirstRequestBoundCycles),
                   $sformatf("W + %0d ns", abt_time_diff(found.first_local, abt_ns(FirstRequestBaseNs)) >>> 16));
  end
  cycles(200);

  // one frame at a time under the new list, class 0 in half of them
  checked_before = env.gates.checked;
  class_zero_after = 0;
  for (i = 0; i < frames; i++) begin
    tclass = rng.below(2) ? 0 : rng.below(8);
    cycles(rng.range(0, 7_200));
    after_switch_frame(radio_best_effort(tclass, traffic.random_len(60, 1514)), tclass, delay);
    if (tclass == 0) class_zero_after++;
  end
  drain(300_000);
  final_checks();
  read_gate_drops(0, drops_after);
  abt_log::check(drops_after == drops_before, "R2E_DROP_GATE_WINDOW at the end", "unchanged",
                 $sformatf("+%0d", drops_after - drops_before));
  abt_log::figure("worst_best_effort_cycles_after_tlast", $sformatf("%0d", worst_best_effort));
  abt_log::figure("worst_held_cycles_after_s", $sformatf("%0d", worst_held));
  abt_log::figure("qbv_status_reads_while_pending", $sformatf("%0d", status_reads));
  abt_log::figure("class_0_frames_after_switch", $sformatf("%0d", class_zero_after));
  abt_log::check(env.gates.switches == 1, "switches in the model", "1", $sformatf("%0d", env.gates.switches));
  abt_log::check(env.gates.checked - checked_before >= frames, "frames checked against the list after the switch",
                 $sformatf("at least %0d", frames), $sformatf("%0d", env.gates.checked - checked_before));
  require_cover(GateCoverClosed, name);
endtask
