// Gates enabled before the first switch of a list

// The unit latencies from tlast on s_radio to the first beat on m_eth add up to about 65
// cycles (parse 4, bufm 21, seq 7, egate about 32 with the pause after a CHANGE write). We
// allow 360 cycles (1 us), still far below the 40 us that every frame keeps from the switch.
localparam longint BeforeSwitchBoundCycles = 360;
localparam longint BeforeSwitchWaitNs = 20_000;
localparam longint BeforeSwitchMarginNs = 40_000;

// One frame alone on the path
task abt_tests::before_switch_frame(abt_frame sent, int tclass, bit held, bit [63:0] s_ns, string phase,
                                    output longint delay);
  abt_block_env env;
  abt_frame f;
  abt_frame found;
  int unsigned uid;
  int unsigned seen;
  longint unsigned begin_ps;
  longint units;
  string what;
  env = envs[0];
  uid = sent.uid;
  delay = -1;
  what = $sformatf("%s: %s class %0d frame of %0d bytes (uid %0d)", phase, held ? "held" : "best-effort", tclass,
                   sent.len() - 16, uid);

  while (gate_frames.try_get(f)) ;
  send_radio(sent);
  found = null;
  begin_ps = $time;
  while (found == null && ($time - begin_ps) / 1000 < BeforeSwitchWaitNs) begin
    if (gate_frames.try_get(f)) begin
      if (!f.abort && abt_get_tag(f.data, f.len(), seen) && seen == uid) found = f;
    end else cycles(4);
  end
  if (found == null) begin
    abt_log::error(what, held ? "first beat on m_eth within 2 cycles of S" :
                   $sformatf("first beat on m_eth within %0d cycles of its tlast on s_radio", BeforeSwitchBoundCycles),
                   $sformatf("not on m_eth %0d us after it was sent", BeforeSwitchWaitNs / 1000));
    return;
  end

  if (held) begin
    units = abt_time_diff(found.first_sched - env.tmon.sched_offset, at_ns(s_ns));
    delay = units / longint'(env.gates.increment);
    abt_log::check(units >= 0 && units <= 2 * longint'(env.gates.increment), what, "first beat within 2 cycles of S",
                   $sformatf("%s after S", abt_time_str(abt_tb_time_t'(units))));
  end else begin
    delay = longint'(found.first_cycle) - longint'(sent.last_cycle);
    abt_log::check(delay > 0 && delay <= BeforeSwitchBoundCycles, what,
                   $sformatf("first beat within %0d cycles of its tlast on s_radio", BeforeSwitchBoundCycles),
                   $sformatf("%0d cycles", delay));
  end
  $display("BEFORE %s: %s class %0d, %0d bytes, first beat %0d cycles after %s", phase, held ? "held" : "best effort",
           tclass, sent.len() - 16, delay, held ? "S" : "tlast");

  // wire idle again
  cycles(200);
endtask

task abt_tests::test_gates_before_switch();
  abt_block_env env;
  bit [31:0] status;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [63:0] w_ns;
  bit [63:0] s_ns;
  int order[8];
  int plan_class[$];
  bit plan_held[$];
  int plan_len[$];
  int swap;
  int round;
  int tclass;
  int kind;
  int status_reads;
  int skipped;
  int i;
  int k;
  longint delay;
  longint worst_best_effort;
  longint worst_held;
  longint unsigned checked_before;
  string phase;
  env = envs[0];
  env.gates.judge_from_request = 1;
  env.gates.status_checks = 1;
  gate_frames = env.eth_out_monitor.subscribe();
  bring_up();
  for (tclass = 0; tclass < 8; tclass++) add_streams(1, tclass, 1, 3'(tclass));
  prime_ports();
  read_gate_drops(0, drops_before);
  worst_best_effort = 0;
  worst_held = 0;
  status_reads = 0;
  skipped = 0;
  for (i = 0; i < 8; i++) order[i] = i;

  // ENABLE alone
  env.apb.write(RegQbvCtrl, 32'h1);
  cycles(10);
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b000, "QBV_STATUS with ENABLE set and no request",
                 "OPER_VALID 0 CHANGE_PENDING 0 OPER_BANK 0", $sformatf("0x%x", status));
  phase = "enabled, no list";
  for (round = 0; round < 2; round++) begin
    for (i = 7; i > 0; i--) begin
      k = rng.below(i + 1);
      swap = order[i];
      order[i] = order[k];
      order[k] = swap;
    end
    for (i = 0; i < 8; i++) begin
      tclass = order[i];
      if (round == 0) begin
        before_switch_frame(radio_best_effort(tclass, traffic.random_len(60, 1514)), tclass, 0, 0, phase, delay);
        if (delay > worst_best_effort) worst_best_effort = delay;
      end else begin
        s_ns = local_ns() + 8_000;
        before_switch_frame(held_frame_at(tclass, rng.range(60, 1514), at_ns(s_ns)), tclass, 1, s_ns, phase, delay);
        if (delay > worst_held) worst_held = delay;
      end
    end
  end

  // first list, 300 us ahead
  w_ns = (local_ns() + 300_000) / 1_000 * 1_000;
  qbv_program('{8'h80, 8'hFF}, '{32'd14_000, 32'd6_000}, 20_000, w_ns);
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b010, "QBV_STATUS just after the CHANGE write",
                 "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0", $sformatf("0x%x", status));
  abt_log::check(env.gates.switch_lo == at_ns(w_ns) && env.gates.switch_hi == at_ns(w_ns), "model switch instant",
                 abt_time_str(at_ns(w_ns)), abt_time_str(env.gates.switch_lo));

  // every class, then the jumbos
  for (round = 0; round < 2; round++) begin
    for (i = 7; i > 0; i--) begin
      k = rng.below(i + 1);
      swap = order[i];
      order[i] = order[k];
      order[k] = swap;
    end
    for (i = 0; i < 8; i++) begin
      plan_class.push_back(order[i]);
      plan_held.push_back(0);
      plan_len.push_back(traffic.random_len(60, 1514));
      plan_class.push_back(order[i]);
      plan_held.push_back(1);
      plan_len.push_back(rng.range(60, 1514));
    end
  end
  plan_class.push_back(0);
  plan_held.push_back(0);
  plan_len.push_back(9_212);
  plan_class.push_back(0);
  plan_held.push_back(1);
  plan_len.push_back(9_212);

  phase = "CHANGE written, switch pending";
  for (i = 0; i < plan_class.size(); i++) begin
    tclass = plan_class[i];
    if (local_ns() + BeforeSwitchMarginNs > w_ns) begin
      skipped++;
      continue;
    end
    if (plan_held[i]) begin
      // The release target needs S at least 2 us after the last beat.
      s_ns = local_ns() + 4_000 + 64'((plan_len[i] + 40) * 4 / 5);
      before_switch_frame(held_frame_at(tclass, plan_len[i], at_ns(s_ns)), tclass, 1, s_ns, phase, delay);
      if (delay > worst_held) worst_held = delay;
    end else begin
      before_switch_frame(radio_best_effort(tclass, plan_len[i]), tclass, 0, 0, phase, delay);
      if (delay > worst_best_effort) worst_best_effort = delay;
    end
    env.apb.read(RegQbvStatus, status);
    status_reads++;
    abt_log::check(status[2:0] == 3'b010, $sformatf("QBV_STATUS %0d ns before the switch", w_ns - local_ns()),
                   "OPER_VALID 0 CHANGE_PENDING 1 OPER_BANK 0", $sformatf("0x%x", status));
  end
  abt_log::check(skipped == 0, "frames sent before the switch", "all of them at least 40 us ahead of it",
                 $sformatf("%0d of %0d left out", skipped, plan_class.size()));
  read_gate_drops(0, drops_after);
  abt_log::check(drops_after == drops_before, "R2E_DROP_GATE_WINDOW before the first switch", "unchanged",
                 $sformatf("+%0d", drops_after - drops_before));

  wait_gate_switch();
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b101, "QBV_STATUS after the first switch", "OPER_VALID 1 CHANGE_PENDING 0 OPER_BANK 1",
                 $sformatf("0x%x", status));

  // traffic under the list
  checked_before = env.gates.checked;
  for (i = 0; i < frames; i++) begin
    pace_radio();
    kind = rng.below(10);
    tclass = rng.below(8);
    if (kind < 4) send_radio(radio_for_stream(tclass, rng.range(60, 1514), 20_000 + rng.below(80_000)));
    else if (kind < 5) send_radio(radio_best_effort(tclass, 4_000));
    else send_radio(radio_best_effort(tclass, traffic.random_len(60, 1514)));
    cycles(rng.range(300, 1500));
  end
  drain(300_000);
  final_checks();
  abt_log::figure("worst_best_effort_cycles_after_tlast", $sformatf("%0d", worst_best_effort));
  abt_log::figure("worst_held_cycles_after_s", $sformatf("%0d", worst_held));
  abt_log::figure("qbv_status_reads_while_pending", $sformatf("%0d", status_reads));
  abt_log::check(env.gates.switches == 1, "switches in the model", "1", $sformatf("%0d", env.gates.switches));
  abt_log::check(env.gates.checked - checked_before >= frames / 2, "frames checked against the list after the switch",
                 $sformatf("at least %0d", frames / 2), $sformatf("%0d", env.gates.checked - checked_before));
  require_cover(GateCoverClosed, name);
endtask
