// Top-level traffic from a chosen power-up pattern

// tests.list sets the pattern with +verilator+rand+reset+ and +verilator+seed+ after the
// runner's own, and Verilator keeps the last of each. +powerup= names the pattern that the
// list asked for. A runner that drops or reorders those arguments then fails here.
task abt_tests::check_powerup_pattern();
  string pattern;
  bit [31:0] probe;
  probe = ctl.powerup_probe;
  if (!$value$plusargs("powerup=%s", pattern)) pattern = "";
  abt_log::figure("powerup_probe", $sformatf("0x%08x", probe));
  case (pattern)
    "zero": abt_log::check(probe == 0, "power-up pattern", "all zeros", $sformatf("0x%08x", probe));
    "ones": abt_log::check(probe == '1, "power-up pattern", "all ones", $sformatf("0x%08x", probe));
    "random": abt_log::check(probe != 0 && probe != '1, "power-up pattern", "random bits",
                             $sformatf("0x%08x", probe));
    default: abt_log::error("plusarg +powerup", "zero, ones or random", pattern == "" ? "none" : pattern);
  endcase
endtask

// Only the priming frames dropped
task abt_tests::check_no_drops(abt_block_env env);
  bit [31:0] value;
  int expected;
  foreach (E2rDropCodes[i]) begin
    expected = E2rDropCodes[i] == DropStartup ? 1 : 0;
    env.read(RegE2rDrop + 12'(4 * E2rDropCodes[i]), value);
    abt_log::check(value == expected, $sformatf("E2R drop counter %s", abt_drop_e'(E2rDropCodes[i])),
                   $sformatf("%0d", expected), $sformatf("%0d", value));
  end
  for (int code = 0; code < DropReasons; code++) begin
    expected = code == DropStartup ? 1 : 0;
    env.read(RegR2eDrop + 12'(4 * code), value);
    abt_log::check(value == expected, $sformatf("R2E drop counter %s", abt_drop_e'(code)), $sformatf("%0d", expected),
                   $sformatf("%0d", value));
  end
endtask

// Buffers cycled at line rate
task abt_tests::test_powerup();
  abt_block_env env;
  int unsigned eth_frames;
  int unsigned radio_frames;
  int unsigned eth_cells;
  int unsigned radio_cells;
  env = envs[0];
  check_powerup_pattern();

  // The modem takes a beat in every cycle. At line rate it would fall behind, because each
  // m_radio frame is 16 bytes longer than it was on s_eth.
  env.radio_sink.rate_mbps = 0;
  bring_up();
  add_streams(2, 0, 1, 7);
  add_streams(2, 2, 0, 4);
  prime_ports();
  env.check_free_cells("before traffic");

  // mostly 1,500-byte frames
  eth_frames = 0;
  radio_frames = 0;
  eth_cells = 0;
  radio_cells = 0;
  for (int i = 0; i < frames; i++) begin
    abt_frame f;
    int stream;
    int len;
    pace_radio();

    stream = rng.below(5);
    len = i % 8 == 7 ? rng.range(60, 127) : 1500;
    if (stream == 4) f = traffic.make(traffic.best_effort_spec(len));
    else f = traffic.make(traffic.stream_spec(stream, len));
    send_eth(f);
    eth_frames++;
    eth_cells += abt_cells_of(f.len());

    // Held frames are due 10 us after they are made. The wheel releases them at the pace
    // they arrived, which m_eth can follow.
    stream = rng.below(5);
    len = i % 8 == 3 ? rng.range(60, 127) : 1500;
    f = radio_for_stream(stream == 4 ? -1 : stream, len, 10_000);
    send_radio(f);
    radio_frames++;
    radio_cells += abt_cells_of(f.len() - 16);
  end

  drain(200_000);
  final_checks();
  check_no_drops(env);

  // nothing lost, buffers cycled
  abt_log::check(env.e2r.counts.sent == eth_frames, "frames on m_radio", $sformatf("%0d", eth_frames),
                 $sformatf("%0d", env.e2r.counts.sent));
  abt_log::check(env.r2e.counts.sent == radio_frames, "frames on m_eth", $sformatf("%0d", radio_frames),
                 $sformatf("%0d", env.r2e.counts.sent));
  abt_log::figure("e2r_cells", $sformatf("%0d", eth_cells));
  abt_log::figure("r2e_cells", $sformatf("%0d", radio_cells));
  abt_log::check(eth_cells >= 4 * env.cfg.cells && radio_cells >= 4 * env.cfg.cells, "cells passed through each buffer",
                 $sformatf("at least %0d", 4 * env.cfg.cells), $sformatf("%0d and %0d", eth_cells, radio_cells));
endtask
