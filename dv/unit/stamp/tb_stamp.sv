// Unit testbench of abt_stamp with a behavioural bufm and a radio monitor
module tb_stamp;
  import abt_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int PriorityWindow = 4;
  localparam int BubbleBudget = 4;
  localparam int MaxOutstanding = 96;
  localparam int PoolCells = 128;

  logic clk;
  logic rst_n;
  logic init_done;
  logic commit_valid;
  logic commit_ready;
  abt_desc_t commit_desc;
  logic req_valid;
  logic req_ready;
  logic [CellW-1:0] req_head;
  logic req_discard;
  logic rdesc_valid;
  logic rdesc_ready;
  abt_desc_t rdesc;
  logic beat_valid;
  logic beat_ready;
  abt_beat_t beat;
  logic [DataW-1:0] tdata;
  logic [KeepW-1:0] tkeep;
  logic tlast;
  logic tvalid;
  logic tready;
  logic sent;

  abt_stamp u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .bufm_stamp_commit_valid(commit_valid),
      .bufm_stamp_commit_ready(commit_ready),
      .bufm_stamp_commit_desc (commit_desc),
      .stamp_bufm_req_valid   (req_valid),
      .stamp_bufm_req_ready   (req_ready),
      .stamp_bufm_req_head    (req_head),
      .stamp_bufm_req_discard (req_discard),
      .bufm_stamp_rdesc_valid (rdesc_valid),
      .bufm_stamp_rdesc_ready (rdesc_ready),
      .bufm_stamp_rdesc       (rdesc),
      .bufm_stamp_beat_valid  (beat_valid),
      .bufm_stamp_beat_ready  (beat_ready),
      .bufm_stamp_beat        (beat),
      .m_radio_tdata          (tdata),
      .m_radio_tkeep          (tkeep),
      .m_radio_tlast          (tlast),
      .m_radio_tvalid         (tvalid),
      .m_radio_tready         (tready),
      .stamp_csr_sent         (sent)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // One frame held by the bufm model
  class frame_c;
    int id;
    abt_desc_t desc;
    byte unsigned data[$];
    int commit_cycle;
    int request_cycle;
    int rdesc_delay;
    int beat_delay;
  endclass

  int cycle;
  int errors;
  int next_id;

  // bufm model state
  int free_cells[$];
  frame_c to_commit[$];
  frame_c committed[$];
  frame_c requested[$];
  frame_c rdesc_queue[$];
  frame_c beat_queue[$];
  frame_c expected[$];
  frame_c commit_head;
  int beat_index;
  int bubbles_used;
  bit bubbles_enabled;
  int commit_gap_max;
  int request_ready_percent;
  int tready_percent;
  int last_rdesc_cycle;
  int pool[$];
  int requested_base;

  // Figures
  int frames_seen;
  int frames_checked;
  int sent_pulses;
  int closing_frames;
  int gap_cycles;
  int idle_between;
  int backlog_idle;
  int backlog_beats;
  int backlog_cycles;
  bit backlog_measure;
  int max_class_seen;
  int seq_next[int];

  // Bit-serial CRC-16/CCITT-FALSE
  function automatic logic [15:0] crc16(byte unsigned bytes[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        logic feedback;
        feedback = crc[15] ^ bytes[i][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic void expect_frame(frame_c frame, ref byte unsigned bytes[$]);
    byte unsigned trailer[$];
    logic [15:0] seq;
    logic [15:0] crc;
    int stream;
    stream = int'(frame.desc.stream);
    if (frame.desc.stream == StreamNone) begin
      seq = 0;
    end else begin
      if (!seq_next.exists(stream % 256)) seq_next[stream%256] = 0;
      seq = 16'(seq_next[stream%256]);
      seq_next[stream%256] = (seq_next[stream%256] + 1) % 65536;
    end
    for (int i = 7; i >= 0; i--) trailer.push_back(frame.desc.ingress.ns[8*i+:8]);
    trailer.push_back(frame.desc.ingress.frac[15:8]);
    trailer.push_back(frame.desc.ingress.frac[7:0]);
    trailer.push_back(seq[15:8]);
    trailer.push_back(seq[7:0]);
    trailer.push_back(frame.desc.stream[11:4]);
    trailer.push_back({frame.desc.stream[3:0], 4'd1});
    crc = crc16(trailer);
    trailer.push_back(crc[15:8]);
    trailer.push_back(crc[7:0]);
    bytes = frame.data;
    foreach (trailer[i]) bytes.push_back(trailer[i]);
  endfunction

  // Frame generator
  function automatic frame_c new_frame(int len, int tclass, int stream);
    frame_c frame = new();
    frame.id = next_id++;
    frame.desc = '0;
    frame.desc.len = LenW'(len);
    frame.desc.tclass = ClassW'(tclass);
    frame.desc.stream = StreamW'(stream);
    frame.desc.seq = 16'($urandom);
    frame.desc.ingress = {$urandom, $urandom, 16'($urandom)};
    for (int i = 0; i < len; i++) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 70) return $urandom_range(60, 200);
    if (pick < 95) return $urandom_range(200, 1600);
    if (pick < 99) return $urandom_range(1600, 4000);
    return MaxLenReset;
  endfunction

  function automatic int random_stream();
    int pick = $urandom_range(0, 9);
    if (pick < 3) return 12'hFFF;
    if (pick < 8) return $urandom_range(0, 7);
    return $urandom_range(0, 255);
  endfunction

  task automatic queue_frames(int count);
    repeat (count) begin
      to_commit.push_back(new_frame(random_len(), $urandom_range(0, 7), random_stream()));
    end
  endtask

  int commit_wait;

  // Frames committed and not yet seen on the radio
  function automatic int outstanding();
    return committed.size() + requested.size() + requested_base - frames_seen;
  endfunction

  // Commit side of the bufm model
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 0;
      commit_head = null;
      commit_wait = 0;
    end else begin
      if (commit_valid && commit_ready) begin
        commit_head.commit_cycle = cycle;
        committed.push_back(commit_head);
        commit_head = null;
        commit_valid <= 0;
        commit_wait = $urandom_range(0, commit_gap_max);
      end
      if (commit_head == null && commit_wait > 0) begin
        commit_wait--;
      end else if (commit_head == null && to_commit.size() > 0 && free_cells.size() > 0 &&
                   outstanding() < MaxOutstanding) begin
        commit_head = to_commit.pop_front();
        commit_head.desc.head = CellW'(free_cells.pop_front());
        commit_head.desc.tail = CellW'($urandom);
        commit_valid <= 1;
        commit_desc  <= commit_head.desc;
      end
    end
  end

  // Requests: class order and strict priority
  int request_first_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_ready <= 0;
      request_first_cycle = -1;
    end else begin
      if (req_valid && request_first_cycle < 0) request_first_cycle = cycle;
      if (req_valid && req_ready) begin
        int found;
        found = -1;
        if (req_discard !== 1'b0) begin
          errors++;
          $display("ERROR: request discard expected 0 seen %b", req_discard);
        end
        foreach (committed[i]) begin
          if (committed[i].desc.head == req_head) found = i;
        end
        if (found < 0) begin
          errors++;
          $display("ERROR: request head expected a committed frame seen %0d", req_head);
        end else begin
          frame_c frame;
          frame = committed[found];
          foreach (committed[i]) begin
            if (i < found && committed[i].desc.tclass == frame.desc.tclass) begin
              errors++;
              $display("ERROR: class %0d order expected frame %0d seen %0d", frame.desc.tclass,
                       committed[i].id, frame.id);
            end
            if (committed[i].desc.tclass > frame.desc.tclass &&
                committed[i].commit_cycle <= request_first_cycle - PriorityWindow) begin
              errors++;
              $display("ERROR: priority at cycle %0d expected class %0d seen class %0d", cycle,
                       committed[i].desc.tclass, frame.desc.tclass);
            end
          end
          committed.delete(found);
          frame.request_cycle = cycle;
          frame.rdesc_delay = $urandom_range(2, 6);
          frame.beat_delay = $urandom_range(4, 10);
          requested.push_back(frame);
          rdesc_queue.push_back(frame);
        end
        request_first_cycle = -1;
      end
      req_ready <= ($urandom_range(1, 100) <= request_ready_percent);
    end
  end

  // Descriptor and beats, in request order
  always @(posedge clk) begin
    if (!rst_n) begin
      rdesc_valid <= 0;
      beat_valid  <= 0;
      beat_index = 0;
      bubbles_used = 0;
      last_rdesc_cycle = 0;
    end else begin
      if (rdesc_valid && rdesc_ready) begin
        beat_queue.push_back(rdesc_queue.pop_front());
        rdesc_valid <= 0;
        last_rdesc_cycle = cycle;
      end else if (!rdesc_valid && rdesc_queue.size() > 0 &&
                   cycle >= rdesc_queue[0].request_cycle + rdesc_queue[0].rdesc_delay) begin
        rdesc_valid <= 1;
        rdesc <= rdesc_queue[0].desc;
      end

      if (beat_valid && beat_ready) begin
        beat_index++;
        if (beat_index * 8 >= int'(beat_queue[0].desc.len)) begin
          // The chain is freed after its last read
          free_cells.push_front(int'(beat_queue[0].desc.head));
          expected.push_back(beat_queue.pop_front());
          beat_index   = 0;
          bubbles_used = 0;
        end
      end
      if (beat_valid && !beat_ready) begin
        // Held until taken
      end else if (beat_queue.size() == 0) begin
        beat_valid <= 0;
      end else if (beat_queue.size() > 0 &&
          cycle >= beat_queue[0].request_cycle + beat_queue[0].beat_delay) begin
        if (beat_index > 0 && bubbles_enabled && bubbles_used < BubbleBudget && $urandom_range(
                0, 15
            ) == 0) begin
          bubbles_used++;
          beat_valid <= 0;
        end else begin
          frame_c frame;
          int len;
          abt_beat_t next;
          frame = beat_queue[0];
          len = int'(frame.desc.len);
          next.data = '0;
          next.keep = '0;
          for (int lane = 0; lane < 8; lane++) begin
            if (beat_index * 8 + lane < len) begin
              next.data[8*lane+:8] = frame.data[beat_index*8+lane];
              next.keep[lane] = 1;
            end else begin
              next.data[8*lane+:8] = 8'($urandom);
            end
          end
          next.last = ((beat_index + 1) * 8 >= len);
          beat_valid <= 1;
          beat <= next;
        end
      end else begin
        beat_valid <= 0;
      end
    end
  end

  // Radio monitor
  byte unsigned frame_bytes[$];
  bit in_frame;
  bit first_frame_done;
  logic hold_valid;
  logic [DataW-1:0] hold_data;
  logic [KeepW-1:0] hold_keep;
  logic hold_last;
  int frame_beats;

  task automatic check_frame();
    byte unsigned want[$];
    frame_c frame;
    if (!first_frame_done) begin
      first_frame_done = 1;
      closing_frames++;
      if (frame_bytes.size() != 16 || frame_beats != 2) begin
        errors++;
        $display("ERROR: closing frame expected 16 bytes in 2 beats seen %0d in %0d",
                 frame_bytes.size(), frame_beats);
      end
      foreach (frame_bytes[i]) begin
        if (frame_bytes[i] != 0) begin
          errors++;
          $display("ERROR: closing frame byte %0d expected 00 seen %02x", i, frame_bytes[i]);
        end
      end
      return;
    end
    frames_seen++;
    if (expected.size() == 0) begin
      errors++;
      $display("ERROR: radio frame expected none seen %0d bytes", frame_bytes.size());
      return;
    end
    frame = expected.pop_front();
    expect_frame(frame, want);
    if (int'(frame.desc.tclass) > max_class_seen) max_class_seen = int'(frame.desc.tclass);
    if (want.size() != frame_bytes.size()) begin
      errors++;
      $display("ERROR: frame %0d length expected %0d seen %0d", frame.id, want.size(),
               frame_bytes.size());
      return;
    end
    foreach (want[i]) begin
      if (want[i] != frame_bytes[i]) begin
        errors++;
        if (errors < 30) begin
          $display("ERROR: frame %0d byte %0d of %0d expected %02x seen %02x", frame.id, i,
                   want.size(), want[i], frame_bytes[i]);
        end
        return;
      end
    end
    frames_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 0;
      in_frame = 0;
      hold_valid = 0;
      frame_beats = 0;
    end else begin
      // Stable while stalled
      if (hold_valid &&
          (!tvalid || tdata !== hold_data || tkeep !== hold_keep || tlast !== hold_last)) begin
        errors++;
        $display("ERROR: radio beat changed while stalled at cycle %0d", cycle);
      end
      if (in_frame && !tvalid) begin
        gap_cycles++;
        errors++;
        $display("ERROR: radio gap inside a frame at cycle %0d", cycle);
      end
      if (!in_frame && !tvalid && first_frame_done && backlog_measure) backlog_idle++;
      if (backlog_measure) begin
        backlog_cycles++;
        if (tvalid && tready) backlog_beats++;
      end
      if (sent && !(tvalid && tready && tlast && first_frame_done)) begin
        errors++;
        $display("ERROR: sent pulse expected only at a frame's last beat at cycle %0d", cycle);
      end
      if (sent) sent_pulses++;
      if (tvalid && tready) begin
        frame_beats++;
        if (!tlast && tkeep != 8'hFF) begin
          errors++;
          $display("ERROR: keep inside a frame expected ff seen %02x", tkeep);
        end
        if (tkeep == 0 || ((tkeep + 8'd1) & tkeep) != 0) begin
          errors++;
          $display("ERROR: keep expected contiguous from lane 0 seen %02x", tkeep);
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (tkeep[lane]) frame_bytes.push_back(tdata[8*lane+:8]);
        end
        in_frame = !tlast;
        if (tlast) begin
          check_frame();
          frame_bytes.delete();
          frame_beats = 0;
        end
        hold_valid = 0;
      end else begin
        hold_valid = tvalid;
        hold_data  = tdata;
        hold_keep  = tkeep;
        hold_last  = tlast;
      end
      tready <= ($urandom_range(1, 100) <= tready_percent);
    end
  end

  // Init done within 300 cycles of reset, then stays high
  int since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset = 0;
    end else begin
      cycle++;
      since_reset++;
      if (since_reset > 300 && !init_done) begin
        errors++;
        $display("ERROR: init_done expected 1 seen 0 at cycle %0d", cycle);
      end
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // Reset in mid-traffic. Whatever bufm held is gone with it, and the
  // frame cut on the radio is dropped by the monitor.
  int frames_lost;

  task automatic reset_dut();
    @(posedge clk);
    #3;
    rst_n = 0;
    frames_lost += next_id - frames_seen - to_commit.size();
    committed.delete();
    requested.delete();
    rdesc_queue.delete();
    beat_queue.delete();
    expected.delete();
    seq_next.delete();
    free_cells = pool;
    frame_bytes.delete();
    first_frame_done = 0;
    requested_base   = frames_seen;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  task automatic drain(int limit);
    int guard = 0;
    while ((to_commit.size() > 0 || committed.size() > 0 || outstanding() != 0 ||
            commit_valid) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    repeat (50) @(posedge clk);
  endtask

  initial begin
    int seed;
    int wrap_frames;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    errors = 0;
    frames_lost = 0;
    requested_base = 0;
    cycle = 0;
    next_id = 0;
    bubbles_enabled = 1;
    commit_gap_max = 14;
    request_ready_percent = 80;
    tready_percent = 70;
    max_class_seen = 0;
    // A small pool, reused last-freed first, makes stale links show up
    for (int i = 0; i < Cells; i++) free_cells.push_back(i);
    free_cells.shuffle();
    free_cells = free_cells[0:PoolCells-1];
    pool = free_cells;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    // Closing frame comes first, before any traffic
    repeat (400) @(posedge clk);
    if (closing_frames != 1) begin
      errors++;
      $display("ERROR: closing frames after start expected 1 seen %0d", closing_frames);
    end

    // Sequence wrap: one stream past 2^16 frames, short frames at full rate
    if ($value$plusargs("wrap=%d", wrap_frames)) begin
      tready_percent = 100;
      request_ready_percent = 100;
      bubbles_enabled = 0;
      commit_gap_max = 0;
      for (int i = 0; i < wrap_frames; i++) begin
        to_commit.push_back(new_frame(60 + i % 8, 3, 5));
        while (to_commit.size() > 64) @(posedge clk);
      end
      drain(1_000_000);
      $display("figures: wrap frames %0d checked %0d, next number of stream 5 %0d", frames_seen,
               frames_checked, seq_next[5]);
      if (frames_checked != next_id || seq_next[5] != wrap_frames % 65536) begin
        errors++;
        $display("ERROR: wrap run expected %0d frames seen %0d", next_id, frames_checked);
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("ERROR: %0d mismatches", errors);
      $finish;
    end

    // Mixed traffic, random backpressure
    queue_frames(1500);
    drain(1_000_000);
    $display("phase mixed done at cycle %0d, frames %0d", cycle, frames_seen);

    // Low duty on the radio
    tready_percent = 15;
    request_ready_percent = 40;
    commit_gap_max = 4;
    queue_frames(300);
    drain(1_000_000);
    $display("phase low duty done at cycle %0d, frames %0d", cycle, frames_seen);

    // Backlog released at full rate: frames leave back to back
    tready_percent = 0;
    bubbles_enabled = 0;
    request_ready_percent = 100;
    commit_gap_max = 0;
    for (int i = 0; i < 60; i++) begin
      to_commit.push_back(new_frame($urandom_range(60, 300), i % 8, random_stream()));
    end
    repeat (2000) @(posedge clk);
    tready_percent = 100;
    @(posedge clk);
    while (!tvalid) @(posedge clk);
    backlog_measure = 1;
    while (frames_seen != next_id) @(posedge clk);
    backlog_measure = 0;
    $display("backlog: %0d beats in %0d cycles, %0d idle cycles between frames", backlog_beats,
             backlog_cycles, backlog_idle);
    if (backlog_idle != 0) begin
      errors++;
      $display("ERROR: idle cycles between queued frames expected 0 seen %0d", backlog_idle);
    end
    drain(100_000);

    // Latency from commit to first radio beat on an idle port
    begin
      int latency_min;
      int latency_max;
      int start;
      latency_min = 1 << 30;
      latency_max = 0;
      tready_percent = 100;
      request_ready_percent = 100;
      for (int i = 0; i < 20; i++) begin
        to_commit.push_back(new_frame($urandom_range(60, 200), $urandom_range(0, 7), random_stream()
                            ));
        while (!(commit_valid && commit_ready)) @(posedge clk);
        start = cycle;
        while (!(tvalid && tready)) @(posedge clk);
        if (cycle - start < latency_min) latency_min = cycle - start;
        if (cycle - start > latency_max) latency_max = cycle - start;
        drain(10_000);
      end
      $display("latency commit to first radio beat: %0d to %0d cycles (bufm model adds 4 to 10)",
               latency_min, latency_max);
    end

    // Reset while frames flow, then traffic from the first cycle after it
    tready_percent = 60;
    commit_gap_max = 2;
    queue_frames(200);
    repeat (3000) @(posedge clk);
    reset_dut();
    if (commit_ready !== 1'b0 || tvalid !== 1'b0) begin
      errors++;
      $display("ERROR: ports after reset expected idle seen commit_ready %b tvalid %b",
               commit_ready, tvalid);
    end
    drain(1_000_000);
    $display("phase reset done at cycle %0d, frames %0d, lost %0d", cycle, frames_seen,
             frames_lost);

    // Full rate with bubbles
    bubbles_enabled = 1;
    request_ready_percent = 90;
    commit_gap_max = 10;
    queue_frames(500);
    drain(1_000_000);

    $display("figures: frames %0d checked %0d, lost to reset %0d, sent pulses %0d", frames_seen,
             frames_checked, frames_lost, sent_pulses);
    $display("figures: gaps %0d, highest class %0d, cycles %0d", gap_cycles, max_class_seen, cycle);
    if (frames_checked + frames_lost != next_id || frames_seen + frames_lost != next_id ||
        sent_pulses != frames_seen || closing_frames != 2 || frames_lost == 0) begin
      errors++;
      $display(
          "ERROR: frames out expected %0d seen %0d checked %0d lost %0d pulses %0d closing %0d",
          next_id, frames_seen, frames_checked, frames_lost, sent_pulses, closing_frames);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d mismatches", errors);
    $finish;
  end

endmodule
