// Per-stream sequence window of the radio-to-Ethernet path. Each committed
// frame reads its stream's window from a one-port RAM, is classified in s2
// against the highest number and a 64-number history, and its stream's new
// window is written back from s4. A frame whose stream is still in s2 or s3
// waits in s1 and then takes the new window from the write-back register
// instead of the RAM. Accepted frames leave in commit order towards hold or
// egate, dropped frames return their cells to bufm, and abt_seq_age uses the
// free RAM cycles to mark streams that have been silent too long.
module abt_seq
  import abt_pkg::*;
#(
    parameter int unsigned NumStreams = Streams
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         init_done,
    input  abt_seq_cfg_t csr_seq_cfg,
    input  abt_time_t    tbase_sched_time,

    // Commits from bufm
    input  logic      bufm_seq_commit_valid,
    output logic      bufm_seq_commit_ready,
    input  abt_desc_t bufm_seq_commit_desc,

    // Accepted frames
    output logic      seq_hold_valid,
    input  logic      seq_hold_ready,
    output abt_desc_t seq_hold_desc,
    output logic      seq_egate_valid,
    input  logic      seq_egate_ready,
    output abt_desc_t seq_egate_desc,

    // Dropped frames
    output logic      seq_bufm_free_valid,
    input  logic      seq_bufm_free_ready,
    output abt_free_t seq_bufm_free,

    // Events
    output logic                 seq_csr_drop_valid,
    output abt_drop_e            seq_csr_drop_reason,
    output logic                 seq_csr_gap_valid,
    output logic      [SeqW-1:0] seq_csr_gap_count,
    output logic                 seq_csr_resync
);

  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned WindowW = 64;
  localparam int unsigned ShiftW = $clog2(WindowW);
  localparam int unsigned RunW = 8;
  localparam int unsigned SliceW = 32;
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = WindowW / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned InFlightW = 3;
  localparam int unsigned CreditW = FifoCountW + 1;
  localparam int unsigned DescW = $bits(abt_desc_t);
  localparam int unsigned FreeW = $bits(abt_free_t);

  // Window state of one stream, one RAM word
  typedef struct packed {
    logic [ShiftW-1:0]  span;     // high minus base, saturated at 63
    logic [RunW-1:0]    run;      // out-of-window frames since the last acceptance
    logic [SliceW-1:0]  last;     // schedule time of the last acceptance, 65,536 ns units
    logic [SeqW-1:0]    high;
    logic [WindowW-1:0] history;  // bit i: number high - i was accepted
  } window_t;

  localparam int unsigned WindowStateW = $bits(window_t);

  typedef enum logic [2:0] {
    DecFirst,
    DecWindow,
    DecSlide,
    DecTimeout,
    DecResync,
    DecDuplicate,
    DecOutOfWindow,
    DecBypass
  } decision_e;

  // Start-up: valid bits live in flops, so one cycle is enough
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done = init_done_q;

  // Pipeline registers
  logic                                     valid_q1;
  logic                                     valid_q2;
  logic                                     valid_q3;
  logic                                     valid_q4;
  logic                                     valid_q5;
  logic                                     valid_q6;
  logic                                     bypass_q1;
  logic                                     bypass_q2;
  logic                                     bypass_q3;
  logic                                     bypass_q4;
  logic      [ IndexW-1:0]                  index_q1;
  logic      [ IndexW-1:0]                  index_q2;
  logic      [ IndexW-1:0]                  index_q3;
  logic      [ IndexW-1:0]                  index_q4;
  abt_desc_t                                desc_q1;
  abt_desc_t                                desc_q2;
  abt_desc_t                                desc_q3;
  abt_desc_t                                desc_q4;
  abt_desc_t                                desc_q5;
  abt_desc_t                                desc_q6;
  logic                                     known_q1;
  logic                                     known_q2;
  window_t                                  window_q2;
  window_t                                  window_q3;
  window_t                                  window_q4;
  logic      [   SeqW-1:0]                  ahead_q2;
  logic      [   SeqW-1:0]                  ahead_q3;
  logic      [   SeqW-1:0]                  behind_q2;
  logic      [ ShiftW-1:0]                  behind_q3;
  logic      [ SliceW-1:0]                  elapsed_q2;
  logic                                     stale_q2;
  logic                                     jumped_q3;
  logic                                     jumped_q4;
  logic      [ SliceW-1:0]                  slice_q2;
  logic      [ SliceW-1:0]                  slice_q3;
  logic                                     far_q3;
  decision_e                                decision_q3;
  decision_e                                decision_q4;
  decision_e                                decision_q5;
  logic      [WindowW-1:0]                  unseen_q4;
  logic      [   SeqW-1:0]                  excess_q4;
  logic      [   SeqW-1:0]                  excess_q5;
  logic      [ Groups-1:0][GroupCountW-1:0] group_count_q5;
  logic                                     accept_q6;
  logic                                     drop_q6;
  abt_drop_e                                drop_reason_q6;
  logic                                     gap_valid_q6;
  logic      [   SeqW-1:0]                  gap_count_q6;
  logic                                     resync_q6;

  // Commit
  logic                                     commit_fire;
  logic                                     commit_bypass;
  logic      [ IndexW-1:0]                  commit_index;
  logic                                     commit_credit;
  logic                                     hazard_q1;
  logic                                     forward_q1;
  logic                                     advance_q1;
  logic                                     write_q4;
  logic                                     accept_q4;
  logic                                     commit_read;
  logic                                     ram_busy;
  logic                                     scrub_read;
  logic                                     scrub_urgent;
  logic      [ IndexW-1:0]                  scrub_index;

  assign commit_fire = bufm_seq_commit_valid & bufm_seq_commit_ready;
  assign commit_bypass = (bufm_seq_commit_desc.stream == StreamNone);
  assign commit_index = bufm_seq_commit_desc.stream[IndexW-1:0];
  assign commit_read = commit_fire & ~commit_bypass;

  // The RAM has one port and s4 writes in the cycle after its decision, so
  // a commit is refused in every write cycle. A frame of a stream that is
  // in s2 or s3 waits in s1 until the older frame reaches s4.
  assign write_q4 = valid_q4 & ~bypass_q4;
  assign accept_q4 = write_q4 & (decision_q4 != DecDuplicate) & (decision_q4 != DecOutOfWindow);
  assign hazard_q1 = valid_q1 & ~bypass_q1 &
                     ((valid_q2 & ~bypass_q2 & (index_q2 == index_q1)) |
                      (valid_q3 & ~bypass_q3 & (index_q3 == index_q1)));
  assign forward_q1 = write_q4 & (index_q4 == index_q1);
  assign advance_q1 = valid_q1 & ~hazard_q1;

  // A scrub that has waited long enough takes the next free cycle, so the
  // commit is refused until it has read.
  assign bufm_seq_commit_ready = init_done_q & ~hazard_q1 & ~write_q4 & commit_credit &
                                 ~scrub_urgent;

  // Valid bits
  logic [NumStreams-1:0] known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (write_q4) begin
      known_q[index_q4] <= 1'b1;
    end
  end

  // State RAM
  logic                 ram_en;
  logic    [IndexW-1:0] ram_addr;
  window_t              ram_rdata;

  assign ram_busy = write_q4 | commit_read;
  assign ram_en   = ram_busy | scrub_read;
  assign ram_addr = write_q4 ? index_q4 : (commit_read ? commit_index : scrub_index);

  abt_ram_sp #(
      .Depth(NumStreams),
      .Width(WindowStateW)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_q4),
      .addr (ram_addr),
      .wdata(window_q4),
      .rdata(ram_rdata)
  );

  // s1: commit registered, RAM data back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else if (commit_fire) begin
      valid_q1 <= 1'b1;
    end else if (advance_q1) begin
      valid_q1 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      desc_q1   <= bufm_seq_commit_desc;
      bypass_q1 <= commit_bypass;
      index_q1  <= commit_index;
      known_q1  <= known_q[commit_index];
    end
  end

  // Stream age
  logic [    SliceW-1:0] slice_now;
  logic                  jump;
  logic [NumStreams-1:0] stale;

  abt_seq_age #(
      .NumStreams(NumStreams),
      .IndexW    (IndexW),
      .SliceW    (SliceW)
  ) u_age (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbase_sched_time(tbase_sched_time),
      .slice_now       (slice_now),
      .jump            (jump),
      .ram_busy        (ram_busy),
      .ram_last        (ram_rdata.last),
      .known           (known_q),
      .scrub_read      (scrub_read),
      .scrub_index     (scrub_index),
      .scrub_urgent    (scrub_urgent),
      .refresh_valid   (accept_q4),
      .refresh_index   (index_q4),
      .refresh_jumped  (jumped_q4),
      .stale           (stale)
  );

  // s1: select the window and take the differences
  // The stale bit of a forwarded window is the one s4 leaves behind. A jump
  // in this cycle counts, since the stream's last acceptance was before it.
  window_t window_q1;
  logic    known_sel_q1;
  logic    stale_sel_q1;

  assign window_q1    = forward_q1 ? window_q4 : ram_rdata;
  assign known_sel_q1 = forward_q1 | known_q1;
  assign stale_sel_q1 = ((forward_q1 & accept_q4) ? jumped_q4 : stale[index_q1]) | jump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= advance_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_q1) begin
      desc_q2    <= desc_q1;
      bypass_q2  <= bypass_q1;
      index_q2   <= index_q1;
      known_q2   <= known_sel_q1;
      window_q2  <= window_q1;
      ahead_q2   <= desc_q1.seq - window_q1.high;
      behind_q2  <= window_q1.high - desc_q1.seq;
      elapsed_q2 <= slice_now - window_q1.last;
      stale_q2   <= stale_sel_q1;
      slice_q2   <= slice_now;
    end
  end

  // s2: classify and decide
  logic      in_window_q2;
  logic      seen_q2;
  logic      ahead_ok_q2;
  logic      expired_q2;
  logic      resync_hit_q2;
  logic      far_q2;
  decision_e decision_q2;

  assign in_window_q2 = (behind_q2[SeqW-1:ShiftW] == '0);
  assign seen_q2 = window_q2.history[behind_q2[ShiftW-1:0]];
  assign ahead_ok_q2 = (ahead_q2 <= csr_seq_cfg.forward_limit);
  assign expired_q2    = (csr_seq_cfg.timeout != '0) &
                         (stale_q2 | (elapsed_q2[SliceW-1:16] != '0) |
                          (elapsed_q2[15:0] >= csr_seq_cfg.timeout));
  assign resync_hit_q2 = ({1'b0, window_q2.run} + 1'b1) >= {1'b0, csr_seq_cfg.resync_run};
  assign far_q2 = (ahead_q2[SeqW-1:ShiftW] != '0);

  always_comb begin
    if (bypass_q2) begin
      decision_q2 = DecBypass;
    end else if (!known_q2) begin
      decision_q2 = DecFirst;
    end else if (in_window_q2 && !seen_q2) begin
      decision_q2 = DecWindow;
    end else if (!in_window_q2 && ahead_ok_q2) begin
      decision_q2 = DecSlide;
    end else if (expired_q2) begin
      decision_q2 = DecTimeout;
    end else if (in_window_q2) begin
      decision_q2 = DecDuplicate;
    end else if (resync_hit_q2) begin
      decision_q2 = DecResync;
    end else begin
      decision_q2 = DecOutOfWindow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      desc_q3     <= desc_q2;
      bypass_q3   <= bypass_q2;
      index_q3    <= index_q2;
      window_q3   <= window_q2;
      ahead_q3    <= ahead_q2;
      behind_q3   <= behind_q2[ShiftW-1:0];
      slice_q3    <= slice_q2;
      jumped_q3   <= jump;
      far_q3      <= far_q2;
      decision_q3 <= decision_q2;
    end
  end

  // s3: new window and the numbers that leave it
  logic    [ ShiftW-1:0] shift_q3;
  logic    [WindowW-1:0] history_slid_q3;
  logic    [WindowW-1:0] leave_mask_q3;
  logic    [WindowW-1:0] post_base_mask_q3;
  logic    [   ShiftW:0] span_sum_q3;
  logic    [ ShiftW-1:0] span_slid_q3;
  window_t               window_next_q3;
  window_t               window_base_q3;

  assign shift_q3          = ahead_q3[ShiftW-1:0];
  assign history_slid_q3   = far_q3 ? WindowW'(1) : ((window_q3.history << shift_q3) | WindowW'(1));
  assign leave_mask_q3     = far_q3 ? '1 : ~({WindowW{1'b1}} >> shift_q3);
  assign post_base_mask_q3 = {WindowW{1'b1}} >> (ShiftW'(WindowW - 1) - window_q3.span);
  assign span_sum_q3       = {1'b0, window_q3.span} + {1'b0, shift_q3};
  assign span_slid_q3      = (far_q3 || span_sum_q3[ShiftW]) ? '1 : span_sum_q3[ShiftW-1:0];

  always_comb begin
    window_base_q3.span    = '0;
    window_base_q3.run     = '0;
    window_base_q3.last    = slice_q3;
    window_base_q3.high    = desc_q3.seq;
    window_base_q3.history = WindowW'(1);
  end

  always_comb begin
    window_next_q3 = window_q3;
    unique case (decision_q3)
      DecFirst, DecTimeout, DecResync: begin
        window_next_q3 = window_base_q3;
      end
      DecWindow: begin
        window_next_q3.history = window_q3.history | (WindowW'(1) << behind_q3);
        window_next_q3.run     = '0;
        window_next_q3.last    = slice_q3;
      end
      DecSlide: begin
        window_next_q3.history = history_slid_q3;
        window_next_q3.high    = desc_q3.seq;
        window_next_q3.span    = span_slid_q3;
        window_next_q3.run     = '0;
        window_next_q3.last    = slice_q3;
      end
      DecOutOfWindow: begin
        window_next_q3.run = window_q3.run + 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      desc_q4 <= desc_q3;
      bypass_q4 <= bypass_q3;
      index_q4 <= index_q3;
      decision_q4 <= decision_q3;
      window_q4 <= window_next_q3;
      jumped_q4 <= jumped_q3 | jump;
      unseen_q4   <= (decision_q3 == DecSlide) ?
                     (~window_q3.history & leave_mask_q3 & post_base_mask_q3) : '0;
      excess_q4 <= (decision_q3 == DecSlide && far_q3) ? ahead_q3 - SeqW'(WindowW) : '0;
    end
  end

  // s4: write back, count the unseen numbers by groups
  logic [Groups-1:0][GroupCountW-1:0] group_count_q4;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_count_q4[g] = '0;
      for (int b = 0; b < GroupW; b++) begin
        group_count_q4[g] = group_count_q4[g] + GroupCountW'(unseen_q4[g*GroupW+b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q4) begin
      desc_q5        <= desc_q4;
      decision_q5    <= decision_q4;
      group_count_q5 <= group_count_q4;
      excess_q5      <= excess_q4;
    end
  end

  // s5: gap count and events
  logic [       SeqW-1:0]                  gap_count_q5;
  logic                                    accept_q5;
  logic                                    drop_q5;

  // Group counts summed as a tree of narrow adders, then one 16-bit add
  logic [   Groups/2-1:0][  GroupCountW:0] pair_sum_q5;
  logic [   Groups/4-1:0][GroupCountW+1:0] quad_sum_q5;
  logic [GroupCountW+2:0]                  unseen_sum_q5;

  always_comb begin
    for (int p = 0; p < Groups / 2; p++) begin
      pair_sum_q5[p] = {1'b0, group_count_q5[2*p]} + {1'b0, group_count_q5[2*p+1]};
    end
    for (int q = 0; q < Groups / 4; q++) begin
      quad_sum_q5[q] = {1'b0, pair_sum_q5[2*q]} + {1'b0, pair_sum_q5[2*q+1]};
    end
  end

  assign unseen_sum_q5 = {1'b0, quad_sum_q5[0]} + {1'b0, quad_sum_q5[1]};
  assign gap_count_q5 = excess_q5 + SeqW'(unseen_sum_q5);

  assign drop_q5 = (decision_q5 == DecDuplicate) || (decision_q5 == DecOutOfWindow);
  assign accept_q5 = !drop_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q6     <= 1'b0;
      accept_q6    <= 1'b0;
      drop_q6      <= 1'b0;
      gap_valid_q6 <= 1'b0;
      resync_q6    <= 1'b0;
    end else begin
      valid_q6     <= valid_q5;
      accept_q6    <= valid_q5 & accept_q5;
      drop_q6      <= valid_q5 & drop_q5;
      gap_valid_q6 <= valid_q5 & (decision_q5 == DecSlide) & (gap_count_q5 != '0);
      resync_q6    <= valid_q5 & ((decision_q5 == DecTimeout) || (decision_q5 == DecResync));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q5) begin
      desc_q6        <= desc_q5;
      drop_reason_q6 <= (decision_q5 == DecDuplicate) ? DropDuplicate : DropOutOfWindow;
      gap_count_q6   <= gap_count_q5;
    end
  end

  assign seq_csr_drop_valid  = drop_q6;
  assign seq_csr_drop_reason = drop_reason_q6;
  assign seq_csr_gap_valid   = gap_valid_q6;
  assign seq_csr_gap_count   = gap_count_q6;
  assign seq_csr_resync      = resync_q6;

  // Output queues
  logic                       hold_push;
  logic                       egate_push;
  logic                       free_push;
  // The credit below keeps every queue ready at a push, which the bound
  // checker asserts, so the design itself does not use these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       hold_push_ready;
  logic                       egate_push_ready;
  logic                       free_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  abt_free_t                  free_entry;
  logic      [FifoCountW-1:0] hold_count;
  logic      [FifoCountW-1:0] egate_count;
  logic      [FifoCountW-1:0] free_count;
  logic      [     FreeW-1:0] free_data;
  logic      [     DescW-1:0] hold_data;
  logic      [     DescW-1:0] egate_data;

  assign hold_push  = accept_q6 & desc_q6.flags.hold;
  assign egate_push = accept_q6 & ~desc_q6.flags.hold;
  assign free_push  = drop_q6;

  always_comb begin
    free_entry.head   = desc_q6.head;
    free_entry.tail   = desc_q6.tail;
    free_entry.cells  = abt_cells(desc_q6.len);
    free_entry.tclass = desc_q6.tclass;
  end

  abt_sync_fifo #(
      .Width(DescW),
      .Depth(FifoDepth)
  ) u_hold_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_push),
      .in_ready (hold_push_ready),
      .in_data  (desc_q6),
      .out_valid(seq_hold_valid),
      .out_ready(seq_hold_ready),
      .out_data (hold_data),
      .count    (hold_count)
  );

  abt_sync_fifo #(
      .Width(DescW),
      .Depth(FifoDepth)
  ) u_egate_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (egate_push),
      .in_ready (egate_push_ready),
      .in_data  (desc_q6),
      .out_valid(seq_egate_valid),
      .out_ready(seq_egate_ready),
      .out_data (egate_data),
      .count    (egate_count)
  );

  abt_sync_fifo #(
      .Width(FreeW),
      .Depth(FifoDepth)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_push_ready),
      .in_data  (free_entry),
      .out_valid(seq_bufm_free_valid),
      .out_ready(seq_bufm_free_ready),
      .out_data (free_data),
      .count    (free_count)
  );

  assign seq_hold_desc  = hold_data;
  assign seq_egate_desc = egate_data;
  assign seq_bufm_free  = free_data;

  // Credit: a commit is taken only if every queue has room for it and for
  // every frame already in the pipeline, so s1 to s6 never stall on output.
  logic [InFlightW-1:0] in_flight;
  logic [  CreditW-1:0] hold_need;
  logic [  CreditW-1:0] egate_need;
  logic [  CreditW-1:0] free_need;

  assign in_flight = InFlightW'(valid_q1) + InFlightW'(valid_q2) + InFlightW'(valid_q3) +
                     InFlightW'(valid_q4) + InFlightW'(valid_q5) + InFlightW'(valid_q6);
  assign hold_need = CreditW'(hold_count) + CreditW'(in_flight);
  assign egate_need = CreditW'(egate_count) + CreditW'(in_flight);
  assign free_need = CreditW'(free_count) + CreditW'(in_flight);
  assign commit_credit = (hold_need < CreditW'(FifoDepth)) &&
                         (egate_need < CreditW'(FifoDepth)) &&
                         (free_need < CreditW'(FifoDepth));

endmodule
