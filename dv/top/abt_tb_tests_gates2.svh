// Gate list switches around a frame request, guard band edges and Sync through gates

  abt_tb_time_t write_lag;
  mailbox #(abt_frame) gate_frames;
  int unsigned sweep_waited;
  int unsigned sweep_chosen_before;
  int unsigned sweep_held_past_switch;
  abt_tb_time_t beats_left_at;
  bit beats_left_seen;

  // A held frame of a stream whose S falls at local time s_local
  function abt_frame held_frame_at(int index, int len, abt_tb_time_t s_local);
    abt_frame_spec spec;
    abt_frame inner;
    abt_tb_time_t ingress;
    spec = traffic.stream_spec(index, len);
    inner = traffic.make(spec);
    ingress = s_local + envs[0].tmon.sched_offset - (abt_tb_time_t'(envs[0].cfg.bridge_delay) << 16);
    if (!radio_seq.exists(index)) radio_seq[index] = 16'(traffic.rng.below(65536));
    radio_seq[index]++;
    return traffic.radio_frame(inner, ingress, radio_seq[index], 12'(index));
  endfunction

  function bit [63:0] local_ns();
    return 64'(now_local() >> 16);
  endfunction

  function abt_tb_time_t at_ns(bit [63:0] ns);
    return abt_tb_time_t'(ns) << 16;
  endfunction

  // Everything of a change request but the CHANGE write
  task qbv_stage(bit [7:0] gates[$], bit [31:0] intervals[$], bit [31:0] cycle_time, bit [63:0] base);
    abt_block_env env;
    env = envs[0];
    foreach (gates[i]) begin
      env.apb.write(RegQbvEntryGates, gates[i]);
      env.apb.write(RegQbvEntryInterval, intervals[i]);
      env.apb.write(RegQbvEntryCtrl, 32'h8000_0000 | i);
    end
    env.apb.write(RegQbvListLength, gates.size());
    env.apb.write(RegQbvCycleTime, cycle_time);
    env.apb.write(RegQbvBaseLo, base[31:0]);
    env.apb.write(RegQbvBaseHi, base[63:32]);
  endtask

  // CHANGE now; also measures how far the strobe lies behind the call
  task qbv_change();
    abt_tb_time_t called;
    called = now_local();
    envs[0].apb.write(RegQbvCtrl, 32'h3);
    write_lag = envs[0].gates.switch_planned_at - called;
  endtask

  // An APB write whose strobe lands in the first clock at or after local time at
  task timed_write(bit [11:0] addr, bit [31:0] data, abt_tb_time_t at, output abt_tb_time_t strobe);
    while (abt_time_diff(now_local() + write_lag, at) < 0) cycles(1);
    envs[0].apb.write(addr, data);
    strobe = envs[0].gates.switch_planned_at;
  endtask

  // The next m_eth frame with this uid, with every other frame skipped
  task wait_gate_frame(int unsigned uid, int unsigned limit_ns, output abt_frame found);
    abt_frame f;
    longint unsigned begin_ps;
    int unsigned seen;
    found = null;
    begin_ps = $time;
    while (found == null && ($time - begin_ps) / 1000 < limit_ns) begin
      if (gate_frames.try_get(f)) begin
        if (!f.abort && abt_get_tag(f.data, f.len(), seen) && seen == uid) found = f;
      end else cycles(16);
    end
    if (found == null)
      abt_log::error($sformatf("uid %0d on m_eth", uid), $sformatf("within %0d ns", limit_ns), "not seen");
  endtask

  task gate_setup(int streams, bit [2:0] tclass);
    envs[0].gates.judge_from_request = 1;
    gate_frames = envs[0].eth_out_monitor.subscribe();
    bring_up();
    if (streams > 0) add_streams(streams, 0, 1, tclass);
    prime_ports();
  endtask

  // Local time of the m_eth handshake after which a frame of the given beats has left beats
  // left. Selection may request the next frame from then on, never before.
  task watch_beats_left(int beats, int left);
    virtual abt_stream_if vif;
    int taken;
    vif = envs[0].eth_out_monitor.vif;
    taken = 0;
    while (taken < beats - left) begin
      @(vif.monitor_cb);
      if (vif.monitor_cb.tvalid === 1'b1 && vif.monitor_cb.tready === 1'b1) taken++;
    end
    beats_left_at = envs[0].ctl.cb.time_o;
    beats_left_seen = 1;
  endtask

  // One point of the sweep. A held 1,500-byte class-7 frame A is due at S under a home list
  // that keeps classes 3 and 7 open for 38 us from 12 us before S. A held class-3 frame B,
  // due 500 ns later, waits behind it and can be requested only once A has 12 beats left,
  // at X. A change request (kind 0) or an entry write to a pending list (kind 1) lands offset
  // clocks from the expected X, less lead_ns. The new list starts at W, the earliest instant
  // the request allows, and either closes class 3 there or keeps it open. With a lead of a
  // few microseconds W falls inside B's wire time, so B is judged against both lists.
  task sweep_point(int kind, bit closing, int offset, int len, int lead_ns = 0);
    abt_block_env env;
    abt_frame first;
    abt_frame sent;
    abt_frame f;
    abt_tb_time_t s_local;
    abt_tb_time_t expected_x;
    abt_tb_time_t target;
    abt_tb_time_t strobe;
    bit [63:0] s_ns;
    bit [63:0] w_ns;
    int unsigned uid;
    int beats;
    bit chosen_before;
    longint start_after_x;
    longint start_after_w;
    env = envs[0];

    s_ns = local_ns() + 24_000;
    s_local = at_ns(s_ns);
    first = held_frame_at(1, 1_500, s_local);
    send_radio(first);
    sent = held_frame_at(0, len, s_local + abt_ns(500));
    uid = sent.uid;
    send_radio(sent);
    qbv_stage('{8'hFF, 8'hF7}, '{32'd38_000, 32'd2_000}, 40_000, s_ns - 12_000);
    qbv_change();
    wait_gate_switch();

    // A starts a clock after S and the MAC model takes a beat every 6.4 ns. The handshake is
    // seen two clocks later than this sum.
    beats = (1_500 + 7) / 8;
    expected_x = s_local + 3 * env.gates.increment + abt_tb_time_t'(beats - 13) * abt_tb_time_t'(64'd6_400 * 65_536 / 1_000);
    if (offset >= 0) target = expected_x + abt_tb_time_t'(offset) * env.gates.increment;
    else target = expected_x - abt_tb_time_t'(-offset) * env.gates.increment;
    target -= abt_ns(lead_ns);
    // the strobe lands up to a clock after target, and egate takes T a clock after the strobe
    w_ns = 64'(target >> 16) + SwitchMarginNs + 8;
    beats_left_seen = 0;
    fork
      watch_beats_left(beats, 12);
    join_none

    if (kind == 0) begin
      if (closing) qbv_stage('{8'hF7, 8'hFF, 8'hF7}, '{32'd2_000, 32'd36_000, 32'd2_000}, 40_000, w_ns);
      else qbv_stage('{8'hFF, 8'hF7, 8'hFF}, '{32'd30_000, 32'd2_000, 32'd8_000}, 40_000, w_ns);
      timed_write(RegQbvCtrl, 32'h3, target, strobe);
    end else begin
      qbv_stage('{8'hFF, 8'hF7, 8'hFF}, '{32'd30_000, 32'd2_000, 32'd8_000}, 40_000, w_ns);
      qbv_change();
      // entry 0 then closes class 3 for the first 4 us of the cycle, or closes class 2 instead
      env.apb.write(RegQbvEntryGates, closing ? 32'hF7 : 32'hFB);
      env.apb.write(RegQbvEntryInterval, closing ? 32'd2_000 : 32'd30_000);
      timed_write(RegQbvEntryCtrl, 32'h8000_0000, target, strobe);
    end
    abt_log::check(abt_time_diff(strobe, target) >= 0 && abt_time_diff(strobe, target) < longint'(env.gates.increment),
                   $sformatf("sweep kind %0d offset %0d strobe", kind, offset),
                   $sformatf("within a clock of %s", abt_time_str(target)), abt_time_str(strobe));
    abt_log::check(env.gates.switch_lo == at_ns(w_ns) && env.gates.switch_hi == at_ns(w_ns),
                   $sformatf("sweep kind %0d offset %0d switch instant", kind, offset), abt_time_str(at_ns(w_ns)),
                   abt_time_str(env.gates.switch_lo));

    while (!beats_left_seen && abt_time_diff(now_local(), expected_x + abt_ns(2_000)) < 0) cycles(1);
    if (!beats_left_seen) begin
      abt_log::error($sformatf("sweep kind %0d offset %0d frame A", kind, offset), "12 beats left on m_eth", "not seen");
      return;
    end
    env.gates.request_floor[uid] = beats_left_at;
    wait_gate_frame(uid, 60_000, f);
    wait_gate_switch();
    if (f == null) return;
    chosen_before = abt_time_diff(beats_left_at, strobe) <= 0;
    start_after_x = abt_time_diff_ns(f.first_local, beats_left_at);
    start_after_w = abt_time_diff_ns(f.first_local, at_ns(w_ns));
    if (chosen_before) sweep_chosen_before++;
    if (start_after_x > 200) sweep_waited++;
    if (closing && start_after_w >= 0) sweep_held_past_switch++;
    $display("SWEEP kind %0d closing %0d: strobe %0d clocks from X, B %0d bytes starts %0d ns from X, %0d ns from W, chosen before %0d",
             kind, closing, abt_time_diff(strobe, beats_left_at) / longint'(env.gates.increment), len, start_after_x,
             start_after_w, chosen_before);
  endtask

  task run_sweep(int kind);
    int lengths[$];
    int leads[$];
    int point;
    lengths = '{9_212, 4_936, 8_000, 5_200, 7_000, 4_980, 6_000, 9_000};
    leads = '{1_000, 2_500, 4_000, 5_500, 7_000};
    gate_setup(1, 3);
    add_streams(1, 1, 1, 7);
    point = 0;
    for (int offset = -12; offset <= 12; offset++) begin
      for (int closing = 1; closing >= 0; closing--) begin
        sweep_point(kind, closing, offset, lengths[point % lengths.size()]);
        point++;
      end
    end
    foreach (leads[i]) begin
      for (int closing = 1; closing >= 0; closing--) begin
        sweep_point(kind, closing, 0, lengths[point % lengths.size()], leads[i]);
        point++;
      end
    end
    drain(100_000);
    final_checks();
    abt_log::figure("sweep_points", $sformatf("%0d", point));
    abt_log::figure("sweep_frames_held_back", $sformatf("%0d", sweep_waited));
    abt_log::figure("sweep_frames_maybe_chosen_before", $sformatf("%0d", sweep_chosen_before));
    abt_log::figure("sweep_frames_held_past_a_closing_switch", $sformatf("%0d", sweep_held_past_switch));
    abt_log::check(sweep_held_past_switch > 0, "sweep frames held for the new list's window", "at least one", "none");
    abt_log::check(envs[0].gates.checked + envs[0].gates.chosen_before_request >= point,
                   "sweep frames checked by the gate model", $sformatf("%0d", point),
                   $sformatf("%0d", envs[0].gates.checked + envs[0].gates.chosen_before_request));
    abt_log::check(sweep_chosen_before >= 10 && point - sweep_chosen_before >= 10, "sweep points on each side of X",
                   "at least 10 judged and 10 possibly chosen before",
                   $sformatf("%0d and %0d", point - sweep_chosen_before, sweep_chosen_before));
    require_cover("gate_frame_chosen_before_request", name);
  endtask

  task test_gates_request_sweep();
    run_sweep(0);
  endtask

  task test_gates_entry_sweep();
    run_sweep(1);
  endtask

  // A class-5 head that arrives while a change is pending, under a home list that never
  // opens class 5, best effort or held and due 2 us before W. The new list opens it at W for
  // margin ns more than the frame needs with the drop slack, so it is kept and must leave in
  // that first window.
  task window_point(int len, int margin, bit second_window, int phase, bit held);
    abt_block_env env;
    abt_frame sent;
    abt_frame f;
    int unsigned uid;
    bit [63:0] w_ns;
    bit [31:0] run;
    bit [31:0] drops_before;
    bit [31:0] drops_after;
    longint start_after_w;
    env = envs[0];

    qbv_stage('{8'hDF}, '{32'd10_000}, 10_000, local_ns() + 10_000);
    qbv_change();
    wait_gate_switch();

    run = 32'(abt_gate_need_ns(len) + DropSlackNs + margin);
    w_ns = local_ns() + 10_000 + 64'(phase);
    if (second_window)
      qbv_stage('{8'h20, 8'hDF, 8'h20, 8'hDF}, '{run, 32'd2_000, run - 40, 32'd18_000 - 2 * run}, 20_000, w_ns);
    else qbv_stage('{8'h20, 8'hDF}, '{run, 32'd20_000 - run}, 20_000, w_ns);
    read_gate_drops(0, drops_before);
    qbv_change();
    if (held) sent = held_frame_at(0, len, at_ns(w_ns - 2_000));
    else sent = radio_best_effort(5, len);
    uid = sent.uid;
    send_radio(sent);
    wait_gate_frame(uid, 60_000, f);
    wait_gate_switch();
    read_gate_drops(0, drops_after);
    abt_log::check(drops_after == drops_before, $sformatf("%0d bytes, window of need + %0d ns at a switch", len, 32 + margin),
                   "kept", $sformatf("R2E_DROP_GATE_WINDOW +%0d", drops_after - drops_before));
    if (f == null) return;
    start_after_w = abt_time_diff_ns(f.first_local, at_ns(w_ns));
    $display("WINDOW %0d bytes, held %0d, run %0d ns (need + 32 + %0d), %0d windows: start W+%0d ns", len, held, run,
             margin, second_window ? 2 : 1, start_after_w);
    abt_log::check(start_after_w >= 0 && start_after_w < longint'(run),
                   $sformatf("%0d bytes, window of need + %0d ns opening at a switch", len, 32 + margin),
                   $sformatf("start in that window, W to W+%0d ns", run), $sformatf("W+%0d ns", start_after_w));
  endtask

  task run_window(int margins[$]);
    int lengths[$];
    int points;
    lengths = '{60, 1_514, 3_526, 9_212};
    gate_setup(1, 5);
    points = 0;
    // W moves by a nanosecond from one phase to the next, so its place between two clocks varies
    foreach (lengths[i]) begin
      foreach (margins[m]) begin
        for (int phase = 0; phase < 3; phase++) begin
          window_point(lengths[i], margins[m], points % 2, phase, (points / 2) % 2);
          points++;
        end
      end
    end
    drain(100_000);
    final_checks();
    abt_log::figure("window_points", $sformatf("%0d", points));
  endtask

  task test_gates_switch_window();
    run_window('{5, 8, 16, 64});
  endtask

  task test_gates_switch_window_edge();
    run_window('{0, 1, 2, 3, 4});
  endtask

  // Held class-4 frames due so that S + need lies delta ns from the close of the class-4
  // window. delta <= 0 starts at S, delta > 0 waits for the next window.
  task test_gates_guard_edge();
    abt_block_env env;
    bit [63:0] base;
    int lengths[$];
    int deltas[$];
    int late;
    env = envs[0];
    lengths = '{60, 61, 62, 1_000, 1_514, 4_937, 9_212};
    deltas = '{-7, -3, -2, -1, 0, 1, 3, 7};
    gate_setup(1, 4);
    base = local_ns() + 10_000;
    qbv_stage('{8'h10, 8'hEF}, '{32'd10_000, 32'd10_000}, 20_000, base);
    qbv_change();
    wait_gate_switch();
    late = 0;

    foreach (lengths[i]) begin
      foreach (deltas[k]) begin
        abt_frame sent;
        abt_frame f;
        int unsigned uid;
        bit [63:0] close_ns;
        bit [63:0] s_ns;
        longint need;
        longint ahead;
        longint start_after_s;
        longint start_after_close;
        need = abt_gate_need_ns(lengths[i]);
        ahead = longint'(local_ns() - base) + 8_007 + need - 10_000;
        if (ahead < 0) ahead = 0;
        close_ns = base + 10_000 + 64'((ahead + 19_999) / 20_000 * 20_000);
        s_ns = close_ns - 64'(need) + 64'(longint'(deltas[k]));
        sent = held_frame_at(0, lengths[i], at_ns(s_ns));
        uid = sent.uid;
        send_radio(sent);
        wait_gate_frame(uid, 80_000, f);
        if (f == null) continue;
        start_after_s = abt_time_diff(f.first_sched - env.tmon.sched_offset, at_ns(s_ns));
        start_after_close = abt_time_diff_ns(f.first_local, at_ns(close_ns));
        $display("EDGE %0d bytes, S + need %0d ns from the close: start %0d cycles from S, %0d ns from the close",
                 lengths[i], deltas[k], start_after_s / longint'(env.gates.increment), start_after_close);
        if (deltas[k] <= 0) begin
          abt_log::check(start_after_s >= 0 && start_after_s <= 2 * longint'(env.gates.increment),
                         $sformatf("%0d bytes with S + need at close %0d ns", lengths[i], deltas[k]),
                         "first beat within 2 cycles of S", $sformatf("%s after S", abt_time_str(abt_tb_time_t'(start_after_s))));
        end else begin
          late++;
          abt_log::check(start_after_close >= 10_000 && start_after_close < 20_000,
                         $sformatf("%0d bytes with S + need at close +%0d ns", lengths[i], deltas[k]),
                         "held for the next window, 10 to 20 us after the close",
                         $sformatf("%0d ns after the close", start_after_close));
        end
      end
    end
    drain(100_000);
    final_checks();
    abt_log::figure("edge_frames", $sformatf("%0d", lengths.size() * deltas.size()));
    abt_log::figure("edge_frames_held_for_next_window", $sformatf("%0d", late));
  endtask

  // Windows of exactly the drop limit, and a list of 17 ns entries
  task test_gates_min_window();
    abt_block_env env;
    int lengths[$];
    bit [31:0] drops_before;
    bit [31:0] drops_after;
    int kept;
    env = envs[0];
    lengths = '{60, 1_514, 9_212};
    gate_setup(1, 6);
    kept = 0;

    // class 6 opens 5 us into each 20 us cycle for need + 32 ns, or one ns less
    foreach (lengths[i]) begin
      for (int short_by = 0; short_by < 2; short_by++) begin
        abt_frame sent;
        abt_frame f;
        int unsigned uid;
        bit [63:0] w_ns;
        bit [31:0] run;
        longint start_after_open;
        run = 32'(abt_gate_need_ns(lengths[i]) + DropSlackNs - short_by);
        w_ns = local_ns() + 10_000 + 64'(i + short_by);
        qbv_stage('{8'hBF, 8'h40, 8'hBF}, '{32'd5_000, run, 32'd15_000 - run}, 20_000, w_ns);
        qbv_change();
        wait_gate_switch();
        read_gate_drops(0, drops_before);
        sent = held_frame_at(0, lengths[i], at_ns(w_ns + 21_000));
        uid = sent.uid;
        send_radio(sent);
        if (short_by == 0) begin
          wait_gate_frame(uid, 80_000, f);
          read_gate_drops(0, drops_after);
          abt_log::check(drops_after == drops_before, $sformatf("%0d bytes in a window of need + 32 ns", lengths[i]), "kept",
                         $sformatf("R2E_DROP_GATE_WINDOW +%0d", drops_after - drops_before));
          if (f == null) continue;
          kept++;
          start_after_open = abt_time_diff_ns(f.first_local, at_ns(w_ns + 25_000));
          $display("MIN %0d bytes in a %0d ns window: start %0d ns after it opens", lengths[i], run, start_after_open);
          // chosen within the drop slack of the opening, and on the wire within the start allowance after that
          abt_log::check(start_after_open >= 0 && start_after_open <= DropSlackNs + GuardAllowanceNs,
                         $sformatf("%0d bytes in a window of need + 32 ns", lengths[i]),
                         "start within 160 ns of the first opening after S", $sformatf("%0d ns after it", start_after_open));
        end else begin
          wait_ns(40_000);
          read_gate_drops(0, drops_after);
          abt_log::check(drops_after == drops_before + 1, $sformatf("%0d bytes in a window of need + 31 ns", lengths[i]),
                         "dropped", $sformatf("R2E_DROP_GATE_WINDOW +%0d", drops_after - drops_before));
        end
      end
    end

    // Class 1 open through entries 0 to 19 and 21 to 39 (340 and 323 ns) and closed for the
    // 17 ns of entry 20, class 2 open only in the last entry. Frames over 201 bytes of class 1
    // fit no window and are dropped.
    begin
      bit [7:0] gates[$];
      bit [31:0] intervals[$];
      for (int k = 0; k < 40; k++) begin
        gates.push_back(k == 20 ? 8'h00 : 8'h02 | 8'(k % 2) << 3);
        intervals.push_back(32'(ShortEntryNs));
      end
      gates.push_back(8'hFC);
      intervals.push_back(32'd2_000);
      qbv_stage(gates, intervals, 2_680, local_ns() + 12_000);
      qbv_change();
      wait_gate_switch();
    end
    for (int n = 0; n < frames; n++) begin
      pace_radio();
      if (rng.below(3) == 0) send_radio(radio_best_effort(2, rng.range(60, 2_276)));
      else send_radio(radio_best_effort(1, rng.below(8) == 0 ? rng.range(202, 400) : rng.range(60, 201)));
      cycles(rng.range(50, 600));
    end
    drain(200_000);
    final_checks();
    abt_log::figure("min_window_frames_kept", $sformatf("%0d", kept));
    require_cover(GateCoverClosed, name);
    require_cover(GateCoverGuard, name);
    require_cover(GateCoverDrop, name);
  endtask

  // Sync frames, held and not, through gates that hold them back, with a list switch and
  // trim, slew and EGRESS_LATENCY changing; every correctionField against the model and tshark
  task test_gates_gptp();
    abt_block_env env;
    int status;
    string base;
    bit [63:0] at;
    env = envs[0];
    env.gates.judge_from_request = 1;
    bring_up();
    add_streams(2, 0, 1, 7);
    add_streams(2, 2, 0, 6);
    env.write(RegEgressLatency, 32'h0012_3456 + rng.below(1 << 20));
    env.apb.write(RegTbaseSlewRate, 32'hFF_FFFF);
    void'($system("mkdir -p build/verif/ptp"));
    base = $sformatf("build/verif/ptp/%s_%0d", name, seed);
    env.r2e.open_sync_log(base);
    prime_ports();
    qbv_program('{8'h81, 8'h46, 8'h38, 8'hFF}, '{32'd3_000, 32'd2_000, 32'd2_500, 32'd2_500}, 10_000, 0);
    wait_gate_switch();

    for (int i = 0; i < frames; i++) begin
      int stream;
      longint correction;
      if (i == frames / 2) begin
        at = local_ns() + 30_000;
        qbv_program('{8'h0F, 8'hF0, 8'hC3}, '{32'd4_000, 32'd4_000, 32'd4_000}, 12_000, at);
        fork
          wait_gate_switch();
        join_none
      end
      pace_radio();
      stream = rng.below(5) - 1;
      correction = rng.below(4) == 0 ? -longint'(rng.next() >> 20) : longint'(rng.next() >> (8 + rng.below(40)));
      if (stream < 0) begin
        abt_frame_spec spec;
        abt_frame inner;
        spec = traffic.best_effort_spec(rng.range(62, 300));
        spec.sync = 1;
        spec.correction = correction;
        spec.ptp_seq = 16'(traffic.rng.below(65536));
        inner = traffic.make(spec);
        send_radio(traffic.radio_frame(inner, sender_time() - abt_ns(rng.below(300_000)), 0, StreamNone));
      end else begin
        send_radio(radio_for_stream(stream, rng.range(62, 300), stream < 2 ? 5_000 + rng.below(60_000) :
                                    rng.below(300_000), 1, correction));
      end
      if (rng.below(3) == 0) send_radio(radio_best_effort(rng.below(7), traffic.random_len(60, 1514)));
      if (i % 64 == 20) env.trim(rng.range(-2_560_000, 2_560_000));
      if (i % 64 == 40) env.slew({32'(rng.range(-4, 4)), 16'(rng.next())});
      cycles(rng.range(100, 700));
    end
    drain(500_000);
    env.r2e.close_sync_log();
    final_checks();
    abt_log::check(env.r2e.sync_checked >= frames / 2, "Sync frames checked", $sformatf("at least %0d", frames / 2),
                   $sformatf("%0d", env.r2e.sync_checked));
    abt_log::check(env.gates.switches == 2, "switches in the model", "2", $sformatf("%0d", env.gates.switches));
    status = $system($sformatf("python3 dv/top/ptp_check.py %s.pcap %s.expect", base, base));
    abt_log::check(status == 0, "tshark decode of the Sync correctionField", "every value equal to the model",
                   $sformatf("ptp_check.py exit status %0d", status));
    require_cover(GateCoverClosed, name);
  endtask
