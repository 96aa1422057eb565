// Running entry of a gate list by position in the cycle. The entry at offset
// p is the first one whose end offset lies beyond p. We keep the end of every
// eighth entry in flops and the others in rows of eight in the table RAM, so
// one clock compares p with the eight group ends and reads the row of the
// first group that ends beyond p, and the next finds the entry in that row.
// An answer comes three clocks after the query, whatever the entry.
module abt_egate_lookup
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0][Groups-1:0][EndW-1:0] group_ends,

    output logic                        row_read,
    output logic [  GroupW:0]           row_addr,
    input  logic [Groups-1:0][EndW-1:0] row_ends,

    input logic        query_flush,
    input logic        query_valid,
    input logic        query_bank,
    input logic [31:0] query_pos,
    input logic [31:0] query_cycle,

    output logic                 found_valid,
    output logic                 found_miss,
    output logic [QbvIndexW-1:0] found_index,
    output logic [         31:0] found_start,
    output logic [         31:0] found_end
);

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

  // Positions at or past 2^30 lie beyond every end offset
  function automatic logic ends_beyond(input logic [31:0] pos, input logic [EndW-1:0] end_ns);
    return (pos[31:EndW] == '0) && (pos[EndW-1:0] < end_ns);
  endfunction

  // First group that ends beyond the position
  logic [Groups-1:0] group_below;
  logic [GroupW-1:0] group_first;
  logic              group_any;

  always_comb begin
    group_first = '0;
    group_any   = 1'b0;
    for (int g = Groups - 1; g >= 0; g--) begin
      group_below[g] = ends_beyond(query_pos_q, group_ends[query_bank_q][g]);
      if (group_below[g]) begin
        group_first = GroupW'(g);
        group_any   = 1'b1;
      end
    end
  end

  assign row_read = query_valid_q && !query_flush;
  assign row_addr = {query_bank_q, group_first};

  logic              compare_valid_q;
  logic              compare_miss_q;
  logic              compare_bank_q;
  logic [GroupW-1:0] compare_group_q;
  logic [      31:0] compare_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      compare_miss_q  <= 1'b0;
      compare_bank_q  <= 1'b0;
      compare_group_q <= '0;
      compare_pos_q   <= '0;
    end else begin
      compare_valid_q <= query_valid_q && !query_flush;
      compare_miss_q  <= (query_pos_q >= query_cycle) || !group_any;
      compare_bank_q  <= query_bank_q;
      compare_group_q <= group_first;
      compare_pos_q   <= query_pos_q;
    end
  end

  // First entry of the row that ends beyond the position
  logic [Groups-1:0] row_below;
  logic [GroupW-1:0] row_first;
  logic              row_any;
  logic [      31:0] row_start;

  always_comb begin
    row_first = '0;
    row_any   = 1'b0;
    for (int j = Groups - 1; j >= 0; j--) begin
      row_below[j] = ends_beyond(compare_pos_q, row_ends[j]);
      if (row_below[j]) begin
        row_first = GroupW'(j);
        row_any   = 1'b1;
      end
    end
  end

  // The entry starts where the one before it ends, which for the first of
  // a row is the end of the group before
  always_comb begin
    if (row_first != '0) begin
      row_start = 32'(row_ends[row_first-1'b1]);
    end else if (compare_group_q != '0) begin
      row_start = 32'(group_ends[compare_bank_q][compare_group_q-1'b1]);
    end else begin
      row_start = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid <= 1'b0;
      found_miss  <= 1'b0;
      found_index <= '0;
      found_start <= '0;
      found_end   <= '0;
    end else begin
      found_valid <= compare_valid_q && !query_flush;
      // The row is only on the RAM output for one clock
      if (compare_valid_q) begin
        found_miss  <= compare_miss_q || !row_any;
        found_index <= {compare_group_q, row_first};
        found_start <= row_start;
        found_end   <= 32'(row_ends[row_first]);
      end
    end
  end

endmodule
