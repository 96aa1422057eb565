// Gate control list and cycle engine. Two banks of 64 entries live in RAM
// copies written together. The engine runs the oper bank on local time and
// prefetches the next entry with its open runs, so gates and close times
// change together. A change request gets its switch instant from the
// remainder engine, which also realigns the running cycle after a step.
module abt_egate_gcl
  import abt_pkg::*;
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

    input abt_time_t tbase_local_time,
    input abt_step_t tbase_step,

    // Running list
    output logic                     gcl_settled,
    output logic [Classes-1:0]       gcl_gates,
    output logic [Classes-1:0][31:0] gcl_close,
    output logic [Classes-1:0]       gcl_close_never,
    output logic [Classes-1:0][31:0] gcl_longest,
    output logic [Classes-1:0]       gcl_longest_never
);

  // Both banks
  localparam int unsigned RamDepth = 2 * QbvEntries;
  localparam int unsigned EntryW = $bits(abt_gate_entry_t);
  localparam logic [31:0] SwitchMarginNs = 32'd4096;

  typedef enum logic [2:0] {
    EngOff,
    EngLoad,
    EngFetch,
    EngSum,
    EngClamp,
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
  logic               oper_valid_q;
  logic               oper_bank_q;
  logic [       31:0] oper_cycle_q;
  logic [QbvIndexW:0] oper_length_q;

  // Admin bank writes
  assign gcl_ram_write = init_busy_q | csr_qbv_ctl.entry_write;
  assign gcl_ram_addr  = init_busy_q ? init_addr_q : {~oper_bank_q, csr_qbv_ctl.entry_index};
  assign gcl_ram_data  = init_busy_q ? '0 : csr_qbv_ctl.entry;

  // Read-back copy. The CSR port reads it every clock and would otherwise
  // take read slots from the engine.
  abt_gate_entry_t readback_rdata;

  abt_ram_sp #(
      .Depth(RamDepth),
      .Width(EntryW)
  ) u_readback_ram (
      .clk  (clk),
      .en   (1'b1),
      .we   (gcl_ram_write),
      .addr (gcl_ram_write ? gcl_ram_addr : {csr_qbv_read_bank, csr_qbv_read_index}),
      .wdata(gcl_ram_data),
      .rdata(readback_rdata)
  );

  // The read misses a cycle in which the admin bank is written; the value
  // is held so that the output never shows the write cycle's old word.
  logic            readback_valid_q;
  abt_gate_entry_t readback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_valid_q <= 1'b0;
      readback_q       <= '0;
    end else begin
      readback_valid_q <= ~gcl_ram_write;
      if (readback_valid_q) begin
        readback_q <= readback_rdata;
      end
    end
  end

  assign egate_csr_qbv_entry = readback_q;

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

  fin_state_e                            fin_q;
  logic                                  fin_realign_q;
  logic                                  fin_subtract_q;
  logic            [         63:0]       fin_base_q;
  logic            [         31:0]       fin_offset_q;
  logic                                  fin_carry_q;
  logic            [         31:0]       fin_low_q;

  // Cycle engine
  eng_state_e                            eng_q;
  logic            [         63:0]       cycle_start_q;
  logic                                  cycle_carry_q;
  logic            [         31:0]       pos_q;
  logic                                  pos_fresh_q;
  logic            [         31:0]       entry_end_q;
  logic            [  Classes-1:0]       gates_q;
  logic            [QbvIndexW-1:0]       next_index_q;
  logic            [  Classes-1:0]       next_gates_q;
  logic            [         32:0]       next_sum_q;
  logic            [         31:0]       next_end_q;
  logic            [  Classes-1:0][31:0] next_runs_q;
  logic            [         31:0]       next_start_q;
  logic            [  Classes-1:0][31:0] next_close_q;
  logic            [  Classes-1:0][31:0] close_q;
  logic                                  realign_q;
  logic                                  catching_q;
  logic                                  switched_q;

  logic                                  advance;
  logic                                  entry_wrap;
  abt_gate_entry_t                       engine_rdata;
  logic                                  engine_read;
  logic            [  QbvIndexW:0]       engine_addr;
  logic                                  change;
  logic                                  step;
  logic                                  switch_now;

  // Run table
  logic                                  runs_start;
  logic                                  runs_done;
  logic            [  Classes-1:0][31:0] runs_read_data;
  logic            [  Classes-1:0][31:0] runs_longest;
  logic            [  Classes-1:0]       runs_never;

  abt_egate_runs u_runs (
      .clk             (clk),
      .rst_n           (rst_n),
      .gcl_ram_write   (gcl_ram_write),
      .gcl_ram_addr    (gcl_ram_addr),
      .gcl_ram_data    (gcl_ram_data),
      .runs_start      (runs_start),
      .runs_bank       (~oper_bank_q),
      .runs_cycle_time (change ? csr_qbv_ctl.cycle_time : admin_cycle_q),
      .runs_list_length(change ? csr_qbv_ctl.list_length : admin_length_q),
      .runs_done       (runs_done),
      .runs_read       (engine_read),
      .runs_read_addr  (engine_addr),
      .runs_read_data  (runs_read_data),
      .runs_switch     (switch_now),
      .runs_longest    (runs_longest),
      .runs_never      (runs_never)
  );

  // A pending list is redone if its entries are written
  assign runs_start = change || (pending_q && csr_qbv_ctl.entry_write && !init_busy_q);

  // Engine copy. The run-table passes read the admin bank in the same
  // clocks as the engine reads the oper bank, and one port cannot serve both.
  abt_ram_sp #(
      .Depth(RamDepth),
      .Width(EntryW)
  ) u_engine_ram (
      .clk  (clk),
      .en   (gcl_ram_write | engine_read),
      .we   (gcl_ram_write),
      .addr (gcl_ram_write ? gcl_ram_addr : engine_addr),
      .wdata(gcl_ram_data),
      .rdata(engine_rdata)
  );

  assign change = csr_qbv_ctl.change_request && init_done;
  assign step = tbase_step.valid;

  // An entry that reaches the cycle time ends the cycle
  assign entry_wrap = (entry_end_q == oper_cycle_q);
  assign advance = (eng_q == EngRun) && pos_fresh_q && (pos_q >= entry_end_q);

  // Admin writes win the port but never touch the oper bank, so the
  // engine only loses a clock
  assign engine_read = (eng_q == EngFetch) && !gcl_ram_write;
  assign engine_addr = {oper_bank_q, next_index_q};

  // Switch instant reached, high words one clock late, so only once the
  // instant has been known for a clock
  assign switch_due = switch_known_q && switch_armed_q &&
                      (switch_high_gt_q ||
                       (switch_high_eq_q && (local_q[31:0] >= switch_time_q[31:0])));
  assign switch_now = switch_due && pending_q && runs_done && !step && !change;

  // Remainder requests, realignment first
  always_comb begin
    rem_start       = 1'b0;
    rem_for_realign = 1'b0;
    rem_subtrahend  = cycle_start_q;
    rem_offset      = '0;
    rem_divisor     = oper_cycle_q;
    if (rem_user_q == RemFree && fin_q == FinIdle && !step && !change && !cycle_carry_q) begin
      if (realign_q && oper_valid_q) begin
        rem_start       = 1'b1;
        rem_for_realign = 1'b1;
      end else if (switch_calc_q) begin
        rem_start      = 1'b1;
        rem_subtrahend = admin_base_q;
        rem_offset     = SwitchMarginNs;
        rem_divisor    = admin_cycle_q;
      end
    end
  end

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
      fin_base_q       <= '0;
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
          fin_subtract_q <= 1'b1;
          fin_base_q <= rem_sum;
          fin_offset_q   <= !rem_negative ? rem_remainder :
                            rem_zero ? 32'd0 : oper_cycle_q - rem_remainder;
        end else if (rem_negative) begin
          fin_subtract_q <= 1'b0;
          fin_base_q     <= admin_base_q;
          fin_offset_q   <= '0;
        end else begin
          fin_subtract_q <= 1'b0;
          fin_base_q     <= rem_sum;
          fin_offset_q   <= rem_zero ? 32'd0 : admin_cycle_q - rem_remainder;
        end
      end

      unique case (fin_q)
        FinIdle: ;

        FinLow: begin
          {fin_carry_q, fin_low_q} <= {1'b0, fin_base_q[31:0]} +
                                      {1'b0, fin_subtract_q ? ~fin_offset_q : fin_offset_q} +
                                      {32'd0, fin_subtract_q};
          fin_q <= FinHigh;
        end

        FinHigh: begin
          fin_q <= FinIdle;
          if (!fin_realign_q) begin
            switch_time_q  <= {fin_base_q[63:32] + {31'd0, fin_carry_q}, fin_low_q};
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

      // A new request replaces the pending one
      if (change) begin
        pending_q      <= 1'b1;
        admin_base_q   <= csr_qbv_ctl.base_time;
        admin_cycle_q  <= csr_qbv_ctl.cycle_time;
        admin_length_q <= csr_qbv_ctl.list_length;
        switch_known_q <= 1'b0;
        switch_calc_q  <= 1'b1;
        if (rem_user_q == RemSwitch) begin
          rem_user_q <= RemFree;
        end
        if (!fin_realign_q) begin
          fin_q <= FinIdle;
        end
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_valid_q  <= 1'b0;
      oper_bank_q   <= 1'b0;
      oper_cycle_q  <= '0;
      oper_length_q <= '0;
      eng_q         <= EngOff;
      cycle_start_q <= '0;
      cycle_carry_q <= 1'b0;
      pos_q         <= '0;
      pos_fresh_q   <= 1'b0;
      entry_end_q   <= '0;
      gates_q       <= '0;
      next_index_q  <= '0;
      next_gates_q  <= '0;
      next_sum_q    <= '0;
      next_end_q    <= '0;
      next_runs_q   <= '0;
      next_start_q  <= '0;
      next_close_q  <= '0;
      close_q       <= '0;
      catching_q    <= 1'b1;
      switched_q    <= 1'b0;
    end else begin
      switched_q  <= 1'b0;
      pos_q       <= local_q[31:0] - cycle_start_q[31:0];
      pos_fresh_q <= (eng_q != EngOff) && (eng_q != EngLoad) && !(advance && entry_wrap);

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
        oper_length_q <= admin_length_q;
        cycle_start_q <= switch_time_q;
        cycle_carry_q <= 1'b0;
        eng_q         <= EngLoad;
        catching_q    <= 1'b1;
        switched_q    <= 1'b1;
      end else if (fin_q == FinHigh && fin_realign_q) begin
        cycle_start_q <= {fin_base_q[63:32] + 32'hFFFF_FFFF + {31'd0, fin_carry_q}, fin_low_q};
        cycle_carry_q <= 1'b0;
        eng_q         <= EngLoad;
        catching_q    <= 1'b1;
      end else begin
        unique case (eng_q)
          EngOff: ;

          // Entry -1 of a fresh cycle, so that entry 0 is prefetched
          EngLoad: begin
            entry_end_q  <= '0;
            next_index_q <= '0;
            next_sum_q   <= '0;
            eng_q        <= EngFetch;
          end

          EngFetch: begin
            if (engine_read) begin
              eng_q <= EngSum;
            end
          end

          // The next entry starts where the current one ends
          EngSum: begin
            next_gates_q <= engine_rdata.gates;
            next_runs_q  <= runs_read_data;
            next_sum_q   <= {1'b0, next_sum_q[31:0]} + {1'b0, engine_rdata.interval};
            next_start_q <= cycle_start_q[31:0] + entry_end_q;
            eng_q        <= EngClamp;
          end

          // The last entry, and any entry that reaches it, ends at the cycle time
          EngClamp: begin
            if (next_sum_q[32] || (next_sum_q[31:0] >= oper_cycle_q) ||
                ({1'b0, next_index_q} == oper_length_q - 1'b1)) begin
              next_end_q <= oper_cycle_q;
            end else begin
              next_end_q <= next_sum_q[31:0];
            end
            for (int c = 0; c < Classes; c++) begin
              next_close_q[c] <= next_start_q + next_runs_q[c];
            end
            eng_q <= EngRun;
          end

          EngRun: begin
            if (advance) begin
              entry_end_q <= next_end_q;
              gates_q     <= next_gates_q;
              close_q     <= next_close_q;
              if (entry_wrap) begin
                {cycle_carry_q, cycle_start_q[31:0]} <= {1'b0, cycle_start_q[31:0]} +
                                                        {1'b0, oper_cycle_q};
              end
              next_index_q <= (next_end_q == oper_cycle_q) ? '0 : next_index_q + 1'b1;
              next_sum_q   <= (next_end_q == oper_cycle_q) ? '0 : {1'b0, next_end_q};
              eng_q        <= EngFetch;
            end else if (pos_fresh_q) begin
              catching_q <= 1'b0;
            end
          end

          default: eng_q <= EngOff;
        endcase
      end
    end
  end

  // With the list off, or none yet, every gate is open for ever
  logic active;

  assign active                              = enable_q && oper_valid_q;
  assign gcl_settled                         = !catching_q;
  assign gcl_gates                           = active ? gates_q : '1;
  assign gcl_close                           = close_q;
  assign gcl_close_never                     = active ? runs_never : '1;
  assign gcl_longest                         = runs_longest;
  assign gcl_longest_never                   = active ? runs_never : '1;

  assign egate_csr_qbv_status.oper_bank      = oper_bank_q;
  assign egate_csr_qbv_status.change_pending = pending_q;
  assign egate_csr_qbv_status.oper_valid     = oper_valid_q;
  assign egate_csr_qbv_switched              = switched_q;

  // The list runs on whole nanoseconds, and a step is seen by its strobe
  logic unused_gcl;
  assign unused_gcl = ^{tbase_local_time.frac, tbase_step.size};

endmodule
