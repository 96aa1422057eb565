// Sequence-number wrap at both ends, a reset with frames held, and a sorter of equal keys

// One stream across the hop: A's numbers on m_radio, the good copies that reach B and the
// order in which B releases them
class abt_wrap_watch;
  abt_modem modem;
  int stream;
  int margin;
  int unsigned stream_uids[int unsigned];
  int unsigned good_uids[int unsigned];
  longint unsigned numbered;
  int unsigned wraps;
  bit [15:0] last_number;
  bit faults_on;
  int unsigned faulty_window_frames;
  int unsigned delivered;
  int unsigned last_uid;
  int unsigned order_errors;
  int unsigned duplicate_deliveries;

  function new(abt_modem modem, int stream, int margin);
    this.modem = modem;
    this.stream = stream;
    this.margin = margin;
  endfunction

  // The modem reads its fault rates when it takes a frame, so the rates set here take
  // effect from this frame or the next
  task watch_sender(mailbox #(abt_frame) frames);
    forever begin
      abt_frame f;
      abt_trailer t;
      bit near_wrap;
      frames.get(f);
      if (f.len() < 76) continue;
      t = new();
      if (!t.parse(f.data) || t.stream != 12'(stream)) continue;
      if (numbered > 0 && last_number == 16'hFFFF && t.seq == 0) wraps++;
      last_number = t.seq;
      numbered++;

      near_wrap = numbered > 32_768 && (t.seq >= 16'(65_536 - margin) || t.seq < 16'(margin));
      if (near_wrap) faulty_window_frames++;
      if (near_wrap != faults_on) begin
        faults_on = near_wrap;
        modem.duplicate_per_million = near_wrap ? 250_000 : 0;
        modem.truncate_per_million = near_wrap ? 50_000 : 0;
        modem.error_per_million = near_wrap ? 50_000 : 0;
      end
    end
  endtask

  task watch_receiver_input(mailbox #(abt_frame) frames);
    forever begin
      abt_frame f;
      abt_trailer t;
      int unsigned uid;
      frames.get(f);
      if (f.startup || f.error || f.len() != 76) continue;
      t = new();
      if (!t.parse(f.data) || t.stream != 12'(stream) || t.version != 1) continue;
      if (abt_get_tag(f.data, f.len() - 16, uid) && stream_uids.exists(uid)) good_uids[uid] = 1;
    end
  endtask

  // Held frames of one stream leave in ingress order, which is the order of their ids
  task watch_receiver_output(mailbox #(abt_frame) frames);
    forever begin
      abt_frame f;
      int unsigned uid;
      frames.get(f);
      if (f.abort || !abt_get_tag(f.data, f.len(), uid) || !stream_uids.exists(uid)) continue;
      if (uid == last_uid) duplicate_deliveries++;
      if (uid <= last_uid) begin
        order_errors++;
        abt_log::error($sformatf("B m_eth stream %0d order", stream), $sformatf("uid after %0d", last_uid),
                       $sformatf("uid %0d", uid));
      end
      last_uid = uid;
      delivered++;
    end
  endtask
endclass

// Frames of one stream from A through B past the wrap of A's 16-bit number, 60 bytes each
// and back to back at 10 Gb/s on s_eth (67.2 ns apart). The modem's delay spread of 1 us keeps every reordering inside
// B's window, and it duplicates, cuts and flags frames only within margin numbers of the wrap.
task abt_tests::test_hop_seq_wrap();
  abt_block_env sender;
  abt_block_env receiver;
  abt_modem modem;
  abt_wrap_watch watch;
  bit [31:0] value;
  int margin;
  margin = 40;
  void'($value$plusargs("wrap_margin=%d", margin));
  sender = envs[0];
  receiver = envs[1];
  modem = modems[0];
  modem.delay_min_ns = 20_000;
  modem.delay_max_ns = 21_000;
  modem.rate_change_period_ns = 0;

  // With its trailer a 60-byte frame needs 80 ns on a 10 Gb/s radio, more than the 67.2 ns it
  // takes on s_eth, so both radio ports take one beat a cycle
  modem.input_sink.rate_mbps = 0;
  receiver.radio_source.rate_mbps = 0;

  hop_setup(1);
  foreach (envs[i]) envs[i].write(RegBridgeDelay, 40_000);

  watch = new(modem, 0, margin);
  fork
    watch.watch_sender(sender.radio_out_monitor.subscribe());
    watch.watch_receiver_input(receiver.radio_in_monitor.subscribe());
    watch.watch_receiver_output(receiver.eth_out_monitor.subscribe());
  join_none

  for (int i = 0; i < frames; i++) begin
    abt_frame f;
    f = traffic.make(traffic.stream_spec(0, 60));
    watch.stream_uids[f.uid] = 1;
    while (sender.eth_source.queue.num() > 2) cycles(4);
    sender.eth_source.queue.put(f);
    if (i % 8192 == 8191) abt_log::note($sformatf("%0d frames offered", i + 1));
  end
  drain(300_000);
  report_hop();
  receiver.r2e.report_release(0);

  abt_log::figure("A.stream_frames_numbered", $sformatf("%0d", watch.numbered));
  abt_log::figure("A.sequence_wraps", $sformatf("%0d", watch.wraps));
  abt_log::figure("frames_within_margin_of_the_wrap", $sformatf("%0d", watch.faulty_window_frames));
  abt_log::figure("B.good_copies_received", $sformatf("%0d", watch.good_uids.size()));
  abt_log::figure("B.stream_frames_released", $sformatf("%0d", watch.delivered));
  abt_log::check(watch.numbered == frames, "stream frames numbered by A", $sformatf("%0d", frames),
                 $sformatf("%0d", watch.numbered));
  abt_log::check(watch.wraps == (frames - 1) / 65_536, "wraps of A's sequence number from 65,535 to 0",
                 $sformatf("%0d", (frames - 1) / 65_536), $sformatf("%0d", watch.wraps));
  abt_log::check(watch.delivered == watch.good_uids.size(), "stream frames released by B",
                 $sformatf("%0d, one for every frame with a good copy", watch.good_uids.size()),
                 $sformatf("%0d", watch.delivered));
  abt_log::check(watch.duplicate_deliveries == 0, "frames released twice by B", "0",
                 $sformatf("%0d", watch.duplicate_deliveries));
  if (frames > 65_536) begin
    abt_log::check(modem.duplicated > 0 && modem.truncated + modem.errored > 0, "modem faults near the wrap",
                   "duplicates and lost copies", $sformatf("%0d duplicated, %0d truncated, %0d flagged", modem.duplicated,
                                                         modem.truncated, modem.errored));
    receiver.read(abt_r2e_drop_reg(DropDuplicate), value);
    abt_log::figure("B.duplicates_dropped", $sformatf("%0d", value));
    abt_log::check(value > 0, "B duplicates dropped across the wrap", "at least one", "0");
    receiver.read(RegSeqGap, value);
    abt_log::figure("B.seq_gap", $sformatf("%0d (model %0d)", value, receiver.r2e.seq.gaps));
    abt_log::check(value > 0, "B SEQ_GAP across the wrap", "at least one", "0");
  end
  final_checks();
endtask

// A radio frame of the far end with its own number, due hold_ns from now
function abt_frame abt_tests::wrap_frame(int stream, bit [15:0] number, longint hold_ns);
  abt_tb_time_t ingress;
  ingress = sender_time() - (abt_tb_time_t'(envs[0].cfg.bridge_delay) << 16) + abt_ns(hold_ns);
  return traffic.radio_frame(traffic.make(traffic.stream_spec(stream, 60)), ingress, number, 12'(stream));
endfunction

// Sequence windows of four streams across the wrap of the 16-bit number at the receiving
// end. Each stream follows its own script, and the drop and gap totals planned here must
// equal both the model's and the block's.
task abt_tests::test_seq_wrap_window();
  abt_block_env env;
  abt_frame plan[4][$];
  abt_frame sent[$];
  abt_frame made[int];
  int planned_duplicates;
  int planned_out_of_window;
  int planned_gaps;
  int planned_resyncs;
  longint hold_ns;
  bit [31:0] value;
  int longest;
  env = envs[0];
  bring_up();
  add_streams(2, 0, 1, 7);
  add_streams(2, 2, 0, 4);
  prime_ports();
  hold_ns = 60_000;

  // Stream 0 (held): 65,500 to 43 in order but for swapped pairs, one of them across the
  // wrap. Copies of 65,533 and 65,535 after the wrap and of the frame 63 behind the last are
  // duplicates, and the frame 64 behind is out of the window.
  made.delete();
  for (int i = 0; i < 80; i++) made[i] = wrap_frame(0, 16'(65_500 + i), hold_ns + 100 * i);
  for (int i = 0; i < 80; i++) begin
    if ((i % 7 == 3 || i == 35) && i + 1 < 80) begin
      plan[0].push_back(made[i+1]);
      plan[0].push_back(made[i]);
      i++;
    end else plan[0].push_back(made[i]);
    if (i == 40) begin
      plan[0].push_back(made[33].copy());
      plan[0].push_back(made[35].copy());
      planned_duplicates += 2;
    end
  end
  plan[0].push_back(made[16].copy());
  plan[0].push_back(made[15].copy());
  planned_duplicates++;
  planned_out_of_window++;

  // Stream 1 (held): 65,520 to 83 without 65,534, 65,535 and 0. 65,535 comes late, within
  // the window, and is taken once. 65,534 and 0 leave the window unseen, and 65,534 comes
  // at the end, 85 behind.
  made.delete();
  for (int i = 0; i < 100; i++) made[i] = wrap_frame(1, 16'(65_520 + i), hold_ns + 50 + 100 * i);
  for (int i = 0; i < 100; i++) begin
    if (i >= 14 && i <= 16) continue;
    plan[1].push_back(made[i]);
    if (i == 30) begin
      plan[1].push_back(made[15]);
      plan[1].push_back(made[15].copy());
      planned_duplicates++;
    end
  end
  plan[1].push_back(made[14]);
  planned_out_of_window++;
  planned_gaps += 2;

  // Stream 2: 65,000 to 65,009, then a jump of exactly SEQ_FORWARD_LIMIT (1,024) across the
  // wrap to 497, which loses 960 numbers at once. A jump of 1,025 is out of the window, and
  // 498 to 520 push 23 more unseen numbers out.
  for (int i = 0; i < 10; i++) plan[2].push_back(wrap_frame(2, 16'(65_000 + i), 0));
  plan[2].push_back(wrap_frame(2, 16'd497, 0));
  plan[2].push_back(wrap_frame(2, 16'd1_522, 0));
  for (int n = 498; n <= 520; n++) plan[2].push_back(wrap_frame(2, 16'(n), 0));
  planned_out_of_window++;
  planned_gaps += 960 + 23;

  // Stream 3: 30,000 to 30,009, then SEQ_RESYNC_RUN (8) frames from 65,532 to 3, of which
  // the last becomes the new base. 65,535 and 2, behind the base and never accepted, are
  // taken once, and 2 again is a duplicate.
  for (int i = 0; i < 10; i++) plan[3].push_back(wrap_frame(3, 16'(30_000 + i), 0));
  for (int i = 0; i < 8; i++) plan[3].push_back(wrap_frame(3, 16'(65_532 + i), 0));
  planned_out_of_window += 7;
  planned_resyncs++;
  for (int n = 4; n <= 20; n++) plan[3].push_back(wrap_frame(3, 16'(n), 0));
  plan[3].push_back(wrap_frame(3, 16'hFFFF, 0));
  plan[3].push_back(wrap_frame(3, 16'd2, 0));
  plan[3].push_back(plan[3][$].copy());
  planned_duplicates++;

  // streams interleaved, one frame of each in turn
  longest = 0;
  foreach (plan[s]) if (plan[s].size() > longest) longest = plan[s].size();
  for (int k = 0; k < longest; k++) foreach (plan[s]) if (k < plan[s].size()) sent.push_back(plan[s][k]);
  foreach (sent[i]) begin
    pace_radio();
    send_radio(sent[i]);
  end
  drain(hold_ns + 100_000);
  env.r2e.report_release(0);

  abt_log::figure("seq_wrap.frames_sent", $sformatf("%0d", sent.size()));
  abt_log::check(env.r2e.counts.exact[DropDuplicate] == planned_duplicates, "duplicates by the model",
                 $sformatf("%0d planned", planned_duplicates), $sformatf("%0d", env.r2e.counts.exact[DropDuplicate]));
  abt_log::check(env.r2e.counts.exact[DropOutOfWindow] == planned_out_of_window, "out-of-window frames by the model",
                 $sformatf("%0d planned", planned_out_of_window), $sformatf("%0d", env.r2e.counts.exact[DropOutOfWindow]));
  abt_log::check(env.r2e.seq.gaps == planned_gaps, "gaps by the model", $sformatf("%0d planned", planned_gaps),
                 $sformatf("%0d", env.r2e.seq.gaps));
  abt_log::check(env.r2e.seq.resyncs == planned_resyncs, "resyncs by the model", $sformatf("%0d planned", planned_resyncs),
                 $sformatf("%0d", env.r2e.seq.resyncs));
  env.read(RegSeqGap, value);
  abt_log::figure("seq_wrap.seq_gap", $sformatf("%0d", value));
  final_checks();
endtask

// Every register that has a reset value reads it, and every stream-table entry that was
// written reads back as invalid. The other fields of an entry are undefined after reset.
task abt_tests::check_reset_state(abt_block_env env, int entries, string when);
  bit [31:0] value;
  foreach (env.regs.regs[i]) begin
    abt_reg_info r;
    r = env.regs.regs[i];
    if (!r.reset_known || r.access == AccessSnapshot) continue;
    env.read(r.addr, value);
    abt_log::check((value & r.mask) == (r.reset & r.mask) && (value & ~r.mask) == 0,
                   $sformatf("%s %s", r.name, when), $sformatf("0x%08x", r.reset), $sformatf("0x%08x", value));
  end
  foreach (TableBases[t]) begin
    for (int index = 0; index < entries; index++) begin
      env.apb.write(TableBases[t] + TableCtrl, 32'(index));
      env.read(TableBases[t] + TableReadDaLo, value);
      env.read(TableBases[t] + TableReadAttr, value);
      abt_log::check(value[31] == 0, $sformatf("%s table entry %0d VALID %s", t == 0 ? "E2R" : "R2E", index, when), "0",
                     "1");
    end
  end
  abt_log::check(env.ctl.cb.irq === 1'b0, $sformatf("irq %s", when), "0", $sformatf("%b", env.ctl.cb.irq));
endtask

// Stops a sink early in a frame. A frame that still ends because its last beat was already
// accepted lets the sink run again until the next one.
task abt_tests::stop_inside_frame(abt_stream_monitor monitor, abt_stream_sink sink);
  for (int attempt = 0; attempt < 20; attempt++) begin
    int unsigned waited;
    waited = 0;
    while (!(monitor.in_frame && monitor.current.data.size() < 200) && waited < 50_000) begin
      cycles(1);
      waited++;
    end
    sink.enabled = 0;
    cycles(4);
    if (monitor.in_frame) break;
    sink.enabled = 1;
  end
  if (monitor.in_frame) abt_cover::hit({"reset_with_", monitor.name, "_open"});
endtask

// A reset while frames wait in hold, behind a stopped modem in the Ethernet-to-radio buffer
// and behind a stopped MAC in the radio-to-Ethernet buffer, with both egress ports in the
// middle of a frame and the configuration away from its reset values. Afterwards every
// register and table entry must read as after reset, and once the time is loaded back to
// where it was, no frame from before the reset may leave either port.
task abt_tests::test_reset_held();
  abt_block_env env;
  bit [31:0] value;
  bit [31:0] free_e2r;
  bit [31:0] free_r2e;
  abt_tb_time_t time_before;
  longint unsigned cycle_before;
  int unsigned held_pending;
  int unsigned eth_frames_after;
  int unsigned radio_frames_after;
  longint latest_due_ns;
  env = envs[0];
  bring_up();
  add_streams(4, 0, 1, 7);
  add_streams(4, 4, 0, 4);
  env.write(RegSlotLimit, 6);
  env.write(RegSeqForwardLimit, 2_000);
  env.write(RegSeqResyncRun, 5);
  env.write(RegSeqTimeout, 40);
  env.write(RegEgressLatency, 32'h0001_2345);
  env.write(RegE2rPcpMap, 32'h0123_4567);
  env.write(RegR2eDefaultClass, 3);
  env.write(RegE2rMaxLen, 9_000);
  env.write(RegR2eQuota + 12'd12, {4'h0, 12'd1_000, 4'h0, 12'd0});
  env.e2r.protect_class = 7;
  env.r2e.protect_class = 7;
  env.apb.write(RegIrqEnable, 32'h7F);
  env.apb.write(RegE2rFreeThreshold, 5);
  env.apb.write(RegTbaseSlewRate, 8_192);
  env.apb.write(RegQbvListLength, 4);
  env.apb.write(RegQbvCycleTime, 500_000);
  env.apb.write(RegQbvEntryGates, 32'h0F);
  env.apb.write(RegQbvReadCtrl, 32'h102);
  prime_ports();

  // traffic both ways, with duplicates so that drop counters and irq are set
  for (int i = 0; i < 40; i++) begin
    pace_radio();
    send_eth(traffic.make(traffic.stream_spec(rng.below(8), traffic.random_len(60, 1514))));
    if (i % 10 == 9) begin
      abt_frame f;
      f = radio_for_stream(4 + rng.below(4), 200, 0);
      send_radio(f);
      send_radio(f.copy());
    end else send_radio(radio_for_stream(rng.below(8), traffic.random_len(60, 1514), 20_000 + rng.below(20_000)));
  end
  wait_sources();
  cycles(2_000);

  // long frames keep both egress ports busy, and each sink stops inside one of them
  for (int i = 0; i < 6; i++) begin
    send_eth(traffic.make(traffic.best_effort_spec(1_500)));
    send_radio(radio_for_stream(4 + i % 4, 1_500, 0));
  end
  stop_inside_frame(env.radio_out_monitor, env.radio_sink);
  stop_inside_frame(env.eth_out_monitor, env.eth_sink);
  cycles(10);
  abt_log::check(env.radio_out_monitor.in_frame && env.eth_out_monitor.in_frame, "both egress ports inside a frame",
                 "m_radio and m_eth open", $sformatf("m_radio %0d, m_eth %0d", env.radio_out_monitor.in_frame,
                                                     env.eth_out_monitor.in_frame));

  // fill hold and both buffers
  latest_due_ns = 0;
  for (int i = 0; i < 60; i++) begin
    longint due_ns;
    pace_radio();
    send_eth(traffic.make(i % 2 ? traffic.stream_spec(rng.below(8), traffic.random_len(60, 1514)) :
                          traffic.best_effort_spec(traffic.random_len(60, 1514))));
    due_ns = 60_000 + rng.below(140_000);
    if (due_ns > latest_due_ns) latest_due_ns = due_ns;
    send_radio(radio_for_stream(i % 4 == 0 ? 4 + rng.below(4) : rng.below(4), traffic.random_len(60, 1514), due_ns));
  end
  wait_sources();
  cycles(1_000);

  env.read(RegE2rFreeCells, free_e2r);
  env.read(RegR2eFreeCells, free_r2e);
  held_pending = 0;
  foreach (env.r2e.held[i])
    if (env.r2e.held[i].fate == FateSend &&
        abt_time_diff_ns(env.r2e.held[i].release_sched, env.tmon.sched(env.tmon.now)) > 20_000)
      held_pending++;
  abt_log::figure("before_reset.e2r_free_cells", $sformatf("%0d", free_e2r));
  abt_log::figure("before_reset.r2e_free_cells", $sformatf("%0d", free_r2e));
  abt_log::figure("before_reset.held_frames", $sformatf("%0d", held_pending));
  abt_log::figure("before_reset.frames_waiting", $sformatf("%0d", pending_send()));
  abt_log::check(free_e2r < Cells - 40 && free_r2e < Cells - 40, "cells in use before the reset",
                 "more than 40 in each buffer", $sformatf("%0d and %0d free", free_e2r, free_r2e));
  abt_log::check(held_pending >= 10, "held frames due 20 us or more after the reset", "at least 10",
                 $sformatf("%0d", held_pending));
  abt_log::check(env.ctl.cb.irq === 1'b1, "irq before the reset", "1", $sformatf("%b", env.ctl.cb.irq));
  env.read(RegR2eSent, value);
  abt_log::check(value != 0, "R2E_SENT before the reset", "not 0", "0");

  // Reset. The sinks run again while rst_n is low, so that the closing frames can go out.
  time_before = now_local();
  cycle_before = ctl.cb.cycle;
  env.ctl.rst_n = 0;
  cycles(5);
  check_idle_in_reset();
  env.radio_sink.enabled = 1;
  env.eth_sink.enabled = 1;
  env.cfg.reset();
  env.e2r.reset();
  env.r2e.reset();
  env.resets++;
  radio_seq.delete();
  @(negedge ctl.clk);
  env.ctl.rst_n = 1;
  measure_init();
  cycles(1_000);
  abt_log::check(env.e2r.closing_expected == 0, "closing frame on m_radio after the reset", "seen", "missing");
  abt_log::check(env.r2e.closing_expected == 0, "abort beat on m_eth after the reset", "seen", "missing");
  check_reset_state(env, 8, "after the reset");

  // time back to where it would have been, so that stale held frames would now fall due
  eth_frames_after = env.eth_out_monitor.frame_count;
  radio_frames_after = env.radio_out_monitor.frame_count;
  align_time(time_before + abt_ns(longint'(ctl.cb.cycle - cycle_before) * longint'(ClockPs) / 1000));
  wait_ns(latest_due_ns + 30_000);
  abt_log::check(env.eth_out_monitor.frame_count == eth_frames_after, "m_eth frames after the reset", "none",
                 $sformatf("%0d", env.eth_out_monitor.frame_count - eth_frames_after));
  abt_log::check(env.radio_out_monitor.frame_count == radio_frames_after, "m_radio frames after the reset", "none",
                 $sformatf("%0d", env.radio_out_monitor.frame_count - radio_frames_after));

  // The tables are empty, so stream frames from the radio are unknown and Ethernet frames
  // of stream keys go out as stream 0xFFF with number 0
  prime_ports();
  for (int i = 0; i < 8; i++) begin
    pace_radio();
    send_eth(traffic.make(traffic.stream_spec(i, 100)));
    send_radio(radio_for_stream(i, 100, 20_000));
  end
  wait_sources();
  cycles(2_000);
  abt_log::check(env.r2e.counts.exact[DropUnknownStream] == 8, "radio stream frames after the reset",
                 "8 unknown-stream drops", $sformatf("%0d", env.r2e.counts.exact[DropUnknownStream]));

  add_streams(4, 0, 1, 7);
  add_streams(4, 4, 0, 4);
  for (int i = 0; i < 80; i++) begin
    pace_radio();
    send_eth(traffic.make(traffic.stream_spec(rng.below(8), traffic.random_len(60, 1514))));
    send_radio(radio_for_stream(rng.below(8), traffic.random_len(60, 1514), 20_000 + rng.below(40_000)));
  end
  drain(200_000);
  env.r2e.report_release(0);
  final_checks("after the reset");
endtask

// Eight frames due in the same nanosecond in one slot and eight more in the next fill the
// sorter with equal keys. Each slot's frames must leave in the order they arrived, and a
// ninth frame for the first slot is dropped as overflow.
task abt_tests::test_corner_sorter_equal();
  abt_block_env env;
  mailbox #(abt_frame) released;
  int checked;
  env = envs[0];
  bring_up();
  add_streams(2, 0, 1, 7);
  prime_ports();
  drain(20_000);
  released = env.eth_out_monitor.subscribe();
  checked = 0;
  for (int round = 0; round < 4; round++) begin
    abt_tb_time_t slot_start;
    abt_frame batch[$];
    int unsigned expected[$];
    int order[$];
    slot_start = ((now_local() + abt_ns(150_000)) >> 24) << 24;
    for (int i = 0; i < 17; i++) begin
      abt_tb_time_t release_time;
      int stream;
      stream = i % 2;
      release_time = slot_start + abt_ns(i < 8 ? 37 : i < 16 ? 256 + 37 : 37);
      radio_seq[stream] = radio_seq.exists(stream) ? radio_seq[stream] + 1 : 16'(rng.below(65536));
      batch.push_back(traffic.radio_frame(traffic.make(traffic.stream_spec(stream, 60)),
                                          release_time - (abt_tb_time_t'(env.cfg.bridge_delay) << 16), radio_seq[stream],
                                          12'(stream)));
    end

    // the two slots interleaved in a random order, the extra frame last
    for (int i = 0; i < 16; i++) order.push_back(i);
    for (int i = 15; i > 0; i--) begin
      int j;
      int t;
      j = rng.below(i + 1);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    order.push_back(16);
    foreach (order[k]) if (order[k] < 8) expected.push_back(batch[order[k]].uid);
    foreach (order[k]) if (order[k] >= 8 && order[k] < 16) expected.push_back(batch[order[k]].uid);
    foreach (order[k]) send_radio(batch[order[k]]);
    drain(200_000);

    foreach (expected[k]) begin
      abt_frame f;
      int unsigned uid;
      if (!released.try_get(f) || !abt_get_tag(f.data, f.len(), uid)) begin
        abt_log::error($sformatf("round %0d release %0d", round, k), $sformatf("uid %0d", expected[k]), "no frame");
        break;
      end
      abt_log::check(uid == expected[k], $sformatf("round %0d release %0d, equal keys in arrival order", round, k),
                     $sformatf("uid %0d", expected[k]), $sformatf("uid %0d", uid));
      checked++;
    end
    while (released.num() > 0) begin
      abt_frame f;
      void'(released.try_get(f));
      abt_log::error($sformatf("round %0d releases", round), "16", "more");
    end
  end
  abt_log::figure("equal_key_releases_checked", $sformatf("%0d", checked));
  env.r2e.report_release(0);
  abt_log::check(env.r2e.counts.exact[DropOverflow] == 4, "overflow drops by the model", "4",
                 $sformatf("%0d", env.r2e.counts.exact[DropOverflow]));
  final_checks();
endtask
