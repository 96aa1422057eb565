// Tests of the gate control list at the top level

  // A best-effort radio frame of one class (through the PCP map, identity at reset)
  function abt_frame radio_best_effort(int tclass, int len);
    abt_frame_spec spec;
    spec = traffic.best_effort_spec(len);
    spec.vlan = 1;
    spec.pcp = 3'(tclass);
    return traffic.radio_frame(traffic.make(spec), sender_time(), 0, StreamNone);
  endfunction

  // Polls QBV_STATUS until the switch and compares its time with the model's instant.
  // The swap falls between the sample of the last read that saw CHANGE_PENDING and the
  // sample of the first that did not, and gates follow local time by three clocks.
  task wait_gate_switch(int end_index = 0, int unsigned limit = 200_000);
    abt_block_env env;
    bit [31:0] status;
    abt_tb_time_t pending_seen;
    abt_tb_time_t cleared_seen;
    bit pending_read;
    int unsigned polls;
    env = envs[end_index];
    polls = 0;
    pending_read = 0;
    do begin
      env.apb.read(RegQbvStatus, status);
      if (status[1]) begin
        pending_seen = env.tmon.now;
        pending_read = 1;
      end
      cleared_seen = env.tmon.now;
      polls++;
    end while (status[1] && polls < limit);
    abt_log::check(!status[1] && status[2], $sformatf("%s QBV_STATUS after a change request", env.name),
                   "switched, OPER_VALID set", $sformatf("0x%x", status));
    abt_log::check(env.gates.switches > 0 && !env.gates.pending, $sformatf("%s model switch", env.name),
                   "done when CHANGE_PENDING fell", env.gates.pending ? "still pending" : "no switch");
    abt_log::check(abt_time_diff(cleared_seen, env.gates.switch_lo) >= 0,
                   $sformatf("%s CHANGE_PENDING fall", env.name), $sformatf("not before %s", abt_time_str(env.gates.switch_lo)),
                   $sformatf("read at %s", abt_time_str(cleared_seen)));
    if (pending_read)
      abt_log::check(abt_time_diff(pending_seen, env.gates.switch_hi + env.gates.clocks(3)) <= 0,
                     $sformatf("%s CHANGE_PENDING fall", env.name),
                     $sformatf("by %s", abt_time_str(env.gates.switch_hi + env.gates.clocks(3))),
                     $sformatf("still set at %s", abt_time_str(pending_seen)));
  endtask

  // Kept out of finish(): a loop there clashes with the unnamed blocks of the extern test
  // tasks in Verilator 5.052 (duplicate VARSCOPE)
  function void report_gates();
    foreach (envs[i]) begin
      envs[i].gates.report();
      envs[i].tmon.report();
    end
  endfunction

  task require_cover(string point, string test);
    abt_log::check(abt_cover::hits.exists(point) && abt_cover::hits[point] > 0, $sformatf("cover point %s in %s", point, test),
                   "hit", "never");
  endtask

  task read_gate_drops(int end_index, output bit [31:0] value);
    envs[end_index].apb.read(abt_r2e_drop_reg(DropGateWindow), value);
  endtask

  // A list from a base in the past, then a switch to another grid while held and best-effort frames flow
  task test_gates_switch();
    abt_block_env env;
    bit [63:0] second_base;
    env = envs[0];
    bring_up();
    add_streams(4, 0, 1, 7);
    prime_ports();
    qbv_program('{8'h81, 8'h06, 8'h78, 8'h88, 8'h01}, '{32'd6_000, 32'd4_000, 32'd5_000, 32'd2_000, 32'd3_000}, 20_000,
                64'd1_000);
    wait_gate_switch();

    for (int i = 0; i < frames; i++) begin
      int kind;
      if (i == frames / 2) begin
        second_base = now_local() >> 16;
        second_base += 40_000 + rng.below(10_000);
        qbv_program('{8'h0F, 8'hF0, 8'h33, 8'hCC}, '{32'd3_000, 32'd3_000, 32'd1_000, 32'd5_000}, 12_000, second_base);
        fork
          wait_gate_switch();
        join_none
      end
      pace_radio();
      kind = rng.below(40);
      // 4,000 bytes fit class 1 only in the first list, 9,212 bytes fit class 0 only in the first list
      if (kind < 12) send_radio(radio_for_stream(rng.below(4), rng.range(60, 1514), 20_000 + rng.below(100_000)));
      else if (kind < 14) send_radio(radio_best_effort(1, 4_000));
      else if (kind < 15) send_radio(radio_best_effort(0, 9_212));
      else send_radio(radio_best_effort(rng.below(7), traffic.random_len(60, 1514)));
      cycles(rng.range(300, 1500));
    end
    drain(400_000);
    final_checks();
    abt_log::check(env.gates.switches == 2, "switches in the model", "2", $sformatf("%0d", env.gates.switches));
    require_cover(GateCoverClosed, name);
    require_cover(GateCoverGuard, name);
    require_cover(GateCoverDrop, name);
  endtask

  // A held jumbo frame due shortly before a switch to a list that closes its class at once
  task test_gates_jumbo_switch();
    abt_block_env env;
    env = envs[0];
    bring_up();
    add_streams(1, 0, 1, 2);
    prime_ports();
    // class 2 open for the first 12 us of every 20 us
    qbv_program('{8'h04, 8'hFB}, '{32'd12_000, 32'd8_000}, 20_000, 0);
    wait_gate_switch();

    for (int round = 0; round < 4; round++) begin
      bit long_window;
      longint lead_ns;
      bit [63:0] at;
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      longint unsigned sent_before;
      bit dropped;

      // The switch is 10 us into a cycle of the first list, 2 us before class 2 would close.
      // Due 6 us before it the jumbo (7,517 ns with the allowance) must wait for the second
      // list, which either has a 14 us window for it or only 4 us and drops it.
      long_window = round % 2;
      lead_ns = round < 2 ? 6_000 : 9_000;
      at = now_local() >> 16;
      at = (at + 60_000) / 20_000 * 20_000 + 10_000;
      if (long_window) qbv_program('{8'hFB, 8'h04}, '{32'd6_000, 32'd14_000}, 20_000, at);
      else qbv_program('{8'hFB, 8'h04}, '{32'd16_000, 32'd4_000}, 20_000, at);
      read_gate_drops(0, drops_before);
      sent_before = env.r2e.counts.sent;
      send_radio(radio_for_stream(0, 9_212, longint'(at) - lead_ns - longint'(now_local() >> 16)));
      wait_gate_switch();
      wait_ns(30_000);
      read_gate_drops(0, drops_after);
      dropped = !long_window && lead_ns < 7_517;
      abt_log::check(drops_after - drops_before == 32'(dropped),
                     $sformatf("round %0d jumbo due %0d ns before a switch to a %0d us window", round, lead_ns,
                               long_window ? 14 : 4), dropped ? "dropped as too long" : "sent",
                     $sformatf("R2E_DROP_GATE_WINDOW +%0d, %0d sent", drops_after - drops_before,
                               env.r2e.counts.sent - sent_before));
      abt_log::check(env.r2e.counts.sent - sent_before == longint'(!dropped), $sformatf("round %0d jumbo on m_eth", round),
                     dropped ? "none" : "one", $sformatf("%0d", env.r2e.counts.sent - sent_before));

      // Back to the first list at one of its cycle starts, with a jumbo due 3 us before it.
      // With the 4 us window in force it is judged against the first list and waits for it.
      // With the 14 us window it starts at once and crosses the switch with its gate open.
      at = now_local() >> 16;
      at = (at + 60_000) / 20_000 * 20_000;
      qbv_program('{8'h04, 8'hFB}, '{32'd12_000, 32'd8_000}, 20_000, at);
      read_gate_drops(0, drops_before);
      sent_before = env.r2e.counts.sent;
      send_radio(radio_for_stream(0, 9_212, longint'(at) - 3_000 - longint'(now_local() >> 16)));
      wait_gate_switch();
      wait_ns(20_000);
      read_gate_drops(0, drops_after);
      abt_log::check(drops_after == drops_before && env.r2e.counts.sent - sent_before == 1,
                     $sformatf("round %0d jumbo due 3 us before the switch back", round), "sent",
                     $sformatf("R2E_DROP_GATE_WINDOW +%0d, %0d sent", drops_after - drops_before,
                               env.r2e.counts.sent - sent_before));
    end
    drain(100_000);
    final_checks();
    require_cover(GateCoverGuard, name);
    require_cover(GateCoverDrop, name);
  endtask

  // Steps of -100 us and +100 us with a list running and frames queued behind closed gates;
  // the cycle of 10.3 us does not divide the step, so the gates land at a new phase
  task test_gates_step();
    abt_block_env env;
    env = envs[0];
    bring_up();
    add_streams(4, 0, 1, 7);
    prime_ports();
    qbv_program('{8'h81, 8'h06, 8'h78, 8'hFF}, '{32'd3_000, 32'd2_000, 32'd2_500, 32'd2_800}, 10_300, 0);
    wait_gate_switch();

    for (int phase = 0; phase < 3; phase++) begin
      for (int i = 0; i < frames / 3; i++) begin
        pace_radio();
        if (rng.below(3) == 0) send_radio(radio_for_stream(rng.below(4), rng.range(60, 1514), 20_000 + rng.below(150_000)));
        else send_radio(radio_best_effort(rng.below(7), traffic.random_len(60, 1514)));
        cycles(rng.range(200, 900));
      end
      if (phase == 2) break;

      // best effort waiting in its queues when the step lands
      wait_sources();
      repeat (8) send_radio(radio_best_effort(rng.below(7), rng.range(200, 1514)));
      wait_sources();
      cycles(200);
      if (phase == 0) begin
        env.step_time(-abt_ns(100_000));
        receiver_steps = -abt_ns(100_000);
      end else begin
        // a second list pending across a forward step past its base
        bit [63:0] at;
        at = now_local() >> 16;
        at += 50_000;
        qbv_program('{8'hF0, 8'h0F}, '{32'd6_000, 32'd6_000}, 12_000, at);
        env.step_time(abt_ns(100_000));
        receiver_steps = 0;
        wait_gate_switch();
      end
      cycles(800);
    end
    drain(600_000);
    env.r2e.report_release(0);
    final_checks();
    abt_log::check(env.tmon.backward_steps == 1, "backward steps seen at time_o", "1",
                   $sformatf("%0d", env.tmon.backward_steps));
    abt_log::check(env.gates.steps_seen >= 3, "steps seen by the gate model", "the load and two steps",
                   $sformatf("%0d", env.gates.steps_seen));
    require_cover(GateCoverClosed, name);
  endtask

  // A hop with a list at the receiving end, switched while frames cross the modem
  task test_hop_gates();
    abt_block_env receiver;
    bit [63:0] at;
    receiver = envs[1];
    modems[0].burst_per_million = 100_000;
    hop_setup(8);
    qbv_program('{8'h81, 8'h06, 8'h78, 8'hFF}, '{32'd3_000, 32'd2_000, 32'd2_500, 32'd2_800}, 10_300, 0, 1);
    wait_gate_switch(1);
    offer_load(0, frames / 2, 8, 1_000, 2_000);
    at = now_local(1) >> 16;
    at += 40_000;
    qbv_program('{8'hC1, 8'h3E}, '{32'd4_500, 32'd7_500}, 12_000, at, 1);
    fork
      wait_gate_switch(1);
    join_none
    offer_load(0, frames - frames / 2, 8, 1_000, 2_000);
    drain(700_000);
    report_hop();
    receiver.r2e.report_release(0);
    abt_log::figure("B.gated_releases", $sformatf("%0d", receiver.r2e.gated_released));
    final_checks();
    abt_log::check(receiver.gates.switches == 2, "switches in B's model", "2", $sformatf("%0d", receiver.gates.switches));
    require_cover(GateCoverClosed, name);
    require_cover(GateCoverGuard, name);
    require_cover(GateCoverDrop, name);
  endtask
