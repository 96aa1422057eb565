// Wheel properties over the unit's own state
module abt_hold_formal_checker #(
    parameter int unsigned KeyW = 14,
    parameter int unsigned Entries = 4,
    parameter int unsigned DepartureBound = 12,
    parameter int unsigned SlotWidthNs = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    list_insert,
    input logic [             3:0] list_insert_head,
    input logic [        KeyW-1:0] list_insert_key,
    input logic                    walk_insert,
    input logic [             3:0] walk_insert_head,
    input logic                    sorter_insert_valid,
    input logic                    sorter_has_room,
    input logic                    sorter_pop,
    input logic                    sorter_head_valid,
    input logic [        KeyW-1:0] sorter_head_key,
    input logic [     Entries-1:0] sorter_valid,
    input logic [Entries*KeyW-1:0] sorter_keys,
    input logic                    head_due,
    input logic                    egate_valid,
    input logic                    egate_ready,
    input logic [        KeyW-1:0] time_ns,
    input logic                    list_drain,
    input logic                    list_giant_sweep
);

  logic [    15:0] in_list_q;
  logic [KeyW-1:0] list_key_q[16];
  logic [     3:0] waiting_q;

  function automatic logic key_after(logic [KeyW-1:0] a, logic [KeyW-1:0] b);
    logic [KeyW-1:0] difference;
    difference = b - a;
    return difference[KeyW-1];
  endfunction

  // Frames waiting in slot lists, with their keys
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_list_q <= '0;
    end else begin
      if (list_insert) begin
        in_list_q[list_insert_head]  <= 1'b1;
        list_key_q[list_insert_head] <= list_insert_key;
      end
      if (walk_insert) in_list_q[walk_insert_head] <= 1'b0;
    end
  end

  // Departure: a due head leaves within the bound while egate takes frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (sorter_head_valid && head_due && !sorter_pop && !(egate_valid && !egate_ready)) begin
      waiting_q <= waiting_q + 4'd1;
    end else begin
      waiting_q <= '0;
    end
  end

  // Due key from schedule time, apart from the release stage's own
  logic [KeyW-1:0] due_key_q;
  logic [KeyW-1:0] due_difference;

  always_ff @(posedge clk) begin
    due_key_q <= time_ns + KeyW'(SlotWidthNs / 2);
  end

  assign due_difference = sorter_head_key - due_key_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (waiting_q <= 4'(DepartureBound));
      if (sorter_pop && !list_drain && !list_giant_sweep) assert (due_difference[KeyW-1]);
      assert (!sorter_insert_valid || sorter_has_room);
      for (int i = 0; i + 1 < Entries; i++) begin
        if (sorter_valid[i+1]) begin
          assert (sorter_valid[i]);
          assert (!key_after(sorter_keys[i*KeyW+:KeyW], sorter_keys[(i+1)*KeyW+:KeyW]));
        end
      end
      // Release in S order: the leaving head is not after any listed frame
      if (sorter_pop) begin
        for (int h = 0; h < 16; h++) begin
          if (in_list_q[h]) assert (!key_after(sorter_head_key, list_key_q[h]));
        end
      end
    end
  end

endmodule

bind abt_hold abt_hold_formal_checker #(
    .KeyW       (KeyW),
    .Entries    (NumSorterEntries),
    .SlotWidthNs(SlotWidthNs)
) u_formal_checker (
    .clk(clk),
    .rst_n(rst_n),
    .list_insert        (u_list.op_q == 3'd2 && u_list.admit_done && !u_list.admit_overflow &&
                       !u_list.admit_direct && !u_list.op_drain_q),
    .list_insert_head(4'(u_list.op_head_q)),
    .list_insert_key(u_list.op_key_q),
    .walk_insert(u_list.walk_insert),
    .walk_insert_head(4'(u_list.walk_cell)),
    .sorter_insert_valid(sorter_insert_valid),
    .sorter_has_room(sorter_has_room),
    .sorter_pop(sorter_pop),
    .sorter_head_valid(sorter_head_valid),
    .sorter_head_key(sorter_head_key),
    .sorter_valid(u_sorter.valid_q),
    .sorter_keys(u_sorter.key_flat),
    .head_due(u_release.head_due),
    .egate_valid(hold_egate_valid),
    .egate_ready(hold_egate_ready),
    .time_ns(tbase_sched_time.ns[KeyW-1:0]),
    .list_drain(u_list.drain_q),
    .list_giant_sweep(u_list.flush_q && u_list.sweep_giant_q)
);
