// Unit testbench of abt_bufm
module tb_bufm;

  import abt_pkg::*;

  localparam int unsigned NumCells = 2048;
  localparam int unsigned Reserve = 147;
  localparam int unsigned CreditWindow = 64;
  // Latest decision after a frame's end, twice the wait the checker allows
  localparam longint DecideWindow = 32;
  localparam longint Unknown = 64'h7FFF_FFFF_FFFF_FFFF;
  // Minimum Ethernet frame interval, the slowest pace allowed at the commit
  // port when frames wait and the next unit is ready
  localparam longint CommitInterval = 8;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic                       init_done;
  abt_quota_cfg_t             quota_cfg;
  logic                       parse_bufm_valid;
  abt_beat_t                  parse_bufm_beat;
  logic                       parse_bufm_commit;
  abt_desc_t                  parse_bufm_desc;
  logic                       bufm_commit_valid;
  logic                       bufm_commit_ready;
  abt_desc_t                  bufm_commit_desc;
  logic                       reader_req_valid;
  logic                       reader_req_ready;
  logic           [CellW-1:0] reader_req_head;
  logic                       reader_req_discard;
  logic                       bufm_rdesc_valid;
  logic                       bufm_rdesc_ready;
  abt_desc_t                  bufm_rdesc;
  logic                       bufm_beat_valid;
  logic                       bufm_beat_ready;
  abt_beat_t                  bufm_beat;
  logic           [      1:0] free_valid;
  logic           [      1:0] free_ready;
  abt_free_t      [      1:0] free_req;
  logic                       bufm_csr_drop_valid;
  logic           [  CellW:0] bufm_csr_free_cells;

  abt_bufm #(
      .NumCells(NumCells)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .quota_cfg          (quota_cfg),
      .parse_bufm_valid   (parse_bufm_valid),
      .parse_bufm_beat    (parse_bufm_beat),
      .parse_bufm_commit  (parse_bufm_commit),
      .parse_bufm_desc    (parse_bufm_desc),
      .bufm_commit_valid  (bufm_commit_valid),
      .bufm_commit_ready  (bufm_commit_ready),
      .bufm_commit_desc   (bufm_commit_desc),
      .reader_req_valid   (reader_req_valid),
      .reader_req_ready   (reader_req_ready),
      .reader_req_head    (reader_req_head),
      .reader_req_discard (reader_req_discard),
      .bufm_rdesc_valid   (bufm_rdesc_valid),
      .bufm_rdesc_ready   (bufm_rdesc_ready),
      .bufm_rdesc         (bufm_rdesc),
      .bufm_beat_valid    (bufm_beat_valid),
      .bufm_beat_ready    (bufm_beat_ready),
      .bufm_beat          (bufm_beat),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free_req           (free_req),
      .bufm_csr_drop_valid(bufm_csr_drop_valid),
      .bufm_csr_free_cells(bufm_csr_free_cells)
  );

  // Test settings
  string test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned stall_pct;  // backpressure on every output, percent of cycles
  int unsigned action_pct[4];  // read, discard, free port 0, free port 1
  bit reader_hold = 1'b0;
  bit quota_sane = 1'b1;
  bit stop_traffic = 1'b0;
  int unsigned probe = 0;  // 2: requests right after reset, 1: withdraw them
  bit commit_hold = 1'b0;
  int unsigned lost_in_reset = 0;

  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : ($urandom % n);
  endfunction

  function automatic bit chance(int unsigned pct);
    return rnd(100) < pct;
  endfunction

  // Payload byte n of frame id
  function automatic logic [7:0] pattern(int unsigned id, int unsigned n);
    return 8'((id * 32'h9D) ^ (n * 32'h3B) ^ ((n >> 8) * 32'h11) ^ (id >> 8));
  endfunction

  function automatic void report(string what, longint expected, longint seen);
    $display("ERROR: %s expected %0d seen %0d", what, expected, seen);
    errors++;
  endfunction

  // Frames sent, by id
  typedef struct {
    abt_desc_t   desc;
    int unsigned cells;
    longint      t_end;
  } sent_t;

  sent_t       sent         [int unsigned];
  int unsigned next_id = 1;
  bit          committed_ids[int unsigned];

  //--------------------------------------------------------------------------
  // Admission model. A class's state is its total charged cells T; the
  // reservation holds min(T, reserve) and the shared pool the rest, in any
  // order of charges and credits. Credits land at a time the testbench can
  // only bound, so a decision that differs between the fewest and the most
  // credits possible is accepted either way and counted.
  //--------------------------------------------------------------------------
  typedef struct {
    int unsigned tclass;
    int unsigned cells;
    longint      t_early;
    longint      t_late;
  } credit_t;

  int          charged             [Classes];
  credit_t     credits             [longint];
  longint      credit_serial = 0;
  int unsigned pending             [      $];  // ids of ended committed frames, in order
  int unsigned drops_unmatched = 0;
  int unsigned admitted = 0;
  int unsigned dropped = 0;
  int unsigned ambiguous = 0;
  int unsigned commits_in = 0;
  int unsigned aborts_in = 0;

  int unsigned admitted_class      [Classes];

  function automatic int pool_size();
    int sum = 0;
    for (int c = 0; c < Classes; c++) sum += int'(quota_cfg.reserve[c]);
    return (sum + Reserve >= NumCells) ? 0 : NumCells - Reserve - sum;
  endfunction

  function automatic bit model_fits(int t[Classes], int unsigned c, int unsigned n);
    int shared_total = 0;
    int shared_new;
    for (int k = 0; k < Classes; k++) begin
      if (k != c) begin
        shared_total += (t[k] > int'(quota_cfg.reserve[k])) ? t[k] - int'(quota_cfg.reserve[k]) : 0;
      end
    end
    shared_new = (t[c] + int'(n) > int'(quota_cfg.reserve[c])) ?
        t[c] + int'(n) - int'(quota_cfg.reserve[c]) : 0;
    if (shared_new == 0) return 1'b1;
    return (shared_new <= int'(quota_cfg.shared_limit[c])) &&
        (shared_total + shared_new <= pool_size());
  endfunction

  function automatic void resolve(int unsigned id, bit was_admitted);
    int          t_pess                   [Classes];
    int          t_opt                    [Classes];
    bit          fits_pess;
    bit          fits_opt;
    int unsigned c = sent[id].desc.tclass;
    int unsigned n = sent[id].cells;
    for (int k = 0; k < Classes; k++) begin
      t_pess[k] = charged[k];
      t_opt[k]  = charged[k];
    end
    foreach (credits[i]) begin
      if (credits[i].t_late < sent[id].t_end) t_pess[credits[i].tclass] -= int'(credits[i].cells);
      if (credits[i].t_early <= sent[id].t_end + DecideWindow) begin
        t_opt[credits[i].tclass] -= int'(credits[i].cells);
      end
    end
    fits_pess = model_fits(t_pess, c, n);
    fits_opt  = model_fits(t_opt, c, n);
    if (!quota_sane) begin
      // The write port may run out of cells, so a drop is always allowed
      if (was_admitted && !fits_opt) report($sformatf("admission of frame %0d", id), 0, 1);
    end else if (fits_pess != fits_opt) begin
      ambiguous++;
    end else if (was_admitted != fits_pess) begin
      report($sformatf("admission of frame %0d (class %0d, %0d cells)", id, c, n), fits_pess,
             was_admitted);
    end
    if (was_admitted) begin
      charged[c] += int'(n);
      admitted++;
      admitted_class[c]++;
    end else begin
      dropped++;
    end
  endfunction

  // Credits older than the window are folded into charged, but only once
  // they landed before every frame still waiting for its outcome ended,
  // because a frame can be handed on long after its decision
  function automatic void fold_credits();
    longint done[$];
    longint horizon = longint'(cycle) - 4 * CreditWindow;
    if (pending.size() > 0 && sent[pending[0]].t_end < horizon) horizon = sent[pending[0]].t_end;
    foreach (credits[k]) begin
      if (credits[k].t_late < horizon) begin
        charged[credits[k].tclass] -= int'(credits[k].cells);
        done.push_back(k);
      end
    end
    foreach (done[i]) credits.delete(done[i]);
  endfunction

  function automatic void settle_pending();
    while (pending.size() > 0 && drops_unmatched >= pending.size()) begin
      resolve(pending.pop_front(), 1'b0);
      drops_unmatched--;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && bufm_csr_drop_valid) begin
      drops_unmatched++;
      settle_pending();
    end
  end

  //--------------------------------------------------------------------------
  // Write port driver
  //--------------------------------------------------------------------------
  int unsigned gap_max = 3;
  int unsigned beat_gap_pct = 5;
  longint      beats_in = 0;

  task automatic send_frame(int unsigned len, int unsigned tclass, bit commit);
    int unsigned id = next_id++;
    int unsigned beats = (len + 7) / 8;
    abt_desc_t   desc;
    desc         = '0;
    desc.len     = LenW'(len);
    desc.tclass  = ClassW'(tclass);
    desc.stream  = StreamW'(id);
    desc.seq     = SeqW'(id >> 12);
    desc.flags   = 3'(rnd(8));
    desc.ingress = {32'(rnd(32'hFFFF_FFFF)), 32'(id), 16'(rnd(65536))};
    for (int b = 0; b < beats; b++) begin
      while (b > 0 && chance(beat_gap_pct)) idle(1);
      if (stop_traffic) return;
      @(posedge clk);
      parse_bufm_valid <= 1'b1;
      for (int lane = 0; lane < 8; lane++) begin
        parse_bufm_beat.data[8*lane+:8] <= (b * 8 + lane < len) ? pattern(id, b * 8 + lane) :
            8'(rnd(256));
      end
      parse_bufm_beat.keep <= (b == beats - 1 && len % 8 != 0) ? 8'((1 << (len % 8)) - 1) : 8'hFF;
      parse_bufm_beat.last <= (b == beats - 1);
      parse_bufm_commit    <= (b == beats - 1) ? commit : 1'bx;
      parse_bufm_desc      <= (b == beats - 1) ? desc : 'x;
      beats_in++;
    end
    if (commit) begin
      sent[id] = '{desc: desc, cells: int'(abt_cells(LenW'(len))), t_end: longint'(cycle) + 1};
      pending.push_back(id);
      commits_in++;
    end else begin
      aborts_in++;
    end
  endtask

  task automatic idle(int unsigned n);
    repeat (n) begin
      @(posedge clk);
      parse_bufm_valid  <= 1'b0;
      parse_bufm_commit <= 1'bx;
    end
  endtask

  //--------------------------------------------------------------------------
  // Commit port and release of committed frames
  //--------------------------------------------------------------------------
  typedef enum int {
    ActRead,
    ActDiscard,
    ActFree0,
    ActFree1
  } action_e;

  typedef struct {
    abt_desc_t desc;
    bit        discard;
  } request_t;

  abt_desc_t held[$];  // committed, not yet released
  request_t read_queue[$];
  abt_desc_t free_queue[2][$];
  abt_desc_t rdesc_expect[$];
  abt_desc_t beat_expect[$];
  longint credit_of_read[$];  // credit of each frame being read
  int unsigned outstanding = 0;  // committed frames not yet released to a free
  longint frames_out = 0;
  longint beats_out = 0;

  always @(posedge clk) begin
    if (rst_n && bufm_commit_valid && bufm_commit_ready) begin
      automatic int unsigned id = bufm_commit_desc.ingress.ns[31:0];
      automatic abt_desc_t   expect_desc;
      if (!sent.exists(id)) begin
        report("commit of a frame that was not sent, id", 0, id);
      end else begin
        expect_desc = sent[id].desc;
        expect_desc.head = bufm_commit_desc.head;
        expect_desc.tail = bufm_commit_desc.tail;
        if (bufm_commit_desc != expect_desc)
          report($sformatf("commit descriptor of %0d", id), 0, 1);
        if (committed_ids.exists(id)) report($sformatf("commits of frame %0d", id), 1, 2);
        committed_ids[id] = 1'b1;
        while (pending.size() > 0 && pending[0] != id) begin
          if (drops_unmatched == 0) report("drop pulse for a frame skipped by commit", 1, 0);
          else drops_unmatched--;
          resolve(pending.pop_front(), 1'b0);
        end
        if (pending.size() == 0) report("commit out of order, id", 0, id);
        else resolve(pending.pop_front(), 1'b1);
        settle_pending();
      end
      held.push_back(bufm_commit_desc);
      outstanding++;
    end
  end

  // With backpressure on, the commit port also stops now and then for 100
  // to 400 cycles, so that the commit queue runs deep in every test
  int unsigned commit_burst = 0;

  always @(posedge clk) begin
    if (commit_burst != 0) begin
      commit_burst <= commit_burst - 1;
    end else if (stall_pct != 0 && rnd(3000) == 0) begin
      commit_burst <= 100 + rnd(301);
    end
    bufm_commit_ready <= !commit_hold && (commit_burst == 0) && !chance(stall_pct);
  end

  // Commit service: cycles from one frame handed on to the next, counted
  // only when the next frame had ended well before and the port was ready
  // throughout, so that the interval is the queue's own pace
  longint last_commit = -1;
  bit     ready_throughout = 1'b0;
  longint service_max = 0;
  longint service_sum = 0;
  longint service_count = 0;

  always @(posedge clk) begin
    if (rst_n && bufm_commit_valid && bufm_commit_ready) begin
      automatic int unsigned id = bufm_commit_desc.ingress.ns[31:0];
      if (last_commit >= 0 && ready_throughout && sent.exists(
              id
          ) && sent[id].t_end + 8 <= last_commit) begin
        service_sum += longint'(cycle) - last_commit;
        service_count++;
        if (longint'(cycle) - last_commit > service_max)
          service_max = longint'(cycle) - last_commit;
      end
      last_commit = longint'(cycle);
      ready_throughout = 1'b1;
    end else if (!bufm_commit_ready) begin
      ready_throughout = 1'b0;
    end
  end

  function automatic void service_reset();
    service_max   = 0;
    service_sum   = 0;
    service_count = 0;
  endfunction

  function automatic void service_check(string what);
    $display("commit service %s: one frame every %0.2f cycles on average, %0d at most (%0d frames)",
             what, real'(service_sum) / real'(service_count), service_max, service_count);
    if (service_count == 0) report({"frames waiting in the commit queue, ", what}, 1, 0);
    if (service_max > CommitInterval)
      report({"commit interval, ", what}, CommitInterval, service_max);
  endfunction

  // Release held frames to the reader, discard or a free port
  always @(posedge clk) begin
    fold_credits();
    if (!reader_hold && held.size() > 0 && read_queue.size() < 4 && free_queue[0].size() < 4 &&
        free_queue[1].size() < 4) begin
      automatic abt_desc_t   d = held.pop_front();
      automatic int unsigned pick = rnd(100);
      if (pick < action_pct[0]) begin
        read_queue.push_back('{desc: d, discard: 1'b0});
      end else if (pick < action_pct[0] + action_pct[1]) begin
        read_queue.push_back('{desc: d, discard: 1'b1});
      end else if (pick < action_pct[0] + action_pct[1] + action_pct[2]) begin
        free_queue[0].push_back(d);
      end else begin
        free_queue[1].push_back(d);
      end
    end
  end

  function automatic void add_credit(abt_desc_t d, bit bounded);
    credits[
    credit_serial++
    ] =
    '{
        tclass: d.tclass,
        cells: abt_cells(d.len),
        t_early: longint'(cycle),
        t_late: bounded ? longint'(cycle) + CreditWindow : Unknown
    };
  endfunction

  // Reader requests
  always @(posedge clk) begin
    if (!rst_n) begin
      reader_req_valid <= 1'b0;
    end else if (probe != 0) begin
      if (reader_req_valid && reader_req_ready) report("request taken before init_done", 0, 1);
      reader_req_valid   <= (probe == 2);
      reader_req_head    <= '0;
      reader_req_discard <= 1'b1;
    end else begin
      if (reader_req_valid && reader_req_ready) begin
        automatic request_t  r = read_queue.pop_front();
        automatic abt_desc_t d = r.desc;
        if (r.discard) begin
          add_credit(d, 1'b1);
          outstanding--;
        end else begin
          add_credit(d, 1'b0);
          credit_of_read.push_back(credit_serial - 1);
          rdesc_expect.push_back(d);
          beat_expect.push_back(d);
        end
      end
      if ((!reader_req_valid || reader_req_ready)) begin
        if (read_queue.size() > 0 && !chance(stall_pct)) begin
          reader_req_valid   <= 1'b1;
          reader_req_head    <= read_queue[0].desc.head;
          reader_req_discard <= read_queue[0].discard;
        end else begin
          reader_req_valid <= 1'b0;
        end
      end
    end
  end

  // Free ports
  for (genvar p = 0; p < 2; p++) begin : g_free
    always @(posedge clk) begin
      if (!rst_n) begin
        free_valid[p] <= 1'b0;
      end else if (probe != 0) begin
        if (free_valid[p] && free_ready[p]) report("free taken before init_done", 0, 1);
        free_valid[p] <= (probe == 2);
        free_req[p]   <= '0;
      end else begin
        if (free_valid[p] && free_ready[p]) begin
          add_credit(free_queue[p].pop_front(), 1'b1);
          outstanding--;
        end
        if (!free_valid[p] || free_ready[p]) begin
          if (free_queue[p].size() > 0 && !chance(stall_pct)) begin
            free_valid[p]      <= 1'b1;
            free_req[p].head   <= free_queue[p][0].head;
            free_req[p].tail   <= free_queue[p][0].tail;
            free_req[p].cells  <= abt_cells(free_queue[p][0].len);
            free_req[p].tclass <= free_queue[p][0].tclass;
          end else begin
            free_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // Descriptors read
  always @(posedge clk) begin
    bufm_rdesc_ready <= !chance(stall_pct);
    if (rst_n && bufm_rdesc_valid && bufm_rdesc_ready) begin
      if (rdesc_expect.size() == 0) begin
        report("read descriptor without a request", 0, 1);
      end else begin
        automatic abt_desc_t d = rdesc_expect.pop_front();
        if (bufm_rdesc != d) begin
          report($sformatf("read descriptor of frame %0d", d.ingress.ns[31:0]), 0, 1);
        end
      end
    end
  end

  // Beats read
  int unsigned beat_index = 0;
  bit          beat_ready_always = 1'b0;
  longint      first_beat_cycle = -1;
  longint      lead_max = 0;
  longint      lead_sum = 0;
  longint      lead_count = 0;
  longint      req_cycle                [$];

  always @(posedge clk) begin
    if (rst_n && reader_req_valid && reader_req_ready && !reader_req_discard) begin
      req_cycle.push_back(longint'(cycle));
    end
  end

  always @(posedge clk) begin
    bufm_beat_ready <= beat_ready_always || !chance(stall_pct);
    if (rst_n && bufm_beat_valid && bufm_beat_ready) begin
      if (beat_expect.size() == 0) begin
        report("beat without a request", 0, 1);
      end else begin
        automatic abt_desc_t d = beat_expect[0];
        automatic int unsigned id = d.ingress.ns[31:0];
        automatic int unsigned beats = (int'(d.len) + 7) / 8;
        automatic int unsigned rest = int'(d.len) - beat_index * 8;
        automatic logic [7:0] keep = (rest >= 8) ? 8'hFF : 8'((1 << rest) - 1);
        if (beat_index == 0) begin
          automatic longint lead = longint'(cycle) - req_cycle.pop_front();
          lead_sum += lead;
          lead_count++;
          if (lead > lead_max) lead_max = lead;
        end
        if (bufm_beat.keep != keep)
          report($sformatf("keep of frame %0d beat %0d", id, beat_index), keep, bufm_beat.keep);
        if (bufm_beat.last != (beat_index == beats - 1)) begin
          report($sformatf("last of frame %0d beat %0d", id, beat_index), beat_index == beats - 1,
                 bufm_beat.last);
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (keep[lane] && bufm_beat.data[8*lane+:8] != pattern(id, beat_index * 8 + lane)) begin
            report($sformatf("byte %0d of frame %0d", beat_index * 8 + lane, id), pattern(
                   id, beat_index * 8 + lane), bufm_beat.data[8*lane+:8]);
          end
        end
        beats_out++;
        beat_index++;
        if (bufm_beat.last || beat_index == beats) begin
          void'(beat_expect.pop_front());
          credits[credit_of_read.pop_front()].t_late = longint'(cycle) + CreditWindow;
          beat_index = 0;
          frames_out++;
          outstanding--;
        end
      end
    end
  end

  // No gap inside a frame once its first beat is out
  bit     beat_in_frame = 1'b0;
  longint bubbles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_in_frame && !bufm_beat_valid) begin
        bubbles++;
        report("beat valid inside a frame", 1, 0);
      end
      if (bufm_beat_valid && bufm_beat_ready) beat_in_frame <= !bufm_beat.last;
    end
  end

  // RAM port use
  longint link_busy = 0;
  longint data_busy = 0;
  longint link_busy0, data_busy0;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (u_dut.u_freelist.ram_en) link_busy++;
      if (u_dut.u_data.grant_write || u_dut.u_data.grant_read) data_busy++;
    end
  end

  // Lowest free count seen, and write port no-buffer marks
  longint free_min = NumCells;
  longint nobuf_marks = 0;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (bufm_csr_free_cells < free_min) free_min = bufm_csr_free_cells;
      if (u_dut.u_write.beat && u_dut.u_write.need_cell && !u_dut.u_write.prefetch_valid) begin
        nobuf_marks++;
      end
    end
  end

  // Fill of the end FIFO and wait of the end at its head
  int unsigned end_fill_max = 0;
  int unsigned end_wait = 0;
  int unsigned end_wait_max = 0;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (u_dut.u_admit.u_end_fifo.count_q > end_fill_max) begin
        end_fill_max = u_dut.u_admit.u_end_fifo.count_q;
      end
      if (u_dut.u_admit.end_fifo_valid && !u_dut.u_admit.end_fifo_pop) begin
        end_wait++;
        if (end_wait > end_wait_max) end_wait_max = end_wait;
      end else begin
        end_wait = 0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------
  function automatic void set_quota(int unsigned reserve_each, int unsigned limit_each);
    for (int c = 0; c < Classes; c++) begin
      quota_cfg.reserve[c]      = (CellW + 1)'(reserve_each);
      quota_cfg.shared_limit[c] = (CellW + 1)'(limit_each);
    end
  endfunction

  function automatic int unsigned random_len();
    int unsigned pick = rnd(100);
    if (pick < 30) return 60 + rnd(20);
    if (pick < 45) return 65;
    if (pick < 85) return 60 + rnd(1500);
    return 1500 + rnd(MaxLenReset - 1500 + 1);
  endfunction

  task automatic drain();
    int unsigned guard = 0;
    reader_hold = 1'b0;
    idle(1);
    while ((outstanding != 0 || held.size() != 0 || pending.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    idle(200);
    if (outstanding != 0) report("frames still outstanding after drain", 0, outstanding);
    if (drops_unmatched != 0) report("drop pulses without a frame after drain", 0, drops_unmatched);
    if (pending.size() != 0) report("frames without an outcome after drain", 0, pending.size());
    if (bufm_csr_free_cells != NumCells)
      report("free cells after drain", NumCells, bufm_csr_free_cells);
    if (u_dut.u_freelist.count_q + u_dut.u_freelist.fifo_count != NumCells) begin
      report("free list plus prefetch after drain", NumCells,
             u_dut.u_freelist.count_q + u_dut.u_freelist.fifo_count);
    end
  endtask

  task automatic random_traffic(int unsigned frames);
    for (int i = 0; i < frames; i++) begin
      automatic int unsigned pick = rnd(100);
      if (stop_traffic) return;
      if (pick < 12) begin
        send_frame(1 + rnd(80), rnd(8), 1'b0);
      end else if (pick < 18) begin
        send_frame(60 + rnd(MaxLenReset - 59), rnd(8), 1'b0);
      end else begin
        send_frame(random_len(), rnd(8), 1'b1);
      end
      if (gap_max != 0) idle(rnd(gap_max + 1));
    end
  endtask

  // Buffer filled by one-cell frames with the reader stopped, then jumbo
  // frames back to back
  task automatic jumbo_case();
    int unsigned fill;
    set_quota(0, NumCells);
    quota_cfg.reserve[7] = (CellW + 1)'(144);
    quota_cfg.shared_limit[7] = '0;
    quota_cfg.shared_limit[6] = '0;
    idle(10);
    reader_hold = 1'b1;
    fill = pool_size();
    $display("jumbo case: shared pool %0d cells, class 7 reserve 144", fill);
    for (int i = 0; i < fill + 4; i++) begin
      send_frame(60, rnd(6), 1'b1);
    end
    idle(100);
    $display("jumbo case: %0d cells free with %0d one-cell frames held", bufm_csr_free_cells,
             held.size());
    // Dropped by quota, then one that fits its reservation right behind it
    send_frame(MaxLenReset, 6, 1'b1);
    send_frame(MaxLenReset, 7, 1'b1);
    idle(50);
    // Aborted jumbo, then a jumbo that must be written whole even though the
    // quota drops it
    send_frame(MaxLenReset, 0, 1'b0);
    send_frame(MaxLenReset, 7, 1'b1);
    send_frame(MaxLenReset, 6, 1'b1);
    idle(100);
    $display("jumbo case: lowest free count %0d, no-buffer marks %0d", free_min, nobuf_marks);
    if (nobuf_marks != 0) report("write port no-buffer marks in the jumbo case", 0, nobuf_marks);
    drain();
  endtask

  // Full-rate 65-byte frames both ways, then jumbo frames in and out at once
  task automatic rate_case();
    longint c0, b_in0, b_out0, f_out0, c1;
    stall_pct = 0;
    beat_gap_pct = 0;
    gap_max = 0;
    beat_ready_always = 1'b1;
    action_pct = '{100, 0, 0, 0};
    set_quota(0, NumCells);
    for (int i = 0; i < 100; i++) send_frame(65, 0, 1'b1);
    c0 = longint'(cycle);
    b_in0 = beats_in;
    b_out0 = beats_out;
    f_out0 = frames_out;
    link_busy0 = link_busy;
    data_busy0 = data_busy;
    for (int i = 0; i < 2000; i++) send_frame(65, 0, 1'b1);
    c1 = longint'(cycle);
    $display(
        "rate 65-byte: in %0.3f beats/cycle (one frame per %0.2f cycles), out %0.3f beats/cycle (%0.3f frames/cycle)",
        real'(beats_in - b_in0) / real'(c1 - c0), real'(c1 - c0) / 2000.0,
        real'(beats_out - b_out0) / real'(c1 - c0), real'(frames_out - f_out0) / real'(c1 - c0));
    if (real'(beats_out - b_out0) / real'(c1 - c0) < 0.99) begin
      report("65-byte output rate, beats per 1000 cycles", 1000,
             1000 * (beats_out - b_out0) / (c1 - c0));
    end
    if (real'(beats_in - b_in0) / real'(c1 - c0) < 0.99) begin
      report("65-byte input rate, beats per 1000 cycles", 1000,
             1000 * (beats_in - b_in0) / (c1 - c0));
    end
    $display("link RAM busy %0.1f%% and data RAM busy %0.1f%% of cycles with 65-byte frames",
             100.0 * real'(link_busy - link_busy0) / real'(c1 - c0),
             100.0 * real'(data_busy - data_busy0) / real'(c1 - c0));
    c0 = longint'(cycle);
    b_in0 = beats_in;
    b_out0 = beats_out;
    for (int i = 0; i < 2000; i++) send_frame(60, 0, 1'b1);
    c1 = longint'(cycle);
    $display(
        "rate 60-byte: in %0.3f beats/cycle (one frame per %0.2f cycles), out %0.3f beats/cycle",
        real'(beats_in - b_in0) / real'(c1 - c0), real'(c1 - c0) / 2000.0,
        real'(beats_out - b_out0) / real'(c1 - c0));
    if (real'(beats_out - b_out0) / real'(c1 - c0) < 0.99) begin
      report("60-byte output rate, beats per 1000 cycles", 1000,
             1000 * (beats_out - b_out0) / (c1 - c0));
    end
    for (int i = 0; i < 4; i++) send_frame(MaxLenReset, 0, 1'b1);
    c0 = longint'(cycle);
    b_in0 = beats_in;
    b_out0 = beats_out;
    for (int i = 0; i < 40; i++) send_frame(MaxLenReset, 0, 1'b1);
    c1 = longint'(cycle);
    $display("rate jumbo: in %0.3f beats/cycle, out %0.3f beats/cycle",
             real'(beats_in - b_in0) / real'(c1 - c0), real'(beats_out - b_out0) / real'(c1 - c0));
    if (real'(beats_out - b_out0) / real'(c1 - c0) < 0.99) begin
      report("jumbo output rate, beats per 1000 cycles", 1000,
             1000 * (beats_out - b_out0) / (c1 - c0));
    end
    $display("read lead under full load: mean %0.1f, max %0d cycles",
             real'(lead_sum) / real'(lead_count), lead_max);
    // Commit port held for about 600 cycles, then released with 65-byte
    // frames still arriving and the reader busy, so that the queue drains
    // while every RAM port carries full-rate traffic both ways
    service_reset();
    commit_hold <= 1'b1;
    for (int i = 0; i < 70; i++) send_frame(65, 0, 1'b1);
    commit_hold <= 1'b0;
    for (int i = 0; i < 400; i++) send_frame(65, 0, 1'b1);
    service_check("with 65-byte frames both ways");
    drain();
    // Lead of a frame read alone
    lead_sum   = 0;
    lead_count = 0;
    lead_max   = 0;
    for (int i = 0; i < 50; i++) begin
      send_frame(60 + rnd(MaxLenReset - 59), rnd(8), 1'b1);
      idle(8);
      while (outstanding != 0 || held.size() != 0 || pending.size() != 0) @(posedge clk);
      idle(20);
    end
    $display("read lead of a frame alone (request to first beat): mean %0.1f, max %0d cycles",
             real'(lead_sum) / real'(lead_count), lead_max);
  endtask

  // Back-to-back frames, most of 60 to 80 bytes, with aborts of every length
  task automatic dense_traffic(longint end_cycle);
    while (longint'(cycle) < end_cycle) begin
      automatic int unsigned pick = rnd(100);
      if (pick < 1) begin
        send_frame(60 + rnd(MaxLenReset - 59), rnd(8), 1'b0);
      end else if (pick < 4) begin
        send_frame(random_len(), rnd(8), 1'b1);
      end else if (pick < 18) begin
        send_frame(33 + rnd(48), rnd(8), 1'b0);
      end else if (pick < 22) begin
        send_frame(1 + rnd(32), rnd(8), 1'b0);
      end else begin
        send_frame(60 + rnd(21), rnd(8), 1'b1);
      end
    end
  endtask

  // Minimum frames back to back with aborts of every length that take at
  // most one cell, so that every committed frame takes one cell
  task automatic minimum_traffic(longint end_cycle);
    while (longint'(cycle) < end_cycle) begin
      automatic int unsigned pick = rnd(100);
      if (pick < 10) begin
        send_frame(1 + rnd(59), rnd(8), 1'b0);
      end else begin
        send_frame(60 + rnd(5), rnd(8), 1'b1);
      end
    end
  endtask

  // Frames handed on so far
  function automatic longint commits_out();
    return longint'(committed_ids.num());
  endfunction

  // Next unit stalled for thousands of cycles while minimum frames arrive at
  // line rate. The pool holds every one of them, so none may be dropped, and
  // all are handed on once and in order when the stall ends.
  task automatic commit_hold_case();
    stall_pct = 0;
    beat_gap_pct = 0;
    gap_max = 0;
    beat_ready_always = 1'b1;
    set_quota(0, NumCells);
    dense_traffic(longint'(cycle) + 3000);
    drain();
    for (int round = 0; round < 2; round++) begin
      automatic int unsigned admitted0 = admitted;
      automatic int unsigned dropped0 = dropped;
      automatic int unsigned ambiguous0 = ambiguous;
      automatic longint hold_from = longint'(cycle);
      automatic longint out0;
      automatic longint hold_end;
      commit_hold <= 1'b1;
      minimum_traffic(longint'(cycle) + 8000 + rnd(2000));
      idle(2 * DecideWindow);
      hold_end = longint'(cycle);
      out0 = commits_out();
      commit_hold <= 1'b0;
      service_reset();
      drain();
      $display(
          "commit hold %0d: %0d cycles, %0d frames waiting at the end, %0d admitted and %0d dropped",
          round, hold_end - hold_from, commits_out() - out0, admitted - admitted0,
          dropped - dropped0);
      service_check($sformatf("after hold %0d", round));
      if (dropped != dropped0) report("frames dropped during the hold", 0, dropped - dropped0);
      if (ambiguous != ambiguous0)
        report("decisions left open by credits", 0, ambiguous - ambiguous0);
      if (commits_out() - out0 < 800) begin
        report("frames waiting at the end of the hold", 800, commits_out() - out0);
      end
    end
  endtask

  // Next unit stalled while minimum frames of three classes arrive at line
  // rate, with quotas that run out during the stall. Class 0 reserves 200
  // cells, class 1 reserves none and class 2 reserves 50 with no shared
  // limit, and the pool is 2,048 - 147 - 1,750 = 151 cells. Frames come in
  // turn, so class 1 fills the pool with its first 151 frames before class 0
  // has used its reservation, and the admitted counts must be 200, 151 and
  // 50.
  task automatic commit_quota_case();
    int unsigned expected[3] = '{200, 151, 50};
    stall_pct = 0;
    beat_gap_pct = 0;
    gap_max = 0;
    beat_ready_always = 1'b1;
    set_quota(0, 0);
    quota_cfg.reserve[0]      = (CellW + 1)'(200);
    quota_cfg.shared_limit[0] = (CellW + 1)'(100);
    quota_cfg.shared_limit[1] = (CellW + 1)'(300);
    quota_cfg.reserve[2]      = (CellW + 1)'(50);
    quota_cfg.reserve[3]      = (CellW + 1)'(1500);
    idle(10);
    if (pool_size() != 151) report("shared pool of the quota case", 151, pool_size());
    commit_hold <= 1'b1;
    for (int i = 0; i < 1200; i++) send_frame(60, i % 3, 1'b1);
    idle(2 * DecideWindow);
    $display("commit quota: %0d no-buffer pulses during the stall", drops_unmatched);
    if (drops_unmatched != 1200 - 401)
      report("drops during the stall", 1200 - 401, drops_unmatched);
    commit_hold <= 1'b0;
    service_reset();
    drain();
    service_check("after the quota stall");
    for (int c = 0; c < 3; c++) begin
      $display("commit quota: class %0d admitted %0d of 400", c, admitted_class[c]);
      if (admitted_class[c] != expected[c]) begin
        report($sformatf("frames of class %0d admitted", c), expected[c], admitted_class[c]);
      end
    end
    if (ambiguous != 0) report("decisions left open by credits", 0, ambiguous);
  endtask

  // Reset in the middle of traffic, with requests in the first cycles after
  task automatic reset_case();
    bit traffic_done = 1'b0;
    random_traffic(1000);
    drain();
    fork
      begin
        random_traffic(100000);
        traffic_done = 1'b1;
      end
    join_none
    repeat (20000 + rnd(1000)) @(posedge clk);
    $display("reset at cycle %0d with %0d cells free, %0d frames held", cycle, bufm_csr_free_cells,
             held.size());
    stop_traffic = 1'b1;
    rst_n <= 1'b0;
    parse_bufm_valid <= 1'b0;
    repeat (3) @(posedge clk);

    // The traffic thread can drive one more beat after the stop, depending on
    // process order in the reset edge, so wait for it and clear valid again.
    while (!traffic_done) @(posedge clk);
    parse_bufm_valid <= 1'b0;
    lost_in_reset += pending.size();
    sent.delete();
    pending.delete();
    held.delete();
    read_queue.delete();
    free_queue[0].delete();
    free_queue[1].delete();
    rdesc_expect.delete();
    beat_expect.delete();
    credit_of_read.delete();
    credits.delete();
    req_cycle.delete();
    for (int c = 0; c < Classes; c++) charged[c] = 0;
    drops_unmatched = 0;
    outstanding = 0;
    beat_index = 0;
    beat_in_frame = 1'b0;
    stop_traffic = 1'b0;
    probe = 2;
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    probe = 1;
    repeat (2) @(posedge clk);
    probe = 0;
    if (init_done) report("init_done soon after reset", 0, 1);
    while (!init_done) @(posedge clk);
    if (bufm_csr_free_cells != NumCells)
      report("free cells after reset", NumCells, bufm_csr_free_cells);
    random_traffic(1500);
    drain();
  endtask

  // Watchdog
  longint unsigned watchdog = 3_000_000;

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("ERROR: watchdog expected %0d seen %0d cycles", watchdog, cycle);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stall_pct  = 20;
    action_pct = '{55, 15, 15, 15};
    set_quota(60, 400);
    parse_bufm_valid  = 1'b0;
    parse_bufm_beat   = '0;
    parse_bufm_commit = 1'b0;
    parse_bufm_desc   = '0;
    for (int c = 0; c < Classes; c++) begin
      charged[c] = 0;
      admitted_class[c] = 0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (init_done) report("init_done right after reset", 0, 1);
    while (!init_done) @(posedge clk);
    $display("init_done after %0d cycles, %0d cells free", cycle - 6, bufm_csr_free_cells);
    if (bufm_csr_free_cells != NumCells)
      report("free cells after init", NumCells, bufm_csr_free_cells);

    case (test_name)
      "random": begin
        random_traffic(3000);
        drain();
        // Tight quotas so that many frames are dropped, and a slow reader
        set_quota(20, 60);
        stall_pct = 50;
        random_traffic(1500);
        drain();
      end
      "jumbo": jumbo_case();
      "rate": rate_case();
      "reset": reset_case();
      "commit_hold": commit_hold_case();
      "commit_quota": commit_quota_case();
      "nobuf": begin
        // Reservations beyond the buffer, so the write port itself runs dry
        quota_sane = 1'b0;
        set_quota(NumCells, 0);
        reader_hold = 1'b1;
        gap_max = 0;
        for (int i = 0; i < 40; i++) send_frame(MaxLenReset - rnd(100), rnd(8), chance(90));
        idle(100);
        $display("nobuf case: %0d no-buffer marks, lowest free count %0d", nobuf_marks, free_min);
        if (nobuf_marks == 0) report("no-buffer marks with an over-reserved buffer", 1, 0);
        drain();
        random_traffic(300);
        drain();
      end
      default: report({"known test name: ", test_name}, 1, 0);
    endcase

    $display(
        "frames: %0d committed, %0d aborted, %0d admitted, %0d dropped, %0d decided within the credit window",
        commits_in, aborts_in, admitted, dropped, ambiguous);
    $display("frames read %0d, beats read %0d, lowest free count %0d", frames_out, beats_out,
             free_min);
    $display("end FIFO filled to %0d at most, an end waited %0d cycles at most", end_fill_max,
             end_wait_max);
    if (admitted + dropped + lost_in_reset != commits_in) begin
      report("outcomes of committed frames", commits_in, admitted + dropped + lost_in_reset);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
