// Forward steps of a wheel turn or more, close steps, mixed steps and steps on a release edge

// Held frames of streams 0 to 3 at a steady pace until stopped
class abt_held_sender;
  abt_tests tests;
  int hold_min_ns;
  int hold_max_ns;
  int gap_min_cycles;
  int gap_max_cycles;
  bit running;
  int unsigned sent;

  function new(abt_tests tests, int hold_min_ns, int hold_max_ns, int gap_min_cycles, int gap_max_cycles);
    this.tests = tests;
    this.hold_min_ns = hold_min_ns;
    this.hold_max_ns = hold_max_ns;
    this.gap_min_cycles = gap_min_cycles;
    this.gap_max_cycles = gap_max_cycles;
  endfunction

  task run();
    running = 1;
    while (running) begin
      tests.pace_radio();
      tests.send_radio(tests.radio_for_stream(tests.rng.below(4), tests.rng.range(60, 300),
                                              tests.rng.range(hold_min_ns, hold_max_ns)));
      sent++;
      tests.cycles(tests.rng.range(gap_min_cycles, gap_max_cycles));
    end
  endtask
endclass

// Steps of the given sizes, announced to the model first so that frames in admission
// meanwhile may be judged on either side. Each is written gap_cycles after the one before
// and once STEP_PENDING is clear. Forward steps here move both ends.
task abt_tests::forward_steps(abt_block_env env, longint sizes_ns[$], int gap_cycles, int lead_cycles);
  abt_step_writer writer;
  writer = writer_of(env);
  foreach (sizes_ns[i]) env.r2e.hold.announce_forward(abt_ns(sizes_ns[i]));
  cycles(lead_cycles);
  foreach (sizes_ns[i]) begin
    if (i > 0) cycles(gap_cycles);
    abt_log::note($sformatf("forward step of %0d ns", sizes_ns[i]));
    writer.step(sizes_ns[i], 0, 0);
  end
  writer.wait_free();
  steps_written += sizes_ns.size();
  writer.wait_shown(env.tmon.backward_steps + steps_written);
endtask

task abt_tests::check_steps_seen(abt_block_env env);
  abt_log::figure("forward_steps_seen", $sformatf("%0d", env.tmon.jump_cycle.size()));
  abt_log::check(env.tmon.jump_cycle.size() == steps_written, "forward steps seen at time_o",
                 $sformatf("%0d", steps_written), $sformatf("%0d", env.tmon.jump_cycle.size()));
  writer_of(env).report();
endtask

// Thirteen forward steps of one to 1,907 wheel turns with held frames arriving throughout:
// single steps, a pair and a run of three each written as soon as STEP_PENDING clears, and
// a turn plus one slot
task abt_tests::test_steps_forward_many();
  abt_block_env env;
  abt_held_sender sender;
  longint sizes[$];
  int group_sizes[$];
  int first;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;

  sizes = '{TurnNs, 600_000, 2 * TurnNs, 1_000_000, 700_000, 5 * TurnNs, 8 * TurnNs, 10_000_000, 1_000_000_000,
            TurnNs + SlotNs, 3 * TurnNs, 3 * TurnNs, 3 * TurnNs};
  group_sizes = '{1, 1, 1, 2, 1, 1, 1, 1, 1, 3};
  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(150_000);
  first = 0;
  foreach (group_sizes[g]) begin
    longint group[$];
    for (int i = first; i < first + group_sizes[g]; i++) group.push_back(sizes[i]);
    first += group_sizes[g];
    forward_steps(env, group, 20, 400);
    wait_ns(60_000 + rng.below(60_000));
  end
  wait_ns(150_000);
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  check_steps_seen(env);
  env.r2e.report_release(1);
  final_checks();
endtask

// Pairs of forward steps of a turn or more, the second written 1 to 20 us after the first,
// so that it waits in tbase while hold takes the first up, with frames judged between
task abt_tests::test_steps_close_pair();
  abt_block_env env;
  abt_held_sender sender;
  longint sizes[$];
  int gaps_ns[$];
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;

  sizes = '{TurnNs, TurnNs, TurnNs + TurnNs / 4, 2 * TurnNs, 3 * TurnNs, TurnNs, 2 * TurnNs, 5 * TurnNs,
            TurnNs + TurnNs / 2, TurnNs + TurnNs / 2, 1_000_000, 10_000_000};
  gaps_ns = '{1_000, 5_000, 10_000, 20_000, 2_000, 15_000};
  sender = new(this, 60_000, 250_000, 150, 450);
  fork
    sender.run();
  join_none
  wait_ns(150_000);
  foreach (gaps_ns[p]) begin
    longint pair[$];
    pair = '{sizes[2*p], sizes[2*p+1]};
    forward_steps(env, pair, int'(longint'(gaps_ns[p]) * 1000 / ClockPs), 400);
    wait_ns(100_000 + rng.below(50_000));
  end
  wait_ns(100_000);
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  check_steps_seen(env);
  env.r2e.report_release(0);
  final_checks();
endtask

// Backward steps at this block alone, each undone later by a forward step at this block
// alone, and forward steps of 1.5 and 2.5 turns at both ends, with frames on both sides of
// the boundaries and offset records live across the forward steps
task abt_tests::test_steps_mixed();
  abt_block_env env;
  abt_hold_model hold;
  int per_phase;
  int records_at_forward;
  env = envs[0];
  hold = env.r2e.hold;
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  per_phase = frames / 9 + 1;
  records_at_forward = 0;

  send_held(per_phase, 20_000, 200_000);
  backward_step(env);
  send_held(per_phase, -5_000, 250_000);
  records_at_forward += hold.records.size();
  local_forward_step(env, 100_000);
  send_held(per_phase, -5_000, 250_000);
  step_back(env, 150_000);
  send_held(per_phase, -5_000, 250_000);

  // two records live
  records_at_forward += hold.records.size();
  both_ends_step(env, TurnNs + TurnNs / 2);
  send_held(per_phase, 20_000, 250_000);
  records_at_forward += hold.records.size();
  local_forward_step(env, 150_000);
  send_held(per_phase, 5_000, 250_000);
  step_back(env, 50_000);
  send_held(per_phase, -5_000, 250_000);

  // frames keep arriving through the step
  records_at_forward += hold.records.size();
  fork
    send_held(per_phase, 5_000, 250_000);
    begin
      cycles(1_500);
      both_ends_step(env, 2 * TurnNs + TurnNs / 2);
    end
  join
  send_held(per_phase, 5_000, 250_000);
  records_at_forward += hold.records.size();
  local_forward_step(env, 50_000);
  send_held(per_phase, 5_000, 250_000);

  drain(600_000);
  abt_log::figure("records_live_at_forward_steps", $sformatf("%0d", records_at_forward));
  abt_log::check(records_at_forward >= 4, "offset records live at the forward steps", "at least 4",
                 $sformatf("%0d", records_at_forward));
  abt_log::figure("backward_steps_seen", $sformatf("%0d", env.tmon.backward_steps));
  abt_log::check(env.tmon.backward_steps == 3, "backward steps seen at time_o", "3",
                 $sformatf("%0d", env.tmon.backward_steps));
  check_steps_seen(env);
  env.r2e.report_release(0);
  final_checks();
endtask

// A forward step of this block alone, as after a backward one that the far end never took
task abt_tests::local_forward_step(abt_block_env env, longint size_ns);
  env.r2e.hold.announce_forward(abt_ns(size_ns));
  cycles(400);
  writer_of(env).step(size_ns, 1, 0);
  receiver_steps += abt_ns(size_ns);
  steps_written++;
  cycles(400);
endtask

task abt_tests::both_ends_step(abt_block_env env, longint size_ns);
  longint one[$];
  one = '{size_ns};
  forward_steps(env, one, 0, 400);
endtask

// As backward_step, of any size
task abt_tests::step_back(abt_block_env env, longint size_ns);
  cycles(800);
  writer_of(env).step(-size_ns);
  receiver_steps -= abt_ns(size_ns);
  cycles(800);
endtask

// Writes a step so that it shows at time_o in cycle visible. The last word commits it, and
// latency is the number of cycles from the start of that write to the step. Hold and egate
// are idle here, so the step does not wait.
task abt_tests::step_landing(abt_block_env env, abt_tb_time_t size, longint unsigned visible, int latency,
                             output longint unsigned write_start);
  env.wait_tbase_idle();
  writer_of(env).wait_free();
  env.tmon.expect_step = size;
  env.apb.write(RegTbaseStepFrac, {16'h0, size[15:0]});
  env.apb.write(RegTbaseStepFrac + 4, size[47:16]);
  while (ctl.cb.cycle + longint'(latency) < visible) @(ctl.cb);
  write_start = ctl.cb.cycle;
  env.apb.write(RegTbaseStepFrac + 8, size[79:48]);
endtask

// Local time in a later cycle without steps. time_o drops 16 bits of the counter, so the
// result may be one unit (2^-16 ns) short.
function abt_tb_time_t abt_tests::time_at(abt_block_env env, longint unsigned cycle);
  bit [95:0] counter;
  counter = {env.tmon.now, 16'h8000} + 96'(cycle - env.tmon.cycle) * 96'(IncrementTb);
  return counter[95:16];
endfunction

// Frames held with S exactly on either edge of a step: the last instant before it (T0) and
// the first one after it (T1), and a nanosecond to each side
task abt_tests::test_steps_edge();
  abt_block_env env;
  longint sizes[$];
  int latency;
  int edge_frames;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;

  // the step's latency from the committing write, with nothing held
  begin
    longint unsigned start;
    int seen;
    seen = env.tmon.jump_cycle.size();
    env.r2e.hold.announce_forward(abt_ns(1_000));
    step_landing(env, abt_ns(1_000), ctl.cb.cycle + 200, 20, start);
    steps_written++;
    cycles(200);
    latency = 20;
    if (env.tmon.jump_cycle.size() == seen + 1) latency = int'(env.tmon.jump_cycle[seen] - start);
    else abt_log::error("calibration step", "seen at time_o", "not seen");
    abt_log::figure("step_latency_cycles", $sformatf("%0d from the start of the committing write", latency));
  end
  wait_ns(20_000);

  sizes = '{100_000, 300_000, TurnNs, TurnNs + TurnNs / 2, 2 * TurnNs, 8 * TurnNs};
  edge_frames = 0;
  foreach (sizes[r]) begin
    longint unsigned visible;
    longint unsigned start;
    abt_tb_time_t t0;
    abt_tb_time_t t1;
    abt_tb_time_t due[$];
    int seen;

    // a landing cycle whose T0 and T1 both lie well inside their nanosecond
    visible = ctl.cb.cycle + 60_000_000 / ClockPs;
    do begin
      visible++;
      t0 = time_at(env, visible - 1);
      t1 = t0 + abt_tb_time_t'(IncrementTb >> 16) + abt_ns(sizes[r]);
    end while (!(t0[15:0] inside {[16'h2000 : 16'hE000]}) || !(t1[15:0] inside {[16'h2000 : 16'hE000]}));

    due = '{t0 - abt_ns(1), t0, t0 + abt_ns(1)};
    if (sizes[r] < longint'(env.cfg.max_hold)) begin
      due.push_back(t1 - abt_ns(1));
      due.push_back(t1);
      due.push_back(t1 + abt_ns(1));
    end
    foreach (due[i]) begin
      abt_frame inner;
      int stream;
      stream = i % 4;
      inner = traffic.make(traffic.stream_spec(stream, rng.range(60, 200)));
      radio_seq[stream] = radio_seq.exists(stream) ? radio_seq[stream] + 1 : 1;
      send_radio(traffic.radio_frame(inner, due[i] - (abt_tb_time_t'(env.cfg.bridge_delay) << 16) - receiver_steps,
                                     radio_seq[stream], 12'(stream)));
      edge_frames++;
    end
    wait_sources();

    seen = env.tmon.jump_cycle.size();
    env.r2e.hold.announce_forward(abt_ns(sizes[r]));
    step_landing(env, abt_ns(sizes[r]), visible, latency, start);
    steps_written++;
    cycles(100);
    if (env.tmon.jump_cycle.size() == seen + 1) begin
      abt_log::check(env.tmon.jump_cycle[seen] == visible, $sformatf("step %0d landing cycle", r), $sformatf("%0d", visible),
                     $sformatf("%0d", env.tmon.jump_cycle[seen]));
      abt_log::check(abt_time_diff(env.tmon.jump_from[seen], t0) inside {[-1 : 1]} &&
                     abt_time_diff(env.tmon.jump_to[seen], t1) inside {[-1 : 1]}, $sformatf("step %0d edges", r),
                     $sformatf("%s to %s", abt_time_str(t0), abt_time_str(t1)),
                     $sformatf("%s to %s", abt_time_str(env.tmon.jump_from[seen]), abt_time_str(env.tmon.jump_to[seen])));
    end else abt_log::error($sformatf("step %0d", r), "seen at time_o", "not seen");
    drain(100_000);
  end

  abt_log::figure("edge_frames", $sformatf("%0d", edge_frames));
  check_steps_seen(env);
  env.r2e.report_release(0);
  final_checks();
endtask
