// Scoreboards of the two paths: predict from the ingress monitor, check at the egress monitor

// Ethernet to radio: parse, quotas, eight strict-priority queues, trailer
class abt_e2r_board;
  string name;
  abt_cfg cfg;
  abt_stream_monitor in_monitor;
  abt_stream_monitor out_monitor;
  mailbox #(abt_frame) in_frames;
  mailbox #(abt_frame) out_frames;
  abt_expect queues[8][$];
  abt_quota_model quota;
  abt_drop_counts counts;
  bit [15:0] next_seq[Streams];
  int closing_expected;
  int unsigned unknown_maybe;
  int unsigned maybe_dropped;
  int unsigned received;
  int unsigned checked_bytes;
  int unsigned priority_margin = 29;
  int protect_class = -1;
  longint unsigned sent_frames;
  longint unsigned jumbo_frames;
  longint unsigned recent_last_cycles[$];

  function new(string name, abt_cfg cfg, abt_stream_monitor in_monitor, abt_stream_monitor out_monitor);
    this.name = name;
    this.cfg = cfg;
    this.in_monitor = in_monitor;
    this.out_monitor = out_monitor;
    in_frames = in_monitor.subscribe();
    out_frames = out_monitor.subscribe();
    quota = new(cfg.cells);
    counts = new();
    reset();
  endfunction

  // Everything inside the block is lost at a reset, and the counters restart
  function void reset();
    foreach (queues[c]) queues[c] = {};
    foreach (next_seq[i]) next_seq[i] = 0;
    quota.set(cfg.e2r_reserve, cfg.e2r_shared_limit);
    foreach (quota.used[c]) quota.used[c] = 0;
    counts.clear();
    closing_expected = 1;
    maybe_dropped = 0;
    recent_last_cycles = {};
  endfunction

  function void predict(abt_frame f);
    abt_expect e;
    abt_header h;
    e = new();
    e.data = f.data;
    e.len = f.len();
    e.ingress = f.stamp;
    e.commit_cycle = f.last_cycle;
    e.commit_ps = f.last_ps;
    if (!abt_get_tag(f.data, e.len, e.uid)) e.uid = 0;
    if (f.startup) begin
      counts.exact[DropStartup]++;
      abt_cover::hit("e2r_drop_DropStartup");
      return;
    end
    abt_cover::hit({"e2r_length_", abt_cover::length_bin(e.len)});
    h = new(f.data, e.len);
    e.fate = FateDrop;
    if (f.error) e.drop = DropMacError;
    else if (e.len < int'(MinLen)) e.drop = DropRunt;
    else if (h.implied_len > e.len) e.drop = DropEarlyLast;
    else if (e.len > int'(cfg.e2r_max_len_at(f.first_cycle))) e.drop = DropOversize;
    else e.fate = FateSend;
    if (e.fate == FateDrop) begin
      counts.exact[e.drop]++;
      abt_cover::hit({"e2r_drop_", e.drop.name()});
      return;
    end

    e.stream = StreamNone;
    e.tclass = h.vlan ? cfg.e2r_pcp_class[h.pcp] : cfg.e2r_default_class;
    // the stream table is compared in the cycle that ends two edges after beat 1
    for (int i = 0; i < int'(cfg.streams); i++) begin
      abt_stream_entry_t t;
      t = cfg.entry_at(0, i, f.second_cycle + 2);
      if (t.valid && t.da == h.da && t.vlan == h.vlan && (!h.vlan || t.vid == h.vid)) begin
        e.stream = i;
        e.tclass = t.tclass;
        break;
      end
    end
    e.cells = abt_cells_of(e.len);
    e.fate = quota.admit(e.tclass, e.cells);
    e.drop = DropNoBuffer;
    e.maybe_drop = DropNoBuffer;
    quota.take(e.tclass, e.cells);
    if (e.len > 1518) jumbo_frames++;
    abt_cover::hit($sformatf("e2r_class_%0d", e.tclass));
    if (h.sync) abt_cover::hit(h.vlan ? "e2r_sync_tagged" : "e2r_sync_untagged");
    queues[e.tclass].push_back(e);
  endfunction

  function void refused(abt_expect e);
    if (e.tclass == protect_class)
      abt_log::error($sformatf("%s uid %0d of scheduled class %0d", name, e.uid, e.tclass), "sent", "refused by the quota");
  endfunction

  function void retire(abt_expect e);
    quota.give(e.tclass, e.cells);
  endfunction

  function void check(abt_frame f);
    abt_trailer t;
    int unsigned uid;
    int inner;
    abt_expect e;
    int c;
    bit found;

    received++;
    if (closing_expected > 0) begin
      bit zero;
      zero = f.len() >= 16;
      for (int i = f.len() - 16; i < f.len() && zero; i++) if (f.data[i] != 0) zero = 0;
      if (f.len() >= 16 && zero) begin
        closing_expected--;
        return;
      end
      abt_log::error($sformatf("%s first frame after initialization", name), "16 zero bytes at its end",
                     $sformatf("%0d bytes ending %s", f.len(), abt_hex(f.data, f.len() - 16, 16)));
      closing_expected = 0;
    end

    inner = f.len() - 16;
    if (inner < 8 || !abt_get_tag(f.data, inner, uid)) begin
      abt_log::error($sformatf("%s m_radio frame of %0d bytes", name, f.len()), "a tagged frame and trailer",
                     abt_hex(f.data, 0, 32));
      return;
    end

    found = 0;
    foreach (queues[k]) begin
      foreach (queues[k][i]) begin
        if (queues[k][i].uid == uid) begin
          c = k;
          found = 1;
          break;
        end
      end
      if (found) break;
    end
    if (!found) begin
      abt_log::error($sformatf("%s m_radio frame uid %0d", name, uid), "a frame the model admitted", "unknown frame");
      return;
    end

    while (queues[c].size() > 0 && queues[c][0].uid != uid && queues[c][0].fate == FateMaybe) begin
      refused(queues[c][0]);
      retire(queues[c][0]);
      void'(queues[c].pop_front());
      maybe_dropped++;
      abt_cover::hit("e2r_drop_DropNoBuffer");
    end
    e = queues[c][0];
    if (e.uid != uid) begin
      abt_log::error($sformatf("%s class %0d order", name, c), $sformatf("uid %0d", e.uid), $sformatf("uid %0d", uid));
      foreach (queues[c][i]) if (queues[c][i].uid == uid) begin
        e = queues[c][i];
        queues[c].delete(i);
        break;
      end
    end else void'(queues[c].pop_front());
    retire(e);

    // Strict priority. A frame follows at most four frames selected earlier, so it was
    // selected after the one four places earlier had left; a higher class whose tlast came
    // more than the interface's 29 cycles before that must not be overtaken.
    if (recent_last_cycles.size() >= 4) begin
      longint unsigned selected_after;
      selected_after = recent_last_cycles[recent_last_cycles.size() - 4];
      for (int k = c + 1; k < 8; k++) begin
        foreach (queues[k][i]) begin
          if (queues[k][i].fate == FateSend && queues[k][i].commit_cycle + priority_margin < selected_after) begin
            abt_log::error($sformatf("%s strict priority at uid %0d class %0d", name, uid, c),
                           $sformatf("class %0d uid %0d first", k, queues[k][i].uid), "lower class sent");
            break;
          end
        end
      end
    end
    recent_last_cycles.push_back(f.last_cycle);
    if (recent_last_cycles.size() > 4) void'(recent_last_cycles.pop_front());

    if (f.len() != e.len + 16) begin
      abt_log::error($sformatf("%s uid %0d length", name, uid), $sformatf("%0d", e.len + 16), $sformatf("%0d", f.len()));
      return;
    end
    for (int i = 0; i < e.len; i++) begin
      if (f.data[i] != e.data[i]) begin
        abt_log::error($sformatf("%s uid %0d byte %0d", name, uid, i), $sformatf("%02x", e.data[i]),
                       $sformatf("%02x", f.data[i]));
        break;
      end
    end
    checked_bytes += e.len;

    t = new();
    if (!t.parse(f.data)) abt_log::error($sformatf("%s uid %0d trailer CRC", name, uid),
                                         $sformatf("%04x", abt_crc16(f.data, inner, 14)), $sformatf("%04x", t.crc));
    abt_log::check(t.ingress == e.ingress, $sformatf("%s uid %0d trailer ingress time", name, uid),
                   abt_time_str(e.ingress), abt_time_str(t.ingress));
    abt_log::check(t.stream == e.stream, $sformatf("%s uid %0d trailer stream", name, uid),
                   $sformatf("%03x", e.stream), $sformatf("%03x", t.stream));
    abt_log::check(t.version == 1, $sformatf("%s uid %0d trailer version", name, uid), "1", $sformatf("%0d", t.version));
    if (e.stream != StreamNone) begin
      abt_log::check(t.seq == next_seq[e.stream], $sformatf("%s uid %0d stream %0d sequence", name, uid, e.stream),
                     $sformatf("%0d", next_seq[e.stream]), $sformatf("%0d", t.seq));
      next_seq[e.stream] = t.seq + 1;
    end else begin
      abt_log::check(t.seq == 0, $sformatf("%s uid %0d sequence of stream 0xFFF", name, uid), "0",
                     $sformatf("%0d", t.seq));
    end
    counts.sent++;
    sent_frames++;
  endfunction

  task watch_input();
    abt_frame f;
    forever begin
      in_frames.get(f);
      predict(f);
    end
  endtask

  task watch_output();
    abt_frame f;
    forever begin
      out_frames.get(f);
      check(f);
    end
  endtask

  task run();
    fork
      watch_input();
      watch_output();
    join_none
  endtask

  // After a drain, frames still expected are lost unless the quota could refuse them
  function int unsigned finish();
    int unsigned lost;
    lost = 0;
    foreach (queues[c]) begin
      foreach (queues[c][i]) begin
        if (queues[c][i].fate == FateMaybe) begin
          refused(queues[c][i]);
          maybe_dropped++;
        end else begin
          lost++;
          if (lost <= 10) abt_log::error($sformatf("%s uid %0d class %0d", name, queues[c][i].uid, c), "sent to m_radio",
                                         "never seen");
        end
      end
      queues[c] = {};
    end
    if (lost > 10) abt_log::error($sformatf("%s frames lost", name), "0", $sformatf("%0d", lost));
    foreach (quota.used[c]) quota.used[c] = 0;
    counts.maybe[DropNoBuffer] = maybe_dropped;
    return lost;
  endfunction

  function int pending_send();
    int n;
    n = 0;
    foreach (queues[c]) foreach (queues[c][i]) if (queues[c][i].fate == FateSend) n++;
    return n;
  endfunction
endclass

// Radio to Ethernet: trailer checks, sequence window, hold, gated egress and Sync correction
class abt_r2e_board;
  string name;
  abt_cfg cfg;
  abt_time_monitor tmon;
  abt_stream_monitor in_monitor;
  abt_stream_monitor out_monitor;
  mailbox #(abt_frame) in_frames;
  mailbox #(abt_frame) out_frames;
  abt_stream_sink out_sink;
  abt_seq_model seq;
  abt_hold_model hold;
  abt_quota_model quota;
  abt_drop_counts counts;
  abt_expect queues[8][$];
  abt_expect held[$];
  abt_tb_time_t last_release[int];
  longint unsigned last_release_cycle[int];
  abt_tb_time_t last_release_sched[int];
  longint unsigned arrived_after_later_frame;
  int closing_expected;
  int unsigned maybe_unseen[DropReasons];
  int unsigned gate_alternatives;
  longint unsigned late_releases;
  longint unsigned late_release_maybe;
  int unsigned stream_maybe;

  // release measurements
  longint unsigned released;
  longint unsigned idle_released;
  longint unsigned idle_on_time;
  longint unsigned busy_released;
  longint unsigned stepped_released;
  longint unsigned short_lead_released;
  longint max_late_cycles;
  longint max_short_lead_cycles;
  longint max_idle_late_cycles;
  longint max_held_ns;
  longint unsigned held_violations;
  int unsigned misses_printed;
  longint unsigned prev_first_ps;
  longint unsigned prev_last_ps;
  int prev_len = -1;
  bit prev_held;
  abt_tb_time_t prev_release_sched;
  longint unsigned queued_released;
  longint max_queued_cycles;
  longint unsigned sync_checked;
  abt_pcap_writer sync_pcap;
  int sync_expect_fd;
  int unsigned sync_index;
  longint late_limit_cycles;
  abt_gate_model gates;
  longint unsigned gated_released;
  int protect_class = -1;
  longint unsigned protect_sent;
  longint unsigned stream_refused;

  // stricter checks of the time-step tests
  bit step_checks;
  longint step_burst_ns = 60_000;
  longint step_release_cycles = 12_000;
  longint sweep_cycles = 9_000;
  abt_expect last_class_release[int];
  longint unsigned last_class_release_cycle[int];
  longint unsigned out_first_cycle[$];
  longint unsigned out_wire_ps[$];
  longint unsigned step_alternatives;
  longint unsigned overtaken_released;
  longint max_overtaken_wait;
  longint unsigned class_order_checked;

  function new(string name, abt_cfg cfg, abt_time_monitor tmon, abt_stream_monitor in_monitor,
               abt_stream_monitor out_monitor, abt_stream_sink out_sink);
    this.name = name;
    this.cfg = cfg;
    this.tmon = tmon;
    this.in_monitor = in_monitor;
    this.out_monitor = out_monitor;
    in_frames = in_monitor.subscribe();
    out_frames = out_monitor.subscribe();
    this.out_sink = out_sink;
    seq = new(cfg);
    hold = new(cfg, tmon);
    quota = new(cfg.cells);
    counts = new();
    late_limit_cycles = (longint'(MaxLenLimit + 24) * 800 + 2777) / 2778 + 2;
    reset();
  endfunction

  function void reset();
    foreach (queues[c]) queues[c] = {};
    held = {};
    last_release.delete();
    last_release_cycle.delete();
    last_release_sched.delete();
    seq.reset();
    hold.reset();
    quota.set(cfg.r2e_reserve, cfg.r2e_shared_limit);
    foreach (quota.used[c]) quota.used[c] = 0;
    counts.clear();
    foreach (maybe_unseen[i]) maybe_unseen[i] = 0;
    gate_alternatives = 0;
    step_alternatives = 0;
    last_class_release.delete();
    last_class_release_cycle.delete();
    out_first_cycle = {};
    out_wire_ps = {};
    closing_expected = 1;
    late_releases = 0;
    late_release_maybe = 0;
    stream_refused = 0;
    prev_len = -1;
    prev_held = 0;
  endfunction

  function void open_sync_log(string base);
    sync_pcap = new();
    if (!sync_pcap.open({base, ".pcap"})) abt_log::error({name, " Sync pcap"}, {base, ".pcap opened"}, "open failed");
    sync_expect_fd = $fopen({base, ".expect"}, "w");
    if (sync_expect_fd == 0) abt_log::error({name, " Sync expectations"}, {base, ".expect opened"}, "open failed");
  endfunction

  function void close_sync_log();
    if (sync_pcap != null) sync_pcap.close();
    if (sync_expect_fd != 0) $fclose(sync_expect_fd);
    sync_expect_fd = 0;
  endfunction

  function void predict(abt_frame f);
    abt_expect e;
    abt_header h;
    abt_trailer t;
    int inner;
    bit crc_ok;
    abt_tb_time_t now;
    abt_drop_e reason;
    abt_stream_entry_t attr;
    bit late;
    longint stall_ns;

    abt_log::note($sformatf("%s in: %0d bytes, cycles %0d to %0d%s", name, f.len(), f.first_cycle, f.last_cycle,
                            f.error ? ", modem error" : ""));
    if (f.startup) begin
      counts.exact[DropStartup]++;
      abt_cover::hit("r2e_drop_DropStartup");
      return;
    end
    e = new();
    inner = f.len() - 16;
    e.len = inner;
    e.commit_cycle = f.last_cycle;
    e.commit_ps = f.last_ps;
    now = tmon.sched(f.last_local);
    e.arrival_sched = now;
    e.arrival_local = f.last_local;
    e.fate = FateDrop;

    if (f.error) begin
      e.drop = DropMacError;
    end else if (inner < int'(MinLen)) begin
      e.drop = DropRunt;
    end else begin
      for (int i = 0; i < inner; i++) e.data.push_back(f.data[i]);
      h = new(e.data, inner);
      t = new();
      crc_ok = t.parse(f.data);
      if (h.implied_len > inner) e.drop = DropEarlyLast;
      else if (inner > int'(cfg.r2e_max_len_at(f.first_cycle))) e.drop = DropOversize;
      else if (!crc_ok) e.drop = DropTrailerCrc;
      else if (t.version != 1) e.drop = DropTrailerVersion;
      else if (t.stream != StreamNone) begin
        // the attribute entry is read in the cycle that ends two edges after tlast
        if (t.stream < cfg.streams) attr = cfg.entry_at(1, t.stream, f.last_cycle + 2);
        else attr = '0;
        if (!attr.valid) e.drop = DropUnknownStream;
        else e.fate = FateSend;
      end else e.fate = FateSend;
      if (e.fate == FateSend) begin
        e.stream = t.stream;
        e.seq = t.seq;
        e.ingress = t.ingress;
        e.sync = h.sync;
        e.correction_at = h.correction_at;
        if (!abt_get_tag(e.data, inner, e.uid)) e.uid = 0;
        if (t.stream == StreamNone) begin
          e.tclass = h.vlan ? cfg.r2e_pcp_class[h.pcp] : cfg.r2e_default_class;
          e.hold = 0;
        end else begin
          e.tclass = attr.tclass;
          e.hold = attr.hold;
        end
        e.cells = abt_cells_of(inner);
      end
    end
    if (e.fate == FateDrop) begin
      counts.exact[e.drop]++;
      abt_cover::hit({"r2e_drop_", e.drop.name()});
      return;
    end
    abt_cover::hit({"r2e_length_", abt_cover::length_bin(e.len)});
    abt_cover::hit($sformatf("r2e_class_%0d", e.tclass));
    if (e.sync) abt_cover::hit(e.hold ? "r2e_sync_held" : h.vlan ? "r2e_sync_tagged" : "r2e_sync_untagged");

    // quota at commit, then the sequence window, then hold
    e.fate = quota.admit(e.tclass, e.cells);
    e.maybe_drop = DropNoBuffer;
    // The window model assumes the frame was admitted; a refusal shows up as a later mismatch
    if (e.fate == FateMaybe && e.stream != StreamNone) stream_maybe++;
    if (e.stream != StreamNone) begin
      if (seq.check(e.stream, e.seq, tmon.sched_extended(now), reason) == FateDrop) begin
        counts.exact[reason]++;
        abt_cover::hit({"r2e_drop_", reason.name()});
        return;
      end
    end
    if (e.hold) begin
      abt_fate_e fate;
      bit late_maybe;
      stall_ns = step_checks ? hold_stall_ns(e) : 0;
      fate = hold.admit(e, now, stall_ns, reason, late, late_maybe);
      abt_log::note($sformatf("%s uid %0d stream %0d seq %0d: R %s S %s at %s, %s%s", name, e.uid, e.stream, e.seq,
                              abt_time_str(e.ingress + (abt_tb_time_t'(cfg.bridge_delay) << 16)),
                              abt_time_str(e.release_sched), abt_time_str(now), fate.name(),
                              fate == FateSend ? "" : {" ", reason.name()}));
      if (stall_ns > 0) abt_cover::hit("r2e_arrival_in_hold_stall");
      if (fate != FateSend && (reason == DropOverflow || (e.alt_drop_valid && e.alt_drop == DropOverflow)))
        tmon.overflow_drops++;
      if (fate == FateDrop) begin
        counts.exact[reason]++;
        abt_cover::hit({"r2e_drop_", reason.name()});
        return;
      end
      if (fate == FateMaybe) begin
        e.fate = FateMaybe;
        e.maybe_drop = reason;
      end
      // a frame the quota may refuse never reaches hold, so its late release is open too
      if (e.fate == FateMaybe || late_maybe) late_release_maybe++;
      else if (late) begin
        late_releases++;
        abt_cover::hit("r2e_late_release");
      end
    end
    // A frame too long for its class's windows stays queued until it is either seen or,
    // unseen at the end, counted; gate_drop marks the frames no list can let through
    if (gates != null) begin
      bit certain;
      if (gates.window_fate(e.tclass, e.len, certain) == FateMaybe) gate_may_drop(e, certain);
    end
    if (e.hold) held.push_back(e);
    else queues[e.tclass].push_back(e);
    quota.take(e.tclass, e.cells);
  endfunction

  // How long a frame arriving now may wait in hold's admission before it is judged. Steps
  // are applied one at a time with the loader caught up, so each is taken on its own. A step
  // under a turn is walked at 3 cycles a slot, and a frame a turn or more ahead of the
  // loader waits for the walk. A larger step is swept, and frames judged meanwhile join the
  // sweep queue, except one beyond a turn of the restart slot, which waits for the sweep.
  function longint hold_stall_ns(abt_expect e);
    longint unsigned stall_end;
    stall_end = 0;
    foreach (tmon.jump_cycle[i]) begin
      longint size_ns;
      longint unsigned at;
      longint unsigned wait_end;
      at = tmon.jump_cycle[i];
      if (at > e.commit_cycle) break;
      size_ns = abt_time_diff_ns(tmon.jump_to[i], tmon.jump_from[i]);
      wait_end = 0;
      if (size_ns <= cfg.turn_ns() + longint'(SlotNs)) begin
        if (size_ns + longint'(cfg.max_hold) >= cfg.turn_ns()) wait_end = at + 3 * longint'(size_ns / SlotNs) + 3_000;
      end else if (longint'(cfg.max_hold) + longint'(cfg.late_tolerance) + sweep_cycles * longint'(ClockPs) / 1000 +
                   2 * longint'(SlotNs) >= cfg.turn_ns())
        wait_end = at + 2 * sweep_cycles;
      if (wait_end > stall_end) stall_end = wait_end;
    end
    return stall_end > e.commit_cycle ? longint'(stall_end - e.commit_cycle) * longint'(ClockPs) / 1000 : 0;
  endfunction

  function void gate_may_drop(abt_expect e, bit certain);
    if (e.fate == FateSend) begin
      e.fate = FateMaybe;
      e.maybe_drop = DropGateWindow;
      e.gate_drop = certain;
    end else if (e.maybe_drop != DropGateWindow) e.gate_maybe = 1;
  endfunction

  function void unseen(abt_expect e);
    if (e.maybe_drop == DropGateWindow) begin
      abt_cover::hit(GateCoverDrop);
      abt_cover::hit("r2e_drop_DropGateWindow");
    end
    if (e.maybe_drop == DropNoBuffer) abt_cover::hit("r2e_drop_DropNoBuffer");
    if (e.gate_drop) counts.exact[DropGateWindow]++;
    else maybe_unseen[e.maybe_drop]++;
    if (e.gate_maybe) gate_alternatives++;
    // judged on either side of a step, a frame can fall to either of two reasons
    if (e.alt_drop_valid) begin
      maybe_unseen[e.alt_drop]++;
      step_alternatives++;
    end
  endfunction

  // A list that software requested or enabled: queued frames too long for it may now be dropped
  function void gate_list_changed(abt_gate_list list);
    abt_expect waiting[$];
    foreach (queues[c]) foreach (queues[c][i]) waiting.push_back(queues[c][i]);
    foreach (held[i]) waiting.push_back(held[i]);
    foreach (waiting[i]) begin
      abt_expect e;
      bit fails;
      e = waiting[i];
      fails = list != null && abt_gate_model::too_long(list, e.tclass, e.len);
      if (e.gate_drop && !fails) e.gate_drop = 0;
      if (fails) gate_may_drop(e, 0);
    end
  endfunction

  function abt_expect take_expect(int unsigned uid, output bit from_held);
    from_held = 0;
    foreach (held[i]) if (held[i].uid == uid) begin
      abt_expect e;
      e = held[i];
      held.delete(i);
      from_held = 1;
      return e;
    end
    foreach (queues[c]) begin
      foreach (queues[c][i]) if (queues[c][i].uid == uid) begin
        abt_expect e;
        while (queues[c][0].uid != uid && queues[c][0].fate == FateMaybe) begin
          if (c == protect_class && queues[c][0].maybe_drop == DropNoBuffer)
            abt_log::error($sformatf("%s uid %0d of scheduled class %0d", name, queues[c][0].uid, c), "sent",
                           "refused by the quota");
          unseen(queues[c][0]);
          quota.give(c, queues[c][0].cells);
          void'(queues[c].pop_front());
        end
        e = queues[c][0];
        if (e.uid != uid) begin
          abt_log::error($sformatf("%s class %0d order", name, c), $sformatf("uid %0d", e.uid), $sformatf("uid %0d", uid));
          foreach (queues[c][j]) if (queues[c][j].uid == uid) begin
            e = queues[c][j];
            queues[c].delete(j);
            break;
          end
        end else void'(queues[c].pop_front());
        return e;
      end
    end
    return null;
  endfunction

  // Schedule time from origin to the frame's first beat. Forward steps taken after origin
  // are left out, so that a frame due just before a step and sent just after it is late by
  // cycles, not by the step.
  function longint sched_elapsed(abt_tb_time_t origin, abt_frame f);
    longint units;
    units = abt_time_diff(f.first_sched, origin);
    foreach (tmon.jump_cycle[i])
      if (tmon.jump_cycle[i] <= f.first_cycle && abt_time_diff(tmon.jump_from[i], origin) >= 0)
        units -= abt_time_diff(tmon.jump_to[i], tmon.jump_from[i]) - longint'(tmon.increment);
    return units;
  endfunction

  function void check_release(abt_expect e, abt_frame f);
    longint late_units;
    longint late_cycles;
    longint unsigned release_ps;
    longint unsigned wire_free_ps;
    longint lead_units;
    bit late_admitted;
    bit idle;
    bit queued;
    longint queued_cycles;
    longint incr_units;

    incr_units = longint'(cfg.increment >> 16);
    lead_units = abt_time_diff(e.release_sched, e.arrival_sched);
    late_admitted = lead_units < 0;
    if (late_admitted) begin
      // already due on arrival: it leaves after the block's own latency, measured from arrival
      abt_cover::hit("release_due_on_arrival");
      late_units = sched_elapsed(e.arrival_sched, f);
    end else late_units = sched_elapsed(e.release_sched, f);

    // S passed over by a forward step: due from the step on, in time order. Frames due within
    // one step size after it queue behind that burst, so they are exempt from the bound too.
    // With step_checks that span ends 60 us after the step, whatever the step's size.
    foreach (tmon.jump_cycle[i]) begin
      abt_tb_time_t exempt_to;
      exempt_to = tmon.jump_to[i] + (tmon.jump_to[i] - tmon.jump_from[i]);
      if (step_checks && abt_time_diff(exempt_to, tmon.jump_to[i] + abt_ns(step_burst_ns)) > 0)
        exempt_to = tmon.jump_to[i] + abt_ns(step_burst_ns);
      if (tmon.jump_cycle[i] <= f.first_cycle && abt_time_diff(e.release_sched, tmon.jump_from[i]) > 0 &&
          abt_time_diff(e.release_sched, exempt_to) <= 0) begin
        stepped_released++;
        abt_cover::hit("release_after_forward_step");
        if (step_checks) check_overtaken(e, f, i);
        check_order_and_hold(e, f);
        return;
      end
    end

    if (late_units < 0) begin
      abt_log::error($sformatf("%s uid %0d stream %0d release", name, e.uid, e.stream),
                     $sformatf("not before %s", abt_time_str(e.release_sched)),
                     $sformatf("first beat at schedule time %s", abt_time_str(f.first_sched)));
      late_cycles = -1;
    end else late_cycles = late_units / incr_units;

    // The release target holds on an open gate; a class whose gate closes waits for its window
    if (gates != null && gates.gated_at(e.tclass, e.release_sched, f.first_cycle, e.len)) begin
      gated_released++;
      abt_cover::hit("release_gated_class");
      check_order_and_hold(e, f);
      return;
    end

    release_ps = f.first_ps - longint'((late_units * 1000) >>> 16);
    // The sink's wire schedule starts no later than the first handshake, so this end of the
    // wire is never early, and tready is high from the first edge at or after it
    wire_free_ps = prev_len < 0 ? 0 : prev_first_ps + out_sink.wire_ps(prev_len + 24);
    idle = release_ps >= wire_free_ps && release_ps > prev_last_ps + ClockPs &&
           out_sink.stall_per_million == 0 && out_sink.enabled;

    // Held frames due close together leave one after another in S order, so a frame still on
    // the wire ahead of this one that was itself held and due no later has its delay measured
    // from the instant the wire is free again
    queued = prev_len >= 0 && prev_held && abt_time_diff(prev_release_sched, e.release_sched) <= 0 &&
             wire_free_ps > release_ps;
    queued_cycles = queued ? longint'(f.first_ps - wire_free_ps) / longint'(ClockPs) : 0;

    // frames that reach hold less than 2 us before S are not held long enough to be staged in time
    if (late_admitted || lead_units < 64'sd2000 * 65536) begin
      short_lead_released++;
      idle = 0;
    end
    released++;
    abt_cover::hit(idle ? "release_idle_port" : "release_busy_or_short_lead");
    if (idle) begin
      idle_released++;
      if (late_cycles <= 2) idle_on_time++;
      else if (misses_printed < 20) begin
        misses_printed++;
        $display("MISS %s uid %0d stream %0d: first beat %0d cycles after release (schedule time %s)", name, e.uid,
                 e.stream, late_cycles, abt_time_str(e.release_sched));
      end
      if (late_cycles > max_idle_late_cycles) max_idle_late_cycles = late_cycles;
    end else busy_released++;
    // The bound holds for frames that arrive in time. Frames that arrive within 2 us of S or
    // after it can bunch up behind each other, so their delay is only reported.
    if (late_admitted || lead_units < 64'sd2000 * 65536) begin
      if (late_cycles > max_short_lead_cycles) max_short_lead_cycles = late_cycles;
    end else if (queued) begin
      queued_released++;
      abt_cover::hit("release_behind_held_frame");
      if (queued_cycles > max_queued_cycles) max_queued_cycles = queued_cycles;
      if (queued_cycles > late_limit_cycles)
        abt_log::error($sformatf("%s uid %0d stream %0d release delay behind held frames", name, e.uid, e.stream),
                       $sformatf("at most %0d cycles after the wire is free", late_limit_cycles),
                       $sformatf("%0d cycles", queued_cycles));
    end else if (late_cycles > late_limit_cycles)
      abt_log::error($sformatf("%s uid %0d stream %0d release delay", name, e.uid, e.stream),
                     $sformatf("at most %0d cycles", late_limit_cycles), $sformatf("%0d cycles", late_cycles));
    if (late_cycles > max_late_cycles && !(late_admitted || lead_units < 64'sd2000 * 65536) && !queued)
      max_late_cycles = late_cycles;

    check_order_and_hold(e, f);
  endfunction

  // A frame whose S a forward step passed over leaves at once: within step_release_cycles of
  // the last of a run of steps that close together, plus the wire time of the frames that
  // left m_eth since the step. One whose S lies after the step keeps its time.
  function void check_overtaken(abt_expect e, abt_frame f, int step);
    int last;
    longint unsigned backlog_ps;
    longint backlog_cycles;
    longint unsigned deadline;
    longint wait_cycles;
    if (abt_time_diff(e.release_sched, tmon.jump_to[step]) > 0) begin
      if (abt_time_diff(f.first_sched, e.release_sched) < 0)
        abt_log::error($sformatf("%s uid %0d stream %0d release after a step", name, e.uid, e.stream),
                       $sformatf("not before %s", abt_time_str(e.release_sched)),
                       $sformatf("first beat at schedule time %s", abt_time_str(f.first_sched)));
      return;
    end
    if (e.steps_seen > step) return;
    last = step;
    while (last + 1 < tmon.jump_cycle.size() && tmon.jump_cycle[last+1] <= f.first_cycle &&
           tmon.jump_cycle[last+1] - tmon.jump_cycle[last] <= step_release_cycles)
      last++;
    backlog_ps = 0;
    foreach (out_first_cycle[i])
      if (out_first_cycle[i] >= tmon.jump_cycle[step] && out_first_cycle[i] < f.first_cycle) backlog_ps += out_wire_ps[i];
    backlog_cycles = longint'(backlog_ps / ClockPs);
    deadline = tmon.jump_cycle[last] + step_release_cycles;
    wait_cycles = longint'(f.first_cycle - tmon.jump_cycle[step]) - backlog_cycles;
    overtaken_released++;
    if (wait_cycles > max_overtaken_wait) max_overtaken_wait = wait_cycles;
    if (longint'(f.first_cycle) - backlog_cycles > longint'(deadline))
      abt_log::error($sformatf("%s uid %0d stream %0d, S %s passed over by step %0d", name, e.uid, e.stream,
                               abt_time_str(e.release_sched), step + 1),
                     $sformatf("first beat by cycle %0d, %0d cycles after the step, frames ahead on the wire left out",
                               deadline, deadline - tmon.jump_cycle[step]),
                     $sformatf("%0d cycles", wait_cycles));
  endfunction

  // Held frames of one class share an egate queue, so they leave in S order across streams
  function void check_class_order(abt_expect e, abt_frame f);
    int c;
    abt_expect previous;
    c = e.tclass;
    if (last_class_release.exists(c)) begin
      previous = last_class_release[c];
      class_order_checked++;
      // the sorter key has whole nanoseconds, and equal keys leave in insertion order
      if (longint'(e.release_sched[79:16] - previous.release_sched[79:16]) < 0) begin
        if (abt_time_diff_ns(previous.release_sched, e.arrival_sched) > 716 &&
            e.commit_cycle + 200 < last_class_release_cycle[c]) begin
          abt_log::error($sformatf("%s class %0d time order at uid %0d stream %0d", name, c, e.uid, e.stream),
                         $sformatf("S after %s (uid %0d)", abt_time_str(previous.release_sched), previous.uid),
                         abt_time_str(e.release_sched));
        end
        return;
      end
    end
    last_class_release[c] = e;
    last_class_release_cycle[c] = f.first_cycle;
  endfunction

  function void check_order_and_hold(abt_expect e, abt_frame f);
    longint held_ns;
    held_ns = longint'(f.first_ps - e.commit_ps) / 1000;
    if (held_ns > max_held_ns) max_held_ns = held_ns;
    if (held_ns > longint'(cfg.max_hold) + longint'(SlotNs)) begin
      held_violations++;
      abt_log::error($sformatf("%s uid %0d stream %0d hold time", name, e.uid, e.stream),
                     $sformatf("at most %0d ns", cfg.max_hold + SlotNs), $sformatf("%0d ns", held_ns));
    end

    // Order within a stream. A frame that reaches hold only after a frame with a later
    // release time has left (possible within LATE_TOLERANCE) cannot be put back in order.
    // Frames due in the same nanosecond leave in the order hold took them.
    if (last_release.exists(e.stream) && abt_time_diff(e.ingress, last_release[e.stream]) < 0 &&
        e.release_sched[79:16] != last_release_sched[e.stream][79:16]) begin
      // Hold hands a frame to egate before its S, and egate queues it, so an earlier frame
      // is in time only if it arrived well before the later one's S: 200 cycles (556 ns)
      // for its way to egate plus egate's 160 ns commit lead.
      if (abt_time_diff_ns(last_release_sched[e.stream], e.arrival_sched) > 716 &&
          e.commit_cycle + 200 < last_release_cycle[e.stream]) begin
        abt_log::error($sformatf("%s stream %0d order at uid %0d", name, e.stream, e.uid),
                       $sformatf("ingress after %s", abt_time_str(last_release[e.stream])), abt_time_str(e.ingress));
      end else begin
        arrived_after_later_frame++;
        abt_cover::hit("release_after_a_later_frame_left");
      end
    end
    if (!last_release.exists(e.stream) || abt_time_diff(e.ingress, last_release[e.stream]) > 0) begin
      last_release[e.stream] = e.ingress;
      last_release_cycle[e.stream] = f.first_cycle;
      last_release_sched[e.stream] = e.release_sched;
    end
    if (step_checks) check_class_order(e, f);
  endfunction

  function void check_content(abt_expect e, abt_frame f);
    abt_bytes_t expected;
    expected = e.data;
    if (e.sync) begin
      bit [63:0] correction;
      abt_tb_time_t egress;
      correction = abt_get64(expected, e.correction_at);
      egress = f.first_local + abt_tb_time_t'(cfg.egress_latency);
      correction = correction + 64'(egress - e.ingress);
      abt_put64(expected, e.correction_at, correction);
      sync_checked++;
      if (sync_pcap != null && sync_pcap.fd != 0) begin
        sync_pcap.write(f.data, f.first_ps / 1000);
        sync_index++;
        $fwrite(sync_expect_fd, "%0d %0d %0d\n", sync_index, e.uid, $signed(correction));
      end
    end
    if (f.len() != e.len) begin
      abt_log::error($sformatf("%s uid %0d length", name, e.uid), $sformatf("%0d", e.len), $sformatf("%0d", f.len()));
      return;
    end
    for (int i = 0; i < e.len; i++) begin
      if (f.data[i] != expected[i]) begin
        abt_log::error($sformatf("%s uid %0d byte %0d%s", name, e.uid, i, e.sync ? " (Sync)" : ""),
                       $sformatf("%02x (%s)", expected[i], abt_hex(expected, i & ~7, 8)),
                       $sformatf("%02x (%s)", f.data[i], abt_hex(f.data, i & ~7, 8)));
        break;
      end
    end
  endfunction

  function void check(abt_frame f);
    int unsigned uid;
    abt_expect e;
    bit from_held;

    abt_log::note($sformatf("%s out: %0d bytes, cycles %0d to %0d%s, uid %0d", name, f.len(), f.first_cycle,
                            f.last_cycle, f.abort ? ", abort" : "",
                            f.len() >= 8 ? {f.data[f.len()-4], f.data[f.len()-3], f.data[f.len()-2], f.data[f.len()-1]} : 0));
    if (f.abort) begin
      if (closing_expected > 0) closing_expected--;
      else abt_log::error($sformatf("%s m_eth abort", name), "no abort outside start-up", "abort beat");
      return;
    end
    if (closing_expected > 0) begin
      abt_log::error($sformatf("%s first m_eth frame after initialization", name), "an abort beat",
                     $sformatf("a frame of %0d bytes", f.len()));
      closing_expected = 0;
    end
    if (!abt_get_tag(f.data, f.len(), uid)) begin
      abt_log::error($sformatf("%s m_eth frame of %0d bytes", name, f.len()), "a tagged frame", abt_hex(f.data, 0, 32));
      return;
    end
    e = take_expect(uid, from_held);
    if (e == null) begin
      abt_log::error($sformatf("%s m_eth frame uid %0d", name, uid), "a frame the model admitted", "unknown frame");
      return;
    end
    quota.give(e.tclass, e.cells);
    if (int'(e.tclass) == protect_class) protect_sent++;
    if (e.gate_drop)
      abt_log::error($sformatf("%s uid %0d class %0d, %0d bytes", name, e.uid, e.tclass, e.len),
                     "dropped as too long for every window of its class", "sent");
    if (e.must_drop)
      abt_log::error($sformatf("%s uid %0d stream %0d", name, e.uid, e.stream),
                     $sformatf("dropped as %s or %s", e.maybe_drop.name(), e.alt_drop.name()), "sent");
    check_content(e, f);
    if (gates != null) gates.check_frame(e, f);
    if (step_checks) begin
      out_first_cycle.push_back(f.first_cycle);
      out_wire_ps.push_back(out_sink.wire_ps(f.len() + 24));
    end
    if (e.hold) check_release(e, f);
    prev_held = e.hold;
    prev_release_sched = e.release_sched;
    prev_first_ps = f.first_ps;
    prev_last_ps = f.last_ps;
    prev_len = f.len();
    counts.sent++;
  endfunction

  // The attribute entry is read two edges after tlast, and a table write taken on the edge
  // after tlast must be in the write history before the prediction looks it up
  task watch_input();
    abt_frame f;
    forever begin
      in_frames.get(f);
      while (tmon.ctl.cb.cycle < f.last_cycle + 2) @(tmon.ctl.cb);
      predict(f);
    end
  endtask

  task watch_output();
    abt_frame f;
    forever begin
      out_frames.get(f);
      check(f);
    end
  endtask

  task run();
    fork
      watch_input();
      watch_output();
    join_none
  endtask

  function int unsigned finish();
    int unsigned lost;
    lost = 0;
    foreach (queues[c]) begin
      foreach (queues[c][i]) begin
        if (queues[c][i].fate == FateMaybe) unseen(queues[c][i]);
        else begin
          lost++;
          if (lost <= 10) abt_log::error($sformatf("%s uid %0d class %0d", name, queues[c][i].uid, c), "sent to m_eth",
                                         "never seen");
        end
      end
      queues[c] = {};
    end
    foreach (held[i]) begin
      if (held[i].fate == FateMaybe && int'(held[i].tclass) == protect_class && held[i].maybe_drop == DropNoBuffer)
        abt_log::error($sformatf("%s held uid %0d of scheduled class %0d", name, held[i].uid, protect_class), "sent",
                       "refused by the quota");
      if (held[i].fate == FateMaybe &&
          (held[i].maybe_drop == DropNoBuffer || (held[i].alt_drop_valid && held[i].alt_drop == DropNoBuffer)))
        stream_refused++;
      if (held[i].fate == FateMaybe) unseen(held[i]);
      else begin
        lost++;
        if (lost <= 10) abt_log::error($sformatf("%s held uid %0d stream %0d", name, held[i].uid, held[i].stream),
                                       "released to m_eth", "never seen");
      end
    end
    held = {};
    if (lost > 10) abt_log::error($sformatf("%s frames lost", name), "0", $sformatf("%0d", lost));
    foreach (quota.used[c]) quota.used[c] = 0;
    foreach (maybe_unseen[i]) counts.maybe[i] = maybe_unseen[i];
    counts.maybe[DropGateWindow] += gate_alternatives;
    counts.alternatives = gate_alternatives + step_alternatives;
    return lost;
  endfunction

  // A held frame left open by the model whose S is still ahead. The block may have taken it,
  // and then it leaves only at S.
  function bit open_held_ahead();
    abt_tb_time_t now;
    now = tmon.sched(tmon.now);
    foreach (held[i]) if (held[i].fate == FateMaybe && abt_time_diff(held[i].release_sched, now) > 0) return 1;
    return 0;
  endfunction

  function int pending_send();
    int n;
    n = 0;
    foreach (held[i]) if (held[i].fate == FateSend) n++;
    foreach (queues[c]) foreach (queues[c][i]) if (queues[c][i].fate == FateSend) n++;
    return n;
  endfunction

  function void report_release(bit require);
    real share;
    share = idle_released == 0 ? 0.0 : real'(idle_on_time) / real'(idle_released);
    abt_log::figure($sformatf("%s.held_released", name), $sformatf("%0d", released));
    abt_log::figure($sformatf("%s.idle_port_released", name), $sformatf("%0d", idle_released));
    abt_log::figure($sformatf("%s.idle_within_2_cycles", name), $sformatf("%0d (%.4f%%)", idle_on_time, share * 100.0));
    abt_log::figure($sformatf("%s.idle_misses", name), $sformatf("%0d", idle_released - idle_on_time));
    abt_log::figure($sformatf("%s.released_after_forward_step", name), $sformatf("%0d", stepped_released));
    abt_log::figure($sformatf("%s.released_within_2us_of_arrival", name), $sformatf("%0d", short_lead_released));
    abt_log::figure($sformatf("%s.arrived_after_a_later_frame_left", name), $sformatf("%0d", arrived_after_later_frame));
    abt_log::figure($sformatf("%s.max_delay_cycles_arriving_late", name), $sformatf("%0d (from S, or from arrival when later)",
                                                                                      max_short_lead_cycles));
    abt_log::figure($sformatf("%s.max_idle_delay_cycles", name), $sformatf("%0d", max_idle_late_cycles));
    abt_log::figure($sformatf("%s.max_delay_cycles", name), $sformatf("%0d (limit %0d)", max_late_cycles,
                                                                      late_limit_cycles));
    abt_log::figure($sformatf("%s.released_behind_held_frames", name), $sformatf("%0d, at most %0d cycles after the wire was free",
                                                                                 queued_released, max_queued_cycles));
    abt_log::figure($sformatf("%s.max_held_ns", name), $sformatf("%0d (limit %0d)", max_held_ns, cfg.max_hold + SlotNs));
    if (step_checks) begin
      abt_log::figure($sformatf("%s.released_after_being_passed_over", name), $sformatf("%0d", overtaken_released));
      abt_log::figure($sformatf("%s.max_wait_cycles_after_step", name),
                      $sformatf("%0d (limit %0d, frames ahead on the wire left out)", max_overtaken_wait,
                                step_release_cycles));
      abt_log::figure($sformatf("%s.class_order_checked", name), $sformatf("%0d", class_order_checked));
    end
    // one line for the summing step of sharded runs
    $display("RELEASE COUNT %s held %0d idle %0d within_2 %0d max_idle_delay %0d max_delay %0d limit %0d", name, released,
             idle_released, idle_on_time, max_idle_late_cycles, max_late_cycles, late_limit_cycles);
    if (require) begin
      if (idle_released == 0) abt_log::error($sformatf("%s release measurement", name), "frames on an idle port", "none");
      else if (idle_on_time * 1000 < idle_released * 999)
        abt_log::error($sformatf("%s share released within 2 cycles", name), "at least 99.9%",
                       $sformatf("%.4f%%", share * 100.0));
    end
  endfunction
endclass
