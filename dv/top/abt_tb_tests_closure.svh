// Reservation and offset-record tests at the top level

// Smallest free-cell count of one direction, read through APB while traffic runs
class abt_free_sampler;
  abt_block_env env;
  bit [11:0] addr;
  int unsigned least;
  bit running;

  function new(abt_block_env env, bit [11:0] addr);
    this.env = env;
    this.addr = addr;
    least = Cells;
  endfunction

  task run();
    running = 1;
    while (running) begin
      bit [31:0] value;
      env.apb.read(addr, value);
      if (value < least) least = value;
      repeat (200) @(env.ctl.cb);
    end
  endtask
endclass

// Use case 3 at the budget's corner. Every frame crosses the radio at its minimum delay, so
// each one is held for the whole hold range, while held best effort of class 0 keeps the
// shared pool of B's radio-to-Ethernet buffer full and its jumbo frames block the port.
task abt_tests::test_hop_sched_reserve();
  abt_block_env receiver;
  int bridge_delay;
  int scheduled_mbps;
  int best_effort_mbps;
  int scheduled_sent;
  int best_effort_sent;
  longint unsigned scheduled_bytes;
  longint unsigned best_effort_bytes;
  longint unsigned start_ps;
  abt_free_sampler sampler;

  receiver = envs[1];
  bridge_delay = 292_300;
  scheduled_mbps = 2_000;
  best_effort_mbps = 3_000;
  void'($value$plusargs("bridge_delay=%d", bridge_delay));
  void'($value$plusargs("sched_mbps=%d", scheduled_mbps));
  void'($value$plusargs("best_effort_mbps=%d", best_effort_mbps));
  foreach (modems[i]) begin
    modems[i].delay_min_ns = 20_000;
    modems[i].delay_max_ns = 20_000;
    modems[i].rate_change_period_ns = 0;
  end

  // streams 0 to 15 scheduled, 16 to 19 held best effort
  hop_setup(16);
  for (int i = 16; i < 20; i++) begin
    abt_frame_spec spec;
    spec = traffic.stream_spec(i, 60);
    foreach (envs[e]) envs[e].add_stream(i, spec.da, spec.vlan, spec.vid, 0, 1);
  end
  foreach (envs[e]) envs[e].write(RegBridgeDelay, bridge_delay);
  receiver.r2e.protect_class = 7;

  // free cells at B, sampled through APB while traffic runs
  sampler = new(receiver, RegR2eFreeCells);
  fork
    sampler.run();
  join_none

  scheduled_sent = 0;
  best_effort_sent = 0;
  scheduled_bytes = 0;
  best_effort_bytes = 0;
  start_ps = $time;
  while (scheduled_sent < frames) begin
    abt_frame f;
    if (scheduled_bytes * longint'(best_effort_mbps) <= best_effort_bytes * longint'(scheduled_mbps)) begin
      f = traffic.make(traffic.stream_spec(rng.below(16), 65));
      scheduled_bytes += 65 + 24;
      scheduled_sent++;
    end else begin
      int len;
      len = traffic.random_len(60, 9212);
      f = traffic.make(traffic.stream_spec(16 + rng.below(4), len));
      best_effort_bytes += len + 24;
      best_effort_sent++;
    end
    envs[0].eth_source.queue.put(f);
    while ((scheduled_bytes + best_effort_bytes) * 8000 >
           longint'(scheduled_mbps + best_effort_mbps) * longint'(($time - start_ps) / 1000 + 1) ||
           envs[0].eth_source.queue.num() > 4)
      cycles(8);
  end
  abt_log::figure("A.offered_mbps", $sformatf("%0d scheduled, %0d held best effort (with preamble and gap)",
                                               scheduled_bytes * 8000 / (($time - start_ps) / 1000 + 1),
                                               best_effort_bytes * 8000 / (($time - start_ps) / 1000 + 1)));
  drain(700_000);
  sampler.running = 0;
  cycles(400);

  report_hop();
  receiver.r2e.report_release(0);
  final_checks();
  abt_log::figure("scheduled_frames", $sformatf("%0d offered, %0d released at B", scheduled_sent,
                                                 receiver.r2e.protect_sent));
  abt_log::figure("held_best_effort_frames", $sformatf("%0d offered", best_effort_sent));
  abt_log::figure("B.r2e_free_cells_min", $sformatf("%0d", sampler.least));
  abt_log::figure("B.r2e_no_buffer_drops", $sformatf("%0d", receiver.r2e.counts.maybe[DropNoBuffer]));
  abt_log::check(receiver.r2e.protect_sent == scheduled_sent, "scheduled frames released at B",
                 $sformatf("%0d", scheduled_sent), $sformatf("%0d", receiver.r2e.protect_sent));
  abt_log::check(receiver.r2e.counts.maybe[DropNoBuffer] > 0, "best effort refused at B for want of buffer",
                 "at least one, so the shared pool was full", "none");
  // hold from commit to first beat, one slot short of the range at most
  abt_log::check(receiver.r2e.max_held_ns >= 272_000 - longint'(SlotNs), "longest hold at B",
                 $sformatf("at least %0d ns", 272_000 - SlotNs), $sformatf("%0d ns", receiver.r2e.max_held_ns));
endtask

// Three backward steps of 100 us at the receiving block while held frames of four streams
// keep raising the largest R, so that the third step finds both records live and makes the
// oldest one the floor. Frames follow at R below, between and above the boundaries.
task abt_tests::test_hold_floor_record();
  abt_block_env env;
  abt_hold_model hold;
  int per_phase;
  longint unsigned floor_hits;
  abt_tb_time_t floor_end;

  env = envs[0];
  hold = env.r2e.hold;
  bring_up();
  add_streams(4, 0, 1, 7);
  prime_ports();
  per_phase = frames / 6 + 1;

  // The too-early limit on R falls by 100 us with each step, so the spans of hold start
  // low and grow by 30 us a phase, enough for every phase to pass the last boundary.
  for (int phase = 0; phase < 3; phase++) begin
    send_held(per_phase, 20_000, 100_000 + 30_000 * phase);
    backward_step(env);
  end

  // R below the floor, under the two records, and at the new offset
  send_held(per_phase, -5_000, 100_000);
  abt_log::check(hold.floor != null && hold.records.size() == 2, "model records after the third step",
                 "a floor and two records", $sformatf("floor %0s, %0d records", hold.floor == null ? "none" : "set",
                                                      hold.records.size()));
  floor_hits = abt_cover::hits.exists("hold_floor_drop") ? abt_cover::hits["hold_floor_drop"] : 0;
  abt_log::figure("floor_drops", $sformatf("%0d", floor_hits));
  abt_log::check(floor_hits > 0, "frames dropped at or below the floor", "at least one", "none");

  // the same spread once the floor has retired, then once every record has
  if (hold.floor != null) begin
    floor_end = hold.floor.boundary + hold.floor.retire_offset + abt_ns(longint'(env.cfg.late_tolerance) + 2_000);
    while (abt_time_diff(env.tmon.sched(now_local()), floor_end) < 0) cycles(256);
  end
  send_held(per_phase, -5_000, 100_000);
  abt_log::check(hold.floor == null, "model floor after its retire time", "retired", "still set");
  if (hold.records.size() > 0) begin
    floor_end = hold.records[$].boundary + hold.records[$].retire_offset +
                abt_ns(longint'(env.cfg.late_tolerance) + 2_000);
    while (abt_time_diff(env.tmon.sched(now_local()), floor_end) < 0) cycles(256);
  end
  send_held(per_phase, 5_000, 100_000);
  abt_log::check(hold.records.size() == 0, "model records after the last retire time", "none",
                 $sformatf("%0d", hold.records.size()));

  drain(600_000);
  env.r2e.report_release(1);
  abt_log::figure("backward_steps_seen", $sformatf("%0d", env.tmon.backward_steps));
  abt_log::check(env.tmon.backward_steps == 3, "backward steps seen at time_o", "3",
                 $sformatf("%0d", env.tmon.backward_steps));
  final_checks();
endtask

// Held frames of streams 0 to 3 with R from sender time plus low_ns to plus high_ns
task abt_tests::send_held(int count, longint low_ns, longint high_ns);
  for (int i = 0; i < count; i++) begin
    pace_radio();
    send_radio(radio_for_stream(rng.below(4), rng.range(60, 300), low_ns + longint'(rng.below(int'(high_ns - low_ns)))));
    cycles(20 + rng.below(60));
  end
  wait_sources();
endtask

// Arrivals pause around the step, because a frame in admission at the step may fall on
// either side of the new record
task abt_tests::backward_step(abt_block_env env);
  cycles(800);
  env.step_time(-abt_ns(100_000));
  receiver_steps -= abt_ns(100_000);
  cycles(800);
endtask
