// Sequence timeout after long silences at the top level

// A frame of stream index with sequence number, due 20 us after its arrival if the stream is held
function abt_frame abt_tests::numbered_frame(int index, bit [15:0] number);
  abt_tb_time_t ingress;
  ingress = sender_time() - (abt_tb_time_t'(envs[0].cfg.bridge_delay) << 16) + abt_ns(20_000);
  return traffic.radio_frame(traffic.make(traffic.stream_spec(index, 100)), ingress, number, 12'(index));
endfunction

function bit [79:0] abt_tests::slice_now();
  return envs[0].tmon.sched_wide[111:32];
endfunction

// Waits until schedule time is offset_ns into a slice of 65,536 ns
task abt_tests::wait_slice_offset(longint unsigned offset_ns);
  longint unsigned into_slice_ns;
  into_slice_ns = longint'(envs[0].tmon.sched_wide[31:16]);
  wait_ns((offset_ns + 65_536 - into_slice_ns) % 65_536);
endtask

// Numbers 0 to 40 on each stream, the last one offset_ns into a slice. Returns that slice.
task abt_tests::send_runs(int streams[$], longint unsigned offset_ns, output bit [79:0] slice);
  for (int number = 0; number < 40; number++) begin
    for (int i = 0; i < streams.size(); i++) send_radio(numbered_frame(streams[i], 16'(number)));
    pace_radio();
  end
  wait_sources();
  wait_slice_offset(offset_ns);
  slice = slice_now();
  for (int i = 0; i < streams.size(); i++) send_radio(numbered_frame(streams[i], 16'd40));
  wait_sources();
endtask

// Sends number 0 again on each stream and checks the outcome in the DUP and RESYNC counters
task abt_tests::restart(int streams[$], bit expired, string what);
  bit [31:0] duplicates_before;
  bit [31:0] resyncs_before;
  bit [31:0] duplicates;
  bit [31:0] resyncs;
  envs[0].read(abt_r2e_drop_reg(DropDuplicate), duplicates_before);
  envs[0].read(RegSeqResync, resyncs_before);
  for (int i = 0; i < streams.size(); i++) send_radio(numbered_frame(streams[i], 16'd0));
  wait_sources();
  cycles(400);
  envs[0].read(abt_r2e_drop_reg(DropDuplicate), duplicates);
  envs[0].read(RegSeqResync, resyncs);
  abt_log::check(resyncs - resyncs_before == (expired ? streams.size() : 0), {what, ": SEQ_RESYNC increase"},
                 $sformatf("%0d", expired ? streams.size() : 0), $sformatf("%0d", resyncs - resyncs_before));
  abt_log::check(duplicates - duplicates_before == (expired ? 0 : streams.size()), {what, ": duplicate drops"},
                 $sformatf("%0d", expired ? 0 : streams.size()), $sformatf("%0d", duplicates - duplicates_before));
endtask

// A stream falls silent, the time base is loaded forward by jump_ns, and the sender restarts at 0
task abt_tests::silence_over_load(int streams[$], longint jump_ns, string what);
  bit [79:0] last_slice;
  bit [79:0] elapsed;
  send_runs(streams, 3_000, last_slice);
  // every held frame leaves before the load
  wait_ns(30_000);
  envs[0].load_time(now_local() + abt_ns(jump_ns));
  envs[0].wait_tbase_idle();
  // hold sweeps its wheel after the load, as after the one at bring-up
  wait_ns(25_000);
  wait_slice_offset(3_000);
  elapsed = slice_now() - last_slice;
  abt_log::figure({what, ".slices_elapsed"}, $sformatf("%0d, %0d modulo 2^32", elapsed, elapsed[31:0]));
  abt_log::check(elapsed >= 80'(1) << 32 && elapsed[31:0] < envs[0].cfg.seq_timeout, {what, ": elapsed slices"},
                 "past one alias period, below SEQ_TIMEOUT modulo 2^32", $sformatf("%0d", elapsed));
  restart(streams, 1, what);
  for (int number = 1; number < 4; number++) for (int i = 0; i < streams.size(); i++) send_radio(numbered_frame(streams[i], 16'(number)));
  wait_sources();
endtask

// A restart after silences just under and just over SEQ_TIMEOUT (16 slices), and after loads
// that move schedule time by just over one and by five alias periods of a 32-bit slice difference
task abt_tests::test_seq_timeout_load();
  abt_block_env env;
  bit [79:0] last_slice;
  bit [79:0] target;
  env = envs[0];
  bring_up();
  add_streams(2, 1, 0, 5);
  add_streams(1, 3, 1, 7);
  add_streams(1, 4, 0, 5);
  add_streams(1, 5, 1, 7);
  add_streams(1, 6, 0, 5);
  env.write(RegSeqTimeout, 16);
  prime_ports();

  // Stream 1 restarts 15 slices and 61.5 us after its last frame, 7 us short of the timeout,
  // and stream 2 one slice later, when 16 slices have begun
  send_runs('{1, 2}, 3_000, last_slice);
  target = last_slice + 15;
  while (slice_now() < target) wait_ns(16_384);
  wait_slice_offset(61_536);
  abt_log::check(slice_now() - last_slice == 15, "stream 1 restart: elapsed slices", "15",
                 $sformatf("%0d", slice_now() - last_slice));
  restart('{1}, 0, "stream 1 restart before the timeout");
  wait_slice_offset(3_000);
  abt_log::check(slice_now() - last_slice == 16, "stream 2 restart: elapsed slices", "16",
                 $sformatf("%0d", slice_now() - last_slice));
  restart('{2}, 1, "stream 2 restart at the timeout");
  send_radio(numbered_frame(1, 16'd1));
  wait_sources();

  silence_over_load('{3, 4}, (longint'(1) << 48) + 3 * 65_536, "load_one_alias_period");
  silence_over_load('{5, 6}, 5 * (longint'(1) << 48) + 3 * 65_536, "load_five_alias_periods");

  drain(100_000);
  final_checks();
endtask
