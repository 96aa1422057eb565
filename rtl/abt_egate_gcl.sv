// Gate control list and cycle engine. The banks sit in one RAM as software
// wrote them, and the engine runs the oper bank on local time. It finds the
// running entry after a switch or a step with a pipelined lookup over the end
// offsets and prefetches each following entry the same way, so gates and
// close times change together. The remainder engine gives the switch instant
// of a change request and realigns the cycle after a step.
module abt_egate_gcl
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  abt_qbv_ctl_t                    csr_qbv_ctl,
    input  logic                            csr_qbv_read_bank,
    input  logic            [QbvIndexW-1:0] csr_qbv_read_index,
    output abt_gate_entry_t                 egate_csr_qbv_entry,
    output abt_qbv_status_t                 egate_csr_qbv_status,
    output logic                            egate_csr_qbv_switched,

    input  abt_time_t tbase_local_time,
    input  abt_step_t tbase_step,
    input  logic      tbase_step_busy,
    output logic      egate_tbase_ready,

    // Running list
    output logic                            gcl_pause,
    output logic                            gcl_settled,
    output logic [Classes-1:0]              gcl_gates,
    output logic [Classes-1:0][       31:0] gcl_close_rel,
    output logic [Classes-1:0]              gcl_close_never,
    output logic [Classes-1:0][WindowW-1:0] gcl_longest,
    output logic [Classes-1:0]              gcl_longest_never
);

  localparam logic [31:0] SwitchMarginNs = 32'd4096;
  // Switch instants further away than this are not near enough to matter
  localparam int unsigned NearW = 30;

  typedef enum logic [2:0] {
    EngOff,
    EngQuery,
    EngLook,
    EngSum,
    EngStart,
    EngRun
  } eng_state_e;

  typedef enum logic [1:0] {
    RemFree,
    RemRealign,
    RemSwitch
  } rem_user_e;

  logic                          gcl_ram_write;
  logic            [QbvIndexW:0] gcl_ram_addr;
  abt_gate_entry_t               gcl_ram_data;

  // Initialization sweep
  logic                          init_busy_q;
  logic            [QbvIndexW:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == '1) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done = ~init_busy_q;

  // Oper state
  logic        oper_valid_q;
  logic        oper_bank_q;
  logic [31:0] oper_cycle_q;

  // Admin bank writes
  assign gcl_ram_write = init_busy_q | csr_qbv_ctl.entry_write;
  assign gcl_ram_addr  = init_busy_q ? init_addr_q : {~oper_bank_q, csr_qbv_ctl.entry_index};
  assign gcl_ram_data  = init_busy_q ? '0 : csr_qbv_ctl.entry;

  // Both banks
  logic                          runs_list_read;
  logic            [QbvIndexW:0] runs_list_addr;
  logic                          runs_list_stall;
  abt_gate_entry_t               runs_list_entry;

  abt_egate_list u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .list_write      (gcl_ram_write),
      .list_write_addr (gcl_ram_addr),
      .list_write_entry(gcl_ram_data),
      .readback_addr   ({csr_qbv_read_bank, csr_qbv_read_index}),
      .readback_entry  (egate_csr_qbv_entry),
      .pass_read       (runs_list_read),
      .pass_addr       (runs_list_addr),
      .pass_stall      (runs_list_stall),
      .pass_entry      (runs_list_entry)
  );

  // Local time, one clock late
  logic [63:0] local_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q <= '0;
    end else begin
      local_q <= tbase_local_time.ns;
    end
  end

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
      .minuend   (local_q),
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

  fin_state_e                                            fin_q;
  logic                                                  fin_realign_q;
  logic                                                  fin_subtract_q;
  logic                                                  fin_from_base_q;
  logic            [         31:0]                       fin_offset_q;
  logic                                                  fin_carry_q;
  logic            [         31:0]                       fin_low_q;

  // Cycle engine
  eng_state_e                                            eng_q;
  logic            [         63:0]                       cycle_start_q;
  logic                                                  cycle_carry_q;
  logic            [         31:0]                       pos_q;
  logic                                                  pos_fresh_q;
  logic            [         31:0]                       entry_end_q;
  logic            [  Classes-1:0]                       gates_q;
  logic            [         31:0]                       entry_start_q;
  logic            [  Classes-1:0][  RunW-1:0]           entry_runs_q;
  logic                                                  find_switch_q;
  logic                                                  next_wrap_q;
  logic            [  Classes-1:0]                       next_gates_q;
  logic            [         31:0]                       next_end_q;
  logic            [  Classes-1:0][  RunW-1:0]           next_runs_q;
  logic            [         31:0]                       next_start_q;
  logic                                                  realign_q;
  logic                                                  catching_q;
  logic                                                  switched_q;

  logic                                                  advance;
  logic                                                  entry_wrap;
  logic                                                  start_moved;
  logic                                                  find_realign;
  logic                                                  change;
  logic                                                  step;
  logic                                                  overtaken;
  logic                                                  rewrite;
  logic                                                  request_ok;
  logic                                                  switch_now;

  // Lookup
  logic                                                  query_flush;
  logic                                                  query_valid;
  logic            [         31:0]                       query_pos;
  logic                                                  found_valid;
  logic                                                  found_miss;
  logic            [QbvIndexW-1:0]                       found_index;
  logic            [         31:0]                       found_start;
  logic            [         31:0]                       found_end;

  // Table RAM rows. End rows carry eight end offsets where table rows carry
  // the runs.
  logic                                                  ends_read;
  logic            [     GroupW:0]                       ends_addr;
  logic            [TableRowW-1:0]                       row_data;
  logic            [   Groups-1:0][  EndW-1:0]           row_ends;
  logic            [          1:0][Groups-1:0][EndW-1:0] group_ends;
  logic                                                  engine_read;
  abt_egate_row_t                                        engine_row;
  abt_egate_slot_t                                       list_slot;

  assign engine_row = row_data;

  for (genvar j = 0; j < Groups; j++) begin : g_row_ends
    assign row_ends[j] = engine_row.runs[j][EndW-1:0];
  end

  abt_egate_lookup u_lookup (
      .clk        (clk),
      .rst_n      (rst_n),
      .group_ends (group_ends),
      .row_read   (ends_read),
      .row_addr   (ends_addr),
      .row_ends   (row_ends),
      .query_flush(query_flush),
      .query_valid(query_valid),
      .query_bank (oper_bank_q),
      .query_pos  (query_pos),
      .query_cycle(oper_cycle_q),
      .found_valid(found_valid),
      .found_miss (found_miss),
      .found_index(found_index),
      .found_start(found_start),
      .found_end  (found_end)
  );

  // Run table
  logic                            runs_start;
  logic                            runs_done;
  logic [Classes-1:0][WindowW-1:0] runs_longest;
  logic [Classes-1:0]              runs_never;
  logic [Classes-1:0][       31:0] admin_first;
  logic [Classes-1:0][WindowW-1:0] admin_longest;
  logic [Classes-1:0]              admin_never;

  abt_egate_runs u_runs (
      .clk               (clk),
      .rst_n             (rst_n),
      .runs_list_read    (runs_list_read),
      .runs_list_addr    (runs_list_addr),
      .runs_list_stall   (runs_list_stall),
      .runs_list_entry   (runs_list_entry),
      .runs_start        (runs_start),
      .runs_bank         (~oper_bank_q),
      .runs_cycle_time   (change ? csr_qbv_ctl.cycle_time : admin_cycle_q),
      .runs_list_length  (change ? csr_qbv_ctl.list_length : admin_length_q),
      .runs_done         (runs_done),
      .table_read        (engine_read),
      .table_addr        ({oper_bank_q, found_index}),
      .ends_read         (ends_read),
      .ends_addr         (ends_addr),
      .row_data          (row_data),
      .group_ends        (group_ends),
      .runs_switch       (switch_now),
      .runs_longest      (runs_longest),
      .runs_never        (runs_never),
      .runs_admin_first  (admin_first),
      .runs_admin_longest(admin_longest),
      .runs_admin_never  (admin_never)
  );

  // A pending list is redone if its entries are written
  assign rewrite = pending_q && csr_qbv_ctl.entry_write && !init_busy_q;
  assign runs_start = change || rewrite;

  // A request outside the limits is ignored, because the remainder needs a
  // nonzero cycle and relative times must stay within 2^31 ns
  assign request_ok = (csr_qbv_ctl.cycle_time != '0) && (csr_qbv_ctl.cycle_time[31:30] == '0) &&
                      (csr_qbv_ctl.list_length != '0) &&
                      (csr_qbv_ctl.list_length <= (QbvIndexW + 1)'(QbvEntries));
  assign change = csr_qbv_ctl.change_request && init_done && request_ok;
  assign step = tbase_step.valid;

  // An entry that reaches the cycle time ends the cycle
  assign entry_wrap = (entry_end_q == oper_cycle_q);

  // Short entries can end before the prefetch is done. The engine then
  // looks up the position afresh, so it never falls behind by more than
  // one lookup.
  assign overtaken = advance && !entry_wrap && (entry_end_q != '0) && (pos_q >= next_end_q);
  assign advance = (eng_q == EngRun) && pos_fresh_q && (pos_q >= entry_end_q);

  // The found entry's runs and gates are read straight from the lookup
  // result, and its offsets come with it
  assign engine_read = (eng_q == EngLook) && found_valid && !found_miss;
  assign list_slot.gates = engine_row.gates;
  assign list_slot.start_ns = found_start;
  assign list_slot.end_ns = found_end;
  assign find_realign = (eng_q == EngLook) && found_valid && found_miss && find_switch_q && !step &&
                        !switch_now;

  // Position of a find, or the end of the entry just entered. A switch, a
  // step or a realignment discards the lookup in flight.
  assign query_flush = step || switch_now || (fin_q == FinHigh && fin_realign_q);
  assign query_valid = (eng_q == EngQuery) || (advance && !overtaken);
  assign query_pos = (eng_q == EngQuery) ? local_q[31:0] - cycle_start_q[31:0] :
                     (next_end_q == oper_cycle_q) ? 32'd0 : next_end_q;

  // Switch instant reached, high words one clock late, so only once the
  // instant has been known for a clock
  assign switch_due = switch_known_q && switch_armed_q &&
                      (switch_high_gt_q ||
                       (switch_high_eq_q && (local_q[31:0] >= switch_time_q[31:0])));
  assign switch_now = switch_due && pending_q && runs_done && !step && !change && !rewrite;

  // Remainder requests, realignment first
  always_comb begin
    rem_start       = 1'b0;
    rem_for_realign = 1'b0;
    if (rem_user_q == RemFree && fin_q == FinIdle && !step && !change && !rewrite &&
        !cycle_carry_q && !tbase_step_busy) begin
      if (realign_q && oper_valid_q) begin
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
  assign rem_subtrahend = (rem_user_q == RemSwitch) ? admin_base_q : cycle_start_q;
  assign rem_offset     = (rem_user_q == RemSwitch) ? SwitchMarginNs : 32'd0;
  assign rem_divisor    = (rem_user_q == RemSwitch) ? admin_cycle_q : oper_cycle_q;

  // The base and the remainder stay in place while the result is finished,
  // because nothing starts the remainder again before then and a request
  // that moves the base drops the result
  logic [63:0] fin_base;
  logic [31:0] fin_high;
  logic [31:0] rem_cycle_left;

  assign fin_base = fin_from_base_q ? admin_base_q : rem_sum;
  assign fin_high = fin_base[63:32] + {32{fin_subtract_q}} + {31'd0, fin_carry_q};
  assign rem_cycle_left = ((rem_user_q == RemRealign) ? oper_cycle_q : admin_cycle_q) -
                          rem_remainder;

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
      switch_high_gt_q <= (local_q[63:32] > switch_time_q[63:32]);
      switch_high_eq_q <= (local_q[63:32] == switch_time_q[63:32]);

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
        realign_q  <= oper_valid_q;
        rem_user_q <= RemFree;
        fin_q      <= FinIdle;
        if (pending_q || change) begin
          switch_known_q <= 1'b0;
          switch_calc_q  <= 1'b1;
        end
      end
    end
  end

  // Cycle engine
  always_comb begin
    start_moved = 1'b0;
    if (!step) begin
      if (switch_now || (fin_q == FinHigh && fin_realign_q)) begin
        start_moved = 1'b1;
      end else if (advance && entry_wrap) begin
        start_moved = 1'b1;
      end else if ((eng_q == EngLook) && found_valid && found_miss && !find_switch_q) begin
        start_moved = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_valid_q  <= 1'b0;
      oper_bank_q   <= 1'b0;
      oper_cycle_q  <= '0;
      eng_q         <= EngOff;
      cycle_start_q <= '0;
      cycle_carry_q <= 1'b0;
      pos_q         <= '0;
      pos_fresh_q   <= 1'b0;
      entry_end_q   <= '0;
      gates_q       <= '0;
      entry_start_q <= '0;
      entry_runs_q  <= '0;
      find_switch_q <= 1'b0;
      next_wrap_q   <= 1'b0;
      next_gates_q  <= '0;
      next_end_q    <= '0;
      next_runs_q   <= '0;
      next_start_q  <= '0;
      catching_q    <= 1'b1;
      switched_q    <= 1'b0;
    end else begin
      switched_q  <= 1'b0;
      pos_q       <= local_q[31:0] - cycle_start_q[31:0];
      pos_fresh_q <= !start_moved;

      if (cycle_carry_q) begin
        cycle_start_q[63:32] <= cycle_start_q[63:32] + 32'd1;
        cycle_carry_q        <= 1'b0;
      end

      if (step) begin
        // Hold the gates until realigned
        if (oper_valid_q) begin
          eng_q      <= EngOff;
          catching_q <= 1'b1;
        end
      end else if (switch_now) begin
        oper_valid_q  <= 1'b1;
        oper_bank_q   <= ~oper_bank_q;
        oper_cycle_q  <= admin_cycle_q;
        cycle_start_q <= switch_time_q;
        cycle_carry_q <= 1'b0;
        entry_end_q   <= '0;
        find_switch_q <= 1'b1;
        next_wrap_q   <= 1'b0;
        eng_q         <= EngQuery;
        catching_q    <= 1'b1;
        switched_q    <= 1'b1;
      end else if (fin_q == FinHigh && fin_realign_q) begin
        cycle_start_q <= {fin_high, fin_low_q};
        cycle_carry_q <= 1'b0;
        entry_end_q   <= '0;
        find_switch_q <= 1'b0;
        next_wrap_q   <= 1'b0;
        eng_q         <= EngQuery;
        catching_q    <= 1'b1;
      end else begin
        unique case (eng_q)
          EngOff: ;

          EngQuery: eng_q <= EngLook;

          EngLook: begin
            if (found_valid) begin
              if (!found_miss) begin
                eng_q <= EngSum;
              end else if (find_switch_q) begin
                // Realigned by the remainder engine
                eng_q <= EngOff;
              end else begin
                // The position passed the cycle end during the lookup
                {cycle_carry_q, cycle_start_q[31:0]} <= {1'b0, cycle_start_q[31:0]} +
                                                        {1'b0, oper_cycle_q};
                eng_q <= EngQuery;
              end
            end
          end

          // The entry starts where the one before it ends
          EngSum: begin
            next_gates_q <= list_slot.gates;
            next_end_q   <= list_slot.end_ns;
            next_runs_q  <= engine_row.runs;
            next_start_q <= next_wrap_q ? oper_cycle_q : list_slot.start_ns;
            eng_q        <= EngStart;
          end

          EngStart: begin
            next_start_q <= cycle_start_q[31:0] + next_start_q;
            eng_q        <= EngRun;
          end

          EngRun: begin
            if (advance) begin
              entry_end_q   <= next_end_q;
              gates_q       <= next_gates_q;
              entry_start_q <= next_start_q;
              entry_runs_q  <= next_runs_q;
              if (entry_wrap) begin
                {cycle_carry_q, cycle_start_q[31:0]} <= {1'b0, cycle_start_q[31:0]} +
                                                        {1'b0, oper_cycle_q};
              end
              // The entry after this one, in the next cycle if this one ends it
              next_wrap_q <= (next_end_q == oper_cycle_q);
              catching_q  <= 1'b0;
              eng_q       <= EngLook;
              if (overtaken) begin
                entry_end_q   <= '0;
                find_switch_q <= 1'b0;
                next_wrap_q   <= 1'b0;
                eng_q         <= EngQuery;
              end
            end
          end

          default: eng_q <= EngOff;
        endcase
      end
    end
  end

  // Selection pause. Close times and longest windows reach the verdict five
  // clocks after a request, a rewrite, a step or the list being enabled, so
  // no frame is chosen in that clock or the four after it.
  logic       pause_start;
  logic [2:0] pause_q;

  assign pause_start = change || rewrite || step || (csr_qbv_ctl.enable && !enable_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else if (pause_start) begin
      pause_q <= 3'd4;
    end else if (pause_q != '0) begin
      pause_q <= pause_q - 1'b1;
    end
  end

  assign gcl_pause = pause_start || (pause_q != '0);

  // With the list off, or none yet, every gate is open for ever. While the
  // running entry is being found after a step only gates that never close
  // are open.
  logic               active;
  logic [Classes-1:0] run_gates;
  logic [Classes-1:0] run_never;
  logic               opening_q;
  logic [Classes-1:0] opening_gates;
  logic               engine_settled;

  assign active    = enable_q && oper_valid_q;
  assign run_never = active ? runs_never : '1;
  assign run_gates = !active ? '1 : opening_q ? opening_gates : catching_q ? runs_never : gates_q;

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
  logic [    31:0] bound_ns;
  logic            bound_apply;
  logic            admin_ready;

  assign near_low_diff = {1'b0, switch_time_q[31:0]} - {1'b0, local_q[31:0]};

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
        floor_q <= tbase_local_time.ns[31:0] + SwitchMarginNs;
      end

      // Distance to the instant, in halves over three clocks. The instant
      // needs no delay of its own, because the distance is only used three
      // clocks after the instant is set.
      known_age_q <= switch_known_q ? {known_age_q[1:0], 1'b1} : '0;
      near_borrow_q <= near_low_diff[32];
      near_low_q <= near_low_diff[31:NearW];
      near_local_high_q <= local_q[63:32];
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

  // Opening of the new list. From the switch until the engine has found the
  // running entry, every class takes its gate and close from the new list's
  // first run, W + r, which is exact while local time lies in that run and
  // too early after it. This lets a head whose window opens at W start in
  // it. The admin runs stay put until a new request or rewrite, which ends
  // the opening.
  for (genvar c = 0; c < Classes; c++) begin : g_opening
    assign opening_gates[c] = (admin_first[c] != '0);
  end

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

  // Close of each class across the switch: a gate still open at the instant
  // closes where the new list first closes it. The running entry closes a
  // class at its start plus the class's run, and we carry every close as a
  // time relative to local time, which selection brings up to date.
  logic                     take_entry;
  logic [       31:0]       entry_start_next;
  logic [       31:0]       elapsed_q;
  logic [Classes-1:0][31:0] close_rel_a_q;
  logic                     admin_ready_a_q;
  logic [Classes-1:0]       new_never_a_q;
  logic [Classes-1:0]       old_never_a_q;
  logic [       31:0]       bound_rel_a_q;
  logic                     apply_a_q;
  logic                     opening_a_q;
  logic [Classes-1:0][31:0] close_out_q;

  assign take_entry       = advance && !query_flush;
  assign entry_start_next = take_entry ? next_start_q : entry_start_q;
  logic [Classes-1:0] never_out_q;
  logic [Classes-1:0] open_at_bound;

  // Times relative to now, within 2^31 ns either way
  function automatic logic not_before(input logic [31:0] later, input logic [31:0] earlier);
    return $signed(later) >= $signed(earlier);
  endfunction

  for (genvar c = 0; c < Classes; c++) begin : g_bound
    assign open_at_bound[c] = old_never_a_q[c] || not_before(close_rel_a_q[c], bound_rel_a_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q       <= '0;
      close_rel_a_q   <= '0;
      admin_ready_a_q <= 1'b0;
      new_never_a_q   <= '0;
      old_never_a_q   <= '1;
      bound_rel_a_q   <= '0;
      apply_a_q       <= 1'b0;
      opening_a_q     <= 1'b0;
      close_out_q     <= '0;
      never_out_q     <= '1;
    end else begin
      elapsed_q       <= tbase_local_time.ns[31:0] - entry_start_next;
      bound_rel_a_q   <= bound_ns - local_q[31:0];
      apply_a_q       <= bound_apply;
      opening_a_q     <= switch_now || opening_q;
      // The admin runs stay as they are for three clocks after a new pass
      // starts, so they need no copy of their own here
      admin_ready_a_q <= admin_ready;
      old_never_a_q   <= run_never;
      for (int c = 0; c < Classes; c++) begin
        close_rel_a_q[c] <= 32'(entry_runs_q[c]) - elapsed_q;
        new_never_a_q[c] <= admin_ready && admin_never[c];
      end

      for (int c = 0; c < Classes; c++) begin
        if (apply_a_q && (open_at_bound[c] || opening_a_q)) begin
          close_out_q[c] <= bound_rel_a_q + (admin_ready_a_q ? admin_first[c] : 32'd0);
          never_out_q[c] <= new_never_a_q[c];
        end else begin
          close_out_q[c] <= close_rel_a_q[c];
          never_out_q[c] <= old_never_a_q[c];
        end
      end
    end
  end

  // Close times lag the gates by two clocks, which only ever shortens a
  // window, so selection waits as long after a switch or a step
  logic [1:0] catching_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      catching_d_q <= '1;
    end else begin
      catching_d_q <= {catching_d_q[0], catching_q};
    end
  end

  // Longest windows: with a switch pending a head is kept if either list
  // can take it, and nothing is dropped until the new list is known
  logic [Classes-1:0][WindowW-1:0] longest_q;
  logic [Classes-1:0]              longest_never_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_q       <= '0;
      longest_never_q <= '1;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (pending_q && runs_done && (admin_longest[c] > runs_longest[c])) begin
          longest_q[c] <= admin_longest[c];
        end else begin
          longest_q[c] <= runs_longest[c];
        end
        longest_never_q[c] <= run_never[c] || (pending_q && (!runs_done || admin_never[c]));
      end
    end
  end

  assign engine_settled                      = !catching_q && (catching_d_q == '0);
  assign gcl_settled                         = engine_settled || opening_q;
  assign gcl_gates                           = run_gates;
  assign gcl_close_rel                       = close_out_q;
  assign gcl_close_never                     = never_out_q;
  assign gcl_longest                         = longest_q;
  assign gcl_longest_never                   = longest_never_q;

  assign egate_csr_qbv_status.oper_bank      = oper_bank_q;
  assign egate_csr_qbv_status.change_pending = pending_q;
  assign egate_csr_qbv_status.oper_valid     = oper_valid_q;
  assign egate_csr_qbv_switched              = switched_q;

  // The list runs on whole nanoseconds, and a step is seen by its strobe
  logic unused_gcl;
  assign unused_gcl = ^{tbase_local_time.frac, tbase_step.size, near_low_diff[NearW-1:0]};

endmodule
