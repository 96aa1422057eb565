// Hold unit: keeps scheduled frames of the radio-to-Ethernet path until
// their release time. Admission turns the frame's release time R into
// schedule time S and applies the drop policies, the list engine keeps the
// timing wheel of slot lists and loads it one slot ahead into the sorter, and
// the release stage hands the sorter head to egate once S is within the
// egress lead time.
module abt_hold
  import abt_pkg::*;
#(
    parameter int unsigned NumSlots = Slots,
    parameter int unsigned NumSorterEntries = SorterEntries,
    parameter int unsigned NumCells = Cells,
    parameter int unsigned SlotWidthNs = SlotNs
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          init_done,
    input  abt_hold_cfg_t csr_hold_cfg,

    // Time
    input  abt_time_t   tbase_sched_time,
    input  abt_offset_t tbase_sched_offset,
    input  abt_step_t   tbase_step,
    input  logic        tbase_step_busy,
    output logic        hold_tbase_ready,

    // From seq
    input  logic      seq_hold_valid,
    output logic      seq_hold_ready,
    input  abt_desc_t seq_hold_desc,

    // To egate
    output logic      hold_egate_valid,
    input  logic      hold_egate_ready,
    output abt_desc_t hold_egate_desc,
    output abt_time_t hold_egate_sched,

    // Return of dropped frames
    output logic      hold_bufm_free_valid,
    input  logic      hold_bufm_free_ready,
    output abt_free_t hold_bufm_free,

    // Counters
    output logic      hold_csr_drop_valid,
    output abt_drop_e hold_csr_drop_reason,
    output logic      hold_csr_late_release
);

  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned SlotShift = $clog2(SlotWidthNs);
  localparam int unsigned AbsW = SlotW + 3;
  localparam int unsigned KeyW = AbsW + SlotShift;
  localparam int unsigned PtrW = $clog2(NumCells);
  localparam int unsigned InfoW = TimeW + 2 * CellW + LenW + ClassW + $bits(abt_flags_t) - CellW;
  localparam int unsigned SorterCountW = $clog2(NumSorterEntries + 1);
  localparam int unsigned FreeDepth = 4;

  // Egress lead time in ns: half a slot
  localparam logic [KeyW-1:0] LeadNs = KeyW'(SlotWidthNs / 2);

  // Time samples
  abt_time_t            sched_q;
  logic      [KeyW-1:0] due_key_q;
  logic                 giant_step_q;
  logic                 turn_step_q;
  logic                 forward_step_q;
  logic                 any_step_q;
  logic                 step_busy_q;
  logic      [AbsW-1:0] time_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q        <= '0;
      due_key_q      <= '0;
      giant_step_q   <= 1'b0;
      turn_step_q    <= 1'b0;
      forward_step_q <= 1'b0;
      any_step_q     <= 1'b0;
      step_busy_q    <= 1'b0;
    end else begin
      sched_q <= tbase_sched_time;
      due_key_q <= tbase_sched_time.ns[KeyW-1:0] + LeadNs;
      // A forward step of two turns or more leaves every held frame due
      giant_step_q <= tbase_step.valid && !tbase_step.size[79] && (|tbase_step.size[79:16+SlotW+SlotShift+1]);
      // A forward step of a turn or more leaves every frame judged before it due
      turn_step_q <= tbase_step.valid && !tbase_step.size[79] && (|tbase_step.size[79:16+SlotW+SlotShift]);
      forward_step_q <= tbase_step.valid && !tbase_step.size[79];
      any_step_q <= tbase_step.valid;
      step_busy_q <= tbase_step_busy;
    end
  end

  assign time_slot = sched_q.ns[KeyW-1:SlotShift];

  // Admission
  logic                  list_init_done;
  logic                  admit_valid;
  logic                  admit_ready;
  logic      [ KeyW-1:0] admit_key;
  logic      [ PtrW-1:0] admit_head;
  abt_free_t             admit_free;
  logic                  admit_past;
  logic                  admit_stale;
  logic                  admit_stale_next;
  logic                  list_turn;
  logic                  list_judge_block;
  logic                  list_settled;
  logic                  records_settled;
  logic                  info_valid;
  logic                  info_ready;
  logic      [ PtrW-1:0] info_cell;
  logic      [InfoW-1:0] info_data;
  logic                  drop_valid;
  logic                  drop_ready;
  abt_free_t             drop_free;
  abt_drop_e             drop_reason;

  abt_hold_admit #(
      .NumCells(NumCells),
      .KeyW    (KeyW),
      .InfoW   (InfoW)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (list_init_done),
      .csr_hold_cfg      (csr_hold_cfg),
      .time_sched        (sched_q),
      .tbase_sched_offset(tbase_sched_offset),
      .tbase_step        (tbase_step),
      .seq_hold_valid    (seq_hold_valid),
      .seq_hold_ready    (seq_hold_ready),
      .seq_hold_desc     (seq_hold_desc),
      .admit_valid       (admit_valid),
      .admit_ready       (admit_ready),
      .admit_key         (admit_key),
      .admit_head        (admit_head),
      .admit_free        (admit_free),
      .admit_past        (admit_past),
      .admit_stale       (admit_stale),
      .admit_stale_next  (admit_stale_next),
      .list_turn         (list_turn),
      .list_judge_block  (list_judge_block),
      .records_settled   (records_settled),
      .info_valid        (info_valid),
      .info_ready        (info_ready),
      .info_cell         (info_cell),
      .info_data         (info_data),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_free         (drop_free),
      .drop_reason       (drop_reason)
  );

  // Wheel and loader
  logic                         sorter_insert_valid;
  logic      [        KeyW-1:0] sorter_insert_key;
  logic      [        PtrW-1:0] sorter_insert_head;
  logic                         sorter_has_room;
  logic      [SorterCountW-1:0] sorter_count;
  logic                         sorter_pop;
  logic                         sorter_head_valid;
  logic      [        KeyW-1:0] sorter_head_key;
  logic      [        PtrW-1:0] sorter_head_cell;
  logic                         list_force_due;
  logic                         list_hold_head;
  logic                         list_walk_active;
  logic      [        AbsW-1:0] list_walk_slot;
  logic                         overflow_valid;
  logic                         overflow_ready;
  abt_free_t                    overflow_free;
  logic                         late_release;
  logic                         fetch_valid;
  logic      [        PtrW-1:0] fetch_cell;
  abt_free_t                    fetch_free;

  abt_hold_list #(
      .NumSlots(NumSlots),
      .NumCells(NumCells),
      .KeyW    (KeyW)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (list_init_done),
      .cfg_slot_limit     (csr_hold_cfg.slot_limit),
      .cfg_late_tolerance (csr_hold_cfg.late_tolerance),
      .time_slot          (time_slot),
      .time_giant_step    (giant_step_q),
      .time_turn_step     (turn_step_q),
      .time_forward_step  (forward_step_q),
      .time_step_busy     (step_busy_q),
      .list_turn          (list_turn),
      .list_judge_block   (list_judge_block),
      .list_settled       (list_settled),
      .admit_valid        (admit_valid),
      .admit_ready        (admit_ready),
      .admit_key          (admit_key),
      .admit_head         (admit_head),
      .admit_free         (admit_free),
      .admit_past         (admit_past),
      .admit_stale        (admit_stale),
      .admit_stale_next   (admit_stale_next),
      .sorter_insert_valid(sorter_insert_valid),
      .sorter_insert_key  (sorter_insert_key),
      .sorter_insert_head (sorter_insert_head),
      .sorter_has_room    (sorter_has_room),
      .sorter_empty       (sorter_count == '0),
      .list_force_due     (list_force_due),
      .list_hold_head     (list_hold_head),
      .list_walk_active   (list_walk_active),
      .list_walk_slot     (list_walk_slot),
      .fetch_valid        (fetch_valid),
      .fetch_cell         (fetch_cell),
      .fetch_free         (fetch_free),
      .overflow_valid     (overflow_valid),
      .overflow_ready     (overflow_ready),
      .overflow_free      (overflow_free),
      .late_release       (late_release)
  );

  // Sorter
  abt_hold_sorter #(
      .Entries(NumSorterEntries),
      .KeyW   (KeyW),
      .PtrW   (PtrW)
  ) u_sorter (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(sorter_insert_valid),
      .insert_key  (sorter_insert_key),
      .insert_head (sorter_insert_head),
      .pop         (sorter_pop),
      .head_valid  (sorter_head_valid),
      .head_key    (sorter_head_key),
      .head_cell   (sorter_head_cell),
      .count       (sorter_count),
      .has_room    (sorter_has_room)
  );

  // Release
  abt_hold_release #(
      .NumCells(NumCells),
      .KeyW    (KeyW),
      .AbsW    (AbsW),
      .InfoW   (InfoW)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (list_init_done),
      .sorter_head_valid(sorter_head_valid),
      .sorter_head_key  (sorter_head_key),
      .sorter_head_cell (sorter_head_cell),
      .sorter_pop       (sorter_pop),
      .time_due_key     (due_key_q),
      .list_force_due   (list_force_due),
      .list_hold_head   (list_hold_head),
      .list_walk_active (list_walk_active),
      .list_walk_slot   (list_walk_slot),
      .admit_info_valid (info_valid),
      .admit_info_ready (info_ready),
      .admit_info_cell  (info_cell),
      .admit_info_data  (info_data),
      .list_fetch_valid (fetch_valid),
      .list_fetch_cell  (fetch_cell),
      .list_fetch_free  (fetch_free),
      .hold_egate_valid (hold_egate_valid),
      .hold_egate_ready (hold_egate_ready),
      .hold_egate_desc  (hold_egate_desc),
      .hold_egate_sched (hold_egate_sched)
  );

  // Free port: overflow drops from the list engine go first
  logic                                free_in_valid;
  logic                                free_in_ready;
  abt_free_t                           free_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(FreeDepth+1)-1:0] free_count;  // only the handshake matters
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_in_valid  = overflow_valid | drop_valid;
  assign free_in        = overflow_valid ? overflow_free : drop_free;
  assign overflow_ready = free_in_ready;
  assign drop_ready     = free_in_ready & !overflow_valid;

  abt_sync_fifo #(
      .Width($bits(abt_free_t)),
      .Depth(FreeDepth)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(hold_bufm_free_valid),
      .out_ready(hold_bufm_free_ready),
      .out_data (hold_bufm_free),
      .count    (free_count)
  );

  // Drop and late-release pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_csr_drop_valid   <= 1'b0;
      hold_csr_drop_reason  <= DropLate;
      hold_csr_late_release <= 1'b0;
    end else begin
      hold_csr_drop_valid   <= free_in_valid & free_in_ready;
      hold_csr_drop_reason  <= overflow_valid ? DropOverflow : drop_reason;
      hold_csr_late_release <= late_release;
    end
  end

  // Ready for a step. It falls in the cycle after tbase raises busy and stays
  // low until the step event has been taken up in full.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tbase_ready <= 1'b0;
    end else begin
      hold_tbase_ready <= list_settled && records_settled && !step_busy_q && !any_step_q &&
          !tbase_step_busy;
    end
  end

  assign init_done = list_init_done;

endmodule
