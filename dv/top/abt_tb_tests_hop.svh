// Tests of the two ends of a hop (abt_tb_hop): A sends on its radio port, B receives

  // Frames of the given load on one Ethernet ingress, from a mix of scheduled streams and best effort
  task offer_load(int end_index, int count, int streams, int scheduled_mbps, int best_effort_mbps,
                  int scheduled_len = 0, int best_effort_len = 0, int first_stream = 0, int scheduled_len_max = 1514);
    longint unsigned scheduled_bytes;
    longint unsigned best_effort_bytes;
    longint unsigned start_ps;
    scheduled_bytes = 0;
    best_effort_bytes = 0;
    start_ps = $time;
    for (int i = 0; i < count; i++) begin
      abt_frame f;
      bit scheduled;
      int len;
      if (best_effort_mbps == 0) scheduled = 1;
      else if (scheduled_mbps == 0) scheduled = 0;
      else scheduled = scheduled_bytes * longint'(best_effort_mbps) <= best_effort_bytes * longint'(scheduled_mbps);
      if (scheduled) begin
        len = scheduled_len != 0 ? scheduled_len : traffic.random_len(60, scheduled_len_max);
        f = traffic.make(traffic.stream_spec(first_stream + rng.below(streams), len));
        scheduled_bytes += len + 24;
        if (len > 1514) scheduled_jumbo_frames++;
      end else begin
        len = best_effort_len != 0 ? best_effort_len : traffic.random_len();
        f = traffic.make(traffic.best_effort_spec(len));
        best_effort_bytes += len + 24;
      end
      envs[end_index].eth_source.queue.put(f);

      // pace to the offered load, keeping at most a few frames queued at the MAC
      while ((scheduled_bytes + best_effort_bytes) * 8000 >
             longint'(scheduled_mbps + best_effort_mbps) * longint'(($time - start_ps) / 1000 + 1) ||
             envs[end_index].eth_source.queue.num() > 4)
        cycles(8);
    end
    abt_log::figure($sformatf("%s.offered_mbps", envs[end_index].name),
                    $sformatf("%0d scheduled, %0d best effort (with preamble and gap)",
                              scheduled_bytes * 8000 / (($time - start_ps) / 1000 + 1),
                              best_effort_bytes * 8000 / (($time - start_ps) / 1000 + 1)));
  endtask

  task hop_setup(int streams, bit hold = 1);
    bring_up();
    add_streams(streams, 0, hold, 7);
    prime_ports();
  endtask

  task report_hop();
    foreach (modems[i]) begin
      abt_log::figure($sformatf("%s.frames", modems[i].name), $sformatf("%0d", modems[i].carried));
      abt_log::figure($sformatf("%s.duplicated", modems[i].name), $sformatf("%0d", modems[i].duplicated));
      abt_log::figure($sformatf("%s.truncated", modems[i].name), $sformatf("%0d", modems[i].truncated));
      abt_log::figure($sformatf("%s.errored", modems[i].name), $sformatf("%0d", modems[i].errored));
      if (modems[i].carried > 0)
        abt_log::figure($sformatf("%s.delay_ns", modems[i].name), $sformatf("%0d to %0d", modems[i].delay_min_seen_ns,
                                                                            modems[i].delay_max_seen_ns));
    end
  endtask

  // Use case 1: 32 scheduled streams through a modem with 20 to 250 us of delay
  task test_hop_constant_delay();
    abt_modem modem;
    int scheduled_mbps;
    int len_max;
    int min_idle;
    scheduled_mbps = 2_000;
    len_max = 1514;
    min_idle = 0;
    void'($value$plusargs("sched_mbps=%d", scheduled_mbps));
    void'($value$plusargs("len_max=%d", len_max));
    void'($value$plusargs("min_idle=%d", min_idle));
    modem = modems[0];
    modem.burst_per_million = 200_000;
    modem.duplicate_per_million = 10_000;
    modem.truncate_per_million = 2_000;
    modem.error_per_million = 2_000;
    modem.rate_change_period_ns = 50_000;
    hop_setup(32);
    offer_load(0, frames, 32, scheduled_mbps, 0, 0, 0, 0, len_max);
    drain(700_000);
    report_hop();
    envs[1].r2e.report_release(1);
    abt_log::check(envs[1].r2e.idle_released >= min_idle, "scheduled frames measured on an idle port",
                   $sformatf("at least %0d", min_idle), $sformatf("%0d", envs[1].r2e.idle_released));
    final_checks();
  endtask

  // Use case 3: both directions at line rate with 2 Gb/s scheduled
  task test_hop_line_rate(bit small_frames);
    int count;
    int scheduled_len_max;
    scheduled_len_max = 1514;
    void'($value$plusargs("sched_len_max=%d", scheduled_len_max));
    modems[0].rate_change_period_ns = 0;
    modems[1].rate_change_period_ns = 0;
    hop_setup(16);
    // hold at most about 260 us, inside the 272 us that the class-7 reservation covers
    foreach (envs[i]) begin
      envs[i].write(RegBridgeDelay, 280_000);
      envs[i].e2r.protect_class = 7;
      envs[i].r2e.protect_class = 7;
    end
    if (small_frames) begin
      // the radio at half rate makes best effort pile up in the Ethernet-to-radio buffer
      modems[0].input_sink.rate_mbps = 5_000;
      modems[1].input_sink.rate_mbps = 5_000;
    end
    count = frames;
    fork
      offer_load(0, count, 16, 2_000, 8_000, small_frames ? 65 : 0, 0, 0, scheduled_len_max);
      offer_load(1, count, 16, 2_000, 8_000, small_frames ? 65 : 0, 0, 0, scheduled_len_max);
    join
    drain(700_000);
    report_hop();
    foreach (envs[i]) begin
      abt_log::figure($sformatf("%s.e2r_best_effort_refused", envs[i].name), $sformatf("%0d", envs[i].e2r.maybe_dropped));
      envs[i].r2e.report_release(0);
    end
    if (scheduled_len_max > 1514) begin
      abt_log::figure("scheduled_frames_over_1514_bytes", $sformatf("%0d", scheduled_jumbo_frames));
      abt_log::check(scheduled_jumbo_frames > 0, "scheduled frames over 1,514 bytes offered", "at least one", "none");
    end
    final_checks();
  endtask

  // Use case 4: trim, slew and 100 us steps at the receiving end while frames are held
  task test_hop_time_changes();
    abt_block_env receiver;
    int unsigned per_phase;
    receiver = envs[1];
    modems[0].burst_per_million = 100_000;
    hop_setup(16);
    receiver.apb.write(RegTbaseSlewRate, 32'hFF_FFFF);
    per_phase = frames / 8 + 1;
    for (int phase = 0; phase < 8; phase++) begin
      offer_load(0, per_phase, 16, 1_000, 0);
      // Hold records the largest admitted release time at a backward step. A frame in
      // the block's pipeline at the step may fall on either side, so arrivals pause.
      modems[0].paused = 1;
      while (receiver.radio_in_monitor.in_frame) cycles(1);
      cycles(800);
      case (phase)
        0: receiver.trim(32'sd5_120_000);
        1: receiver.step_time(abt_ns(100_000));
        2: receiver.step_time(-abt_ns(100_000));
        3: receiver.slew({32'sd3, 16'h0});
        4: receiver.trim(-32'sd5_120_000);
        5: receiver.step_time(-abt_ns(100_000));
        6: receiver.step_time(abt_ns(100_000));
        default: receiver.trim(0);
      endcase
      cycles(800);
      modems[0].paused = 0;
    end
    drain(900_000);
    report_hop();
    abt_log::figure("B.backward_steps", $sformatf("%0d", receiver.tmon.backward_steps));
    abt_log::figure("B.forward_steps", $sformatf("%0d", receiver.tmon.forward_steps));
    abt_log::check(receiver.tmon.backward_steps == 2, "backward steps seen at B's time_o", "2",
                   $sformatf("%0d", receiver.tmon.backward_steps));
    receiver.r2e.report_release(0);
    final_checks();
  endtask

  // Use case 5: Sync residence time across the hop, checked here and by tshark
  task test_hop_gptp();
    abt_block_env receiver;
    int status;
    string base;
    receiver = envs[1];
    receiver.eth_sink.stall_per_million = 100_000;
    modems[0].burst_per_million = 200_000;
    hop_setup(4);
    for (int i = 4; i < 8; i++) begin
      abt_frame_spec spec;
      spec = traffic.stream_spec(i, 60);
      foreach (envs[e]) envs[e].add_stream(i, spec.da, spec.vlan, spec.vid, 5, 0);
    end
    receiver.write(RegEgressLatency, 32'h0003_2000 + rng.below(1 << 16));
    void'($system("mkdir -p build/verif/ptp"));
    base = $sformatf("build/verif/ptp/%s_%0d", name, seed);
    receiver.r2e.open_sync_log(base);
    for (int i = 0; i < frames; i++) begin
      abt_frame_spec spec;
      int stream;
      stream = rng.below(9);
      if (stream < 8) spec = traffic.stream_spec(stream, rng.range(62, 200));
      else spec = traffic.best_effort_spec(rng.range(62, 200));
      spec.sync = rng.below(4) != 0;
      spec.correction = rng.below(3) == 0 ? -longint'(rng.next() >> 24) : longint'(rng.next() >> (10 + rng.below(40)));
      envs[0].eth_source.queue.put(traffic.make(spec));
      if (i % 50 == 25) receiver.trim(rng.range(-1_280_000, 1_280_000));
      cycles(200 + rng.below(600));
    end
    drain(700_000);
    receiver.r2e.close_sync_log();
    report_hop();
    final_checks();
    abt_log::check(receiver.r2e.sync_checked >= frames / 2, "Sync frames checked at B", $sformatf("at least %0d", frames / 2),
                   $sformatf("%0d", receiver.r2e.sync_checked));
    status = $system($sformatf("python3 dv/top/ptp_check.py %s.pcap %s.expect", base, base));
    abt_log::check(status == 0, "tshark decode of the Sync correctionField", "every value equal to the model",
                   $sformatf("ptp_check.py exit status %0d", status));
  endtask
