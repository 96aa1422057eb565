// Top-level tests of the build with fewer streams (abt_tb_small.f)

// APB access with pslverr check
task abt_tests::table_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit refuse, string what,
                             output bit [31:0] rdata);
  bit err;
  envs[0].apb.access(write, addr, wdata, rdata, err);
  abt_log::check(err == refuse, $sformatf("%s (%s 0x%03x of 0x%08x) pslverr", what, write ? "write" : "read", addr,
                                          wdata), refuse ? "1" : "0", $sformatf("%0d", err));
  table_accesses++;
endtask

// Entry write, model updated
task abt_tests::table_entry_write(bit radio, bit [31:0] ctrl, bit [31:0] da_lo, bit [31:0] da_hi, bit [31:0] attr);
  bit [11:0] base;
  bit [31:0] unused;
  abt_stream_entry_t entry;
  base = TableBases[radio];
  table_access(1, base + TableDaLo, da_lo, 0, "staging DA_LO", unused);
  table_access(1, base + TableDaHi, da_hi, 0, "staging DA_HI", unused);
  table_access(1, base + TableAttr, attr, 0, "staging ATTR", unused);
  table_access(1, base + TableCtrl, ctrl, 0, $sformatf("table %0d entry write at INDEX %0d", radio, ctrl[7:0]), unused);
  entry = '0;
  entry.da = {da_hi[15:0], da_lo};
  entry.vid = attr[11:0];
  entry.vlan = attr[12];
  entry.tclass = attr[18:16];
  entry.hold = attr[24];
  entry.valid = attr[31];
  envs[0].cfg.record_write(radio, ctrl[7:0], entry, ctl.cb.cycle);
  table_index[radio] = ctrl[7:0];
endtask

// Read-back of the selected entry. Each table keeps only the fields that its side uses. The
// Ethernet table reads HOLD as 0, and the radio table reads DA, VLAN and VID as 0.
task abt_tests::check_readback(bit radio, string when);
  bit [11:0] base;
  bit [31:0] rdata;
  bit [31:0] expected[3];
  abt_stream_entry_t entry;
  int index;
  base = TableBases[radio];
  index = table_index[radio];
  entry = radio ? envs[0].cfg.radio_table[index] : envs[0].cfg.eth_table[index];
  if (radio) begin
    expected[0] = 0;
    expected[1] = 0;
    expected[2] = {entry.valid, 6'h0, entry.hold, 5'h0, entry.tclass, 16'h0};
  end else begin
    expected[0] = entry.da[31:0];
    expected[1] = {16'h0, entry.da[47:32]};
    expected[2] = {entry.valid, 12'h0, entry.tclass, 3'h0, entry.vlan, entry.vid};
  end
  cycles(3);
  for (int word = 0; word < 3; word++) begin
    table_access(0, base + TableReadDaLo + 12'(4 * word), 0, 0, "read-back", rdata);
    abt_log::check(rdata == expected[word], $sformatf("table %0d entry %0d read word %0d %s", radio, index, word, when),
                   $sformatf("0x%08x", expected[word]), $sformatf("0x%08x", rdata));
  end
  entries_compared++;
endtask

// INDEX write without WRITE
task abt_tests::select_entry(bit radio, bit [31:0] ctrl, bit refuse, string what);
  bit [31:0] rdata;
  bit [7:0] previous;
  previous = table_index[radio];
  table_access(1, TableBases[radio] + TableCtrl, ctrl, refuse, what, rdata);
  if (!refuse) table_index[radio] = ctrl[7:0];
  table_access(0, TableBases[radio] + TableCtrl, 0, 0, "TABLE_CTRL", rdata);
  abt_log::check(rdata == 32'(table_index[radio]), $sformatf("table %0d TABLE_CTRL after %s", radio, what),
                 $sformatf("0x%08x", table_index[radio]), $sformatf("0x%08x (0x%02x before)", rdata, previous));
endtask

task abt_tests::check_table(bit radio, string when);
  for (int index = 0; index < int'(envs[0].cfg.streams); index++) begin
    select_entry(radio, index, 0, "entry select");
    check_readback(radio, when);
  end
endtask

task abt_tests::test_small_table_range();
  abt_block_env env;
  int unsigned streams;
  bit [31:0] rdata;
  bit [31:0] staging_words[$];
  bit [11:0] staging_regs[3];
  bit [31:0] staging_masks[3];
  int past_table[$];
  int refused_planned;
  int refused_done;
  bit [47:0] poison_da;

  env = envs[0];
  streams = env.cfg.streams;
  abt_log::figure("streams", $sformatf("%0d", streams));
  if (streams != 16) begin
    abt_log::error("small_table_range build", "NumStreams 16 (dv/top/abt_tb_small.f)", $sformatf("%0d", streams));
    return;
  end
  table_accesses = 0;
  entries_compared = 0;
  bring_up();
  prime_ports();

  // staging registers take anything
  staging_regs = '{TableDaLo, TableDaHi, TableAttr};
  staging_masks = '{32'hFFFF_FFFF, 32'h0000_FFFF, 32'h8107_1FFF};
  staging_words = '{32'hFFFF_FFFF, 32'h0000_001F, 32'h0000_0010, 32'h0000_00FF, 32'h0000_0100, 32'h8000_0010,
                    32'(rng.next()) | 32'h10};
  for (int radio = 0; radio < 2; radio++) begin
    foreach (staging_regs[r]) begin
      foreach (staging_words[w]) begin
        table_access(1, TableBases[radio] + staging_regs[r], staging_words[w], 0, "staging word", rdata);
        table_access(0, TableBases[radio] + staging_regs[r], 0, 0, "staging word", rdata);
        abt_log::check(rdata == (staging_words[w] & staging_masks[r]),
                       $sformatf("table %0d staging 0x%02x after 0x%08x", radio, staging_regs[r], staging_words[w]),
                       $sformatf("0x%08x", staging_words[w] & staging_masks[r]), $sformatf("0x%08x", rdata));
      end
    end

    // read registers are read-only
    for (int word = 0; word < 3; word++) begin
      table_access(1, TableBases[radio] + TableReadDaLo + 12'(4 * word), 32'h0000_0005, 1, "write to a read register",
                   rdata);
      table_access(1, TableBases[radio] + TableReadDaLo + 12'(4 * word), 32'hFFFF_FFFF, 1, "write to a read register",
                   rdata);
    end
  end

  // Fill both tables. Entries 0, 7 and 15 carry words whose low bits read as 16 or more, and
  // entry 0 is written with reserved TABLE_CTRL bits set.
  table_entry_write(0, 32'hFFFF_FF00, 32'hFFFF_FFFF, 32'h0000_02FF, 32'h8006_10FF);
  table_entry_write(0, TableWrite | 7, 32'h0000_0010, 32'hFFFF_02AB, 32'hFEFC_F011);
  table_entry_write(0, TableWrite | 15, 32'h0000_001F, 32'h0000_0210, 32'h8105_0010);
  table_entry_write(1, 32'hFFFF_FF00, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h8006_1FFF);
  table_entry_write(1, TableWrite | 7, 32'h0000_0010, 32'h0000_001F, 32'h8003_00FF);
  table_entry_write(1, TableWrite | 9, 32'h0000_0011, 32'h0000_0012, 32'h0107_001F);
  table_entry_write(1, TableWrite | 15, 32'h0000_001F, 32'h0000_0010, 32'h8105_0010);
  for (int index = 1; index < int'(streams) - 1; index++) begin
    if (index == 7) continue;
    table_entry_write(0, TableWrite | 32'(index), {8'h33, 16'(rng.next()), 8'(index)}, 32'h0233,
                      {rng.below(4) != 0, 12'h0, 3'(rng.below(8)), 3'h0, 1'b1, 12'(16 + index)});
    if (index == 9) continue;
    table_entry_write(1, TableWrite | 32'(index), 32'(rng.next()), 32'(rng.next()),
                      {rng.below(4) != 0, 6'h0, 1'b0, 5'h0, 3'(rng.below(8)), 4'h0, 12'(rng.next())});
  end
  for (int radio = 0; radio < 2; radio++) check_table(radio, "after the fill");

  // INDEX past the table. Each refused write follows an accepted select of entry 0 or 15 and
  // staging words that no entry holds. A refused write that still moved INDEX or wrote an
  // entry then shows in TABLE_CTRL, the read-back or the sweep.
  past_table = '{16, 17, 31, 32, 64, 128, 200, 254, 255, rng.range(18, 253), rng.range(18, 253)};
  refused_planned = 2 * (2 * past_table.size() + 2);
  refused_done = 0;
  for (int radio = 0; radio < 2; radio++) begin
    for (int k = 0; k < past_table.size(); k++) begin
      for (int with_write = 0; with_write < 2; with_write++) begin
        bit [31:0] ctrl;
        string what;
        select_entry(radio, k % 2 ? 32'h7FFF_FF0F : 32'h0000_0000, 0, "select with INDEX in range");
        check_readback(radio, "after its select");
        poison_da = {16'h02EE, 24'hFFFFFF, 8'(past_table[k])};
        table_access(1, TableBases[radio] + TableDaLo, poison_da[31:0], 0, "staging DA_LO", rdata);
        table_access(1, TableBases[radio] + TableDaHi, {16'h0, poison_da[47:32]}, 0, "staging DA_HI", rdata);
        table_access(1, TableBases[radio] + TableAttr, {8'h81, 8'h02, 8'h00, 8'(past_table[k])}, 0, "staging ATTR",
                     rdata);
        ctrl = (with_write ? TableWrite : 0) | 32'(past_table[k]);
        what = $sformatf("INDEX %0d%s", past_table[k], with_write ? " with WRITE" : "");
        select_entry(radio, ctrl, 1, what);
        refused_done++;
        check_readback(radio, {"after refused ", what});
        if (with_write) check_table(radio, {"after refused ", what});
      end
    end

    // range check ignores reserved bits
    select_entry(radio, 32'h7FFF_FF10, 1, "INDEX 16 with reserved bits");
    refused_done++;
    select_entry(radio, 32'h0000_0110, 1, "INDEX 16 with bit 8");
    refused_done++;
    select_entry(radio, 32'h0000_0105, 0, "INDEX 5 with bit 8");
    check_readback(radio, "after INDEX 5");
    check_table(radio, "after every refused write");
  end
  abt_log::check(refused_done == refused_planned, "refused TABLE_CTRL writes made", $sformatf("%0d", refused_planned),
                 $sformatf("%0d", refused_done));

  // traffic to the written entries
  table_priority_eth(poison_da);
  table_priority_radio();
  send_radio(radio_for_stream(15, 100, 20_000));
  drain(100_000);
  final_checks();
  abt_log::check(env.r2e.counts.exact[DropUnknownStream] == 5, "radio frames the model drops as unknown stream", "5",
                 $sformatf("%0d", env.r2e.counts.exact[DropUnknownStream]));
  abt_log::figure("table_accesses", $sformatf("%0d", table_accesses));
  abt_log::figure("entries_compared", $sformatf("%0d", entries_compared));
endtask

// Ethernet frames queued behind a stopped modem must leave by class and carry the stream of
// their entry. The first four out may have been chosen before the rest arrived, and we leave
// them out of the order check.
task abt_tests::table_priority_eth(bit [47:0] poison_da);
  abt_block_env env;
  mailbox #(abt_frame) sent;
  bit [2:0] class_of[int unsigned];
  bit [11:0] stream_of[int unsigned];
  int order;
  int last_class;
  int total;
  int matched;
  abt_frame f;
  abt_frame_spec spec;
  int entries[3];

  env = envs[0];
  sent = env.radio_out_monitor.subscribe();
  env.radio_sink.enabled = 0;

  // class 0 misses
  for (int i = 0; i < 8; i++) begin
    spec = traffic.best_effort_spec(rng.range(60, 120));
    spec.vlan = 0;
    f = traffic.make(spec);
    class_of[f.uid] = env.cfg.e2r_default_class;
    stream_of[f.uid] = StreamNone;
    send_eth(f);
  end

  // frames to the entries
  entries = '{0, 15, 7};
  foreach (entries[i]) begin
    abt_stream_entry_t entry;
    entry = env.cfg.eth_table[entries[i]];
    spec = traffic.best_effort_spec(rng.range(60, 120));
    spec.da = entry.da;
    spec.vlan = entry.vlan;
    spec.vid = entry.vid;
    spec.pcp = 0;
    f = traffic.make(spec);
    class_of[f.uid] = entry.tclass;
    stream_of[f.uid] = 12'(entries[i]);
    send_eth(f);
  end

  // Near misses carry another VID, a tag where entry 15 has none, or the DA staged for a
  // refused write.
  for (int i = 0; i < 3; i++) begin
    spec = traffic.best_effort_spec(rng.range(60, 120));
    spec.pcp = 0;
    spec.vlan = i != 2;
    spec.da = i == 0 ? env.cfg.eth_table[0].da : i == 1 ? env.cfg.eth_table[15].da : poison_da;
    spec.vid = env.cfg.eth_table[0].vid + 1;
    f = traffic.make(spec);
    class_of[f.uid] = spec.vlan ? env.cfg.e2r_pcp_class[0] : env.cfg.e2r_default_class;
    stream_of[f.uid] = StreamNone;
    send_eth(f);
  end
  total = class_of.num();

  wait_sources();
  cycles(200);
  while (sent.try_get(f)) ;
  env.radio_sink.enabled = 1;
  order = 0;
  matched = 0;
  last_class = 7;
  for (int waited = 0; order < total && waited < 100_000; waited++) begin
    int unsigned uid;
    abt_trailer trailer;
    if (!sent.try_get(f)) begin
      cycles(1);
      continue;
    end
    if (f.len() < 24 || !abt_get_tag(f.data, f.len() - 16, uid) || !class_of.exists(uid)) continue;
    order++;
    trailer = new();
    void'(trailer.parse(f.data));
    abt_log::check(trailer.stream == stream_of[uid], $sformatf("m_radio uid %0d trailer stream", uid),
                   $sformatf("%03x", stream_of[uid]), $sformatf("%03x", trailer.stream));
    if (stream_of[uid] != StreamNone) matched++;
    if (order <= 4) continue;
    abt_log::check(int'(class_of[uid]) <= last_class,
                   $sformatf("class of m_radio frame %0d after the modem restarted", order),
                   $sformatf("at most %0d", last_class), $sformatf("%0d (uid %0d)", class_of[uid], uid));
    last_class = class_of[uid];
  end
  abt_log::check(order == total, "frames on m_radio after the modem restarted", $sformatf("%0d", total),
                 $sformatf("%0d", order));
  abt_log::check(matched == 3, "m_radio frames of table entries", "3", $sformatf("%0d", matched));
endtask

// Same order toward Ethernet
task abt_tests::table_priority_radio();
  abt_block_env env;
  mailbox #(abt_frame) sent;
  bit [2:0] class_of[int unsigned];
  int order;
  int last_class;
  int total;
  abt_frame f;
  abt_frame_spec spec;
  int unknown[5];

  env = envs[0];
  sent = env.eth_out_monitor.subscribe();
  env.eth_sink.enabled = 0;

  // class 0 misses
  for (int i = 0; i < 8; i++) begin
    spec = traffic.best_effort_spec(rng.range(60, 120));
    spec.vlan = 0;
    f = traffic.make(spec);
    class_of[f.uid] = env.cfg.r2e_default_class;
    send_radio(traffic.radio_frame(f, now_local(), 0, StreamNone));
  end

  // entries 0 and 7, not held
  for (int i = 0; i < 4; i++) begin
    int index;
    index = i < 2 ? 0 : 7;
    f = radio_for_stream(index, rng.range(60, 120), 0);
    class_of[f.uid] = env.cfg.radio_table[index].tclass;
    send_radio(f);
  end

  // unknown streams, entry 9 invalid
  unknown = '{9, 16, 17, 200, 255};
  foreach (unknown[i]) send_radio(radio_for_stream(unknown[i], rng.range(60, 120), 0));
  total = class_of.num();

  wait_sources();
  cycles(3_000);
  while (sent.try_get(f)) ;
  env.eth_sink.enabled = 1;
  order = 0;
  last_class = 7;
  for (int waited = 0; order < total && waited < 100_000; waited++) begin
    int unsigned uid;
    if (!sent.try_get(f)) begin
      cycles(1);
      continue;
    end
    if (f.abort || !abt_get_tag(f.data, f.len(), uid) || !class_of.exists(uid)) continue;
    order++;

    // Class order from the third frame out. The first frame out was chosen before the higher
    // classes arrived, and we also leave out the one that egate commits ahead of it, as the
    // egress priority test does.
    if (order <= 2) continue;
    abt_log::check(int'(class_of[uid]) <= last_class,
                   $sformatf("class of m_eth frame %0d after the MAC restarted", order),
                   $sformatf("at most %0d", last_class), $sformatf("%0d (uid %0d)", class_of[uid], uid));
    last_class = class_of[uid];
  end
  abt_log::check(order == total, "frames on m_eth after the MAC restarted", $sformatf("%0d", total),
                 $sformatf("%0d", order));
endtask
