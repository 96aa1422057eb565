// Proof harness of abt_hold at 8 slots, a 4-entry sorter and 16 cells, with
// the port properties (exactly once, never early) and, bound into the unit,
// the wheel properties (release in S order, head departure within a bound)
module abt_hold_formal
  import abt_pkg::*;
#(
    parameter bit BackwardSteps = 1'b0
) (
    input logic        clk,
    input logic        in_valid,
    input logic [ 3:0] in_head,
    input logic [11:0] in_delta,
    input logic [15:0] in_fraction,
    input logic [ 4:0] time_advance,
    input logic        step_request,
    input logic        step_backward,
    input logic [12:0] step_size,
    input logic        free_ready
);

  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumSorterEntries = 4;
  localparam int unsigned NumCells = 16;
  localparam logic [79:0] LeadTime = {64'd128, 16'd0};

  (* anyconst *)logic          [79:0] start_time;
  (* anyconst *)logic          [79:0] start_offset;

  logic                 rst_n;
  logic          [ 5:0] cycle_q;
  abt_time_t            sched_q;
  abt_offset_t          offset_q;
  abt_step_t            step;
  logic          [ 4:0] step_gap_q;
  abt_hold_cfg_t        cfg;
  abt_desc_t            desc;
  logic                 in_ready;
  logic                 out_valid;
  abt_desc_t            out_desc;
  abt_time_t            out_sched;
  logic                 free_valid;
  abt_free_t            free_out;
  logic                 drop_valid;
  abt_drop_e            drop_reason;
  logic                 late_release;
  logic                 init_done;
  logic          [15:0] held_q;
  logic                 step_now;

  // Reset in the first cycle
  initial cycle_q = '0;
  always_ff @(posedge clk) begin
    if (cycle_q != 6'h3F) cycle_q <= cycle_q + 6'd1;
  end
  assign rst_n = (cycle_q != 0);

  // Configuration: max_hold + late_tolerance within the horizon less two slots
  always_comb begin
    cfg                = '0;
    cfg.bridge_delay   = 32'd100;
    cfg.max_hold       = 32'd1000;
    cfg.late_tolerance = 32'd400;
    cfg.slot_limit     = 4'd2;
  end

  // Time: schedule time runs on, forward steps move it, backward steps grow the offset
  assign step_now = rst_n && step_request && (step_gap_q == 0) && (step_size != 0) &&
                    (BackwardSteps || !step_backward);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_q    <= start_time;
      offset_q   <= start_offset;
      step       <= '0;
      step_gap_q <= '1;
    end else begin
      step.valid <= step_now;
      step.size  <= step_backward ? -{51'd0, step_size, 16'd0} : {51'd0, step_size, 16'd0};
      if (step_gap_q != 0) step_gap_q <= step_gap_q - 5'd1;
      if (step_now) step_gap_q <= '1;
      if (step_now && !step_backward) begin
        sched_q <= sched_q + {59'd0, time_advance, 16'd0} + {51'd0, step_size, 16'd0};
      end else begin
        sched_q <= sched_q + {59'd0, time_advance, 16'd0};
      end
      if (step_now && step_backward) offset_q <= offset_q + {51'd0, step_size, 16'd0};
    end
  end

  // Frames: release time near local time, a head not already held
  always_comb begin
    desc = '0;
    desc.head = CellW'(in_head);
    desc.tail = CellW'(in_head);
    desc.len = LenW'(64);
    desc.flags = 3'b001;
    desc.ingress = sched_q - offset_q + {{52{in_delta[11]}}, in_delta, in_fraction} -
                   {32'd0, cfg.bridge_delay, 16'd0};
  end

  always_comb begin
    if (rst_n && in_valid) assume (!held_q[in_head]);
  end

  abt_hold #(
      .NumSlots        (NumSlots),
      .NumSorterEntries(NumSorterEntries),
      .NumCells        (NumCells)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_hold_cfg         (cfg),
      .tbase_sched_time     (sched_q),
      .tbase_sched_offset   (offset_q),
      .tbase_step           (step),
      .seq_hold_valid       (in_valid),
      .seq_hold_ready       (in_ready),
      .seq_hold_desc        (desc),
      .hold_egate_valid     (out_valid),
      .hold_egate_ready     (1'b1),
      .hold_egate_desc      (out_desc),
      .hold_egate_sched     (out_sched),
      .hold_bufm_free_valid (free_valid),
      .hold_bufm_free_ready (free_ready),
      .hold_bufm_free       (free_out),
      .hold_csr_drop_valid  (drop_valid),
      .hold_csr_drop_reason (drop_reason),
      .hold_csr_late_release(late_release)
  );

  // Exactly once: every frame leaves once, to egate or to the free list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (in_valid && in_ready) held_q[in_head] <= 1'b1;
      if (out_valid) held_q[out_desc.head[3:0]] <= 1'b0;
      if (free_valid && free_ready) held_q[free_out.head[3:0]] <= 1'b0;
    end
  end

  function automatic logic earlier(logic [79:0] a, logic [79:0] b);
    logic [79:0] difference;
    difference = a - b;
    return difference[79];
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        assert (held_q[out_desc.head[3:0]]);
        assert (out_desc.head[CellW-1:4] == '0);
        // Never before S less the lead time
        assert (!earlier(sched_q + LeadTime, out_sched));
      end
      if (free_valid && free_ready) begin
        assert (held_q[free_out.head[3:0]]);
        assert (!(out_valid && out_desc.head == free_out.head));
      end
      if (drop_valid) begin
        assert (drop_reason == DropTooEarly || drop_reason == DropLate ||
                drop_reason == DropOverflow);
      end
    end
  end

endmodule

// Wheel properties over the unit's own state
module abt_hold_formal_checker #(
    parameter int unsigned KeyW = 14,
    parameter int unsigned Entries = 4,
    parameter int unsigned DepartureBound = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    list_insert,
    input logic [             3:0] list_insert_head,
    input logic [        KeyW-1:0] list_insert_key,
    input logic                    walk_insert,
    input logic [             3:0] walk_insert_head,
    input logic                    sorter_insert_valid,
    input logic                    sorter_has_room,
    input logic                    sorter_pop,
    input logic                    sorter_head_valid,
    input logic [        KeyW-1:0] sorter_head_key,
    input logic [     Entries-1:0] sorter_valid,
    input logic [Entries*KeyW-1:0] sorter_keys,
    input logic                    head_due
);

  logic [    15:0] in_list_q;
  logic [KeyW-1:0] list_key_q[16];
  logic [     3:0] waiting_q;

  function automatic logic key_after(logic [KeyW-1:0] a, logic [KeyW-1:0] b);
    logic [KeyW-1:0] difference;
    difference = b - a;
    return difference[KeyW-1];
  endfunction

  // Frames waiting in slot lists, with their keys
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_list_q <= '0;
    end else begin
      if (list_insert) begin
        in_list_q[list_insert_head]  <= 1'b1;
        list_key_q[list_insert_head] <= list_insert_key;
      end
      if (walk_insert) in_list_q[walk_insert_head] <= 1'b0;
    end
  end

  // Departure: a due head leaves within the bound (egate always ready)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (sorter_head_valid && head_due && !sorter_pop) begin
      waiting_q <= waiting_q + 4'd1;
    end else begin
      waiting_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (waiting_q <= 4'(DepartureBound));
      assert (!sorter_insert_valid || sorter_has_room);
      for (int i = 0; i + 1 < Entries; i++) begin
        if (sorter_valid[i+1]) begin
          assert (sorter_valid[i]);
          assert (!key_after(sorter_keys[i*KeyW+:KeyW], sorter_keys[(i+1)*KeyW+:KeyW]));
        end
      end
      // Release in S order: the leaving head is not after any listed frame
      if (sorter_pop) begin
        for (int h = 0; h < 16; h++) begin
          if (in_list_q[h]) assert (!key_after(sorter_head_key, list_key_q[h]));
        end
      end
    end
  end

endmodule

bind abt_hold abt_hold_formal_checker #(
    .KeyW   (KeyW),
    .Entries(NumSorterEntries)
) u_formal_checker (
    .clk(clk),
    .rst_n(rst_n),
    .list_insert        (u_list.op_q == 3'd2 && u_list.admit_done && !u_list.admit_overflow &&
                       !u_list.admit_direct && !u_list.op_drain_q),
    .list_insert_head(4'(u_list.op_head_q)),
    .list_insert_key(u_list.op_key_q),
    .walk_insert(u_list.walk_insert),
    .walk_insert_head(4'(u_list.walk_cell)),
    .sorter_insert_valid(sorter_insert_valid),
    .sorter_has_room(sorter_has_room),
    .sorter_pop(sorter_pop),
    .sorter_head_valid(sorter_head_valid),
    .sorter_head_key(sorter_head_key),
    .sorter_valid(u_sorter.valid_q),
    .sorter_keys(u_sorter.key_flat),
    .head_due(u_release.head_due)
);
