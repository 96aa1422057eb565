// Admission pipeline of hold. It forms R = ingress + bridge delay, picks the
// schedule offset for R from the boundary records of past backward steps,
// forms S = R + offset(R) and applies the too-early and late policies; the
// overflow policy is applied by the list engine. A frame enters the offset
// stage only when the stage ahead of it is empty, so each frame sees the
// records and the largest admitted R left by the one before it.
module abt_hold_admit
  import abt_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    parameter int unsigned KeyW = 22,
    parameter int unsigned InfoW = 111,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input logic          clk,
    input logic          rst_n,
    input logic          enable,
    // slot_limit is applied by the list engine
    /* verilator lint_off UNUSEDSIGNAL */
    input abt_hold_cfg_t csr_hold_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input abt_time_t     time_sched,
    input abt_offset_t   tbase_sched_offset,
    input abt_step_t     tbase_step,

    // From seq
    input  logic      seq_hold_valid,
    output logic      seq_hold_ready,
    input  abt_desc_t seq_hold_desc,

    // To the list engine
    output logic                 admit_valid,
    input  logic                 admit_ready,
    output logic      [KeyW-1:0] admit_key,
    output logic      [PtrW-1:0] admit_head,
    output abt_free_t            admit_free,
    output logic                 admit_past,
    output logic                 admit_stale,
    output logic                 admit_stale_next,

    // Turn steps taken up by the list engine
    input logic list_turn,
    input logic list_judge_block,

    // No backward step left to apply
    output logic records_settled,

    // Frame fields for release
    output logic             info_valid,
    input  logic             info_ready,
    output logic [ PtrW-1:0] info_cell,
    output logic [InfoW-1:0] info_data,

    // Too-early and late drops
    output logic      drop_valid,
    input  logic      drop_ready,
    output abt_free_t drop_free,
    output abt_drop_e drop_reason
);

  typedef struct packed {
    logic [CellW-1:0]  head;
    logic [CellW-1:0]  tail;
    logic [LenW-1:0]   len;
    logic [ClassW-1:0] tclass;
    abt_flags_t        flags;
  } frame_t;

  typedef struct packed {
    logic        valid;
    logic        armed;
    logic [79:0] boundary;
    abt_offset_t offset;
    logic [79:0] retire_time;
  } boundary_t;

  typedef struct packed {
    logic        valid;
    logic        armed;
    logic [79:0] boundary;
    logic [79:0] retire_time;
  } floor_t;

  localparam int unsigned InDepth = 2;
  localparam int unsigned CalcCycles = 7;
  localparam int unsigned EarlyCycles = 8;

  // Input FIFO. Stream and sequence number are not needed here, because
  // egate reads them from bufm.
  logic                   in_valid;
  logic                   in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     1:0] in_count;  // fill level is not needed
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  abt_desc_t              in_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage valids and frames
  logic                   a_valid_q;
  logic                   b_valid_q;
  logic                   c_valid_q;
  logic                   d_valid_q;
  logic                   e_valid_q;
  logic                   f_valid_q;
  logic                   g_valid_q;
  logic                   h_valid_q;
  frame_t                 a_frame_q;
  frame_t                 b_frame_q;
  frame_t                 c_frame_q;
  frame_t                 d_frame_q;
  frame_t                 e_frame_q;
  frame_t                 f_frame_q;
  frame_t                 g_frame_q;
  frame_t                 h_frame_q;
  logic        [    79:0] r_sum;
  logic        [    79:0] d_release_q;
  logic        [     1:0] e_drop_q;
  logic        [     1:0] f_drop_q;
  logic        [     1:0] g_drop_q;
  logic        [     1:0] h_drop_q;
  logic        [    79:0] s_sum;
  logic        [    79:0] h_sched_q;

  // Pipeline control
  logic                   advance_front;
  logic                   advance_back;
  logic                   c_to_d;
  logic                   h_move;
  logic                   h_early;
  logic                   h_late;
  logic                   h_floor;
  logic                   h_admit;
  logic                   h_past;

  // Offset records
  floor_t                 floor_q;
  boundary_t              record_q                                            [2];
  abt_offset_t            offset_q;
  logic        [    79:0] max_release_q;
  logic                   max_valid_q;
  logic                   max_new_q;
  logic                   step_pending_q;
  abt_offset_t            step_new_q;
  logic        [     2:0] calc_count_q;
  logic                   calc_busy_q;
  logic                   calc_target_q;
  logic        [    79:0] calc_boundary_q;
  abt_offset_t            calc_offset_q;
  logic        [    79:0] calc_partial;
  logic        [    79:0] calc_sum;
  logic        [     3:0] early_wait_q;
  logic        [     1:0] settle_q;
  logic                   apply_now;
  logic                   retire_now;
  logic                   retire_floor;
  logic                   retire_oldest;
  logic                   newest;

  // Compare results at stage D
  logic                   floor_less;
  logic                   record0_less;
  logic                   record1_less;
  logic                   max_less;
  logic                   early_less;
  logic                   covered_floor;
  logic                   covered_record0;
  logic                   covered_record1;
  logic                   above_max;
  logic                   d_early;
  abt_offset_t            d_offset;

  // Time thresholds
  logic        [    79:0] early_bias;
  logic        [    79:0] early_time;
  logic        [    79:0] late_time;
  logic        [    79:0] sched_delay_q                                       [3];
  logic                   floor_retire_less;
  logic                   oldest_retire_less;
  logic                   late_less;
  logic                   past_less;

  // Pend register toward the list engine and the free port
  logic                   p_valid_q;
  logic                   p_admit_q;
  abt_drop_e              p_reason_q;
  logic        [KeyW-1:0] p_key_q;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t                 p_frame_q;  // flags go through the info RAM instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   p_past_q;
  logic                   p_leave;

  // Judged before the last turn step
  logic                   h_stale_q;
  logic                   p_stale_q;
  logic                   h_stale;
  logic                   p_stale;

  abt_sync_fifo #(
      .Width($bits(abt_desc_t)),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_hold_valid & enable),
      .in_ready (in_ready),
      .in_data  (seq_hold_desc),
      .out_valid(in_valid),
      .out_ready(advance_front & enable),
      .out_data (in_desc),
      .count    (in_count)
  );

  assign seq_hold_ready = in_ready & enable;

  // Pipeline control
  assign p_leave = p_valid_q && (p_admit_q ? admit_ready : drop_ready);
  assign h_move = h_valid_q && !p_valid_q && (!h_admit || info_ready);
  assign advance_back = (!h_valid_q || h_move) && !list_judge_block;
  assign c_to_d        = c_valid_q && advance_back && !d_valid_q &&
                         !apply_now && !retire_now && (early_wait_q == 0);
  assign advance_front = enable && (!c_valid_q || c_to_d);

  // R = ingress + bridge delay
  abt_hold_add u_release_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (advance_front),
      .a       (in_desc.ingress),
      .b       ({32'd0, csr_hold_cfg.bridge_delay, 16'd0}),
      .carry_in(1'b0),
      .sum     (r_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (advance_front) begin
      a_valid_q <= in_valid;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_front) begin
      a_frame_q <= '{
          head: in_desc.head,
          tail: in_desc.tail,
          len: in_desc.len,
          tclass: in_desc.tclass,
          flags: in_desc.flags
      };
      b_frame_q <= a_frame_q;
      c_frame_q <= b_frame_q;
    end
  end

  // Offset stage compares
  abt_hold_cmp u_floor_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (c_to_d),
      .a     (floor_q.boundary),
      .b     (r_sum),
      .a_less(floor_less)
  );

  abt_hold_cmp u_record0_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (c_to_d),
      .a     (record_q[0].boundary),
      .b     (r_sum),
      .a_less(record0_less)
  );

  abt_hold_cmp u_record1_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (c_to_d),
      .a     (record_q[1].boundary),
      .b     (r_sum),
      .a_less(record1_less)
  );

  abt_hold_cmp u_max_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (c_to_d),
      .a     (max_release_q),
      .b     (r_sum),
      .a_less(max_less)
  );

  abt_hold_cmp u_early_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (c_to_d),
      .a     (early_time),
      .b     (r_sum),
      .a_less(early_less)
  );

  // Offset for R: the oldest record that covers R, else the current offset.
  // Only an R above every admitted R can be too early, so only such an R
  // may raise the largest admitted R.
  assign covered_floor = floor_q.valid && !floor_less;
  assign covered_record0 = record_q[0].valid && !record0_less;
  assign covered_record1 = record_q[1].valid && !record1_less;
  assign above_max = !max_valid_q || max_less;
  assign d_early = !covered_floor && above_max && early_less;
  assign d_offset        = covered_record0 ? record_q[0].offset :
                           covered_record1 ? record_q[1].offset : offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (advance_back) begin
      d_valid_q <= c_to_d;
    end
  end

  always_ff @(posedge clk) begin
    if (c_to_d) begin
      d_frame_q   <= c_frame_q;
      d_release_q <= r_sum;
    end
  end

  // S = R + offset(R)
  abt_hold_add u_sched_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (advance_back),
      .a       (d_release_q),
      .b       (d_offset),
      .carry_in(1'b0),
      .sum     (s_sum)
  );

  // While a turn step waits to be taken up, no frame enters H, so no frame
  // is judged against time after a step that the list engine has not seen.
  // H still drains into the pend register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      g_valid_q <= 1'b0;
      h_valid_q <= 1'b0;
    end else if (advance_back) begin
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
      g_valid_q <= f_valid_q;
      h_valid_q <= g_valid_q;
    end else if (h_move) begin
      h_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_back) begin
      e_frame_q <= d_frame_q;
      f_frame_q <= e_frame_q;
      g_frame_q <= f_frame_q;
      h_frame_q <= g_frame_q;
      e_drop_q  <= {d_early, covered_floor};
      f_drop_q  <= e_drop_q;
      g_drop_q  <= f_drop_q;
      h_drop_q  <= g_drop_q;
      h_sched_q <= s_sum;
    end
  end

  // Late test against one sample of schedule time
  abt_hold_add u_late_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .a       (time_sched),
      .b       (~{32'd0, csr_hold_cfg.late_tolerance, 16'd0}),
      .carry_in(1'b1),
      .sum     (late_time)
  );

  always_ff @(posedge clk) begin
    sched_delay_q[0] <= time_sched;
    sched_delay_q[1] <= sched_delay_q[0];
    sched_delay_q[2] <= sched_delay_q[1];
  end

  abt_hold_cmp u_late_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (advance_back),
      .a     (s_sum),
      .b     (late_time),
      .a_less(late_less)
  );

  abt_hold_cmp u_past_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (advance_back),
      .a     (s_sum),
      .b     (sched_delay_q[2]),
      .a_less(past_less)
  );

  // Policies in order: too early, late, then overflow in the list engine
  assign h_early = h_drop_q[1];
  assign h_floor = h_drop_q[0];
  assign h_late  = !h_early && (h_floor || late_less);
  assign h_admit = !h_early && !h_late;
  assign h_past  = past_less;

  // Early threshold: schedule time + max_hold - current offset, which is
  // local time + max_hold
  abt_hold_add u_bias_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .a       ({32'd0, csr_hold_cfg.max_hold, 16'd0}),
      .b       (~offset_q),
      .carry_in(1'b1),
      .sum     (early_bias)
  );

  abt_hold_add u_early_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .a       (time_sched),
      .b       (early_bias),
      .carry_in(1'b0),
      .sum     (early_time)
  );

  // Stale marks. A frame entering H was judged against schedule time of
  // three cycles before. The list engine blocks entry from the cycle after a
  // turn step until two cycles after it takes the step up, so a frame enters
  // H current and turns stale only while it waits in H or the pend register.
  // The mark is a sticky bit, so any number of further steps keeps it.
  assign h_stale = h_stale_q | list_turn;
  assign p_stale = p_stale_q | list_turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_stale_q <= 1'b0;
    end else if (advance_back) begin
      h_stale_q <= 1'b0;
    end else begin
      h_stale_q <= h_stale;
    end
  end

  // Pend register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q  <= 1'b0;
      p_admit_q  <= 1'b0;
      p_reason_q <= DropLate;
      p_past_q   <= 1'b0;
      p_stale_q  <= 1'b0;
    end else begin
      if (p_leave) begin
        p_valid_q <= 1'b0;
        p_stale_q <= 1'b0;
      end else begin
        p_stale_q <= p_stale;
      end
      if (h_move) begin
        p_valid_q  <= 1'b1;
        p_admit_q  <= h_admit;
        p_reason_q <= h_early ? DropTooEarly : DropLate;
        p_past_q   <= h_past;
        p_stale_q  <= h_stale;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h_move) begin
      p_key_q   <= h_sched_q[16+:KeyW];
      p_frame_q <= h_frame_q;
    end
  end

  assign info_valid = h_valid_q && h_admit && !p_valid_q;
  assign info_cell = PtrW'(h_frame_q.head);
  assign info_data = InfoW'({
    h_sched_q, h_frame_q.tail, h_frame_q.len, h_frame_q.tclass, h_frame_q.flags
  });

  assign admit_valid = p_valid_q && p_admit_q;
  assign admit_key = p_key_q;
  assign admit_head = PtrW'(p_frame_q.head);
  assign admit_past = p_past_q;
  assign admit_stale = p_stale;
  assign admit_stale_next = h_valid_q && h_admit && h_stale;
  assign admit_free = '{
          head: p_frame_q.head,
          tail: p_frame_q.tail,
          cells: abt_cells(p_frame_q.len),
          tclass: p_frame_q.tclass
      };
  assign drop_valid = p_valid_q && !p_admit_q;
  assign drop_free = admit_free;
  assign drop_reason = p_reason_q;

  assign records_settled = !step_pending_q && !calc_busy_q;

  // Record upkeep: apply a pending backward step, or retire records whose
  // frames are all late, only while no frame is in the offset stage
  assign newest = record_q[1].valid;
  assign retire_floor = floor_q.valid && floor_q.armed && floor_retire_less;
  assign retire_oldest = record_q[0].valid && record_q[0].armed && oldest_retire_less;
  assign apply_now = enable && step_pending_q && !calc_busy_q && !d_valid_q;
  assign retire_now    = enable && !apply_now && !calc_busy_q && !d_valid_q && (settle_q == 0) &&
                         (retire_floor || retire_oldest);

  abt_hold_cmp u_floor_retire_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (1'b1),
      .a     (floor_q.retire_time),
      .b     (time_sched),
      .a_less(floor_retire_less)
  );

  abt_hold_cmp u_oldest_retire_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (1'b1),
      .a     (record_q[0].retire_time),
      .b     (time_sched),
      .a_less(oldest_retire_less)
  );

  // Retire time = boundary + next newer offset + late tolerance
  abt_hold_add u_calc_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .a       (calc_boundary_q),
      .b       (calc_offset_q),
      .carry_in(1'b0),
      .sum     (calc_partial)
  );

  abt_hold_add u_calc_tolerance_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .a       (calc_partial),
      .b       ({32'd0, csr_hold_cfg.late_tolerance, 16'd0}),
      .carry_in(1'b0),
      .sum     (calc_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q         <= '0;
      record_q[0]     <= '0;
      record_q[1]     <= '0;
      offset_q        <= '0;
      max_release_q   <= '0;
      max_valid_q     <= 1'b0;
      max_new_q       <= 1'b0;
      step_pending_q  <= 1'b0;
      step_new_q      <= '0;
      calc_count_q    <= '0;
      calc_busy_q     <= 1'b0;
      calc_target_q   <= 1'b0;
      calc_boundary_q <= '0;
      calc_offset_q   <= '0;
      early_wait_q    <= 4'(EarlyCycles);
      settle_q        <= '0;
    end else begin
      if (!enable) begin
        offset_q     <= tbase_sched_offset;
        early_wait_q <= 4'(EarlyCycles);
      end else if (early_wait_q != 0) begin
        early_wait_q <= early_wait_q - 4'd1;
      end
      if (settle_q != 0) begin
        settle_q <= settle_q - 2'd1;
      end

      // Largest admitted R
      if (d_valid_q && advance_back && !covered_floor && above_max && !d_early) begin
        max_release_q <= d_release_q;
        max_valid_q   <= 1'b1;
        max_new_q     <= 1'b1;
      end

      if (enable && tbase_step.valid && tbase_step.size[79]) begin
        step_pending_q <= 1'b1;
        step_new_q     <= tbase_sched_offset;
      end

      if (apply_now) begin
        step_pending_q <= 1'b0;
        offset_q       <= step_new_q;
        max_new_q      <= 1'b0;
        early_wait_q   <= 4'(EarlyCycles);
        settle_q       <= 2'd2;
        calc_offset_q  <= step_new_q;
        if (max_valid_q) begin
          calc_busy_q  <= 1'b1;
          calc_count_q <= 3'(CalcCycles - 1);
          if (!max_new_q && (record_q[0].valid || record_q[1].valid)) begin
            // No frame raised the boundary since the last step: that record
            // now retires against the new offset
            calc_target_q <= newest;
            calc_boundary_q <= record_q[newest].boundary;
            record_q[newest].armed <= 1'b0;
          end else begin
            calc_boundary_q <= max_release_q;
            if (record_q[1].valid) begin
              // Third record: the oldest becomes the floor, below which
              // every frame is dropped as late
              floor_q <= '{
                  valid: record_q[0].valid,
                  armed: record_q[0].armed,
                  boundary: record_q[0].boundary,
                  retire_time: record_q[0].retire_time
              };
              record_q[0] <= record_q[1];
              record_q[1] <= '{
                  valid: 1'b1,
                  armed: 1'b0,
                  boundary: max_release_q,
                  offset: offset_q,
                  retire_time: '0
              };
              calc_target_q <= 1'b1;
            end else if (record_q[0].valid) begin
              record_q[1] <= '{
                  valid: 1'b1,
                  armed: 1'b0,
                  boundary: max_release_q,
                  offset: offset_q,
                  retire_time: '0
              };
              calc_target_q <= 1'b1;
            end else begin
              record_q[0] <= '{
                  valid: 1'b1,
                  armed: 1'b0,
                  boundary: max_release_q,
                  offset: offset_q,
                  retire_time: '0
              };
              calc_target_q <= 1'b0;
            end
          end
        end
      end

      if (calc_busy_q) begin
        calc_count_q <= calc_count_q - 3'd1;
        if (calc_count_q == 0) begin
          calc_busy_q                         <= 1'b0;
          record_q[calc_target_q].retire_time <= calc_sum;
          record_q[calc_target_q].armed       <= 1'b1;
          settle_q                            <= 2'd2;
        end
      end

      if (retire_now) begin
        settle_q <= 2'd2;
        if (retire_floor) begin
          floor_q.valid <= 1'b0;
        end
        if (retire_oldest) begin
          record_q[0] <= record_q[1];
          record_q[1] <= '0;
        end
      end
    end
  end

endmodule
