// Reference model: configuration view, frame fates, sequence window and hold

typedef enum {
  FateSend,
  FateDrop,
  FateMaybe
} abt_fate_e;

// A table entry and the clock edge at which its write took effect
class abt_table_write;
  longint unsigned at_edge;
  abt_stream_entry_t entry;
endclass

// What software has written, as the model sees it, and the sizes of the build. Tables keep
// 256 entries whatever the build, because an entry past its own size is never written.
class abt_cfg;
  int unsigned cells;
  int unsigned slots;
  int unsigned streams;
  abt_stream_entry_t eth_table[Streams];
  abt_stream_entry_t radio_table[Streams];
  abt_table_write eth_writes[Streams][$];
  abt_table_write radio_writes[Streams][$];
  int unsigned e2r_max_len;
  int unsigned e2r_max_len_written[$];
  longint unsigned e2r_max_len_edge[$];
  int unsigned r2e_max_len;
  int unsigned r2e_max_len_written[$];
  longint unsigned r2e_max_len_edge[$];
  bit [2:0] e2r_pcp_class[8];
  bit [2:0] r2e_pcp_class[8];
  bit [2:0] e2r_default_class;
  bit [2:0] r2e_default_class;
  int unsigned e2r_reserve[8];
  int unsigned e2r_shared_limit[8];
  int unsigned r2e_reserve[8];
  int unsigned r2e_shared_limit[8];
  int unsigned bridge_delay;
  int unsigned max_hold;
  int unsigned late_tolerance;
  int unsigned slot_limit;
  int unsigned seq_forward_limit;
  int unsigned seq_resync_run;
  int unsigned seq_timeout;
  bit [31:0] egress_latency;
  bit [39:0] increment;

  function new(int unsigned cells = Cells, int unsigned slots = Slots, int unsigned streams = Streams);
    this.cells = cells;
    this.slots = slots;
    this.streams = streams;
    reset();
  endfunction

  function longint turn_ns();
    return longint'(slots) * longint'(SlotNs);
  endfunction

  function void reset();
    foreach (eth_table[i]) eth_table[i] = '0;
    foreach (radio_table[i]) radio_table[i] = '0;
    foreach (eth_writes[i]) eth_writes[i] = {};
    foreach (radio_writes[i]) radio_writes[i] = {};
    e2r_max_len = MaxLenReset;
    e2r_max_len_written = {};
    e2r_max_len_edge = {};
    r2e_max_len = MaxLenReset;
    r2e_max_len_written = {};
    r2e_max_len_edge = {};
    for (int p = 0; p < 8; p++) begin
      e2r_pcp_class[p] = p;
      r2e_pcp_class[p] = p;
    end
    e2r_default_class = 0;
    r2e_default_class = 0;
    for (int c = 0; c < 8; c++) begin
      e2r_reserve[c] = c == 7 ? abt_reserve_at_reset(cells, 0) : 0;
      r2e_reserve[c] = c == 7 ? abt_reserve_at_reset(cells, 1) : 0;
      e2r_shared_limit[c] = 2047;
      r2e_shared_limit[c] = 2047;
    end
    bridge_delay = 300_000;
    max_hold = 400_000;
    late_tolerance = 10_000;
    slot_limit = 8;
    seq_forward_limit = 1024;
    seq_resync_run = 8;
    seq_timeout = 16;
    egress_latency = 0;
    increment = 40'h02_C71C_71C7;
  endfunction

  function void record_write(bit radio, int index, abt_stream_entry_t entry, longint unsigned at_edge);
    abt_table_write w;
    w = new();
    w.at_edge = at_edge;
    w.entry = entry;
    if (radio) begin
      radio_writes[index].push_back(w);
      radio_table[index] = entry;
    end else begin
      eth_writes[index].push_back(w);
      eth_table[index] = entry;
    end
  endfunction

  // Parse takes E2R_MAX_LEN at a frame's first beat and keeps it for the whole frame
  function int unsigned e2r_max_len_at(longint unsigned first_edge);
    int unsigned value;
    value = MaxLenReset;
    foreach (e2r_max_len_edge[i]) if (e2r_max_len_edge[i] < first_edge) value = e2r_max_len_written[i];
    return value;
  endfunction

  // R2E_MAX_LEN likewise, taken at the first beat of the radio frame and compared with the inner length
  function int unsigned r2e_max_len_at(longint unsigned first_edge);
    int unsigned value;
    value = MaxLenReset;
    foreach (r2e_max_len_edge[i]) if (r2e_max_len_edge[i] < first_edge) value = r2e_max_len_written[i];
    return value;
  endfunction

  // A lookup whose compare or read cycle ends with edge n sees writes taken on edge n-1 or earlier
  function abt_stream_entry_t entry_at(bit radio, int index, longint unsigned compare_edge);
    abt_stream_entry_t entry;
    entry = '0;
    if (radio) begin
      foreach (radio_writes[index][i]) if (radio_writes[index][i].at_edge + 1 <= compare_edge) entry = radio_writes[index][i].entry;
    end else begin
      foreach (eth_writes[index][i]) if (eth_writes[index][i].at_edge + 1 <= compare_edge) entry = eth_writes[index][i].entry;
    end
    return entry;
  endfunction
endclass

// Header fields of an Ethernet frame, read the way abt_parse reads them
class abt_header;
  bit [47:0] da;
  bit vlan;
  bit [11:0] vid;
  bit [2:0] pcp;
  bit sync;
  int correction_at = -1;
  int implied_len;

  function new(const ref abt_bytes_t d, input int len);
    da = 0;
    for (int i = 0; i < 6 && i < len; i++) da = {da[39:0], d[i]};
    vlan = len >= 14 && d[12] == 8'h81 && d[13] == 8'h00;
    if (vlan && len >= 16) begin
      pcp = d[14][7:5];
      vid = {d[14][3:0], d[15]};
    end
    correction_at = abt_sync_offset_len(d, len);
    sync = correction_at >= 0;
    implied_len = abt_implied_len(d, len);
  endfunction
endclass

function automatic int abt_sync_offset_len(const ref abt_bytes_t d, input int len);
  abt_bytes_t head;
  for (int i = 0; i < len && i < 64; i++) head.push_back(d[i]);
  return abt_sync_offset(head);
endfunction

// Length that the header implies: an 802.3 length field, or the gPTP
// messageLength; a frame that ends before it is an early tlast
function automatic int abt_implied_len(const ref abt_bytes_t d, input int len);
  int header;
  bit [15:0] ethertype;
  if (len < 22) return 0;
  header = (d[12] == 8'h81 && d[13] == 8'h00) ? 18 : 14;
  ethertype = {d[header-2], d[header-1]};
  if (ethertype < 16'h0600) return header + int'(ethertype);
  if (ethertype == 16'h88F7) return header + int'({d[header+2], d[header+3]});
  return 0;
endfunction

// Expected outcome of one frame
class abt_expect;
  int unsigned uid;
  abt_fate_e fate;
  abt_drop_e drop;
  abt_drop_e maybe_drop;
  abt_bytes_t data;
  int len;
  bit [2:0] tclass;
  bit [11:0] stream;
  bit [15:0] seq;
  bit hold;
  bit sync;
  int correction_at;
  abt_tb_time_t ingress;
  abt_tb_time_t release_sched;
  longint unsigned commit_cycle;
  longint unsigned commit_ps;
  abt_tb_time_t arrival_sched;
  abt_tb_time_t arrival_local;
  bit gate_drop;
  bit gate_maybe;
  bit seen;
  int cells;
  int steps_seen;
  int steps_pending;
  bit alt_drop_valid;
  abt_drop_e alt_drop;
  bit must_drop;
endclass

// Per-stream sequence window
class abt_seq_state;
  bit valid;
  bit [15:0] high;
  bit [63:0] history;
  int unsigned run;
  int unsigned span;
  bit [79:0] last_slice;
endclass

class abt_seq_model;
  abt_cfg cfg;
  abt_seq_state streams[Streams];
  longint unsigned gaps;
  longint unsigned resyncs;

  function new(abt_cfg cfg);
    this.cfg = cfg;
    foreach (streams[i]) streams[i] = new();
  endfunction

  function void reset();
    foreach (streams[i]) streams[i] = new();
    gaps = 0;
    resyncs = 0;
  endfunction

  function void rebase(abt_seq_state s, bit [15:0] seq);
    s.valid = 1;
    s.high = seq;
    s.history = 64'h1;
    s.run = 0;
    s.span = 0;
  endfunction

  // Rules in the order of the window table; FateDrop comes with the reason. The time is
  // schedule time extended so that it never wraps, which makes the timeout exact for a
  // silence of any length.
  function abt_fate_e check(int stream, bit [15:0] seq, bit [111:0] now, output abt_drop_e drop);
    abt_seq_state s;
    bit [15:0] ahead;
    bit [15:0] behind;
    bit [79:0] slice;
    s = streams[stream];
    slice = now[111:32];
    drop = DropDuplicate;
    ahead = seq - s.high;
    behind = s.high - seq;

    if (!s.valid) begin
      rebase(s, seq);
    end else if (behind <= 63 && !s.history[behind]) begin
      s.history[behind] = 1;
    end else if (behind > 63 && ahead <= cfg.seq_forward_limit) begin
      for (int i = 0; i < 64; i++)
        if (i >= 64 - int'(ahead) && i <= int'(s.span) && !s.history[i]) gaps++;
      if (ahead > 64) gaps += ahead - 64;
      if (ahead > 1) abt_cover::hit("seq_jump_ahead");
      s.history = ahead >= 64 ? 64'h1 : ((s.history << ahead) | 64'h1);
      s.high = seq;
      s.span = s.span + ahead > 63 ? 63 : s.span + ahead;
    end else if (cfg.seq_timeout != 0 && slice - s.last_slice >= 80'(cfg.seq_timeout)) begin
      resyncs++;
      abt_cover::hit("seq_timeout");
      rebase(s, seq);
    end else if (behind <= 63) begin
      drop = DropDuplicate;
      return FateDrop;
    end else if (s.run + 1 >= cfg.seq_resync_run) begin
      resyncs++;
      abt_cover::hit("seq_resync");
      rebase(s, seq);
    end else begin
      s.run++;
      drop = DropOutOfWindow;
      return FateDrop;
    end
    s.run = 0;
    s.last_slice = slice;
    return FateSend;
  endfunction
endclass

localparam longint TurnNs = longint'(Slots) * longint'(SlotNs);

// Schedule offset records kept at backward steps
class abt_offset_record;
  abt_tb_time_t boundary;
  abt_tb_time_t offset;
  abt_tb_time_t retire_offset;
endclass

class abt_hold_model;
  abt_cfg cfg;
  abt_time_monitor tmon;
  abt_offset_record records[$];
  abt_offset_record floor;
  abt_tb_time_t highest_release;
  bit any_admitted;
  bit raised_since_step;
  abt_tb_time_t last_offset;
  int slot_count[longint];
  longint margin_ns = 2_000;
  abt_tb_time_t announced[int];
  int last_announced;

  function new(abt_cfg cfg, abt_time_monitor tmon);
    this.cfg = cfg;
    this.tmon = tmon;
  endfunction

  function void reset();
    records = {};
    floor = null;
    any_admitted = 0;
    raised_since_step = 0;
    last_offset = 0;
    slot_count.delete();
    announced.delete();
    last_announced = 0;
  endfunction

  // A forward step about to be written. It may wait in tbase, and a frame that arrives
  // before time_o shows it may still be judged after it, so such frames get the fates of
  // both sides.
  function void announce_forward(abt_tb_time_t size);
    int ordinal;
    ordinal = tmon.jump_cycle.size() > last_announced ? tmon.jump_cycle.size() : last_announced;
    ordinal++;
    announced[ordinal] = size;
    last_announced = ordinal;
  endfunction

  // A forward step that tbase refused: the newest announcement that no accepted write claims goes
  function void withdraw_forward();
    int claimed;
    claimed = tmon.jump_cycle.size() + (tmon.write_pending && tmon.write_forward ? 1 : 0);
    if (last_announced <= claimed || !announced.exists(last_announced)) return;
    announced.delete(last_announced);
    last_announced--;
  endfunction

  function int steps_by(longint unsigned cycle);
    int n;
    n = 0;
    foreach (tmon.jump_cycle[i]) if (tmon.jump_cycle[i] <= cycle) n++;
    return n;
  endfunction

  function bit retired(abt_offset_record r, abt_tb_time_t now_sched);
    return abt_time_diff_ns(now_sched, r.boundary + r.retire_offset) > longint'(cfg.late_tolerance);
  endfunction

  // Records follow the backward steps that tmon has seen before this arrival
  function void follow_steps(abt_tb_time_t now_sched);
    if (tmon.sched_offset != last_offset) begin
      if (!raised_since_step && records.size() > 0) begin
        records[$].retire_offset = tmon.sched_offset;
      end else if (raised_since_step) begin
        abt_offset_record r;
        r = new();
        r.boundary = highest_release;
        r.offset = last_offset;
        r.retire_offset = tmon.sched_offset;
        if (records.size() == 2) begin
          floor = records.pop_front();
          abt_cover::hit("hold_floor");
        end
        records.push_back(r);
        abt_cover::hit("hold_offset_record");
      end
      raised_since_step = 0;
      last_offset = tmon.sched_offset;
    end
    while (records.size() > 0 && retired(records[0], now_sched)) void'(records.pop_front());
    if (floor != null && retired(floor, now_sched)) floor = null;
  endfunction

  function abt_tb_time_t offset_of(abt_tb_time_t release_time);
    foreach (records[i]) if (abt_time_diff(release_time, records[i].boundary) <= 0) return records[i].offset;
    return last_offset;
  endfunction

  function longint slot_of(abt_tb_time_t s);
    return longint'(s[79:16] >> 8);
  endfunction

  // The policy table at schedule time now, without changing any state
  function abt_fate_e policies(abt_expect e, abt_tb_time_t release_time, abt_tb_time_t now, output abt_drop_e drop,
                               output bit late_release, output bit late_release_maybe, output bit below_floor);
    longint ahead_ns;
    abt_fate_e fate;
    ahead_ns = abt_time_diff_ns(e.release_sched, now);
    late_release = 0;
    late_release_maybe = 0;
    below_floor = 0;
    fate = FateSend;
    drop = DropTooEarly;
    if (ahead_ns > longint'(cfg.max_hold) + margin_ns) return FateDrop;
    if (ahead_ns > longint'(cfg.max_hold) - margin_ns) fate = FateMaybe;

    if (floor != null && abt_time_diff(release_time, floor.boundary) <= 0) begin
      below_floor = 1;
      drop = DropLate;
      return FateDrop;
    end
    if (-ahead_ns > longint'(cfg.late_tolerance) + margin_ns) begin
      drop = DropLate;
      return FateDrop;
    end
    if (-ahead_ns > longint'(cfg.late_tolerance) - margin_ns) begin
      fate = FateMaybe;
      drop = DropLate;
    end

    if (fate == FateSend && slot_count[slot_of(e.release_sched)] >= int'(cfg.slot_limit)) begin
      drop = DropOverflow;
      return FateDrop;
    end
    if (ahead_ns < -margin_ns) late_release = 1;
    else if (ahead_ns < margin_ns) late_release_maybe = 1;
    return fate;
  endfunction

  // Fate of a held frame arriving at schedule time now, in the order of the policy table.
  // Decisions within margin_ns of a threshold come back as FateMaybe, and so do frames whose
  // fate depends on which side of an announced forward step they are judged, or on how long
  // they may wait before admission (stall_ns).
  function abt_fate_e admit(abt_expect e, abt_tb_time_t now, longint stall_ns, output abt_drop_e drop,
                            output bit late_release, output bit late_release_maybe);
    abt_tb_time_t release_time;
    abt_tb_time_t judged_at;
    abt_fate_e fate;
    abt_fate_e side_fate;
    abt_drop_e side_drop;
    bit side_late;
    bit side_late_maybe;
    bit below_floor;
    bit any_sent;
    bit all_sent;
    bit any_late;
    bit all_late;
    bit passed_early;
    bit listed;
    abt_drop_e drops[$];

    follow_steps(now);
    release_time = e.ingress + (abt_tb_time_t'(cfg.bridge_delay) << 16);
    e.release_sched = release_time + offset_of(release_time);
    e.steps_seen = steps_by(e.commit_cycle);
    e.steps_pending = 0;
    while (announced.exists(e.steps_seen + e.steps_pending + 1)) e.steps_pending++;

    judged_at = now;
    any_sent = 0;
    all_sent = 1;
    any_late = 0;
    all_late = 1;
    late_release_maybe = 0;
    passed_early = 0;
    for (int k = 0; k <= e.steps_pending + (stall_ns > 0); k++) begin
      if (k > e.steps_pending) judged_at += abt_ns(stall_ns);
      else if (k > 0) judged_at += announced[e.steps_seen + k];
      side_fate = policies(e, release_time, judged_at, side_drop, side_late, side_late_maybe, below_floor);
      if (below_floor) abt_cover::hit("hold_floor_drop");
      if (!(side_fate == FateDrop && side_drop == DropTooEarly)) passed_early = 1;
      if (side_fate != FateDrop) any_sent = 1;
      if (side_fate != FateSend) begin
        all_sent = 0;
        listed = 0;
        foreach (drops[i]) if (drops[i] == side_drop) listed = 1;
        if (!listed) drops.push_back(side_drop);
      end
      if (side_fate != FateDrop) begin
        any_late |= side_late;
        all_late &= side_late;
        late_release_maybe |= side_late_maybe || side_fate == FateMaybe;
      end
    end
    if (e.steps_pending > 0 && drops.size() > 0 && any_sent) abt_cover::hit("hold_step_either_side");

    // Only a frame that passes the too-early test raises the largest admitted R
    if (passed_early && (!any_admitted || abt_time_diff(release_time, highest_release) > 0)) begin
      highest_release = release_time;
      raised_since_step = 1;
    end
    if (passed_early) any_admitted = 1;

    if (drops.size() > 2) abt_log::error("hold model", "at most two drop reasons for one frame",
                                         $sformatf("%0d", drops.size()));
    drop = drops.size() > 0 ? drops[0] : DropTooEarly;
    if (drops.size() > 1) begin
      e.alt_drop_valid = 1;
      e.alt_drop = drops[1];
    end
    e.must_drop = !any_sent;
    if (all_sent) begin
      fate = FateSend;
      slot_count[slot_of(e.release_sched)]++;
    end else fate = any_sent || drops.size() > 1 ? FateMaybe : FateDrop;
    late_release = any_late && all_late && !late_release_maybe;
    if (any_late && !all_late) late_release_maybe = 1;
    return fate;
  endfunction
endclass

// Cells held per class, to tell when a frame may meet a full quota
class abt_quota_model;
  int unsigned cells;
  int unsigned reserve[8];
  int unsigned shared_limit[8];
  int used[8];
  int margin_cells = 8;

  function new(int unsigned cells = Cells);
    this.cells = cells;
  endfunction

  function void set(int unsigned reserve_in[8], int unsigned shared_in[8]);
    reserve = reserve_in;
    shared_limit = shared_in;
  endfunction

  function int shared_pool();
    int total;
    total = 0;
    foreach (reserve[c]) total += reserve[c];
    return int'(cells) - InFlightReserve - total;
  endfunction

  function int shared_used();
    int total;
    total = 0;
    foreach (used[c]) if (used[c] > int'(reserve[c])) total += used[c] - int'(reserve[c]);
    return total;
  endfunction

  function int shared_of(int tclass, int cells_used);
    return cells_used > int'(reserve[tclass]) ? cells_used - int'(reserve[tclass]) : 0;
  endfunction

  // FateSend when the frame fits with margin to spare, FateMaybe otherwise
  function abt_fate_e admit(int tclass, int cells);
    int shared_after;
    int pool_after;
    shared_after = shared_of(tclass, used[tclass] + cells + margin_cells);
    pool_after = shared_used() - shared_of(tclass, used[tclass]) + shared_after;
    if (shared_after <= int'(shared_limit[tclass]) && pool_after <= shared_pool()) return FateSend;
    return FateMaybe;
  endfunction

  function void take(int tclass, int cells);
    used[tclass] += cells;
  endfunction

  function void give(int tclass, int cells);
    used[tclass] -= cells;
  endfunction
endclass

function automatic int abt_cells_of(int len);
  return (len + 63) / 64;
endfunction

// Drop counters the model expects, by reason, with the share that timing can move
class abt_drop_counts;
  longint unsigned exact[DropReasons];
  longint unsigned maybe[DropReasons];
  longint unsigned alternatives;
  longint unsigned sent;

  function void clear();
    foreach (exact[i]) begin
      exact[i] = 0;
      maybe[i] = 0;
    end
    alternatives = 0;
    sent = 0;
  endfunction
endclass
