// Exact-time sorter of hold. Entries of (release key, head cell) are kept in
// ascending key order by a parallel compare against every entry and a shift,
// and one insert and one removal of the head can happen in the same cycle.
// Keys compare modulo 2^KeyW, so live keys must lie within half that range;
// equal keys leave in the order they were inserted.
module abt_hold_sorter #(
    parameter int unsigned Entries = 16,
    parameter int unsigned KeyW = 22,
    parameter int unsigned PtrW = 11,
    localparam int unsigned CountW = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic            insert_valid,
    input logic [KeyW-1:0] insert_key,
    input logic [PtrW-1:0] insert_head,
    input logic            pop,

    output logic              head_valid,
    output logic [  KeyW-1:0] head_key,
    output logic [  PtrW-1:0] head_cell,
    output logic [CountW-1:0] count,
    output logic              has_room
);

  typedef struct packed {
    logic [KeyW-1:0] key;
    logic [PtrW-1:0] frame;
  } sorter_entry_t;

  sorter_entry_t               entry_q      [Entries];
  logic          [Entries-1:0] valid_q;
  logic          [ CountW-1:0] count_q;
  sorter_entry_t               insert_entry;
  logic          [Entries-1:0] not_after;
  logic          [Entries-1:0] kept_valid;
  logic          [Entries-1:0] kept_before;
  sorter_entry_t               kept         [Entries];
  sorter_entry_t               entry_next   [Entries];
  logic          [Entries-1:0] valid_next;

  assign insert_entry = '{key: insert_key, frame: insert_head};

  // Parallel compare: entry i stays ahead of the new key when entry <= key
  for (genvar i = 0; i < Entries; i++) begin : g_compare
    logic [KeyW-1:0] difference;
    assign difference   = insert_key - entry_q[i].key;
    assign not_after[i] = valid_q[i] & ~difference[KeyW-1];
  end

  // Removal of the head first, then the insert into what is left
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      if (pop) begin
        kept[i]        = (i + 1 < Entries) ? entry_q[(i+1)%Entries] : entry_q[i];
        kept_valid[i]  = (i + 1 < Entries) ? valid_q[(i+1)%Entries] : 1'b0;
        kept_before[i] = (i + 1 < Entries) ? not_after[(i+1)%Entries] : 1'b0;
      end else begin
        kept[i]        = entry_q[i];
        kept_valid[i]  = valid_q[i];
        kept_before[i] = not_after[i];
      end
    end

    for (int i = 0; i < Entries; i++) begin
      entry_next[i] = kept[i];
      valid_next[i] = kept_valid[i];
      if (insert_valid && !kept_before[i]) begin
        if (i == 0 || kept_before[(i+Entries-1)%Entries]) begin
          entry_next[i] = insert_entry;
          valid_next[i] = 1'b1;
        end else begin
          entry_next[i] = kept[(i+Entries-1)%Entries];
          valid_next[i] = kept_valid[(i+Entries-1)%Entries];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      valid_q <= valid_next;
      if (insert_valid != pop) begin
        count_q <= insert_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (insert_valid || pop) begin
        entry_q[i] <= entry_next[i];
      end
    end
  end

  // Flat view of the keys for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries*KeyW-1:0] key_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < Entries; i++) begin : g_key_flat
    assign key_flat[i*KeyW+:KeyW] = entry_q[i].key;
  end

  assign head_valid = valid_q[0];
  assign head_key   = entry_q[0].key;
  assign head_cell  = entry_q[0].frame;
  assign count      = count_q;
  assign has_room   = (count_q != CountW'(Entries));

endmodule
