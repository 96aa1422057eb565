// Gate list turned off after it has run, and turned on again

// The bound covers the path from the last beat on s_radio to the first on m_eth, which is
// the 200 cycles to egate that the order check allows, the 4-clock verdict and about 17
// clocks of fetch (about 620 ns). What tells an open gate from a closed one is the closed
// time ahead of each frame (ListOffClosedNs, checked on every frame sent with ENABLE low).
// Any bound well under those 10 us would do as well.
localparam longint ListOffBoundNs = 1_000;

// Start slack after an opening
localparam longint ListOffOpeningNs = DropSlackNs + GuardAllowanceNs;

// Least closed time ahead
localparam longint ListOffClosedNs = 10_000;

class abt_list_off_run;
  abt_tests tests;
  abt_block_env env;
  mailbox #(abt_frame) arrivals;
  mailbox #(abt_frame) departures;
  abt_tb_time_t last_in[int unsigned];
  abt_frame sent[int unsigned];
  abt_gate_list first_list;
  int unsigned prompt_checked;
  int unsigned opening_checked;
  int unsigned release_checked;
  longint least_closed_ns;
  longint longest_prompt_ns;

  function new(abt_tests tests);
    this.tests = tests;
    env = tests.envs[0];
    arrivals = env.radio_in_monitor.subscribe();
    departures = env.eth_out_monitor.subscribe();
    least_closed_ns = 64'sh7FFF_FFFF_FFFF_FFFF;
  endfunction

  function void collect();
    abt_frame f;
    int unsigned uid;
    while (arrivals.try_get(f))
      if (f.len() > 16 && abt_get_tag(f.data, f.len() - 16, uid)) last_in[uid] = f.last_local;
    while (departures.try_get(f))
      if (!f.abort && abt_get_tag(f.data, f.len(), uid)) sent[uid] = f;
  endfunction

  // Next grid position
  function bit [63:0] next_at(bit [63:0] grid, longint unsigned cycle, longint unsigned position);
    bit [63:0] now_ns;
    bit [63:0] at;
    now_ns = tests.local_ns();
    at = grid + (now_ns - grid) / cycle * cycle + position;
    if (at < now_ns + 100) at += cycle;
    return at;
  endfunction

  task wait_until(bit [63:0] at);
    if (at > tests.local_ns() + 100) tests.wait_ns(at - tests.local_ns() - 50);
    while (tests.local_ns() < at) tests.cycles(1);
  endtask

  // We also wait out the wire time of the frame to give the next one an idle port
  task await(abt_frame f, string what, output bit seen);
    bit [63:0] limit;
    limit = tests.local_ns() + 250_000;
    collect();
    while (!(sent.exists(f.uid) && last_in.exists(f.uid)) && tests.local_ns() < limit) begin
      tests.cycles(16);
      collect();
    end
    seen = sent.exists(f.uid) && last_in.exists(f.uid);
    abt_log::check(seen, $sformatf("%s: uid %0d on m_eth", what, f.uid), "sent within 250 us", "not seen");
    if (seen) wait_until(64'((sent[f.uid].first_local + abt_wire_time(sent[f.uid].len())) >> 16) + 1);
  endtask

  // Closed time left, first list
  function longint closed_left_ns(int c, abt_tb_time_t at);
    abt_tb_time_t opens;
    opens = first_list.next_change(c, at, 1, at + abt_ns(1_000_000));
    return abt_time_diff_ns(opens, at);
  endfunction

  // Prompt start after arrival
  task expect_prompt(abt_frame f, int c, bit list_off, string what);
    bit seen;
    longint delay_ns;
    longint closed_ns;
    await(f, what, seen);
    if (!seen) return;
    delay_ns = abt_time_diff_ns(sent[f.uid].first_local, last_in[f.uid]);
    closed_ns = closed_left_ns(c, last_in[f.uid]);
    $display("LISTOFF %s: uid %0d class %0d, %0d bytes, first beat %0d ns after the last beat in, first list closed %0d ns more",
             what, f.uid, c, sent[f.uid].len(), delay_ns, closed_ns);
    abt_log::check(delay_ns >= 0 && delay_ns <= ListOffBoundNs,
                   $sformatf("%s: uid %0d class %0d, %0d bytes, first beat on m_eth", what, f.uid, c, sent[f.uid].len()),
                   $sformatf("within %0d ns of its last beat on s_radio", ListOffBoundNs),
                   $sformatf("%0d ns after it", delay_ns));
    prompt_checked++;
    if (delay_ns > longest_prompt_ns) longest_prompt_ns = delay_ns;
    if (!list_off) return;
    abt_log::check(closed_ns >= ListOffClosedNs, $sformatf("%s: uid %0d arrival", what, f.uid),
                   $sformatf("at least %0d ns before the first list opens class %0d", ListOffClosedNs, c),
                   $sformatf("%0d ns before", closed_ns));
    if (closed_ns < least_closed_ns) least_closed_ns = closed_ns;
  endtask

  // Start at the next opening in list. The opening is searched from the latest of the last
  // beat in, ready (S of a held frame) and from.
  task expect_opening(abt_frame f, int c, abt_gate_list list, abt_tb_time_t from, abt_tb_time_t ready, string what);
    bit seen;
    abt_tb_time_t opens;
    longint start_ns;
    await(f, what, seen);
    if (!seen) return;
    if (abt_time_diff(last_in[f.uid], ready) > 0) ready = last_in[f.uid];
    if (abt_time_diff(from, ready) > 0) ready = from;
    opens = list.next_change(c, ready, 1, ready + abt_ns(1_000_000));
    start_ns = abt_time_diff_ns(sent[f.uid].first_local, opens);
    $display("LISTOFF %s: uid %0d class %0d, %0d bytes, first beat %0d ns after the gate opened at %s, %0d ns after the last beat in",
             what, f.uid, c, sent[f.uid].len(), start_ns, abt_time_str(opens),
             abt_time_diff_ns(sent[f.uid].first_local, last_in[f.uid]));
    abt_log::check(start_ns >= 0 && start_ns <= ListOffOpeningNs,
                   $sformatf("%s: uid %0d class %0d, %0d bytes, first beat on m_eth", what, f.uid, c, sent[f.uid].len()),
                   $sformatf("within %0d ns after its gate opens at %s", ListOffOpeningNs, abt_time_str(opens)),
                   $sformatf("%0d ns after it", start_ns));
    opening_checked++;
  endtask

  // Held frame release at S
  task expect_release(abt_frame f, int c, abt_tb_time_t s_local, string what);
    bit seen;
    longint late;
    longint closed_ns;
    await(f, what, seen);
    if (!seen) return;
    late = abt_time_diff(sent[f.uid].first_local, s_local);
    closed_ns = closed_left_ns(c, s_local);
    $display("LISTOFF %s: uid %0d class %0d, %0d bytes, first beat %0d ns after S, first list closed %0d ns more at S",
             what, f.uid, c, sent[f.uid].len(), abt_time_diff_ns(sent[f.uid].first_local, s_local), closed_ns);
    abt_log::check(late >= 0 && late <= abt_time_diff(env.gates.clocks(2), 0),
                   $sformatf("%s: uid %0d class %0d, %0d bytes, first beat on m_eth", what, f.uid, c, sent[f.uid].len()),
                   $sformatf("within 2 cycles of S at %s", abt_time_str(s_local)),
                   $sformatf("at %s", abt_time_str(sent[f.uid].first_local)));
    abt_log::check(closed_ns >= ListOffClosedNs, $sformatf("%s: uid %0d S", what, f.uid),
                   $sformatf("at least %0d ns before the first list opens class %0d", ListOffClosedNs, c),
                   $sformatf("%0d ns before", closed_ns));
    release_checked++;
  endtask

  // Queued frames leave one after another once ENABLE falls. Each is timed from the write
  // plus the wire time of the queued frames that left ahead of it.
  task expect_drained(abt_frame queued[$], abt_tb_time_t off_at, string what);
    abt_frame out;
    abt_tb_time_t ready;
    bit seen;
    longint delay_ns;
    int i;
    int j;
    for (i = 0; i < queued.size(); i++) await(queued[i], what, seen);
    for (i = 0; i < queued.size(); i++) begin
      if (!sent.exists(queued[i].uid)) continue;
      out = sent[queued[i].uid];
      ready = off_at;
      for (j = 0; j < queued.size(); j++)
        if (j != i && sent.exists(queued[j].uid) && sent[queued[j].uid].first_cycle < out.first_cycle)
          ready += abt_wire_time(sent[queued[j].uid].len());

      // Rounded to the nearest ns. The wire times are rounded up and local time is truncated,
      // which can put a start that is exactly on time a few units of 2^-16 ns before ready.
      delay_ns = abt_time_diff_ns(out.first_local + (abt_ns(1) >> 1), ready);
      $display("LISTOFF %s: uid %0d, %0d bytes, first beat %0d ns after ENABLE fell and the frames ahead left the wire",
               what, queued[i].uid, out.len(), delay_ns);
      abt_log::check(delay_ns >= 0 && delay_ns <= ListOffBoundNs,
                     $sformatf("%s: uid %0d, %0d bytes, first beat on m_eth", what, queued[i].uid, out.len()),
                     $sformatf("within %0d ns after the write plus the wire time of the frames ahead", ListOffBoundNs),
                     $sformatf("%0d ns after it", delay_ns));
      prompt_checked++;
    end
  endtask
endclass

task abt_tests::test_gates_list_off();
  abt_block_env env;
  abt_list_off_run run;
  abt_frame f;
  abt_frame queued[$];
  abt_gate_list fresh;
  abt_tb_time_t s_local;
  abt_tb_time_t off_at;
  bit [63:0] base;
  bit [63:0] fresh_base;
  bit [31:0] status;
  bit [31:0] control;
  int c;
  int i;
  int len;
  env = envs[0];
  env.gates.status_checks = 1;
  env.gates.judge_from_request = 1;
  run = new(this);
  bring_up();
  add_streams(1, 0, 1, 2);
  add_streams(1, 1, 1, 5);
  prime_ports();

  // first list
  base = (local_ns() / 100_000 + 2) * 100_000;
  qbv_program('{8'hFF, 8'h81}, '{32'd10_000, 32'd90_000}, 100_000, base);
  wait_gate_switch();
  run.first_list = env.gates.oper;

  // list in force
  run.wait_until(run.next_at(base, 100_000, 15_000));
  f = radio_best_effort(0, rng.range(60, 1514));
  send_radio(f);
  run.expect_prompt(f, 0, 0, "class 0, list in force");

  run.wait_until(run.next_at(base, 100_000, 20_000));
  f = radio_best_effort(3, rng.range(60, 1514));
  send_radio(f);
  run.expect_opening(f, 3, run.first_list, 0, 0, "class 3, list in force");

  run.wait_until(run.next_at(base, 100_000, 15_000));
  s_local = at_ns(run.next_at(base, 100_000, 40_000));
  f = held_frame_at(0, rng.range(60, 1514), s_local);
  send_radio(f);
  run.expect_opening(f, 2, run.first_list, 0, s_local, "held class 2, list in force");

  // queued when ENABLE falls
  run.wait_until(run.next_at(base, 100_000, 12_000));
  queued = {};
  queued.push_back(radio_best_effort(1, rng.range(60, 1514)));
  queued.push_back(radio_best_effort(4, rng.range(60, 1514)));
  queued.push_back(radio_best_effort(6, rng.range(60, 1514)));
  for (i = 0; i < queued.size(); i++) send_radio(queued[i]);
  wait_sources();
  run.wait_until(run.next_at(base, 100_000, 20_000));
  run.collect();
  for (i = 0; i < queued.size(); i++)
    abt_log::check(!run.sent.exists(queued[i].uid), $sformatf("queued uid %0d before ENABLE falls", queued[i].uid),
                   "held by the closed gate", "already sent");
  env.apb.write(RegQbvCtrl, 0);
  off_at = now_local();
  run.expect_drained(queued, off_at, "queued when ENABLE fell");

  // closed classes with ENABLE low
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b101, "QBV_STATUS with ENABLE low after one switch",
                 "OPER_VALID 1, CHANGE_PENDING 0, OPER_BANK 1", $sformatf("0x%x", status));
  env.apb.read(RegQbvCtrl, control);
  abt_log::check(control[1:0] == 2'b00, "QBV_CTRL after the write of 0", "ENABLE 0", $sformatf("0x%x", control));
  for (i = 0; i < 12; i++) begin
    run.wait_until(run.next_at(base, 100_000, 25_000 + longint'(i % 4) * 15_000));
    if (i % 4 == 3) begin
      s_local = now_local() + abt_ns(15_000);
      c = i % 8 == 3 ? 2 : 5;
      f = held_frame_at(c == 2 ? 0 : 1, rng.range(60, 1514), s_local);
      send_radio(f);
      run.expect_release(f, c, s_local, "held frame, list off");
    end else begin
      c = 1 + int'(rng.below(6));
      len = i == 1 ? 9_212 : traffic.random_len(60, 9_212);
      f = radio_best_effort(c, len);
      send_radio(f);
      run.expect_prompt(f, c, 1, "list off");
    end
  end
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b101, "QBV_STATUS with ENABLE low after frames",
                 "OPER_VALID 1, CHANGE_PENDING 0, OPER_BANK 1", $sformatf("0x%x", status));

  // ENABLE set again
  run.wait_until(run.next_at(base, 100_000, 20_000));
  env.apb.write(RegQbvCtrl, 1);
  run.wait_until(run.next_at(base, 100_000, 22_000));
  f = radio_best_effort(7, rng.range(60, 1514));
  send_radio(f);
  run.expect_prompt(f, 7, 0, "class 7, ENABLE set again");
  run.wait_until(run.next_at(base, 100_000, 30_000));
  f = radio_best_effort(4, rng.range(60, 1514));
  send_radio(f);
  run.expect_opening(f, 4, run.first_list, 0, 0, "class 4, ENABLE set again");

  // ENABLE low again
  run.wait_until(run.next_at(base, 100_000, 20_000));
  env.apb.write(RegQbvCtrl, 0);
  run.wait_until(run.next_at(base, 100_000, 25_000));
  f = radio_best_effort(5, rng.range(60, 1514));
  send_radio(f);
  run.expect_prompt(f, 5, 1, "list off again");

  // CHANGE with ENABLE set
  run.wait_until(run.next_at(base, 100_000, 30_000));
  fresh_base = local_ns() + 30_000;
  qbv_program('{8'h0F, 8'hF0}, '{32'd8_000, 32'd32_000}, 40_000, fresh_base);

  // We send class 6 because the first list keeps it closed from here to the switch 30 us on,
  // and the frame must wait for an opening in the new list.
  f = radio_best_effort(6, rng.range(60, 1514));
  send_radio(f);
  wait_gate_switch();
  fresh = env.gates.oper;
  run.expect_opening(f, 6, fresh, at_ns(fresh_base), 0, "class 6 across CHANGE with ENABLE");

  run.wait_until(run.next_at(fresh_base, 40_000, 12_000));
  f = radio_best_effort(2, rng.range(60, 1514));
  send_radio(f);
  run.expect_opening(f, 2, fresh, 0, 0, "class 2, new list");
  env.apb.read(RegQbvStatus, status);
  abt_log::check(status[2:0] == 3'b100, "QBV_STATUS after the second switch", "OPER_VALID 1, CHANGE_PENDING 0, OPER_BANK 0",
                 $sformatf("0x%x", status));

  // traffic under the new list
  for (i = 0; i < frames; i++) begin
    pace_radio();
    if (rng.below(4) == 0) send_radio(radio_for_stream(int'(rng.below(2)), rng.range(60, 1514), 20_000 + rng.below(40_000)));
    else send_radio(radio_best_effort(int'(rng.below(8)), traffic.random_len(60, 1514)));
    cycles(rng.range(300, 1500));
  end
  drain(300_000);
  final_checks();

  abt_log::figure("list_off.prompt_frames", $sformatf("%0d", run.prompt_checked));
  abt_log::figure("list_off.frames_at_an_opening", $sformatf("%0d", run.opening_checked));
  abt_log::figure("list_off.held_releases", $sformatf("%0d", run.release_checked));
  abt_log::figure("list_off.longest_prompt_ns", $sformatf("%0d", run.longest_prompt_ns));
  abt_log::figure("list_off.least_closed_time_ns", $sformatf("%0d", run.least_closed_ns));
  abt_log::check(run.prompt_checked == 15 && run.opening_checked == 5 && run.release_checked == 3,
                 "frames measured", "15 prompt, 5 at an opening, 3 held releases",
                 $sformatf("%0d, %0d, %0d", run.prompt_checked, run.opening_checked, run.release_checked));
  abt_log::check(env.gates.switches == 2, "switches in the model", "2", $sformatf("%0d", env.gates.switches));
  require_cover(GateCoverClosed, name);
endtask
