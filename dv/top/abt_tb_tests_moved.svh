// Gate list switches moved by a strobe after a frame was chosen against the pending list

// A frame of one class whose last beat reaches s_radio lead_ns before the switch instant W,
// and a CHANGE write or an entry rewrite of the pending list whose pready is offset_ns from W.
// With boundary set, W is a multiple of 2^32 ns.
typedef struct {
  bit change;
  int tclass;
  int len;
  longint lead_ns;
  longint offset_ns;
  int phase_ns;
  bit boundary;
} abt_moved_point_t;

class abt_moved_tests;
  abt_tests t;
  abt_block_env env;
  abt_moved_point_t plan[$];
  int unsigned points;
  int unsigned moved;
  int unsigned taken;
  int unsigned across_w;
  int unsigned held_for_running;
  longint earliest_start_ns;
  longint latest_start_ns;

  function new(abt_tests t);
    this.t = t;
    env = t.envs[0];
    earliest_start_ns = 64'sh7FFF_FFFF_FFFF_FFFF;
    latest_start_ns = -64'sh7FFF_FFFF_FFFF_FFFF;
  endfunction

  function bit [7:0] all_but(int c);
    return 8'hFF & ~(8'(1) << c);
  endfunction

  function void add(bit change, int tclass, int len, longint lead_ns, longint offset_ns, int phase_ns = 0,
                   bit boundary = 0);
    abt_moved_point_t p;
    p.change = change;
    p.tclass = tclass;
    p.len = len;
    p.lead_ns = lead_ns;
    p.offset_ns = offset_ns;
    p.phase_ns = phase_ns;
    p.boundary = boundary;
    plan.push_back(p);
  endfunction

  function longint clock_ns(int n);
    return (longint'(n) * longint'(ClockPs) + (n < 0 ? -500 : 500)) / 1000;
  endfunction

  task wait_local(abt_tb_time_t at);
    while (abt_time_diff(t.now_local(), at) < 0) t.cycles(1);
  endtask

  // The strobe lands in the first clock at or after target
  task strobe(bit change, abt_tb_time_t target, output abt_tb_time_t at);
    while (abt_time_diff(t.now_local() + t.write_lag, target) < 0) t.cycles(1);
    if (change) env.apb.write(RegQbvCtrl, 32'h3);
    else env.apb.write(RegQbvEntryCtrl, 32'h8000_0001);
    at = env.gates.strobe_at;
  endtask

  // The running list closes class c in the first half of each cycle and the pending one,
  // from W on, in the second half. W lies 100 ns before the running list closes class c.
  task run_point(abt_moved_point_t p);
    longint unsigned half;
    longint unsigned cycle_ns;
    bit [63:0] base_ns;
    bit [63:0] w_ns;
    abt_tb_time_t w;
    abt_tb_time_t send_at;
    abt_tb_time_t target;
    abt_tb_time_t strobe_local;
    abt_frame sent;
    abt_frame f;
    int unsigned uid;
    bit [31:0] status;
    longint unsigned switches_before;
    bit bank_before;
    bit switch_moved;
    bit model_moved;
    longint strobe_ns;
    longint start_ns;
    longint end_ns;
    string what;
    string kind;
    string outcome;

    half = abt_gate_need_ns(p.len) + DropSlackNs <= 4_000 ? 4_000 : 10_000;
    cycle_ns = 2 * half;
    kind = p.change ? "CHANGE" : "rewrite";
    what = $sformatf("%s, class %0d, %0d bytes, lead %0d ns, strobe W%0d ns", kind, p.tclass, p.len, p.lead_ns,
                     p.offset_ns);
    if (p.boundary) what = {what, ", W at 2^32 ns"};

    // Local time is loaded 70 us short of the next multiple of 2^32 ns, and hold's sweep after
    // the load is let run before any frame arrives
    if (p.boundary) begin
      w_ns = ((t.local_ns() >> 32) + 1) << 32;
      t.align_time(t.at_ns(w_ns - 70_000));
      t.wait_ns(25_000);
      base_ns = w_ns + 100 - ((w_ns + 100 - t.local_ns()) / cycle_ns + 1) * cycle_ns;
    end else base_ns = t.local_ns() + 64'(p.phase_ns);

    // running list
    t.qbv_stage('{all_but(p.tclass), 8'hFF}, '{32'(half), 32'(half)}, 32'(cycle_ns), base_ns);
    t.qbv_change();
    t.wait_gate_switch();

    // pending list, requested about 20 us before W
    if (!p.boundary) w_ns = base_ns + ((t.local_ns() + 20_000 - base_ns) / cycle_ns + 1) * cycle_ns - 100;
    w = t.at_ns(w_ns);
    t.qbv_stage('{8'hFF, all_but(p.tclass)}, '{32'(half), 32'(half)}, 32'(cycle_ns), w_ns);
    t.qbv_change();
    abt_log::check(env.gates.switch_lo == w && env.gates.switch_hi == w, {what, ", switch instant"}, abt_time_str(w),
                   abt_time_str(env.gates.switch_lo));
    switches_before = env.gates.switches;
    env.apb.read(RegQbvStatus, status);
    bank_before = status[0];
    if (!p.change) begin
      env.apb.write(RegQbvEntryGates, all_but(p.tclass));
      env.apb.write(RegQbvEntryInterval, 32'(half));
    end

    sent = t.radio_best_effort(p.tclass, p.len);
    uid = sent.uid;
    send_at = w - abt_ns(p.lead_ns) - abt_wire_time(p.len + 4);
    target = w + abt_ns(p.offset_ns);
    fork
      begin
        wait_local(send_at);
        t.send_radio(sent);
      end
      strobe(p.change, target, strobe_local);
    join
    abt_log::check(abt_time_diff(strobe_local, target) >= 0 && abt_time_diff(strobe_local, target) < longint'(env.gates.increment),
                   {what, ", strobe"}, $sformatf("within a clock of %s", abt_time_str(target)), abt_time_str(strobe_local));

    // OPER_BANK after every clock that may hold the switch, against the model's outcome
    wait_local(w + env.gates.clocks(3));
    t.cycles(3);
    env.apb.read(RegQbvStatus, status);
    switch_moved = status[0] == bank_before;
    model_moved = env.gates.switches == switches_before;
    outcome = model_moved ? "moved" : "taken at W";
    abt_log::check(switch_moved == model_moved && status[1] == env.gates.pending, {what, ", switch at W"},
                   $sformatf("%s, CHANGE_PENDING %0d", outcome, env.gates.pending), $sformatf("QBV_STATUS 0x%0x", status));
    strobe_ns = abt_time_diff_ns(strobe_local, w);
    if (abt_time_diff(strobe_local, w) < 0)
      abt_log::check(model_moved, {what, ", model"}, "switch moved by a strobe before W", "taken");
    if (abt_time_diff(strobe_local, w + env.gates.clocks(3)) >= 0)
      abt_log::check(!model_moved, {what, ", model"}, "switch taken before a strobe 3 clocks after W", "moved");
    if (switch_moved) moved++;
    else taken++;

    t.wait_gate_frame(uid, 80_000, f);
    t.wait_gate_switch();
    points++;
    if (f == null) return;
    start_ns = abt_time_diff_ns(f.first_local, w);
    end_ns = start_ns + (longint'(p.len + 24) * 4 + 4) / 5;
    if (start_ns < 0 && end_ns > 0) across_w++;
    if (switch_moved && start_ns >= 100) held_for_running++;
    if (start_ns < earliest_start_ns) earliest_start_ns = start_ns;
    if (start_ns > latest_start_ns) latest_start_ns = start_ns;
    $display("MOVED %s: strobe at W%0d ns, switch %s, frame on m_eth W%0d to W%0d ns", what, strobe_ns, outcome, start_ns,
             end_ns);
  endtask

  task run();
    env.gates.status_checks = 1;
    t.gate_setup(0, 0);
    env.write(RegR2ePcpMap, 32'h7654_3210);
    t.cycles(100);
    foreach (plan[i]) run_point(plan[i]);
    t.drain(100_000);
    t.final_checks();

    abt_log::figure("moved_points", $sformatf("%0d", points));
    abt_log::figure("moved_switches_moved", $sformatf("%0d", moved));
    abt_log::figure("moved_switches_taken_at_w", $sformatf("%0d", taken));
    abt_log::figure("moved_frames_across_w", $sformatf("%0d", across_w));
    abt_log::figure("moved_frames_held_for_the_running_list", $sformatf("%0d", held_for_running));
    abt_log::figure("moved_frame_starts", $sformatf("W%0d to W%0d ns", earliest_start_ns, latest_start_ns));
    abt_log::figure("moved_frames_checked", $sformatf("%0d", env.gates.judged));
    abt_log::check(env.gates.judged >= points && points > 0, "frames checked by the gate model",
                   $sformatf("every point's frame, %0d", points), $sformatf("%0d", env.gates.judged));
    abt_log::check(env.gates.exempt_unknown + env.gates.end_unchecked + env.gates.exempt_step == 0,
                   "frames the gate model left unchecked", "none",
                   $sformatf("%0d", env.gates.exempt_unknown + env.gates.end_unchecked + env.gates.exempt_step));
  endtask
endclass

task automatic abt_moved_run(abt_tests t);
  abt_moved_tests m;
  m = new(t);
  case (t.name)
    // The filed case: a 400-byte class 0 frame about 140 ns ahead of W and the rewrite 39 ns
    // before W, both swept by clocks. Then other lengths, and a class 7 jumbo 2 us ahead.
    "gates_moved_rewrite": begin
      for (int arrival = -12; arrival <= 12; arrival += 3)
        for (int write = -4; write <= 4; write += 4) m.add(0, 0, 400, 117 + m.clock_ns(arrival), -39 + m.clock_ns(write));
      m.add(0, 0, 60, 117, -39);
      m.add(0, 0, 1_514, 117, -39);
      m.add(0, 0, 4_700, 117, -39);
      m.add(0, 0, 9_212, 2_400, -39);
      m.add(0, 7, 7_955, 2_200, -39);
      m.add(0, 7, 9_212, 2_400, -39);
      m.add(0, 7, 400, 117, -39);
    end
    // A CHANGE with the same length, cycle and base, its pready swept by clocks around 6 ns before W
    "gates_moved_change": begin
      for (int write = -12; write <= 12; write++) m.add(1, 0, 400, 76, -6 + m.clock_ns(write));
      for (int arrival = -12; arrival <= 12; arrival += 4) m.add(1, 0, 400, 76 + m.clock_ns(arrival), -6);
      m.add(1, 0, 60, 97, -6);
      m.add(1, 0, 9_212, 2_400, -6);
      m.add(1, 7, 7_955, 2_200, -6);
      m.add(1, 7, 1_514, 97, -6);
    end
    // Strobes in the clocks around W, both kinds, with W at three places between two clocks.
    // Then W on a multiple of 2^32 ns, where the block switches a clock later.
    "gates_moved_late": begin
      for (int write = -2; write <= 5; write++) begin
        for (int change = 0; change < 2; change++) begin
          m.add(1'(change), 0, 400, 117, m.clock_ns(write), (write + 2) % 3);
          m.add(1'(change), 7, 7_955, 2_200, m.clock_ns(write), (write + 3) % 3);
        end
      end
      for (int write = 0; write <= 9; write++)
        for (int change = 0; change < 2; change++) m.add(1'(change), 0, 400, 117, write, 0, 1);
    end
    default: abt_log::error("plusarg +test", "a gates_moved test", t.name);
  endcase
  m.run();
endtask
