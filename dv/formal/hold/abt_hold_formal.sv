// Proof harness of abt_hold at 8 slots of 8 ns, a 4-entry sorter and 16 cells
module abt_hold_formal
  import abt_pkg::*;
#(
    parameter bit BackwardSteps = 1'b0,
    parameter int unsigned Witness = 0,
    parameter int unsigned MaxFrames = 4,
    parameter int unsigned MaxSteps = 2
) (
    input logic       clk,
    input logic       in_valid,
    input logic [6:0] in_delta,
    input logic [3:0] in_fraction,
    input logic       step_request,
    input logic       step_backward,
    input logic [8:0] step_size,
    input logic [2:0] step_latency,
    input logic       step_show,
    input logic       egate_ready,
    input logic       free_ready
);

  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumSorterEntries = 4;
  localparam int unsigned NumCells = 16;
  localparam int unsigned SlotWidthNs = 8;
  localparam logic [79:0] LeadTime = {64'(SlotWidthNs / 2), 16'd0};
  localparam logic [63:0] StartNs = 64'hFFFF_FFFF_FFFF_FFEA;

  logic                 rst_n;
  logic          [ 5:0] cycle_q;
  abt_time_t            sched_q;
  abt_offset_t          offset_q;
  abt_time_t            sched;
  abt_offset_t          offset;
  abt_step_t            step;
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
  logic                 hold_ready;
  logic                 step_busy;
  logic          [15:0] held_q;
  logic          [ 3:0] frames_q;
  logic                 step_commit;
  logic          [ 3:0] step_count_q;
  logic          [ 2:0] steps_q;
  logic                 step_shown_q;
  logic                 step_apply;
  logic                 step_backward_q;
  logic          [ 8:0] step_size_q;
  logic                 released;

  // Reset in the first cycle
  initial cycle_q = '0;
  always_ff @(posedge clk) begin
    if (cycle_q != 6'h3F) cycle_q <= cycle_q + 6'd1;
  end
  assign rst_n = (cycle_q != 0);

  // Horizon 64 ns, so max_hold + late_tolerance may be at most 48 ns
  always_comb begin
    cfg                = '0;
    cfg.bridge_delay   = 32'd100;
    cfg.max_hold       = 32'd32;
    cfg.late_tolerance = 32'd16;
    cfg.slot_limit     = 4'd2;
  end

  // tbase. A step is committed only in a cycle with hold ready and no step
  // in flight, and its event follows 1 to 8 cycles later, the last cycle of
  // busy. The time change may show in any busy cycle up to the event.
  assign step_commit = rst_n && step_request && hold_ready && !step_busy &&
                       (steps_q != 3'(MaxSteps)) && (step_size != 0) &&
                       (BackwardSteps || !step_backward);
  assign step_busy = (step_count_q != 0);
  assign step.valid = (step_count_q == 4'd1);
  assign step.size = step_backward_q ? -{55'd0, step_size_q, 16'd0} : {55'd0, step_size_q, 16'd0};
  assign step_apply = step_busy && !step_shown_q && (step_show || step.valid);

  always_comb begin
    sched  = sched_q;
    offset = offset_q;
    if (step_apply && !step_backward_q) sched = sched_q + {55'd0, step_size_q, 16'd0};
    if (step_apply && step_backward_q) offset = offset_q + {55'd0, step_size_q, 16'd0};
  end

  // Time runs at 1 ns a cycle from 22 ns before the nanosecond field wraps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_q         <= {StartNs, 16'h0000};
      offset_q        <= {64'd1000, 16'd0};
      steps_q         <= '0;
      step_count_q    <= '0;
      step_shown_q    <= 1'b0;
      step_backward_q <= 1'b0;
      step_size_q     <= '0;
    end else begin
      sched_q  <= sched + {64'd1, 16'd0};
      offset_q <= offset;
      if (step_busy) step_count_q <= step_count_q - 4'd1;
      if (step_apply) step_shown_q <= 1'b1;
      if (step_commit) begin
        steps_q         <= steps_q + 3'd1;
        step_count_q    <= {1'b0, step_latency} + 4'd1;
        step_shown_q    <= 1'b0;
        step_backward_q <= step_backward;
        step_size_q     <= step_size;
      end
    end
  end

  // Frames take head cells in order, so no head is reused within the depth
  always_comb begin
    desc = '0;
    desc.head = CellW'(frames_q);
    desc.tail = CellW'(frames_q);
    desc.len = LenW'(64);
    desc.flags = 3'b001;
    desc.ingress = sched - offset + {{57{in_delta[6]}}, in_delta, in_fraction, 12'd0} -
                   {32'd0, cfg.bridge_delay, 16'd0};
  end

  always_comb begin
    if (rst_n && frames_q == 4'(MaxFrames)) assume (!in_valid);
  end

  abt_hold #(
      .NumSlots        (NumSlots),
      .NumSorterEntries(NumSorterEntries),
      .NumCells        (NumCells),
      .SlotWidthNs     (SlotWidthNs)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_hold_cfg         (cfg),
      .tbase_sched_time     (sched),
      .tbase_sched_offset   (offset),
      .tbase_step           (step),
      .tbase_step_busy      (step_busy),
      .hold_tbase_ready     (hold_ready),
      .seq_hold_valid       (in_valid),
      .seq_hold_ready       (in_ready),
      .seq_hold_desc        (desc),
      .hold_egate_valid     (out_valid),
      .hold_egate_ready     (egate_ready),
      .hold_egate_desc      (out_desc),
      .hold_egate_sched     (out_sched),
      .hold_bufm_free_valid (free_valid),
      .hold_bufm_free_ready (free_ready),
      .hold_bufm_free       (free_out),
      .hold_csr_drop_valid  (drop_valid),
      .hold_csr_drop_reason (drop_reason),
      .hold_csr_late_release(late_release)
  );

  // Frames held: set at the handshake with seq, cleared when they leave
  assign released = out_valid && egate_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      frames_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        held_q[frames_q] <= 1'b1;
        frames_q         <= frames_q + 4'd1;
      end
      if (released) held_q[out_desc.head[3:0]] <= 1'b0;
      if (free_valid && free_ready) held_q[free_out.head[3:0]] <= 1'b0;
    end
  end

  function automatic logic earlier(logic [79:0] a, logic [79:0] b);
    logic [79:0] difference;
    difference = a - b;
    return difference[79];
  endfunction

  if (Witness == 0) begin : g_proof
    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (released) begin
          assert (held_q[out_desc.head[3:0]]);
          assert (out_desc.head[CellW-1:4] == '0);
          assert (!earlier(sched + LeadTime, out_sched));
        end
        if (free_valid && free_ready) begin
          assert (held_q[free_out.head[3:0]]);
          assert (!(released && out_desc.head == free_out.head));
        end
        if (drop_valid) begin
          assert (drop_reason == DropTooEarly || drop_reason == DropLate ||
                  drop_reason == DropOverflow);
        end
      end
    end
  end

  // Releases after a forward step and before any backward step, and after
  // a backward step
  logic [1:0] releases_q;
  logic       forward_seen_q;
  logic       backward_seen_q;
  logic       after_forward_q;
  logic       after_backward_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      releases_q       <= '0;
      forward_seen_q   <= 1'b0;
      backward_seen_q  <= 1'b0;
      after_forward_q  <= 1'b0;
      after_backward_q <= 1'b0;
    end else begin
      if (released && releases_q != 2'd3) releases_q <= releases_q + 2'd1;
      if (step.valid && !step_backward_q) forward_seen_q <= 1'b1;
      if (step.valid && step_backward_q) backward_seen_q <= 1'b1;
      if (released && forward_seen_q && !backward_seen_q) after_forward_q <= 1'b1;
      if (released && backward_seen_q) after_backward_q <= 1'b1;
    end
  end

  // Progress of the loader and the sweep
  logic [3:0] loads_q;
  logic       turn_done_q;
  logic       sweep_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_q      <= '0;
      turn_done_q  <= 1'b0;
      sweep_done_q <= 1'b0;
    end else begin
      if (u_dut.u_list.op_q == 3'd3 && !u_dut.u_list.op_flush_q && loads_q != 4'hF) begin
        loads_q <= loads_q + 4'd1;
      end
      if (loads_q > 4'(NumSlots)) turn_done_q <= 1'b1;
      if (u_dut.u_list.walk_done && u_dut.u_list.op_flush_q &&
          u_dut.u_list.flush_left_q == 4'd1) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  // Cover points within the proof depth
  always_comb begin
    if (rst_n) begin
      cover (u_dut.u_list.flush_q && u_dut.u_list.sweep_giant_q);
      cover (u_dut.u_list.flush_q && !u_dut.u_list.sweep_giant_q);
      cover (u_dut.u_list.grant_append);
      cover (step.valid && step_backward_q);
      cover (released);
    end
  end

  // Witnesses, each shown by a failing BMC task: three releases, one after
  // a forward step and one after a backward step that came after it, a full
  // turn of the loader, the end of a sweep, a queued frame admitted after a
  // sweep, and one and two releases after a forward step. Smtbmc cover mode spends too long proving them unreachable at
  // the steps before.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (Witness == 1) assert (!(releases_q == 2'd3 && after_forward_q && after_backward_q));
      if (Witness == 2) assert (!turn_done_q);
      if (Witness == 3) assert (!sweep_done_q);
      if (Witness == 4) assert (!(sweep_done_q && u_dut.u_list.grant_replay));
      if (Witness == 5) assert (!(releases_q == 2'd1 && after_forward_q));
      if (Witness == 6) assert (!(releases_q == 2'd2 && after_forward_q));
    end
  end

endmodule
