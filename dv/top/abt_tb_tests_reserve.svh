// Reservations changed while cells are charged, and admission once the direction drains

typedef enum {
  ReserveAdmitted,
  ReserveRefused,
  ReserveRanOut
} abt_reserve_fate_e;

// Class counters of one direction's buffer, charged frame by frame by the quota rules.
// A quota write keeps the cells already charged, so the charged total can pass the
// buffer less the in-flight reserve. Exact only while nothing is freed.
class abt_reserve_ledger;
  int reserve[8];
  int shared_limit[8];
  int reserve_used[8];
  int shared_used[8];
  int pool_used;
  int pool;
  int peak;

  function new(int unsigned reserve_in[8], int unsigned limit_in[8]);
    foreach (reserve_used[c]) begin
      reserve_used[c] = 0;
      shared_used[c] = 0;
    end
    pool_used = 0;
    peak = 0;
    set_quotas(reserve_in, limit_in);
  endfunction

  function void set_quotas(int unsigned reserve_in[8], int unsigned limit_in[8]);
    int total;
    total = 0;
    for (int c = 0; c < 8; c++) begin
      reserve[c] = int'(reserve_in[c]);
      shared_limit[c] = int'(limit_in[c]);
      total += reserve[c];
    end
    pool = int'(Cells) - InFlightReserve - total;
    if (pool < 0) pool = 0;
  endfunction

  function int charged();
    int total;
    total = pool_used;
    foreach (reserve_used[c]) total += reserve_used[c];
    return total;
  endfunction

  function int free_cells();
    return int'(Cells) - charged();
  endfunction

  // The write port takes cells before the class is known and never takes the free
  // list's last cell, so a frame that needs every free cell runs out while written.
  // A class held beyond a lowered reservation has none of it left. A pool or class
  // above its limit after a quota change refuses shared cells only, so a frame that
  // fits its reservation is still admitted.
  function abt_reserve_fate_e judge(int tclass, int cells);
    int left;
    int to_reserve;
    int to_shared;
    if (cells > free_cells() - 1) return ReserveRanOut;
    left = reserve[tclass] - reserve_used[tclass];
    if (left < 0) left = 0;
    to_reserve = cells < left ? cells : left;
    to_shared = cells - to_reserve;
    if (to_shared > 0 && (shared_used[tclass] + to_shared > shared_limit[tclass] || pool_used + to_shared > pool))
      return ReserveRefused;
    reserve_used[tclass] += to_reserve;
    shared_used[tclass] += to_shared;
    pool_used += to_shared;
    if (charged() > peak) peak = charged();
    return ReserveAdmitted;
  endfunction
endclass

// One direction under test: stimulus, the ledger, the frames seen leaving and the counters
class abt_reserve_run;
  abt_tests tests;
  abt_block_env env;
  bit radio;
  string side;
  abt_reserve_ledger ledger;
  mailbox #(abt_frame) leaving;
  int unsigned seen[int unsigned];
  int unsigned admitted[$];
  int unsigned dropped[$];
  int unsigned round_admitted;
  int unsigned refused;
  int unsigned ran_out;
  int free_lowest;
  bit [11:0] counter_regs[$];
  bit [31:0] counters_before[$];

  function new(abt_tests tests, bit radio);
    this.tests = tests;
    this.radio = radio;
    env = tests.envs[0];
    side = radio ? "R2E" : "E2R";
    leaving = radio ? env.eth_out_monitor.subscribe() : env.radio_out_monitor.subscribe();
    if (radio) for (int code = 0; code < DropReasons; code++) counter_regs.push_back(abt_r2e_drop_reg(abt_drop_e'(code)));
    else foreach (E2rDropCodes[i]) counter_regs.push_back(abt_e2r_drop_reg(abt_drop_e'(E2rDropCodes[i])));
    counter_regs.push_back(radio ? RegR2eSent : RegE2rSent);
  endfunction

  task watch();
    int trailer;
    trailer = radio ? 0 : 16;
    forever begin
      abt_frame f;
      int unsigned uid;
      leaving.get(f);
      if (f.len() < trailer + TagBytes || !abt_get_tag(f.data, f.len() - trailer, uid)) continue;
      seen[uid] = seen.exists(uid) ? seen[uid] + 1 : 1;
    end
  endtask

  function int unsigned times_seen(int unsigned uid);
    return seen.exists(uid) ? seen[uid] : 0;
  endfunction

  // A new ledger for each round, which starts with every cell free
  function void new_ledger();
    round_admitted = 0;
    refused = 0;
    ran_out = 0;
    free_lowest = int'(Cells);
    if (radio) ledger = new(env.cfg.r2e_reserve, env.cfg.r2e_shared_limit);
    else ledger = new(env.cfg.e2r_reserve, env.cfg.e2r_shared_limit);
  endfunction

  task write_quota(int tclass, int reserve, int limit);
    env.write((radio ? RegR2eQuota : RegE2rQuota) + 12'(4 * tclass), {4'h0, 12'(limit), 4'h0, 12'(reserve)});
    if (ledger == null) return;
    if (radio) ledger.set_quotas(env.cfg.r2e_reserve, env.cfg.r2e_shared_limit);
    else ledger.set_quotas(env.cfg.e2r_reserve, env.cfg.e2r_shared_limit);
  endtask

  function void egress(bit on);
    if (radio) env.eth_sink.enabled = on;
    else env.radio_sink.enabled = on;
  endfunction

  // Ports primed, egress stopped, counters read
  task start();
    bit [31:0] value;
    fork
      watch();
    join_none
    egress(0);
    new_ledger();
    foreach (counter_regs[i]) begin
      env.read(counter_regs[i], value);
      counters_before.push_back(value);
    end
  endtask

  // A frame of stream 0xFFF whose PCP picks its class through the reset PCP map
  function abt_frame make(int tclass, int len);
    abt_frame inner;
    inner = tests.class_frame(tclass, len);
    if (!radio) return inner;
    return tests.traffic.radio_frame(inner, tests.sender_time(), 16'd0, StreamNone);
  endfunction

  // The scoreboard's quota bound has an 8-cell margin and knows nothing of frames that
  // run out of cells, so each frame gets the fate the ledger gives it
  function void settle_fate(int unsigned uid, int tclass, abt_reserve_fate_e fate);
    abt_expect e;
    e = null;
    if (radio) begin
      foreach (env.r2e.queues[tclass][i]) if (env.r2e.queues[tclass][i].uid == uid) e = env.r2e.queues[tclass][i];
    end else begin
      foreach (env.e2r.queues[tclass][i]) if (env.e2r.queues[tclass][i].uid == uid) e = env.e2r.queues[tclass][i];
    end
    if (e == null) begin
      abt_log::error($sformatf("%s uid %0d class %0d in the scoreboard", side, uid, tclass), "predicted", "missing");
      return;
    end
    e.fate = fate == ReserveAdmitted ? FateSend : FateMaybe;
    e.maybe_drop = DropNoBuffer;
  endfunction

  task check_free(string what);
    bit [31:0] value;
    env.read(radio ? RegR2eFreeCells : RegE2rFreeCells, value);
    abt_log::check(value == 32'(ledger.free_cells()), $sformatf("%s_FREE_CELLS %s", side, what),
                   $sformatf("%0d", ledger.free_cells()), $sformatf("%0d", value));
    if (int'(value) < free_lowest) free_lowest = int'(value);
  endtask

  // count frames of one class back to back. Cells come back to the list some cycles after
  // a drop, so only single frames are sent where one may run out.
  task frames(int tclass, int len, int count, abt_reserve_fate_e plan, string what);
    int unsigned uids[$];
    abt_reserve_fate_e fates[$];
    for (int n = 0; n < count; n++) begin
      abt_frame f;
      abt_reserve_fate_e fate;
      f = make(tclass, len);
      fate = ledger.judge(tclass, abt_cells_of(len));
      abt_log::check(fate == plan, $sformatf("%s %s, frame %0d: ledger's fate", side, what, n), plan.name(), fate.name());
      abt_log::check(count == 1 || fate != ReserveRanOut, $sformatf("%s %s: frames back to back", side, what),
                     "none running out", "one runs out");
      uids.push_back(f.uid);
      fates.push_back(fate);
      if (fate == ReserveAdmitted) begin
        admitted.push_back(f.uid);
        round_admitted++;
      end else begin
        dropped.push_back(f.uid);
        if (fate == ReserveRanOut) begin
          ran_out++;
          abt_cover::hit("reserve_ran_out");
        end else begin
          refused++;
          abt_cover::hit("reserve_refused");
        end
      end
      if (radio) tests.send_radio(f);
      else tests.send_eth(f);
    end
    tests.wait_sources();
    tests.cycles(60);
    foreach (uids[i]) settle_fate(uids[i], tclass, fates[i]);
    check_free(what);
  endtask

  task one(int tclass, int len, abt_reserve_fate_e plan, string what);
    frames(tclass, len, 1, plan, what);
  endtask

  task check_charged(int cells, string what);
    abt_log::check(ledger.charged() == cells, $sformatf("%s charged cells %s", side, what), $sformatf("%0d", cells),
                   $sformatf("%0d", ledger.charged()));
  endtask

  // Every admitted frame left once and no dropped one at all, each dropped frame is
  // counted as no buffer and in no other counter, and every cell is back
  task drain_and_check(string when);
    bit [31:0] value;
    int unsigned missing;
    int unsigned leaked;
    egress(1);
    tests.drain(400_000);
    env.read(radio ? RegR2eFreeCells : RegE2rFreeCells, value);
    abt_log::check(value == Cells, $sformatf("%s_FREE_CELLS %s", side, when), $sformatf("%0d", Cells),
                   $sformatf("%0d", value));

    foreach (counter_regs[i]) begin
      bit [31:0] expected;
      env.read(counter_regs[i], value);
      if (i == counter_regs.size() - 1) expected = 32'(admitted.size());
      else if (counter_regs[i] == (radio ? abt_r2e_drop_reg(DropNoBuffer) : abt_e2r_drop_reg(DropNoBuffer)))
        expected = 32'(dropped.size());
      else expected = 0;
      abt_log::check(value - counters_before[i] == expected,
                     $sformatf("%s counter at 0x%03x %s, increase", side, counter_regs[i], when), $sformatf("%0d", expected),
                     $sformatf("%0d", value - counters_before[i]));
    end

    missing = 0;
    leaked = 0;
    foreach (admitted[i]) begin
      if (times_seen(admitted[i]) == 1) continue;
      missing++;
      if (missing <= 5) abt_log::error($sformatf("%s admitted uid %0d %s", side, admitted[i], when), "sent once",
                                       $sformatf("%0d times", times_seen(admitted[i])));
    end
    foreach (dropped[i]) begin
      if (times_seen(dropped[i]) == 0) continue;
      leaked++;
      if (leaked <= 5) abt_log::error($sformatf("%s dropped uid %0d %s", side, dropped[i], when), "never sent", "sent");
    end
    abt_log::figure($sformatf("%s.%s.admitted", side, when), $sformatf("%0d", round_admitted));
    abt_log::figure($sformatf("%s.%s.refused", side, when), $sformatf("%0d", refused));
    abt_log::figure($sformatf("%s.%s.ran_out", side, when), $sformatf("%0d", ran_out));
    abt_log::figure($sformatf("%s.%s.charged_peak", side, when), $sformatf("%0d", ledger.peak));
    abt_log::figure($sformatf("%s.%s.free_lowest", side, when), $sformatf("%0d", free_lowest));
  endtask

  // Raised reservation: class 0 fills the pool, then class 7 gets 100 and later 400 cells
  task raised_case();
    for (int c = 0; c < 8; c++) write_quota(c, 0, 0);
    write_quota(0, 0, 2047);
    env.write(RegE2rPcpMap, 32'h7654_3210);
    tests.prime_ports();
    start();
    abt_log::check(ledger.pool == 1901, "E2R pool with no reservation", "1901", $sformatf("%0d", ledger.pool));

    // 1,888 shared cells, then the pool shrinks under them
    frames(0, 1024, 118, ReserveAdmitted, "class 0 in the pool");
    write_quota(7, 100, 0);
    one(7, 1024, ReserveAdmitted, "class 7 within its new reservation");
    check_charged(1904, "after the raised reservation");
    one(0, 1024, ReserveRefused, "class 0 over the smaller pool");

    // Reserve short by three cells: a jumbo of class 7 within quota runs out, one cell less fits
    write_quota(7, 400, 0);
    one(7, 9212, ReserveRanOut, "class 7 jumbo with 144 cells free");
    one(7, 143 * 64, ReserveAdmitted, "class 7 frame of 143 cells");
    one(7, 60, ReserveRanOut, "class 7 with one cell free");
    one(0, 60, ReserveRanOut, "class 0 with one cell free");
    drain_and_check("after_change");

    // Admission exact again: pool of 1,501 and class 7's 400 met and missed by one cell
    egress(0);
    new_ledger();
    abt_log::check(ledger.pool == 1501, "E2R pool after the drain", "1501", $sformatf("%0d", ledger.pool));
    frames(0, 9212, 10, ReserveAdmitted, "class 0 jumbos");
    one(0, 61 * 64, ReserveAdmitted, "class 0 fills the pool");
    one(0, 60, ReserveRefused, "class 0 one cell over the pool");
    frames(7, 9212, 2, ReserveAdmitted, "class 7 jumbos");
    one(7, 112 * 64, ReserveAdmitted, "class 7 fills its reservation");
    one(7, 60, ReserveRefused, "class 7 one cell over its reservation");
    check_charged(1901, "with the quotas full");
    one(0, 9212, ReserveRefused, "class 0 jumbo with 147 cells free");
    one(3, 60, ReserveRefused, "class 3 without a quota");
    drain_and_check("exact_round");
  endtask

  // Lowered reservation: class 7 holds 1,488 cells of its 1,500 when it drops to 100
  task lowered_case();
    for (int c = 0; c < 8; c++) write_quota(c, 0, c <= 1 ? 2047 : 0);
    write_quota(7, 1500, 0);
    env.write(RegR2ePcpMap, 32'h7654_3210);
    tests.prime_ports();
    start();
    abt_log::check(ledger.pool == 401, "R2E pool with 1,500 cells reserved", "401", $sformatf("%0d", ledger.pool));

    frames(7, 1024, 93, ReserveAdmitted, "class 7 in its reservation");
    frames(0, 1024, 25, ReserveAdmitted, "class 0 in the pool");
    write_quota(7, 100, 0);
    one(1, 9212, ReserveAdmitted, "class 1 jumbo in the larger pool");
    check_charged(2032, "after the lowered reservation");
    one(1, 1024, ReserveRanOut, "class 1 with 16 cells free");
    one(1, 15 * 64, ReserveAdmitted, "class 1 frame of 15 cells");
    one(0, 60, ReserveRanOut, "class 0 with one cell free");
    one(7, 60, ReserveRanOut, "class 7 with one cell free");
    drain_and_check("after_change");

    // Admission exact again: pool of 1,801 and class 7's 100 met and missed by one cell
    egress(0);
    new_ledger();
    abt_log::check(ledger.pool == 1801, "R2E pool after the drain", "1801", $sformatf("%0d", ledger.pool));
    frames(1, 9212, 12, ReserveAdmitted, "class 1 jumbos");
    one(1, 73 * 64, ReserveAdmitted, "class 1 fills the pool");
    one(0, 60, ReserveRefused, "class 0 one cell over the pool");
    one(7, 100 * 64, ReserveAdmitted, "class 7 fills its reservation");
    one(7, 60, ReserveRefused, "class 7 one cell over its reservation");
    check_charged(1901, "with the quotas full");
    one(1, 9212, ReserveRefused, "class 1 jumbo with 147 cells free");
    one(3, 60, ReserveRefused, "class 3 without a quota");
    drain_and_check("exact_round");
  endtask
endclass

// Toward the radio a reservation is raised, toward Ethernet one is lowered, each while
// the direction holds 1,888 charged cells behind a stopped egress port
task abt_tests::test_reserve_change(bit radio);
  abt_reserve_run run;
  envs[0].eth_source.rate_mbps = 0;
  envs[0].radio_source.rate_mbps = 0;
  envs[0].radio_sink.rate_mbps = 0;
  bring_up();
  run = new(this, radio);
  if (radio) run.lowered_case();
  else run.raised_case();
  final_checks();
endtask
