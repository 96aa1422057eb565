// Unit testbench of abt_egate

module tb_egate;
  import abt_pkg::*;

  // Test knobs
  string       test_name;
  int unsigned seed;
  longint      max_cycles;

  // Clock and reset
  logic        clk;
  logic        rst_n = 1'b0;
  longint      cyc = 0;

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  // ------------------------------------------------------------------
  // Time base model
  // ------------------------------------------------------------------
  localparam logic [39:0] IncrNominal = 40'h2_C71C_71C7;  // 2.7778 ns

  logic      [95:0] time_acc_q;  // 64 ns + 32 fraction bits
  logic      [95:0] sched_off_q;  // sum of backward steps
  logic      [39:0] incr_q;
  logic             wobble;
  int               step_requests = 0;
  int               steps_done = 0;
  logic      [79:0] step_size;
  int               time_loads = 0;
  int               time_loads_done = 0;
  logic      [63:0] time_load_ns;
  abt_time_t        local_time;
  abt_time_t        sched_time;
  abt_step_t        step;
  logic      [95:0] sched_acc;

  assign sched_acc  = time_acc_q + sched_off_q;
  assign local_time = {time_acc_q[95:32], time_acc_q[31:16]};
  assign sched_time = {sched_acc[95:32], sched_acc[31:16]};

  // A step waits for egate_tbase_ready, then tbase_step_busy is high from
  // the clock after the commit up to the clock of the event, which comes
  // step_latency clocks after the commit with the time change
  int               step_latency = 3;
  logic             step_busy = 1'b0;
  int               step_count;
  bit               step_aimed = 1'b0;
  logic      [95:0] step_target;
  logic             egate_ready;

  always @(posedge clk) begin
    logic [95:0] step96;
    logic [39:0] next_incr;
    step96 = {{16{step_size[79]}}, step_size} << 16;
    if (step_aimed) begin
      step96 = step_target - time_acc_q;
    end
    next_incr = wobble ? IncrNominal + 40'($urandom_range(0, 32'h1000_0000)) - 40'h0800_0000 :
        IncrNominal;
    incr_q <= next_incr;
    step.valid <= 1'b0;
    step.size <= 80'($signed(step96) >>> 16);

    // Handshake
    if (!step_busy && (step_requests != steps_done) && egate_ready && rst_n) begin
      step_busy  <= 1'b1;
      step_count <= step_latency;
    end else if (step_busy) begin
      step_count <= step_count - 1;
      if (step_count == 0) step_busy <= 1'b0;
    end

    if (time_loads != time_loads_done) begin
      time_acc_q      <= {time_load_ns, 32'd0};
      sched_off_q     <= '0;
      time_loads_done <= time_loads;
    end else if (step_busy && step_count == 1) begin
      step_cyc   <= cyc;
      time_acc_q <= time_acc_q + {56'd0, incr_q} + step96;
      if (step96[95]) begin
        sched_off_q <= sched_off_q - step96;
      end
      step.valid <= 1'b1;
      steps_done <= steps_done + 1;
    end else begin
      time_acc_q <= time_acc_q + {56'd0, incr_q};
    end
  end

  // Last clock a realignment set the cycle start, and last clock a switch
  // instant became known
  longint realign_cyc = -1;
  longint instant_cyc = -1;
  logic   instant_known_was = 1'b0;

  always @(posedge clk) begin
    if (u_dut.u_gcl.realign_done) realign_cyc <= cyc;
    if (u_dut.u_gcl.u_switch.switch_known_q && !instant_known_was) instant_cyc <= cyc;
    instant_known_was <= u_dut.u_gcl.u_switch.switch_known_q;
  end

  // Accumulator of the last 1,024 clocks, as seen at each edge
  logic [95:0] acc_ring[1024];
  longint      step_cyc = -1;

  always @(posedge clk) acc_ring[cyc%1024] <= time_acc_q;

  task automatic set_time(input longint unsigned ns);
    time_load_ns = ns;
    time_loads++;
    @(posedge clk);
    @(posedge clk);
  endtask

  longint last_step_cyc = -1000000;

  // Returns in the clock after the step is applied, with the clocks it
  // waited from the request
  longint step_held;

  task automatic do_step(input longint signed ns);
    longint asked = cyc;
    step_size = 80'(ns) << 16;
    step_aimed = 1'b0;
    step_requests++;
    @(posedge clk);
    while (steps_done != step_requests) @(posedge clk);
    last_step_cyc = cyc;
    step_held = cyc - asked;
    @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------
  logic            [         31:0] csr_egate_latency;
  abt_qbv_ctl_t                    qbv_ctl;
  logic                            read_bank;
  logic            [QbvIndexW-1:0] read_index;
  abt_gate_entry_t                 qbv_entry;
  abt_qbv_status_t                 qbv_status;
  logic                            qbv_switched;
  logic                            init_done;
  logic                            seq_valid;
  logic                            seq_ready;
  abt_desc_t                       seq_desc;
  logic                            hold_valid;
  logic                            hold_ready;
  abt_desc_t                       hold_desc;
  abt_time_t                       hold_sched;
  logic                            req_valid;
  logic                            req_ready;
  logic            [    CellW-1:0] req_head;
  logic                            req_discard;
  logic                            rdesc_valid;
  logic                            rdesc_ready;
  abt_desc_t                       rdesc;
  logic                            beat_valid;
  logic                            beat_ready;
  abt_beat_t                       beat;
  logic            [    DataW-1:0] eth_tdata;
  logic            [    KeepW-1:0] eth_tkeep;
  logic                            eth_tlast;
  logic                            eth_tvalid;
  logic            [          0:0] eth_tuser;
  logic                            eth_tready;
  logic                            sent;
  logic                            drop_valid;
  abt_drop_e                       drop_reason;

  abt_egate u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .csr_egate_latency     (csr_egate_latency),
      .csr_qbv_ctl           (qbv_ctl),
      .csr_qbv_read_bank     (read_bank),
      .csr_qbv_read_index    (read_index),
      .egate_csr_qbv_entry   (qbv_entry),
      .egate_csr_qbv_status  (qbv_status),
      .egate_csr_qbv_switched(qbv_switched),
      .tbase_local_time      (local_time),
      .tbase_sched_time      (sched_time),
      .tbase_step            (step),
      .tbase_step_busy       (step_busy),
      .egate_tbase_ready     (egate_ready),
      .seq_egate_valid       (seq_valid),
      .seq_egate_ready       (seq_ready),
      .seq_egate_desc        (seq_desc),
      .hold_egate_valid      (hold_valid),
      .hold_egate_ready      (hold_ready),
      .hold_egate_desc       (hold_desc),
      .hold_egate_sched      (hold_sched),
      .egate_bufm_req_valid  (req_valid),
      .egate_bufm_req_ready  (req_ready),
      .egate_bufm_req_head   (req_head),
      .egate_bufm_req_discard(req_discard),
      .bufm_egate_rdesc_valid(rdesc_valid),
      .bufm_egate_rdesc_ready(rdesc_ready),
      .bufm_egate_rdesc      (rdesc),
      .bufm_egate_beat_valid (beat_valid),
      .bufm_egate_beat_ready (beat_ready),
      .bufm_egate_beat       (beat),
      .m_eth_tdata           (eth_tdata),
      .m_eth_tkeep           (eth_tkeep),
      .m_eth_tlast           (eth_tlast),
      .m_eth_tvalid          (eth_tvalid),
      .m_eth_tuser           (eth_tuser),
      .m_eth_tready          (eth_tready),
      .egate_csr_sent        (sent),
      .egate_csr_drop_valid  (drop_valid),
      .egate_csr_drop_reason (drop_reason)
  );

  // ------------------------------------------------------------------
  // Frames
  // ------------------------------------------------------------------
  int errors;

  class frame_c;
    int           id;
    byte unsigned bytes                                                 [$];
    abt_desc_t    desc;  // as bufm reads it
    bit           gated;
    abt_time_t    sched;
    longint       handover_ns;
    bit           expect_drop;
    // Filled on the way
    longint       due_cyc;
    longint       start_cyc;
    longint       end_cyc;
    longint       left12_cyc;  // handshake that leaves 12 beats to send
    longint       offer_cyc;  // first cycle its first beat was offered
    longint       req_cyc;  // cycle it was requested from bufm
    longint       raise_cyc;  // first clock of its request
    abt_time_t    start_local;
    bit           done;
  endclass

  frame_c frames          [int];
  int     outstanding = 0;
  int     gated_pending   [$];
  int     next_id;
  int     free_cells      [$];
  int     cell_owner      [int];

  function automatic abt_time_t rand_time();
    abt_time_t t;
    t.ns   = {$urandom(), $urandom()};
    t.frac = 16'($urandom());
    return t;
  endfunction

  // Build a frame; the id sits in its last four bytes
  function automatic frame_c make_frame(int len, int tclass, bit sync, bit vlan);
    frame_c f = new();
    int     cell_id;
    int     ptp;
    f.id = next_id++;
    for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom()));
    if (vlan) begin
      f.bytes[12] = 8'h81;
      f.bytes[13] = 8'h00;
      f.bytes[14] = 8'(tclass << 5);
      ptp = 18;
    end else begin
      ptp = 14;
    end
    f.bytes[ptp-2] = sync ? 8'h88 : 8'h08;
    f.bytes[ptp-1] = sync ? 8'hF7 : 8'h00;
    if (sync) f.bytes[ptp] = 8'h10;  // transportSpecific 1, messageType Sync
    for (int k = 0; k < 4; k++) f.bytes[len-4+k] = 8'(f.id >> (24 - 8 * k));
    cell_id = free_cells[$urandom_range(0, free_cells.size()-1)];
    foreach (free_cells[i])
    if (free_cells[i] == cell_id) begin
      free_cells.delete(i);
      break;
    end
    cell_owner[cell_id] = f.id;
    f.desc              = '0;
    f.desc.head         = CellW'(cell_id);
    f.desc.tail         = CellW'($urandom());
    f.desc.len          = LenW'(len);
    f.desc.tclass       = ClassW'(tclass);
    f.desc.stream       = StreamW'($urandom());
    f.desc.seq          = SeqW'($urandom());
    f.desc.flags.sync   = sync;
    f.desc.flags.vlan   = vlan;
    f.desc.ingress      = rand_time();
    frames[f.id]        = f;
    outstanding++;
    return f;
  endfunction

  // Descriptor as seq or hold hands it over: only head, tail, len, class
  // and flags are reliable, the rest is scrambled on purpose
  function automatic abt_desc_t feed_desc(frame_c f);
    abt_desc_t d = f.desc;
    d.stream  = StreamW'($urandom());
    d.seq     = SeqW'($urandom());
    d.ingress = rand_time();
    return d;
  endfunction

  function automatic void release_cell(frame_c f);
    cell_owner.delete(int'(f.desc.head));
    free_cells.push_back(int'(f.desc.head));
  endfunction

  // ------------------------------------------------------------------
  // seq and hold feeders
  // ------------------------------------------------------------------
  int seq_queue[$];
  int hold_queue[$];
  int feed_gap_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
    end else begin
      int n;
      n = (seq_valid && seq_ready) ? 1 : 0;
      if (n == 1) void'(seq_queue.pop_front());
      if ((seq_valid && !seq_ready)) begin
        // hold the offer
      end else if (seq_queue.size() > 0 && ($urandom_range(0, 99) >= feed_gap_pct)) begin
        seq_valid <= 1'b1;
        seq_desc  <= feed_desc(frames[seq_queue[0]]);
      end else begin
        seq_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      if (hold_valid && hold_ready) void'(hold_queue.pop_front());
      if (hold_valid && !hold_ready) begin
        // hold the offer
      end else if (hold_queue.size() > 0 &&
                   (longint'(sched_time.ns) >= frames[hold_queue[0]].handover_ns)) begin
        hold_valid <= 1'b1;
        hold_desc  <= feed_desc(frames[hold_queue[0]]);
        hold_sched <= frames[hold_queue[0]].sched;
      end else begin
        hold_valid <= 1'b0;
      end
    end
  end

  task automatic send_seq(frame_c f);
    seq_queue.push_back(f.id);
  endtask

  // Hand a frame to hold's port some time before its S
  task automatic send_hold(frame_c f, longint unsigned s_ns, int lead_ns);
    f.gated       = 1'b1;
    f.sched.ns    = s_ns;
    f.sched.frac  = 16'($urandom());
    f.handover_ns = longint'(s_ns) - lead_ns;
    f.due_cyc     = -1;
    hold_queue.push_back(f.id);
    gated_pending.push_back(f.id);
  endtask

  // ------------------------------------------------------------------
  // Buffer reader model
  // ------------------------------------------------------------------
  typedef struct {
    int     id;
    longint at;
  } bufm_req_t;

  bufm_req_t bufm_reqs           [$];
  int        bufm_state;
  int        bufm_beat;
  int        bufm_lat;
  int        discards_seen;
  int        bufm_ready_pct = 90;
  int        bufm_lat_min = 2;
  int        bufm_lat_max = 8;
  int        requests_seen;
  bit        req_valid_was = 1'b0;
  longint    req_raise_cyc = -1;

  function automatic abt_beat_t beat_of(frame_c f, int n);
    abt_beat_t b;
    int        len = f.bytes.size();
    b.data = '0;
    b.keep = '0;
    for (int lane = 0; lane < 8; lane++) begin
      if (8 * n + lane < len) begin
        b.data[8*lane+:8] = f.bytes[8*n+lane];
        b.keep[lane]      = 1'b1;
      end
    end
    b.last = (8 * n + 8 >= len);
    return b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready   <= 1'b0;
      rdesc_valid <= 1'b0;
      beat_valid  <= 1'b0;
      bufm_state  <= 0;
      bufm_reqs.delete();
      req_valid_was = 1'b0;
    end else begin
      req_ready <= ($urandom_range(1, 100) <= bufm_ready_pct);
      if (req_valid && !req_valid_was) req_raise_cyc = cyc;
      req_valid_was = req_valid && !req_ready;

      if (req_valid && req_ready) begin
        if (!cell_owner.exists(int'(req_head))) begin
          $display("ERROR: request for cell %0d expected a queued frame seen none", req_head);
          errors++;
        end else begin
          frame_c f;
          f = frames[cell_owner[int'(req_head)]];
          requests_seen++;
          if (req_discard) begin
            discards_seen++;
            if (!f.expect_drop) begin
              $display("ERROR: discard of frame %0d expected 0 seen 1", f.id);
              errors++;
            end
            f.done = 1'b1;
            outstanding--;
            release_cell(f);
          end else begin
            // A held frame may be requested at most the lead time before S
            if (f.gated && {f.sched.ns, f.sched.frac} > {sched_time.ns + 64'd160, sched_time.frac})
            begin
              $display("ERROR: frame %0d requested %0d ns before S expected at most 160", f.id,
                       longint'(f.sched.ns - sched_time.ns));
              errors++;
            end
            f.req_cyc   = cyc;
            f.raise_cyc = req_raise_cyc;
            bufm_reqs.push_back('{id: f.id, at: cyc});
          end
        end
      end

      unique case (bufm_state)
        0: begin
          if (bufm_reqs.size() > 0) begin
            bufm_lat   = $urandom_range(bufm_lat_min, bufm_lat_max);
            bufm_state = 1;
          end
        end
        1: begin
          if (cyc >= bufm_reqs[0].at + bufm_lat) begin
            rdesc_valid <= 1'b1;
            rdesc       <= frames[bufm_reqs[0].id].desc;
            bufm_state = 2;
          end
        end
        2: begin
          if (rdesc_valid && rdesc_ready) begin
            rdesc_valid <= 1'b0;
            beat_valid  <= 1'b1;
            beat        <= beat_of(frames[bufm_reqs[0].id], 0);
            bufm_beat  = 0;
            bufm_state = 3;
          end
        end
        3: begin
          if (beat_valid && beat_ready) begin
            if (beat.last) begin
              beat_valid <= 1'b0;
              void'(bufm_reqs.pop_front());
              bufm_state = 0;
            end else begin
              bufm_beat++;
              beat <= beat_of(frames[bufm_reqs[0].id], bufm_beat);
            end
          end
        end
        default: bufm_state = 0;
      endcase
    end
  end

  // ------------------------------------------------------------------
  // Independent model of the gate list
  // ------------------------------------------------------------------
  class gate_model_c;
    bit           active;
    longint       ref_start;  // a cycle start
    longint       cycle;
    int           length;
    bit     [7:0] gates                       [64];
    longint       ends                        [64];

    function void load(longint ref_ns, longint cycle_ns, int n, bit [7:0] g[64], longint iv[64]);
      longint start = 0;
      bit     ended = 0;
      active    = 1;
      ref_start = ref_ns;
      cycle     = cycle_ns;
      length    = n;
      for (int i = 0; i < n; i++) begin
        gates[i] = g[i];
        if (ended) begin
          ends[i] = cycle;
        end else if (i == n - 1 || start + iv[i] >= cycle) begin
          ends[i] = cycle;
          ended   = 1;
        end else begin
          ends[i] = start + iv[i];
        end
        start = ends[i];
      end
    endfunction

    function longint cycle_start(longint t);
      longint d = t - ref_start;
      longint q = d / cycle;
      if (d < 0 && q * cycle != d) q = q - 1;
      return ref_start + q * cycle;
    endfunction

    function int entry_at(longint pos);
      for (int i = 0; i < length; i++) if (pos < ends[i]) return i;
      return length - 1;
    endfunction

    function bit [7:0] gates_at(longint t);
      if (!active) return 8'hFF;
      return gates[entry_at(t-cycle_start(t))];
    endfunction

    // Absolute instant the gate of class c next closes, -1 if never
    function longint close_after(longint t, int c);
      longint cs = cycle_start(t);
      int     i = entry_at(t - cs);
      longint start;
      if (!active) return -1;
      if (!gates[i][c]) return t;
      for (int n = 0; n < 2 * length + 2; n++) begin
        if (ends[i] == cycle || i == length - 1) begin
          i  = 0;
          cs = cs + cycle;
        end else begin
          i++;
        end
        start = (i == 0) ? 0 : ends[i-1];
        if (ends[i] > start && !gates[i][c]) return cs + start;
      end
      return -1;
    endfunction
  endclass

  gate_model_c         gate_model;
  longint              gate_check_after;  // local ns before which starts are not checked

  // Once settled, the engine shows the entry that local time was in three
  // clocks earlier, and the close instant of every class open in it. We
  // check only where no entry boundary lies in the last 30 ns.
  bit                  gate_monitor = 1;
  int                  gate_samples = 0;

  always @(posedge clk) begin
    bit     model_on;
    longint t;
    longint cs_new;
    longint cs_old;
    int     i_new;
    int     i_old;
    model_on = 1'b0;
    if (gate_model != null) model_on = gate_model.active;
    // The step edge moves local time before the engine has seen the step
    if (rst_n && gate_monitor && model_on && u_dut.u_gcl.engine_settled && u_dut.u_gcl.active &&
        cyc > step_cyc + 2) begin
      t      = longint'(local_time.ns);
      cs_new = gate_model.cycle_start(t - 6);
      cs_old = gate_model.cycle_start(t - 30);
      i_new  = gate_model.entry_at(t - 6 - cs_new);
      i_old  = gate_model.entry_at(t - 30 - cs_old);
      if (cs_new == cs_old && i_new == i_old) begin
        gate_samples++;
        if (u_dut.u_gcl.u_engine.gates_q != gate_model.gates[i_new]) begin
          $display("ERROR: gates at %0d ns expected %02x (entry %0d) seen %02x", t,
                   gate_model.gates[i_new], i_new, u_dut.u_gcl.u_engine.gates_q);
          errors++;
        end else begin
          for (int c = 0; c < 8; c++) begin
            longint close;
            bit [31:0] seen;
            if (!gate_model.gates[i_new][c]) continue;
            close = gate_model.close_after(t - 6, c);
            // The engine keeps the entry's start and each class's run from it
            seen = u_dut.u_gcl.u_engine.entry_start_q + 32'(u_dut.u_gcl.u_engine.entry_runs_q[c]);
            if (close >= 0 && 32'(close) != seen) begin
              $display("ERROR: class %0d close at %0d ns expected %0d seen %0d", c, t, 32'(close),
                       seen);
              errors++;
              break;
            end
          end
        end
      end
    end
  end

  // Lookups that find the running entry: position, the entry found and the
  // clocks until selection may use it
  longint              find_cyc = -1;
  longint              find_pos;
  int                  find_index;
  bit                  find_waiting = 0;
  longint              find_settle_cyc;
  int                  finds = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_gcl.u_engine.query_valid && !u_dut.u_gcl.u_engine.advance) begin
      find_cyc     <= cyc;
      find_pos     <= longint'(u_dut.u_gcl.u_engine.query_pos);
      find_index   <= -1;
      find_waiting <= 1'b1;
      finds        <= finds + 1;
    end else if (rst_n && find_waiting) begin
      if (u_dut.u_gcl.u_engine.engine_read && find_index < 0) begin
        find_index <= int'(u_dut.u_gcl.u_engine.found_index);
      end
      if (u_dut.u_gcl.engine_settled) begin
        find_settle_cyc <= cyc;
        find_waiting    <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Ethernet egress monitor
  // ------------------------------------------------------------------
  int                  eth_duty;
  bit                  closing_seen = 0;
  int                  closing_count = 0;
  int                  resets = 0;
  byte unsigned        rx_bytes                                                          [$];
  longint              rx_beat_cyc                                                       [$];
  longint              rx_offer_cyc = -1;
  longint              rx_start_cyc;
  abt_time_t           rx_start_local;
  abt_time_t           rx_start_sched;
  int                  sent_order                                                        [$];
  int                  sent_pulses;
  int                  switch_pulses = 0;
  longint              switch_seen_ns;
  longint              switch_seen_cyc;
  int                  drop_pulses;
  int                  frames_out;
  int                  release_hist                                                      [int];
  int                  release_max;
  int                  gate_checked;
  logic         [31:0] latency_now;

  // The MAC takes beats either at random duty or paced like a 10 Gb/s MAC:
  // a beat every 2.3 clocks on average and a 6-clock gap after each frame
  // for preamble and inter-frame gap
  bit                  eth_paced = 0;
  int                  mac_credit;
  int                  mac_gap;

  // Or at exactly 10 Gb/s: 125/36 bytes a clock, with the credit kept in
  // 1/36 byte so that no fraction is lost. The last beat also pays for FCS,
  // preamble and gap (24 bytes). tready is high in the very clock the wire
  // is free, and a ready clock without a beat leaves the wire idle.
  bit                  eth_line = 0;
  int                  line_credit;
  longint              line_idle_cyc[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_tready <= 1'b0;
      mac_credit = 0;
      mac_gap    = 0;
      line_credit = 0;
    end else if (eth_line) begin
      if (eth_tvalid && eth_tready) begin
        line_credit += 125 - 36 * ($countones(eth_tkeep) + (eth_tlast ? 24 : 0));
      end else if (line_credit >= 0) begin
        line_idle_cyc.push_back(cyc);
        line_credit = 0;
      end else begin
        line_credit += 125;
      end
      eth_tready <= (line_credit >= 0);
    end else if (eth_paced) begin
      if (eth_tvalid && eth_tready) begin
        mac_credit -= 1000;
        if (eth_tlast) mac_gap = 6;
      end
      if (mac_gap > 0) mac_gap--;
      else if (mac_credit < 1000) mac_credit += 434;
      eth_tready <= (mac_gap == 0) && (mac_credit >= 1000);
    end else begin
      eth_tready <= ($urandom_range(1, 100) <= eth_duty);
    end
  end


  always @(posedge clk) begin
    if (rst_n && sent) sent_pulses++;
    if (rst_n && qbv_switched) begin
      switch_pulses++;
      switch_seen_ns  = longint'(local_time.ns);
      switch_seen_cyc = cyc;
    end
    if (rst_n && drop_valid) begin
      drop_pulses++;
      if (drop_reason != DropGateWindow) begin
        $display("ERROR: drop reason expected %0d seen %0d", DropGateWindow, drop_reason);
        errors++;
      end
    end
  end

  // The due cycle of every held frame, from the model's schedule time
  task automatic track_due();
    for (int i = gated_pending.size() - 1; i >= 0; i--) begin
      frame_c f;
      f = frames[gated_pending[i]];
      if ({sched_time.ns, sched_time.frac} >= {f.sched.ns, f.sched.frac}) begin
        f.due_cyc = cyc;
        gated_pending.delete(i);
      end
    end
  endtask

  function automatic void check_frame(frame_c f);
    int                  len = f.bytes.size();
    int                  off = f.desc.flags.vlan ? 26 : 22;
    logic         [63:0] field_in;
    logic         [63:0] field_exp;
    logic         [63:0] egress;
    byte unsigned        exp_bytes                         [$];
    exp_bytes = f.bytes;
    if (f.desc.flags.sync) begin
      for (int k = 0; k < 8; k++) field_in[63-8*k-:8] = f.bytes[off+k];
      egress    = {f.start_local.ns[47:0], f.start_local.frac} + 64'(latency_now);
      field_exp = field_in + egress - {f.desc.ingress.ns[47:0], f.desc.ingress.frac};
      for (int k = 0; k < 8; k++) exp_bytes[off+k] = field_exp[63-8*k-:8];
    end
    if (rx_bytes.size() != len) begin
      $display("ERROR: frame %0d length expected %0d seen %0d", f.id, len, rx_bytes.size());
      errors++;
      return;
    end
    for (int i = 0; i < len; i++) begin
      if (rx_bytes[i] != exp_bytes[i]) begin
        $display("ERROR: frame %0d byte %0d expected %02x seen %02x", f.id, i, exp_bytes[i],
                 rx_bytes[i]);
        errors++;
        return;
      end
    end
  endfunction

  // Gate and guard band: open at the start, and the wire time fits
  function automatic void check_gate(frame_c f);
    longint       t = longint'(f.start_local.ns);
    int           c = int'(f.desc.tclass);
    bit     [7:0] open_now;
    longint       close;
    longint       lhs;
    longint       rhs;
    if (gate_model == null || !gate_model.active || t < gate_check_after) return;
    // A frame requested before a step, or while the cycle is realigned
    // after it, leaves as committed
    if (f.req_cyc <= last_step_cyc + 250) return;
    gate_checked++;
    open_now = gate_model.gates_at(t);
    if (!open_now[c]) begin
      $display("ERROR: frame %0d class %0d gate at start %0d expected open seen closed", f.id, c,
               t);
      errors++;
      return;
    end
    close = gate_model.close_after(t, c);
    if (close < 0) return;
    // start + 0.8 (len + 24) <= close, in units of 2^-16 ns times 5
    lhs = 5 * (longint'(f.start_local.frac)) + 4 * 65536 * longint'(f.bytes.size() + 24);
    rhs = 5 * 65536 * (close - t);
    if (lhs > rhs) begin
      $display("ERROR: frame %0d class %0d ends after its gate closes, close %0d expected >= %0d",
               f.id, c, close, t + (4 * (f.bytes.size() + 24) + 4) / 5);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    track_due();
    if (!rst_n) begin
      closing_seen = 1'b0;
      rx_bytes.delete();
      rx_beat_cyc.delete();
      rx_offer_cyc = -1;
    end
    if (rst_n && eth_tvalid && closing_seen && rx_bytes.size() == 0 && rx_offer_cyc < 0) begin
      rx_offer_cyc = cyc;
    end
    if (rst_n && eth_tvalid && eth_tready) begin
      if (!closing_seen) begin
        closing_seen = 1'b1;
        closing_count++;
        if (!(eth_tlast && eth_tuser[0] && eth_tkeep == 8'h01 && eth_tdata == '0)) begin
          $display("ERROR: first beat expected closing beat seen last %0b user %0b keep %02x",
                   eth_tlast, eth_tuser, eth_tkeep);
          errors++;
        end
      end else begin
        if (rx_bytes.size() == 0) begin
          rx_start_cyc   = cyc;
          rx_start_local = local_time;
          rx_start_sched = sched_time;
        end
        if (eth_tuser[0]) begin
          $display("ERROR: abort flag on a frame beat expected 0 seen 1");
          errors++;
        end
        for (int lane = 0; lane < 8; lane++)
        if (eth_tkeep[lane]) rx_bytes.push_back(eth_tdata[8*lane+:8]);
        rx_beat_cyc.push_back(cyc);
        if (eth_tlast) begin
          int id;
          int n;
          n  = rx_bytes.size();
          id = (n >= 4) ? {rx_bytes[n-4], rx_bytes[n-3], rx_bytes[n-2], rx_bytes[n-1]} : -1;
          if (!frames.exists(id) || frames[id].done) begin
            $display("ERROR: frame id expected a queued frame seen %0d", id);
            errors++;
          end else begin
            frame_c f;
            f             = frames[id];
            f.start_cyc   = rx_start_cyc;
            f.end_cyc     = cyc;
            f.start_local = rx_start_local;
            f.left12_cyc  = (rx_beat_cyc.size() > 12) ? rx_beat_cyc[rx_beat_cyc.size()-13] : -1;
            f.offer_cyc   = rx_offer_cyc;
            f.done        = 1'b1;
            outstanding--;
            if (f.expect_drop) begin
              $display("ERROR: frame %0d expected dropped seen sent", id);
              errors++;
            end
            check_frame(f);
            check_gate(f);
            if (f.gated) begin
              longint delay;
              delay = f.start_cyc - f.due_cyc;
              if (f.due_cyc < 0 || {rx_start_sched.ns, rx_start_sched.frac} <
                  {f.sched.ns, f.sched.frac}) begin
                $display("ERROR: frame %0d start expected at or after S %0d seen at %0d", id,
                         f.sched.ns, rx_start_sched.ns);
                errors++;
              end
              if (!release_hist.exists(int'(delay))) release_hist[int'(delay)] = 0;
              release_hist[int'(delay)]++;
              if (delay > release_max) release_max = int'(delay);
            end
            sent_order.push_back(id);
            frames_out++;
            release_cell(f);
          end
          rx_bytes.delete();
          rx_beat_cyc.delete();
          rx_offer_cyc = -1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Staging and commit monitor
  // ------------------------------------------------------------------
  // Per requested frame, in request order: its beats, the beats taken from
  // bufm and the beats sent on m_eth
  int commit_beats [$];
  int commit_staged[$];
  int commit_sent  [$];
  int offers_checked = 0;
  int idle_requests = 0;
  int ahead_requests = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_beats.delete();
      commit_staged.delete();
      commit_sent.delete();
    end else begin
      // First beat offered only with 4 of its beats, or all of them, staged
      if (eth_tvalid && !eth_tuser[0] && commit_sent.size() > 0 && commit_sent[0] == 0) begin
        int need;
        need = (commit_beats[0] < 4) ? commit_beats[0] : 4;
        offers_checked++;
        if (commit_staged[0] < need) begin
          $display("ERROR: beats staged at the first-beat offer expected >= %0d seen %0d", need,
                   commit_staged[0]);
          errors++;
        end
      end

      // A new frame only with none outstanding, or with one on the wire
      // and at most 12 of its beats left
      if (req_valid && req_ready && !req_discard && cell_owner.exists(int'(req_head))) begin
        frame_c f;
        f = frames[cell_owner[int'(req_head)]];
        if (commit_beats.size() == 0) begin
          idle_requests++;
        end else if (commit_beats.size() == 1 && commit_sent[0] > 0 &&
                     commit_beats[0] - commit_sent[0] <= 12) begin
          ahead_requests++;
        end else begin
          $display("ERROR: frames outstanding at request of frame %0d %s seen %0d, %0d beats left",
                   f.id, "expected 0 or 1 near its end", commit_beats.size(),
                   commit_beats[0] - commit_sent[0]);
          errors++;
        end
        commit_beats.push_back((f.bytes.size() + 7) / 8);
        commit_staged.push_back(0);
        commit_sent.push_back(0);
      end

      // Beats in from bufm, in request order
      if (beat_valid && beat_ready) begin
        foreach (commit_staged[i]) begin
          if (commit_staged[i] < commit_beats[i]) begin
            commit_staged[i]++;
            break;
          end
        end
      end

      // Beats out on m_eth
      if (eth_tvalid && eth_tready && !eth_tuser[0] && commit_sent.size() > 0) begin
        commit_sent[0]++;
        if (eth_tlast) begin
          void'(commit_beats.pop_front());
          void'(commit_staged.pop_front());
          void'(commit_sent.pop_front());
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Register side
  // ------------------------------------------------------------------
  task automatic write_entry(int index, bit [7:0] gates, int unsigned interval);
    @(posedge clk);
    qbv_ctl.entry_write    <= 1'b1;
    qbv_ctl.entry_index    <= QbvIndexW'(index);
    qbv_ctl.entry.gates    <= gates;
    qbv_ctl.entry.interval <= interval;
    @(posedge clk);
    qbv_ctl.entry_write <= 1'b0;
  endtask

  // Returns the local ns of the request cycle
  task automatic change_request(longint unsigned base, int unsigned cycle_ns, int n,
                                output longint t_req);
    @(posedge clk);
    qbv_ctl.base_time      <= base;
    qbv_ctl.cycle_time     <= cycle_ns;
    qbv_ctl.list_length    <= 7'(n);
    qbv_ctl.change_request <= 1'b1;
    @(posedge clk);
    t_req = longint'(local_time.ns);
    qbv_ctl.change_request <= 1'b0;
  endtask

  function automatic longint expected_switch(longint base, longint cycle_ns, longint t_req);
    longint t_ref = t_req + 8192;
    longint n;
    if (base >= t_ref) return base;
    n = (t_ref - base + cycle_ns - 1) / cycle_ns;
    return base + n * cycle_ns;
  endfunction

  // Wait for the switch and check its instant
  task automatic await_switch(longint expect_ns, longint limit_cycles);
    longint start = cyc;
    while (!qbv_switched && cyc < start + limit_cycles) @(posedge clk);
    if (!qbv_switched) begin
      $display("ERROR: switch at %0d expected seen none", expect_ns);
      errors++;
      return;
    end
    // The engine switches on local time of the previous clock
    if (longint'(local_time.ns) < expect_ns || longint'(local_time.ns) > expect_ns + 14) begin
      $display("ERROR: switch instant expected %0d seen local %0d", expect_ns, local_time.ns);
      errors++;
    end else begin
      $display("switch at %0d, %0d ns after the instant", expect_ns,
               longint'(local_time.ns) - expect_ns);
    end
    @(posedge clk);
  endtask

  // Load the admin bank and the model's copy
  bit [7:0] list_gates[64];
  longint list_iv[64];

  task automatic load_list(int n);
    for (int i = 0; i < n; i++) write_entry(i, list_gates[i], 32'(list_iv[i]));
  endtask


  // ------------------------------------------------------------------
  // Timed change. Counted from the clock it is armed, a frame is offered by
  // seq at clock TimedPushK and egate sees a change request or an entry
  // write at clock timed_event_k.
  // ------------------------------------------------------------------
  localparam int TimedPushK = 400;

  frame_c          timed_frame;
  bit              timed_rewrite;
  abt_gate_entry_t timed_entry;
  longint          timed_base;
  longint          timed_event_k;
  longint          timed_k = -1;
  longint          timed_arm_cyc;
  longint          timed_event_cyc;
  longint          timed_event_ns;

  always @(posedge clk) begin
    if (timed_k >= 0) begin
      if (timed_k == 0) begin
        timed_arm_cyc = cyc;
        // The pending list of a rewrite, due 4,296 ns after the event clock
        if (timed_rewrite) begin
          timed_base = longint'(local_time.ns) + (timed_event_k * 27778) / 10000 + 4296;
          qbv_ctl.base_time      <= 64'(timed_base);
          qbv_ctl.cycle_time     <= 32'd20000;
          qbv_ctl.list_length    <= 7'd3;
          qbv_ctl.change_request <= 1'b1;
        end
      end
      if (timed_k == 1) qbv_ctl.change_request <= 1'b0;
      if (timed_k == TimedPushK) seq_queue.push_back(timed_frame.id);
      if (timed_k == timed_event_k - 1) begin
        if (timed_rewrite) begin
          qbv_ctl.entry_write <= 1'b1;
          qbv_ctl.entry_index <= '0;
          qbv_ctl.entry       <= timed_entry;
        end else begin
          timed_base = longint'(local_time.ns) + 4296;
          qbv_ctl.base_time      <= 64'(timed_base);
          qbv_ctl.cycle_time     <= 32'd20000;
          qbv_ctl.list_length    <= 7'd3;
          qbv_ctl.change_request <= 1'b1;
        end
      end
      if (timed_k == timed_event_k) begin
        qbv_ctl.entry_write    <= 1'b0;
        qbv_ctl.change_request <= 1'b0;
        timed_event_cyc = cyc;
        timed_event_ns  = longint'(local_time.ns);
      end
      timed_k++;
      if (timed_k > TimedPushK + 200 && timed_k > timed_event_k) timed_k = -1;
    end
  end

  // Close of class c for a frame starting at t, with list a in force before
  // w and list b from w on
  function automatic longint close_across(gate_model_c a, gate_model_c b, longint w, longint t,
                                          int c);
    longint close;
    if (t >= w) return b.close_after(t, c);
    close = a.close_after(t, c);
    if (close >= 0 && close < w) return close;
    return b.close_after(w, c);
  endfunction

  // Open at its start and off the wire before its gate closes, under list a
  // before w and list b after it
  function automatic void check_across(frame_c f, gate_model_c a, gate_model_c b, longint w,
                                       string what);
    longint       t = longint'(f.start_local.ns);
    int           c = int'(f.desc.tclass);
    bit     [7:0] open_now;
    longint       close;
    open_now = (t < w) ? a.gates_at(t) : b.gates_at(t);
    if (!open_now[c]) begin
      $display("ERROR: %s: frame %0d class %0d gate at start %0d ns from W expected open seen closed",
               what, f.id, c, t - w);
      errors++;
      return;
    end
    close = close_across(a, b, w, t, c);
    if (close >= 0 && 5 * longint'(f.start_local.frac) + 4 * 65536 * longint'(f.bytes.size() + 24) >
        5 * 65536 * (close - t)) begin
      $display("ERROR: %s: frame %0d class %0d end expected by %0d ns from W seen %0d", what, f.id,
               c, close - w, t + (4 * (f.bytes.size() + 24) + 4) / 5 - w);
      errors++;
    end
  endfunction

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------
  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained(longint limit_cycles);
    longint start = cyc;
    while (outstanding > 0 && cyc < start + limit_cycles) @(posedge clk);
    if (outstanding > 0) begin
      foreach (frames[i])
      if (!frames[i].done) begin
        $display("ERROR: frame %0d class %0d len %0d expected %s seen pending", i,
                 frames[i].desc.tclass, frames[i].bytes.size(),
                 frames[i].expect_drop ? "dropped" : "sent");
        errors++;
      end
    end
  endtask

  task automatic reset_dut();
    rst_n      = 1'b0;
    qbv_ctl    = '0;
    read_bank  = 1'b0;
    read_index = '0;
    step_size  = '0;
    wobble     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    repeat (20) @(posedge clk);
    resets++;
    if (closing_count != resets) begin
      $display("ERROR: closing beats expected %0d seen %0d", resets, closing_count);
      errors++;
    end
  endtask

  function automatic void print_release();
    int total = 0;
    foreach (release_hist[d]) total += release_hist[d];
    $display("release delay distribution (cycles from S to first beat, %0d frames):", total);
    foreach (release_hist[d]) $display("  %0d cycles: %0d", d, release_hist[d]);
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Strict priority: a slow jumbo holds the port while a mix is queued
  task automatic test_priority();
    frame_c blocker;
    int     expected[$];
    frame_c mix     [$];
    eth_duty = 50;
    blocker  = make_frame(9000, 0, 0, 0);
    send_seq(blocker);
    while (rx_bytes.size() == 0) @(posedge clk);
    for (int i = 0; i < 60; i++) begin
      frame_c f = make_frame(
          $urandom_range(60, 400), $urandom_range(0, 7), 0, $urandom_range(0, 1)
      );
      mix.push_back(f);
      send_seq(f);
    end
    wait_drained(200000);
    for (int c = 7; c >= 0; c--)
      foreach (mix[i]) if (mix[i].desc.tclass == c) expected.push_back(mix[i].id);
    if (sent_order.size() != expected.size() + 1) begin
      $display("ERROR: frames sent expected %0d seen %0d", expected.size() + 1, sent_order.size());
      errors++;
    end else begin
      for (int i = 0; i < expected.size(); i++) begin
        if (sent_order[i+1] != expected[i]) begin
          $display("ERROR: position %0d expected frame %0d (class %0d) seen %0d (class %0d)", i,
                   expected[i], frames[expected[i]].desc.tclass, sent_order[i+1],
                   frames[sent_order[i+1]].desc.tclass);
          errors++;
          break;
        end
      end
    end
  endtask

  // Random traffic of every class for a while
  task automatic traffic(int count, int max_len, int gated_pct, longint spacing_cycles);
    for (int i = 0; i < count; i++) begin
      int c = $urandom_range(0, 7);
      frame_c f = make_frame(
          $urandom_range(60, max_len), c, ($urandom_range(0, 9) == 0), $urandom_range(0, 1)
      );
      if ($urandom_range(1, 100) <= gated_pct) begin
        send_hold(f, sched_time.ns + 64'($urandom_range(400, 3000)), $urandom_range(170, 250));
      end else begin
        send_seq(f);
      end
      wait_cycles($urandom_range(1, int'(spacing_cycles)));
      while (free_cells.size() < 64) @(posedge clk);
    end
  endtask

  // Gate schedules, changes and read-back
  task automatic test_gates();
    int     switches_before;
    longint t_req;
    longint sw;
    longint base;
    eth_duty = 45;
    eth_paced = 1;
    gate_model = new();
    gate_check_after = 0;

    // List A, base 0 far in the past, 10 us cycle
    list_gates[0] = 8'h81;
    list_iv[0] = 3000;
    list_gates[1] = 8'h06;
    list_iv[1] = 2000;
    list_gates[2] = 8'h78;
    list_iv[2] = 2500;
    list_gates[3] = 8'hFF;
    list_iv[3] = 2500;
    load_list(4);

    // Read back the admin bank
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      read_bank  <= 1'b1;
      read_index <= QbvIndexW'(i);
      wait_cycles(4);
      if (qbv_entry.gates != list_gates[i] || qbv_entry.interval != 32'(list_iv[i])) begin
        $display("ERROR: read-back of entry %0d expected %02x/%0d seen %02x/%0d", i, list_gates[i],
                 list_iv[i], qbv_entry.gates, qbv_entry.interval);
        errors++;
      end
    end

    change_request(0, 10000, 4, t_req);
    sw = expected_switch(0, 10000, t_req);
    @(posedge clk);
    if (!qbv_status.change_pending) begin
      $display("ERROR: change pending expected 1 seen 0");
      errors++;
    end
    qbv_ctl.enable <= 1'b1;
    await_switch(sw, 20000);
    gate_model.load(sw, 10000, 4, list_gates, list_iv);
    @(posedge clk);
    if (qbv_status.change_pending || !qbv_status.oper_valid || qbv_status.oper_bank != 1'b1) begin
      $display("ERROR: status after switch expected pending 0 valid 1 bank 1 seen %b", qbv_status);
      errors++;
    end
    traffic(150, 1500, 20, 60);
    wait_drained(400000);

    // List B requested for the future, then replaced by list C while pending
    switches_before = switch_pulses;
    list_gates[0] = 8'hF0;
    list_iv[0] = 4000;
    list_gates[1] = 8'h0F;
    list_iv[1] = 4000;
    load_list(2);
    base = longint'(local_time.ns) + 60000;
    change_request(base, 8000, 2, t_req);
    wait_cycles(3000);
    list_gates[0] = 8'hC3;
    list_iv[0] = 1500;
    list_gates[1] = 8'h3C;
    list_iv[1] = 2500;
    list_gates[2] = 8'h00;
    list_iv[2] = 500;
    list_gates[3] = 8'hFF;
    list_iv[3] = 2500;
    load_list(4);
    base = longint'(local_time.ns) + 20000;
    change_request(base, 7000, 4, t_req);
    sw = expected_switch(base, 7000, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, 7000, 4, list_gates, list_iv);
    traffic(120, 1500, 20, 60);
    wait_drained(400000);
    // The replaced list must never come into force
    wait_cycles(30000);
    if (switch_pulses != switches_before + 1) begin
      $display("ERROR: switches after a replaced request expected 1 seen %0d",
               switch_pulses - switches_before);
      errors++;
    end
    if (qbv_status.change_pending) begin
      $display("ERROR: change pending after the switch expected 0 seen 1");
      errors++;
    end

    // A 1 ms cycle with base 0, local time on the PTP epoch scale
    list_gates[0] = 8'hFF;
    list_iv[0] = 600000;
    list_gates[1] = 8'h0F;
    list_iv[1] = 400000;
    load_list(2);
    change_request(0, 1000000, 2, t_req);
    sw = expected_switch(0, 1000000, t_req);
    await_switch(sw, 400000);
    gate_model.load(sw, 1000000, 2, list_gates, list_iv);
    traffic(60, 1500, 10, 60);
    wait_drained(400000);
  endtask

  // Guard band and the gate-window drop at their boundaries
  task automatic test_guard();
    longint t_req;
    longint sw;
    frame_c f;
    frame_c late;
    longint base;
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;

    // In a 20 us cycle class 5 is open 3 us, class 2 5 us and class 6 6 us
    list_gates[0] = 8'h20;
    list_iv[0] = 3000;
    list_gates[1] = 8'h00;
    list_iv[1] = 2000;
    list_gates[2] = 8'h04;
    list_iv[2] = 5000;
    list_gates[3] = 8'h40;
    list_iv[3] = 6000;
    list_gates[4] = 8'h00;
    list_iv[4] = 4000;
    load_list(5);
    change_request(0, 20000, 5, t_req);
    sw = expected_switch(0, 20000, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, 20000, 5, list_gates, list_iv);

    // 3526 bytes is the longest frame the 3 us window takes, 3527 is dropped
    f = make_frame(3526, 5, 0, 0);
    send_seq(f);
    f = make_frame(3527, 5, 0, 0);
    f.expect_drop = 1;
    send_seq(f);
    // Two frames of 1,700 bytes fit one window, a third waits for the next
    for (int i = 0; i < 3; i++) begin
      f = make_frame(1700, 5, 0, 0);
      send_seq(f);
    end
    // 9,212 bytes never fit 5 us, 6,026 just do
    f = make_frame(9212, 2, 0, 0);
    f.expect_drop = 1;
    send_seq(f);
    f = make_frame(6026, 2, 0, 0);
    send_seq(f);
    f = make_frame(6027, 2, 0, 1);
    f.expect_drop = 1;
    send_seq(f);
    wait_drained(200000);

    // Near the boundary: behind a 1,500-byte frame at the window start, with
    // the MAC taking a beat every clock, about 2,440 ns are left when the
    // next frame is chosen. A need of 2,380 ns (2,791 bytes) still fits, a
    // need of 2,520 ns (2,966 bytes) waits for the next window.
    eth_paced = 0;
    eth_duty  = 100;
    for (int k = 0; k < 2; k++) begin
      frame_c first;
      frame_c second;
      longint pos;
      do begin
        @(posedge clk);
        pos = longint'(local_time.ns) - gate_model.cycle_start(longint'(local_time.ns));
      end while (pos < 4000 || pos > 15000);
      first  = make_frame(1500, 5, 0, 0);
      second = make_frame((k == 0) ? 2791 : 2966, 5, 0, 0);
      send_seq(first);
      send_seq(second);
      wait_drained(100000);
      if ((gate_model.cycle_start(
              longint'(second.start_local.ns)
          ) == gate_model.cycle_start(
              longint'(first.start_local.ns)
          )) != (k == 0)) begin
        $display("ERROR: %0d-byte frame behind the first expected %s window seen the other",
                 second.bytes.size(), (k == 0) ? "the same" : "the next");
        errors++;
      end else begin
        $display("%0d-byte frame left %0d ns into its window", second.bytes.size(),
                 longint'(second.start_local.ns) - gate_model.cycle_start(
                 longint'(second.start_local.ns)));
      end
    end
    eth_paced = 1;

    // A held 1,500-byte frame whose S leaves 1,203 ns of the 3 us window
    // (1,219 ns are needed) must wait for the next window, even though the
    // window had room when the frame was chosen 160 ns before S
    begin
      frame_c held;
      longint pos;
      longint open_at;
      do begin
        @(posedge clk);
        pos = longint'(local_time.ns) - gate_model.cycle_start(longint'(local_time.ns));
      end while (pos < 4000 || pos > 15000);
      open_at = gate_model.cycle_start(longint'(local_time.ns)) + 20000;
      held = make_frame(1500, 5, 0, 0);
      send_hold(held, 64'(open_at + 1797), 200);
      wait_drained(100000);
      if (gate_model.cycle_start(longint'(held.start_local.ns)) != open_at + 20000) begin
        $display("ERROR: held frame start expected in the window at %0d seen %0d", open_at + 20000,
                 held.start_local.ns);
        errors++;
      end
    end

    // A frame that fits the running list is dropped once a list without
    // room for it comes into force: queue it while its gate is shut
    late = make_frame(5000, 6, 0, 0);
    late.expect_drop = 1;
    while (((longint'(local_time.ns) - gate_model.cycle_start(
        longint'(local_time.ns)
    )) % 20000) > 4000)
      @(posedge clk);
    send_seq(late);
    list_gates[0] = 8'h40;
    list_iv[0] = 3000;
    list_gates[1] = 8'h00;
    list_iv[1] = 17000;
    load_list(2);
    base = longint'(local_time.ns) + 9000;
    change_request(base, 20000, 2, t_req);
    sw = expected_switch(base, 20000, t_req);
    await_switch(sw, 20000);
    gate_model.load(sw, 20000, 2, list_gates, list_iv);
    f = make_frame(2000, 6, 0, 0);
    send_seq(f);
    wait_drained(200000);
    // A window across the cycle end: class 3 is open for the last 1,500 ns
    // and the first 2,000 ns, 3,500 ns in all. 4,151 bytes is the longest
    // frame kept, and it fits only across the cycle boundary.
    list_gates[0] = 8'h08;
    list_iv[0] = 2000;
    list_gates[1] = 8'h00;
    list_iv[1] = 3000;
    list_gates[2] = 8'h08;
    list_iv[2] = 1500;
    load_list(3);
    base = longint'(local_time.ns) + 9000;
    change_request(base, 6500, 3, t_req);
    sw = expected_switch(base, 6500, t_req);
    await_switch(sw, 20000);
    gate_model.load(sw, 6500, 3, list_gates, list_iv);
    gate_check_after = 0;
    begin
      frame_c across;
      longint pos;
      do begin
        @(posedge clk);
        pos = longint'(local_time.ns) - gate_model.cycle_start(longint'(local_time.ns));
      end while (pos < 2200 || pos > 4000);
      across = make_frame(4151, 3, 0, 0);
      send_seq(across);
      f = make_frame(4152, 3, 0, 1);
      f.expect_drop = 1;
      send_seq(f);
      wait_drained(100000);
    end
    if (discards_seen != 5 || drop_pulses != 5) begin
      $display("ERROR: drops expected 5 seen %0d discards %0d pulses", discards_seen, drop_pulses);
      errors++;
    end
  endtask

  // Held frames on an idle port with the list off
  task automatic test_release();
    eth_duty = 100;
    for (int i = 0; i < 400; i++) begin
      frame_c f = make_frame(
          $urandom_range(
              60, 1500
          ),
          $urandom_range(
              0, 7
          ),
          ($urandom_range(
              0, 4
          ) == 0),
          $urandom_range(
              0, 1)
      );
      longint s = longint'(sched_time.ns) + 600 + $urandom_range(0, 400);
      // Leave the port idle before S
      send_hold(f, s, $urandom_range(170, 250));
      while (!f.done) @(posedge clk);
      wait_cycles($urandom_range(5, 40));
    end
    print_release();
    if (release_max > 2) begin
      $display("ERROR: release delay expected <= 2 cycles seen %0d", release_max);
      errors++;
    end
  endtask

  // A best-effort jumbo on the wire when a held frame falls due. The held
  // frame is requested when 12 beats of the jumbo are left and then needs
  // at most 21 cycles with 8 cycles of buffer latency, and it never starts
  // earlier than 2 cycles after the jumbo's last beat.
  task automatic test_jumbo();
    frame_c jumbo;
    frame_c held;
    longint bound;
    eth_duty = 45;
    bufm_ready_pct = 100;
    for (int r = 0; r < 8; r++) begin
      jumbo = make_frame(9212, 0, 0, 0);
      send_seq(jumbo);
      while (rx_bytes.size() == 0) @(posedge clk);
      held = make_frame($urandom_range(60, 300), 7, 0, 0);
      send_hold(held, sched_time.ns + 64'($urandom_range(1000, 3000)), 200);
      wait_drained(100000);
      bound = jumbo.left12_cyc + 22;
      if (bound < jumbo.end_cyc + 2) bound = jumbo.end_cyc + 2;
      $display(
          "jumbo %0d: held frame offered %0d cycles after S, %0d after the jumbo's last beat (bound %0d)",
          r, held.offer_cyc - held.due_cyc, held.offer_cyc - jumbo.end_cyc, bound - jumbo.end_cyc);
      if (held.offer_cyc > bound || held.offer_cyc <= jumbo.end_cyc) begin
        $display("ERROR: held frame offer after the jumbo expected (0, %0d] seen %0d",
                 bound - jumbo.end_cyc, held.offer_cyc - jumbo.end_cyc);
        errors++;
      end
      // A maximum frame at this duty, plus 2 cycles
      if (held.offer_cyc - held.due_cyc > jumbo.end_cyc - jumbo.start_cyc + 2 + 22) begin
        $display("ERROR: release delay expected at most one maximum frame seen %0d",
                 held.offer_cyc - held.due_cyc);
        errors++;
      end
    end
  endtask

  // Sync correction with random times and a wobbling increment
  task automatic test_sync();
    eth_duty = 60;
    wobble   = 1'b1;
    for (int i = 0; i < 300; i++) begin
      frame_c f = make_frame(
          $urandom_range(60, 200), $urandom_range(0, 7), 1, $urandom_range(0, 1)
      );
      // Half the ingress times near local time, half anywhere
      if (i % 2 == 0) begin
        f.desc.ingress.ns   = local_time.ns - 64'($urandom_range(0, 1000000));
        f.desc.ingress.frac = 16'($urandom());
      end
      if ($urandom_range(0, 3) == 0) begin
        send_hold(f, sched_time.ns + 64'($urandom_range(400, 2000)), 200);
      end else begin
        send_seq(f);
      end
      wait_cycles($urandom_range(1, 60));
    end
    wait_drained(200000);
  endtask

  // Random frames under random backpressure
  task automatic test_backpressure();
    int duties[] = '{5, 20, 45, 80, 100};
    foreach (duties[d]) begin
      eth_duty = duties[d];
      traffic(80, 2000, 15, 30);
    end
    wait_drained(2000000);
  endtask

  // Realignment after steps, and a step during the catch-up
  task automatic test_step();
    longint t_req;
    longint sw;
    longint t0;
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;
    list_gates[0] = 8'h83;
    list_iv[0] = 2000;
    list_gates[1] = 8'h1C;
    list_iv[1] = 3000;
    list_gates[2] = 8'hE0;
    list_iv[2] = 2000;
    list_gates[3] = 8'hFF;
    list_iv[3] = 3000;
    load_list(4);
    change_request(0, 10000, 4, t_req);
    sw = expected_switch(0, 10000, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, 10000, 4, list_gates, list_iv);
    traffic(40, 1500, 10, 60);

    for (int k = 0; k < 6; k++) begin
      longint size = (k % 2 == 0) ? 100000 + $urandom_range(
          0, 9999
      ) : -100000 - $urandom_range(
          0, 9999
      );
      t0 = cyc;
      do_step(size);
      if (k >= 4) begin
        // Another step written while the first is being realigned waits
        // for the remainder engine
        longint first_cyc = last_step_cyc;
        wait_cycles($urandom_range(10, 60));
        do_step(-size / 3);
        $display("step %0d: second step held %0d clocks", k, step_held);
        if (realign_cyc <= first_cyc || realign_cyc >= step_cyc) begin
          $display("ERROR: second step expected after the realignment at %0d seen at %0d",
                   realign_cyc, step_cyc);
          errors++;
        end
      end
      while (!u_dut.u_gcl.engine_settled && cyc < t0 + 2000) @(posedge clk);
      $display("step %0d: realigned in %0d cycles", k, cyc - t0);
      if (!u_dut.u_gcl.engine_settled) begin
        $display("ERROR: realignment within 2000 cycles expected seen none");
        errors++;
      end
      wait_cycles(20);
      begin
        longint seen = longint'(u_dut.u_gcl.u_engine.cycle_start_q);
        longint pos = longint'(local_time.ns) - seen;
        if (((seen - sw) % 10000) != 0 || pos < 0 || pos >= 10000 + 16) begin
          $display("ERROR: cycle start after step expected %0d seen %0d", gate_model.cycle_start(
                   longint'(local_time.ns)), seen);
          errors++;
        end
      end
      traffic(30, 1500, 10, 60);
    end
    wait_drained(400000);
  endtask

  // Reset in mid-frame, then an offer in the first cycle after reset
  task automatic test_reset();
    frame_c f;
    int     lost;
    eth_duty = 40;
    for (int r = 0; r < 3; r++) begin
      traffic(20, 3000, 20, 20);
      while (rx_bytes.size() < 100) @(posedge clk);
      // Everything in flight is lost with the reset
      rst_n = 1'b0;
      seq_queue.delete();
      hold_queue.delete();
      gated_pending.delete();
      lost = 0;
      foreach (frames[i])
      if (!frames[i].done) begin
        frames[i].done = 1'b1;
        release_cell(frames[i]);
        lost++;
      end
      outstanding = 0;
      $display("reset %0d: %0d frames in flight lost", r, lost);
      repeat (3) @(posedge clk);
      f = make_frame(200, 4, 0, 0);
      send_seq(f);
      rst_n = 1'b1;
      while (!init_done) @(posedge clk);
      repeat (20) @(posedge clk);
      resets++;
      if (closing_count != resets) begin
        $display("ERROR: closing beats expected %0d seen %0d", resets, closing_count);
        errors++;
      end
      wait_drained(50000);
    end
  endtask

  // A pending change redone when its entries are written, and a step
  // while a change is pending
  task automatic test_pending();
    longint t_req;
    longint t_step;
    longint sw;
    longint base;
    longint lo;
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;
    list_gates[0] = 8'hF0;
    list_iv[0] = 2000;
    list_gates[1] = 8'h0F;
    list_iv[1] = 2000;
    load_list(2);
    base = longint'(local_time.ns) + 30000;
    change_request(base, 4000, 2, t_req);
    // Rewrite the pending list before it comes into force
    wait_cycles(200);
    list_gates[0] = 8'h3C;
    list_iv[0] = 1000;
    list_gates[1] = 8'hC3;
    list_iv[1] = 3000;
    load_list(2);
    await_switch(base, 20000);
    gate_model.load(base, 4000, 2, list_gates, list_iv);
    traffic(60, 1000, 10, 40);
    wait_drained(200000);

    // A step past a pending base moves the switch to a later cycle start
    list_gates[0] = 8'hFF;
    list_iv[0] = 3000;
    list_gates[1] = 8'h55;
    list_iv[1] = 3000;
    load_list(2);
    base = longint'(local_time.ns) + 40000;
    change_request(base, 6000, 2, t_req);
    wait_cycles(500);
    do_step(100000);
    t_step = longint'(local_time.ns);
    while (!qbv_switched && cyc < 2000000) @(posedge clk);
    sw = longint'(local_time.ns);
    // The instant is recomputed once the running cycle is realigned, from
    // local time between the step and about 80 clocks (222 ns) later
    begin
      longint first_lo = expected_switch(base, 6000, t_step - 8);
      longint first_hi = expected_switch(base, 6000, t_step + 250);
      if (sw < first_lo || sw > first_hi + 14) begin
        $display("ERROR: switch after step expected at %0d seen %0d", first_hi, sw);
        errors++;
      end else begin
        $display("switch after step at %0d, cycle start %0d", sw, first_hi);
      end
    end
    gate_model.load(longint'(u_dut.u_gcl.u_engine.cycle_start_q), 6000, 2, list_gates, list_iv);
    if (((longint'(u_dut.u_gcl.u_engine.cycle_start_q) - base) % 6000) != 0) begin
      $display("ERROR: cycle start expected base plus whole cycles seen %0d",
               u_dut.u_gcl.u_engine.cycle_start_q);
      errors++;
    end
    traffic(60, 1000, 10, 40);
    wait_drained(200000);

    // A step while the instant of a request with a past base is computed
    list_gates[0] = 8'h0F;
    list_iv[0] = 2500;
    list_gates[1] = 8'hF0;
    list_iv[1] = 2500;
    load_list(2);
    change_request(0, 5000, 2, t_req);
    wait_cycles(20);
    do_step(-50000);
    t_step = longint'(local_time.ns);
    while (!qbv_switched && cyc < 4000000) @(posedge clk);
    sw = longint'(local_time.ns);
    begin
      longint first_lo = expected_switch(0, 5000, t_step - 8);
      longint first_hi = expected_switch(0, 5000, t_step + 250);
      if (sw < first_lo || sw > first_hi + 14) begin
        $display("ERROR: switch after a step during its computation expected at %0d seen %0d",
                 first_hi, sw);
        errors++;
      end else begin
        $display("switch after a step during its computation at %0d", sw);
      end
    end
    gate_model.load(longint'(u_dut.u_gcl.u_engine.cycle_start_q), 5000, 2, list_gates, list_iv);
    gate_check_after = longint'(local_time.ns) + 100;
    traffic(60, 1000, 10, 40);
    wait_drained(200000);

    // An entry written 1 us before the switch instant moves the switch to
    // the first cycle start at least 8,192 ns after the write
    list_gates[0] = 8'hAA;
    list_iv[0] = 2000;
    list_gates[1] = 8'h55;
    list_iv[1] = 2000;
    load_list(2);
    base = longint'(local_time.ns) + 30000;
    change_request(base, 4000, 2, t_req);
    while (longint'(local_time.ns) < base - 1000) @(posedge clk);
    t_step = longint'(local_time.ns);
    list_gates[1] = 8'h5F;
    write_entry(1, list_gates[1], 32'(list_iv[1]));
    while (!qbv_switched && cyc < 8000000) @(posedge clk);
    sw = longint'(local_time.ns);
    begin
      longint first_lo = expected_switch(base, 4000, t_step);
      longint first_hi = expected_switch(base, 4000, t_step + 30);
      if (first_lo == base || sw < first_lo || sw > first_hi + 14) begin
        $display("ERROR: switch after a late entry write expected at %0d seen %0d", first_lo, sw);
        errors++;
      end else begin
        $display("switch after a late entry write at %0d, %0d ns after the base", sw, sw - base);
      end
    end
    gate_model.load(longint'(u_dut.u_gcl.u_engine.cycle_start_q), 4000, 2, list_gates, list_iv);
    traffic(40, 1000, 10, 40);
    wait_drained(200000);

    // Two -20 us steps written 40 clocks apart while a change is pending.
    // The second is applied only once the realignment and the new switch
    // instant after the first are done, and the switch keeps its base.
    list_gates[0] = 8'h33;
    list_iv[0] = 1500;
    list_gates[1] = 8'hCC;
    list_iv[1] = 2500;
    load_list(2);
    base = longint'(local_time.ns) + 60000;
    change_request(base, 4000, 2, t_req);
    wait_cycles(200);
    begin
      longint first_cyc;
      longint asked = cyc;
      longint size = -20000;
      step_size  = 80'(size) << 16;
      step_aimed = 1'b0;
      step_requests++;
      while (steps_done != step_requests) @(posedge clk);
      first_cyc = step_cyc;
      wait_cycles(40 - (cyc - asked));
      do_step(-20000);
      $display("second -20 us step held %0d clocks, realigned %0d and instant %0d after the first",
               step_held, realign_cyc - first_cyc, instant_cyc - first_cyc);
      if (realign_cyc <= first_cyc || instant_cyc <= first_cyc || realign_cyc >= step_cyc ||
          instant_cyc >= step_cyc) begin
        $display("ERROR: second step expected after the realignment and the instant seen at %0d",
                 step_cyc - first_cyc);
        errors++;
      end
    end
    await_switch(base, 60000);
    gate_model.load(base, 4000, 2, list_gates, list_iv);
    traffic(40, 1000, 10, 40);
    wait_drained(200000);
  endtask

  // 64 entries of 15 ns, shorter than the 6-clock prefetch. Class 1 is open
  // in entries 0 to 31 and class 0 in the rest, 480 ns each. The engine
  // must not drift, so 60-byte frames (196 ns) keep passing.
  task automatic test_short();
    longint t_req;
    longint sw;
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;
    for (int i = 0; i < 64; i++) begin
      list_gates[i] = (i < 32) ? 8'h02 : 8'h01;
      list_iv[i] = 15;
    end
    load_list(64);

    // Requests outside the limits are ignored
    change_request(0, 960, 0, t_req);
    change_request(0, 960, 65, t_req);
    change_request(0, 0, 64, t_req);
    change_request(0, 32'h4000_0000, 64, t_req);
    wait_cycles(2000);
    if (qbv_status.change_pending || qbv_status.oper_valid || switch_pulses != 0) begin
      $display("ERROR: requests outside the limits expected ignored seen status %b, %0d switches",
               qbv_status, switch_pulses);
      errors++;
    end
    change_request(0, 960, 64, t_req);
    sw = expected_switch(0, 960, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, 960, 64, list_gates, list_iv);
    for (int i = 0; i < 60; i++) begin
      send_seq(make_frame(60, i % 2, 0, 0));
      wait_cycles($urandom_range(20, 200));
    end
    wait_drained(200000);
    begin
      longint t = longint'(local_time.ns);
      longint seen = longint'(u_dut.u_gcl.u_engine.cycle_start_q);
      if (seen != gate_model.cycle_start(t) && seen != gate_model.cycle_start(t) - 960) begin
        $display("ERROR: engine cycle start expected %0d seen %0d", gate_model.cycle_start(t), seen);
        errors++;
      end
    end
  endtask

  // Both banks hold 64 entries. We read back all 128, check the longest
  // window found among 64 entries and send traffic under each full list.
  bit     [7:0] bank_gates[2][64];
  longint       bank_iv   [2][64];

  task automatic check_readback();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 64; i++) begin
        @(posedge clk);
        read_bank  <= 1'(b);
        read_index <= QbvIndexW'(i);
        wait_cycles(4);
        if (qbv_entry.gates != bank_gates[b][i] || qbv_entry.interval != 32'(bank_iv[b][i])) begin
          $display("ERROR: read-back of bank %0d entry %0d expected %02x/%0d seen %02x/%0d", b, i,
                   bank_gates[b][i], bank_iv[b][i], qbv_entry.gates, qbv_entry.interval);
          errors++;
        end
      end
    end
  endtask

  task automatic test_banks();
    longint t_req;
    longint sw;
    longint base;
    longint cycle;
    longint longest;
    int     keep_len;
    frame_c f;
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;
    foreach (bank_gates[b, i]) begin
      bank_gates[b][i] = '0;
      bank_iv[b][i]    = 0;
    end

    // List A in bank 1: entry i opens class i mod 8 alone, so every open
    // run is one entry long
    cycle = 0;
    for (int i = 0; i < 64; i++) begin
      list_gates[i] = 8'(1 << (i % 8));
      list_iv[i] = $urandom_range(400, 900);
      cycle += list_iv[i];
      bank_gates[1][i] = list_gates[i];
      bank_iv[1][i] = list_iv[i];
    end
    load_list(64);
    check_readback();
    change_request(0, int'(cycle), 64, t_req);
    sw = expected_switch(0, cycle, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, cycle, 64, list_gates, list_iv);

    // The longest class 5 window is its longest entry. The longest frame
    // kept has ceil(0.8 (len + 24)) + 128 + 32 <= longest.
    longest = 0;
    for (int i = 5; i < 64; i += 8) if (list_iv[i] > longest) longest = list_iv[i];
    keep_len = 60;
    while ((4 * (keep_len + 1 + 24) + 4) / 5 + 160 <= longest) keep_len++;
    $display("class 5 longest window %0d ns, longest frame kept %0d bytes", longest, keep_len);
    f = make_frame(keep_len, 5, 0, 0);
    send_seq(f);
    f = make_frame(keep_len + 1, 5, 0, 0);
    f.expect_drop = 1;
    send_seq(f);
    wait_drained(200000);
    traffic(150, 200, 20, 60);
    wait_drained(400000);

    // List B in bank 0 with random gates, its last entry cut by the cycle
    cycle = 0;
    for (int i = 0; i < 64; i++) begin
      list_gates[i] = 8'($urandom()) | 8'(1 << (i % 8));
      list_iv[i] = $urandom_range(400, 900);
      cycle += list_iv[i];
      bank_gates[0][i] = list_gates[i];
      bank_iv[0][i] = list_iv[i];
    end
    cycle -= 150;
    load_list(64);
    check_readback();

    // The table of list B is built while list A carries traffic. That
    // traffic drains well before the switch 400 us later.
    base = longint'(local_time.ns) + 400000;
    change_request(base, int'(cycle), 64, t_req);
    sw = expected_switch(base, cycle, t_req);
    traffic(100, 200, 20, 60);
    wait_drained(100000);
    await_switch(sw, 200000);
    gate_model.load(sw, cycle, 64, list_gates, list_iv);
    if (qbv_status.oper_bank != 1'b0) begin
      $display("ERROR: oper bank after the second switch expected 0 seen 1");
      errors++;
    end
    traffic(150, 200, 20, 60);
    wait_drained(400000);
    check_readback();
  endtask

  // Minimum frames back to back with the slowest buffer: 10 Gb/s needs one
  // 60-byte frame (84 bytes on the wire) every 24.2 clocks
  // First start and last end of a run of frames, which strict priority
  // sends in another order than they were queued
  function automatic void run_span(frame_c run[$], output longint first_start,
                                   output longint last_start, output longint last_end);
    first_start = run[0].start_cyc;
    last_start  = run[0].start_cyc;
    last_end    = run[0].end_cyc;
    foreach (run[i]) begin
      if (run[i].start_cyc < first_start) first_start = run[i].start_cyc;
      if (run[i].start_cyc > last_start) last_start = run[i].start_cyc;
      if (run[i].end_cyc > last_end) last_end = run[i].end_cyc;
    end
  endfunction

  task automatic test_rate();
    frame_c run[$];
    longint first_start;
    longint last_start;
    longint last_end;
    real    per_frame;
    eth_duty       = 100;
    bufm_lat_min   = 8;
    bufm_ready_pct = 100;
    for (int i = 0; i < 300; i++) begin
      run.push_back(make_frame(60, $urandom_range(0, 7), 0, 0));
      send_seq(run[i]);
    end
    wait_drained(100000);
    run_span(run, first_start, last_start, last_end);
    per_frame = real'(last_end - first_start + 1) / 300.0;
    $display("minimum frames: %0.2f clocks per frame with 8 clocks of buffer latency", per_frame);
    if (per_frame > 24.2) begin
      $display("ERROR: clocks per 60-byte frame expected <= 24.2 seen %0.2f", per_frame);
      errors++;
    end
  endtask

  // Staging and commit: long queues of mixed lengths on a paced MAC. Each
  // frame after the first of a round is requested near the end of the one
  // before, and frames longer than the 8-beat start threshold wait for it.
  // Back-to-back 60-byte frames (84 bytes on the wire, 24.19 clocks) into a
  // MAC at exactly 10 Gb/s, from seq, from hold and from both, with 8 and
  // then 11 clocks of buffer latency. Each frame must start in the first
  // clock the MAC takes a beat after the one before.
  task automatic test_line_rate();
    string sources[3] = '{"seq", "hold", "seq and hold"};
    eth_line       = 1;
    bufm_ready_pct = 100;
    wait_cycles(50);
    for (int round = 0; round < 6; round++) begin
      int     phase = round % 3;
      frame_c run[$];
      longint first_start;
      longint last_start;
      longint last_end;
      real    per_frame;
      int     idle = 0;
      bufm_lat_min = (round < 3) ? 8 : 11;
      bufm_lat_max = bufm_lat_min;
      for (int i = 0; i < 300; i++) begin
        run.push_back(make_frame(60, $urandom_range(0, 7), 0, 0));
        if (phase == 0 || (phase == 2 && i % 2 == 0)) send_seq(run[i]);
        else send_hold(run[i], longint'(sched_time.ns) - 1000, 0);
      end
      wait_drained(100000);
      run_span(run, first_start, last_start, last_end);
      foreach (line_idle_cyc[i]) begin
        if (line_idle_cyc[i] > first_start && line_idle_cyc[i] < last_start) idle++;
      end
      line_idle_cyc.delete();
      per_frame = real'(last_start - first_start) / 299.0;
      $display("line rate, %s, buffer latency %0d: %0.3f clocks per frame (%0.5f a clock), %0d idle",
               sources[phase], bufm_lat_min, per_frame, 1.0 / per_frame, idle);
      if (idle != 0 || per_frame > 24.2) begin
        $display("ERROR: %s: frames expected back to back at 24.19 clocks seen %0.3f, %0d idle",
                 sources[phase], per_frame, idle);
        errors++;
      end
      wait_cycles(200);
    end
  endtask

  task automatic test_staging();
    int rounds = 6;
    eth_paced = 1;
    for (int round = 0; round < rounds; round++) begin
      bufm_lat_min   = (round % 2 == 0) ? 2 : 8;
      bufm_ready_pct = (round < 3) ? 100 : 60;
      for (int i = 0; i < 40; i++) begin
        int len;
        len = (i % 4 == 0) ? $urandom_range(60, 64) :
              (i % 4 == 1) ? $urandom_range(65, 200) : $urandom_range(200, 1500);
        send_seq(make_frame(len, $urandom_range(0, 7), ($urandom_range(0, 4) == 0),
                            $urandom_range(0, 1)));
      end
      wait_drained(200000);
    end
    $display("staging: %0d clocks of first-beat offers checked, %0d requests on an idle port,",
             offers_checked, idle_requests);
    $display("staging: %0d requests behind a frame near its end", ahead_requests);
    if (offers_checked < 40 * rounds) begin
      $display("ERROR: clocks of first-beat offers expected >= %0d seen %0d", 40 * rounds,
               offers_checked);
      errors++;
    end
    if (idle_requests != rounds) begin
      $display("ERROR: requests on an idle port expected %0d seen %0d", rounds, idle_requests);
      errors++;
    end
  endtask

  // Lookup of the running entry in a 64-entry list. Every entry has its own
  // gate pattern, so the monitor tells entries apart.
  longint look_ends[64];

  function automatic void look_list(int zeros, int long_entry_ns);
    longint sum = 0;
    for (int i = 0; i < 64; i++) begin
      list_gates[i] = 8'(i * 37 + 11);
      if (i < zeros) list_iv[i] = 0;
      else if (i == 0 || i == 31 || i == 63) list_iv[i] = long_entry_ns;
      else list_iv[i] = $urandom_range(300, 700);
      sum += list_iv[i];
      look_ends[i] = sum;
    end
  endfunction

  // A step whose realignment looks up exactly local ns target. The lookup
  // takes local time a fixed number of clocks after the step edge, measured
  // on the step before.
  longint find_lag = -1;

  task automatic step_to(longint target);
    @(negedge clk);
    step_target = {target[63:0], 32'h8000_0000} - 96'(find_lag) * {56'd0, incr_q};
    step_aimed = 1'b1;
    step_requests++;
    @(posedge clk);
    while (steps_done != step_requests) @(posedge clk);
    last_step_cyc = cyc;
    @(posedge clk);
  endtask

  task automatic await_find(string what, int expect_index, longint expect_pos);
    longint start = cyc;
    while ((find_waiting || find_cyc < last_step_cyc) && cyc < start + 2000) @(posedge clk);
    if (find_waiting || find_cyc < last_step_cyc) begin
      $display("ERROR: %s: lookup expected seen none", what);
      errors++;
      return;
    end
    // Latency from the step edge: remainder, then the lookup
    find_lag = find_cyc - 1 - step_cyc;
    $display("%s: position %0d found entry %0d, settled %0d clocks after the lookup started", what,
             find_pos, find_index, find_settle_cyc - find_cyc);
    if (expect_pos >= 0 && find_pos != expect_pos) begin
      $display("ERROR: %s: lookup position expected %0d seen %0d", what, expect_pos, find_pos);
      errors++;
    end
    if (expect_index >= 0 && find_index != expect_index) begin
      $display("ERROR: %s: entry expected %0d seen %0d", what, expect_index, find_index);
      errors++;
    end
    if (find_settle_cyc - find_cyc > 9) begin
      $display("ERROR: %s: lookup to settled expected <= 9 clocks seen %0d", what,
               find_settle_cyc - find_cyc);
      errors++;
    end
  endtask

  task automatic test_lookup();
    longint t_req;
    longint sw;
    longint base;
    longint cycle;
    longint cs;
    int     targets[3] = '{0, 31, 63};
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;

    // Steps into the first, a middle and the last entry, forward and back
    look_list(0, 3000);
    cycle = look_ends[63];
    load_list(64);
    change_request(0, int'(cycle), 64, t_req);
    sw = expected_switch(0, cycle, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, cycle, 64, list_gates, list_iv);
    wait_cycles(200);
    do_step(100000);
    await_find("calibration step", -1, -1);
    for (int n = 0; n < 6; n++) begin
      int     k = targets[n%3];
      longint start = (k == 0) ? 0 : look_ends[k-1];
      longint ahead = (n < 3) ? 100000 : -100000;
      wait_cycles(300);
      cs = gate_model.cycle_start(longint'(local_time.ns) + ahead);
      step_to(cs + start + 1500);
      await_find($sformatf("step %0d ns into entry %0d", ahead, k), k, start + 1500);
      traffic(10, 400, 0, 30);
    end

    // A step onto the end of entry 31: the lookup sees a position equal to
    // that end and must take entry 32
    wait_cycles(300);
    cs = gate_model.cycle_start(longint'(local_time.ns) + 50000);
    step_to(cs + look_ends[31]);
    await_find("step onto the end of entry 31", 32, look_ends[31]);
    wait_drained(100000);

    // Switches into the first, a middle and the last entry. The entries in
    // front of it have interval 0, so the new cycle starts in it.
    foreach (targets[n]) begin
      int k = targets[n];
      look_list(k, 1200);
      cycle = look_ends[63];
      load_list(64);
      base = longint'(local_time.ns) + 30000;
      change_request(base, int'(cycle), 64, t_req);
      sw = expected_switch(base, cycle, t_req);
      await_switch(sw, 40000);
      gate_model.load(sw, cycle, 64, list_gates, list_iv);
      while (find_waiting || find_cyc < cyc - 20) @(posedge clk);
      $display("switch into entry %0d: position %0d found entry %0d, settled %0d clocks after", k,
               find_pos, find_index, find_settle_cyc - find_cyc);
      if (find_index != k || find_settle_cyc - find_cyc > 9) begin
        $display("ERROR: switch found entry %0d in %0d clocks expected entry %0d in <= 9", find_index,
                 find_settle_cyc - find_cyc, k);
        errors++;
      end
      wait_cycles(3000);
    end
    if (gate_samples < 10000) begin
      $display("ERROR: gate monitor samples expected >= 10000 seen %0d", gate_samples);
      errors++;
    end
  endtask

  // A 9,212-byte frame of class 0 is ready 3 us before a switch instant W,
  // with class 0 open in the running list. It needs 7,518 ns with the start
  // allowance. The new list closes class 0 at W, at W + 3 us, or at
  // W + 10 us. Only in the last case may it start before W.
  task automatic test_switch_guard();
    longint t_req;
    longint sw;
    longint base;
    longint close;
    longint wire_ns;
    frame_c jumbo;
    frame_c big;
    int     open_ns[3] = '{0, 3000, 10000};
    eth_duty   = 45;
    eth_paced  = 1;
    gate_model = new();
    qbv_ctl.enable <= 1'b1;

    // Running list: class 0 always open, class 1 open 3 us in 20 us
    list_gates[0] = 8'hFF;
    list_iv[0] = 3000;
    list_gates[1] = 8'hFD;
    list_iv[1] = 17000;
    load_list(2);
    change_request(0, 20000, 2, t_req);
    sw = expected_switch(0, 20000, t_req);
    await_switch(sw, 40000);
    gate_model.load(sw, 20000, 2, list_gates, list_iv);

    foreach (open_ns[n]) begin
      // New list: class 0 open for open_ns from the cycle start, then shut
      // for 2 us, then open for 10 us; class 1 open throughout
      if (open_ns[n] == 0) begin
        list_gates[0] = 8'hFE;
        list_iv[0] = 2000;
        list_gates[1] = 8'hFF;
        list_iv[1] = 10000;
        list_gates[2] = 8'hFE;
        list_iv[2] = 8000;
      end else begin
        list_gates[0] = 8'hFF;
        list_iv[0] = open_ns[n];
        list_gates[1] = 8'hFE;
        list_iv[1] = 2000;
        list_gates[2] = 8'hFF;
        list_iv[2] = 18000 - open_ns[n];
      end
      load_list(3);
      base = longint'(local_time.ns) + 30000;
      change_request(base, 20000, 3, t_req);
      sw = expected_switch(base, 20000, t_req);

      // A class 1 frame too long for the running list but not for the new
      // one waits for the switch instead of being dropped
      if (n == 0) begin
        big = make_frame(5000, 1, 0, 0);
        send_seq(big);
      end

      while (longint'(local_time.ns) < sw - 3000) @(posedge clk);
      jumbo = make_frame(9212, 0, 0, 0);
      send_seq(jumbo);
      await_switch(sw, 40000);
      gate_model.load(sw, 20000, 3, list_gates, list_iv);
      wait_drained(100000);

      wire_ns = (4 * (9212 + 24) + 4) / 5;
      close = (open_ns[n] == 0) ? sw + 12000 : (longint'(jumbo.start_local.ns) < sw) ? sw + open_ns[n] :
          sw + open_ns[n] + 12000;
      $display("new list open %0d ns at W: jumbo started %0d ns from W, ends %0d ns before its close",
               open_ns[n], longint'(jumbo.start_local.ns) - sw,
               close - longint'(jumbo.start_local.ns) - wire_ns);
      if (longint'(jumbo.start_local.ns) + wire_ns > close) begin
        $display("ERROR: jumbo end expected by %0d seen %0d", close,
                 longint'(jumbo.start_local.ns) + wire_ns);
        errors++;
      end
      if ((longint'(jumbo.start_local.ns) < sw) != (open_ns[n] == 10000)) begin
        $display("ERROR: jumbo start before W expected %0d seen %0d", open_ns[n] == 10000,
                 longint'(jumbo.start_local.ns) < sw);
        errors++;
      end
      if (n == 0 && longint'(big.start_local.ns) < sw) begin
        $display("ERROR: 5,000-byte class 1 frame start expected after W seen %0d ns before",
                 sw - longint'(big.start_local.ns));
        errors++;
      end
      wait_cycles(3000);
    end
    if (drop_pulses != 0) begin
      $display("ERROR: drops expected 0 seen %0d", drop_pulses);
      errors++;
    end
  endtask

  // Load a list into the admin bank and switch to it about 8.5 us later
  task automatic switch_to(int n, bit [7:0] g[64], longint iv[64]);
    longint t_req;
    longint base;
    longint sw;
    list_gates = g;
    list_iv    = iv;
    load_list(n);
    base = longint'(local_time.ns) + 8500;
    change_request(base, 20000, n, t_req);
    sw = expected_switch(base, 20000, t_req);
    await_switch(sw, 10000);
    gate_model.load(sw, 20000, n, g, iv);
  endtask

  // A 9,212-byte class 0 frame (7,389 ns on the wire) meets a change
  // request or an entry write to the pending list, from 6 clocks before
  // its bufm request to 6 clocks after. The running list keeps class 0
  // open. The base lies 4,296 ns after the event, inside the switch margin,
  // so the switch must come one 20 us cycle later. The new list closes
  // class 0 for its first 2 us (or 12 us after a rewrite), or keeps it
  // open for 10 us. A frame requested in the clock of the event or earlier
  // leaves as committed, and the margin must still get it off the wire
  // before W. Every frame must fit the running list up to W and the new
  // list after it, and none is chosen in the event's clock or the four
  // after it.
  task automatic test_switch_request();
    bit          [7:0] a_gates      [64];
    longint            a_iv         [64];
    bit          [7:0] b_gates      [2][64];
    longint            b_iv         [2][64];
    gate_model_c       old_list;
    gate_model_c       new_list;
    gate_model_c       pending_list;
    longint            lag;
    longint            w;
    int                switches;
    int                committed = 0;
    int                judged = 0;
    int                overran = 0;
    eth_duty         = 45;
    eth_paced        = 1;
    gate_model       = new();
    gate_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    qbv_ctl.enable <= 1'b1;

    a_gates[0] = 8'hFF;
    a_iv[0]    = 20000;
    old_list   = new();
    old_list.load(0, 20000, 1, a_gates, a_iv);

    for (int kind = 0; kind < 2; kind++) begin
      for (int closing = 0; closing < 2; closing++) begin
        // b[0] is the list before the event (pending for a rewrite), b[1] after it
        b_gates[1][0] = 8'hFF;
        b_iv[1][0]    = 10000;
        b_gates[1][1] = 8'hFE;
        b_iv[1][1]    = 2000;
        b_gates[1][2] = 8'hFF;
        b_iv[1][2]    = 8000;
        b_gates[0]    = b_gates[1];
        b_iv[0]       = b_iv[1];
        if (kind == 0 && closing == 1) begin
          b_gates[1][0] = 8'hFE;
          b_iv[1][0]    = 2000;
          b_gates[1][1] = 8'hFF;
          b_iv[1][1]    = 10000;
          b_gates[1][2] = 8'hFE;
          b_iv[1][2]    = 8000;
        end else if (kind == 1) begin
          b_gates[1][0] = closing ? 8'hFE : 8'hFD;
        end

        // d = 99 is the calibration run without an event
        for (int d = 99; d >= -6; d = (d == 99) ? 6 : d - 1) begin
          frame_c f;
          switch_to(1, a_gates, a_iv);
          wait_cycles(200);
          list_gates = b_gates[kind == 1 ? 0 : 1];
          list_iv    = b_iv[kind == 1 ? 0 : 1];
          load_list(3);
          switches      = switch_pulses;
          f             = make_frame(9212, 0, 0, 0);
          timed_frame   = f;
          timed_rewrite = (kind == 1);
          timed_entry.gates    = b_gates[1][0];
          timed_entry.interval = 32'(b_iv[1][0]);
          timed_event_k = (d == 99) ? -10 : lag + d;
          timed_event_cyc = -1;
          @(posedge clk);
          timed_k = 0;

          // Without an event only a rewrite run has a switch
          if (d != 99 || kind == 1) begin
            repeat (20000) if (switch_pulses == switches) @(posedge clk);
            gate_model.load(timed_base, 20000, 3, b_gates[d == 99 ? 0 : 1],
                            b_iv[d == 99 ? 0 : 1]);
          end
          wait_drained(40000);
          if (d == 99) begin
            lag = f.raise_cyc - timed_arm_cyc;
            $display("%s, %s: request %0d clocks after arming", kind ? "rewrite" : "change",
                     closing ? "closing" : "open", lag);
            wait_cycles(3000);
            continue;
          end

          // Switch instant of the event's request. The frames are checked
          // against the cycle start the switch was seen at, so that a wrong
          // instant also shows as frames in a closed gate.
          w = expected_switch(timed_base, 20000, timed_event_ns);
          if (switch_seen_ns < w || switch_seen_ns > w + 14) begin
            $display("ERROR: switch instant expected %0d seen %0d", w, switch_seen_ns);
            errors++;
          end
          if (switch_seen_ns >= timed_base) begin
            w = timed_base + (switch_seen_ns - timed_base) / 20000 * 20000;
          end
          new_list = new();
          new_list.load(w, 20000, 3, b_gates[1], b_iv[1]);
          pending_list = new();
          pending_list.load(w, 20000, 3, b_gates[0], b_iv[0]);

          if (d >= 0 && f.raise_cyc - timed_arm_cyc != lag) begin
            $display("ERROR: stimulus: request expected %0d clocks after arming seen %0d", lag,
                     f.raise_cyc - timed_arm_cyc);
            errors++;
          end
          if (f.raise_cyc <= timed_event_cyc) begin
            // Judged before the event, so it fits what was known then
            committed++;
            if (kind == 1) check_across(f, old_list, pending_list, w, "committed");
            check_across(f, old_list, new_list, w, "committed");
            begin
              longint close;
              close = close_across(old_list, new_list, w, longint'(f.start_local.ns), 0);
              if (close >= 0 && close < longint'(f.start_local.ns) + 7389) overran++;
            end
          end else begin
            judged++;
            if (f.raise_cyc <= timed_event_cyc + 5) begin
              $display("ERROR: frame %0d request expected at least 6 clocks after the event seen %0d",
                       f.id, f.raise_cyc - timed_event_cyc);
              errors++;
            end
            check_across(f, old_list, new_list, w, "judged");
            if (!closing && longint'(f.start_local.ns) >= w) begin
              $display("ERROR: frame %0d start expected before W seen %0d ns after", f.id,
                       longint'(f.start_local.ns) - w);
              errors++;
            end
          end
          $display("%s, %s, event %0d clocks after the planned request (%0d after the request): start %0d ns from W, %s",
                   kind ? "rewrite" : "change", closing ? "closing" : "open", d,
                   timed_event_cyc - f.raise_cyc, longint'(f.start_local.ns) - w,
                   (f.raise_cyc <= timed_event_cyc) ? "left as committed" : "judged");
          wait_cycles(100);
        end
      end
    end
    $display("%0d frames left as committed (%0d ran into a gate the new list closes), %0d judged",
             committed, overran, judged);
    if (overran != 0) begin
      $display("ERROR: committed frames expected off the wire before a closed gate seen %0d late",
               overran);
      errors++;
    end
    if (committed != 28 || judged != 24) begin
      $display("ERROR: committed and judged frames expected 28 and 24 seen %0d and %0d",
               committed, judged);
      errors++;
    end
    if (drop_pulses != 0) begin
      $display("ERROR: drops expected 0 seen %0d", drop_pulses);
      errors++;
    end
  endtask

  // A class 2 head whose only window is the first 5 us of the new list's
  // cycle starts in that window. The longest frame kept for it needs
  // 4,968 ns with the start allowance, 32 ns short of the window.
  task automatic test_switch_open();
    bit          [7:0] a_gates [64];
    longint            a_iv    [64];
    bit          [7:0] b_gates [64];
    longint            b_iv    [64];
    gate_model_c       old_list;
    gate_model_c       new_list;
    int                lens    [4] = '{6026, 6020, 5000, 1000};
    longint            t_req;
    longint            base;
    longint            w;
    eth_duty         = 45;
    eth_paced        = 1;
    gate_model       = new();
    gate_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    qbv_ctl.enable <= 1'b1;

    a_gates[0] = 8'hFB;
    a_iv[0]    = 20000;
    b_gates[0] = 8'hFF;
    b_iv[0]    = 5000;
    b_gates[1] = 8'hFB;
    b_iv[1]    = 15000;
    old_list   = new();
    old_list.load(0, 20000, 1, a_gates, a_iv);

    foreach (lens[i]) begin
      frame_c f;
      switch_to(1, a_gates, a_iv);
      list_gates = b_gates;
      list_iv    = b_iv;
      load_list(2);
      base = longint'(local_time.ns) + 9000;
      change_request(base, 20000, 2, t_req);
      w = expected_switch(base, 20000, t_req);
      wait_cycles(400);
      f = make_frame(lens[i], 2, 0, 0);
      send_seq(f);
      await_switch(w, 10000);
      gate_model.load(w, 20000, 2, b_gates, b_iv);
      new_list = new();
      new_list.load(w, 20000, 2, b_gates, b_iv);
      wait_drained(40000);
      if (!f.done) continue;
      check_across(f, old_list, new_list, w, "first window");
      $display("%0d bytes: requested %0d clocks after the switch pulse, start %0d ns after W, %0d ns to spare",
               lens[i], f.raise_cyc - switch_seen_cyc, longint'(f.start_local.ns) - w,
               w + 5000 - longint'(f.start_local.ns) - (4 * (lens[i] + 24) + 4) / 5);
      if (f.raise_cyc > switch_seen_cyc + 4) begin
        $display("ERROR: %0d-byte class 2 frame request expected at most 4 clocks after the switch pulse seen %0d",
                 lens[i], f.raise_cyc - switch_seen_cyc);
        errors++;
      end
      if (longint'(f.start_local.ns) < w || longint'(f.start_local.ns) >= w + 5000) begin
        $display("ERROR: %0d-byte class 2 frame start expected in [W, W + 5000) seen %0d ns from W",
                 lens[i], longint'(f.start_local.ns) - w);
        errors++;
      end
      wait_cycles(100);
    end
    if (drop_pulses != 0) begin
      $display("ERROR: drops expected 0 seen %0d", drop_pulses);
      errors++;
    end
  endtask

  // Switch instant moved under a committed frame. The running list closes
  // class 0 for the first half of its 8 us cycle, the pending list opens it
  // for the first half of its own, and W lies 100 ns before the running list
  // closes class 0. A 400-byte class 0 frame (468 ns with the allowance)
  // reaches its queue head about 140 ns before W. An entry write to the
  // pending list or a change request with the same values then moves the
  // switch, before W, in the first clock whose local time is at or past W,
  // or in the switch clock after it. The running list stays in force, so the
  // frame must wait for its next window there. Without an event, or with an
  // entry write after the switch clock, the switch stays at W and the frame
  // starts in the new list's first window.
  longint move_w = -1;
  longint move_w_cyc;
  longint move_switch_cyc;

  always @(posedge clk) begin
    if (move_w >= 0 && move_w_cyc < 0 && longint'(local_time.ns) >= move_w) move_w_cyc <= cyc;
    if (u_dut.u_gcl.switch_now) move_switch_cyc <= cyc;
  end

  // One-clock strobe of an entry write of the pending list's entry 0 or a
  // change request, in the first clock whose local time is at or past at_ns
  // and later_clocks after that
  task automatic strobe_at(bit request, longint at_ns, int later_clocks, output longint strobe_cyc,
                           output longint strobe_ns);
    @(negedge clk);
    while (longint'(local_time.ns) < at_ns) @(negedge clk);
    repeat (later_clocks) @(negedge clk);
    strobe_cyc = cyc;
    strobe_ns  = longint'(local_time.ns);
    if (request) begin
      qbv_ctl.change_request <= 1'b1;
    end else begin
      qbv_ctl.entry_write    <= 1'b1;
      qbv_ctl.entry_index    <= '0;
      qbv_ctl.entry.gates    <= 8'hFF;
      qbv_ctl.entry.interval <= 32'd4000;
    end
    @(negedge clk);
    qbv_ctl.change_request <= 1'b0;
    qbv_ctl.entry_write    <= 1'b0;
  endtask

  typedef struct {
    string  name;
    bit     event_on;
    bit     request;
    longint at_from_w;
    int     later_clocks;
    bit     moves;
  } move_case_t;

  task automatic test_switch_move();
    move_case_t        cases     [6] = '{
        '{"no event", 0, 0, 0, 0, 0},
        '{"entry write 35 ns before W", 1, 0, -35, 0, 1},
        '{"change request 6 ns before W", 1, 1, -6, 0, 1},
        '{"entry write in the first clock at W", 1, 0, 0, 0, 1},
        '{"change request in the switch clock", 1, 1, 0, 1, 1},
        '{"entry write after the switch clock", 1, 0, 0, 2, 0}
    };
    bit          [7:0] run_gates     [64];
    longint            run_iv        [64];
    bit          [7:0] new_gates     [64];
    longint            new_iv        [64];
    gate_model_c       run_list;
    gate_model_c       new_list;
    longint            t_req;
    longint            base;
    longint            sw;
    longint            w;
    longint            w_in_force;
    longint            strobe_cyc;
    longint            strobe_ns;
    longint            start;
    int                switches;
    eth_duty         = 45;
    eth_paced        = 1;
    gate_model       = new();
    gate_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    qbv_ctl.enable <= 1'b1;

    run_gates[0] = 8'hFE;
    run_iv[0]    = 4000;
    run_gates[1] = 8'hFF;
    run_iv[1]    = 4000;
    new_gates[0] = 8'hFF;
    new_iv[0]    = 4000;
    new_gates[1] = 8'hFE;
    new_iv[1]    = 4000;

    foreach (cases[n]) begin
      frame_c f;

      // Running list
      list_gates = run_gates;
      list_iv    = run_iv;
      load_list(2);
      base = longint'(local_time.ns) + 9000;
      change_request(base, 8000, 2, t_req);
      sw = expected_switch(base, 8000, t_req);
      await_switch(sw, 10000);
      gate_model.load(sw, 8000, 2, run_gates, run_iv);
      run_list = new();
      run_list.load(sw, 8000, 2, run_gates, run_iv);

      // Pending list, due 100 ns before the running list closes class 0
      w = run_list.cycle_start(longint'(local_time.ns) + 20000) + 8000 - 100;
      list_gates = new_gates;
      list_iv    = new_iv;
      load_list(2);
      change_request(w, 8000, 2, t_req);
      if (expected_switch(w, 8000, t_req) != w) begin
        $display("ERROR: stimulus: switch instant expected at the base %0d seen %0d", w,
                 expected_switch(w, 8000, t_req));
        errors++;
      end
      move_w_cyc      = -1;
      move_switch_cyc = -1;
      move_w          = w;

      while (longint'(local_time.ns) < w - 150) @(posedge clk);
      f = make_frame(400, 0, 0, 0);
      send_seq(f);

      strobe_cyc = -1;
      switches   = switch_pulses;
      if (cases[n].event_on) begin
        strobe_at(cases[n].request, w + cases[n].at_from_w, cases[n].later_clocks, strobe_cyc,
                  strobe_ns);
      end
      // An event after the switch clock comes after the switch pulse
      w_in_force = cases[n].moves ? expected_switch(w, 8000, strobe_ns) : w;
      if (switch_pulses == switches) begin
        await_switch(w_in_force, 20000);
      end else if (switch_seen_ns < w_in_force || switch_seen_ns > w_in_force + 14) begin
        $display("ERROR: switch instant expected %0d seen local %0d", w_in_force, switch_seen_ns);
        errors++;
      end
      gate_model.load(w_in_force, 8000, 2, new_gates, new_iv);
      new_list = new();
      new_list.load(w_in_force, 8000, 2, new_gates, new_iv);
      wait_drained(20000);
      move_w = -1;
      if (!f.done) continue;

      // The list in force: the running one up to the instant of the switch,
      // the new one from it
      check_across(f, run_list, new_list, w_in_force, cases[n].name);
      start = longint'(f.start_local.ns);
      $display("%s: strobe %0d and request %0d clocks from the first clock at W, switch %0d ns after W, frame %0d ns to %0d ns from W",
               cases[n].name, cases[n].event_on ? strobe_cyc - move_w_cyc : 0,
               f.raise_cyc - move_w_cyc, w_in_force - w, start - w,
               start + (4 * (400 + 24) + 4) / 5 - w);

      // Without an event the switch clock follows the first clock at W
      if (!cases[n].event_on && move_switch_cyc != move_w_cyc + 1) begin
        $display("ERROR: switch clock expected 1 clock after the first clock at W seen %0d",
                 move_switch_cyc - move_w_cyc);
        errors++;
      end

      // A moved switch leaves the frame to the running list's next window,
      // which opens 4,100 ns after W; otherwise it starts in the new list's
      // first window
      if (cases[n].moves && (start < w + 4100 || start >= w + 8100)) begin
        $display("ERROR: %s: start expected in the running list's window [W + 4100, W + 8100) seen %0d ns from W",
                 cases[n].name, start - w);
        errors++;
      end
      if (!cases[n].moves && (start < w || start >= w + 4000)) begin
        $display("ERROR: %s: start expected in the new list's window [W, W + 4000) seen %0d ns from W",
                 cases[n].name, start - w);
        errors++;
      end
      wait_cycles(100);
    end
    if (drop_pulses != 0) begin
      $display("ERROR: drops expected 0 seen %0d", drop_pulses);
      errors++;
    end
  endtask

  // Held frames on an idle port whose S + need lies a few ns before, at or
  // after the close of their window. Class 4 is open for the first 10 us of
  // a 20 us cycle. A frame that fits starts 1 or 2 clocks after S, and one
  // that does not waits for the next window.
  task automatic test_guard_edge();
    int     lens   [4] = '{60, 1514, 4937, 9212};
    int     offsets[5] = '{-3, -1, 0, 1, 3};
    longint t_req;
    longint sw;
    longint base;
    eth_duty         = 45;
    eth_paced        = 1;
    gate_model       = new();
    gate_check_after = 0;
    qbv_ctl.enable <= 1'b1;

    list_gates[0] = 8'h10;
    list_iv[0]    = 10000;
    list_gates[1] = 8'hEF;
    list_iv[1]    = 10000;
    load_list(2);
    base = longint'(local_time.ns) + 9000;
    change_request(base, 20000, 2, t_req);
    sw = expected_switch(base, 20000, t_req);
    await_switch(sw, 20000);
    gate_model.load(sw, 20000, 2, list_gates, list_iv);

    foreach (lens[i]) begin
      foreach (offsets[j]) begin
        frame_c f;
        longint close;
        longint need;
        close = gate_model.cycle_start(longint'(local_time.ns)) + 40000 + 10000;
        need  = (4 * (lens[i] + 24) + 4) / 5 + 128;
        f     = make_frame(lens[i], 4, 0, 0);
        send_hold(f, 64'(close - need + offsets[j]), 1000);
        f.sched.frac = '0;
        wait_drained(100000);
        if (!f.done) continue;
        $display("%0d bytes, S + need %0d ns from the close: start %0d clocks after S", lens[i],
                 offsets[j], f.start_cyc - f.due_cyc);
        if (offsets[j] <= 0 && f.start_cyc - f.due_cyc > 2) begin
          $display("ERROR: %0d-byte frame with S + need %0d ns from the close start expected within 2 clocks of S seen %0d",
                   lens[i], offsets[j], f.start_cyc - f.due_cyc);
          errors++;
        end
        if (offsets[j] > 0 && longint'(f.start_local.ns) < close + 10000) begin
          $display("ERROR: %0d-byte frame with S + need %0d ns after the close start expected in the next window seen %0d ns after the close",
                   lens[i], offsets[j], longint'(f.start_local.ns) - close);
          errors++;
        end
      end
    end
  endtask

  // First list requested with ENABLE set and no list in force. Every gate
  // stays open until the switch, so only a frame that would run past W is
  // judged against the new list. The new list opens class 7 alone for the
  // first 14 us of its 20 us cycle and every class for the last 6 us. A
  // first request puts W 300 us ahead, and a second one replaces it with W
  // 20 us ahead.
  localparam int PromptClocks = 12;

  gate_model_c no_list;
  gate_model_c first_list;

  task automatic await_frame(frame_c f, longint limit_cycles);
    longint start = cyc;
    while (!f.done && cyc < start + limit_cycles) @(posedge clk);
  endtask

  // A frame from seq must be requested within PromptClocks of its push and
  // a held frame must start within 2 clocks of S
  task automatic expect_prompt(string what, frame_c f, longint push_cyc, longint w);
    await_frame(f, 4000);
    if (!f.done) begin
      $display("ERROR: %s: class %0d frame of %0d bytes expected sent at once seen pending %0d ns before W",
               what, f.desc.tclass, f.bytes.size(), w - longint'(local_time.ns));
      errors++;
      return;
    end
    check_across(f, no_list, first_list, w, what);
    if (f.gated) begin
      $display("%s: held class %0d frame started %0d clocks after S", what, f.desc.tclass,
               f.start_cyc - f.due_cyc);
      if (f.start_cyc - f.due_cyc > 2) begin
        $display("ERROR: %s: held class %0d frame start expected within 2 clocks of S seen %0d",
                 what, f.desc.tclass, f.start_cyc - f.due_cyc);
        errors++;
      end
    end else begin
      $display("%s: class %0d frame requested %0d clocks after its push", what, f.desc.tclass,
               f.raise_cyc - push_cyc);
      if (f.raise_cyc - push_cyc > PromptClocks) begin
        $display("ERROR: %s: class %0d frame request expected within %0d clocks of its push seen %0d",
                 what, f.desc.tclass, PromptClocks, f.raise_cyc - push_cyc);
        errors++;
      end
    end
  endtask

  task automatic push_prompt(string what, int len, int tclass, longint w);
    frame_c f = make_frame(len, tclass, 0, 0);
    longint push_cyc = cyc;
    send_seq(f);
    expect_prompt(what, f, push_cyc, w);
  endtask

  task automatic hold_prompt(string what, int len, int tclass, longint s_ns, longint w);
    frame_c f = make_frame(len, tclass, 0, 0);
    send_hold(f, s_ns, 200);
    expect_prompt(what, f, cyc, w);
  endtask

  task automatic expect_status(string what, abt_qbv_status_t expect_status);
    if (qbv_status != expect_status) begin
      $display("ERROR: %s: QBV status expected %03b seen %03b", what, expect_status, qbv_status);
      errors++;
    end
  endtask

  task automatic test_first_request();
    bit     [7:0] b_gates[64];
    longint       b_iv   [64];
    longint       t_req;
    longint       base;
    longint       w;
    longint       never = 64'h7FFF_FFFF_FFFF_FFFF;
    frame_c       late_seq;
    frame_c       late_held;
    eth_paced  = 1;
    no_list    = new();
    first_list = new();
    qbv_ctl.enable <= 1'b1;
    wait_cycles(10);
    expect_status("enabled", 3'b000);

    // No list and none requested
    for (int c = 0; c < 8; c++) push_prompt("no list", 600, c, never);
    hold_prompt("no list", 600, 5, longint'(sched_time.ns) + 1000, never);

    // First request, W 300 us ahead
    b_gates[0] = 8'h80;
    b_iv[0]    = 14000;
    b_gates[1] = 8'hFF;
    b_iv[1]    = 6000;
    list_gates = b_gates;
    list_iv    = b_iv;
    load_list(2);
    base = longint'(local_time.ns) + 300000;
    change_request(base, 20000, 2, t_req);
    w = expected_switch(base, 20000, t_req);
    first_list.load(w, 20000, 2, b_gates, b_iv);
    wait_cycles(400);
    expect_status("far", 3'b010);
    push_prompt("far", 859, 0, w);
    hold_prompt("far", 859, 5, longint'(sched_time.ns) + 1000, w);
    hold_prompt("far", 300, 0, longint'(sched_time.ns) + 1000, w);
    push_prompt("far", 1500, 2, w);
    push_prompt("far", 1500, 7, w);

    // Steps with no list in force have no cycle to realign, so tbase waits
    // only while the switch instant is computed again
    do_step(50000);
    $display("first step held %0d clocks", step_held);
    if (step_held > step_latency + 3) begin
      $display("ERROR: first step taken expected within %0d clocks seen %0d", step_latency + 3,
               step_held);
      errors++;
    end
    do_step(30000);
    $display("second step held %0d clocks", step_held);
    if (step_held > 100) begin
      $display("ERROR: second step taken expected within 100 clocks seen %0d", step_held);
      errors++;
    end
    wait_cycles(400);
    expect_status("stepped", 3'b010);
    push_prompt("stepped", 859, 0, w);
    hold_prompt("stepped", 859, 5, longint'(sched_time.ns) + 1000, w);

    // ENABLE cleared and set again
    qbv_ctl.enable <= 1'b0;
    wait_cycles(10);
    expect_status("disabled", 3'b010);
    push_prompt("disabled", 4000, 0, w);
    qbv_ctl.enable <= 1'b1;
    wait_cycles(10);
    push_prompt("enabled again", 859, 0, w);

    // The request replaced, W 20 us ahead
    base = longint'(local_time.ns) + 20000;
    change_request(base, 20000, 2, t_req);
    w = expected_switch(base, 20000, t_req);
    first_list.load(w, 20000, 2, b_gates, b_iv);
    wait_cycles(400);
    expect_status("near", 3'b010);
    while (longint'(local_time.ns) < w - 10000) @(posedge clk);
    push_prompt("near", 859, 0, w);
    hold_prompt("near", 859, 5, w - 7000, w);
    hold_prompt("near", 300, 0, w - 5000, w);

    // 3,348 ns from 3 us before W and S + 835 ns 235 ns past W, so both
    // wait for the new list to open their gates at W + 14 us
    while (longint'(local_time.ns) < w - 3000) @(posedge clk);
    late_seq = make_frame(4000, 0, 0, 0);
    send_seq(late_seq);
    wait_cycles(20);
    push_prompt("near", 1500, 7, w);
    late_held = make_frame(859, 3, 0, 0);
    send_hold(late_held, w - 600, 200);

    await_switch(w, 10000);
    expect_status("switched", 3'b101);
    gate_model = new();
    gate_model.load(w, 20000, 2, b_gates, b_iv);
    wait_drained(20000);
    foreach (frames[i]) begin
      frame_c f = frames[i];
      if (f != late_seq && f != late_held) continue;
      if (!f.done) continue;
      check_across(f, no_list, first_list, w, "past W");
      $display("past W: class %0d frame started %0d ns after W", f.desc.tclass,
               longint'(f.start_local.ns) - w);
      if (longint'(f.start_local.ns) < w + 14000) begin
        $display("ERROR: past W: class %0d frame start expected at or after W + 14000 seen W + %0d",
                 f.desc.tclass, longint'(f.start_local.ns) - w);
        errors++;
      end
    end
    if (drop_pulses != 0) begin
      $display("ERROR: drops expected 0 seen %0d", drop_pulses);
      errors++;
    end
  endtask

  // Start-up: the closing beat, then ordinary frames
  task automatic test_startup();
    eth_duty = 70;
    for (int i = 0; i < 10; i++) send_seq(make_frame($urandom_range(60, 600), 3, 0, 0));
    wait_drained(20000);
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "startup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("step_latency=%d", step_latency)) step_latency = 3;
    process::self().srandom(seed);
    void'($urandom(seed));
    errors            = 0;
    cyc               = 0;
    next_id           = 1;
    feed_gap_pct      = 0;
    eth_duty          = 100;
    release_max       = 0;
    latency_now       = $urandom();
    csr_egate_latency = latency_now;
    for (int i = 0; i < Cells; i++) free_cells.push_back(i);
    time_acc_q  = '0;
    sched_off_q = '0;
    incr_q      = IncrNominal;
    set_time(64'd1_700_000_000_000_000_000 + 64'($urandom()));

    reset_dut();

    unique case (test_name)
      "startup":      test_startup();
      "priority":     test_priority();
      "gates":        test_gates();
      "guard":        test_guard();
      "release":      test_release();
      "jumbo":        test_jumbo();
      "sync":         test_sync();
      "backpressure": test_backpressure();
      "step":         test_step();
      "reset":        test_reset();
      "pending":      test_pending();
      "rate":         test_rate();
      "banks":        test_banks();
      "staging":      test_staging();
      "lookup":       test_lookup();
      "short":        test_short();
      "switch_guard": test_switch_guard();
      "switch_request": test_switch_request();
      "switch_open":  test_switch_open();
      "switch_move":  test_switch_move();
      "guard_edge":   test_guard_edge();
      "line_rate":    test_line_rate();
      "first_request": test_first_request();
      default: begin
        $display("ERROR: test name expected a known test seen %s", test_name);
        errors++;
      end
    endcase

    wait_cycles(50);
    if (sent_pulses != frames_out) begin
      $display("ERROR: sent pulses expected %0d seen %0d", frames_out, sent_pulses);
      errors++;
    end
    if (closing_count != resets) begin
      $display("ERROR: closing beats expected %0d seen %0d", resets, closing_count);
      errors++;
    end
    $display("%s: %0d frames sent, %0d dropped, %0d gate checks, %0d cycles", test_name,
             frames_out, drop_pulses, gate_checked, cyc);
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("FAIL: watchdog at %0d cycles", cyc);
      $finish;
    end
  end

endmodule
