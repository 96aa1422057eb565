// Running entry of a gate list by position in the cycle. The entry at offset
// p is the first one whose end offset lies beyond p, so we compare p against
// all 64 end offsets of the bank at once and take the lowest hit. The compare
// is split into 16-bit halves in one stage and the priority encode follows in
// the next, so an answer comes three clocks after the query, whatever the entry.
module abt_egate_lookup
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0][QbvEntries-1:0][31:0] list_ends,

    input logic        query_flush,
    input logic        query_valid,
    input logic        query_bank,
    input logic [31:0] query_pos,
    input logic [31:0] query_cycle,

    output logic                 found_valid,
    output logic                 found_miss,
    output logic [QbvIndexW-1:0] found_index
);

  localparam int unsigned HalfW = 16;

  // Query
  logic        query_valid_q;
  logic        query_bank_q;
  logic [31:0] query_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid_q <= 1'b0;
      query_bank_q  <= 1'b0;
      query_pos_q   <= '0;
    end else begin
      query_valid_q <= query_valid && !query_flush;
      if (query_valid) begin
        query_bank_q <= query_bank;
        query_pos_q  <= query_pos;
      end
    end
  end

  // Compare in halves
  logic                  compare_valid_q;
  logic                  beyond_cycle_q;
  logic [QbvEntries-1:0] high_below_q;
  logic [QbvEntries-1:0] high_equal_q;
  logic [QbvEntries-1:0] low_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      beyond_cycle_q  <= 1'b0;
      high_below_q    <= '0;
      high_equal_q    <= '0;
      low_below_q     <= '0;
    end else begin
      compare_valid_q <= query_valid_q && !query_flush;
      beyond_cycle_q  <= (query_pos_q >= query_cycle);
      for (int i = 0; i < QbvEntries; i++) begin
        high_below_q[i] <= query_pos_q[31:HalfW] < list_ends[query_bank_q][i][31:HalfW];
        high_equal_q[i] <= query_pos_q[31:HalfW] == list_ends[query_bank_q][i][31:HalfW];
        low_below_q[i]  <= query_pos_q[HalfW-1:0] < list_ends[query_bank_q][i][HalfW-1:0];
      end
    end
  end

  // Lowest entry that ends beyond the position
  logic [QbvEntries-1:0] below;
  logic [ QbvIndexW-1:0] first;
  logic                  any;

  assign below = high_below_q | (high_equal_q & low_below_q);

  always_comb begin
    first = '0;
    any   = 1'b0;
    for (int i = QbvEntries - 1; i >= 0; i--) begin
      if (below[i]) begin
        first = QbvIndexW'(i);
        any   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid <= 1'b0;
      found_miss  <= 1'b0;
      found_index <= '0;
    end else begin
      found_valid <= compare_valid_q && !query_flush;
      found_miss  <= beyond_cycle_q || !any;
      found_index <= first;
    end
  end

endmodule
