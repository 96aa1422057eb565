// Steps, rewrites, new requests and ENABLE changes while the first gate list is pending

// Same allowance as gates_before_switch: the unit latencies from tlast on s_radio to the
// first beat on m_eth add up to about 65 cycles, and a step or request adds at most the
// 160 clocks in which the switch instant is computed again. 360 cycles is 1 us, far below
// the 40 us that every such frame keeps from the switch.
localparam longint FirstBoundCycles = 360;
localparam longint FirstMarginNs = 40_000;
localparam longint FirstCycleNs = 100_000;
localparam longint FirstHeldSpacingNs = 3_000;
// A head whose gate opens at an entry boundary sees it 3 clocks late, needs 4 clocks for its
// verdict and about 17 for the fetch. A class 0 frame may also wait for a short class 1 frame.
localparam longint FirstOpenBoundNs = 2_000;
// A held frame meets the 2-cycle bound only if hold has it before S less its lead and the fetch
localparam longint FirstHeldAheadNs = 1_000;

// Every m_eth frame of the test by uid, kept across the resets between rounds
class abt_first_watch;
  mailbox #(abt_frame) frames;
  abt_frame seen[int unsigned];

  function new(abt_stream_monitor monitor);
    frames = monitor.subscribe();
  endfunction

  task run();
    abt_frame f;
    int unsigned uid;
    forever begin
      frames.get(f);
      if (!f.abort && abt_get_tag(f.data, f.len(), uid)) seen[uid] = f;
    end
  endtask
endclass

// The new list closes classes 0 and 1 for the first half of its cycle and classes 2 to 6
// for the third quarter, and never closes class 7
task abt_tests::first_list_stage(bit [63:0] base);
  qbv_stage('{8'hFC, 8'h83, 8'hFF}, '{32'd50_000, 32'd25_000, 32'd25_000}, 32'(FirstCycleNs), base);
endtask

task abt_tests::first_wait_local(bit [63:0] at_ns_value);
  while (local_ns() < at_ns_value) cycles(16);
endtask

// The release time whose S lies at schedule time want, or just after it when a backward step
// leaves no release time there. The hold model takes its offset records up to date at the
// next held arrival, so this is done first.
function abt_tb_time_t abt_tests::first_release_for(abt_tb_time_t want);
  abt_hold_model hold;
  abt_tb_time_t release_time;
  int i;
  hold = envs[0].r2e.hold;
  hold.follow_steps(envs[0].tmon.sched(now_local()));
  release_time = want - hold.last_offset;
  if (hold.offset_of(release_time) == hold.last_offset) return release_time;
  for (i = 0; i < hold.records.size(); i++) begin
    release_time = want - hold.records[i].offset;
    if (hold.offset_of(release_time) == hold.records[i].offset) return release_time;
  end
  return hold.records[hold.records.size()-1].boundary + 1;
endfunction

function abt_frame abt_tests::first_held_frame(int index, int len, abt_tb_time_t release_time);
  abt_frame_spec spec;
  abt_frame inner;
  spec = traffic.stream_spec(index, len);
  inner = traffic.make(spec);
  if (!radio_seq.exists(index)) radio_seq[index] = 16'(traffic.rng.below(65536));
  radio_seq[index]++;
  return traffic.radio_frame(inner, release_time - (abt_tb_time_t'(envs[0].cfg.bridge_delay) << 16), radio_seq[index],
                             12'(index));
endfunction

// S of a held frame as the model predicted it at the frame's tlast
task abt_tests::first_model_release(abt_frame sent, output abt_tb_time_t s_sched, output bit found);
  longint unsigned begin_ps;
  int i;
  found = 0;
  begin_ps = $time;
  while (!found && ($time - begin_ps) / 1000 < 20_000) begin
    for (i = 0; i < envs[0].r2e.held.size(); i++)
      if (envs[0].r2e.held[i].uid == sent.uid) begin
        s_sched = envs[0].r2e.held[i].release_sched;
        found = 1;
      end
    if (!found) cycles(4);
  end
  if (!found)
    abt_log::error($sformatf("held frame uid %0d", sent.uid), "held by the model after its tlast", "not held");
endtask

// A held frame whose S lies at local time s_ns or just after it; found is 0 if the model dropped it
task abt_tests::first_send_held(int tclass, int len, bit [63:0] s_ns, output abt_frame sent, output abt_tb_time_t s_sched,
                                output bit found);
  abt_tb_time_t release_time;
  release_time = first_release_for(at_ns(s_ns) + envs[0].tmon.sched_offset);
  sent = first_held_frame(tclass, len, release_time);
  send_radio(sent);
  first_model_release(sent, s_sched, found);
endtask

// Waits for a frame on m_eth and checks its first beat: from opens on when it waits for a
// window, otherwise within 2 cycles of S when held, or FirstBoundCycles after its tlast
task abt_tests::first_check(abt_first_watch watch, abt_frame sent, int tclass, bit held, abt_tb_time_t s_sched,
                            abt_tb_time_t opens, string phase, longint unsigned limit_ns);
  abt_frame found;
  longint unsigned begin_ps;
  longint units;
  longint delay;
  string what;
  what = $sformatf("%s: %s class %0d frame of %0d bytes (uid %0d)", phase, held ? "held" : "best-effort", tclass,
                   sent.len() - 16, sent.uid);
  begin_ps = $time;
  while (!watch.seen.exists(sent.uid) && ($time - begin_ps) / 1000 < limit_ns) cycles(8);
  first_checked++;
  if (!watch.seen.exists(sent.uid)) begin
    abt_log::error(what, "on m_eth", $sformatf("not seen %0d us after it was due", limit_ns / 1000));
    return;
  end
  found = watch.seen[sent.uid];

  if (opens != 0) begin
    units = abt_time_diff(found.first_local, opens);
    abt_log::check(units >= 0 && units <= abt_time_diff(abt_ns(FirstOpenBoundNs), 0), what,
                   $sformatf("first beat within %0d ns after its window opens at %s", FirstOpenBoundNs, abt_time_str(opens)),
                   $sformatf("first beat at %s", abt_time_str(found.first_local)));
    delay = units / longint'(envs[0].gates.increment);
    if (delay > first_worst_open) first_worst_open = delay;
    $display("FIRST %s: %s class %0d, %0d bytes, waited for its window, first beat %0d cycles after it opened", phase,
             held ? "held" : "best effort", tclass, sent.len() - 16, delay);
  end else if (held) begin
    units = abt_time_diff(found.first_sched, s_sched);
    delay = units / longint'(envs[0].gates.increment);
    abt_log::check(units >= 0 && units <= 2 * longint'(envs[0].gates.increment), what, "first beat within 2 cycles of S",
                   $sformatf("%s after S", units < 0 ? "-" : abt_time_str(abt_tb_time_t'(units))));
    if (delay > first_worst_held) first_worst_held = delay;
    $display("FIRST %s: held class %0d, %0d bytes, first beat %0d cycles after S", phase, tclass, sent.len() - 16, delay);
  end else begin
    delay = longint'(found.first_cycle) - longint'(sent.last_cycle);
    abt_log::check(delay > 0 && delay <= FirstBoundCycles, what,
                   $sformatf("first beat within %0d cycles of its tlast on s_radio", FirstBoundCycles),
                   $sformatf("%0d cycles", delay));
    if (delay > first_worst_best_effort) first_worst_best_effort = delay;
    $display("FIRST %s: best effort class %0d, %0d bytes, first beat %0d cycles after tlast", phase, tclass,
             sent.len() - 16, delay);
  end
endtask

// Each class once best effort, one frame at a time, then once held with S spaced apart. A
// frame that cannot keep FirstMarginNs from the switch is left out and counted.
task abt_tests::first_group(abt_first_watch watch, bit [63:0] w_ns, string phase);
  abt_frame f;
  abt_frame held_sent[$];
  abt_tb_time_t held_s[$];
  int held_class[$];
  int order[8];
  int swap;
  int i;
  int k;
  int len;
  bit found;
  bit [63:0] next_ns;
  bit [63:0] s_ns;
  abt_tb_time_t s_sched;

  for (i = 0; i < 8; i++) order[i] = i;
  for (i = 7; i > 0; i--) begin
    k = rng.below(i + 1);
    swap = order[i];
    order[i] = order[k];
    order[k] = swap;
  end

  for (i = 0; i < 8; i++) begin
    if (local_ns() + FirstMarginNs > w_ns) begin
      first_skipped++;
      continue;
    end
    f = radio_best_effort(order[i], traffic.random_len(60, 1514));
    send_radio(f);
    first_check(watch, f, order[i], 0, 0, 0, phase, 20_000);
    cycles(200);
  end

  next_ns = local_ns() + 6_000;
  for (i = 0; i < 8; i++) begin
    len = rng.range(60, 1514);
    first_send_held(order[i], len, next_ns, f, s_sched, found);
    if (!found) continue;
    s_ns = 64'((s_sched - envs[0].tmon.sched_offset) >> 16);
    if (s_ns + FirstMarginNs > w_ns) first_skipped++;
    held_sent.push_back(f);
    held_s.push_back(s_sched);
    held_class.push_back(order[i]);
    next_ns = s_ns + FirstHeldSpacingNs;
  end
  for (i = 0; i < held_sent.size(); i++)
    first_check(watch, held_sent[i], held_class[i], 1, held_s[i], 0, phase,
                64'((held_s[i] - envs[0].tmon.sched_offset) >> 16) - local_ns() + 20_000);

  check_first_status(3'b010, phase);
endtask

task abt_tests::check_first_status(bit [2:0] expected, string phase);
  bit [31:0] status;
  envs[0].apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == expected, $sformatf("QBV_STATUS, %s", phase),
                 $sformatf("OPER_VALID %0d CHANGE_PENDING %0d OPER_BANK %0d", expected[2], expected[1], expected[0]),
                 $sformatf("0x%x", status));
endtask

task abt_tests::check_first_instant(bit [63:0] w_ns, string phase);
  abt_block_env env;
  env = envs[0];
  abt_log::check(env.gates.pending && env.gates.switch_lo == at_ns(w_ns) && env.gates.switch_hi == at_ns(w_ns),
                 $sformatf("model switch instant, %s", phase), abt_time_str(at_ns(w_ns)),
                 env.gates.pending ? abt_time_str(env.gates.switch_lo) : "no change pending");
endtask

// A class 0 jumbo just after a write that moved W: the old W is no switch, so it leaves at once
task abt_tests::first_old_switch_frame(abt_first_watch watch, bit [63:0] old_ns, string phase);
  abt_frame f;
  bit [63:0] tlast_ns;
  f = radio_best_effort(0, 9_212);
  send_radio(f);
  wait_sources();
  tlast_ns = local_ns() - ($time - f.last_ps) / 1000;
  first_check(watch, f, 0, 0, 0, 0, phase, 30_000);
  $display("FIRST %s: class 0 jumbo with its tlast %0d ns before the old switch instant", phase,
           longint'(old_ns) - longint'(tlast_ns));
  cycles(200);
endtask

// Frames at the switch: a held class 1 frame and a class 0 jumbo that cannot end before W
// and must wait until the new list opens them 50 us after it, and a held class 4 frame that
// runs past W in the first window of its class and leaves at S. The jumbo takes 7.4 us on
// s_radio and the class 4 frame follows it on the same port, so the jumbo is sent 12 us
// before W, which lets the class 4 frame arrive well before its S.
task abt_tests::first_near_switch(abt_first_watch watch, bit [63:0] w_ns, string phase);
  abt_frame waiting_held;
  abt_frame jumbo;
  abt_frame across;
  abt_tb_time_t waiting_s;
  abt_tb_time_t across_s;
  abt_tb_time_t opens;
  bit waiting_found;
  bit across_found;
  bit [63:0] tlast_ns;
  bit [63:0] across_s_ns;

  first_wait_local(w_ns - FirstMarginNs);
  first_send_held(1, 300, w_ns - 200, waiting_held, waiting_s, waiting_found);
  first_wait_local(w_ns - 12_000);
  jumbo = radio_best_effort(0, 9_212);
  send_radio(jumbo);
  wait_sources();
  tlast_ns = local_ns() - ($time - jumbo.last_ps) / 1000;
  abt_log::check(tlast_ns + 64'(abt_gate_need_ns(9_212)) > w_ns, $sformatf("%s class 0 jumbo", phase),
                 "cannot end before W", $sformatf("tlast %0d ns before W", w_ns - tlast_ns));
  first_send_held(4, 1_500, w_ns - 700, across, across_s, across_found);
  wait_sources();
  if (across_found) begin
    tlast_ns = local_ns() - ($time - across.last_ps) / 1000;
    across_s_ns = 64'((across_s - envs[0].tmon.sched_offset) >> 16);
    abt_log::check(tlast_ns + FirstHeldAheadNs <= across_s_ns, $sformatf("%s held class 4 frame", phase),
                   $sformatf("tlast at least %0d ns before S", FirstHeldAheadNs),
                   $sformatf("tlast %0d ns before S", longint'(across_s_ns) - longint'(tlast_ns)));
  end

  wait_gate_switch();
  check_first_status(3'b101, {phase, ", after the switch"});
  if (across_found) first_check(watch, across, 4, 1, across_s, 0, {phase, ", across W"}, 30_000);
  opens = at_ns(w_ns + FirstCycleNs / 2);
  if (waiting_found)
    first_check(watch, waiting_held, 1, 1, waiting_s, opens, {phase, ", closed at W"}, FirstCycleNs / 2 + 20_000);
  first_check(watch, jumbo, 0, 0, 0, opens, {phase, ", closed at W"}, FirstCycleNs / 2 + 20_000);
endtask

// Traffic under the list once it runs, checked by the gate model
task abt_tests::first_after_switch();
  int i;
  int tclass;
  for (i = 0; i < frames; i++) begin
    pace_radio();
    tclass = rng.below(8);
    if (rng.below(3) == 0) send_radio(radio_for_stream(tclass, rng.range(60, 1514), 20_000 + rng.below(60_000)));
    else send_radio(radio_best_effort(tclass, traffic.random_len(60, 9212)));
    cycles(rng.range(300, 1500));
  end
endtask

task abt_tests::first_round(abt_first_watch watch, int kind);
  abt_block_env env;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [63:0] w_ns;
  bit [63:0] old_ns;
  bit [63:0] strobe_ns;
  longint unsigned checked_before;
  int tclass;
  string name_of_round;
  env = envs[0];
  case (kind)
    0: name_of_round = "forward steps";
    1: name_of_round = "backward steps";
    2: name_of_round = "entry rewrite";
    3: name_of_round = "second CHANGE";
    4: name_of_round = "ENABLE cleared";
    default: name_of_round = "base in the past";
  endcase
  abt_log::note({"round: ", name_of_round});
  bring_up(at_ns(64'd5_000_000_000));
  receiver_steps = 0;
  for (tclass = 0; tclass < 8; tclass++) add_streams(1, tclass, 1, 3'(tclass));
  prime_ports();
  read_gate_drops(0, drops_before);

  env.apb.write(RegQbvCtrl, 32'h1);
  cycles(10);
  check_first_status(3'b000, {name_of_round, ", ENABLE alone"});

  // first request
  case (kind)
    0: w_ns = (local_ns() + 350_000) / 1_000 * 1_000;
    1: w_ns = (local_ns() + 250_000) / 1_000 * 1_000;
    2, 3: w_ns = (local_ns() + 150_000) / 1_000 * 1_000;
    4: w_ns = (local_ns() + 230_000) / 1_000 * 1_000;
    default: begin
      // the cycle start that follows T + 8,192 ns lies about 95 us after it
      w_ns = local_ns() + 3_192 - 20 * FirstCycleNs;
    end
  endcase
  first_list_stage(w_ns);
  qbv_change();
  if (kind == 5) begin
    strobe_ns = 64'(env.gates.switch_planned_at >> 16);
    old_ns = w_ns;
    w_ns = old_ns + (strobe_ns + SwitchMarginNs - old_ns + FirstCycleNs - 1) / FirstCycleNs * FirstCycleNs;
    abt_log::check(env.gates.switch_lo == env.gates.switch_hi && (env.gates.switch_lo >> 16) >= w_ns &&
                   (env.gates.switch_lo >> 16) <= w_ns + FirstCycleNs && ((env.gates.switch_lo >> 16) - old_ns) %
                   FirstCycleNs == 0, "model switch for a base in the past",
                   $sformatf("first cycle start at or after %0d ns", strobe_ns + SwitchMarginNs),
                   abt_time_str(env.gates.switch_lo));
    w_ns = 64'(env.gates.switch_lo >> 16);
  end
  check_first_status(3'b010, {name_of_round, ", CHANGE written"});
  check_first_instant(w_ns, {name_of_round, ", CHANGE written"});
  first_group(watch, w_ns, {name_of_round, ", before"});

  case (kind)
    0: begin
      writer_of(env).step(5_000);
      cycles(100);
      check_first_instant(w_ns, "after +5 us");
      first_group(watch, w_ns, "after +5 us");
      writer_of(env).step(100_000);
      cycles(100);
      check_first_instant(w_ns, "after +100 us");
      first_group(watch, w_ns, "after +100 us");
    end
    1: begin
      writer_of(env).step(-5_000);
      cycles(100);
      check_first_instant(w_ns, "after -5 us");
      first_group(watch, w_ns, "after -5 us");
      writer_of(env).step(-100_000);
      cycles(100);
      check_first_instant(w_ns, "after -100 us");
      first_group(watch, w_ns, "after -100 us");
    end
    2: begin
      // class 2 no longer closes
      old_ns = w_ns;
      first_wait_local(old_ns - 4_000);
      env.apb.write(RegQbvEntryGates, 32'h87);
      env.apb.write(RegQbvEntryInterval, 32'd25_000);
      env.apb.write(RegQbvEntryCtrl, 32'h8000_0001);
      w_ns = old_ns + FirstCycleNs;
      check_first_instant(w_ns, "after the rewrite");
      first_old_switch_frame(watch, old_ns, "after the rewrite");
      first_group(watch, w_ns, "after the rewrite");
    end
    3: begin
      old_ns = w_ns;
      w_ns = old_ns + 123_457;
      env.apb.write(RegQbvBaseLo, w_ns[31:0]);
      env.apb.write(RegQbvBaseHi, w_ns[63:32]);
      first_wait_local(old_ns - 4_000);
      qbv_change();
      check_first_instant(w_ns, "after the second CHANGE");
      first_old_switch_frame(watch, old_ns, "after the second CHANGE");
      first_group(watch, w_ns, "after the second CHANGE");
    end
    4: begin
      env.apb.write(RegQbvCtrl, 32'h0);
      cycles(10);
      check_first_instant(w_ns, "ENABLE low");
      first_group(watch, w_ns, "ENABLE low");
      env.apb.write(RegQbvCtrl, 32'h1);
      cycles(10);
      check_first_instant(w_ns, "ENABLE set again");
      first_group(watch, w_ns, "ENABLE set again");
    end
    default: ;
  endcase

  read_gate_drops(0, drops_after);
  abt_log::check(drops_after == drops_before, $sformatf("R2E_DROP_GATE_WINDOW while pending, %s", name_of_round),
                 "unchanged", $sformatf("+%0d", drops_after - drops_before));
  first_near_switch(watch, w_ns, name_of_round);
  first_switches++;
  checked_before = env.gates.checked;
  first_after_switch();
  drain(300_000);
  // drain stops at 20 us of quiet, which a frame waiting for its window can outlast
  wait_ns(FirstCycleNs);
  abt_log::check(env.gates.checked - checked_before >= frames / 2,
                 $sformatf("frames checked against the list after the switch, %s", name_of_round),
                 $sformatf("at least %0d", frames / 2), $sformatf("%0d", env.gates.checked - checked_before));
  final_checks({"after the round with ", name_of_round});
endtask

task abt_tests::test_gates_first_changes();
  abt_block_env env;
  abt_first_watch watch;
  int kind;
  env = envs[0];
  env.gates.judge_from_request = 1;
  env.gates.status_checks = 1;
  watch = new(env.eth_out_monitor);
  fork
    watch.run();
  join_none
  for (kind = 0; kind < 6; kind++) first_round(watch, kind);

  abt_log::figure("first_frames_checked", $sformatf("%0d", first_checked));
  abt_log::figure("worst_best_effort_cycles_after_tlast", $sformatf("%0d", first_worst_best_effort));
  abt_log::figure("worst_held_cycles_after_s", $sformatf("%0d", first_worst_held));
  abt_log::figure("worst_cycles_after_window_opens", $sformatf("%0d", first_worst_open));
  abt_log::check(first_skipped == 0, "frames sent while the change was pending", "all at least 40 us before W",
                 $sformatf("%0d left out", first_skipped));
  abt_log::check(env.gates.switches == first_switches, "switches in the model", $sformatf("%0d", first_switches),
                 $sformatf("%0d", env.gates.switches));
  require_cover(GateCoverClosed, name);
endtask
