// Top-level tests, selected with +test=NAME

typedef class abt_step_writer;
typedef class abt_pausing_sender;
typedef class abt_edge_log;
typedef class abt_first_case;
typedef class abt_first_watch;

// A drop that both its counter and an interrupt cause see
typedef struct {
  string name;
  bit radio;
  bit [11:0] counter;
  int irq_bit;
} abt_race_kind_t;

// One part of a slew: time_o differences ending at edges first_ps to last_ps carry units
typedef struct {
  longint unsigned first_ps;
  longint unsigned last_ps;
  longint units;
} abt_slew_part_t;
typedef class abt_e2r_admission;
typedef class abt_e2r_watch;

class abt_traffic;
  static int unsigned next_uid = 1;
  abt_rng rng;

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function abt_frame make(abt_frame_spec spec);
    abt_frame f;
    f = new();
    f.data = abt_build_frame(spec, rng);
    if (spec.cut_to > 0) while (f.data.size() > spec.cut_to) void'(f.data.pop_back());
    f.uid = next_uid++;
    abt_put_tag(f.data, f.uid);
    return f;
  endfunction

  // Port bytes of a random Ethernet size, weighted toward short frames
  function int random_len(int lo = 60, int hi = 9212);
    int pick;
    int len;
    pick = rng.below(100);
    if (pick < 45) len = rng.range(60, 127);
    else if (pick < 80) len = rng.range(128, 1514);
    else if (pick < 95) len = rng.range(1515, 9212);
    else len = rng.below(2) ? 60 : 9212;
    if (len < lo) len = lo;
    if (len > hi) len = hi;
    return len;
  endfunction

  function abt_frame_spec stream_spec(int index, int len);
    abt_frame_spec spec;
    spec = new();
    spec.da = 48'h0200_5EA0_0000 | 48'(index);
    spec.vlan = 1;
    spec.vid = 12'(100 + index);
    spec.pcp = 3'd7;
    spec.len = len;
    return spec;
  endfunction

  // A frame that ends before its header says: a gPTP message cut short, or an 802.3 length field
  function abt_frame_spec early_last_spec();
    abt_frame_spec spec;
    spec = best_effort_spec(rng.range(60, 100));
    if (rng.below(2)) begin
      spec.vlan = 1;
      spec.sync = 1;
      spec.len = 62;
      spec.cut_to = rng.range(60, 61);
    end else begin
      spec.ethertype = 16'(spec.len - (spec.vlan ? 18 : 14) + 1 + rng.below(200));
    end
    return spec;
  endfunction

  function abt_frame_spec best_effort_spec(int len);
    abt_frame_spec spec;
    spec = new();
    spec.da = {16'h0200, 32'(rng.next())};
    spec.vlan = rng.below(2);
    spec.vid = 12'(rng.below(4096));
    spec.pcp = 3'(rng.below(7));
    spec.len = len;
    return spec;
  endfunction

  // The frame as the sending end puts it on the radio, trailer included
  function abt_frame radio_frame(abt_frame inner, abt_tb_time_t ingress, bit [15:0] seq, bit [11:0] stream,
                                 bit [3:0] version = 1);
    abt_frame f;
    abt_trailer t;
    f = inner.copy();
    t = new();
    t.ingress = ingress;
    t.seq = seq;
    t.stream = stream;
    t.version = version;
    t.append(f.data);
    return f;
  endfunction
endclass

class abt_tests;
  virtual abt_ctl_if ctl;
  abt_block_env envs[$];
  abt_modem modems[$];
  string name;
  longint unsigned seed = 1;
  int unsigned frames = 400;
  longint unsigned max_cycles = 4_000_000;
  abt_traffic traffic;
  abt_rng rng;
  longint unsigned start_cycle;
  longint unsigned init_cycles;
  int steps_written;
  int unsigned scheduled_jumbo_frames;
  abt_step_writer step_writers[string];

  function new(virtual abt_ctl_if ctl);
    this.ctl = ctl;
  endfunction

  function void add_env(abt_block_env env);
    envs.push_back(env);
  endfunction

  function void add_modem(abt_modem modem);
    modems.push_back(modem);
  endfunction

  task cycles(longint unsigned n);
    repeat (n) @(ctl.cb);
  endtask

  task wait_ns(longint unsigned ns);
    #(ns * 1000);
    @(ctl.cb);
  endtask

  function abt_tb_time_t now_local(int end_index = 0);
    return envs[end_index].tmon.now;
  endfunction

  task watchdog();
    cycles(max_cycles);
    abt_log::error($sformatf("watchdog in test %s", name), $sformatf("finish within %0d cycles", max_cycles), "still running");
    finish();
  endtask

  task finish();
    report_gates();
    abt_cover::report();
    $display("FIGURE errors = %0d", abt_log::errors);
    $display("FIGURE cycles = %0d", ctl.cb.cycle - start_cycle);
    if (abt_log::errors == 0) $display("TEST PASSED %s", name);
    else $display("FAIL %s with %0d errors", name, abt_log::errors);
    $finish;
  endtask

  // Reset every block together, then wait for INIT_DONE and measure the time it took
  task reset_all(int unsigned reset_cycles = 8);
    foreach (envs[i]) envs[i].ctl.rst_n = 0;
    cycles(reset_cycles);
    foreach (envs[i]) begin
      envs[i].cfg.reset();
      envs[i].e2r.reset();
      envs[i].r2e.reset();
      envs[i].resets++;
    end
    check_idle_in_reset();
    @(negedge ctl.clk);
    foreach (envs[i]) envs[i].ctl.rst_n = 1;
    start_cycle = ctl.cb.cycle;
    measure_init();
  endtask

  task check_idle_in_reset();
    foreach (envs[i]) begin
      abt_log::check(envs[i].eth_in_monitor.vif.tready === 1'b0, {envs[i].name, " s_eth_tready in reset"}, "0",
                     $sformatf("%b", envs[i].eth_in_monitor.vif.tready));
      abt_log::check(envs[i].radio_in_monitor.vif.tready === 1'b0, {envs[i].name, " s_radio_tready in reset"}, "0",
                     $sformatf("%b", envs[i].radio_in_monitor.vif.tready));
      abt_log::check(envs[i].radio_out_monitor.vif.tvalid === 1'b0, {envs[i].name, " m_radio_tvalid in reset"}, "0",
                     $sformatf("%b", envs[i].radio_out_monitor.vif.tvalid));
      abt_log::check(envs[i].eth_out_monitor.vif.tvalid === 1'b0, {envs[i].name, " m_eth_tvalid in reset"}, "0",
                     $sformatf("%b", envs[i].eth_out_monitor.vif.tvalid));
      abt_log::check(envs[i].apb.vif.pready === 1'b0, {envs[i].name, " pready in reset"}, "0",
                     $sformatf("%b", envs[i].apb.vif.pready));
    end
  endtask

  // bufm builds its free list and hold clears its slot table, one entry a cycle each
  task measure_init();
    longint unsigned released;
    longint unsigned least;
    released = ctl.cb.cycle;
    least = envs[0].cfg.cells > envs[0].cfg.slots ? envs[0].cfg.cells : envs[0].cfg.slots;
    while (envs[0].eth_in_monitor.vif.monitor_cb.tready !== 1'b1 && ctl.cb.cycle - released < 20_000) @(ctl.cb);
    init_cycles = ctl.cb.cycle - released;
    abt_log::figure("init_cycles", $sformatf("%0d", init_cycles));
    abt_log::check(init_cycles >= least && init_cycles <= 4096, "cycles from reset release to s_eth_tready",
                   $sformatf("%0d to 4096", least), $sformatf("%0d", init_cycles));
    foreach (envs[i]) envs[i].wait_init();
  endtask

  // Same increment and the same time at every end, applied in the same cycle
  // Written as fork-join of both ends: a wait fork here would also wait for the monitors
  task align_time(abt_tb_time_t value);
    fork
      envs[0].set_increment(IncrementTb);
      if (envs.size() > 1) envs[1].set_increment(IncrementTb);
    join
    fork
      envs[0].load_time(value);
      if (envs.size() > 1) envs[1].load_time(value);
    join
    foreach (envs[i]) envs[i].wait_tbase_idle();
    cycles(10);
    for (int i = 1; i < envs.size(); i++)
      abt_log::check(envs[i].tmon.now == envs[0].tmon.now, $sformatf("%s time_o after the common load", envs[i].name),
                     abt_time_str(envs[0].tmon.now), abt_time_str(envs[i].tmon.now));
  endtask

  // A load far from the reset time is a forward step of more than two wheel turns, after
  // which hold sweeps the wheel (3 cycles a slot) with admission held back, so traffic
  // starts 25 us later. Test held_after_load covers traffic inside that window.
  task bring_up(abt_tb_time_t value = abt_tb_time_t'(64'd1_000_000_000) << 16, bit settle = 1);
    reset_all();
    abt_log::note("reset done");
    align_time(value);
    abt_log::note("time aligned");
    if (settle) wait_ns(25_000);
  endtask

  task add_streams(int count, int first = 0, bit hold = 1, bit [2:0] tclass = 7);
    for (int i = first; i < first + count; i++) begin
      abt_frame_spec spec;
      spec = traffic.stream_spec(i, 60);
      foreach (envs[e]) envs[e].add_stream(i, spec.da, spec.vlan, spec.vid, tclass, hold);
    end
  endtask

  // The first frame after initialization is always discarded, so each port gets a sacrificial one
  task prime_ports();
    foreach (envs[i]) begin
      abt_frame f;
      f = traffic.make(traffic.best_effort_spec(64));
      envs[i].eth_source.queue.put(f);
      f = traffic.make(traffic.best_effort_spec(64));
      if (modems.size() == 0) envs[i].radio_source.queue.put(f);
    end
    if (modems.size() != 0) begin
      // the closing frame of the far end's m_radio already serves as the radio port's first frame
    end
    cycles(400);
    abt_log::note("ports primed");
  endtask

  function bit all_idle();
    foreach (envs[i]) if (!envs[i].sources_idle()) return 0;
    foreach (modems[i]) if (modems[i].in_flight() != 0) return 0;
    return 1;
  endfunction

  function int pending_send();
    int n;
    n = 0;
    foreach (envs[i]) n += envs[i].e2r.pending_send() + envs[i].r2e.pending_send();
    return n;
  endfunction

  // The loop index is declared outside the loop, because a new unnamed block in this class
  // makes Verilator 5.052 report a duplicate block name in the extern tasks
  function bit open_held_ahead();
    int i;
    for (i = 0; i < envs.size(); i++) if (envs[i].r2e.open_held_ahead()) return 1;
    return 0;
  endfunction

  function bit outputs_quiet(longint unsigned quiet_ns);
    foreach (envs[i]) begin
      if (envs[i].radio_out_monitor.in_frame || envs[i].eth_out_monitor.in_frame) return 0;
      if ($time - envs[i].radio_out_monitor.last_activity_ps < quiet_ns * 1000) return 0;
      if ($time - envs[i].eth_out_monitor.last_activity_ps < quiet_ns * 1000) return 0;
    end
    return 1;
  endfunction

  task drain(longint unsigned limit_ns = 700_000);
    longint unsigned begin_ps;
    begin_ps = $time;
    abt_log::note($sformatf("drain, %0d frames expected", pending_send()));
    while (!all_idle() && ($time - begin_ps) / 1000 < limit_ns) cycles(64);
    while (pending_send() > 0 && ($time - begin_ps) / 1000 < limit_ns) cycles(64);
    while (open_held_ahead() && ($time - begin_ps) / 1000 < limit_ns) cycles(256);
    // frames the quotas may refuse are not counted as expected, so also wait for quiet ports
    while (!outputs_quiet(20_000) && ($time - begin_ps) / 1000 < limit_ns) cycles(256);
    cycles(6000);
    abt_log::check(all_idle(), "sources and modems after drain", "idle", "busy");
  endtask

  task final_checks(string when = "after drain");
    abt_log::note({"final checks ", when});
    foreach (envs[i]) begin
      void'(envs[i].e2r.finish());
      void'(envs[i].r2e.finish());
      envs[i].check_counters(when);
      envs[i].check_free_cells(when);
      abt_log::figure($sformatf("%s.e2r_sent", envs[i].name), $sformatf("%0d", envs[i].e2r.counts.sent));
      abt_log::figure($sformatf("%s.r2e_sent", envs[i].name), $sformatf("%0d", envs[i].r2e.counts.sent));
      abt_log::figure($sformatf("%s.sync_checked", envs[i].name), $sformatf("%0d", envs[i].r2e.sync_checked));
    end
  endtask

  task main();
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    abt_log::verbose = $test$plusargs("verbose");
    traffic = new(seed * 7919 + 17);
    rng = new(seed * 104_729 + 3);
    foreach (envs[i]) envs[i].start();
    foreach (modems[i]) modems[i].run();
    fork
      watchdog();
    join_none
    $display("test %s seed %0d frames %0d", name, seed, frames);
    case (name)
      "apb_regs": test_apb_regs();
      "counters": test_counters();
      "reset_alone": test_reset_alone();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_traffic": test_reset_traffic();
      "e2r_path": test_e2r_path();
      "bad_radio": test_bad_radio();
      "gptp": test_gptp();
      "corner_wrap": test_corner_wrap();
      "corner_backward_step": test_corner_backward_step();
      "corner_jumbo_block": test_corner_jumbo_block();
      "corner_sorter_full": test_corner_sorter_full();
      "held_basic": test_held_basic();
      "hop_constant_delay": test_hop_constant_delay();
      "hop_line_rate": test_hop_line_rate(0);
      "hop_line_rate_small": test_hop_line_rate(1);
      "hop_time_changes": test_hop_time_changes();
      "hop_gptp": test_hop_gptp();
      "hop_sched_reserve": test_hop_sched_reserve();
      "hop_sched_bunch": test_hop_sched_bunch();
      "seq_timeout_load": test_seq_timeout_load();
      "held_floor_record": test_hold_floor_record();
      "gates_switch": test_gates_switch();
      "gates_jumbo_switch": test_gates_jumbo_switch();
      "gates_step": test_gates_step();
      "hop_gates": test_hop_gates();
      "gates_request_sweep": test_gates_request_sweep();
      "gates_entry_sweep": test_gates_entry_sweep();
      "gates_switch_window": test_gates_switch_window();
      "gates_switch_window_edge": test_gates_switch_window_edge();
      "gates_guard_edge": test_gates_guard_edge();
      "gates_min_window": test_gates_min_window();
      "gates_gptp": test_gates_gptp();
      "hop_reset": test_hop_reset();
      "reconfig_traffic": test_reconfig_traffic();
      "parse_config": test_parse_config();
      "egress_priority": test_egress_priority();
      "seq_config": test_seq_config();
      "qbv_ignored": test_qbv_ignored();
      "slew_rate_zero": test_slew_rate_zero();
      "steps_forward_many": test_steps_forward_many();
      "steps_close_pair": test_steps_close_pair();
      "steps_mixed": test_steps_mixed();
      "steps_edge": test_steps_edge();
      "hop_seq_wrap": test_hop_seq_wrap();
      "seq_wrap_window": test_seq_wrap_window();
      "reset_held": test_reset_held();
      "corner_sorter_equal": test_corner_sorter_equal();
      "steps_random": test_steps_random();
      "steps_sub_turn": test_steps_sub_turn();
      "hop_steps_random": test_hop_steps(0);
      "hop_steps_sub_turn": test_hop_steps(1);
      "steps_refused": test_steps_refused();
      "steps_load_wait": test_steps_load_wait();
      "steps_qbv_busy": test_steps_qbv_busy();
      "steps_hold_ahead": test_steps_hold_ahead();
      "steps_ahead_of_loader": test_steps_ahead_of_loader();
      "steps_load_sweep": test_steps_load_sweep();
      "csr_clear_race": test_csr_clear_race();
      "csr_map_sweep": test_csr_map_sweep();
      "csr_reset_access": test_csr_reset_access();
      "csr_time_read": test_csr_time_read();
      "csr_tbase_rate": test_csr_tbase_rate();
      "csr_free_level": test_csr_free_level();
      "csr_staging_pending": test_csr_staging_pending();
      "csr_step_status": test_csr_step_status();
      "r2e_cut_sweep": test_r2e_cut_sweep();
      "r2e_slot_overflow": test_r2e_slot_overflow();
      "r2e_sweep_overflow": test_r2e_sweep_overflow();
      "r2e_slot_turns": test_r2e_slot_turns();
      "r2e_policy_edges": test_r2e_policy_edges();
      "r2e_pool_full": test_r2e_pool_full();
      "r2e_bad_mix": test_r2e_bad_mix();
      "e2r_quota_exact": test_e2r_quota_exact();
      "e2r_reserve_change": test_reserve_change(0);
      "r2e_reserve_change": test_reserve_change(1);
      "e2r_ready_patterns": test_e2r_ready_patterns();
      "e2r_drop_burst": test_e2r_drop_burst();
      "e2r_table_inflight": test_e2r_table_inflight();
      "e2r_max_len_change": test_e2r_max_len_change();
      "e2r_reset_stalled": test_e2r_reset_stalled();
      "e2r_full_rate": test_e2r_full_rate();
      "r2e_max_len_change": test_r2e_max_len_change();
      "egate_cycle_remainder": test_egate_cycle_remainder();
      "egate_closed_jumbo": test_egate_closed_jumbo();
      "egate_sync_classes": test_egate_sync_classes();
      "egate_stall_window_end": test_egate_stall_window_end();
      "held_spaced": test_held_spaced();
      "gates_moved_random": test_gates_moved_random();
      "gates_before_switch": test_gates_before_switch();
      "gates_first_request": test_gates_first_request();
      "gates_first_guard": test_gates_first_guard();
      "gates_first_changes": test_gates_first_changes();
      "gates_moved_rewrite", "gates_moved_change", "gates_moved_late": abt_moved_run(this);
      "gates_list_off": test_gates_list_off();
      "small_table_range": test_small_table_range();
      "powerup": test_powerup();
      default: abt_log::error("plusarg +test", "a known test name", name == "" ? "none" : name);
    endcase
    finish();
  endtask

  `include "abt_tb_tests_one.svh"
  `include "abt_tb_tests_hop.svh"

  extern task test_hop_sched_reserve();
  extern task test_hold_floor_record();
  extern task send_held(int count, longint low_ns, longint high_ns);
  extern task backward_step(abt_block_env env);
  extern task test_hop_reset();
  extern task test_reconfig_traffic();
  extern task test_parse_config();
  extern task test_egress_priority();
  extern task test_seq_config();
  extern task test_qbv_ignored();
  extern task test_slew_rate_zero();
  extern task timed_table_write(abt_block_env env, int index, abt_stream_entry_t entry, int delay, output bit written);
  extern task forward_steps(abt_block_env env, longint sizes_ns[$], int gap_cycles, int lead_cycles);
  extern task check_steps_seen(abt_block_env env);
  extern task local_forward_step(abt_block_env env, longint size_ns);
  extern task both_ends_step(abt_block_env env, longint size_ns);
  extern task step_back(abt_block_env env, longint size_ns);
  extern task step_landing(abt_block_env env, abt_tb_time_t size, longint unsigned visible, int latency,
                           output longint unsigned write_start);
  extern function abt_tb_time_t time_at(abt_block_env env, longint unsigned cycle);
  extern task test_steps_forward_many();
  extern task test_steps_close_pair();
  extern task test_steps_mixed();
  extern task test_steps_edge();
  extern task test_steps_random();
  extern task test_steps_sub_turn();
  extern task test_hop_steps(bit sub_turn);
  extern task test_hop_sched_bunch();
  extern task test_seq_timeout_load();
  extern function abt_frame numbered_frame(int index, bit [15:0] number);
  extern function bit [79:0] slice_now();
  extern task wait_slice_offset(longint unsigned offset_ns);
  extern task send_runs(int streams[$], longint unsigned offset_ns, output bit [79:0] slice);
  extern task restart(int streams[$], bit expired, string what);
  extern task silence_over_load(int streams[$], longint jump_ns, string what);
  extern task test_hop_seq_wrap();
  extern function abt_frame wrap_frame(int stream, bit [15:0] number, longint hold_ns);
  extern task test_seq_wrap_window();
  extern task check_reset_state(abt_block_env env, int entries, string when);
  extern task stop_inside_frame(abt_stream_monitor monitor, abt_stream_sink sink);
  extern task test_reset_held();
  extern task test_corner_sorter_equal();
  extern function abt_step_writer writer_of(abt_block_env env);
  extern task check_no_buffer(abt_block_env env, string when);
  extern task read_committed(abt_block_env env, bit [11:0] base, output abt_tb_time_t value);
  extern task pause_arrivals(abt_pausing_sender sender);
  extern task refused_pair(abt_step_writer writer, abt_pausing_sender sender, bit first_load, bit second_load, bit busy,
                           output bit refused);
  extern task test_steps_refused();
  extern task test_steps_load_wait();
  extern task test_steps_qbv_busy();
  extern task test_steps_hold_ahead();
  extern task test_steps_ahead_of_loader();
  extern task test_steps_load_sweep();
  extern task test_csr_clear_race();
  extern task race_event(abt_race_kind_t kind, output abt_frame f);
  extern task race_prepare(abt_race_kind_t kind);
  extern task wait_first_beat(bit radio, output longint unsigned at_ps);
  extern task race_latency(abt_race_kind_t kind, abt_edge_log log, output int latency);
  extern task race_trial(abt_race_kind_t kind, int mode, int offset, abt_edge_log log, output int relation);
  extern task test_csr_map_sweep();
  extern task reserved_write(bit [11:0] addr, bit [31:0] data, bit refuse, bit [31:0] expected);
  extern function bit csr_settled(abt_reg_info r);
  extern task csr_settled_values(output bit [31:0] values[bit [11:0]]);
  extern task csr_compare_settled(bit [31:0] earlier[bit [11:0]], string when);
  extern task index_write_without_strobe();
  extern task apb_start(bit write, bit [11:0] addr, bit [31:0] data, bit enable);
  extern task reset_pulse(int unsigned low_cycles);
  extern task test_csr_reset_access();
  extern task back_to_back_after_reset(int round);
  extern task test_csr_time_read();
  extern task index_then_read();
  extern task measure_increment(bit [39:0] incr, int unsigned span, string what);
  extern task check_slew(abt_edge_log log, bit [39:0] incr, longint unsigned from_ps, longint unsigned to_ps,
                         abt_slew_part_t parts[$], string what);
  extern task write_slew(bit [47:0] offset, output longint unsigned done_ps);
  extern task test_csr_tbase_rate();
  extern task free_level_side(bit radio);
  extern task test_csr_free_level();
  extern task commit_high_word(bit is_load, abt_tb_time_t value);
  extern task test_csr_staging_pending();
  extern task step_status_case(abt_edge_log log, bit is_load, abt_tb_time_t value, bit idle, string what);
  extern task test_csr_step_status();
  extern task snapshot_at_step(abt_edge_log log, abt_tb_time_t step, int which, int delay);
  extern task snapshots_around_steps(abt_edge_log log);
  extern task read_parse_drops(abt_block_env env, output longint unsigned total);
  extern function abt_frame cut_radio_frame(int stream, int len, longint hold_ns, int keep);
  extern task settle(longint unsigned limit_ns);
  extern task check_planned(abt_block_env env, longint unsigned parse_before, bit [31:0] sent_before, int cut, int good,
                            string when);
  extern task test_r2e_cut_sweep();
  extern task slot_batch(abt_tb_time_t slot_start, int slots, int limit, bit split, ref abt_frame batch[$],
                         ref abt_frame late_group[$], output int planned_parse);
  extern task check_slot_counts(abt_block_env env, bit [31:0] overflow_before, bit [31:0] duplicate_before, int overflow,
                                string when);
  extern task test_r2e_slot_overflow();
  extern task test_r2e_sweep_overflow();
  extern task advance_to(abt_tb_time_t at, bit by_steps);
  extern task test_r2e_slot_turns();
  extern task send_alone(int stream, longint hold_ns);
  extern task test_r2e_policy_edges();
  extern task test_r2e_pool_full();
  extern function bit good_batch_frame(abt_frame f);
  extern task test_r2e_bad_mix();
  extern function void remember_radio(ref abt_frame history[$], input abt_frame f);
  extern function int radio_trailer_stream(abt_frame f);
  extern task require_kind(int kinds[string], string kind);
  extern function abt_frame class_frame(int tclass, int len);
  extern task wait_eth_settled();
  extern task expect_free_cells(abt_block_env env, int expected, string when);
  extern task quota_group(abt_block_env env, abt_e2r_admission admission, int classes[$], int lengths[$],
                          ref int unsigned admitted[$], ref int unsigned refused[$], input string what);
  extern task quota_one(abt_block_env env, abt_e2r_admission admission, int tclass, int len,
                        ref int unsigned admitted[$], ref int unsigned refused[$], input string what);
  extern task quota_limits(abt_block_env env, abt_e2r_admission admission, ref int unsigned admitted[$],
                           ref int unsigned refused[$], input string round);
  extern task check_quota_fates(abt_e2r_watch watch, int unsigned admitted[$], int unsigned refused[$]);
  extern task test_e2r_quota_exact();
  extern task test_reserve_change(bit radio);
  extern task test_e2r_ready_patterns();
  extern task send_mixed(int len);
  extern function abt_frame_spec length_edge_spec();
  extern task check_residues(abt_e2r_watch watch, int unsigned least, string when);
  extern task test_e2r_drop_burst();
  extern task test_e2r_table_inflight();
  extern task test_e2r_max_len_change();
  extern task wait_frame_start(abt_block_env env);
  extern task test_e2r_reset_stalled();
  extern task test_e2r_full_rate();
  extern task test_r2e_max_len_change();
  extern task test_egate_cycle_remainder();
  extern task test_egate_closed_jumbo();
  extern function abt_frame held_sync_at(int index, abt_frame inner, abt_tb_time_t s_local);
  extern task test_egate_sync_classes();
  extern task test_egate_stall_window_end();
  extern function abt_frame spaced_frame(int stream, int len, abt_tb_time_t due_at);
  extern function longint wire_units(int len);
  extern function longint spaced_gap(int shape, int len);
  extern task test_held_spaced();
  extern task test_gates_moved_random();
  extern task test_gates_list_off();

  // Stream tables in the build with fewer streams
  int unsigned table_accesses;
  int unsigned entries_compared;
  bit [7:0] table_index[2];
  extern task table_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit refuse, string what,
                           output bit [31:0] rdata);
  extern task table_entry_write(bit radio, bit [31:0] ctrl, bit [31:0] da_lo, bit [31:0] da_hi, bit [31:0] attr);
  extern task check_readback(bit radio, string when);
  extern task select_entry(bit radio, bit [31:0] ctrl, bit refuse, string what);
  extern task check_table(bit radio, string when);
  extern task test_small_table_range();
  extern task table_priority_eth(bit [47:0] poison_da);
  extern task table_priority_radio();
  extern task check_powerup_pattern();
  extern task check_no_drops(abt_block_env env);
  extern task test_powerup();
  extern task before_switch_frame(abt_frame sent, int tclass, bit held, bit [63:0] s_ns, string phase,
                                  output longint delay);
  extern task test_gates_before_switch();
  extern function bit first_request_open(int tclass, abt_tb_time_t t);
  extern function abt_tb_time_t first_request_fit(int tclass, int len, abt_tb_time_t t);
  extern task after_switch_frame(abt_frame sent, int tclass, output longint delay);
  extern task test_gates_first_request();

  // Guard band while the first gate list is pending
  abt_first_case first_cases[$];
  extern function abt_first_case first_case(string what, int tclass, int len, bit held, int outcome,
                                            abt_tb_time_t close);
  extern task first_guard_held(abt_first_case c, int stream, abt_tb_time_t s_local);
  extern task first_guard_best_effort(abt_first_case c, abt_tb_time_t tlast_at);
  extern task first_guard_wait(abt_tb_time_t at);
  extern task first_guard_change(bit [63:0] base_ns, abt_tb_time_t at, string what, output abt_tb_time_t strobe);
  extern task first_guard_check();
  extern task test_gates_first_guard();

  // Disturbances while the first list is pending
  longint unsigned first_checked;
  int unsigned first_skipped;
  int unsigned first_switches;
  longint first_worst_best_effort;
  longint first_worst_held;
  longint first_worst_open;
  extern task first_list_stage(bit [63:0] base);
  extern task first_wait_local(bit [63:0] at_ns_value);
  extern function abt_tb_time_t first_release_for(abt_tb_time_t want);
  extern function abt_frame first_held_frame(int index, int len, abt_tb_time_t release_time);
  extern task first_model_release(abt_frame sent, output abt_tb_time_t s_sched, output bit found);
  extern task first_send_held(int tclass, int len, bit [63:0] s_ns, output abt_frame sent, output abt_tb_time_t s_sched,
                              output bit found);
  extern task first_check(abt_first_watch watch, abt_frame sent, int tclass, bit held, abt_tb_time_t s_sched,
                          abt_tb_time_t opens, string phase, longint unsigned limit_ns);
  extern task first_group(abt_first_watch watch, bit [63:0] w_ns, string phase);
  extern task check_first_status(bit [2:0] expected, string phase);
  extern task check_first_instant(bit [63:0] w_ns, string phase);
  extern task first_old_switch_frame(abt_first_watch watch, bit [63:0] old_ns, string phase);
  extern task first_near_switch(abt_first_watch watch, bit [63:0] w_ns, string phase);
  extern task first_after_switch();
  extern task first_round(abt_first_watch watch, int kind);
  extern task test_gates_first_changes();
  `include "abt_tb_tests_gates.svh"
  `include "abt_tb_tests_gates2.svh"
endclass

`include "abt_tb_tests_wrap.svh"
`include "abt_tb_tests_handshake.svh"
`include "abt_tb_tests_steps2.svh"
`include "abt_tb_tests_csr.svh"
`include "abt_tb_tests_r2e.svh"
`include "abt_tb_tests_e2r.svh"
`include "abt_tb_tests_maxlen.svh"
`include "abt_tb_tests_egate.svh"
`include "abt_tb_tests_spaced.svh"
