// Unit testbench of abt_hold with its own reference model of the policies,
// the offset records and the release order
module tb_hold #(
    parameter int unsigned StepLatency = 4  // cycles from a commit to the step event
);
  import abt_pkg::*;

  localparam int unsigned NumSlots = 2048;
  localparam int unsigned NumSorterEntries = 16;
  localparam int unsigned NumCells = 2048;
  localparam int unsigned LeadNs = 128;
  localparam int unsigned WaitBound = 48;  // cycles from due (or admission) to egate
  localparam int unsigned StallBound = 40;  // cycles of seq_hold_ready low in a row
  localparam int unsigned GiantDrainBound = 2000;  // cycles from a giant step to the last frame
  localparam int unsigned RecordSettle = 16;  // cycles for the unit to follow a record change
  localparam int unsigned ReadyBound = 12000;  // cycles from a step event to ready again
  localparam int unsigned Watchdog = 2_000_000;
  localparam logic [79:0] Increment = {64'd2, 16'd50972};  // 2.7778 ns a cycle

  logic          clk;
  logic          rst_n;
  logic          init_done;
  abt_hold_cfg_t cfg;
  abt_time_t     sched_time;
  abt_offset_t   sched_offset;
  abt_step_t     step;
  logic          step_busy;
  logic          hold_ready;
  logic          in_valid;
  logic          in_ready;
  abt_desc_t     in_desc;
  logic          out_valid;
  logic          out_ready;
  abt_desc_t     out_desc;
  abt_time_t     out_sched;
  logic          free_valid;
  logic          free_ready;
  abt_free_t     free_out;
  logic          drop_valid;
  abt_drop_e     drop_reason;
  logic          late_release;

  abt_hold #(
      .NumSlots        (NumSlots),
      .NumSorterEntries(NumSorterEntries)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_hold_cfg         (cfg),
      .tbase_sched_time     (sched_time),
      .tbase_sched_offset   (sched_offset),
      .tbase_step           (step),
      .tbase_step_busy      (step_busy),
      .hold_tbase_ready     (hold_ready),
      .seq_hold_valid       (in_valid),
      .seq_hold_ready       (in_ready),
      .seq_hold_desc        (in_desc),
      .hold_egate_valid     (out_valid),
      .hold_egate_ready     (out_ready),
      .hold_egate_desc      (out_desc),
      .hold_egate_sched     (out_sched),
      .hold_bufm_free_valid (free_valid),
      .hold_bufm_free_ready (free_ready),
      .hold_bufm_free       (free_out),
      .hold_csr_drop_valid  (drop_valid),
      .hold_csr_drop_reason (drop_reason),
      .hold_csr_late_release(late_release)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------
  typedef enum int {
    FateHeld,
    FateEarly,
    FateLate,
    FateOverflow
  } fate_e;

  typedef struct {
    abt_desc_t   desc;
    logic [79:0] release_time;
    logic [79:0] sched;
    fate_e       fate;
    longint      accept_cycle;
    bit          past;
    bit          stepped;
  } frame_t;

  typedef struct {
    logic [79:0] boundary;
    logic [79:0] offset;
    logic [79:0] retire_time;
  } record_t;

  frame_t             frames               [int];  // by head cell
  record_t            records              [         $];
  bit                 floor_valid;
  record_t            floor_record;
  logic        [79:0] model_offset;
  logic        [79:0] max_release;
  bit                 max_valid;
  bit                 max_new;
  int                 slot_count           [longint];
  int                 expect_drops         [abt_drop_e];
  int                 seen_drops           [abt_drop_e];
  abt_drop_e          pulse_queue          [         $];
  int                 expect_late_releases;
  int                 seen_late_releases;
  int                 released;
  int                 errors;
  longint             cycle;
  int                 max_wait;
  longint             handshakes           [         $];
  longint             step_cycle;
  longint             walk_drain;
  longint             longest_hold;
  int                 step_window;
  int                 head_busy            [  NumCells];
  int unsigned        seed;
  int                 stall_run;
  int                 max_stall;
  int                 record_version;

  function automatic logic [79:0] ns80(longint unsigned ns);
    return {ns[63:0], 16'd0};
  endfunction

  // a before b, modulo 2^80
  function automatic bit earlier(logic [79:0] a, logic [79:0] b);
    logic [79:0] difference;
    difference = a - b;
    return difference[79];
  endfunction

  // Backward step of the given magnitude
  function automatic void model_back_step(logic [79:0] magnitude);
    logic [79:0] new_offset;
    new_offset = model_offset + magnitude;
    if (max_valid) begin
      if (!max_new && records.size() != 0) begin
        records[records.size()-1].retire_time =
            records[records.size()-1].boundary + new_offset + ns80(cfg.late_tolerance);
      end else begin
        record_t fresh;
        fresh.boundary    = max_release;
        fresh.offset      = model_offset;
        fresh.retire_time = max_release + new_offset + ns80(cfg.late_tolerance);
        if (records.size() == 2) begin
          floor_valid  = 1'b1;
          floor_record = records.pop_front();
        end
        records.push_back(fresh);
      end
    end
    max_new      = 1'b0;
    model_offset = new_offset;
    record_version++;
  endfunction

  function automatic void model_retire(logic [79:0] now);
    if (floor_valid && earlier(floor_record.retire_time, now)) begin
      floor_valid = 1'b0;
      record_version++;
    end
    if (records.size() != 0 && earlier(records[0].retire_time, now)) begin
      void'(records.pop_front());
      record_version++;
    end
  endfunction

  // Fate of a frame accepted at schedule time now
  function automatic void model_admit(abt_desc_t desc, logic [79:0] now);
    frame_t        frame;
    logic   [79:0] release_time;
    logic   [79:0] offset;
    longint        slot;
    release_time = desc.ingress + ns80(cfg.bridge_delay);
    frame.desc = desc;
    frame.release_time = release_time;
    frame.accept_cycle = cycle;
    // Frames admitted while the wheel is walked may wait for the walk
    frame.stepped = (step_cycle >= 0) && (cycle - step_cycle < step_window);
    frame.past = 1'b0;
    frame.sched = '0;
    if (floor_valid && !earlier(floor_record.boundary, release_time)) begin
      frame.fate = FateLate;
    end else begin
      offset = model_offset;
      for (int i = records.size() - 1; i >= 0; i--) begin
        if (!earlier(records[i].boundary, release_time)) offset = records[i].offset;
      end
      frame.sched = release_time + offset;
      if (earlier(now + ns80(cfg.max_hold), frame.sched)) begin
        frame.fate = FateEarly;
      end else if (earlier(frame.sched + ns80(cfg.late_tolerance), now)) begin
        frame.fate = FateLate;
      end else begin
        slot = longint'(frame.sched[79:24]);
        if (!max_valid || earlier(max_release, release_time)) begin
          max_release = release_time;
          max_valid   = 1'b1;
          max_new     = 1'b1;
        end
        if (slot_count.exists(slot) && slot_count[slot] >= int'(cfg.slot_limit)) begin
          frame.fate = FateOverflow;
        end else begin
          slot_count[slot] = slot_count.exists(slot) ? slot_count[slot] + 1 : 1;
          frame.fate = FateHeld;
          frame.past = earlier(frame.sched, now);
          if (frame.past) expect_late_releases++;
        end
      end
    end
    case (frame.fate)
      FateEarly:    expect_drops[DropTooEarly]++;
      FateLate:     expect_drops[DropLate]++;
      FateOverflow: expect_drops[DropOverflow]++;
      default:      ;
    endcase
    frames[int'(desc.head)] = frame;
  endfunction

  // ---------------------------------------------------------------------
  // Time source
  // ---------------------------------------------------------------------
  // Steps wait here as tbase keeps them. A step is committed in a cycle with
  // the unit ready and no step in flight. Schedule time and offset change
  // from the next cycle on, and the step event follows StepLatency cycles
  // after the commit, with busy high until then.
  logic   [79:0] step_requests    [$];  // signed sizes
  logic   [79:0] committed_size;
  int            event_countdown;
  int            steps_applied;
  bit            step_hush;
  longint        ready_wait_start;
  longint        ready_wait;
  longint        ready_wait_max;

  always @(posedge clk) begin
    logic [79:0] next_time;
    next_time = sched_time + Increment;
    step.valid <= 1'b0;
    step.size  <= '0;
    if (step_busy) begin
      event_countdown--;
      if (event_countdown == 1) begin
        step.valid <= 1'b1;
        step.size  <= committed_size;
      end else if (event_countdown == 0) begin
        step_busy <= 1'b0;
        steps_applied++;
        ready_wait_start = cycle;
      end
    end else if (rst_n && init_done && hold_ready && step_requests.size() != 0) begin
      committed_size = step_requests.pop_front();
      step_busy <= 1'b1;
      step_cycle = cycle;
      foreach (frames[h]) frames[h].stepped = 1'b1;
      event_countdown = StepLatency;
      if (StepLatency == 1) begin
        step.valid <= 1'b1;
        step.size  <= committed_size;
      end
      if (committed_size[79]) begin
        sched_offset <= sched_offset - committed_size;
        model_back_step(-committed_size);
      end else begin
        next_time = next_time + committed_size;
      end
    end
    sched_time <= next_time;
    model_retire(next_time);

    // Step event to ready again
    if (ready_wait_start >= 0 && !step_busy && hold_ready) begin
      ready_wait = cycle - ready_wait_start;
      if (ready_wait > ready_wait_max) ready_wait_max = ready_wait;
      ready_wait_start = -1;
    end
    if (ready_wait_start >= 0 && cycle - ready_wait_start > longint'(ReadyBound)) begin
      $display("ERROR: ready after the step at cycle %0d expected within %0d cycles seen none",
               ready_wait_start, ReadyBound);
      errors++;
      ready_wait_start = -1;
    end
  end

  function automatic logic [79:0] local_now();
    return sched_time - sched_offset;
  endfunction

  // The model decides a frame's fate when it is accepted, so no frame is
  // accepted from shortly before a commit until the step event
  task automatic quiet(int clear);
    step_hush = 1'b1;
    wait (send_queue.size() == 0);
    repeat (clear) @(posedge clk);
  endtask

  task automatic apply_steps(int target, int clear);
    int hold_off;
    hold_off = clear;
    while (steps_applied < target) begin
      // Hush again before each commit, as frames go on between the steps
      quiet(hold_off);
      wait (step_busy || steps_applied >= target);
      while (step_busy) @(posedge clk);
      @(posedge clk);
      step_hush = 1'b0;
      hold_off  = 0;
    end
  endtask

  task automatic forward_step(longint unsigned ns, int clear = 40);
    quiet(clear);
    step_requests.push_back(ns80(ns));
    apply_steps(steps_applied + 1, 0);
  endtask

  task automatic backward_step(longint unsigned ns);
    quiet(40);
    step_requests.push_back(-ns80(ns));
    apply_steps(steps_applied + 1, 0);
  endtask

  // Several steps written at once, each applied as soon as the unit is ready
  task automatic step_train(logic [79:0] sizes[$]);
    int target;
    quiet(40);
    target = steps_applied + sizes.size();
    foreach (sizes[i]) step_requests.push_back(sizes[i]);
    apply_steps(target, 0);
  endtask

  // ---------------------------------------------------------------------
  // Drivers and monitors
  // ---------------------------------------------------------------------
  int ready_percent;
  bit debug = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= ($urandom_range(99) < ready_percent);
    free_ready <= ($urandom_range(99) < 70);
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog expected completion before %0d cycles seen timeout", Watchdog);
      $finish;
    end
  end

  // Frames to egate
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int head;
      head = int'(out_desc.head);
      if (!frames.exists(head) || frames[head].fate != FateHeld) begin
        $display("ERROR: release of head %0d expected none seen one", head);
        errors++;
      end else begin
        frame_t frame;
        logic [79:0] now;
        int wait_cycles;
        longint reference_cycle;
        frame = frames[head];
        now   = sched_time;
        if (out_sched != frame.sched) begin
          $display("ERROR: S of head %0d expected %h seen %h", head, frame.sched, out_sched);
          errors++;
        end
        if (out_desc.tail != frame.desc.tail || out_desc.len != frame.desc.len ||
            out_desc.tclass != frame.desc.tclass || out_desc.flags != frame.desc.flags) begin
          $display("ERROR: descriptor of head %0d expected %h seen %h", head, frame.desc, out_desc);
          errors++;
        end
        if (earlier(now + ns80(LeadNs), frame.sched)) begin
          $display("ERROR: release of head %0d expected at S-%0d ns or later seen %0d ns early",
                   head, LeadNs, 64'((frame.sched - now - ns80(LeadNs)) >> 16));
          errors++;
        end
        // Order: nothing held since before this frame left the sorter may
        // have an earlier S (the output FIFO holds four and one in flight)
        reference_cycle = (handshakes.size() >= 5) ? handshakes[handshakes.size()-5] : 0;
        if (ready_percent == 100) reference_cycle = cycle - 3;
        foreach (frames[h]) begin
          if (h != head && frames[h].fate == FateHeld &&
              frames[h].accept_cycle + 40 < reference_cycle &&
              earlier(
                  {frames[h].sched[79:16], 16'd0}, {frame.sched[79:16], 16'd0}
              )) begin
            $display("ERROR: order at head %0d expected head %0d (S %h) first seen S %h", head, h,
                     frames[h].sched, frame.sched);
            errors++;
          end
        end
        // Held no longer than max_hold plus one slot
        if (cycle - frame.accept_cycle > (longint'(cfg.max_hold) + 256) * 1000 / 2778) begin
          $display("ERROR: hold time of head %0d expected <= %0d ns + one slot seen %0d cycles",
                   head, cfg.max_hold, cycle - frame.accept_cycle);
          errors++;
        end
        if (cycle - frame.accept_cycle > longest_hold) longest_hold = cycle - frame.accept_cycle;

        // Wait from due or admission, whichever is later
        if (earlier(frame.sched, ns80(LeadNs) + sched_at(frame.accept_cycle))) begin
          wait_cycles = int'(cycle - frame.accept_cycle);
        end else begin
          wait_cycles = int'(((now + ns80(LeadNs) - frame.sched) >> 16) * 1000 / 2778);
        end
        if (frame.stepped && step_cycle >= 0 && cycle - step_cycle > walk_drain &&
            frame.accept_cycle < step_cycle) begin
          walk_drain = cycle - step_cycle;
        end
        if (!frame.stepped && ready_percent == 100) begin
          if (wait_cycles > max_wait) max_wait = wait_cycles;
          if (wait_cycles > int'(WaitBound)) begin
            $display(
                "ERROR: wait of head %0d expected <= %0d cycles seen %0d (accepted at cycle %0d)",
                head, WaitBound, wait_cycles, frame.accept_cycle);
            errors++;
          end
        end
        frames.delete(head);
        head_busy[head] = 0;
        released++;
        handshakes.push_back(cycle);
      end
    end
  end

  // Schedule time of a past cycle, from the fixed increment (no steps)
  logic [79:0] accept_sched[longint];
  function automatic logic [79:0] sched_at(longint at_cycle);
    return accept_sched.exists(at_cycle) ? accept_sched[at_cycle] : '0;
  endfunction

  // Longest run of seq_hold_ready low after init
  always @(posedge clk) begin
    if (rst_n && init_done && !in_ready) begin
      stall_run++;
      if (stall_run > max_stall) max_stall = stall_run;
    end else begin
      stall_run = 0;
    end
  end

  // Offset records of the unit against the model. Retiring a record or the
  // floor changes no frame's fate at the ports, because every frame it covers
  // is late by then, so the test reads the record state inside the unit.
  bit     check_records;
  int     record_seen_version;
  longint record_change_cycle;
  bit     record_reported;

  always @(posedge clk) begin
    int model_state;
    int unit_state;
    if (check_records && rst_n && init_done) begin
      model_state = (floor_valid ? 4 : 0) + records.size();
      unit_state = (dut.u_admit.floor_q.valid ? 4 : 0) + int'(dut.u_admit.record_q[0].valid) +
          int'(dut.u_admit.record_q[1].valid);
      if (record_version != record_seen_version) begin
        record_seen_version = record_version;
        record_change_cycle = cycle;
        record_reported     = 1'b0;
      end else if (cycle - record_change_cycle > RecordSettle && !record_reported) begin
        if (unit_state != model_state) begin
          $display(
              "ERROR: records at cycle %0d expected floor %0d and %0d live seen floor %0d and %0d",
              cycle, model_state / 4, model_state % 4, unit_state / 4, unit_state % 4);
          record_reported = 1'b1;
          errors++;
        end else if (record_difference() != "") begin
          $display("ERROR: records at cycle %0d expected %s", cycle, record_difference());
          record_reported = 1'b1;
          errors++;
        end
      end
    end
  end

  // First record field that differs from the model, or an empty string
  function automatic string record_difference();
    if (floor_valid && dut.u_admit.floor_q.boundary != floor_record.boundary)
      return $sformatf(
          "floor boundary %h seen %h", floor_record.boundary, dut.u_admit.floor_q.boundary
      );
    if (floor_valid && dut.u_admit.floor_q.retire_time != floor_record.retire_time)
      return $sformatf(
          "floor retire time %h seen %h", floor_record.retire_time, dut.u_admit.floor_q.retire_time
      );
    foreach (records[i]) begin
      if (dut.u_admit.record_q[i].boundary != records[i].boundary)
        return $sformatf(
            "record %0d boundary %h seen %h",
            i,
            records[i].boundary,
            dut.u_admit.record_q[i].boundary
        );
      if (dut.u_admit.record_q[i].offset != records[i].offset)
        return $sformatf(
            "record %0d offset %h seen %h", i, records[i].offset, dut.u_admit.record_q[i].offset
        );
      if (dut.u_admit.record_q[i].retire_time != records[i].retire_time)
        return $sformatf(
            "record %0d retire time %h seen %h",
            i,
            records[i].retire_time,
            dut.u_admit.record_q[i].retire_time
        );
    end
    return "";
  endfunction

  // Drops
  always @(posedge clk) begin
    if (rst_n && drop_valid) begin
      pulse_queue.push_back(drop_reason);
      seen_drops[drop_reason]++;
    end
    if (rst_n && late_release) seen_late_releases++;
    if (rst_n && free_valid && free_ready) begin
      int head;
      abt_drop_e reason;
      head   = int'(free_out.head);
      reason = (pulse_queue.size() != 0) ? pulse_queue.pop_front() : DropStartup;
      if (!frames.exists(head) || frames[head].fate == FateHeld) begin
        $display("ERROR: free of head %0d expected none seen one (%s)", head, reason.name());
        errors++;
      end else begin
        frame_t frame;
        abt_drop_e expected;
        frame = frames[head];
        expected = (frame.fate == FateEarly) ? DropTooEarly :
                   (frame.fate == FateLate) ? DropLate : DropOverflow;
        if (reason != expected) begin
          $display("ERROR: drop reason of head %0d expected %s seen %s", head, expected.name(),
                   reason.name());
          errors++;
        end
        if (free_out.tail != frame.desc.tail || free_out.cells != abt_cells(
                frame.desc.len
            ) || free_out.tclass != frame.desc.tclass) begin
          $display("ERROR: free of head %0d expected %h/%0d/%0d seen %h/%0d/%0d", head,
                   frame.desc.tail, abt_cells(frame.desc.len), frame.desc.tclass, free_out.tail,
                   free_out.cells, free_out.tclass);
          errors++;
        end
        frames.delete(head);
        head_busy[head] = 0;
      end
    end
  end

  // Input driver: frames leave the queue on the handshake
  abt_desc_t send_queue     [$];
  int        sent_count;
  int        accepted_count;
  int        last_head;

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready && init_done) begin
      accept_sched[cycle] = sched_time;
      if (debug) $display("DBG accept cycle %0d head %0d", cycle, in_desc.head);
      model_admit(in_desc, sched_time);
      void'(send_queue.pop_front());
      accepted_count++;
    end
    in_valid <= (send_queue.size() != 0);
    if (send_queue.size() != 0) in_desc <= send_queue[0];
  end

  // A free head cell and random descriptor fields
  task automatic pick_frame(inout int head, output abt_desc_t desc);
    if (head < 0) begin
      // Wait for a head to come back rather than spin, so the watchdog runs
      int tries;
      tries = 0;
      do begin
        head = $urandom_range(NumCells - 1);
        tries++;
        if (tries % 4096 == 0) @(posedge clk);
      end while (head_busy[head] != 0);
    end
    head_busy[head] = 1;
    desc = '0;
    desc.head = CellW'(head);
    desc.tail = CellW'($urandom_range(NumCells - 1));
    desc.len = LenW'($urandom_range(1500, 60));
    desc.tclass = ClassW'($urandom_range(7));
    desc.stream = StreamW'($urandom_range(255));
    desc.seq = SeqW'($urandom);
    desc.flags = 3'b001 | abt_flags_t'($urandom_range(3) << 1);
  endtask

  task automatic offer(abt_desc_t desc, logic [79:0] release_time);
    wait (!step_hush);
    desc.ingress = release_time - ns80(cfg.bridge_delay);
    last_head = int'(desc.head);
    send_queue.push_back(desc);
    sent_count++;
    wait (accepted_count == sent_count);
  endtask

  // Send one frame whose release time is local time + delta_ns (signed)
  task automatic send(longint delta_ns, int head = -1);
    abt_desc_t desc;
    pick_frame(head, desc);
    offer(desc, local_now() + 80'(signed'(delta_ns) <<< 16) + 80'($urandom_range(65535)));
  endtask

  // Send one frame with the given release time R
  task automatic send_release(logic [79:0] release_time);
    abt_desc_t desc;
    int head;
    head = -1;
    pick_frame(head, desc);
    offer(desc, release_time);
  endtask

  // A delta that keeps clear of the policy thresholds. The unit judges a
  // frame when it enters stage H, which can be a walk's admission stall
  // (up to about 2,000 cycles, 5.6 us) after the handshake.
  function automatic longint pick_delta(int early_pct, int late_pct);
    int roll;
    longint mh;
    longint lt;
    mh   = longint'(cfg.max_hold);
    lt   = longint'(cfg.late_tolerance);
    roll = $urandom_range(99);
    if (roll < early_pct) return mh + 8000 + $urandom_range(20000);
    if (roll < early_pct + late_pct) return -lt - 8000 - $urandom_range(20000);
    if (roll < early_pct + late_pct + 10) return -longint'($urandom_range(int'(lt) - 8000, 8000));
    return longint'($urandom_range(int'(mh) - 8000, 8000));
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (frames.size() != 0 && guard < 400_000) begin
      @(posedge clk);
      guard++;
    end
    idle(50);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      send(pick_delta(5, 5));
      idle($urandom_range(12, 2));
    end
  endtask

  // Eight frames in each of two neighbouring slots fill the sorter
  task automatic test_sorter_full();
    longint base;
    cfg.slot_limit = 4'd8;
    for (int round = 0; round < 6; round++) begin
      base = 20000 + round * 3000;
      for (int i = 0; i < 16; i++) begin
        send(base + (i % 2) * 256 - $urandom_range(40));
      end
      idle(200);
    end
  endtask

  // Frames held across a forward step leave at once in S order
  task automatic test_forward_step();
    cfg.slot_limit = 4'd8;
    for (int i = 0; i < 120; i++) begin
      send(longint'($urandom_range(150000, 2000)));
      idle(3);
    end
    forward_step(100000);
    for (int i = 0; i < 60; i++) begin
      send(pick_delta(0, 0));
      idle(4);
    end
    idle(2000);
    for (int i = 0; i < 40; i++) begin
      send(longint'($urandom_range(200000, 2000)));
      idle(2);
    end
    forward_step(300000);
    test_random(100);
  endtask

  // Backward steps with frames held, on both sides of the boundary
  task automatic test_backward_step();
    check_records = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 60; i++) begin
        send(longint'($urandom_range(120000, 1000)));
        idle(4);
      end
      backward_step(100000);
      // Both sides of the new boundary, most of them neither late nor early
      for (int i = 0; i < 80; i++) begin
        send(longint'($urandom_range(250000, 82000)));
        idle(4);
      end
      test_random(50);
    end
  endtask

  // The record case: a frame at or below the boundary after the old
  // frames have left must be dropped as late
  task automatic test_record_case();
    logic [79:0] boundary;
    cfg.late_tolerance = 10000;
    cfg.max_hold = 250000;
    check_records = 1'b1;
    // Largest admitted R about 200 us ahead of local time
    send(200000);
    idle(20);
    boundary = max_release;
    backward_step(100000);
    // X, 5 us below the boundary, keeps the old offset and leaves at R
    send(longint'((boundary >> 16) - (local_now() >> 16)) - 5000, 100);
    if (frames[100].sched != frames[100].release_time) begin
      $display("ERROR: record case expected X at S = R seen S - R = %0d ns",
               64'((frames[100].sched - frames[100].release_time) >> 16));
      errors++;
    end
    // Y, 10 us below the boundary, 11 us after the boundary in schedule time
    while (earlier(sched_time, boundary + ns80(11000))) @(posedge clk);
    send(longint'((boundary >> 16) - (local_now() >> 16)) - 10000, 101);
    if (frames[101].fate != FateLate) begin
      $display("ERROR: record case expected Y late seen fate %0d", frames[101].fate);
      errors++;
    end
    drain();
    // Let the record retire, then a third backward step while two records
    // are live
    while (earlier(sched_time, boundary + ns80(115000))) @(posedge clk);
    if (records.size() != 0) begin
      $display("ERROR: record case expected the record retired seen %0d live", records.size());
      errors++;
    end
    for (int step_index = 0; step_index < 3; step_index++) begin
      // Each round raises the largest admitted R above the last boundary
      for (int i = 0; i < 20; i++) begin
        send(longint'($urandom_range(20000, 0)) + 85000 + 40000 * step_index);
        idle(3);
      end
      backward_step(20000);
    end
    if (!floor_valid) begin
      $display("ERROR: record case expected a floor after the third step seen none");
      errors++;
    end
    for (int i = 0; i < 120; i++) begin
      send(longint'($urandom_range(150000, 0)) - 50000);
      idle(3);
    end
  endtask

  // A frame just accepted must have the given fate, and S - R = offset when held
  function automatic void expect_fate(int head, fate_e fate, logic [79:0] offset, string what);
    if (!frames.exists(head) || frames[head].fate != fate) begin
      $display("ERROR: %s expected fate %s seen %s", what, fate.name(), frames.exists(head
               ) ? frames[head].fate.name() : "none");
      errors++;
    end else if (fate == FateHeld && frames[head].sched - frames[head].release_time != offset) begin
      $display("ERROR: %s expected S - R = %0d ns seen %0d ns", what, 64'(offset >> 16),
               64'((frames[head].sched - frames[head].release_time) >> 16));
      errors++;
    end
  endfunction

  // Three backward steps of 20 us while two records are live. The oldest
  // record becomes the floor, which retires before the record above it,
  // then the two records retire in turn.
  task automatic test_floor_record();
    logic [79:0] boundary  [3];
    logic [79:0] step_size;
    logic [79:0] tolerance;
    logic [79:0] target;
    step_size          = ns80(20000);
    cfg.late_tolerance = 10000;
    cfg.max_hold       = 250000;
    tolerance          = ns80(cfg.late_tolerance);
    check_records      = 1'b1;

    for (int k = 0; k < 3; k++) begin
      // Raise the largest R to 10 us above the last boundary
      target = (k == 0) ? local_now() + ns80(80000) : boundary[k-1] + ns80(10000);
      for (int i = 7; i >= 0; i--) begin
        send_release(target - ns80(1000 * i));
        expect_fate(last_head, FateHeld, step_size * k, $sformatf("frame before step %0d", k + 1));
        idle(3);
      end
      boundary[k] = target;
      backward_step(20000);

      // Under each boundary the offset before that step, above them the new one
      for (int j = 0; j <= k; j++) begin
        send_release(boundary[j] - ns80(2000));
        if (k == 2 && j == 0) begin
          expect_fate(last_head, FateLate, '0, "frame under the floor");
        end else begin
          expect_fate(last_head, FateHeld, step_size * j, $sformatf(
                      "frame under boundary %0d after step %0d", j + 1, k + 1));
        end
        idle(3);
      end
      send_release(boundary[k] + ns80(2000));
      expect_fate(last_head, FateHeld, step_size * (k + 1), $sformatf(
                  "frame above every boundary after step %0d", k + 1));
      idle(3);
    end

    if (!floor_valid || floor_record.boundary != boundary[0] ||
        floor_record.retire_time != boundary[0] + step_size + tolerance) begin
      $display("ERROR: floor expected boundary %h retiring at %h seen valid %0d, %h, %h",
               boundary[0], boundary[0] + step_size + tolerance, floor_valid,
               floor_record.boundary, floor_record.retire_time);
      errors++;
    end

    // The floor retires 30 us before the record above it, then the records go
    while (floor_valid || records.size() != 0) begin
      send(longint'($urandom_range(200000, 1000)));
      idle($urandom_range(40, 10));
    end
    send_release(boundary[0] - ns80(2000));
    expect_fate(last_head, FateLate, '0, "frame under the retired floor");
  endtask

  // Heads of the frames held now
  function automatic void snapshot_held(ref int held[$]);
    held.delete();
    foreach (frames[h]) if (frames[h].fate == FateHeld) held.push_back(h);
  endfunction

  // Every frame of the snapshot must leave within the bound
  task automatic expect_gone(ref int held[$], input int bound, input string what);
    int guard;
    bit left;
    guard = 0;
    left  = 1'b1;
    while (left && guard <= bound) begin
      left = 1'b0;
      foreach (held[i]) if (frames.exists(held[i])) left = 1'b1;
      if (left) begin
        @(posedge clk);
        guard++;
      end
    end
    if (left) begin
      $display("ERROR: %s expected every held frame gone within %0d cycles seen some held", what,
               bound);
      errors++;
    end else begin
      $display("hold %s: %0d frames held across the steps, the last left %0d cycles after them",
               what, held.size(), guard);
    end
  endtask

  // Two forward steps of 1.5 turns, the second written during the sweep of
  // the first, so that it waits in tbase. The frames judged between them
  // are queued in the sweep, and X and Y, whose S lies more than a turn past
  // the restart slot, wait in admission until the loader has caught up. All
  // of them must leave in S order. max_hold is near its limit to give X and
  // Y that S.
  task automatic test_turn_steps_order();
    longint unsigned turn_and_half;
    turn_and_half      = 64'(NumSlots) * 384;
    cfg.slot_limit     = 4'd8;
    cfg.late_tolerance = 20000;
    cfg.max_hold       = 503000;
    step_window        = 40000;

    for (int i = 0; i < 40; i++) begin
      send(longint'($urandom_range(100000, 2000)));
      idle(3);
    end
    forward_step(turn_and_half);
    for (int i = 0; i < 200; i++) begin
      send(longint'($urandom_range(400000, 2000)));
      idle(14);
    end
    send(501500);
    send(500500);
    forward_step(turn_and_half, 0);
    for (int i = 0; i < 200; i++) begin
      send(longint'($urandom_range(300000, 30000)));
      idle(14);
    end
  endtask

  // A step of 1.5 turns, then five steps of 0.9 turns written 100 cycles
  // apart during its sweep. tbase applies them one at a time, and every
  // frame held before them must leave in S order.
  task automatic test_small_steps();
    longint unsigned most_of_turn;
    int              held         [$];
    int              target;
    most_of_turn   = 64'(NumSlots) * 230;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;

    for (int i = 0; i < 40; i++) begin
      send(longint'($urandom_range(100000, 2000)));
      idle(3);
    end
    snapshot_held(held);
    forward_step(64'(NumSlots) * 384);
    target = steps_applied + 5;
    for (int k = 0; k < 5; k++) begin
      idle(100);
      step_requests.push_back(ns80(most_of_turn));
    end
    apply_steps(target, 0);
    expect_gone(held, 30000, "five steps of 0.9 turns written during a sweep");
    test_random(100);
  endtask

  // Steps of 0.95, 1.95, 0.95 and 0.95 turns written at once, each applied
  // as soon as the unit is ready. The first comes as the last frame judged
  // before it enters stage H.
  task automatic test_ahead_steps();
    longint unsigned        turn;
    logic            [79:0] sizes[$];
    int                     held [$];
    turn           = 64'(NumSlots) * 256;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;

    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 40; i++) begin
        send(longint'($urandom_range(200000, 2000)));
        idle(3);
      end
      idle(20);
      send(longint'($urandom_range(100000, 20000)));
      snapshot_held(held);
      sizes = '{
          ns80(turn * 95 / 100),
          ns80(turn * 195 / 100),
          ns80(turn * 95 / 100),
          ns80(turn * 95 / 100)
      };
      step_train(sizes);
      expect_gone(held, 30000, $sformatf("round %0d of steps of 0.95, 1.95, 0.95, 0.95 turns", round
                  ));
      test_random(100);
    end
  endtask

  // Ten steps of one to two turns with frames held. In the first half every
  // step is written at once, in the second frames arrive between the steps.
  task automatic test_turn_run();
    longint unsigned        turn;
    logic            [79:0] sizes[$];
    int                     held [$];
    turn           = 64'(NumSlots) * 256;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;

    for (int i = 0; i < 60; i++) begin
      send(longint'($urandom_range(250000, 2000)));
      idle(3);
    end
    snapshot_held(held);
    sizes.delete();
    for (int k = 0; k < 5; k++) sizes.push_back(ns80(turn + turn * $urandom_range(90) / 100));
    step_train(sizes);
    expect_gone(held, 30000, "five turn steps written at once");

    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < 40; i++) begin
        send(longint'($urandom_range(250000, 2000)));
        idle(3);
      end
      forward_step(turn + turn * $urandom_range(90) / 100, 0);
    end
    test_random(100);
  endtask

  // A step of +400 us, then frames during the walk of the skipped slots,
  // most of them with S more than a turn ahead of the loader. Those wait in
  // admission until the walk has moved on.
  task automatic test_step_400us();
    int far_in_walk;
    cfg.slot_limit = 4'd8;
    step_window    = 20000;
    far_in_walk    = 0;

    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 80; i++) begin
        send(longint'($urandom_range(250000, 2000)));
        idle(3);
      end
      forward_step(400000);
      for (int i = 0; i < 150; i++) begin
        longint delta;
        delta = ($urandom_range(3) == 0) ? longint'($urandom_range(100000, 2000)) :
            longint'($urandom_range(255000, 130000));
        if (delta > 124288 && dut.u_list.lag_behind && dut.u_list.lag > 16'd100) far_in_walk++;
        send(delta);
        idle(3);
      end
      drain();
    end
    if (far_in_walk == 0) begin
      $display(
          "ERROR: 400 us step expected frames a turn ahead of the loader in the walk seen none");
      errors++;
    end
    $display("hold step_400us: %0d frames a turn or more ahead of the loader sent during walks",
             far_in_walk);
  endtask

  // A step of 2 ms with frames held, and a frame every 10 cycles from the
  // step event until the unit is ready again. The sweep and drain release
  // without the due test, and no frame sent after the step may leave early.
  task automatic test_giant_traffic();
    int sent_in_sweep;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;
    sent_in_sweep  = 0;

    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 60; i++) begin
        send(longint'($urandom_range(250000, 2000)));
        idle(3);
      end
      forward_step(2000000);
      while (!hold_ready) begin
        send(longint'($urandom_range(60000, 1000)));
        sent_in_sweep++;
        idle(9);
      end
      test_random(100);
    end
    $display("hold giant_traffic: %0d frames sent between the step events and ready",
             sent_in_sweep);
  endtask

  // The test reaches its case only if the unit is in the given phase when
  // the steps are written
  function automatic bit in_phase(string phase);
    case (phase)
      "sweep": return dut.u_list.flush_q;
      "queue": return !dut.u_list.flush_q && dut.u_list.queue_count_q != 0;
      "drain": return dut.u_list.drain_q;
      default: return 1'b0;
    endcase
  endfunction

  // Three steps of 0.33 turns written during the sweep after a step of 1.5
  // turns, during its queue, or during the drain after a step of three
  // turns. They wait in tbase until the unit is ready, and every frame held
  // before them must leave once and in S order.
  task automatic test_pending(string phase);
    longint unsigned turn;
    longint unsigned reach;
    int              guard;
    int              held   [$];
    int              target;
    turn           = 64'(NumSlots) * 256;
    reach          = 200000;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;
    if (phase == "drain") begin
      // Frames in the slots that the sweep reaches last stay in the sorter
      cfg.max_hold = 500000;
      reach        = 480000;
      idle(20);
    end

    for (int i = 0; i < 80; i++) begin
      send(longint'($urandom_range(reach, 2000)));
      idle(3);
    end

    if (phase == "drain") begin
      for (int i = 0; i < 10; i++) begin
        send(longint'($urandom_range(498000, 487000)));
        idle(3);
      end
      forward_step(turn * 3);
      while (!dut.u_list.flush_q || dut.u_list.flush_left_q > 150) @(posedge clk);
      ready_percent = 0;
      guard = 0;
      while (!dut.u_list.drain_q && guard < 200000) begin
        @(posedge clk);
        guard++;
      end
    end else begin
      forward_step(turn * 3 / 2);
      if (phase == "queue") begin
        // Frames judged in the sweep fill its queue
        while (!dut.u_list.flush_q) @(posedge clk);
        idle(100);
        while (dut.u_list.flush_left_q > 200) begin
          send(longint'($urandom_range(200000, 30000)));
          idle(10);
        end
        while (dut.u_list.flush_q) @(posedge clk);
        idle(20);
      end else begin
        idle(300);
      end
    end

    if (!in_phase(phase)) begin
      $display("ERROR: steps expected to be written in the %s seen it over", phase);
      errors++;
    end
    snapshot_held(held);
    target = steps_applied + 3;
    for (int k = 0; k < 3; k++) begin
      step_requests.push_back(ns80(turn * 33 / 100));
      idle(5);
    end
    if (steps_applied != target - 3) begin
      $display("ERROR: steps written in the %s expected to wait seen %0d applied", phase,
               steps_applied - target + 3);
      errors++;
    end
    ready_percent = 100;
    apply_steps(target, 0);
    expect_gone(held, 30000, $sformatf("three steps of 0.33 turns written in the %s", phase));
    test_random(100);
  endtask

  // Traffic with every policy, then bursts of forward steps of under a turn
  // and backward steps, written at random gaps, the first during a sweep.
  // Frames are judged only between the bursts, so the model and the unit
  // judge them alike.
  task automatic test_sub_mixed();
    longint unsigned turn;
    int              target;
    turn           = 64'(NumSlots) * 256;
    cfg.slot_limit = 4'd8;
    step_window    = 60000;
    check_records  = 1'b1;
    for (int round = 0; round < 4; round++) begin
      test_random(150);
      if (round % 2 == 0) forward_step(turn * 3 / 2);
      quiet(40);
      target = steps_applied + 6;
      for (int k = 0; k < 6; k++) begin
        idle($urandom_range(300, 5));
        if ($urandom_range(1) == 0) begin
          step_requests.push_back(ns80(longint'($urandom_range(int'(turn / 2), int'(turn / 20)))));
        end else begin
          step_requests.push_back(-ns80(longint'($urandom_range(100000, 10000))));
        end
      end
      apply_steps(target, 0);
      idle(10);
    end
  endtask

  // Reset in mid-traffic, then a frame offered in the first cycle of
  // init_done. Frames held at the reset are lost with the unit's state.
  task automatic test_reset();
    test_random(300);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 40; i++) begin
        send(pick_delta(0, 0));
      end
      rst_n = 1'b0;
      idle(3);
      frames.delete();
      records.delete();
      slot_count.delete();
      expect_drops.delete();
      seen_drops.delete();
      pulse_queue.delete();
      handshakes.delete();
      foreach (head_busy[i]) head_busy[i] = 0;
      floor_valid = 1'b0;
      max_valid = 1'b0;
      max_new = 1'b0;
      model_offset = sched_offset;
      expect_late_releases = 0;
      seen_late_releases = 0;
      rst_n = 1'b1;
      fork
        send(3000);
        begin
          while (!init_done) @(posedge clk);
          if (!in_valid) begin
            $display("ERROR: reset expected a frame offered at init_done seen none");
            errors++;
          end
        end
      join
      test_random(300);
    end
  endtask

  // Model counterexamples
  task automatic test_counterexamples();
    cfg.slot_limit = 4'd8;
    // Two frames of one slot listed in reverse S order, walked when due
    for (int round = 0; round < 20; round++) begin
      longint base;
      base = 6000 + $urandom_range(2000);
      send(base + 200);
      send(base + 10);
      idle(30);
      forward_step(64'(base + 1000));
      idle(300);
    end
    // A giant step with frames held and in the admission pipeline
    for (int i = 0; i < 30; i++) begin
      send(longint'($urandom_range(100000, 1000)));
      idle(2);
    end
    fork
      begin
        send(longint'($urandom_range(100000, 1000)));
      end
      begin
        idle(20);
        forward_step(64'(NumSlots) * 256 * 3);
      end
    join
    idle(20000);
    // Late frames into slots swept by the walk
    for (int i = 0; i < 20; i++) begin
      send(-longint'($urandom_range(int'(cfg.late_tolerance) - 500, 300)));
      idle(5);
    end
  endtask

  // A forward step of five turns with frames held: every held frame is due,
  // although its key looks a few turns ahead
  task automatic test_giant_step();
    cfg.slot_limit = 4'd8;
    for (int i = 0; i < 31; i++) begin
      send(longint'($urandom_range(100000, 2000)));
      idle(2);
    end
    forward_step(64'(NumSlots) * 256 * 5);
    drain();
    if (walk_drain > int'(GiantDrainBound)) begin
      $display("ERROR: giant step expected the last held frame within %0d cycles seen %0d",
               GiantDrainBound, walk_drain);
      errors++;
    end
    test_random(100);
  endtask

  // A step that lands while frame A waits in the pend register for room in
  // a full sorter (egate stalled) and frame B waits in stage H. Both were
  // judged before the step, get the stale mark, and must leave in S order
  // among the frames held before the step.
  task automatic test_stale_step(longint unsigned step_ns);
    longint unsigned first_slot;
    longint unsigned slot_ns;
    int              head_a;
    int              head_b;
    int              reached;
    cfg.slot_limit = 4'd8;
    step_window    = 20000;
    reached        = 0;

    for (int round = 0; round < 4; round++) begin
      while (!hold_ready) @(posedge clk);

      // Five, eight and seven frames in three slots fill the output FIFO
      // and the sorter once the third is loaded. A goes after them into the
      // third slot, straight to the sorter.
      ready_percent = 0;
      while ((sched_time >> 16) % 256 > 40) @(posedge clk);
      first_slot = 64'(sched_time >> 24) + 3;
      for (int i = 0; i < 5; i++) send_release(ns80(first_slot * 256 + 20 + 25 * i));
      for (int k = 1; k < 3; k++) begin
        for (int i = 0; i < 9 - k; i++) begin
          slot_ns = (first_slot + 64'(k)) * 256 + 20 + 25 * i;
          send_release(ns80(slot_ns));
        end
      end
      while (dut.time_slot != 14'(first_slot + 1) || dut.u_list.lag_behind ||
             dut.u_list.op_q != 3'd1)
      @(posedge clk);
      send_release(ns80((first_slot + 2) * 256 + 240));
      head_a = last_head;
      send(longint'($urandom_range(100000, 20000)));
      head_b = last_head;
      while (!(dut.u_admit.h_valid_q && int'(dut.u_admit.h_frame_q.head) == head_b)) @(posedge clk);
      step_requests.push_back(ns80(step_ns));
      apply_steps(steps_applied + 1, 0);
      idle(2);
      if (dut.u_admit.p_valid_q && int'(dut.u_admit.p_frame_q.head) == head_a &&
          dut.u_admit.p_stale_q)
        reached++;
      idle(200);
      ready_percent = 100;
      drain();
      idle(3000);
    end
    if (reached == 0) begin
      $display("ERROR: stale step expected frame A marked stale in admission seen it in no round");
      errors++;
    end
    $display("hold stale_step: frame A stale in admission at the step in %0d of 4 rounds", reached);
  endtask

  // Two frames of one slot, the first already listed and the second in
  // stage H behind frame C, which waits in the pend register for room in a
  // full sorter. A forward step just over a turn leaves the loader no more
  // than a turn behind, so the loader walks instead of sweeping, and the
  // second frame is admitted stale during the walk. Both must leave once
  // and in S order.
  task automatic test_stale_pair();
    longint unsigned turn;
    longint unsigned first_slot;
    longint unsigned pair_slot;
    longint unsigned slot_ns;
    int              head_first;
    int              head_second;
    int              stale_rounds;
    int              swept_rounds;
    int              guard;
    bit              swept;
    turn           = 64'(NumSlots) * 256;
    cfg.slot_limit = 4'd8;
    step_window    = 20000;
    stale_rounds   = 0;
    swept_rounds   = 0;

    for (int round = 0; round < 4; round++) begin
      while (!hold_ready) @(posedge clk);

      // First frame of the pair, listed six slots ahead
      ready_percent = 0;
      while ((sched_time >> 16) % 256 > 40) @(posedge clk);
      first_slot = 64'(sched_time >> 24) + 3;
      pair_slot  = first_slot + 6;
      send_release(ns80(pair_slot * 256 + 40));
      head_first = last_head;

      // Fill the output FIFO and the sorter, then C and the second frame
      for (int i = 0; i < 5; i++) send_release(ns80(first_slot * 256 + 20 + 25 * i));
      for (int k = 1; k < 3; k++) begin
        for (int i = 0; i < 9 - k; i++) begin
          slot_ns = (first_slot + 64'(k)) * 256 + 20 + 25 * i;
          send_release(ns80(slot_ns));
        end
      end
      while (dut.time_slot != 14'(first_slot + 1) || dut.u_list.lag_behind ||
             dut.u_list.op_q != 3'd1)
      @(posedge clk);
      send_release(ns80((first_slot + 2) * 256 + 240));
      send_release(ns80(pair_slot * 256 + 200));
      head_second = last_head;
      while (!(dut.u_admit.h_valid_q && int'(dut.u_admit.h_frame_q.head) == head_second))
      @(posedge clk);

      // Turn plus 1 to 151 ns, so the loader is 2,047 or 2,048 slots behind
      step_requests.push_back(ns80(turn + 1 + 50 * round));
      apply_steps(steps_applied + 1, 0);
      idle(2);
      if ((dut.u_admit.h_valid_q && int'(dut.u_admit.h_frame_q.head) == head_second &&
           dut.u_admit.h_stale_q) ||
          (dut.u_admit.p_valid_q && int'(dut.u_admit.p_frame_q.head) == head_second &&
           dut.u_admit.p_stale_q))
        stale_rounds++;
      ready_percent = 100;

      // The walk back to schedule time, which must not become a sweep
      swept = 1'b0;
      guard = 0;
      while (!hold_ready && guard < 20000) begin
        if (dut.u_list.flush_q) swept = 1'b1;
        @(posedge clk);
        guard++;
      end
      if (swept) swept_rounds++;
      if (frames.exists(head_first) || frames.exists(head_second)) begin
        $display("ERROR: stale pair in round %0d expected both frames released seen first %0s",
                 round, frames.exists(head_first) ? "held" : "released");
        errors++;
      end
    end
    if (stale_rounds != 4 || swept_rounds != 0) begin
      $display("ERROR: stale pair expected 4 stale rounds and no sweep seen %0d and %0d sweeps",
               stale_rounds, swept_rounds);
      errors++;
    end
    $display("hold stale_pair: second frame stale in admission in %0d of 4 rounds, %0d sweeps",
             stale_rounds, swept_rounds);
  endtask

  // Frames every 10 cycles across forward steps of one and a half and of
  // three turns: admission goes on during the sweeps. Frames admitted in the
  // sweep, the queue and the walk back from the restart slot wait for them.
  task automatic test_sweep_traffic();
    cfg.slot_limit = 4'd8;
    step_window    = 12000;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 1000; i++) begin
        int roll;
        roll = $urandom_range(99);
        if (roll < 5) begin
          send(longint'(cfg.max_hold) + 500 + $urandom_range(20000));
        end else if (roll < 10) begin
          send(-longint'(cfg.late_tolerance) - 500 - $urandom_range(20000));
        end else if (roll < 20) begin
          send(-longint'($urandom_range(int'(cfg.late_tolerance) - 500, 300)));
        end else begin
          send(longint'($urandom_range(40000, 300)));
        end
        idle(9);
      end
      if (round == 0) forward_step(64'(NumSlots) * 384);
      if (round == 1) forward_step(64'(NumSlots) * 256 * 3);
    end
    if (max_stall > int'(StallBound)) begin
      $display("ERROR: seq_hold_ready expected low for at most %0d cycles seen %0d", StallBound,
               max_stall);
      errors++;
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    rst_n                = 1'b0;
    in_valid             = 1'b0;
    in_desc              = '0;
    cycle                = 0;
    step_cycle           = -1;
    walk_drain           = 0;
    longest_hold         = 0;
    step_window          = 8000;
    sent_count           = 0;
    accepted_count       = 0;
    errors               = 0;
    released             = 0;
    max_wait             = 0;
    ready_percent        = 100;
    stall_run            = 0;
    check_records        = 1'b0;
    record_version       = 0;
    record_seen_version  = 0;
    record_change_cycle  = 0;
    record_reported      = 1'b0;
    max_stall            = 0;
    event_countdown      = 0;
    steps_applied        = 0;
    step_hush            = 1'b0;
    ready_wait_start     = -1;
    ready_wait           = 0;
    ready_wait_max       = 0;
    model_offset         = '0;
    max_valid            = 1'b0;
    max_new              = 1'b0;
    floor_valid          = 1'b0;
    expect_late_releases = 0;
    seen_late_releases   = 0;
    foreach (head_busy[i]) head_busy[i] = 0;
    cfg.bridge_delay   = 32'd300000;
    cfg.max_hold       = 32'd260000;
    cfg.late_tolerance = 32'd20000;
    cfg.slot_limit     = 4'd4;
    sched_offset       = '0;
    step               = '0;
    step_busy          = 1'b0;
    sched_time         = ns80(64'd1000000);
    if (test == "wrap") sched_time = ns80(64'hFFFF_FFFF_FFFF_FFFF - 64'd400000);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    idle(10);

    case (test)
      "random": test_random(3000);
      "backpressure": begin
        ready_percent = 15;
        test_random(1500);
        ready_percent = 100;
      end
      "sorter_full": test_sorter_full();
      "forward_step": test_forward_step();
      "backward_step": test_backward_step();
      "record_case": test_record_case();
      "wrap": test_random(1500);
      "counterexamples": test_counterexamples();
      "reset": test_reset();
      "giant_step": test_giant_step();
      "sweep_traffic": test_sweep_traffic();
      "stale_step": test_stale_step(64'(NumSlots) * 256 * 3);
      "stale_lag": test_stale_step(64'(NumSlots) * 384);
      "stale_pair": test_stale_pair();
      "floor_record": test_floor_record();
      "turn_steps_order": test_turn_steps_order();
      "small_steps": test_small_steps();
      "ahead_steps": test_ahead_steps();
      "turn_run": test_turn_run();
      "step_400us": test_step_400us();
      "giant_traffic": test_giant_traffic();
      "pending": begin
        string phase;
        if (!$value$plusargs("phase=%s", phase)) phase = "sweep";
        test_pending(phase);
      end
      "sub_mixed": test_sub_mixed();
      default: begin
        $display("ERROR: test expected a known name seen %s", test);
        errors++;
      end
    endcase
    drain();

    if (frames.size() != 0) begin
      $display("ERROR: frames left expected 0 seen %0d", frames.size());
      errors++;
    end
    foreach (expect_drops[r]) begin
      if (seen_drops[r] != expect_drops[r]) begin
        $display("ERROR: drops %s expected %0d seen %0d", r.name(), expect_drops[r], seen_drops[r]);
        errors++;
      end
    end
    foreach (seen_drops[r]) begin
      if (!expect_drops.exists(r)) begin
        $display("ERROR: drops %s expected 0 seen %0d", r.name(), seen_drops[r]);
        errors++;
      end
    end
    if (seen_late_releases != expect_late_releases) begin
      $display("ERROR: late releases expected %0d seen %0d", expect_late_releases,
               seen_late_releases);
      errors++;
    end
    $display("hold %s: released %0d, too early %0d, late %0d, overflow %0d, late releases %0d",
             test, released, seen_drops[DropTooEarly], seen_drops[DropLate],
             seen_drops[DropOverflow], seen_late_releases);
    $display("hold %s: longest wait from due or admission to egate %0d cycles (bound %0d)", test,
             max_wait, WaitBound);
    $display("hold %s: longest run of seq_hold_ready low %0d cycles", test, max_stall);
    $display("hold %s: longest hold %0d cycles, longest wait from a step event to ready %0d cycles",
             test, longest_hold, ready_wait_max);
    if (step_cycle >= 0)
      $display(
          "hold %s: last frame held across a forward step left %0d cycles after it",
          test,
          walk_drain
      );
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
