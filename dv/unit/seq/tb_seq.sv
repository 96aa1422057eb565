// Unit testbench of abt_seq with its own model of the window rule
module tb_seq;
  import abt_pkg::*;

  localparam int unsigned NumStreams = Streams;
  localparam int unsigned Window = 64;
  localparam longint unsigned SliceNs = 65536;
  localparam longint unsigned SliceMask = (64'd1 << 48) - 1;
  localparam longint unsigned AliasNs = 64'd1 << 48;

  typedef enum int {
    RefFirst,
    RefWindow,
    RefSlide,
    RefTimeout,
    RefResync,
    RefDuplicate,
    RefOutOfWindow,
    RefBypass
  } ref_decision_e;

  typedef struct {
    bit        drop;
    abt_drop_e reason;
    bit        gap;
    int        gap_count;
    bit        resync;
  } event_t;

  // Window model: numbers kept as a set, pruned as the window moves
  class stream_model;
    bit              valid;
    int unsigned     high;
    bit              seen[int unsigned];
    longint          since_base;
    int unsigned     run;
    longint unsigned last;
  endclass

  function automatic int unsigned distance(int unsigned a, int unsigned b);
    return (a - b) & 32'hFFFF;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic init_done;
  abt_seq_cfg_t cfg;
  abt_time_t sched_time;
  abt_time_t tb_time;
  abt_time_t tbase_time;
  abt_time_t tbase_local;
  bit use_tbase = 1'b0;
  abt_tbase_ctl_t tbase_ctl;
  logic commit_valid;
  logic commit_ready;
  abt_desc_t commit_desc;
  logic hold_valid;
  logic hold_ready;
  abt_desc_t hold_desc;
  logic egate_valid;
  logic egate_ready;
  abt_desc_t egate_desc;
  logic free_valid;
  logic free_ready;
  abt_free_t free_entry;
  logic drop_valid;
  abt_drop_e drop_reason;
  logic gap_valid;
  logic [SeqW-1:0] gap_count;
  logic resync;

  always #1 clk = ~clk;

  // Schedule time comes from the testbench or, in one test, from abt_tbase.
  // No hold or egate here, so a load is taken at once.
  assign sched_time = use_tbase ? tbase_time : tb_time;

  /* verilator lint_off PINCONNECTEMPTY */
  abt_tbase u_tbase (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_tbase_ctl         (tbase_ctl),
      .hold_tbase_ready      (1'b1),
      .egate_tbase_ready     (1'b1),
      .tbase_local_time      (tbase_local),
      .tbase_sched_time      (tbase_time),
      .tbase_sched_offset    (),
      .tbase_step            (),
      .tbase_step_busy       (),
      .tbase_csr_busy        (),
      .tbase_csr_step_pending()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  abt_seq #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_seq_cfg          (cfg),
      .tbase_sched_time     (sched_time),
      .bufm_seq_commit_valid(commit_valid),
      .bufm_seq_commit_ready(commit_ready),
      .bufm_seq_commit_desc (commit_desc),
      .seq_hold_valid       (hold_valid),
      .seq_hold_ready       (hold_ready),
      .seq_hold_desc        (hold_desc),
      .seq_egate_valid      (egate_valid),
      .seq_egate_ready      (egate_ready),
      .seq_egate_desc       (egate_desc),
      .seq_bufm_free_valid  (free_valid),
      .seq_bufm_free_ready  (free_ready),
      .seq_bufm_free        (free_entry),
      .seq_csr_drop_valid   (drop_valid),
      .seq_csr_drop_reason  (drop_reason),
      .seq_csr_gap_valid    (gap_valid),
      .seq_csr_gap_count    (gap_count),
      .seq_csr_resync       (resync)
  );

  // Scoreboard state
  stream_model models[NumStreams];
  bit stream_hold[NumStreams];
  abt_desc_t exp_hold[$];
  abt_desc_t exp_egate[$];
  abt_free_t exp_free[$];
  event_t exp_events[$];
  // Schedule time in slices since the start, never wrapped
  longint unsigned model_now;
  longint unsigned model_time_seen;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 2_000_000;
  int ready_percent = 100;
  int count_decision[8];
  int count_gap_total = 0;
  int count_commits = 0;
  ref_decision_e last_decision;

  function automatic void reset_models();
    for (int s = 0; s < NumStreams; s++) begin
      models[s] = new();
      models[s].valid = 1'b0;
    end
    exp_hold.delete();
    exp_egate.delete();
    exp_free.delete();
    exp_events.delete();
  endfunction

  // One frame through the model, in commit order
  function automatic void model_step(abt_desc_t desc);
    ref_decision_e decision;
    stream_model m;
    int unsigned n = desc.seq;
    int unsigned behind;
    int unsigned ahead;
    bit expired;
    int gap = 0;
    event_t ev;
    abt_free_t fr;

    count_commits++;
    if ($test$plusargs("trace"))
      $display("%0d commit stream %0h seq %0d", cycle, desc.stream, desc.seq);
    if (desc.stream == StreamNone) begin
      decision = RefBypass;
    end else begin
      m = models[desc.stream];
      behind = distance(m.high, n);
      ahead = distance(n, m.high);
      expired = (cfg.timeout != 0) && ((model_now - m.last) >= 64'(cfg.timeout));
      if (!m.valid) decision = RefFirst;
      else if (behind < Window && !m.seen.exists(n)) decision = RefWindow;
      else if (behind >= Window && ahead <= cfg.forward_limit) decision = RefSlide;
      else if (expired) decision = RefTimeout;
      else if (behind < Window) decision = RefDuplicate;
      else if (m.run + 1 >= cfg.resync_run) decision = RefResync;
      else decision = RefOutOfWindow;

      case (decision)
        RefFirst, RefTimeout, RefResync: begin
          m.seen.delete();
          m.valid = 1'b1;
          m.high = n;
          m.seen[n] = 1'b1;
          m.since_base = 0;
          m.run = 0;
          m.last = model_now;
        end
        RefWindow: begin
          m.seen[n] = 1'b1;
          m.run = 0;
          m.last = model_now;
        end
        RefSlide: begin
          int unsigned gone[$];
          for (int i = 0; i < Window; i++) begin
            int unsigned k = distance(m.high, i);
            if (i + ahead >= Window && i <= m.since_base && !m.seen.exists(k)) gap++;
          end
          if (ahead > Window) gap += ahead - Window;
          foreach (m.seen[k]) if (distance(n, k) >= Window) gone.push_back(k);
          foreach (gone[i]) m.seen.delete(gone[i]);
          m.high = n;
          m.seen[n] = 1'b1;
          m.since_base += ahead;
          if (m.since_base > 1_000_000) m.since_base = 1_000_000;
          m.run  = 0;
          m.last = model_now;
        end
        RefOutOfWindow: m.run++;
        default: ;
      endcase
    end
    last_decision = decision;
    if ($test$plusargs("trace"))
      $display("%0d decide stream %0h seq %0d: %s", cycle, desc.stream, desc.seq, decision.name());
    count_decision[int'(decision)]++;

    // Expected outputs
    ev = '{drop: 1'b0, reason: DropDuplicate, gap: 1'b0, gap_count: 0, resync: 1'b0};
    if (decision == RefDuplicate || decision == RefOutOfWindow) begin
      fr.head   = desc.head;
      fr.tail   = desc.tail;
      fr.cells  = abt_cells(desc.len);
      fr.tclass = desc.tclass;
      exp_free.push_back(fr);
      ev.drop   = 1'b1;
      ev.reason = (decision == RefDuplicate) ? DropDuplicate : DropOutOfWindow;
    end else if (desc.flags.hold) begin
      exp_hold.push_back(desc);
    end else begin
      exp_egate.push_back(desc);
    end
    if (decision == RefSlide && gap != 0) begin
      ev.gap = 1'b1;
      ev.gap_count = gap;
      count_gap_total += gap;
    end
    if (decision == RefTimeout || decision == RefResync) ev.resync = 1'b1;
    if (ev.drop || ev.gap || ev.resync) exp_events.push_back(ev);
  endfunction

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("ERROR: watchdog expected finish within %0d cycles seen none", watchdog_limit);
      $finish;
    end
    if (rst_n) begin
      if ($test$plusargs("trace") && commit_valid)
        $display(
            "%0d offer stream %0h seq %0d ready %0b",
            cycle,
            commit_desc.stream,
            commit_desc.seq,
            commit_ready
        );
      if (commit_valid && commit_ready) model_step(commit_desc);
      if (hold_valid && hold_ready) begin
        if (exp_hold.size() == 0) begin
          $display("ERROR: hold frame expected none seen stream %0h seq %0d", hold_desc.stream,
                   hold_desc.seq);
          errors++;
        end else begin
          abt_desc_t want;
          want = exp_hold.pop_front();
          if (hold_desc !== want) begin
            $display("ERROR: hold frame expected stream %0h seq %0d seen stream %0h seq %0d",
                     want.stream, want.seq, hold_desc.stream, hold_desc.seq);
            errors++;
          end
        end
      end
      if (egate_valid && egate_ready) begin
        if (exp_egate.size() == 0) begin
          $display("ERROR: egate frame expected none seen stream %0h seq %0d", egate_desc.stream,
                   egate_desc.seq);
          errors++;
        end else begin
          abt_desc_t want;
          want = exp_egate.pop_front();
          if (egate_desc !== want) begin
            $display("ERROR: egate frame expected stream %0h seq %0d seen stream %0h seq %0d",
                     want.stream, want.seq, egate_desc.stream, egate_desc.seq);
            errors++;
          end
        end
      end
      if (free_valid && free_ready) begin
        if (exp_free.size() == 0) begin
          $display("ERROR: free request expected none seen head %0d", free_entry.head);
          errors++;
        end else begin
          abt_free_t want;
          want = exp_free.pop_front();
          if (free_entry !== want) begin
            $display(
                "ERROR: free request expected head %0d tail %0d cells %0d class %0d seen head %0d tail %0d cells %0d class %0d",
                want.head, want.tail, want.cells, want.tclass, free_entry.head, free_entry.tail,
                free_entry.cells, free_entry.tclass);
            errors++;
          end
        end
      end
      if (drop_valid || gap_valid || resync) begin
        if (exp_events.size() == 0) begin
          $display("ERROR: event expected none seen drop %0b gap %0b resync %0b", drop_valid,
                   gap_valid, resync);
          errors++;
        end else begin
          event_t want;
          want = exp_events.pop_front();
          if (want.drop != drop_valid || (drop_valid && want.reason != drop_reason)) begin
            $display("ERROR: drop expected %0b %s seen %0b %s", want.drop, want.reason.name(),
                     drop_valid, drop_reason.name());
            errors++;
          end
          if (want.gap != gap_valid || (gap_valid && want.gap_count != int'(gap_count))) begin
            $display("ERROR: gap expected %0b count %0d seen %0b count %0d", want.gap,
                     want.gap_count, gap_valid, gap_count);
            errors++;
          end
          if (want.resync != resync) begin
            $display("ERROR: resync expected %0b seen %0b", want.resync, resync);
            errors++;
          end
        end
      end
    end
  end

  // Backpressure on the three outputs
  always @(negedge clk) begin
    hold_ready  <= ($urandom_range(99) < ready_percent);
    egate_ready <= ($urandom_range(99) < ready_percent);
    free_ready  <= ($urandom_range(99) < ready_percent);
  end

  // Stimulus helpers
  function automatic abt_desc_t make_desc(int unsigned stream, int unsigned n);
    abt_desc_t d;
    d.head = CellW'($urandom);
    d.tail = CellW'($urandom);
    d.len = LenW'($urandom_range(MaxLenLimit, MinLen));
    d.tclass = ClassW'($urandom);
    d.stream = StreamW'(stream);
    d.seq = SeqW'(n);
    d.flags.sync = 1'b0;
    d.flags.vlan = $urandom_range(1);
    d.flags.hold = (stream == StreamNone) ? 1'b0 : stream_hold[stream[7:0]];
    d.ingress.ns = {$urandom, $urandom};
    d.ingress.frac = 16'($urandom);
    return d;
  endfunction

  task automatic commit(int unsigned stream, int unsigned n, int idle = 0);
    repeat (idle) @(negedge clk);
    commit_desc  = make_desc(stream, n);
    commit_valid = 1'b1;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  // Back-to-back commits: valid stays high from one frame to the next
  task automatic commit_burst(int unsigned streams[$], int unsigned numbers[$]);
    foreach (streams[i]) commit(streams[i], numbers[i]);
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (exp_hold.size() || exp_egate.size() || exp_free.size() || exp_events.size()) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 10000) begin
        $display("ERROR: drain expected empty queues seen hold %0d egate %0d free %0d events %0d",
                 exp_hold.size(), exp_egate.size(), exp_free.size(), exp_events.size());
        errors++;
        break;
      end
    end
    repeat (2) @(posedge clk);
    @(negedge clk);
  endtask

  // Schedule time never runs backward, so a smaller value is a jump past
  // the wrap of the nanoseconds
  function automatic void advance_model(longint unsigned ns);
    model_now += ((ns >> 16) - (sched_time.ns >> 16)) & SliceMask;
  endfunction

  task automatic set_time_ns(longint unsigned ns);
    @(negedge clk);
    advance_model(ns);
    tb_time.ns   = ns;
    tb_time.frac = '0;
  endtask

  task automatic expect_decision(ref_decision_e want, string what);
    if (last_decision != want) begin
      $display("ERROR: %s expected %s seen %s", what, want.name(), last_decision.name());
      errors++;
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    commit_valid = 1'b0;
    repeat (3) @(negedge clk);
    reset_models();
    rst_n <= 1'b1;
  endtask

  // Time moves by a few slices, or in the last phase now and then by a
  // whole number of alias periods of a 32-bit slice difference
  bit big_jumps = 1'b0;

  function automatic longint unsigned random_advance();
    if (big_jumps && $urandom_range(19) == 0) begin
      case ($urandom_range(
          3
      ))
        0: return AliasNs * longint'($urandom_range(3, 1)) + longint'($urandom_range(40)) * 16384;
        1: return AliasNs - longint'($urandom_range(40)) * 16384;
        2: return (longint'($urandom_range(65537, 65535))) * SliceNs;
        default: return {1'b0, 31'($urandom), $urandom};
      endcase
    end
    return longint'($urandom_range(40)) * 16384;
  endfunction

  // Random traffic
  int unsigned send_next[NumStreams];
  int unsigned pool[NumStreams][$];

  task automatic random_traffic(int frames, int active);
    int unsigned streams[$];
    int unsigned burst_stream = 0;
    int burst_left = 0;
    for (int i = 0; i < active; i++) begin
      int unsigned s = (i == 0) ? 0 : (i == 1) ? NumStreams - 1 : $urandom_range(NumStreams - 1);
      streams.push_back(s);
      send_next[s] = $urandom_range(1) ? $urandom_range(65535, 65400) : $urandom_range(2000);
      pool[s].delete();
    end
    for (int f = 0; f < frames; f++) begin
      int unsigned s;
      int action = $urandom_range(99);
      if (burst_left > 0) begin
        s = burst_stream;
        burst_left--;
      end else begin
        s = streams[$urandom_range(streams.size()-1)];
        if ($urandom_range(9) == 0) begin
          burst_stream = s;
          burst_left   = $urandom_range(8, 2);
        end
      end

      if ($urandom_range(19) == 0) begin
        commit(StreamNone, $urandom_range(65535), $urandom_range(1));
        continue;
      end

      // Sender and radio
      if (action < 2) send_next[s] = $urandom_range(1) ? 0 : $urandom_range(40);
      else if (action < 5) send_next[s] = (send_next[s] + $urandom_range(200, 2)) & 16'hFFFF;
      else if (action < 6) send_next[s] = (send_next[s] + $urandom_range(40000, 1000)) & 16'hFFFF;
      else if (action < 10) send_next[s] = (send_next[s] + 1) & 16'hFFFF;
      pool[s].push_back(send_next[s]);
      if ($urandom_range(9) == 0) pool[s].push_back(send_next[s]);
      send_next[s] = (send_next[s] + 1) & 16'hFFFF;
      while (pool[s].size() > 0 && (pool[s].size() > 3 || $urandom_range(
          2
      ) != 0)) begin
        int pick = $urandom_range(pool[s].size() - 1);
        int unsigned n = pool[s][pick];
        pool[s].delete(pick);
        commit(s, n, ($urandom_range(3) == 0) ? $urandom_range(12) : 0);
      end

      // Time moves only while the pipeline is empty
      if ($urandom_range(99) == 0) begin
        drain();
        set_time_ns(sched_time.ns + random_advance());
      end
    end
    drain();
  endtask

  // Tests
  string test_name;

  task automatic test_random();
    int seed_frames = 80000;
    void'($value$plusargs("frames=%d", seed_frames));
    for (int phase = 0; phase < 4; phase++) begin
      cfg.forward_limit = (phase == 0) ? 16'd1000 : (phase == 1) ? 16'd100 : (phase == 2) ? 16'd16384 : 16'd70;
      cfg.resync_run = (phase == 1) ? 8'd1 : 8'($urandom_range(6, 2));
      cfg.timeout = (phase == 2) ? 16'd0 : 16'($urandom_range(12, 1));
      ready_percent = (phase == 0) ? 100 : (phase == 1) ? 60 : (phase == 2) ? 20 : 85;
      big_jumps = (phase == 3);
      $display("phase %0d: forward_limit %0d resync_run %0d timeout %0d ready %0d%%", phase,
               cfg.forward_limit, cfg.resync_run, cfg.timeout, ready_percent);
      random_traffic(seed_frames / 4, (phase == 3) ? 40 : 6);
      if (phase == 1) begin
        // Reset in mid-traffic, then a commit in the first cycle after it
        fork
          random_traffic(200, 4);
        join_none
        repeat (150) @(posedge clk);
        disable fork;
        apply_reset();
        commit_desc  = make_desc(5, 77);
        commit_valid = 1'b1;
        do @(posedge clk); while (!(commit_valid && commit_ready));
        @(negedge clk);
        commit_valid = 1'b0;
        expect_decision(RefFirst, "first frame after reset");
        drain();
      end
    end
  endtask

  // Accepted 0 to 40, sender restarts at 0, a frame every millisecond
  task automatic test_review();
    longint unsigned ms = 1_000_000;
    int timeouts[2] = '{8, 40};
    foreach (timeouts[t]) begin
      int dropped = 0;
      int limit;
      apply_reset();
      cfg.forward_limit = 16'd1000;
      cfg.resync_run = 8'd4;
      cfg.timeout = 16'(timeouts[t]);
      for (int n = 0; n <= 40; n++) begin
        set_time_ns(longint'(n + 1) * ms);
        commit(9, n);
        drain();
        expect_decision((n == 0) ? RefFirst : RefSlide, "frame before the restart");
      end
      for (int n = 0; n <= 20; n++) begin
        set_time_ns(longint'(n + 42) * ms);
        commit(9, n);
        drain();
        if (last_decision == RefDuplicate) dropped++;
        else break;
      end
      limit = int'((longint'(timeouts[t]) * SliceNs + ms - 1) / ms);
      $display("review: timeout %0d slices, %0d frames dropped after the restart (bound %0d)",
               timeouts[t], dropped, limit);
      if (dropped > limit) begin
        $display("ERROR: frames dropped after restart expected at most %0d seen %0d", limit,
                 dropped);
        errors++;
      end
      expect_decision(RefTimeout, "first frame accepted after the restart");
    end
  endtask

  // Counterexamples of the protocol model and other directed cases
  task automatic test_directed();
    int unsigned s1[$];
    int unsigned n1[$];
    longint start;
    cfg.forward_limit = 16'd1000;
    cfg.resync_run = 8'd3;
    cfg.timeout = 16'd10;

    // Time of acceptance is taken in the cycle after the handshake
    apply_reset();
    set_time_ns(100 * SliceNs);
    model_now += 5;
    commit_desc  = make_desc(3, 10);
    commit_valid = 1'b1;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    tb_time.ns   = 105 * SliceNs;
    commit_valid = 1'b0;
    drain();
    set_time_ns((105 + 9) * SliceNs);
    commit(3, 10);
    drain();
    expect_decision(RefDuplicate, "duplicate one slice before the timeout");
    set_time_ns((105 + 10) * SliceNs);
    commit(3, 10);
    drain();
    expect_decision(RefTimeout, "duplicate at the timeout");

    // A restart that looks ahead, and a stale frame after it
    for (int limit = 0; limit < 2; limit++) begin
      apply_reset();
      set_time_ns(0);
      cfg.forward_limit = (limit == 0) ? 16'hFFC0 : 16'd16384;
      cfg.resync_run = 8'd2;
      cfg.timeout = 16'd0;
      for (int n = 100; n <= 110; n++) commit(4, n);
      commit(4, 0);
      drain();
      expect_decision((limit == 0) ? RefSlide : RefOutOfWindow, "restart at 0");
      commit(4, 105);
      drain();
      expect_decision((limit == 0) ? RefSlide : RefDuplicate, "stale frame after the restart");
    end

    // Same stream at every distance through the pipeline
    cfg.forward_limit = 16'd1000;
    cfg.resync_run = 8'd3;
    cfg.timeout = 16'd0;
    for (int gap_cycles = 0; gap_cycles < 8; gap_cycles++) begin
      apply_reset();
      set_time_ns(0);
      commit(6, 500);
      commit(6, 500, gap_cycles);
      commit(6, 502, gap_cycles);
      commit(6, 501, gap_cycles);
      commit(6, 501, gap_cycles);
      commit(6, 900, gap_cycles);
      commit(6, 901, gap_cycles);
      commit(6, 902, gap_cycles);
      drain();
    end

    // Interleaved streams back to back, with a bypass frame between
    apply_reset();
    s1 = '{1, 2, 1, 2, StreamNone, 1, 1, 2, 1, 2, 2};
    n1 = '{10, 20, 10, 21, 0, 11, 11, 20, 12, 22, 22};
    commit_burst(s1, n1);
    drain();

    // Gap counts at the edges of the window
    apply_reset();
    commit(8, 1000);
    commit(8, 1001);
    commit(8, 1064);
    commit(8, 1065);
    commit(8, 1129);
    commit(8, 1194);
    commit(8, 1500);
    commit(8, 1502);
    commit(8, 1565);
    commit(8, 1566);
    commit(8, 1600);
    drain();

    // First frame of a stream: nothing behind it counts as a gap
    apply_reset();
    for (int n = 65530; n < 65536 + 80; n++) commit(10, n & 16'hFFFF);
    commit(10, 65528);
    drain();

    // Throughput, one stream and many
    apply_reset();
    ready_percent = 100;
    s1.delete();
    n1.delete();
    for (int i = 0; i < 200; i++) begin
      s1.push_back(12);
      n1.push_back(i);
    end
    start = cycle;
    commit_burst(s1, n1);
    $display("throughput: one stream, %0.2f cycles a frame", real'(cycle - start) / 200.0);
    if (real'(cycle - start) / 200.0 > 10.0) begin
      $display("ERROR: one-stream rate expected at most 10 cycles a frame seen %0.2f",
               real'(cycle - start) / 200.0);
      errors++;
    end
    drain();
    s1.delete();
    n1.delete();
    for (int i = 0; i < 200; i++) begin
      s1.push_back(i % 16);
      n1.push_back(i / 16);
    end
    start = cycle;
    commit_burst(s1, n1);
    $display("throughput: sixteen streams, %0.2f cycles a frame", real'(cycle - start) / 200.0);
    drain();
  endtask


  // Long silences: jumps of schedule time, a slow climb through the alias
  // period, the scrub meeting a write-back, and loads through abt_tbase
  int jump_count = 0;
  int cancel_near = 0;
  int cancel_far = 0;
  int urgent_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.jump) jump_count++;
    if (rst_n && u_dut.scrub_urgent) urgent_cycles++;
    if (rst_n && u_dut.u_age.scrub_q1 && u_dut.accept_q4 &&
        u_dut.index_q4 == u_dut.u_age.scrub_index_q1)
      cancel_near++;
    if (rst_n && u_dut.u_age.scrub_q2 && u_dut.accept_q4 &&
        u_dut.index_q4 == u_dut.u_age.scrub_index_q2)
      cancel_far++;
  end

  // Stream s sent 0 to 40, then its sender restarted at 0
  task automatic restart_after(int unsigned s, longint unsigned silence_ns, ref_decision_e want,
                               string what);
    for (int n = 0; n <= 40; n++) commit(s, n);
    drain();
    set_time_ns(tb_time.ns + silence_ns);
    commit(s, 0);
    drain();
    expect_decision(want, what);
  endtask

  task automatic climb(longint unsigned total_slices, int streams);
    int unsigned next_number[int unsigned];
    longint unsigned left = total_slices;
    int start_jumps = jump_count;
    fork
      begin
        while (left > 0) begin
          longint unsigned step = (left > 65535) ? 65535 : left;
          @(negedge clk);
          advance_model(tb_time.ns + step * SliceNs);
          tb_time.ns = tb_time.ns + step * SliceNs;
          left -= step;
        end
      end
      begin
        // Traffic of other streams keeps the RAM busy in bursts; only
        // in-order numbers, so their decisions do not depend on time
        while (left > 0) begin
          int unsigned s = 100 + $urandom_range(streams - 1);
          if (!next_number.exists(s)) next_number[s] = 1000;
          commit(s, next_number[s], ($urandom_range(3) == 0) ? $urandom_range(20) : 0);
          next_number[s]++;
        end
      end
    join
    drain();
    $display("climb: %0d slices, %0d jumps seen", total_slices, jump_count - start_jumps);
    if (jump_count != start_jumps) begin
      $display("ERROR: climb expected no jump seen %0d", jump_count - start_jumps);
      errors++;
    end
  endtask

  task automatic tbase_load(longint unsigned ns);
    @(negedge clk);
    tbase_ctl.load_write = 1'b1;
    tbase_ctl.load_time.ns = ns;
    tbase_ctl.load_time.frac = '0;
    @(negedge clk);
    tbase_ctl.load_write = 1'b0;
    // A load shows in schedule time about 12 cycles after its strobe
    repeat (24) @(negedge clk);
  endtask

  always @(posedge clk) begin
    if (use_tbase) begin
      model_now += ((tbase_time.ns >> 16) - (model_time_seen >> 16)) & SliceMask;
      model_time_seen = tbase_time.ns;
    end
  end

  task automatic test_age();
    longint unsigned start_ns;
    cfg.forward_limit = 16'd1000;
    cfg.resync_run = 8'd4;
    cfg.timeout = 16'd10;

    // A load just past the alias period, and the same near the wrap of the ns
    apply_reset();
    set_time_ns(64'd5_000_000_000);
    restart_after(20, AliasNs + 3 * SliceNs, RefTimeout, "restart after one alias period");
    restart_after(21, 2 * AliasNs + 2 * SliceNs, RefTimeout, "restart after two alias periods");
    restart_after(22, AliasNs - 2 * SliceNs, RefTimeout, "restart just short of the alias period");
    restart_after(23, 65536 * SliceNs, RefTimeout, "restart after 2^16 slices");
    restart_after(24, 65535 * SliceNs, RefTimeout, "restart after 2^16 - 1 slices");
    restart_after(25, 9 * SliceNs, RefDuplicate, "restart within the timeout");
    set_time_ns(64'hFFFF_FFFF_FFF0_0000);
    restart_after(26, AliasNs + 3 * SliceNs, RefTimeout, "restart across the ns wrap");
    restart_after(27, 4 * SliceNs, RefDuplicate, "restart within the timeout after the wrap");

    // A jump at every distance behind a frame in the pipeline: the frame
    // keeps the time it took in s1, so only a jump after that expires it
    for (int distance = 0; distance < 6; distance++) begin
      longint unsigned start_ns = tb_time.ns;
      for (int n = 0; n <= 40; n++) commit(30 + distance, n);
      drain();
      if (distance == 0) advance_model(start_ns + AliasNs + 3 * SliceNs);
      commit_desc  = make_desc(30 + distance, 41);
      commit_valid = 1'b1;
      do @(posedge clk); while (!(commit_valid && commit_ready));
      @(negedge clk);
      commit_valid = 1'b0;
      repeat (distance) @(negedge clk);
      if (distance != 0) advance_model(start_ns + AliasNs + 3 * SliceNs);
      tb_time.ns = start_ns + AliasNs + 3 * SliceNs;
      drain();
      commit(30 + distance, 0);
      drain();
      expect_decision((distance == 0) ? RefDuplicate : RefTimeout, $sformatf(
                      "restart after a jump %0d cycles behind the last frame", distance));
    end

    // A jump in the very cycle in which the restart takes its time
    for (int n = 0; n <= 40; n++) commit(36, n);
    drain();
    start_ns = tb_time.ns;
    advance_model(start_ns + AliasNs + 3 * SliceNs);
    commit_desc  = make_desc(36, 0);
    commit_valid = 1'b1;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    commit_valid = 1'b0;
    tb_time.ns   = start_ns + AliasNs + 3 * SliceNs;
    drain();
    expect_decision(RefTimeout, "restart that takes its time in the cycle of a jump");

    // Back-to-back frames of one stream with a jump between their times:
    // the second forwards a window that the jump has made stale
    for (int n = 0; n <= 40; n++) commit(37, n);
    drain();
    start_ns = tb_time.ns;
    commit_desc = make_desc(37, 41);
    commit_valid = 1'b1;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    advance_model(start_ns + AliasNs + 3 * SliceNs);
    commit_desc = make_desc(37, 0);
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    commit_valid = 1'b0;
    tb_time.ns   = start_ns + AliasNs + 3 * SliceNs;
    drain();
    expect_decision(RefTimeout,
                    "restart forwarded behind a frame that took its time before a jump");

    // A slow climb through the alias period in steps under 2^16 slices, so
    // only the scrub can see it, with the RAM busy in bursts
    apply_reset();
    set_time_ns(64'd7_000_000_000);
    for (int n = 0; n <= 40; n++) commit(40, n);
    drain();
    climb((64'd1 << 32) + 3, 12);
    for (int n = 0; n <= 40; n++) commit(41, n);
    drain();
    commit(41, 0);
    drain();
    expect_decision(RefDuplicate, "restart of a stream that just sent");
    commit(40, 0);
    drain();
    expect_decision(RefTimeout, "restart after a slow climb through the alias period");

    // The scrub reads a stream just before a frame of it is written back.
    // An old acceptance time must not mark the fresh window stale.
    $display("scrub: %0d cycles with commits refused so far", urgent_cycles);
    if (urgent_cycles == 0) begin
      $display("ERROR: scrub expected to wait for a free cycle seen none");
      errors++;
    end
    apply_reset();
    set_time_ns(64'd9_000_000_000);
    cancel_near = 0;
    cancel_far  = 0;
    for (int offset = 0; offset < 16; offset++) begin
      int unsigned s = 60;
      for (int n = 0; n <= 40; n++) commit(s, 100 * offset + n);
      drain();
      set_time_ns(tb_time.ns + 70000 * SliceNs);
      do @(posedge clk); while (!(u_dut.scrub_read && u_dut.scrub_index == 8'(s - 2)));
      repeat (offset) @(negedge clk);
      commit(s, 100 * offset + 41);
      drain();
      commit(s, 100 * offset + 41);
      drain();
      expect_decision(RefDuplicate, $sformatf("copy after a scrub at offset %0d", offset));
    end
    $display("scrub results cancelled: %0d one cycle after the read, %0d two cycles after",
             cancel_near, cancel_far);
    if (cancel_near == 0 || cancel_far == 0) begin
      $display("ERROR: scrub cancels expected at both distances seen %0d and %0d", cancel_near,
               cancel_far);
      errors++;
    end

    // Loads through the time base: backward leaves schedule time alone,
    // forward by more than the alias period expires the stream
    apply_reset();
    model_time_seen = 0;
    use_tbase = 1'b1;
    tbase_load(64'd3_000_000_000_000);
    for (int n = 0; n <= 40; n++) commit(70, n);
    drain();
    tbase_load(64'd3_000_000_000_000 - AliasNs - 3 * SliceNs);
    commit(70, 0);
    drain();
    expect_decision(RefDuplicate, "restart after a backward load");
    tbase_load(tbase_local.ns + AliasNs + 3 * SliceNs);
    commit(70, 1);
    drain();
    expect_decision(RefTimeout, "restart after a forward load");
    use_tbase = 1'b0;
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rst_n = 1'b0;
    commit_valid = 1'b0;
    commit_desc = '0;
    tb_time = '0;
    tbase_ctl = '0;
    model_now = 0;
    cfg = '0;
    for (int s = 0; s < NumStreams; s++) stream_hold[s] = $urandom_range(1);
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "random":   test_random();
      "review":   test_review();
      "directed": test_directed();
      "age":      test_age();
      default: begin
        $display("ERROR: test expected random, review, directed or age seen %s", test_name);
        errors++;
      end
    endcase
    drain();

    $display(
        "frames %0d: first %0d window %0d slide %0d timeout %0d resync %0d duplicate %0d out-of-window %0d bypass %0d, gap total %0d, %0d cycles",
        count_commits, count_decision[int'(RefFirst)], count_decision[int'(RefWindow)],
        count_decision[int'(RefSlide)], count_decision[int'(RefTimeout)],
        count_decision[int'(RefResync)], count_decision[int'(RefDuplicate)],
        count_decision[int'(RefOutOfWindow)], count_decision[int'(RefBypass)], count_gap_total,
        cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
