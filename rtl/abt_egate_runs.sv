// Open runs of a gate list. When a change is requested we turn the admin
// list into a table that gives, for every entry and class, how long the gate
// stays open from the entry's start, including the entries that follow it
// and the next cycle. A forward pass finds each entry's end offset, a
// backward pass finds the run that wraps past the list end, and a second
// backward pass writes the table and the longest run of every class. The
// table RAM also holds the end offsets in rows of eight for the lookup.
module abt_egate_runs
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admin list, read one clock after the address unless stalled
    output logic                          runs_list_read,
    output logic            [QbvIndexW:0] runs_list_addr,
    input  logic                          runs_list_stall,
    input  abt_gate_entry_t               runs_list_entry,

    input  logic               runs_start,
    input  logic               runs_bank,
    input  logic [       31:0] runs_cycle_time,
    input  logic [QbvIndexW:0] runs_list_length,
    output logic               runs_done,

    // Table RAM reads of the cycle engine and the lookup, which go first
    input  logic                                       table_read,
    input  logic [  QbvIndexW:0]                       table_addr,
    input  logic                                       ends_read,
    input  logic [     GroupW:0]                       ends_addr,
    output logic [TableRowW-1:0]                       row_data,
    output logic [          1:0][Groups-1:0][EndW-1:0] group_ends,

    // Longest runs, moved to the oper side by a switch
    input  logic                            runs_switch,
    output logic [Classes-1:0][WindowW-1:0] runs_longest,
    output logic [Classes-1:0]              runs_never,

    // The admin list once done: its runs from the cycle start, its longest
    // runs and the classes it never closes
    output logic [Classes-1:0][       31:0] runs_admin_first,
    output logic [Classes-1:0][WindowW-1:0] runs_admin_longest,
    output logic [Classes-1:0]              runs_admin_never
);

  localparam int unsigned TableRows = 2 * QbvEntries + 2 * Groups;
  localparam int unsigned RowAddrW = $clog2(TableRows);
  localparam logic [RunW-1:0] RunMax = '1;

  typedef enum logic [2:0] {
    RunIdle,
    RunRead,
    RunWait,
    RunCompute,
    RunWrite,
    RunEnds
  } run_state_e;

  typedef enum logic [1:0] {
    PassDuration,
    PassWrap,
    PassTable
  } run_pass_e;

  typedef struct packed {
    logic [31:0]        duration;
    logic [Classes-1:0] gates;
  } run_slot_t;

  // Row addresses: table rows by bank and entry, end rows after them
  function automatic logic [RowAddrW-1:0] table_row(input logic [QbvIndexW:0] addr);
    return RowAddrW'(addr);
  endfunction

  function automatic logic [RowAddrW-1:0] ends_row(input logic [GroupW:0] addr);
    return RowAddrW'(2 * QbvEntries) + RowAddrW'(addr);
  endfunction

  run_state_e                                        state_q;
  run_pass_e                                         pass_q;
  logic                                              bank_q;
  logic       [QbvIndexW-1:0]                        index_q;
  logic       [         31:0]                        start_q;
  logic                                              ended_q;
  logic       [         32:0]                        sum_q;
  logic       [  Classes-1:0][   RunW-1:0]           acc_q;
  logic       [  Classes-1:0]                        open_all_q;
  logic       [  Classes-1:0][WindowW-1:0]           longest_q;
  logic                                              done_q;
  run_slot_t                                         slot_q;
  logic       [  Classes-1:0][WindowW-1:0]           oper_longest_q;
  logic       [  Classes-1:0]                        oper_never_q;
  logic       [          1:0][ Groups-1:0][EndW-1:0] group_ends_q;

  logic                                              last_index;
  logic                                              group_full;
  logic       [   GroupW-1:0]                        slot_index;

  assign last_index = ({1'b0, index_q} == runs_list_length - 1'b1);
  assign slot_index = index_q[GroupW-1:0];
  assign group_full = (slot_index == '1) || last_index;

  // Table RAM, free for the passes when neither the engine nor the lookup reads
  logic           table_busy;
  logic           pass_row_read;
  logic           pass_row_write;
  abt_egate_row_t pass_row;
  abt_egate_row_t table_rdata;

  assign table_busy = table_read || ends_read;
  assign pass_row_read = (state_q == RunRead) && (pass_q != PassDuration) && !table_busy;
  assign pass_row_write = ((state_q == RunEnds) ||
                           ((state_q == RunWrite) && (pass_q != PassWrap))) && !table_busy;

  // The forward pass leaves each entry's gates and duration in its table
  // row, which the backward passes read and the table pass overwrites. End
  // rows use the same layout, with the offsets in place of the runs.
  always_comb begin
    pass_row.gates = slot_q.gates;
    pass_row.runs  = acc_q;
    if ((state_q == RunWrite) && (pass_q == PassDuration)) begin
      pass_row.runs[0] = RunW'(slot_q.duration);
    end
  end

  abt_ram_sp #(
      .Depth(TableRows),
      .Width(TableRowW)
  ) u_table_ram (
      .clk(clk),
      .en(table_busy | pass_row_read | pass_row_write),
      .we(!table_busy && pass_row_write),
      .addr(table_read ? table_row(
          table_addr
      ) : ends_read ? ends_row(
          ends_addr
      ) : (state_q == RunEnds) ? ends_row(
          {bank_q, index_q[QbvIndexW-1:GroupW]}
      ) : table_row(
          {bank_q, index_q}
      )),
      .wdata(pass_row),
      .rdata(table_rdata)
  );

  assign row_data       = table_rdata;
  assign group_ends     = group_ends_q;
  assign runs_list_read = (state_q == RunRead) && (pass_q == PassDuration);
  assign runs_list_addr = {bank_q, index_q};

  // Runs saturate, and the longest runs saturate again at their own width
  function automatic logic [WindowW-1:0] window(input logic [RunW-1:0] run);
    return (run[RunW-1:WindowW] != '0) ? '1 : run[WindowW-1:0];
  endfunction

  logic [Classes-1:0][RunW:0] run_sum;
  logic                       end_cut;
  logic [       31:0]         end_next;

  // An entry ends at its sum, or at the cycle time if it is the last one or
  // reaches it, and entries after that one last zero
  assign end_cut  = !ended_q && (sum_q[32] || (sum_q[31:0] >= runs_cycle_time) || last_index);
  assign end_next = ended_q ? start_q : end_cut ? runs_cycle_time : sum_q[31:0];

  for (genvar c = 0; c < Classes; c++) begin : g_sum
    assign run_sum[c] = {1'b0, acc_q[c]} + (RunW + 1)'(slot_q.duration[EndW-1:0]);
  end

  always_ff @(posedge clk) begin
    if (state_q == RunEnds) begin
      group_ends_q[bank_q][index_q[QbvIndexW-1:GroupW]] <= start_q[EndW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= RunIdle;
      pass_q         <= PassDuration;
      bank_q         <= 1'b0;
      index_q        <= '0;
      start_q        <= '0;
      ended_q        <= 1'b0;
      sum_q          <= '0;
      acc_q          <= '0;
      open_all_q     <= '0;
      longest_q      <= '0;
      done_q         <= 1'b0;
      slot_q         <= '0;
      oper_longest_q <= '0;
      oper_never_q   <= '1;
    end else begin
      if (runs_switch) begin
        oper_longest_q <= longest_q;
        oper_never_q   <= open_all_q;
      end

      // acc keeps the runs of the last table until the forward pass writes
      // its first end offset, and the switch bound reads them until then
      if (runs_start) begin
        state_q    <= RunRead;
        pass_q     <= PassDuration;
        bank_q     <= runs_bank;
        index_q    <= '0;
        start_q    <= '0;
        ended_q    <= 1'b0;
        open_all_q <= '1;
        longest_q  <= '0;
        done_q     <= 1'b0;
      end else begin
        unique case (state_q)
          RunIdle: ;

          RunRead: begin
            if ((pass_q == PassDuration) ? !runs_list_stall : pass_row_read) begin
              state_q <= RunWait;
            end
          end

          RunWait: begin
            if (pass_q == PassDuration) begin
              slot_q.gates <= runs_list_entry.gates;
              sum_q        <= {1'b0, start_q} + {1'b0, runs_list_entry.interval};
            end else begin
              slot_q.gates    <= table_rdata.gates;
              slot_q.duration <= 32'(table_rdata.runs[0]);
            end
            state_q <= RunCompute;
          end

          RunCompute: begin
            // The end offsets gather in acc until their row is written
            if (pass_q == PassDuration) begin
              slot_q.duration   <= end_next - start_q;
              start_q           <= end_next;
              acc_q[slot_index] <= RunW'(end_next);
              if (end_cut) begin
                ended_q <= 1'b1;
              end
            end else if (slot_q.duration != '0) begin
              // Runs grow backward through open entries, saturating. A
              // duration lies below the cycle time, so one carry bit is enough.
              for (int c = 0; c < Classes; c++) begin
                if (slot_q.gates[c]) begin
                  acc_q[c] <= run_sum[c][RunW] ? RunMax : run_sum[c][RunW-1:0];
                end else begin
                  acc_q[c]      <= '0;
                  open_all_q[c] <= 1'b0;
                end
              end
            end
            state_q <= RunWrite;
          end

          RunWrite: begin
            if (pass_q == PassTable) begin
              for (int c = 0; c < Classes; c++) begin
                if (window(acc_q[c]) > longest_q[c]) begin
                  longest_q[c] <= window(acc_q[c]);
                end
              end
            end
            if (pass_row_write || pass_q == PassWrap) begin
              state_q <= RunRead;
              unique case (pass_q)
                PassDuration: begin
                  if (group_full) begin
                    state_q <= RunEnds;
                  end else begin
                    index_q <= index_q + 1'b1;
                  end
                end
                // Both backward passes walk down to entry 0
                default: begin
                  if (index_q != '0) begin
                    index_q <= index_q - 1'b1;
                  end else if (pass_q == PassWrap) begin
                    // acc now holds the run from entry 0 up to its first close
                    pass_q  <= PassTable;
                    index_q <= QbvIndexW'(runs_list_length - 1'b1);
                  end else begin
                    state_q <= RunIdle;
                    done_q  <= 1'b1;
                  end
                end
              endcase
            end
          end

          // A row of end offsets is complete
          RunEnds: begin
            if (pass_row_write) begin
              state_q <= RunRead;
              if (last_index) begin
                pass_q <= PassWrap;
                acc_q  <= '0;
              end else begin
                index_q <= index_q + 1'b1;
              end
            end
          end

          default: state_q <= RunIdle;
        endcase
      end
    end
  end

  assign runs_done    = done_q;
  assign runs_longest = oper_longest_q;
  assign runs_never   = oper_never_q;
  assign runs_admin_longest = longest_q;
  assign runs_admin_never   = open_all_q;

  for (genvar c = 0; c < Classes; c++) begin : g_first
    assign runs_admin_first[c] = 32'(acc_q[c]);
  end

endmodule
