// One block with its models, monitors and scoreboards, and the time source

class abt_block_env;
  string name;
  virtual abt_ctl_if ctl;
  abt_apb_master apb;
  abt_time_monitor tmon;
  abt_cfg cfg;
  abt_reg_model regs;

  abt_stream_source eth_source;
  abt_stream_monitor eth_in_monitor;
  abt_stream_source radio_source;
  abt_stream_monitor radio_in_monitor;
  abt_stream_sink radio_sink;
  abt_stream_monitor radio_out_monitor;
  abt_stream_sink eth_sink;
  abt_stream_monitor eth_out_monitor;

  abt_e2r_board e2r;
  abt_r2e_board r2e;
  abt_gate_model gates;
  int unsigned resets;
  int unsigned steps_accepted;
  int unsigned steps_refused;

  function new(string name, virtual abt_ctl_if ctl, virtual abt_apb_if apb_if, virtual abt_stream_if s_eth,
               virtual abt_stream_if m_radio, virtual abt_stream_if s_radio, virtual abt_stream_if m_eth,
               longint unsigned seed, int unsigned cells = Cells, int unsigned slots = Slots,
               int unsigned streams = Streams);
    this.name = name;
    this.ctl = ctl;
    apb = new({name, ".apb"}, apb_if);
    tmon = new({name, ".time"}, ctl);
    cfg = new(cells, slots, streams);
    regs = new(cells);

    eth_source = new({name, ".s_eth"}, s_eth, ctl, seed * 16 + 1);
    eth_source.stamp_time = 1;
    eth_in_monitor = new({name, ".s_eth"}, s_eth, ctl, tmon);
    radio_source = new({name, ".s_radio"}, s_radio, ctl, seed * 16 + 2);
    radio_in_monitor = new({name, ".s_radio"}, s_radio, ctl, tmon);
    radio_sink = new({name, ".m_radio"}, m_radio, seed * 16 + 3);
    radio_out_monitor = new({name, ".m_radio"}, m_radio, ctl, tmon);
    radio_out_monitor.join_across_reset = 1;
    radio_out_monitor.no_gaps = 1;
    eth_sink = new({name, ".m_eth"}, m_eth, seed * 16 + 4);
    eth_out_monitor = new({name, ".m_eth"}, m_eth, ctl, tmon);
    eth_out_monitor.join_across_reset = 1;
    eth_out_monitor.no_gaps = 1;
    eth_out_monitor.user_is_abort = 1;

    e2r = new({name, ".e2r"}, cfg, eth_in_monitor, radio_out_monitor);
    r2e = new({name, ".r2e"}, cfg, tmon, radio_in_monitor, eth_out_monitor, eth_sink);
    gates = new({name, ".gates"}, ctl, apb_if, tmon, eth_sink);
    gates.board = r2e;
    r2e.gates = gates;
  endfunction

  task start();
    apb.idle();
    fork
      tmon.run();
      eth_source.run();
      eth_in_monitor.run();
      radio_source.run();
      radio_in_monitor.run();
      radio_sink.run();
      radio_out_monitor.run();
      eth_sink.run();
      eth_out_monitor.run();
      gates.run();
    join_none
    e2r.run();
    r2e.run();
  endtask

  // Reset the block; the model forgets what was inside and returns to reset values
  task reset(int unsigned cycles = 4);
    ctl.rst_n = 0;
    repeat (cycles) @(ctl.cb);
    cfg.reset();
    e2r.reset();
    r2e.reset();
    tmon.sched_offset = 0;
    resets++;
    @(negedge ctl.clk);
    ctl.rst_n = 1;
  endtask

  task wait_init();
    bit [31:0] status;
    apb.read(RegStatus, status);
    abt_log::check(status[0] == 1, {name, " STATUS.INIT_DONE"}, "1", $sformatf("%0d", status[0]));
  endtask

  // Configuration that the model follows
  task write(bit [11:0] addr, bit [31:0] data);
    apb.write(addr, data);
    case (addr)
      RegBridgeDelay: cfg.bridge_delay = data;
      RegMaxHold: cfg.max_hold = data;
      RegLateTolerance: begin
        cfg.late_tolerance = data;
        tmon.late_tolerance_ns = data;
      end
      RegSlotLimit: cfg.slot_limit = data[3:0];
      RegSeqForwardLimit: cfg.seq_forward_limit = data[15:0];
      RegSeqResyncRun: cfg.seq_resync_run = data[7:0];
      RegSeqTimeout: cfg.seq_timeout = data[15:0];
      RegEgressLatency: cfg.egress_latency = data;
      RegE2rMaxLen: begin
        cfg.e2r_max_len = data[13:0];
        cfg.e2r_max_len_written.push_back(data[13:0]);
        cfg.e2r_max_len_edge.push_back(ctl.cb.cycle);
      end
      RegR2eMaxLen: begin
        cfg.r2e_max_len = data[13:0];
        cfg.r2e_max_len_written.push_back(data[13:0]);
        cfg.r2e_max_len_edge.push_back(ctl.cb.cycle);
      end
      RegE2rPcpMap: for (int p = 0; p < 8; p++) cfg.e2r_pcp_class[p] = data[4*p +: 3];
      RegR2ePcpMap: for (int p = 0; p < 8; p++) cfg.r2e_pcp_class[p] = data[4*p +: 3];
      RegE2rDefaultClass: cfg.e2r_default_class = data[2:0];
      RegR2eDefaultClass: cfg.r2e_default_class = data[2:0];
      default: begin
        if (addr >= RegE2rQuota && addr < RegE2rQuota + 32) begin
          cfg.e2r_reserve[(addr - RegE2rQuota) / 4] = data[11:0];
          cfg.e2r_shared_limit[(addr - RegE2rQuota) / 4] = data[27:16];
          e2r.quota.set(cfg.e2r_reserve, cfg.e2r_shared_limit);
        end
        if (addr >= RegR2eQuota && addr < RegR2eQuota + 32) begin
          cfg.r2e_reserve[(addr - RegR2eQuota) / 4] = data[11:0];
          cfg.r2e_shared_limit[(addr - RegR2eQuota) / 4] = data[27:16];
          r2e.quota.set(cfg.r2e_reserve, cfg.r2e_shared_limit);
        end
      end
    endcase
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  task table_write(bit radio, int index, abt_stream_entry_t entry);
    bit [11:0] base;
    base = radio ? RegR2eTable : RegE2rTable;
    apb.write(base + TableDaLo, entry.da[31:0]);
    apb.write(base + TableDaHi, {16'h0, entry.da[47:32]});
    apb.write(base + TableAttr, {entry.valid, 6'h0, entry.hold, 5'h0, entry.tclass, 3'h0, entry.vlan, entry.vid});
    apb.write(base + TableCtrl, TableWrite | 32'(index));
    cfg.record_write(radio, index, entry, ctl.cb.cycle);
  endtask

  // A stream known at both ends: the Ethernet key and the radio attributes
  task add_stream(int index, bit [47:0] da, bit vlan, bit [11:0] vid, bit [2:0] tclass, bit hold);
    abt_stream_entry_t entry;
    entry = '0;
    entry.valid = 1;
    entry.hold = hold;
    entry.tclass = tclass;
    entry.vlan = vlan;
    entry.vid = vid;
    entry.da = da;
    table_write(0, index, entry);
    table_write(1, index, entry);
  endtask

  task wait_tbase_idle();
    bit [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb.read(RegStatus, status);
      polls++;
    end while (status[1] && polls < 5000);
    abt_log::check(!status[1], {name, " STATUS.TBASE_BUSY"}, "0 within 5,000 reads", "still 1");
  endtask

  task write_time(bit [11:0] base, abt_tb_time_t value);
    apb.write(base, {16'h0, value[15:0]});
    apb.write(base + 4, value[47:16]);
    apb.write(base + 8, value[79:48]);
  endtask

  task set_increment(bit [39:0] increment);
    wait_tbase_idle();
    apb.write(RegTbaseIncrFrac, increment[31:0]);
    apb.write(RegTbaseIncrInt, {24'h0, increment[39:32]});
    cfg.increment = increment;
    tmon.increment = abt_tb_time_t'(increment >> 16);
  endtask

  // A step or load is written whole, and tbase may refuse the last word while another one
  // waits. A refused write changes nothing, here or in the block.
  task write_timed_command(bit is_load, abt_tb_time_t value, output bit accepted);
    bit [11:0] base;
    bit [31:0] unused;
    bit err;
    base = is_load ? RegTbaseLoadFrac : RegTbaseStepFrac;
    apb.write(base, {16'h0, value[15:0]});
    apb.write(base + 4, value[47:16]);
    apb.access(1, base + 8, value[79:48], unused, err);
    accepted = !err;
    if (accepted) begin
      tmon.write_accepted(is_load, value, ctl.cb.cycle);
      steps_accepted++;
    end else begin
      steps_refused++;
      if (!is_load && !value[79]) r2e.hold.withdraw_forward();
    end
    abt_log::note($sformatf("%s %s of %s %s", name, is_load ? "load" : "step", abt_time_str(value),
                            accepted ? "accepted" : "refused"));
  endtask

  task write_step(abt_tb_time_t offset, output bit accepted);
    write_timed_command(0, offset, accepted);
  endtask

  task write_load(abt_tb_time_t value, output bit accepted);
    write_timed_command(1, value, accepted);
  endtask

  // Polls STATUS until no step or load waits in tbase
  task wait_step_applied(int unsigned limit_cycles = StepWaitLimitCycles + 1_000);
    bit [31:0] status;
    longint unsigned begin_cycle;
    longint unsigned read_cycle;
    begin_cycle = ctl.cb.cycle;
    do apb.read(RegStatus, status);
    while ((status & StatusStepPending) != 0 && ctl.cb.cycle - begin_cycle < limit_cycles);
    read_cycle = ctl.cb.cycle;
    abt_log::check((status & StatusStepPending) == 0, {name, " STATUS.STEP_PENDING"},
                   $sformatf("0 within %0d cycles", limit_cycles), "still 1");
    // A committed step shows at time_o some cycles later. One too small to show there is
    // taken as applied by the time of the read.
    for (int n = 0; n < 64 && tmon.write_pending; n++) @(ctl.cb);
    tmon.write_cleared(read_cycle);
  endtask

  // A load or step that is applied by the time the task returns
  task load_time(abt_tb_time_t value);
    bit accepted;
    wait_tbase_idle();
    wait_step_applied();
    write_load(value, accepted);
    abt_log::check(accepted, {name, " load"}, "accepted", "refused");
    wait_step_applied();
  endtask

  task step_time(abt_tb_time_t offset);
    bit accepted;
    wait_tbase_idle();
    wait_step_applied();
    write_step(offset, accepted);
    abt_log::check(accepted, {name, " step"}, "accepted", "refused");
    wait_step_applied();
  endtask

  task trim(int signed units);
    wait_tbase_idle();
    apb.write(RegTbaseTrim, units);
  endtask

  task slew(bit [47:0] offset);
    wait_tbase_idle();
    apb.write(RegTbaseSlewFrac, {16'h0, offset[15:0]});
    apb.write(RegTbaseSlewNs, offset[47:16]);
  endtask

  task read_time(bit [11:0] base, output abt_tb_time_t value);
    bit [31:0] word;
    apb.read(base, word);
    value[15:0] = word[15:0];
    apb.read(base + 4, word);
    value[47:16] = word;
    apb.read(base + 8, word);
    value[79:48] = word;
  endtask

  // Counters compared with the model: exact reasons must match, and timing-dependent
  // reasons must account for exactly the frames the model could not place
  task check_counters(string when);
    bit [31:0] value;
    longint unsigned e2r_seen[DropReasons];
    longint unsigned r2e_seen[DropReasons];
    foreach (E2rDropCodes[i]) begin
      apb.read(RegE2rDrop + 12'(4 * E2rDropCodes[i]), value);
      e2r_seen[E2rDropCodes[i]] = value;
    end
    for (int code = 0; code < DropReasons; code++) begin
      apb.read(RegR2eDrop + 12'(4 * code), value);
      r2e_seen[code] = value;
    end
    foreach (E2rDropCodes[i]) begin
      int code;
      code = E2rDropCodes[i];
      if (e2r_seen[code] < e2r.counts.exact[code] || e2r_seen[code] > e2r.counts.exact[code] + e2r.counts.maybe[code] ||
          (code == DropNoBuffer && e2r_seen[code] != e2r.counts.exact[code] + e2r.counts.maybe[code]))
        abt_log::error($sformatf("%s %s E2R drop counter %s", name, when, abt_drop_e'(code)),
                       $sformatf("%0d", e2r.counts.exact[code] + (code == DropNoBuffer ? e2r.counts.maybe[code] : 0)),
                       $sformatf("%0d", e2r_seen[code]));
    end
    begin
      longint unsigned maybe_total;
      longint unsigned extra_total;
      maybe_total = 0;
      extra_total = 0;
      for (int code = 0; code < DropReasons; code++) begin
        maybe_total += r2e.counts.maybe[code];
        if (r2e_seen[code] < r2e.counts.exact[code] ||
            r2e_seen[code] > r2e.counts.exact[code] + r2e.counts.maybe[code])
          abt_log::error($sformatf("%s %s R2E drop counter %s", name, when, abt_drop_e'(code)),
                         r2e.counts.maybe[code] == 0 ? $sformatf("%0d", r2e.counts.exact[code]) :
                         $sformatf("%0d to %0d", r2e.counts.exact[code], r2e.counts.exact[code] + r2e.counts.maybe[code]),
                         $sformatf("%0d", r2e_seen[code]));
        else extra_total += r2e_seen[code] - r2e.counts.exact[code];
      end
      // a frame that either of two reasons may drop widens both bounds but is one frame
      maybe_total -= r2e.counts.alternatives;
      abt_log::check(extra_total == maybe_total, $sformatf("%s %s R2E drops of frames the model left open", name, when),
                     $sformatf("%0d", maybe_total), $sformatf("%0d", extra_total));
    end
    // A held frame that bufm refused never reaches seq, so its number may count as a gap
    apb.read(RegSeqGap, value);
    abt_log::check(value >= r2e.seq.gaps && value <= r2e.seq.gaps + r2e.stream_refused, $sformatf("%s %s SEQ_GAP", name, when),
                   r2e.stream_refused == 0 ? $sformatf("%0d", r2e.seq.gaps) :
                   $sformatf("%0d to %0d", r2e.seq.gaps, r2e.seq.gaps + r2e.stream_refused), $sformatf("%0d", value));
    apb.read(RegSeqResync, value);
    abt_log::check(value == r2e.seq.resyncs, $sformatf("%s %s SEQ_RESYNC", name, when),
                   $sformatf("%0d", r2e.seq.resyncs), $sformatf("%0d", value));
    apb.read(RegLateRelease, value);
    abt_log::check(value >= r2e.late_releases && value <= r2e.late_releases + r2e.late_release_maybe,
                   $sformatf("%s %s LATE_RELEASE", name, when),
                   $sformatf("%0d to %0d", r2e.late_releases, r2e.late_releases + r2e.late_release_maybe),
                   $sformatf("%0d", value));
    apb.read(RegE2rSent, value);
    abt_log::check(value == e2r.counts.sent, $sformatf("%s %s E2R_SENT", name, when), $sformatf("%0d", e2r.counts.sent),
                   $sformatf("%0d", value));
    apb.read(RegR2eSent, value);
    abt_log::check(value == r2e.counts.sent, $sformatf("%s %s R2E_SENT", name, when), $sformatf("%0d", r2e.counts.sent),
                   $sformatf("%0d", value));
    $display("FIGURE %s.e2r_drops = %s", name, drop_list(e2r_seen));
    $display("FIGURE %s.r2e_drops = %s", name, drop_list(r2e_seen));
  endtask

  function string drop_list(longint unsigned seen[DropReasons]);
    string s;
    s = "";
    for (int code = 0; code < DropReasons; code++)
      if (seen[code] != 0) s = {s, $sformatf("%s=%0d ", abt_drop_e'(code), seen[code])};
    return s == "" ? "none" : s;
  endfunction

  task check_free_cells(string when);
    bit [31:0] value;
    apb.read(RegE2rFreeCells, value);
    abt_log::check(value == cfg.cells, $sformatf("%s %s E2R_FREE_CELLS", name, when),
                   $sformatf("%0d", cfg.cells), $sformatf("%0d", value));
    apb.read(RegR2eFreeCells, value);
    abt_log::check(value == cfg.cells, $sformatf("%s %s R2E_FREE_CELLS", name, when), $sformatf("%0d", cfg.cells),
                   $sformatf("%0d", value));
  endtask

  function bit sources_idle();
    return eth_source.queue.num() == 0 && !eth_source.busy && radio_source.queue.num() == 0 && !radio_source.busy;
  endfunction
endclass
