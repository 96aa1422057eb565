// Assertions bound to abt_hold: handshakes, policies, list engine and sorter
module abt_hold_checker
  import abt_pkg::*;
#(
    parameter int unsigned NumSlots = Slots,
    parameter int unsigned NumSorterEntries = SorterEntries,
    parameter int unsigned NumCells = Cells,
    parameter int unsigned SlotWidthNs = SlotNs,
    parameter int unsigned KeyW = 22,
    parameter int unsigned DepartureBound = 12
) (
    input logic          clk,
    input logic          rst_n,
    input logic          init_done,
    input abt_hold_cfg_t csr_hold_cfg,
    input abt_time_t     tbase_sched_time,
    input abt_step_t     tbase_step,
    input logic          tbase_step_busy,
    input logic          hold_tbase_ready,
    input logic          seq_hold_valid,
    input logic          seq_hold_ready,
    input abt_desc_t     seq_hold_desc,
    input logic          hold_egate_valid,
    input logic          hold_egate_ready,
    input abt_desc_t     hold_egate_desc,
    input abt_time_t     hold_egate_sched,
    input logic          hold_bufm_free_valid,
    input logic          hold_bufm_free_ready,
    input abt_free_t     hold_bufm_free,
    input logic          hold_csr_drop_valid,
    input abt_drop_e     hold_csr_drop_reason,

    // Internal state
    input logic                             sorter_insert_valid,
    input logic                             sorter_has_room,
    input logic                             sorter_pop,
    input logic [                 KeyW-1:0] sorter_head_key,
    input logic [     NumSorterEntries-1:0] sorter_valid,
    input logic [NumSorterEntries*KeyW-1:0] sorter_keys,
    input logic                             list_walk_active,
    input logic                             list_insert,
    input logic [     $clog2(NumCells)-1:0] list_insert_head,
    input logic [                 KeyW-1:0] list_insert_key,
    input logic                             walk_insert,
    input logic [     $clog2(NumCells)-1:0] walk_insert_head,
    input logic                             list_flush,
    input logic                             list_giant,
    input logic                             list_admit_op,
    input logic                             list_admit_done,
    input logic                             list_admit_direct,
    input logic                             list_admit_drain,
    input logic                             list_admit_overflow,
    input logic                             list_entry_live,
    input logic                             list_entry_loaded,
    input logic                             list_load_op,
    input logic                             list_load_flush,
    input logic                             list_load_live,
    input logic                             list_queue_empty,
    input logic                             list_drain,
    input logic                             list_stale,
    input logic                             list_step,
    input logic                             list_busy,
    input logic [     $clog2(NumSlots)+2:0] list_lag,
    input logic                             records_settled,
    input logic                             admit_judge,
    input logic                             release_head_due,
    input logic                             records_valid0,
    input logic                             records_valid1,
    input logic [                     79:0] records_boundary0,
    input logic [                     79:0] records_boundary1,
    input logic [                     79:0] records_offset0,
    input logic [                     79:0] records_offset1,
    input logic [                     79:0] offset_current
);

  localparam logic [79:0] LeadTime = {64'(SlotWidthNs / 2), 16'd0};
  localparam int unsigned PtrW = $clog2(NumCells);
  localparam int unsigned AbsW = $clog2(NumSlots) + 3;

  logic [NumCells-1:0] held_q;
  logic [         7:0] waiting_q;
  logic [NumCells-1:0] listed_q;
  logic [    KeyW-1:0] listed_key_q[NumCells];

  function automatic logic earlier(logic [79:0] a, logic [79:0] b);
    logic [79:0] difference;
    difference = a - b;
    return difference[79];
  endfunction

  function automatic logic key_after(logic [KeyW-1:0] a, logic [KeyW-1:0] b);
    logic [KeyW-1:0] difference;
    difference = b - a;
    return difference[KeyW-1];
  endfunction

  // Configuration limits that the design relies on
  a_cfg_slot_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done |-> (32'(csr_hold_cfg.slot_limit) <= NumSorterEntries / 2));

  a_cfg_horizon :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done |-> ((64'(csr_hold_cfg.max_hold) + 64'(csr_hold_cfg.late_tolerance)) <=
                   64'(NumSlots - 2) * 64'(SlotWidthNs)));

  // Exactly once: a frame accepted from seq leaves once, to egate or to bufm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (seq_hold_valid && seq_hold_ready) held_q[PtrW'(seq_hold_desc.head)] <= 1'b1;
      if (hold_egate_valid && hold_egate_ready) held_q[PtrW'(hold_egate_desc.head)] <= 1'b0;
      if (hold_bufm_free_valid && hold_bufm_free_ready) held_q[PtrW'(hold_bufm_free.head)] <= 1'b0;
    end
  end

  a_accept_new_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_hold_valid && seq_hold_ready |-> !held_q[PtrW'(seq_hold_desc.head)]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_egate_valid && hold_egate_ready |-> held_q[PtrW'(hold_egate_desc.head)]);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_bufm_free_valid && hold_bufm_free_ready |-> held_q[PtrW'(hold_bufm_free.head)] &&
      !(hold_egate_valid && hold_egate_ready && hold_egate_desc.head == hold_bufm_free.head));

  // Departure: a due head leaves within the bound while egate takes frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (sorter_valid[0] && release_head_due && !sorter_pop &&
                 !(hold_egate_valid && !hold_egate_ready)) begin
      waiting_q <= waiting_q + 8'd1;
    end else begin
      waiting_q <= '0;
    end
  end

  a_departure :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q <= 8'(DepartureBound));

  // Start-up
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_no_accept_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !seq_hold_ready);

  // Handshakes
  a_egate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_egate_valid && !hold_egate_ready |=>
      hold_egate_valid && $stable(
      hold_egate_desc
  ) && $stable(
      hold_egate_sched
  ));

  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_bufm_free_valid && !hold_bufm_free_ready |=>
      hold_bufm_free_valid && $stable(
      hold_bufm_free
  ));

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_csr_drop_valid |-> (hold_csr_drop_reason == DropTooEarly ||
                             hold_csr_drop_reason == DropLate ||
                             hold_csr_drop_reason == DropOverflow));

  // Never before the lead time
  a_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_egate_valid && hold_egate_ready |->
      !earlier(
      tbase_sched_time + LeadTime, hold_egate_sched
  ));

  // Sorter
  a_sorter_room :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_insert_valid |-> sorter_has_room);

  // Release in S order: the head that leaves is not after any frame still
  // waiting in a slot list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
    end else begin
      if (list_insert) listed_q[list_insert_head] <= 1'b1;
      if (walk_insert) listed_q[walk_insert_head] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (list_insert) listed_key_q[list_insert_head] <= list_insert_key;
  end

  function automatic logic listed_before(logic [KeyW-1:0] key);
    for (int i = 0; i < NumCells; i++) begin
      if (listed_q[i] && key_after(key, listed_key_q[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_pop |-> !listed_before(
      sorter_head_key
  ));

  a_sorter_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_pop |-> sorter_valid[0]);

  for (genvar i = 0; i + 1 < NumSorterEntries; i++) begin : g_order
    a_sorter_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      sorter_valid[i+1] |-> sorter_valid[i] &&
        !key_after(
        sorter_keys[i*KeyW+:KeyW], sorter_keys[(i+1)*KeyW+:KeyW]
    ));
  end

  // A walk waits for room only behind frames that are due. A sweep after a
  // step of less than two turns keeps the due test and is exempt.
  a_sorter_room_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_walk_active && !sorter_has_room && !(list_flush && !list_giant) |-> release_head_due);

  // List engine
  a_direct_into_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_admit_op && list_admit_done && !list_admit_drain && !list_admit_overflow &&
    list_admit_direct && list_entry_live |-> list_entry_loaded);

  a_list_into_unloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_admit_op && list_admit_done && !list_admit_drain && !list_admit_overflow &&
    !list_admit_direct && list_entry_live |-> !list_entry_loaded);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_load_op && !list_load_flush && list_load_live |-> !list_entry_loaded);

  // Frames queued during a sweep are admitted before the loader moves on
  a_queue_before_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_load_op && !list_load_flush |-> list_queue_empty);

  // Outside a sweep the loader is at most a slot ahead of schedule time and
  // never so far behind that slot numbers alias. Schedule time may jump
  // while tbase holds a committed step, so that window is left out.
  a_loader_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && !list_flush && !list_step && !list_busy |->
      (list_lag == '1) || !list_lag[AbsW-1]);

  // Step handshake with tbase. A step event must follow a commit, which is
  // busy rising after a cycle with ready high.
  logic commit_open_q;
  logic step_open_q;
  logic step_seen_q;
  logic unit_settled;

  assign unit_settled = !list_flush && list_queue_empty && !list_drain && !list_stale &&
      list_lag[AbsW-1] && records_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open_q <= 1'b0;
      step_open_q   <= 1'b0;
      step_seen_q   <= 1'b0;
    end else begin
      if (tbase_step.valid) begin
        commit_open_q <= 1'b0;
      end else if (tbase_step_busy && !$past(tbase_step_busy) && $past(hold_tbase_ready)) begin
        commit_open_q <= 1'b1;
      end
      step_seen_q <= tbase_step.valid;
      if (tbase_step.valid) begin
        step_open_q <= 1'b1;
      end else if (!step_seen_q && unit_settled) begin
        step_open_q <= 1'b0;
      end
    end
  end

  a_step_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbase_step.valid |-> commit_open_q || (tbase_step_busy && !$past(
      tbase_step_busy
  ) && $past(
      hold_tbase_ready
  )));

  a_step_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_step.valid |-> tbase_step_busy);

  // No frame is judged between a commit and the step event
  a_busy_no_judge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(tbase_step_busy) |-> !admit_judge);

  // Ready stays low from a step event until the unit has taken it up
  a_ready_low_after_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbase_step.valid || step_open_q |-> !hold_tbase_ready);

  a_ready_settled :
  assert property (@(posedge clk) disable iff (!rst_n) hold_tbase_ready |-> init_done && $past(
      unit_settled
  ));

  // No frame leaves the sorter before it is due, except in the sweep and
  // drain after a step of two turns or more
  logic [KeyW-1:0] due_key_q;
  logic [KeyW-1:0] due_difference;

  always_ff @(posedge clk) begin
    due_key_q <= tbase_sched_time.ns[KeyW-1:0] + KeyW'(SlotWidthNs / 2);
  end

  assign due_difference = sorter_head_key - due_key_q;

  a_pop_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    sorter_pop && !list_drain && !(list_flush && list_giant) |-> due_difference[KeyW-1]);

  // Offset records keep offset(R) monotonic in R
  a_records_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    records_valid1 |-> records_valid0 && !earlier(
      records_boundary1, records_boundary0
  ) && earlier(
      records_offset0, records_offset1
  ));

  a_record_offset :
  assert property (@(posedge clk) disable iff (!rst_n) records_valid0 |-> earlier(
      records_offset0, offset_current
  ) && (!records_valid1 || earlier(
      records_offset1, offset_current
  )));

endmodule

bind abt_hold abt_hold_checker #(
    .NumSlots        (NumSlots),
    .NumSorterEntries(NumSorterEntries),
    .NumCells        (NumCells),
    .SlotWidthNs     (SlotWidthNs),
    .KeyW            (KeyW)
) u_abt_hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .csr_hold_cfg(csr_hold_cfg),
    .tbase_sched_time(tbase_sched_time),
    .tbase_step(tbase_step),
    .tbase_step_busy(tbase_step_busy),
    .hold_tbase_ready(hold_tbase_ready),
    .seq_hold_valid(seq_hold_valid),
    .seq_hold_ready(seq_hold_ready),
    .seq_hold_desc(seq_hold_desc),
    .hold_egate_valid(hold_egate_valid),
    .hold_egate_ready(hold_egate_ready),
    .hold_egate_desc(hold_egate_desc),
    .hold_egate_sched(hold_egate_sched),
    .hold_bufm_free_valid(hold_bufm_free_valid),
    .hold_bufm_free_ready(hold_bufm_free_ready),
    .hold_bufm_free(hold_bufm_free),
    .hold_csr_drop_valid(hold_csr_drop_valid),
    .hold_csr_drop_reason(hold_csr_drop_reason),
    .sorter_insert_valid(sorter_insert_valid),
    .sorter_has_room(sorter_has_room),
    .sorter_pop(sorter_pop),
    .sorter_head_key(sorter_head_key),
    .sorter_valid(u_sorter.valid_q),
    .sorter_keys(u_sorter.key_flat),
    .list_walk_active(list_walk_active),
    .list_insert        (u_list.op_q == 3'd2 && u_list.admit_done && !u_list.admit_overflow &&
                       !u_list.admit_direct && !u_list.op_drain_q),
    .list_insert_head(u_list.op_head_q),
    .list_insert_key(u_list.op_key_q),
    .walk_insert(u_list.walk_insert),
    .walk_insert_head(u_list.walk_cell),
    .list_flush(u_list.flush_q),
    .list_giant(u_list.sweep_giant_q),
    .list_admit_op(u_list.op_q == 3'd2),
    .list_admit_done(u_list.admit_done),
    .list_admit_direct(u_list.admit_direct),
    .list_admit_drain(u_list.op_drain_q),
    .list_admit_overflow(u_list.admit_overflow),
    .list_entry_live(u_list.entry_live),
    .list_entry_loaded(u_list.slot_rdata.loaded),
    .list_load_op(u_list.op_q == 3'd3),
    .list_load_flush(u_list.op_flush_q),
    .list_load_live      (u_list.slot_rdata.valid &&
                        (u_list.slot_rdata.turn == u_list.load_slot_q[AbsW-1:SlotW])),
    .list_queue_empty(u_list.queue_count_q == '0),
    .list_drain(u_list.drain_q),
    .list_stale(u_list.stale_waiting),
    .list_step(u_list.time_forward_step),
    .list_busy(u_list.time_step_busy),
    .list_lag(u_list.lag),
    .records_settled(u_admit.records_settled),
    .admit_judge(u_admit.advance_back && u_admit.g_valid_q),
    .release_head_due(u_release.head_due),
    .records_valid0(u_admit.record_q[0].valid),
    .records_valid1(u_admit.record_q[1].valid),
    .records_boundary0(u_admit.record_q[0].boundary),
    .records_boundary1(u_admit.record_q[1].boundary),
    .records_offset0(u_admit.record_q[0].offset),
    .records_offset1(u_admit.record_q[1].offset),
    .offset_current(u_admit.offset_q)
);
