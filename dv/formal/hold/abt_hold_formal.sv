// Proof harness of abt_hold at 8 slots of 8 ns, a 4-entry sorter and 16 cells
module abt_hold_formal
  import abt_pkg::*;
#(
    parameter bit BackwardSteps = 1'b0,
    parameter int unsigned Witness = 0
) (
    input logic        clk,
    input logic [79:0] start_time,
    input logic [79:0] start_offset,
    input logic        in_valid,
    input logic [ 3:0] in_head,
    input logic [ 6:0] in_delta,
    input logic [ 3:0] in_fraction,
    input logic [ 1:0] time_advance,
    input logic        step_request,
    input logic        step_backward,
    input logic [ 8:0] step_size,
    input logic        free_ready
);

  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumSorterEntries = 4;
  localparam int unsigned NumCells = 16;
  localparam int unsigned SlotWidthNs = 8;
  localparam logic [79:0] LeadTime = {64'(SlotWidthNs / 2), 16'd0};
  localparam logic [4:0] StepGap = 5'd4;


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

  // Horizon 64 ns, so max_hold + late_tolerance may be at most 48 ns
  always_comb begin
    cfg                = '0;
    cfg.bridge_delay   = 32'd100;
    cfg.max_hold       = 32'd32;
    cfg.late_tolerance = 32'd16;
    cfg.slot_limit     = 4'd2;
  end

  // Schedule time runs on by 0 to 3 ns a cycle, about as fast as the
  // loader walks empty slots. Steps come at any time, at least StepGap
  // cycles apart.
  assign step_now = rst_n && step_request && (step_gap_q == 0) && (step_size != 0) &&
                    (BackwardSteps || !step_backward);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_q    <= start_time;
      offset_q   <= start_offset;
      step       <= '0;
      step_gap_q <= '0;
    end else begin
      step.valid <= step_now;
      step.size  <= step_backward ? -{55'd0, step_size, 16'd0} : {55'd0, step_size, 16'd0};
      if (step_gap_q != 0) step_gap_q <= step_gap_q - 5'd1;
      if (step_now) step_gap_q <= StepGap;
      if (step_now && !step_backward) begin
        sched_q <= sched_q + {62'd0, time_advance, 16'd0} + {55'd0, step_size, 16'd0};
      end else begin
        sched_q <= sched_q + {62'd0, time_advance, 16'd0};
      end
      if (step_now && step_backward) offset_q <= offset_q + {55'd0, step_size, 16'd0};
    end
  end

  // Release time within 64 ns of schedule time, a head not already held
  always_comb begin
    desc = '0;
    desc.head = CellW'(in_head);
    desc.tail = CellW'(in_head);
    desc.len = LenW'(64);
    desc.flags = 3'b001;
    desc.ingress = sched_q - offset_q + {{57{in_delta[6]}}, in_delta, in_fraction, 12'd0} -
                   {32'd0, cfg.bridge_delay, 16'd0};
  end

  always_comb begin
    if (rst_n && in_valid) assume (!held_q[in_head]);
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

  // Frames held: set at the handshake with seq, cleared when they leave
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
    if (rst_n && Witness == 0) begin
      if (out_valid) begin
        assert (held_q[out_desc.head[3:0]]);
        assert (out_desc.head[CellW-1:4] == '0);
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

  // Early steps of a sweep, reached within the proof depth
  always_comb begin
    if (rst_n) begin
      cover (u_dut.u_list.flush_q && u_dut.u_list.sweep_giant_q);
      cover (u_dut.u_list.flush_q && !u_dut.u_list.sweep_giant_q);
      cover (u_dut.u_list.grant_append);
      cover (u_dut.u_list.wait_q && u_dut.u_list.wait_turn);
      cover (u_dut.u_list.wait_q && !u_dut.u_list.wait_turn);
    end
  end

  // Witnesses, each proved reachable by a failing BMC task: a frame reaches
  // egate, the loader completes a turn, a sweep ends, a queued frame is
  // admitted after a sweep. Smtbmc cover mode spends too long proving them
  // unreachable at the steps before.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (Witness == 1) assert (!out_valid);
      if (Witness == 2) assert (!turn_done_q);
      if (Witness == 3) assert (!sweep_done_q);
      if (Witness == 4) assert (!(sweep_done_q && u_dut.u_list.grant_replay));
    end
  end

endmodule
