// Time base. Three skewed accumulators hold local time, schedule time and
// the schedule offset, and local and schedule time advance by the effective
// increment every cycle. A written step or load waits until hold and egate
// are both ready and is then added to local time, reaching schedule time or
// the offset three cycles later, which is why all three exports come from
// that later timeline. The trim multiply and the slew only change the
// increment and never wait.
module abt_tbase
  import abt_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  abt_tbase_ctl_t csr_tbase_ctl,
    input  logic           hold_tbase_ready,
    input  logic           egate_tbase_ready,
    output abt_time_t      tbase_local_time,
    output abt_time_t      tbase_sched_time,
    output abt_offset_t    tbase_sched_offset,
    output abt_step_t      tbase_step,
    output logic           tbase_csr_busy,
    output logic           tbase_step_busy,
    output logic           tbase_csr_step_pending
);

  localparam int unsigned IncrW = 40;
  localparam int unsigned SegW = 32;
  localparam int unsigned AccumW = 3 * SegW;
  localparam int unsigned HiddenW = 16;
  localparam int unsigned TrimW = 32;
  localparam int unsigned SlewW = 48;
  localparam int unsigned RateW = 24;
  localparam int unsigned AlignDelay = 3;
  localparam int unsigned CountW = 6;
  localparam logic [IncrW-1:0] IncrReset = 40'h02_C71C71C7;

  // round(2^62 / (256 * 10^9)): one trim unit is 1/256 ppb
  localparam int unsigned ScaleShift = 62;
  localparam logic [RateW:0] TrimFactor = 25'd18014399;
  localparam int unsigned ScaleBits = RateW + 1;
  localparam int unsigned DeltaW = AccumW - ScaleShift;

  // Command register
  abt_tbase_ctl_t ctl_q;
  logic           step_pending_q;
  logic           load_accept;
  logic           step_accept;

  // A step or load strobe that meets a pending one is dropped, so the
  // pending value and its measured size stay put until the commit
  assign load_accept = csr_tbase_ctl.load_write && !step_pending_q;
  assign step_accept = csr_tbase_ctl.step_write && !csr_tbase_ctl.load_write && !step_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q.incr_write <= 1'b0;
      ctl_q.trim_write <= 1'b0;
      ctl_q.load_write <= 1'b0;
      ctl_q.step_write <= 1'b0;
      ctl_q.slew_write <= 1'b0;
      ctl_q.incr       <= '0;
      ctl_q.trim       <= '0;
      ctl_q.load_time  <= '0;
      ctl_q.step       <= '0;
      ctl_q.slew       <= '0;
      ctl_q.slew_rate  <= '0;
    end else begin
      ctl_q.incr_write <= csr_tbase_ctl.incr_write;
      ctl_q.trim_write <= csr_tbase_ctl.trim_write;
      ctl_q.load_write <= load_accept;
      ctl_q.step_write <= step_accept;
      ctl_q.slew_write <= csr_tbase_ctl.slew_write;
      if (csr_tbase_ctl.incr_write) begin
        ctl_q.incr <= csr_tbase_ctl.incr;
      end
      if (csr_tbase_ctl.trim_write) begin
        ctl_q.trim <= csr_tbase_ctl.trim;
      end
      if (load_accept) begin
        ctl_q.load_time <= csr_tbase_ctl.load_time;
      end
      if (step_accept) begin
        ctl_q.step <= csr_tbase_ctl.step;
      end
      if (csr_tbase_ctl.slew_write) begin
        ctl_q.slew      <= csr_tbase_ctl.slew;
        ctl_q.slew_rate <= csr_tbase_ctl.slew_rate;
      end
    end
  end

  // Base increment and trim
  logic [IncrW-1:0] base_q;
  logic [TrimW-1:0] trim_q;
  logic [IncrW-1:0] base_next;
  logic [TrimW-1:0] trim_next;
  logic             trim_start;

  assign trim_start = ctl_q.incr_write || ctl_q.trim_write;
  assign base_next  = ctl_q.incr_write ? ctl_q.incr : base_q;
  assign trim_next  = ctl_q.trim_write ? ctl_q.trim : trim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= IncrReset;
      trim_q <= '0;
    end else if (trim_start) begin
      base_q <= base_next;
      trim_q <= trim_next;
    end
  end

  // Trim multiply: delta = (base * |trim| * TrimFactor) >> ScaleShift
  typedef enum logic [2:0] {
    TrimIdle,
    TrimProduct,
    TrimProductFlush,
    TrimReload,
    TrimScale,
    TrimScaleFlush,
    TrimApply
  } trim_state_e;

  trim_state_e              trim_state_q;
  logic        [CountW-1:0] trim_count_q;
  logic        [AccumW-1:0] mcand_q;
  logic        [ TrimW-1:0] mplier_q;
  logic        [  SegW-1:0] acc0_q;
  logic        [  SegW-1:0] acc1_q;
  logic        [  SegW-1:0] acc2_q;
  logic                     acc_carry0_q;
  logic                     acc_carry1_q;
  logic        [AccumW-1:0] partial;
  logic        [    SegW:0] acc_sum0;
  logic        [    SegW:0] acc_sum1;
  logic        [  SegW-1:0] acc_sum2;
  logic        [ TrimW-1:0] trim_magnitude;
  logic        [DeltaW-1:0] delta;
  logic        [ IncrW-1:0] incr_trim_q;

  assign trim_magnitude = trim_next[TrimW-1] ? (~trim_next + 1'b1) : trim_next;
  assign partial        = mplier_q[0] ? mcand_q : '0;
  assign acc_sum0       = {1'b0, acc0_q} + {1'b0, partial[SegW-1:0]};
  assign acc_sum1       = {1'b0, acc1_q} + {1'b0, partial[SegW+:SegW]} + (SegW + 1)'(acc_carry0_q);
  assign acc_sum2       = acc2_q + partial[2*SegW+:SegW] + SegW'(acc_carry1_q);
  assign delta          = {acc2_q, acc1_q[SegW-1-:DeltaW-SegW]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_state_q <= TrimIdle;
      trim_count_q <= '0;
      mcand_q      <= '0;
      mplier_q     <= '0;
      acc0_q       <= '0;
      acc1_q       <= '0;
      acc2_q       <= '0;
      acc_carry0_q <= 1'b0;
      acc_carry1_q <= 1'b0;
      incr_trim_q  <= IncrReset;
    end else if (trim_start) begin
      // A new write restarts the multiply with the latest base and trim
      trim_state_q <= TrimProduct;
      trim_count_q <= CountW'(TrimW - 1);
      mcand_q      <= AccumW'(base_next);
      mplier_q     <= trim_magnitude;
      acc0_q       <= '0;
      acc1_q       <= '0;
      acc2_q       <= '0;
      acc_carry0_q <= 1'b0;
      acc_carry1_q <= 1'b0;
    end else begin
      unique case (trim_state_q)
        TrimProduct, TrimScale, TrimProductFlush, TrimScaleFlush: begin
          acc0_q       <= acc_sum0[SegW-1:0];
          acc1_q       <= acc_sum1[SegW-1:0];
          acc2_q       <= acc_sum2;
          acc_carry0_q <= acc_sum0[SegW];
          acc_carry1_q <= acc_sum1[SegW];
          mcand_q      <= mcand_q << 1;
          mplier_q     <= mplier_q >> 1;
          trim_count_q <= trim_count_q - 1'b1;
          if (trim_count_q == '0) begin
            unique case (trim_state_q)
              TrimProduct: begin
                trim_state_q <= TrimProductFlush;
                trim_count_q <= CountW'(1);
              end
              TrimProductFlush: begin
                trim_state_q <= TrimReload;
              end
              TrimScale: begin
                trim_state_q <= TrimScaleFlush;
                trim_count_q <= CountW'(1);
              end
              default: begin
                trim_state_q <= TrimApply;
              end
            endcase
          end
        end
        TrimReload: begin
          trim_state_q <= TrimScale;
          trim_count_q <= CountW'(ScaleBits - 1);
          mcand_q      <= {acc2_q, acc1_q, acc0_q};
          mplier_q     <= TrimW'(TrimFactor);
          acc0_q       <= '0;
          acc1_q       <= '0;
          acc2_q       <= '0;
          acc_carry0_q <= 1'b0;
          acc_carry1_q <= 1'b0;
        end
        TrimApply: begin
          trim_state_q <= TrimIdle;
          incr_trim_q  <= trim_q[TrimW-1] ? base_q - IncrW'(delta) : base_q + IncrW'(delta);
        end
        default: begin
        end
      endcase
    end
  end

  // Slew: remaining offset in units of 2^-32 ns, split into two 32-bit halves
  // with a registered borrow between them
  logic             slew_active_q;
  logic             slew_negative_q;
  logic [RateW-1:0] slew_rate_q;
  logic [ SegW-1:0] slew_high_q;
  logic [ SegW-1:0] slew_low_q;
  logic             slew_borrow_q;
  logic [RateW-1:0] slew_adjust_q;
  logic             slew_adjust_negative_q;
  logic [SlewW-1:0] slew_magnitude;
  logic             slew_high_mode;
  logic [   SegW:0] slew_diff;
  logic [RateW-1:0] slew_adjust;

  assign slew_magnitude = ctl_q.slew[SlewW-1] ? (~ctl_q.slew + 1'b1) : ctl_q.slew;
  assign slew_high_mode = (slew_high_q > SegW'(1)) || ((slew_high_q == SegW'(1)) && !slew_borrow_q);
  assign slew_diff = {1'b0, slew_low_q} - (SegW + 1)'(slew_rate_q);
  assign slew_adjust = (slew_high_mode || !slew_diff[SegW]) ? slew_rate_q : slew_low_q[RateW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_active_q          <= 1'b0;
      slew_negative_q        <= 1'b0;
      slew_rate_q            <= '0;
      slew_high_q            <= '0;
      slew_low_q             <= '0;
      slew_borrow_q          <= 1'b0;
      slew_adjust_q          <= '0;
      slew_adjust_negative_q <= 1'b0;
    end else begin
      slew_adjust_negative_q <= slew_negative_q;
      if (ctl_q.slew_write) begin
        slew_active_q   <= (ctl_q.slew != '0) && (ctl_q.slew_rate != '0);
        slew_negative_q <= ctl_q.slew[SlewW-1];
        slew_rate_q     <= ctl_q.slew_rate;
        slew_high_q     <= SegW'(slew_magnitude[SlewW-1:HiddenW]);
        slew_low_q      <= {slew_magnitude[HiddenW-1:0], HiddenW'(0)};
        slew_borrow_q   <= 1'b0;
        slew_adjust_q   <= '0;
      end else if (slew_active_q) begin
        slew_adjust_q <= slew_adjust;
        if (slew_high_mode) begin
          slew_low_q    <= slew_diff[SegW-1:0];
          slew_borrow_q <= slew_diff[SegW];
          slew_high_q   <= slew_high_q - SegW'(slew_borrow_q);
        end else begin
          // What is left fits the low half
          slew_high_q   <= '0;
          slew_borrow_q <= 1'b0;
          if (slew_diff[SegW] || (slew_diff[SegW-1:0] == '0)) begin
            slew_low_q    <= '0;
            slew_active_q <= 1'b0;
          end else begin
            slew_low_q <= slew_diff[SegW-1:0];
          end
        end
      end else begin
        slew_adjust_q <= '0;
      end
    end
  end

  // Effective increment
  logic [IncrW-1:0] incr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_q <= IncrReset;
    end else begin
      incr_q <= slew_adjust_negative_q ? incr_trim_q - IncrW'(slew_adjust_q) :
          incr_trim_q + IncrW'(slew_adjust_q);
    end
  end

  // Waiting step or load
  logic        size_known_q;
  abt_offset_t pending_size_q;
  logic        step_busy_q;
  logic        apply_q;
  logic        step_commit;
  logic        local_change_valid;
  logic        local_measure_valid;
  abt_offset_t local_change;

  assign step_commit = step_pending_q && size_known_q && hold_tbase_ready && egate_tbase_ready &&
      !step_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending_q <= 1'b0;
      size_known_q   <= 1'b0;
    end else if (load_accept || step_accept) begin
      step_pending_q <= 1'b1;
      size_known_q   <= 1'b0;
    end else begin
      if (step_commit) begin
        step_pending_q <= 1'b0;
      end
      if (ctl_q.step_write || local_measure_valid) begin
        size_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_size_q <= '0;
    end else if (ctl_q.step_write) begin
      pending_size_q <= ctl_q.step;
    end else if (local_measure_valid) begin
      pending_size_q <= local_change;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q     <= 1'b0;
      step_busy_q <= 1'b0;
    end else begin
      apply_q <= step_commit;
      if (step_commit) begin
        step_busy_q <= 1'b1;
      end else if (tbase_step.valid) begin
        step_busy_q <= 1'b0;
      end
    end
  end

  assign tbase_step_busy        = step_busy_q;
  assign tbase_csr_step_pending = step_pending_q;

  // Local time. A load is first measured against local time and later
  // added as a step of that size, so the time it waited is kept.
  logic [AccumW-1:0] local_value;
  logic              local_adjust_valid;

  assign local_adjust_valid = ctl_q.load_write || apply_q;

  abt_tbase_accum u_local (
      .clk           (clk),
      .rst_n         (rst_n),
      .incr          (incr_q),
      .adjust_valid  (local_adjust_valid),
      .adjust_measure(ctl_q.load_write),
      .adjust_negate (1'b0),
      .adjust_value  (ctl_q.load_write ? ctl_q.load_time : pending_size_q),
      .value         (local_value),
      .change_valid  (local_change_valid),
      .measure_valid (local_measure_valid),
      .change        (local_change)
  );

  // Increment for the trailing accumulators
  logic [AlignDelay-1:0][IncrW-1:0] incr_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_delay_q <= '0;
    end else begin
      incr_delay_q <= {incr_delay_q[AlignDelay-2:0], incr_q};
    end
  end

  // Schedule time takes forward changes, the offset takes backward ones
  logic                     change_backward;
  logic        [AccumW-1:0] sched_value;
  logic        [AccumW-1:0] offset_value;
  logic                     sched_change_valid;
  logic                     offset_change_valid;
  abt_offset_t              sched_change;
  abt_offset_t              offset_change;
  logic                     sched_measure_valid;
  logic                     offset_measure_valid;

  assign change_backward = local_change[TimeW-1];

  abt_tbase_accum u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .incr          (incr_delay_q[AlignDelay-1]),
      .adjust_valid  (local_change_valid && !change_backward),
      .adjust_measure(1'b0),
      .adjust_negate (1'b0),
      .adjust_value  (local_change),
      .value         (sched_value),
      .change_valid  (sched_change_valid),
      .measure_valid (sched_measure_valid),
      .change        (sched_change)
  );

  abt_tbase_accum u_offset (
      .clk           (clk),
      .rst_n         (rst_n),
      .incr          ('0),
      .adjust_valid  (local_change_valid && change_backward),
      .adjust_measure(1'b0),
      .adjust_negate (1'b1),
      .adjust_value  (local_change),
      .value         (offset_value),
      .change_valid  (offset_change_valid),
      .measure_valid (offset_measure_valid),
      .change        (offset_change)
  );

  // Local time delayed to meet the other two
  logic [AlignDelay-1:0][TimeW-1:0] local_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_delay_q <= '0;
    end else begin
      local_delay_q <= {local_delay_q[AlignDelay-2:0], local_value[AccumW-1:HiddenW]};
    end
  end

  // Exports
  assign tbase_local_time   = local_delay_q[AlignDelay-1];
  assign tbase_sched_time   = sched_value[AccumW-1:HiddenW];
  assign tbase_sched_offset = offset_value[AccumW-1:HiddenW];
  assign tbase_step.valid   = sched_change_valid || offset_change_valid;
  assign tbase_step.size    = sched_change_valid ? sched_change : offset_change;
  assign tbase_csr_busy     = (trim_state_q != TrimIdle) || slew_active_q;

  // Hidden bits are not exported
  logic unused_hidden;

  assign unused_hidden = ^{offset_value[HiddenW-1:0], sched_value[HiddenW-1:0],
                           local_value[HiddenW-1:0]};

  // Only the local accumulator measures
  logic unused_measure;

  assign unused_measure = sched_measure_valid ^ offset_measure_valid;

endmodule
