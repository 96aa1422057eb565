// Unit testbench of abt_seq with its own model of the window rule
module tb_seq;
  import abt_pkg::*;

  localparam int unsigned NumStreams = Streams;
  localparam int unsigned Window = 64;
  localparam longint unsigned SliceNs = 65536;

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
    bit          valid;
    int unsigned high;
    bit          seen[int unsigned];
    longint      since_base;
    int unsigned run;
    int unsigned last;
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
  int unsigned model_now;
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
      expired = (cfg.timeout != 0) && ((model_now - m.last) >= 32'(cfg.timeout));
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

  task automatic set_time_ns(longint unsigned ns);
    @(negedge clk);
    sched_time.ns = ns;
    sched_time.frac = '0;
    model_now = 32'(ns / SliceNs);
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
        set_time_ns(sched_time.ns + longint'($urandom_range(40)) * 16384);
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
    model_now = 105;
    commit_desc = make_desc(3, 10);
    commit_valid = 1'b1;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    @(negedge clk);
    sched_time.ns = 105 * SliceNs;
    commit_valid  = 1'b0;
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

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rst_n = 1'b0;
    commit_valid = 1'b0;
    commit_desc = '0;
    sched_time = '0;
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
      default: begin
        $display("ERROR: test expected random, review or directed seen %s", test_name);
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
