// Random gate lists whose pending switch is moved by later writes, under radio traffic

// Moving writes keep their strobe at least this far ahead of the planned instant W. The gate
// model switches in the clock where local time reaches W and egate 5 to 8 ns later, and a
// write in between still replaces the pending change, so this test writes nothing in the
// 16 ns after W and leaves that gap to a directed test.
localparam longint MovedClearNs = 20;
localparam longint MovedLateNs = 5_000;

class abt_moved_switch_run;
  abt_tests tests;
  abt_block_env env;
  abt_rng list_rng;
  abt_rng traffic_rng;

  // pending list as written
  bit [7:0] pending_gates[$];
  bit [31:0] pending_intervals[$];

  // requests and moving writes
  int unsigned requests;
  int unsigned change_moves;
  int unsigned entry_moves;
  int unsigned moved;
  int unsigned late_moves;
  int unsigned skipped_moves;
  abt_tb_time_t move_strobes[$];
  abt_tb_time_t move_instants[$];

  // traffic and m_eth
  mailbox #(abt_frame) out_frames;
  abt_tb_time_t out_starts[$];
  int out_lengths[$];
  bit traffic_done;
  int unsigned sent;
  longint unsigned offered_bytes;
  longint unsigned traffic_ps;

  function new(abt_tests tests);
    this.tests = tests;
    env = tests.envs[0];
    list_rng = new(tests.seed * 6_151 + 29);
    traffic_rng = new(tests.seed * 3_079 + 41);
  endfunction

  function bit [31:0] random_interval();
    int pick;
    pick = list_rng.below(100);
    if (pick < 30) return 32'(list_rng.range(200, 1_000));
    if (pick < 65) return 32'(list_rng.range(1_000, 5_000));
    if (pick < 90) return 32'(list_rng.range(5_000, 15_000));
    return 32'(list_rng.range(15_000, 30_000));
  endfunction

  function bit [7:0] random_gates(int open_percent);
    bit [7:0] gates;
    for (int c = 0; c < 8; c++) gates[c] = list_rng.below(100) < open_percent;
    return gates;
  endfunction

  function void make_list(output bit [7:0] gates[$], output bit [31:0] intervals[$], output bit [31:0] cycle_time);
    int n;
    longint sum;
    gates = {};
    intervals = {};
    n = list_rng.range(2, 8);
    for (int k = 0; k < n; k++) begin
      // a wide first entry gives windows that run on across the switch instant
      if (k == 0 && list_rng.below(100) < 60) begin
        gates.push_back(random_gates(85));
        intervals.push_back(32'(list_rng.range(3_000, 30_000)));
      end else begin
        gates.push_back(random_gates(60));
        intervals.push_back(random_interval());
      end
    end
    sum = 0;
    foreach (intervals[k]) sum += intervals[k];
    cycle_time = 32'(sum);
    if (list_rng.below(4) == 0) cycle_time += 32'(list_rng.range(100, 5_000));
  endfunction

  function bit [63:0] base_near_now();
    return 64'(longint'(tests.local_ns()) + longint'(list_rng.range(-40_000, 15_000)));
  endfunction

  // A new request with nothing pending, the base time near local time
  task request();
    bit [7:0] gates[$];
    bit [31:0] intervals[$];
    bit [31:0] cycle_time;
    bit [63:0] base;
    abt_log::check(!env.gates.pending, "change pending before a new request", "none", "one");
    make_list(gates, intervals, cycle_time);
    base = base_near_now();
    tests.qbv_stage(gates, intervals, cycle_time, base);
    pending_gates = gates;
    pending_intervals = intervals;
    tests.qbv_change();
    requests++;
    abt_log::note($sformatf("request %0d: %0d entries, cycle %0d, base %0d, W %s", requests, gates.size(), cycle_time,
                            base, abt_time_str(env.gates.switch_lo)));
  endtask

  // A CHANGE write that replaces the pending change, or an entry write to the pending list,
  // with its strobe at target
  task move(bit entry, abt_tb_time_t target);
    abt_tb_time_t w;
    abt_tb_time_t strobe;
    bit [11:0] addr;
    bit [31:0] data;
    int index;
    bit [7:0] gates;
    bit [31:0] interval;

    if (entry) begin
      index = list_rng.below(pending_gates.size());
      gates = random_gates(60);
      interval = random_interval();
      env.apb.write(RegQbvEntryGates, 32'(gates));
      env.apb.write(RegQbvEntryInterval, interval);
      addr = RegQbvEntryCtrl;
      data = 32'h8000_0000 | 32'(index);
    end else begin
      if (list_rng.below(100) < 40) begin
        bit [63:0] base;
        base = base_near_now();
        env.apb.write(RegQbvBaseLo, base[31:0]);
        env.apb.write(RegQbvBaseHi, base[63:32]);
      end
      if (list_rng.below(100) < 30) begin
        longint sum;
        sum = 0;
        foreach (pending_intervals[k]) sum += pending_intervals[k];
        env.apb.write(RegQbvCycleTime, 32'(sum + longint'(list_rng.range(0, 3_000))));
      end
      addr = RegQbvCtrl;
      data = 32'h3;
    end

    w = env.gates.switch_lo;
    if (!env.gates.pending || abt_time_diff(tests.now_local() + tests.write_lag + env.gates.increment,
                                            w - abt_ns(MovedClearNs)) > 0) begin
      skipped_moves++;
      return;
    end
    tests.timed_write(addr, data, target, strobe);
    abt_log::check(abt_time_diff(strobe, w - abt_ns(16)) < 0, "moving write strobe",
                   $sformatf("before %s, 16 ns ahead of the planned switch", abt_time_str(w - abt_ns(16))),
                   abt_time_str(strobe));
    if (entry) begin
      pending_gates[index] = gates;
      pending_intervals[index] = interval;
      entry_moves++;
    end else change_moves++;
    move_strobes.push_back(strobe);
    move_instants.push_back(w);
    if (env.gates.switch_lo != w) moved++;
    if (abt_time_diff_ns(w, strobe) <= MovedLateNs) late_moves++;
    abt_log::note($sformatf("%s write at %s, W %s moved to %s", entry ? "entry" : "CHANGE", abt_time_str(strobe),
                            abt_time_str(w), abt_time_str(env.gates.switch_lo)));
  endtask

  // New writes stay clear of the 16 ns after a switch instant
  task after_switch();
    while (abt_time_diff(tests.now_local(), env.gates.switch_hi + abt_ns(100)) < 0) tests.cycles(1);
  endtask

  task episode();
    int moves;
    int pick;
    request();
    pick = list_rng.below(100);
    moves = pick < 10 ? 0 : pick < 40 ? 1 : pick < 70 ? 2 : 3;
    for (int m = 0; m < moves; m++) begin
      abt_tb_time_t w;
      abt_tb_time_t low;
      abt_tb_time_t high;
      longint span_ns;
      w = env.gates.switch_lo;
      low = tests.now_local() + abt_ns(300);
      high = w - abt_ns(MovedClearNs) - env.gates.increment * 2;
      if (abt_time_diff(high, low) <= 0) break;
      // mostly in the last few microseconds before W, where frames cross it
      if (list_rng.below(100) < 75 && abt_time_diff(w - abt_ns(MovedLateNs), low) > 0) low = w - abt_ns(MovedLateNs);
      span_ns = abt_time_diff_ns(high, low);
      move(list_rng.below(2), low + abt_ns(longint'(list_rng.below(int'(span_ns) + 1))));
    end
    tests.wait_gate_switch();
    after_switch();
    if (list_rng.below(3) == 0) tests.wait_ns(list_rng.range(100, 6_000));
  endtask

  task traffic();
    longint unsigned begin_ps;
    begin_ps = $time;
    for (int i = 0; i < tests.frames; i++) begin
      int len;
      tests.pace_radio();
      len = traffic_rng.below(100) < 40 ? traffic_rng.range(60, 9_212) : tests.traffic.random_len(60, 9_212);
      tests.send_radio(tests.radio_best_effort(traffic_rng.below(8), len));
      sent++;
      offered_bytes += longint'(len + 24);
    end
    tests.wait_sources();
    traffic_ps = $time - begin_ps;
    traffic_done = 1;
  endtask

  task collect();
    abt_frame f;
    forever begin
      out_frames.get(f);
      if (f.abort) continue;
      out_starts.push_back(f.first_local);
      out_lengths.push_back(f.len());
    end
  endtask

  // Frames that started before a moving write and were still on the wire at the W it moved
  function int unsigned frames_across_moves();
    int unsigned count;
    count = 0;
    foreach (out_starts[i]) begin
      abt_tb_time_t ends;
      ends = out_starts[i] + abt_wire_time(out_lengths[i]);
      foreach (move_strobes[m]) begin
        if (abt_time_diff(out_starts[i], move_strobes[m]) < 0 && abt_time_diff(ends, move_instants[m]) > 0) begin
          count++;
          break;
        end
      end
    end
    return count;
  endfunction

  task main();
    out_frames = env.eth_out_monitor.subscribe();
    tests.bring_up();
    // room in the shared pool for every class to queue behind closed gates
    env.write(RegR2eQuota + 12'(4 * 7), {4'h0, 12'd2047, 4'h0, 12'd200});
    for (int c = 0; c < 7; c++) env.write(RegR2eQuota + 12'(4 * c), {4'h0, 12'd2047, 4'h0, 12'd150});
    tests.prime_ports();

    request();
    tests.wait_gate_switch();
    after_switch();
    fork
      traffic();
      collect();
    join_none
    while (!traffic_done) episode();

    // every gate open to drain
    tests.qbv_stage('{8'hFF}, '{32'd40_000}, 40_000, tests.local_ns());
    tests.qbv_change();
    requests++;
    tests.wait_gate_switch();
    tests.drain(900_000);
    tests.final_checks();

    abt_log::figure("moved.requests", $sformatf("%0d", requests));
    abt_log::figure("moved.change_writes", $sformatf("%0d", change_moves));
    abt_log::figure("moved.entry_writes", $sformatf("%0d", entry_moves));
    abt_log::figure("moved.switches_moved", $sformatf("%0d", moved));
    abt_log::figure("moved.writes_in_last_5us", $sformatf("%0d", late_moves));
    abt_log::figure("moved.writes_skipped", $sformatf("%0d", skipped_moves));
    abt_log::figure("moved.frames_across_a_moved_instant", $sformatf("%0d", frames_across_moves()));
    abt_log::figure("moved.frames_offered", $sformatf("%0d", sent));
    abt_log::figure("moved.offered_gbps",
                    $sformatf("%.2f (m_eth wire bytes)", real'(offered_bytes) * 8_000.0 / real'(traffic_ps)));
    abt_log::check(env.gates.checked > 0, "frames checked against the gate lists", "at least one", "none");
    abt_log::check(moved > 0, "switches moved by a later write", "at least one", "none");
    abt_log::check(change_moves > 0 && entry_moves > 0, "moving writes of each kind", "CHANGE and entry writes",
                   $sformatf("%0d and %0d", change_moves, entry_moves));
    abt_log::check(env.gates.switches == requests, "switches in the model", $sformatf("%0d, one per request", requests),
                   $sformatf("%0d", env.gates.switches));
  endtask
endclass

task abt_tests::test_gates_moved_random();
  abt_moved_switch_run run;
  run = new(this);
  run.main();
endtask
