// Cycle engine of the oper gate list. It runs the list on local time from a
// known cycle start, given by a switch or by a realignment after a step, and
// finds the running entry with a pipelined lookup over the end offsets. While
// an entry runs it prefetches the next one the same way, so the gates and the
// entry's run-table row change together.
module abt_egate_engine
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        step,
    input logic [31:0] local_ns,

    // New cycle start from a switch or a realignment
    input logic        switch_now,
    input logic [63:0] switch_time,
    input logic [31:0] switch_cycle,
    input logic        realign_done,
    input logic [63:0] realign_start,

    // Table RAM
    output logic                                       ends_read,
    output logic [     GroupW:0]                       ends_addr,
    output logic                                       table_read,
    output logic [  QbvIndexW:0]                       table_addr,
    input  logic [TableRowW-1:0]                       row_data,
    input  logic [          1:0][Groups-1:0][EndW-1:0] group_ends,

    // Running list
    output logic                         oper_valid,
    output logic                         oper_bank,
    output logic [       31:0]           oper_cycle,
    output logic [       63:0]           cycle_start,
    output logic                         cycle_carry,
    output logic                         find_realign,
    output logic                         catching,
    output logic                         switched,
    output logic [Classes-1:0]           entry_gates,
    output logic [       31:0]           entry_start,
    output logic [Classes-1:0][RunW-1:0] entry_runs
);

  typedef enum logic [2:0] {
    EngOff,
    EngQuery,
    EngLook,
    EngSum,
    EngStart,
    EngRun
  } eng_state_e;

  // Engine state
  logic                                      oper_valid_q;
  logic                                      oper_bank_q;
  logic            [         31:0]           oper_cycle_q;
  eng_state_e                                eng_q;
  logic            [         63:0]           cycle_start_q;
  logic                                      cycle_carry_q;
  logic            [         31:0]           pos_q;
  logic                                      pos_fresh_q;
  logic            [         31:0]           entry_end_q;
  logic            [  Classes-1:0]           gates_q;
  logic            [         31:0]           entry_start_q;
  logic            [  Classes-1:0][RunW-1:0] entry_runs_q;
  logic                                      find_switch_q;
  logic                                      next_wrap_q;
  logic            [  Classes-1:0]           next_gates_q;
  logic            [         31:0]           next_end_q;
  logic            [  Classes-1:0][RunW-1:0] next_runs_q;
  logic            [         31:0]           next_start_q;
  logic                                      catching_q;
  logic                                      switched_q;

  logic                                      advance;
  logic                                      entry_wrap;
  logic                                      start_moved;
  logic                                      overtaken;
  logic                                      take_entry;

  // Lookup
  logic                                      query_flush;
  logic                                      query_valid;
  logic            [         31:0]           query_pos;
  logic                                      found_valid;
  logic                                      found_miss;
  logic            [QbvIndexW-1:0]           found_index;
  logic            [         31:0]           found_start;
  logic            [         31:0]           found_end;

  // End rows carry eight end offsets where table rows carry the runs
  logic            [   Groups-1:0][EndW-1:0] row_ends;
  abt_egate_row_t                            engine_row;
  logic                                      engine_read;
  abt_egate_slot_t                           list_slot;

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

  assign table_read = engine_read;
  assign table_addr = {oper_bank_q, found_index};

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
  assign query_flush = step || switch_now || realign_done;
  assign query_valid = (eng_q == EngQuery) || (advance && !overtaken);
  assign query_pos = (eng_q == EngQuery) ? local_ns - cycle_start_q[31:0] :
                     (next_end_q == oper_cycle_q) ? 32'd0 : next_end_q;

  // Cycle start moves
  always_comb begin
    start_moved = 1'b0;
    if (!step) begin
      if (switch_now || realign_done) begin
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
      pos_q       <= local_ns - cycle_start_q[31:0];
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
        oper_cycle_q  <= switch_cycle;
        cycle_start_q <= switch_time;
        cycle_carry_q <= 1'b0;
        entry_end_q   <= '0;
        find_switch_q <= 1'b1;
        next_wrap_q   <= 1'b0;
        eng_q         <= EngQuery;
        catching_q    <= 1'b1;
        switched_q    <= 1'b1;
      end else if (realign_done) begin
        cycle_start_q <= realign_start;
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

  // Start of the entry in force from the next clock
  assign take_entry  = advance && !query_flush;
  assign entry_start = take_entry ? next_start_q : entry_start_q;

  assign oper_valid  = oper_valid_q;
  assign oper_bank   = oper_bank_q;
  assign oper_cycle  = oper_cycle_q;
  assign cycle_start = cycle_start_q;
  assign cycle_carry = cycle_carry_q;
  assign catching    = catching_q;
  assign switched    = switched_q;
  assign entry_gates = gates_q;
  assign entry_runs  = entry_runs_q;

endmodule
