// Steps and loads that wait in tbase for hold and egate

localparam int StepPendingBit = 2;

// Longest wait of a written step or load, as the interface states it for egate taking every
// released frame and LATE_TOLERANCE at its reset value
localparam longint StepWaitMostCycles = 13_500;

// Cycles from the committing write to time_o for a step that does not wait
localparam longint StepLatencyMostCycles = 16;

typedef class abt_held_sender;

// Writes steps and loads to one block as software must under the handshake, and measures
// how long each waited
class abt_step_writer;
  abt_tests tests;
  abt_block_env env;
  longint unsigned strobe_cycle;
  longint unsigned landed_cycle;
  abt_tb_time_t landed_local;
  longint wait_most;
  longint unsigned written;
  longint unsigned landed;
  longint unsigned pending_reads;
  bit awaiting;

  function new(abt_tests tests, abt_block_env env);
    this.tests = tests;
    this.env = env;
  endfunction

  // Forward jumps and backward steps seen at time_o so far
  function int seen();
    return env.tmon.jump_cycle.size() + env.tmon.backward_steps;
  endfunction

  task read_pending(output bit pending);
    bit [31:0] status;
    env.apb.read(RegStatus, status);
    pending = status[StepPendingBit];
  endtask

  // Polls STATUS until no step or load waits. When the last command was written without
  // waiting for it to land and is seen pending here, its wait ends with the first clear read.
  task wait_free();
    bit pending;
    bit was_pending;
    longint unsigned began;
    began = tests.ctl.cb.cycle;
    was_pending = 0;
    do begin
      read_pending(pending);
      if (pending) begin
        pending_reads++;
        was_pending = 1;
      end
    end while (pending && tests.ctl.cb.cycle - began < 4 * StepWaitMostCycles);
    abt_log::check(!pending, $sformatf("%s STATUS.STEP_PENDING", env.name),
                   $sformatf("clear within %0d cycles", 4 * StepWaitMostCycles), "still set");
    if (awaiting && was_pending) note_wait(longint'(tests.ctl.cb.cycle - strobe_cycle));
    awaiting = 0;
  endtask

  function void note_wait(longint wait_cycles);
    awaiting = 0;
    if (wait_cycles > wait_most) wait_most = wait_cycles;
    abt_log::check(wait_cycles <= StepWaitMostCycles + StepLatencyMostCycles,
                   $sformatf("%s wait of the step or load written in cycle %0d", env.name, strobe_cycle),
                   $sformatf("at most %0d cycles", StepWaitMostCycles + StepLatencyMostCycles),
                   $sformatf("%0d cycles", wait_cycles));
  endfunction

  // Waits until time_o has shown count changes in all
  task wait_shown(int count);
    longint unsigned began;
    began = tests.ctl.cb.cycle;
    while (seen() < count && tests.ctl.cb.cycle - began < 4 * StepWaitMostCycles) @(tests.ctl.cb);
    abt_log::check(seen() == count, $sformatf("%s steps and loads shown at time_o", env.name), $sformatf("%0d", count),
                   $sformatf("%0d", seen()));
  endtask

  task write_words(bit [11:0] base, abt_tb_time_t value, output bit refused);
    env.apb.write(base, {16'h0, value[15:0]});
    env.apb.write(base + 4, value[47:16]);
    commit_word(base, value[79:48], refused);
  endtask

  // With start_now the write follows the previous transfer with no idle cycle
  task commit_word(bit [11:0] base, bit [31:0] high, output bit refused, input bit start_now = 0);
    bit [31:0] unused;
    env.apb.access(1, base + 8, high, unused, refused, start_now);
    strobe_cycle = tests.ctl.cb.cycle;
  endtask

  // A step written once no other waits. Forward steps are announced to the model unless the
  // caller did so, since a frame in the pipeline when the step lands may be judged on either
  // side of it.
  task step(longint size_ns, bit wait_landing = 1, bit announce = 1);
    abt_tb_time_t size;
    bit refused;
    int seen_before;
    size = abt_ns(size_ns);
    wait_free();
    if (announce && size_ns > 0) env.r2e.hold.announce_forward(size);
    seen_before = seen();
    env.tmon.expect_step = size;
    write_words(RegTbaseStepFrac, size, refused);
    abt_log::check(!refused, $sformatf("%s step of %0d ns written with nothing pending", env.name, size_ns), "accepted",
                   "pslverr");
    written++;
    awaiting = 1;
    if (wait_landing) wait_landed(seen_before);
  endtask

  // A load written once no other waits. The time monitor is not told it is a load, so one
  // that moves time forward counts as a forward step.
  task load(abt_tb_time_t value, bit wait_landing = 1, bit announce = 1);
    bit refused;
    int seen_before;
    wait_free();
    if (announce && signed'(value - env.tmon.now) > 0) env.r2e.hold.announce_forward(value - env.tmon.now);
    seen_before = seen();
    env.tmon.expect_step = 0;
    write_words(RegTbaseLoadFrac, value, refused);
    abt_log::check(!refused, $sformatf("%s load written with nothing pending", env.name), "accepted", "pslverr");
    written++;
    awaiting = 1;
    if (wait_landing) wait_landed(seen_before);
  endtask

  // Waits for the next change at time_o after the committing write in strobe_cycle
  task wait_landed(int seen_before);
    while (seen() == seen_before && tests.ctl.cb.cycle - strobe_cycle < 4 * StepWaitMostCycles) @(tests.ctl.cb);
    if (seen() == seen_before) begin
      abt_log::error($sformatf("%s step or load written in cycle %0d", env.name, strobe_cycle), "shown at time_o",
                     "never shown");
      return;
    end
    // a forward change has its cycle on record, a backward one is taken as seen now
    landed_cycle = tests.ctl.cb.cycle;
    landed_local = env.tmon.now;
    if (env.tmon.jump_cycle.size() > 0 && env.tmon.jump_cycle[$] > strobe_cycle) begin
      landed_cycle = env.tmon.jump_cycle[$];
      landed_local = env.tmon.jump_to[$] - env.tmon.sched_offset;
    end
    landed++;
    note_wait(longint'(landed_cycle - strobe_cycle));
  endtask

  function void report();
    abt_log::figure($sformatf("%s.steps_and_loads_written", env.name), $sformatf("%0d", written));
    abt_log::figure($sformatf("%s.step_pending_reads", env.name), $sformatf("%0d", pending_reads));
    abt_log::figure($sformatf("%s.longest_step_wait_cycles", env.name),
                    $sformatf("%0d (limit %0d)", wait_most, StepWaitMostCycles + StepLatencyMostCycles));
  endfunction
endclass

// One writer per block, so that its figures cover the whole test
function abt_step_writer abt_tests::writer_of(abt_block_env env);
  if (!step_writers.exists(env.name)) step_writers[env.name] = new(this, env);
  return step_writers[env.name];
endfunction

// Release times of the frames a test makes itself, and how late each left after a step
class abt_release_watch;
  abt_block_env env;
  mailbox #(abt_frame) out_frames;
  abt_tb_time_t due[int unsigned];
  longint unsigned out_first_cycle[$];
  longint unsigned out_wire_cycles[$];
  bit step_known;
  longint unsigned step_cycle;
  abt_tb_time_t step_to;
  longint late_most;
  longint unsigned checked;
  longint limit_cycles = 12_000;

  function new(abt_block_env env);
    this.env = env;
    out_frames = env.eth_out_monitor.subscribe();
  endfunction

  function void expect_frame(abt_frame f, abt_tb_time_t release_sched);
    due[f.uid] = release_sched;
  endfunction

  // Cycle in which schedule time reaches s, or the step's cycle for an S the step passed over
  function longint unsigned due_cycle(abt_tb_time_t s);
    longint units;
    units = abt_time_diff(s, step_to);
    if (units <= 0) return step_cycle;
    return step_cycle + longint'(units / longint'(IncrementTb >> 16));
  endfunction

  function void check(abt_frame f);
    int unsigned uid;
    longint unsigned deadline;
    longint unsigned backlog;
    longint late;
    if (!abt_get_tag(f.data, f.len(), uid)) return;
    out_first_cycle.push_back(f.first_cycle);
    out_wire_cycles.push_back((longint'(f.len() + 24) * 800 + ClockPs - 1) / ClockPs);
    if (!step_known || !due.exists(uid) || f.first_cycle < step_cycle) return;
    deadline = due_cycle(due[uid]);
    backlog = 0;
    foreach (out_first_cycle[i])
      if (out_first_cycle[i] >= deadline && out_first_cycle[i] < f.first_cycle) backlog += out_wire_cycles[i];
    late = longint'(f.first_cycle) - longint'(deadline) - longint'(backlog);
    if (late > late_most) late_most = late;
    checked++;
    if (late > limit_cycles)
      abt_log::error($sformatf("%s uid %0d due at %s", env.name, uid, abt_time_str(due[uid])),
                     $sformatf("first beat within %0d cycles of S or of the step, frames ahead on the wire left out",
                               limit_cycles), $sformatf("%0d cycles late", late));
  endfunction

  task run();
    abt_frame f;
    forever begin
      out_frames.get(f);
      check(f);
    end
  endtask
endclass

// 60-byte held frames of streams 0 to 3 at line rate until stopped, five in six due 5 us
// after they are made and the rest 150 us after. The source queue is kept short, so that
// every frame is stamped just before it is sent.
class abt_line_sender;
  abt_tests tests;
  abt_release_watch watch;
  bit running;
  int unsigned sent;

  function new(abt_tests tests, abt_release_watch watch);
    this.tests = tests;
    this.watch = watch;
  endfunction

  task run();
    abt_block_env env;
    env = tests.envs[0];
    running = 1;
    while (running) begin
      abt_frame f;
      longint hold_ns;
      abt_tb_time_t release_sched;
      while (env.radio_source.queue.num() > 1) tests.cycles(1);
      hold_ns = tests.rng.below(6) == 0 ? 150_000 : 5_000;
      release_sched = env.tmon.sched(tests.sender_time()) + abt_ns(hold_ns);
      f = tests.radio_for_stream(int'(sent % 4), 60, hold_ns);
      watch.expect_frame(f, release_sched);
      tests.send_radio(f);
      sent++;
    end
  endtask
endclass

// Every test that calls this stays within the quotas, so a no-buffer drop is a frame lost
// to a stall downstream
task abt_tests::check_no_buffer(abt_block_env env, string when);
  bit [31:0] value;
  env.apb.read(abt_r2e_drop_reg(DropNoBuffer), value);
  abt_log::figure($sformatf("%s.r2e_no_buffer_drops", env.name), $sformatf("%0d", value));
  abt_log::check(value == 0, $sformatf("%s R2E no-buffer drops %s", env.name, when), "0", $sformatf("%0d", value));
endtask

task abt_tests::read_committed(abt_block_env env, bit [11:0] base, output abt_tb_time_t value);
  bit [31:0] word;
  env.apb.read(base, word);
  value[15:0] = word[15:0];
  env.apb.read(base + 4, word);
  value[47:16] = word;
  env.apb.read(base + 8, word);
  value[79:48] = word;
endtask

task abt_tests::pause_arrivals(abt_pausing_sender sender);
  sender.paused = 1;
  while (!sender.stopped) cycles(1);
  wait_sources();
  cycles(800);
endtask

// A step or load, then a second committing write in the next APB transfer, which must be
// refused and change nothing. With busy set a turn step has just landed, so the first
// waits for hold's sweep. Arrivals pause around the pair, so the model never needs to know
// of a command that may not be applied.
task abt_tests::refused_pair(abt_step_writer writer, abt_pausing_sender sender, bit first_load, bit second_load,
                             bit busy, output bit refused);
  abt_block_env env;
  bit [11:0] first_base;
  bit [11:0] second_base;
  abt_tb_time_t first_value;
  abt_tb_time_t second_value;
  abt_tb_time_t committed_before;
  abt_tb_time_t seen_value;
  longint unsigned first_strobe;
  bit [31:0] irq;
  bit first_refused;
  bit pending;
  int seen_before;
  env = writer.env;
  first_base = first_load ? RegTbaseLoadFrac : RegTbaseStepFrac;
  second_base = second_load ? RegTbaseLoadFrac : RegTbaseStepFrac;

  if (busy) begin
    writer.step(2 * TurnNs + TurnNs / 2);
    steps_written++;
  end
  pause_arrivals(sender);
  if (!busy) writer.wait_free();
  read_committed(env, second_base, committed_before);

  // The second command's low words are staged first, so that the committing writes are
  // adjacent. Its high word is one more than needed, which would move time 4.3 s ahead.
  first_value = first_load ? env.tmon.now + abt_ns(30_000) : abt_ns(20_000);
  if (second_base == first_base) second_value = first_value;
  else second_value = second_load ? env.tmon.now + abt_ns(60_000) : abt_ns(25_000);
  second_value[79:48] = second_value[79:48] + 1;
  if (second_base != first_base) begin
    env.apb.write(second_base, {16'h0, second_value[15:0]});
    env.apb.write(second_base + 4, second_value[47:16]);
  end
  env.apb.write(RegIrqStatus, 32'(1) << IrqStep);

  seen_before = writer.seen();
  env.tmon.expect_step = first_load ? 0 : first_value;
  writer.write_words(first_base, first_value, first_refused);
  first_strobe = writer.strobe_cycle;
  writer.commit_word(second_base, second_value[79:48], refused, 1);
  writer.read_pending(pending);
  abt_log::note($sformatf("%s %s then %s%s: second %s", env.name, first_load ? "load" : "step",
                          second_load ? "load" : "step", busy ? " after a turn step" : "",
                          refused ? "refused" : "accepted"));
  abt_log::check(!first_refused, "first committing write of the pair", "accepted", "pslverr");
  abt_log::check(writer.strobe_cycle == first_strobe + 3, "committing writes of the pair", "3 cycles apart",
                 $sformatf("%0d cycles apart", writer.strobe_cycle - first_strobe));
  abt_log::check(refused, $sformatf("second %s write in the transfer after a %s", second_load ? "load" : "step",
                                    first_load ? "load" : "step"), "pslverr", "accepted");
  if (busy) abt_log::check(pending, "STATUS.STEP_PENDING after the pair", "1", "0");
  writer.written += 1 + int'(!refused);
  writer.strobe_cycle = first_strobe;
  writer.wait_landed(seen_before);
  steps_written += 1 + int'(!refused);

  cycles(2 * StepWaitMostCycles);
  env.apb.read(RegIrqStatus, irq);
  abt_log::check(irq[IrqStep], "IRQ_STATUS.STEP after the first command", "1", "0");
  if (refused) begin
    env.apb.write(RegIrqStatus, 32'(1) << IrqStep);
    cycles(2 * StepWaitMostCycles);
    env.apb.read(RegIrqStatus, irq);
    abt_log::check(!irq[IrqStep], "IRQ_STATUS.STEP after the refused write", "0", "1");
    abt_log::check(writer.seen() == seen_before + 1, "changes at time_o after a refused second write", "1",
                   $sformatf("%0d", writer.seen() - seen_before));
    read_committed(env, first_base, seen_value);
    abt_log::check(seen_value == first_value, "committed value of the first command", abt_time_str(first_value),
                   abt_time_str(seen_value));
    if (second_base != first_base) begin
      read_committed(env, second_base, seen_value);
      abt_log::check(seen_value == committed_before, "committed value of the refused command",
                     abt_time_str(committed_before), abt_time_str(seen_value));
    end
  end else begin
    abt_log::check(writer.seen() == seen_before + 2, "changes at time_o after two accepted writes", "2",
                   $sformatf("%0d", writer.seen() - seen_before));
    read_committed(env, second_base, seen_value);
    abt_log::check(seen_value == second_value, "committed value of the accepted second command",
                   abt_time_str(second_value), abt_time_str(seen_value));
  end
  sender.paused = 0;
endtask

// Pairs of committing writes in adjacent APB transfers, step and load in every order, with
// frames held, after a turn step and from an idle block
task abt_tests::test_steps_refused();
  abt_block_env env;
  abt_pausing_sender sender;
  abt_step_writer writer;
  int refused_count;
  int idle_refused;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  writer = writer_of(env);

  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(150_000);
  refused_count = 0;
  idle_refused = 0;
  for (int busy = 1; busy >= 0; busy--) begin
    for (int kind = 0; kind < 4; kind++) begin
      bit refused;
      refused_pair(writer, sender, kind[1], kind[0], busy[0], refused);
      refused_count += int'(refused);
      if (busy == 0) idle_refused += int'(refused);
      wait_ns(60_000);
    end
  end
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  abt_log::figure("second_writes_refused", $sformatf("%0d of 8, %0d of 4 from an idle block", refused_count,
                                                     idle_refused));
  check_steps_seen(env);
  check_no_buffer(env, "after drain");
  env.r2e.report_release(0);
  final_checks();
endtask

// A load that waits behind a turn step is applied as its value plus the time it waited. A
// load from an idle block gives the latency and the excess without a wait.
task abt_tests::test_steps_load_wait();
  abt_block_env env;
  abt_held_sender sender;
  abt_step_writer writer;
  abt_tb_time_t value;
  abt_tb_time_t base_extra;
  longint base_latency;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  writer = writer_of(env);

  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(150_000);

  value = env.tmon.now + abt_ns(50_000) + abt_tb_time_t'(16'h1234);
  writer.load(value);
  steps_written++;
  base_latency = longint'(writer.landed_cycle - writer.strobe_cycle);
  base_extra = writer.landed_local - value;
  abt_log::figure("load_latency_cycles", $sformatf("%0d from the committing write's pready", base_latency));
  abt_log::figure("load_excess_from_idle", abt_time_str(base_extra));
  abt_log::check(base_latency <= StepLatencyMostCycles, "latency of a load from an idle block",
                 $sformatf("at most %0d cycles", StepLatencyMostCycles), $sformatf("%0d", base_latency));
  abt_log::check(abt_time_diff(base_extra, 0) >= 0 &&
                 abt_time_diff(base_extra, 0) <= base_latency * longint'(IncrementTb >> 16),
                 "local time where a load from an idle block lands",
                 $sformatf("the value plus at most %0d cycles", base_latency), abt_time_str(base_extra));
  wait_ns(60_000);

  for (int round = 0; round < 4; round++) begin
    abt_tb_time_t read_back;
    abt_tb_time_t expected;
    abt_tb_time_t write_local;
    bit [95:0] elapsed;
    bit refused;
    bit pending;
    int seen_before;
    longint ahead;
    longint waited;

    writer.step(2 * TurnNs + TurnNs / 2);
    steps_written++;
    cycles(round * 1_500);
    value = env.tmon.now + abt_ns(40_000 + 10_000 * round) + abt_tb_time_t'(16'h0421 * round);
    env.r2e.hold.announce_forward(value - env.tmon.now);
    seen_before = writer.seen();
    env.tmon.expect_step = 0;
    writer.write_words(RegTbaseLoadFrac, value, refused);
    abt_log::check(!refused, $sformatf("round %0d load during a sweep", round), "accepted", "pslverr");
    write_local = env.tmon.now;
    writer.written++;
    steps_written++;

    // local time reads while it waits show the time without the load
    writer.read_pending(pending);
    abt_log::check(pending, $sformatf("round %0d STATUS.STEP_PENDING after the load", round), "1", "0");
    env.read_time(RegLocalTimeFrac, read_back);
    ahead = abt_time_diff_ns(read_back, write_local);
    abt_log::check(writer.seen() > seen_before || (ahead >= 0 && ahead < 1_000),
                   $sformatf("round %0d LOCAL_TIME read while the load waits", round),
                   $sformatf("within 1 us after %s", abt_time_str(write_local)), abt_time_str(read_back));

    writer.wait_landed(seen_before);
    waited = longint'(writer.landed_cycle - writer.strobe_cycle) - base_latency;
    elapsed = (96'(waited) * 96'(IncrementTb) + 96'h8000) >> 16;
    expected = value + base_extra + abt_tb_time_t'(elapsed);
    abt_log::figure($sformatf("round_%0d_load_wait_cycles", round), $sformatf("%0d", waited));
    abt_log::check(waited > 100, $sformatf("round %0d load written during a sweep", round), "waits",
                   $sformatf("%0d cycles more than from an idle block", waited));
    abt_log::check(abt_time_diff(writer.landed_local, expected) inside {[-3 : 3]},
                   $sformatf("round %0d local time where the waiting load lands", round),
                   $sformatf("%s, the value plus %0d cycles", abt_time_str(expected), waited),
                   abt_time_str(writer.landed_local));
    wait_ns(80_000);
  end
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  check_steps_seen(env);
  check_no_buffer(env, "after drain");
  env.r2e.report_release(0);
  final_checks();
endtask

// Steps written while egate computes a switch instant, and pairs of -20 us steps 40 cycles
// apart with a list running or a change pending, while frames queue behind closed gates.
// Every step is taken by this block alone and undone later, so the sender's clock stays put.
task abt_tests::test_steps_qbv_busy();
  abt_block_env env;
  abt_step_writer writer;
  longint base_latency;
  int applied;
  int waited_pairs;
  int refused_pairs;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  writer = writer_of(env);
  qbv_program('{8'h81, 8'h06, 8'h78, 8'hFF}, '{32'd3_000, 32'd2_000, 32'd2_500, 32'd2_800}, 10_300, 0);
  wait_gate_switch();

  writer.step(1_000);
  receiver_steps += abt_ns(1_000);
  base_latency = longint'(writer.landed_cycle - writer.strobe_cycle);
  abt_log::figure("step_latency_cycles", $sformatf("%0d from the committing write's pready", base_latency));
  applied = 1;
  waited_pairs = 0;
  refused_pairs = 0;

  for (int round = 0; round < 4; round++) begin
    longint size_ns;
    longint unsigned request_cycle;
    abt_tb_time_t size;
    bit refused;
    bit pending;
    int seen_before;

    for (int i = 0; i < frames / 4; i++) begin
      pace_radio();
      if (rng.below(3) == 0) send_radio(radio_for_stream(rng.below(4), rng.range(60, 1514), 20_000 + rng.below(150_000)));
      else send_radio(radio_best_effort(rng.below(7), traffic.random_len(60, 1514)));
      cycles(rng.range(200, 900));
    end

    // best effort waiting behind closed gates, and no arrival at a step
    wait_sources();
    repeat (8) send_radio(radio_best_effort(rng.below(7), rng.range(200, 1514)));
    wait_sources();
    cycles(200);

    // The step's committing write directly follows a change request whose base lies in the
    // past, so the remainder engine is busy with the switch instant
    size_ns = round % 2 ? -30_000 : 30_000;
    size = abt_ns(size_ns);
    writer.wait_free();
    env.apb.write(RegTbaseStepFrac, {16'h0, size[15:0]});
    env.apb.write(RegTbaseStepNsLo, size[47:16]);
    if (size_ns > 0) env.r2e.hold.announce_forward(size);
    env.tmon.expect_step = size;
    seen_before = writer.seen();
    if (round % 2) qbv_program('{8'h0F, 8'hF0, 8'h81}, '{32'd4_000, 32'd3_000, 32'd2_600}, 9_600, 64'd1_000);
    else qbv_program('{8'h81, 8'h06, 8'h78, 8'hFF}, '{32'd3_000, 32'd2_000, 32'd2_500, 32'd2_800}, 10_300, 0);
    request_cycle = ctl.cb.cycle;
    writer.commit_word(RegTbaseStepFrac, size[79:48], refused, 1);
    abt_log::check(!refused, $sformatf("round %0d step right after a change request", round), "accepted", "pslverr");
    writer.read_pending(pending);
    abt_log::check(pending, $sformatf("round %0d STATUS.STEP_PENDING while the switch instant is computed", round), "1",
                   "0");
    writer.written++;
    writer.wait_landed(seen_before);
    applied++;
    receiver_steps += size;
    abt_log::figure($sformatf("round_%0d_step_after_request_cycles", round),
                    $sformatf("%0d", writer.landed_cycle - request_cycle));
    abt_log::check(writer.landed_cycle >= request_cycle + 75,
                   $sformatf("round %0d step written while the switch instant is computed", round),
                   "shown 75 cycles after the request or later",
                   $sformatf("%0d cycles after it", writer.landed_cycle - request_cycle));
    wait_gate_switch();
    cycles(800);

    // Two -20 us steps 40 cycles apart. Without a change pending the first lands at once
    // and egate realigns, so the second waits. With a change just requested the first
    // still waits, and the second is refused.
    wait_sources();
    cycles(200);
    if (round >= 2) begin
      bit [63:0] at;
      at = now_local() >> 16;
      at += 60_000;
      qbv_program('{8'hF0, 8'h0F}, '{32'd6_000, 32'd6_000}, 12_000, at);
    end
    begin
      longint unsigned first_strobe;
      int pair_before;
      int shown;
      pair_before = writer.seen();
      size = abt_ns(-20_000);
      writer.step(-20_000, 0);
      first_strobe = writer.strobe_cycle;
      while (ctl.cb.cycle < first_strobe + 36) @(ctl.cb);
      writer.commit_word(RegTbaseStepFrac, size[79:48], refused);
      abt_log::check(writer.strobe_cycle == first_strobe + 40, $sformatf("round %0d committing writes of the pair", round),
                     "40 cycles apart", $sformatf("%0d cycles apart", writer.strobe_cycle - first_strobe));
      shown = refused ? 1 : 2;
      while (writer.seen() < pair_before + shown && ctl.cb.cycle < first_strobe + 4 * StepWaitMostCycles) @(ctl.cb);
      abt_log::check(writer.seen() == pair_before + shown, $sformatf("round %0d backward steps of the pair", round),
                     refused ? "1, the second refused" : "2", $sformatf("%0d", writer.seen() - pair_before));
      applied += shown;
      receiver_steps -= abt_ns(20_000) * shown;
      if (refused) refused_pairs++;
      else begin
        waited_pairs++;
        abt_log::figure($sformatf("round_%0d_second_step_shown_after_its_write", round),
                        $sformatf("%0d cycles", ctl.cb.cycle - writer.strobe_cycle));
        abt_log::check(ctl.cb.cycle >= writer.strobe_cycle + base_latency + 20,
                       $sformatf("round %0d second -20 us step", round), "waits for egate's realignment",
                       $sformatf("shown %0d cycles after its write", ctl.cb.cycle - writer.strobe_cycle));
      end
      abt_log::check(round < 2 || refused, $sformatf("round %0d second -20 us step with a change computing", round),
                     "refused", "accepted");
      writer.written += 2;
      cycles(400);
      writer.step(20_000 * shown);
      applied++;
      receiver_steps += abt_ns(20_000 * shown);
    end
    if (round >= 2) wait_gate_switch();
    cycles(800);
  end

  drain(600_000);
  abt_log::figure("second_steps_waited", $sformatf("%0d", waited_pairs));
  abt_log::figure("second_steps_refused", $sformatf("%0d", refused_pairs));
  writer.report();
  env.r2e.report_release(0);
  check_no_buffer(env, "after drain");
  final_checks();
  abt_log::check(env.gates.steps_seen == applied + 1, "steps seen by the gate model", $sformatf("the load and %0d", applied),
                 $sformatf("%0d", env.gates.steps_seen));
  require_cover(GateCoverClosed, name);
endtask

// The step sequence of the hold unit test hold_ahead_steps (0.95, 1.95, 0.95 and 0.95
// turns), each written as soon as STEP_PENDING clears, twice, then ten steps of a turn
task abt_tests::test_steps_hold_ahead();
  abt_block_env env;
  abt_held_sender sender;
  abt_step_writer writer;
  longint sizes[$];
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  writer = writer_of(env);

  sender = new(this, 20_000, 380_000, 150, 450);
  fork
    sender.run();
  join_none
  wait_ns(400_000);
  for (int round = 0; round < 3; round++) begin
    if (round < 2) sizes = '{TurnNs * 95 / 100, TurnNs * 195 / 100, TurnNs * 95 / 100, TurnNs * 95 / 100};
    else sizes = '{TurnNs, TurnNs, TurnNs, TurnNs, TurnNs, TurnNs, TurnNs, TurnNs, TurnNs, TurnNs};
    foreach (sizes[i]) env.r2e.hold.announce_forward(abt_ns(sizes[i]));
    cycles(400);
    foreach (sizes[i]) writer.step(sizes[i], 0, 0);
    writer.wait_free();
    steps_written += sizes.size();
    writer.wait_shown(steps_written);
    wait_ns(400_000);
  end
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  check_steps_seen(env);
  check_no_buffer(env, "after drain");
  env.r2e.report_release(0);
  final_checks();
endtask

// A +400 us step leaves the loader 1,563 slots behind. Frames that arrive during the walk
// with S 290 to 390 us ahead lie more than a turn ahead of the loader and must wait in
// admission, then leave at S.
task abt_tests::test_steps_ahead_of_loader();
  abt_block_env env;
  abt_held_sender sender;
  abt_step_writer writer;
  int ahead_frames;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  writer = writer_of(env);

  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(300_000);
  ahead_frames = 0;
  for (int round = 0; round < 3; round++) begin
    longint unsigned landed;
    longint unsigned burst_cycles;
    longint holds[$];
    int seen_before;
    env.r2e.hold.announce_forward(abt_ns(400_000));
    cycles(400);
    seen_before = writer.seen();
    writer.step(400_000, 0, 0);
    while (writer.seen() == seen_before && ctl.cb.cycle < writer.strobe_cycle + 4 * StepWaitMostCycles) @(ctl.cb);
    landed = ctl.cb.cycle;
    steps_written++;

    // 36 short frames back to back, most due 290 to 390 us ahead, some within 100 us
    holds = {};
    for (int i = 0; i < 36; i++) begin
      if (i % 4 == 3) holds.push_back(20_000 + 2_000 * i);
      else holds.push_back(290_000 + 2_700 * i + rng.below(2_000));
    end
    foreach (holds[i]) send_radio(radio_for_stream(i % 4, rng.range(60, 80), holds[i]));
    wait_sources();
    burst_cycles = ctl.cb.cycle - landed;
    writer.wait_landed(seen_before);

    // slots ahead of the loader on arrival, with the walk at its fastest, 3 cycles a slot
    foreach (holds[i])
      if (holds[i] / SlotNs + 400_000 / SlotNs - longint'(burst_cycles / 3) >= Slots) ahead_frames++;
    abt_log::figure($sformatf("round_%0d_burst_cycles_after_step", round), $sformatf("%0d", burst_cycles));
    wait_ns(450_000);
  end
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("frames_a_turn_ahead_of_the_loader", $sformatf("%0d", ahead_frames));
  abt_log::check(ahead_frames >= 60, "frames arriving a turn or more ahead of the loader", "at least 60",
                 $sformatf("%0d", ahead_frames));
  abt_log::figure("held_frames_offered", $sformatf("%0d", sender.sent));
  check_steps_seen(env);
  check_no_buffer(env, "after drain");
  env.r2e.report_release(0);
  final_checks();
endtask

// A load 2 ms ahead while 60-byte held frames arrive at line rate from 10 us before it to
// 30 us after it, five in six due 5 us after arrival and the rest 150 us after. A frame
// admitted during the sweep must not reach egate before it is due, where it would hold up
// due frames of its class. Line rate stops 30 us after the load because the radio's 60-byte
// frames come at 90% of what m_eth takes, and the backlog of frames due at the load must
// drain before the normal release bound applies again.
task abt_tests::test_steps_load_sweep();
  abt_block_env env;
  abt_held_sender sender;
  abt_step_writer writer;
  abt_release_watch watch;
  abt_line_sender line;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  env.r2e.step_checks = 1;
  writer = writer_of(env);
  watch = new(env);
  fork
    watch.run();
  join_none

  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(150_000);
  sender.running = 0;
  wait_sources();

  line = new(this, watch);
  fork
    line.run();
  join_none
  wait_ns(10_000);

  begin
    int seen_before;
    env.r2e.hold.announce_forward(abt_ns(2_000_000));
    seen_before = writer.seen();
    writer.load(env.tmon.now + abt_ns(2_000_000), 0, 0);
    steps_written++;
    while (writer.seen() == seen_before && ctl.cb.cycle < writer.strobe_cycle + 4 * StepWaitMostCycles) @(ctl.cb);
    if (env.tmon.jump_cycle.size() > 0) begin
      watch.step_cycle = env.tmon.jump_cycle[$];
      watch.step_to = env.tmon.jump_to[$];
      watch.step_known = 1;
    end
    writer.wait_landed(seen_before);
  end
  wait_ns(30_000);
  line.running = 0;
  wait_sources();

  sender = new(this, 20_000, 250_000, 300, 900);
  fork
    sender.run();
  join_none
  wait_ns(200_000);
  sender.running = 0;
  wait_sources();

  drain(600_000);
  abt_log::figure("line_rate_frames_offered", $sformatf("%0d", line.sent));
  abt_log::figure("frames_checked_after_the_load", $sformatf("%0d", watch.checked));
  abt_log::figure("most_cycles_late_after_the_load", $sformatf("%0d (limit %0d)", watch.late_most, watch.limit_cycles));
  abt_log::check(watch.checked > 300, "line-rate frames released after the load and checked", "over 300",
                 $sformatf("%0d", watch.checked));
  check_steps_seen(env);
  check_no_buffer(env, "after drain");
  env.r2e.report_release(0);
  final_checks();
endtask
