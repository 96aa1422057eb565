// Change requests and the switch instant of the gate list. A request, or an
// entry write to the pending list, starts the remainder engine on the new
// base and cycle time to find the switch instant W, and the list switches
// once local time reaches W. The same engine realigns the running cycle
// after a step. Until W is known we bound it from below for the guard band.
module abt_egate_switch
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input abt_qbv_ctl_t csr_qbv_ctl,

    input  logic        step,
    input  logic        tbase_step_busy,
    output logic        egate_tbase_ready,
    input  logic [63:0] tbase_local_ns,
    input  logic [63:0] local_ns,

    // Cycle engine
    input  logic        oper_valid,
    input  logic [31:0] oper_cycle,
    input  logic [63:0] cycle_start,
    input  logic        cycle_carry,
    input  logic        find_realign,
    input  logic        engine_settled,
    output logic        realign_done,
    output logic [63:0] realign_start,

    // Pending change
    input  logic               runs_done,
    output logic               list_enable,
    output logic               list_pending,
    output logic               change,
    output logic               rewrite,
    output logic [       31:0] admin_cycle,
    output logic [QbvIndexW:0] admin_length,
    output logic               switch_now,
    output logic [       63:0] switch_time,

    // Bound of the switch for the guard band
    output logic        opening,
    output logic [31:0] bound_ns,
    output logic        bound_apply,
    output logic        admin_ready
);

  localparam logic [31:0] SwitchMarginNs = 32'd8192;
  // Switch instants further away than this are not near enough to matter
  localparam int unsigned NearW = 30;

  typedef enum logic [1:0] {
    RemFree,
    RemRealign,
    RemSwitch
  } rem_user_e;

  // Pending change
  logic                    enable_q;
  logic                    pending_q;
  logic      [       63:0] admin_base_q;
  logic      [       31:0] admin_cycle_q;
  logic      [QbvIndexW:0] admin_length_q;
  logic                    switch_known_q;
  logic                    switch_armed_q;
  logic                    switch_calc_q;
  logic      [       63:0] switch_time_q;
  logic                    switch_high_gt_q;
  logic                    switch_high_eq_q;
  logic                    switch_due;
  logic                    realign_q;
  logic                    request_ok;

  // Remainder engine
  logic                    rem_start;
  logic                    rem_for_realign;
  logic      [       63:0] rem_subtrahend;
  logic      [       31:0] rem_offset;
  logic      [       31:0] rem_divisor;
  logic                    rem_done;
  logic      [       63:0] rem_sum;
  logic                    rem_negative;
  logic                    rem_zero;
  logic      [       31:0] rem_remainder;
  rem_user_e               rem_user_q;

  abt_egate_remainder u_remainder (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rem_start),
      .minuend   (local_ns),
      .offset    (rem_offset),
      .subtrahend(rem_subtrahend),
      .divisor   (rem_divisor),
      .done      (rem_done),
      .sum       (rem_sum),
      .negative  (rem_negative),
      .zero      (rem_zero),
      .remainder (rem_remainder)
  );

  // Result finish, a 64-bit add or subtract in two halves
  typedef enum logic [1:0] {
    FinIdle,
    FinLow,
    FinHigh
  } fin_state_e;

  fin_state_e        fin_q;
  logic              fin_realign_q;
  logic              fin_subtract_q;
  logic              fin_from_base_q;
  logic       [31:0] fin_offset_q;
  logic              fin_carry_q;
  logic       [31:0] fin_low_q;

  // A pending list is redone if its entries are written
  assign rewrite = pending_q && csr_qbv_ctl.entry_write && init_done;

  // A request outside the limits is ignored, because the remainder needs a
  // nonzero cycle and relative times must stay within 2^31 ns
  assign request_ok = (csr_qbv_ctl.cycle_time != '0) && (csr_qbv_ctl.cycle_time[31:30] == '0) &&
                      (csr_qbv_ctl.list_length != '0) &&
                      (csr_qbv_ctl.list_length <= (QbvIndexW + 1)'(QbvEntries));
  assign change = csr_qbv_ctl.change_request && init_done && request_ok;

  // Switch instant reached, high words one clock late, so only once the
  // instant has been known for a clock
  assign switch_due = switch_known_q && switch_armed_q &&
                      (switch_high_gt_q ||
                       (switch_high_eq_q && (local_ns[31:0] >= switch_time_q[31:0])));
  assign switch_now = switch_due && pending_q && runs_done && !step && !change && !rewrite;

  // Remainder requests, realignment first
  always_comb begin
    rem_start       = 1'b0;
    rem_for_realign = 1'b0;
    if (rem_user_q == RemFree && fin_q == FinIdle && !step && !change && !rewrite &&
        !cycle_carry && !tbase_step_busy) begin
      if (realign_q && oper_valid) begin
        rem_start       = 1'b1;
        rem_for_realign = 1'b1;
      end else if (switch_calc_q) begin
        rem_start = 1'b1;
      end
    end
  end

  // A step is taken only with nothing computed or waiting to be. A start
  // held back by tbase_step_busy keeps ready low, so tbase cannot commit the
  // next step before the one in flight has been taken up.
  assign egate_tbase_ready = (rem_user_q == RemFree) && (fin_q == FinIdle) && !realign_q &&
                             !switch_calc_q;

  // Operands of the run in progress. Each stays put while its user runs,
  // because anything that moves it also drops the run.
  assign rem_subtrahend = (rem_user_q == RemSwitch) ? admin_base_q : cycle_start;
  assign rem_offset = (rem_user_q == RemSwitch) ? SwitchMarginNs : 32'd0;
  assign rem_divisor = (rem_user_q == RemSwitch) ? admin_cycle_q : oper_cycle;

  // The base and the remainder stay in place while the result is finished,
  // because nothing starts the remainder again before then and a request
  // that moves the base drops the result
  logic [63:0] fin_base;
  logic [31:0] fin_high;
  logic [31:0] rem_cycle_left;

  assign fin_base = fin_from_base_q ? admin_base_q : rem_sum;
  assign fin_high = fin_base[63:32] + {32{fin_subtract_q}} + {31'd0, fin_carry_q};
  assign rem_cycle_left = ((rem_user_q == RemRealign) ? oper_cycle : admin_cycle_q) - rem_remainder;

  // Change requests, steps and the remainder engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q         <= 1'b0;
      pending_q        <= 1'b0;
      admin_base_q     <= '0;
      admin_cycle_q    <= '0;
      admin_length_q   <= '0;
      switch_known_q   <= 1'b0;
      switch_armed_q   <= 1'b0;
      switch_calc_q    <= 1'b0;
      switch_time_q    <= '0;
      switch_high_gt_q <= 1'b0;
      switch_high_eq_q <= 1'b0;
      rem_user_q       <= RemFree;
      realign_q        <= 1'b0;
      fin_q            <= FinIdle;
      fin_realign_q    <= 1'b0;
      fin_subtract_q   <= 1'b0;
      fin_from_base_q  <= 1'b0;
      fin_offset_q     <= '0;
      fin_carry_q      <= 1'b0;
      fin_low_q        <= '0;
    end else begin
      enable_q         <= csr_qbv_ctl.enable;
      switch_armed_q   <= switch_known_q;
      switch_high_gt_q <= (local_ns[63:32] > switch_time_q[63:32]);
      switch_high_eq_q <= (local_ns[63:32] == switch_time_q[63:32]);

      if (rem_start) begin
        rem_user_q <= rem_for_realign ? RemRealign : RemSwitch;
        if (rem_for_realign) begin
          realign_q <= 1'b0;
        end else begin
          switch_calc_q <= 1'b0;
        end
      end

      // Offset into the cycle, or the switch instant
      if (rem_done && rem_user_q != RemFree) begin
        rem_user_q    <= RemFree;
        fin_q         <= FinLow;
        fin_realign_q <= (rem_user_q == RemRealign);
        if (rem_user_q == RemRealign) begin
          fin_subtract_q  <= 1'b1;
          fin_from_base_q <= 1'b0;
          fin_offset_q    <= !rem_negative ? rem_remainder : rem_zero ? 32'd0 : rem_cycle_left;
        end else if (rem_negative) begin
          fin_subtract_q  <= 1'b0;
          fin_from_base_q <= 1'b1;
          fin_offset_q    <= '0;
        end else begin
          fin_subtract_q  <= 1'b0;
          fin_from_base_q <= 1'b0;
          fin_offset_q    <= rem_zero ? 32'd0 : rem_cycle_left;
        end
      end

      unique case (fin_q)
        FinIdle: ;

        FinLow: begin
          {fin_carry_q, fin_low_q} <= {1'b0, fin_base[31:0]} +
                                      {1'b0, fin_subtract_q ? ~fin_offset_q : fin_offset_q} +
                                      {32'd0, fin_subtract_q};
          fin_q <= FinHigh;
        end

        FinHigh: begin
          fin_q <= FinIdle;
          if (!fin_realign_q) begin
            switch_time_q  <= {fin_high, fin_low_q};
            switch_known_q <= 1'b1;
          end
        end

        default: fin_q <= FinIdle;
      endcase

      // The switch itself
      if (switch_now) begin
        pending_q      <= 1'b0;
        switch_known_q <= 1'b0;
        realign_q      <= 1'b0;
        if (rem_user_q == RemRealign) begin
          rem_user_q <= RemFree;
        end
        if (fin_realign_q) begin
          fin_q <= FinIdle;
        end
      end

      // A new request replaces the pending one, and a write to the pending
      // list counts as a new request with the same base, cycle and length
      if (change) begin
        pending_q      <= 1'b1;
        admin_base_q   <= csr_qbv_ctl.base_time;
        admin_cycle_q  <= csr_qbv_ctl.cycle_time;
        admin_length_q <= csr_qbv_ctl.list_length;
      end
      if (change || rewrite) begin
        switch_known_q <= 1'b0;
        switch_calc_q  <= 1'b1;
        if (rem_user_q == RemSwitch) begin
          rem_user_q <= RemFree;
        end
        if (!fin_realign_q) begin
          fin_q <= FinIdle;
        end
      end

      // A switch taken a cycle or more late is realigned like a step
      if (find_realign) begin
        realign_q <= 1'b1;
      end

      // A step restarts every computation that used the old time
      if (step) begin
        realign_q  <= oper_valid;
        rem_user_q <= RemFree;
        fin_q      <= FinIdle;
        if (pending_q || change) begin
          switch_known_q <= 1'b0;
          switch_calc_q  <= 1'b1;
        end
      end
    end
  end

  assign realign_done  = (fin_q == FinHigh) && fin_realign_q;
  assign realign_start = {fin_high, fin_low_q};

  // Bound of a pending switch. Until its instant is known we only know that
  // it lies at least the margin after local time when the computation starts.
  logic [    31:0] floor_q;
  logic [     2:0] known_age_q;
  logic            near_borrow_q;
  logic [31:NearW] near_low_q;
  logic [    32:0] near_low_diff;
  logic [    31:0] near_local_high_q;
  logic [    31:0] near_high_q;
  logic [31:NearW] near_low_d_q;
  logic            near_q;
  logic            bound_known;
  logic            opening_q;

  assign near_low_diff = {1'b0, switch_time_q[31:0]} - {1'b0, local_ns[31:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q           <= '0;
      known_age_q       <= '0;
      near_borrow_q     <= 1'b0;
      near_low_q        <= '0;
      near_local_high_q <= '0;
      near_high_q       <= '0;
      near_low_d_q      <= '0;
      near_q            <= 1'b0;
    end else begin
      // Taken from the undelayed time, so that it follows a step at once
      if (!(rem_start && !rem_for_realign) && (switch_calc_q || change || rewrite || step)) begin
        floor_q <= tbase_local_ns[31:0] + SwitchMarginNs;
      end

      // Distance to the instant, in halves over three clocks. The instant
      // needs no delay of its own, because the distance is only used three
      // clocks after the instant is set.
      known_age_q <= switch_known_q ? {known_age_q[1:0], 1'b1} : '0;
      near_borrow_q <= near_low_diff[32];
      near_low_q <= near_low_diff[31:NearW];
      near_local_high_q <= local_ns[63:32];
      near_high_q <= switch_time_q[63:32] - near_local_high_q - {31'd0, near_borrow_q};
      near_low_d_q <= near_low_q;
      near_q <= ((near_high_q == '0) && (near_low_d_q == '0)) ||
                ((near_high_q == '1) && (near_low_d_q == '1));
    end
  end

  assign bound_known = switch_known_q && (known_age_q == '1);
  assign bound_ns    = (bound_known || opening_q) ? switch_time_q[31:0] : floor_q;
  assign bound_apply = enable_q && ((pending_q && (!bound_known || near_q)) || opening_q);
  assign admin_ready = (bound_known && runs_done) || opening_q;

  // Opening of the new list, from the switch until the engine has found the
  // running entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opening_q <= 1'b0;
    end else if (step || change || rewrite) begin
      opening_q <= 1'b0;
    end else if (switch_now) begin
      opening_q <= 1'b1;
    end else if (engine_settled) begin
      opening_q <= 1'b0;
    end
  end

  assign opening      = opening_q;
  assign list_enable  = enable_q;
  assign list_pending = pending_q;
  assign admin_cycle  = admin_cycle_q;
  assign admin_length = admin_length_q;
  assign switch_time  = switch_time_q;

  logic unused_switch;
  assign unused_switch = ^{tbase_local_ns[63:32], near_low_diff[NearW-1:0], csr_qbv_ctl.entry_index,
                          csr_qbv_ctl.entry};

endmodule
