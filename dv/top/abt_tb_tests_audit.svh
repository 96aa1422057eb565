// Directed tests for features that the random tests leave unchecked

// A reset of the sending end in mid-traffic. The frame it cuts on m_radio joins the closing
// frame on the radio, and B must drop that joined frame. A's sequence numbers start again
// at 0 after the reset, and B must take up the new numbers through a resync.
task abt_tests::test_hop_reset();
  abt_block_env sender;
  abt_block_env receiver;
  mailbox #(abt_frame) carried;
  int unsigned generators;
  int unsigned cut;
  int unsigned joined;
  sender = envs[0];
  receiver = envs[1];
  carried = sender.radio_out_monitor.subscribe();
  hop_setup(4);
  generators = 0;
  cut = 0;
  joined = 0;

  fork
    begin
      offer_load(0, frames, 4, 2_000, 0, 0, 0, 0, 300);
      generators++;
    end
    begin
      offer_load(1, frames / 4, 4, 500, 0, 0, 0, 0, 300);
      generators++;
    end
    forever begin
      abt_frame f;
      bit zero;
      carried.get(f);
      zero = f.len() > 16;
      for (int i = f.len() - 16; i < f.len() && zero; i++) if (f.data[i] != 0) zero = 0;
      if (zero) joined++;
    end
  join_none

  for (int round = 0; round < 2; round++) begin
    // more numbers per stream than the window holds, so that the restart is out of window
    while (sender.e2r.counts.sent < frames * 3 / 8) cycles(256);
    wait_frame_open(sender.radio_out_monitor, 50_000);
    if (sender.radio_out_monitor.in_frame) cut++;
    sender.reset(1 + rng.below(8));
    measure_init();
    sender.set_increment(IncrementTb);
    sender.load_time(receiver.tmon.now);
    sender.wait_tbase_idle();
    for (int i = 0; i < 4; i++) begin
      abt_frame_spec spec;
      spec = traffic.stream_spec(i, 60);
      sender.add_stream(i, spec.da, spec.vlan, spec.vid, 7, 1);
    end
  end

  wait (generators == 2);
  drain(700_000);
  report_hop();
  abt_log::figure("A.m_radio_frames_cut", $sformatf("%0d", cut));
  abt_log::figure("A.m_radio_frames_joined", $sformatf("%0d", joined));
  abt_log::figure("B.seq_resyncs", $sformatf("%0d", receiver.r2e.seq.resyncs));
  abt_log::check(cut > 0, "resets of A with a frame open on m_radio", "at least 1", "0");
  abt_log::check(joined == cut, "frames on A's m_radio that end in the closing frame", $sformatf("%0d", cut),
                 $sformatf("%0d", joined));
  abt_log::check(receiver.r2e.seq.resyncs > 0, "resyncs at B after A's sequence numbers restarted", "at least 1", "0");
  final_checks();
endtask

// Both stream tables rewritten while both paths carry traffic. Ethernet entries change class
// and valid, keys move between entries and a lower entry takes over a key. Radio entries
// change hold and valid. Half of the Ethernet writes are timed against the first beats of a
// frame, so that their strobe meets the lookup on every edge around its compare cycle.
task abt_tests::test_reconfig_traffic();
  abt_block_env env;
  bit done;
  int unsigned writes;
  env = envs[0];
  env.radio_sink.stall_per_million = 100_000;
  env.eth_sink.stall_per_million = 50_000;
  bring_up();
  for (int i = 0; i < 16; i++) begin
    abt_frame_spec spec;
    spec = traffic.stream_spec(i, 60);
    env.add_stream(i, spec.da, spec.vlan, spec.vid, 3'(i % 8), i % 2);
  end
  prime_ports();
  done = 0;
  writes = 0;

  fork
    begin
      for (int i = 0; i < frames; i++) begin
        pace_radio();
        while (env.eth_source.queue.num() > 1) cycles(8);
        send_eth(traffic.make(traffic.stream_spec(rng.below(20), traffic.random_len(60, 1514))));
        send_radio(radio_for_stream(rng.below(17) == 16 ? -1 : rng.below(16), traffic.random_len(60, 1514),
                                    10_000 + rng.below(150_000)));
      end
      wait_sources();
      done = 1;
    end
    while (!done) begin
      abt_stream_entry_t entry;
      abt_frame_spec spec;
      bit radio;
      int index;
      radio = rng.below(2);
      index = rng.below(radio ? 16 : 32);
      spec = traffic.stream_spec(rng.below(20), 60);
      entry = '0;
      entry.valid = rng.below(8) != 0;
      entry.hold = radio && rng.below(2);
      // a held stream keeps its class, because frames of two classes may leave out of order
      entry.tclass = radio ? 3'(index % 8) : 3'(rng.below(8));
      if (!radio) begin
        entry.da = spec.da;
        entry.vlan = spec.vlan;
        entry.vid = spec.vid;
      end
      if (!radio && rng.below(2)) timed_table_write(env, index, entry, rng.below(5));
      else env.table_write(radio, index, entry);
      writes++;
      cycles(50 + rng.below(1_500));
    end
  join

  drain(500_000);
  abt_log::figure("table_writes", $sformatf("%0d", writes));
  abt_log::check(writes >= frames / 8, "stream table writes during traffic", $sformatf("at least %0d", frames / 8),
                 $sformatf("%0d", writes));
  final_checks();
endtask

// An Ethernet table write whose strobe comes delay cycles after the next first beat at s_eth
task abt_tests::timed_table_write(abt_block_env env, int index, abt_stream_entry_t entry, int delay);
  env.apb.write(RegE2rTable + TableDaLo, entry.da[31:0]);
  env.apb.write(RegE2rTable + TableDaHi, {16'h0, entry.da[47:32]});
  env.apb.write(RegE2rTable + TableAttr, {entry.valid, 6'h0, entry.hold, 5'h0, entry.tclass, 3'h0, entry.vlan, entry.vid});
  while (env.eth_in_monitor.in_frame) cycles(1);
  while (!env.eth_in_monitor.in_frame) cycles(1);
  cycles(delay);
  env.apb.write(RegE2rTable + TableCtrl, TableWrite | 32'(index));
  env.cfg.record_write(0, index, entry, ctl.cb.cycle);
endtask
