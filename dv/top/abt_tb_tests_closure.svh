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

// Largest cell count of one class in a scoreboard's quota model
class abt_class_peak;
  abt_quota_model quota;
  int tclass;
  virtual abt_ctl_if ctl;
  int most;
  bit running;
  longint unsigned origin_ps;
  longint unsigned window_ps;
  int window_most[$];

  function new(abt_quota_model quota, int tclass, virtual abt_ctl_if ctl);
    this.quota = quota;
    this.tclass = tclass;
    this.ctl = ctl;
  endfunction

  task run();
    running = 1;
    while (running) begin
      if (quota.used[tclass] > most) most = quota.used[tclass];
      if (window_ps != 0 && $time >= origin_ps) begin
        int index;
        index = int'(($time - origin_ps) / window_ps);
        while (window_most.size() <= index) window_most.push_back(0);
        if (quota.used[tclass] > window_most[index]) window_most[index] = quota.used[tclass];
      end
      @(ctl.cb);
    end
  endtask
endclass

// Jumbo frames on an m_eth port and the 65-byte frames sent back to back behind them
class abt_jumbo_watch;
  mailbox #(abt_frame) frames;
  int unsigned jumbos;
  int unsigned queued_behind;
  int unsigned behind_jumbo[int unsigned];

  function new(abt_stream_monitor monitor);
    frames = monitor.subscribe();
  endfunction

  task run();
    abt_frame f;
    longint unsigned jumbo_end_ps;
    longint unsigned previous_end_ps;
    bit in_backlog;
    int unsigned jumbo_uid;
    forever begin
      frames.get(f);
      if (f.len() >= 9212) begin
        jumbos++;
        in_backlog = 1;
        if (!abt_get_tag(f.data, f.len(), jumbo_uid)) jumbo_uid = 0;
        behind_jumbo[jumbo_uid] = 0;
      end else if (f.len() == 65 && in_backlog && f.first_ps < previous_end_ps + 100_000) begin
        queued_behind++;
        behind_jumbo[jumbo_uid]++;
      end else begin
        in_backlog = 0;
      end
      previous_end_ps = f.last_ps;
    end
  endtask
endclass

// Use case 3 at the corner of the class-7 budget. Every frame crosses the radio at its
// minimum delay, so each one is held for the whole 272 us hold range, and held best effort
// of class 0 keeps B's shared pool full: every period a held jumbo, and from the second
// period on many 60-byte fillers from A. The jumbo leaves B at its S and blocks the
// scheduled frames due behind it.
//
// We put the jumbo straight onto B's radio input, stamped as if it had come from A with the
// minimum transit. Sent through A, it would also hold back A's scheduled frames for 7.4 us,
// which then reach B in a burst and shift B's load away from the block.
//
// With a 140 us period, jumbo k arrives at the start of period k and leaves B from 132 to
// 139.4 us into period k + 1. Its cells come back just before jumbo k + 2 commits at 7.4 us.
// Fillers leave A from 10 to 110 us into each period and reach B 20 us later, so none of
// them takes those cells, and every filler cell freed before the block is taken again
// before it. During each block the pool holds two jumbos and 43 cells of fillers.
task abt_tests::test_hop_sched_reserve();
  abt_block_env receiver;
  int scheduled_mbps;
  int filler_mbps;
  longint unsigned period_ps;
  longint transit_ns;
  int bridge_delay;
  int scheduled_sent;
  int jumbo_sent;
  int filler_sent;
  bit [15:0] jumbo_seq;
  longint unsigned scheduled_bytes;
  longint unsigned filler_bytes;
  longint unsigned start_ps;
  longint unsigned next_jumbo_ps;
  abt_free_sampler sampler;
  abt_class_peak peak;
  abt_jumbo_watch watch;

  receiver = envs[1];
  scheduled_mbps = 2_000;
  filler_mbps = 1_000;
  period_ps = 140_000_000;
  void'($value$plusargs("filler_mbps=%d", filler_mbps));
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
  receiver.r2e.protect_class = 7;

  // A lone scheduled frame gives the minimum transit from A's ingress stamp to B's commit
  envs[0].eth_source.queue.put(traffic.make(traffic.stream_spec(0, 65)));
  while (receiver.r2e.held.size() == 0) cycles(16);
  transit_ns = abt_time_diff_ns(receiver.r2e.held[0].arrival_sched, receiver.r2e.held[0].ingress);
  drain(400_000);
  bridge_delay = 272_000 + int'(transit_ns);
  void'($value$plusargs("bridge_delay=%d", bridge_delay));
  foreach (envs[e]) envs[e].write(RegBridgeDelay, bridge_delay);
  abt_log::figure("transit_ns", $sformatf("%0d", transit_ns));
  abt_log::figure("BRIDGE_DELAY", $sformatf("%0d ns, a hold range of %0d ns", bridge_delay,
                                              bridge_delay - int'(transit_ns)));

  sampler = new(receiver, RegR2eFreeCells);
  peak = new(receiver.r2e.quota, 7, receiver.ctl);
  watch = new(receiver.eth_out_monitor);
  fork
    sampler.run();
    peak.run();
    watch.run();
  join_none

  scheduled_sent = 0;
  jumbo_sent = 0;
  filler_sent = 0;
  scheduled_bytes = 0;
  filler_bytes = 0;
  jumbo_seq = 16'(rng.below(65536));
  start_ps = $time;
  next_jumbo_ps = start_ps;
  while (scheduled_sent < frames) begin
    longint unsigned into_period_ps;
    abt_frame f;
    into_period_ps = ($time - start_ps) % period_ps;
    f = null;
    if ($time >= next_jumbo_ps) begin
      jumbo_seq++;
      receiver.radio_source.queue.put(traffic.radio_frame(traffic.make(traffic.stream_spec(16, 9212)),
                                                          now_local(1) - abt_ns(transit_ns), jumbo_seq, 16));
      next_jumbo_ps += period_ps;
      jumbo_sent++;
    end else if (scheduled_bytes * 8000 <= longint'(scheduled_mbps) * longint'(($time - start_ps) / 1000 + 1)) begin
      f = traffic.make(traffic.stream_spec(rng.below(16), 65));
      scheduled_bytes += 65 + 24;
      scheduled_sent++;
    end else if ($time - start_ps >= period_ps && into_period_ps >= 10_000_000 && into_period_ps < 110_000_000 &&
                 filler_bytes * 8000 <= longint'(filler_mbps) * longint'(($time - start_ps) / 1000 + 1)) begin
      f = traffic.make(traffic.stream_spec(17 + rng.below(3), 60));
      filler_bytes += 60 + 24;
      filler_sent++;
    end
    if (f != null) envs[0].eth_source.queue.put(f);
    else cycles(4);
    while (envs[0].eth_source.queue.num() > 2) cycles(4);
  end
  drain(700_000);
  sampler.running = 0;
  peak.running = 0;
  cycles(400);

  report_hop();
  receiver.r2e.report_release(0);
  final_checks();
  abt_log::figure("scheduled_frames", $sformatf("%0d offered, %0d released at B", scheduled_sent + 1,
                                                 receiver.r2e.protect_sent));
  abt_log::figure("held_best_effort", $sformatf("%0d jumbo and %0d filler frames offered", jumbo_sent, filler_sent));
  abt_log::figure("B.r2e_class_7_cells_peak", $sformatf("%0d (model, reservation 1570)", peak.most));
  abt_log::figure("B.r2e_free_cells_min", $sformatf("%0d", sampler.least));
  abt_log::figure("B.r2e_no_buffer_drops", $sformatf("%0d", receiver.r2e.counts.maybe[DropNoBuffer]));
  abt_log::figure("B.jumbo_blocks", $sformatf("%0d jumbo frames, %0d scheduled frames sent back to back behind them",
                                               watch.jumbos, watch.queued_behind));
  abt_log::check(receiver.r2e.protect_sent == scheduled_sent + 1, "scheduled frames released at B",
                 $sformatf("%0d", scheduled_sent + 1), $sformatf("%0d", receiver.r2e.protect_sent));
  abt_log::check(watch.jumbos >= 2 && watch.queued_behind > 0, "held jumbo frames blocking B's m_eth",
                 "at least two, with scheduled frames queued behind",
                 $sformatf("%0d, %0d frames queued behind", watch.jumbos, watch.queued_behind));
  abt_log::check(receiver.r2e.counts.maybe[DropNoBuffer] > 0, "held best effort refused at B for want of buffer",
                 "at least one, so the shared pool was full", "none");
endtask

// hop_sched_reserve with scheduled frames bunched at the sending end. In every third period
// a best-effort jumbo enters A's s_eth at 112 us, and the scheduled frames due while it is on
// the wire follow it back to back. With those due while the bunch itself goes out, about 26
// frames carry stamps within 1.9 us. B's jumbo
// of the next period is stamped to be due just before the first of them. It blocks B's m_eth
// while the bunch and the frames due after it fall due, so class 7 at B must hold a window of
// 272 us plus one jumbo of stamps with the bunch inside it.
//
// The sender's jumbo is of class 1, and B gives class 1 a shared limit below one jumbo, so B
// refuses it every time and B's pool keeps the pattern of hop_sched_reserve.
task abt_tests::test_hop_sched_bunch();
  abt_block_env sender;
  abt_block_env receiver;
  longint unsigned period_ps;
  longint unsigned jumbo_wire_ps;
  longint unsigned lead_ps;
  longint unsigned sender_jumbo_ps;
  longint transit_ns;
  int bridge_delay;
  int period;
  int scheduled_sent;
  int jumbo_sent;
  int filler_sent;
  int aligned;
  int class7_reserve;
  bit [15:0] jumbo_seq;
  longint unsigned scheduled_bytes;
  longint unsigned filler_bytes;
  longint unsigned start_ps;
  longint unsigned next_jumbo_ps;
  abt_frame bunch_head;
  bit want_head;
  abt_frame sender_jumbos[$];
  abt_frame scheduled[$];
  int unsigned aligned_uids[$];
  abt_free_sampler sampler;
  abt_class_peak peak;
  abt_jumbo_watch watch;

  sender = envs[0];
  receiver = envs[1];
  period_ps = 140_000_000;
  jumbo_wire_ps = longint'(9212 + 24) * 800;
  lead_ps = 300_000;
  foreach (modems[i]) begin
    modems[i].delay_min_ns = 20_000;
    modems[i].delay_max_ns = 20_000;
    modems[i].rate_change_period_ns = 0;
  end

  // streams 0 to 15 scheduled, 16 to 19 held best effort, class 1 refused at B
  hop_setup(16);
  for (int i = 16; i < 20; i++) begin
    abt_frame_spec spec;
    spec = traffic.stream_spec(i, 60);
    foreach (envs[e]) envs[e].add_stream(i, spec.da, spec.vlan, spec.vid, 0, 1);
  end
  receiver.write(RegR2eQuota + 4, {4'h0, 12'd100, 4'h0, 12'd0});
  if ($value$plusargs("class7_reserve=%d", class7_reserve))
    receiver.write(RegR2eQuota + 4 * 7, {4'h0, 12'd2047, 4'h0, 12'(class7_reserve)});
  receiver.r2e.protect_class = 7;

  sender.eth_source.queue.put(traffic.make(traffic.stream_spec(0, 65)));
  while (receiver.r2e.held.size() == 0) cycles(16);
  transit_ns = abt_time_diff_ns(receiver.r2e.held[0].arrival_sched, receiver.r2e.held[0].ingress);
  drain(400_000);
  bridge_delay = 272_000 + int'(transit_ns);
  foreach (envs[e]) envs[e].write(RegBridgeDelay, bridge_delay);
  abt_log::figure("transit_ns", $sformatf("%0d", transit_ns));
  abt_log::figure("BRIDGE_DELAY", $sformatf("%0d ns, a hold range of %0d ns", bridge_delay,
                                              bridge_delay - int'(transit_ns)));

  // B's next jumbo, stamped just ahead of the bunch, then arrives with the transit of a lone frame
  sender_jumbo_ps = period_ps - jumbo_wire_ps - longint'(transit_ns) * 1000 + lead_ps;

  sampler = new(receiver, RegR2eFreeCells);
  peak = new(receiver.r2e.quota, 7, receiver.ctl);
  peak.origin_ps = $time;
  peak.window_ps = period_ps;
  watch = new(receiver.eth_out_monitor);
  fork
    sampler.run();
    peak.run();
    watch.run();
  join_none

  scheduled_sent = 0;
  jumbo_sent = 0;
  filler_sent = 0;
  aligned = 0;
  scheduled_bytes = 0;
  filler_bytes = 0;
  jumbo_seq = 16'(rng.below(65536));
  start_ps = $time;
  next_jumbo_ps = start_ps;
  period = -1;
  want_head = 0;
  bunch_head = null;
  while (scheduled_sent < frames) begin
    longint unsigned into_period_ps;
    abt_frame f;
    into_period_ps = ($time - start_ps) % period_ps;
    f = null;
    if ($time >= next_jumbo_ps) begin
      abt_frame jumbo;
      abt_tb_time_t stamp;
      stamp = now_local(1) - abt_ns(transit_ns);
      jumbo = traffic.make(traffic.stream_spec(16, 9212));
      if (bunch_head != null) begin
        abt_log::check(bunch_head.first_cycle != 0, "first bunched frame at A's s_eth", "sent", "still queued");
        stamp = bunch_head.stamp - abt_ns(lead_ps / 1000);
        aligned_uids.push_back(jumbo.uid);
        bunch_head = null;
      end
      jumbo_seq++;
      receiver.radio_source.queue.put(traffic.radio_frame(jumbo, stamp, jumbo_seq, 16));
      next_jumbo_ps += period_ps;
      period++;
      jumbo_sent++;
    end else if (period % 3 == 0 && into_period_ps >= sender_jumbo_ps && sender_jumbos.size() < period / 3 + 1) begin
      abt_frame_spec spec;
      spec = traffic.best_effort_spec(9212);
      spec.vlan = 1;
      spec.pcp = 1;
      f = traffic.make(spec);
      sender_jumbos.push_back(f);
      want_head = 1;
    end else if (scheduled_bytes * 8000 <= 64'd2_000 * longint'(($time - start_ps) / 1000 + 1)) begin
      f = traffic.make(traffic.stream_spec(rng.below(16), 65));
      scheduled.push_back(f);
      if (want_head) bunch_head = f;
      want_head = 0;
      scheduled_bytes += 65 + 24;
      scheduled_sent++;
    end else if ($time - start_ps >= period_ps && into_period_ps >= 10_000_000 && into_period_ps < 110_000_000 &&
                 filler_bytes * 8000 <= 64'd1_000 * longint'(($time - start_ps) / 1000 + 1)) begin
      f = traffic.make(traffic.stream_spec(17 + rng.below(3), 60));
      filler_bytes += 60 + 24;
      filler_sent++;
    end
    if (f != null) sender.eth_source.queue.put(f);
    else cycles(4);
    while (sender.eth_source.queue.num() > 2) cycles(4);
  end
  drain(700_000);
  sampler.running = 0;
  peak.running = 0;
  cycles(400);

  report_hop();
  receiver.r2e.report_release(0);
  final_checks();

  // bunches at A: scheduled frames stamped back to back after each sender jumbo
  for (int j = 0; j < sender_jumbos.size(); j++) begin
    int bunched;
    abt_tb_time_t follows;
    bunched = 0;
    follows = sender_jumbos[j].stamp + abt_ns(jumbo_wire_ps / 1000);
    for (int i = 0; i < scheduled.size(); i++) begin
      if (abt_time_diff(scheduled[i].stamp, follows) < 0) continue;
      if (abt_time_diff_ns(scheduled[i].stamp, follows) > 100) break;
      bunched++;
      follows = scheduled[i].stamp + abt_ns(89 * 8 / 10);
    end
    abt_log::figure($sformatf("A.bunch_%0d", j), $sformatf("%0d scheduled frames back to back behind the jumbo", bunched));
    abt_log::check(bunched >= 15, $sformatf("bunch %0d at A's s_eth", j), "at least 15 frames", $sformatf("%0d", bunched));
  end
  for (int j = 0; j < aligned_uids.size(); j++) begin
    int unsigned behind;
    behind = watch.behind_jumbo.exists(aligned_uids[j]) ? watch.behind_jumbo[aligned_uids[j]] : 0;
    abt_log::figure($sformatf("B.behind_aligned_jumbo_%0d", j), $sformatf("%0d scheduled frames", behind));
    if (behind >= 30) aligned++;
  end
  abt_log::check(aligned > 0, "B's jumbo blocking a bunch", "at least one with 30 scheduled frames queued behind",
                 $sformatf("%0d of %0d", aligned, aligned_uids.size()));

  abt_log::figure("scheduled_frames", $sformatf("%0d offered, %0d released at B", scheduled_sent + 1,
                                                 receiver.r2e.protect_sent));
  abt_log::figure("held_best_effort", $sformatf("%0d jumbo and %0d filler frames offered", jumbo_sent, filler_sent));
  abt_log::figure("B.r2e_class_7_cells_peak", $sformatf("%0d (model, reservation %0d)", peak.most,
                                                         receiver.cfg.r2e_reserve[7]));
  // The model keeps a refused held frame in its count until the end of the run, so only the
  // peaks up to the first aligned block are exact
  for (int i = 0; i < peak.window_most.size(); i++)
    abt_log::figure($sformatf("B.r2e_class_7_cells_peak_period_%0d", i), $sformatf("%0d", peak.window_most[i]));
  abt_log::figure("B.r2e_free_cells_min", $sformatf("%0d", sampler.least));
  abt_log::figure("B.r2e_no_buffer_drops", $sformatf("%0d", receiver.r2e.counts.maybe[DropNoBuffer]));
  abt_log::figure("B.jumbo_blocks", $sformatf("%0d jumbo frames, %0d scheduled frames sent back to back behind them",
                                               watch.jumbos, watch.queued_behind));
  abt_log::check(receiver.r2e.protect_sent == scheduled_sent + 1, "scheduled frames released at B",
                 $sformatf("%0d", scheduled_sent + 1), $sformatf("%0d", receiver.r2e.protect_sent));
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

  // the same spread once the floor has retired
  if (hold.floor != null) begin
    floor_end = hold.floor.boundary + hold.floor.retire_offset + abt_ns(longint'(env.cfg.late_tolerance) + 2_000);
    while (abt_time_diff(env.tmon.sched(now_local()), floor_end) < 0) cycles(256);
  end
  send_held(per_phase, -5_000, 100_000);
  abt_log::check(hold.floor == null, "model floor after its retire time", "retired", "still set");

  // The oldest record retires at its boundary plus the next newer offset plus the tolerance.
  // Between that and its boundary plus its own offset plus the tolerance, R at or below the
  // boundary is still late, and a record retired by its own offset would release it.
  if (hold.records.size() == 2) begin
    abt_offset_record oldest;
    abt_tb_time_t probe_from;
    longint unsigned late_before;
    oldest = hold.records[0];
    probe_from = oldest.boundary + oldest.offset + abt_ns(longint'(env.cfg.late_tolerance) + 40_000);
    while (abt_time_diff(env.tmon.sched(now_local()), probe_from) < 0) cycles(256);
    late_before = env.r2e.counts.exact[DropLate];
    send_held(per_phase, abt_time_diff_ns(oldest.boundary, sender_time()) - 20_000,
              abt_time_diff_ns(hold.records[1].boundary, sender_time()));
    abt_log::check(abt_time_diff(env.tmon.sched(now_local()), oldest.boundary + oldest.retire_offset +
                                 abt_ns(longint'(env.cfg.late_tolerance))) < 0,
                   "probe of the oldest record", "done before it retires", "too late");
    abt_log::figure("late_under_oldest_record", $sformatf("%0d", env.r2e.counts.exact[DropLate] - late_before));
    abt_log::check(env.r2e.counts.exact[DropLate] > late_before, "frames late under the oldest live record",
                   "at least one", "none");
  end else abt_log::error("model records after the floor retired", "2", $sformatf("%0d", hold.records.size()));

  // and once every record has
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
