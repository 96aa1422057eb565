// Open runs of a gate list. When a change is requested we turn the admin
// list into a table that gives, for every entry and class, how long the gate
// stays open from the entry's start, including the entries that follow it
// and the next cycle. One forward pass finds each entry's end offset, a
// backward pass finds the run that wraps past the list end, and a second
// backward pass writes the table and the longest run of every class.
module abt_egate_runs
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admin list, read one clock after the address unless the engine
    // takes the port
    output logic            [QbvIndexW:0] runs_list_addr,
    input  logic                          runs_list_stall,
    input  abt_egate_slot_t               runs_list_slot,
    output logic                          runs_end_write,
    output logic            [QbvIndexW:0] runs_end_addr,
    output logic            [       31:0] runs_end_ns,

    input  logic               runs_start,
    input  logic               runs_bank,
    input  logic [       31:0] runs_cycle_time,
    input  logic [QbvIndexW:0] runs_list_length,
    output logic               runs_done,

    // Table read by the cycle engine, which has priority
    input  logic                     runs_read,
    input  logic [QbvIndexW:0]       runs_read_addr,
    output logic [Classes-1:0][31:0] runs_read_data,

    // Longest runs, moved to the oper side by a switch
    input  logic                     runs_switch,
    output logic [Classes-1:0][31:0] runs_longest,
    output logic [Classes-1:0]       runs_never,

    // The admin list once done: its runs from the cycle start, its longest
    // runs and the classes it never closes
    output logic [Classes-1:0][31:0] runs_admin_first,
    output logic [Classes-1:0][31:0] runs_admin_longest,
    output logic [Classes-1:0]       runs_admin_never
);

  localparam int unsigned TableDepth = 2 * QbvEntries;
  localparam int unsigned TableW = Classes * 32;
  localparam logic [31:0] RunMax = 32'h7FFF_FFFF;

  typedef enum logic [2:0] {
    RunIdle,
    RunRead,
    RunWait,
    RunCompute,
    RunWrite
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

  run_state_e                       state_q;
  run_pass_e                        pass_q;
  logic                             bank_q;
  logic       [QbvIndexW-1:0]       index_q;
  logic       [         31:0]       start_q;
  logic                             ended_q;
  logic       [         32:0]       sum_q;
  logic       [  Classes-1:0][31:0] acc_q;
  logic       [  Classes-1:0]       open_all_q;
  logic       [  Classes-1:0][31:0] longest_q;
  logic                             done_q;
  run_slot_t                        slot_q;
  logic       [  Classes-1:0][31:0] oper_longest_q;
  logic       [  Classes-1:0]       oper_never_q;

  // The forward pass leaves each entry's end offset beside the entry, and
  // the backward passes take durations from those offsets
  assign runs_list_addr = {bank_q, index_q};
  assign runs_end_write = (state_q == RunWrite) && (pass_q == PassDuration);
  assign runs_end_addr  = {bank_q, index_q};
  assign runs_end_ns    = start_q;

  // Run table, both banks
  logic                     table_write;
  logic [Classes-1:0][31:0] table_rdata;

  assign table_write = (state_q == RunWrite) && (pass_q == PassTable) && !runs_read;

  abt_ram_sp #(
      .Depth(TableDepth),
      .Width(TableW)
  ) u_table_ram (
      .clk  (clk),
      .en   (runs_read | table_write),
      .we   (table_write),
      .addr (runs_read ? runs_read_addr : {bank_q, index_q}),
      .wdata(acc_q),
      .rdata(table_rdata)
  );

  assign runs_read_data = table_rdata;

  logic last_index;
  assign last_index = ({1'b0, index_q} == runs_list_length - 1'b1);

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

      if (runs_start) begin
        state_q    <= RunRead;
        pass_q     <= PassDuration;
        bank_q     <= runs_bank;
        index_q    <= '0;
        start_q    <= '0;
        ended_q    <= 1'b0;
        acc_q      <= '0;
        open_all_q <= '1;
        longest_q  <= '0;
        done_q     <= 1'b0;
      end else begin
        unique case (state_q)
          RunIdle: ;

          RunRead: begin
            if (!runs_list_stall) begin
              state_q <= RunWait;
            end
          end

          RunWait: begin
            slot_q.gates <= runs_list_slot.gates;
            if (pass_q == PassDuration) begin
              sum_q <= {1'b0, start_q} + {1'b0, runs_list_slot.interval};
            end else begin
              slot_q.duration <= runs_list_slot.end_ns - runs_list_slot.start_ns;
            end
            state_q <= RunCompute;
          end

          RunCompute: begin
            // An entry ends at its sum, or at the cycle time if it is the last
            // one or reaches it, and entries after that one last zero
            if (pass_q == PassDuration) begin
              if (ended_q) begin
                slot_q.duration <= '0;
              end else if (sum_q[32] || (sum_q[31:0] >= runs_cycle_time) || last_index) begin
                slot_q.duration <= runs_cycle_time - start_q;
                start_q         <= runs_cycle_time;
                ended_q         <= 1'b1;
              end else begin
                slot_q.duration <= sum_q[31:0] - start_q;
                start_q         <= sum_q[31:0];
              end
            end else if (slot_q.duration != '0) begin
              // Runs grow backward through open entries, saturating
              for (int c = 0; c < Classes; c++) begin
                if (slot_q.gates[c]) begin
                  acc_q[c] <= ({1'b0, acc_q[c]} + {1'b0, slot_q.duration} > {1'b0, RunMax}) ?
                              RunMax : acc_q[c] + slot_q.duration;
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
                if (acc_q[c] > longest_q[c]) begin
                  longest_q[c] <= acc_q[c];
                end
              end
            end
            if (!(pass_q == PassTable && runs_read)) begin
              state_q <= RunRead;
              unique case (pass_q)
                PassDuration: begin
                  if (last_index) begin
                    pass_q <= PassWrap;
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

          default: state_q <= RunIdle;
        endcase
      end
    end
  end

  assign runs_done          = done_q;
  assign runs_longest       = oper_longest_q;
  assign runs_never         = oper_never_q;
  assign runs_admin_first   = acc_q;
  assign runs_admin_longest = longest_q;
  assign runs_admin_never   = open_all_q;

endmodule
