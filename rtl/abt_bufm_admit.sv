// Admission and class accounting of the buffer manager. Every frame end and
// every class credit passes through one two-cycle slot: the first cycle
// decides from registered room values, the second updates the counters, so
// a decision always sees every earlier charge and credit. A committed frame
// is charged to its class reservation first and then to the shared pool up
// to the class's limit, or it is dropped as no-buffer and its chain freed.
module abt_bufm_admit #(
    parameter int unsigned NumCells = 2048,
    parameter int unsigned InFlightReserve = 147,
    parameter int unsigned EndFifoDepth = 4,
    parameter int unsigned CreditFifoDepth = 2,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned ClassW = abt_pkg::ClassW,
    localparam int unsigned Classes = abt_pkg::Classes
) (
    input logic                    clk,
    input logic                    rst_n,
    input abt_pkg::abt_quota_cfg_t quota_cfg,

    // Frame ends from the write port
    input  logic                        end_valid,
    output logic                        end_ready,
    input  abt_bufm_pkg::abt_bufm_end_t end_event,

    // Credits of spliced committed chains
    input  logic              credit_valid,
    output logic              credit_ready,
    input  logic [   CellW:0] credit_cells,
    input  logic [ClassW-1:0] credit_class,

    // Admitted frames to the commit queue, never refused
    output logic            commit_push_valid,
    output logic [PtrW-1:0] commit_push_head,

    // Chains of dropped and aborted frames
    output logic               free_valid,
    input  logic               free_ready,
    output abt_pkg::abt_free_t free_req,

    output logic drop_valid
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned CountW = CellW + 1;
  localparam int unsigned SumW = CountW + 3;

  typedef enum logic [1:0] {
    ActAdmit,
    ActDrop,
    ActAbort,
    ActCredit
  } action_e;

  // Shared pool size, recomputed over three stages from the reservations
  logic          [  SumW-1:0] reserve_pair_q    [Classes/2];
  logic          [  SumW-1:0] reserve_sum_q;
  logic          [CountW-1:0] pool_size_q;

  // Class counters and their headroom
  logic          [CountW-1:0] reserve_used_q    [  Classes];
  logic          [CountW-1:0] shared_used_q     [  Classes];
  logic          [CountW-1:0] pool_used_q;
  logic          [CountW-1:0] reserve_room_q    [  Classes];
  logic          [CountW-1:0] shared_room_q     [  Classes];
  logic          [CountW-1:0] pool_room_q;
  logic          [CountW-1:0] reserve_used_d    [  Classes];
  logic          [CountW-1:0] shared_used_d     [  Classes];
  logic          [CountW-1:0] pool_used_d;

  // Slot
  logic                       end_fifo_valid;
  logic                       end_fifo_pop;
  abt_bufm_end_t              end_fifo_event;
  logic                       credit_fifo_valid;
  logic                       credit_fifo_pop;
  logic          [CountW-1:0] credit_fifo_cells;
  logic          [ClassW-1:0] credit_fifo_class;

  logic                       take_event;
  logic                       take_credit;
  logic          [ClassW-1:0] decide_class;
  logic          [CountW-1:0] decide_cells;
  logic          [CountW-1:0] to_reserve;
  logic          [CountW-1:0] to_shared;
  logic                       fits;
  logic          [CountW-1:0] from_shared;
  action_e                    decide_action;

  logic                       apply_q;
  action_e                    apply_action_q;
  logic          [ClassW-1:0] apply_class_q;
  logic          [CountW-1:0] apply_reserve_q;
  logic          [CountW-1:0] apply_shared_q;
  // The kind is already folded into apply_action_q
  // verilator lint_off UNUSEDSIGNAL
  abt_bufm_end_t              apply_event_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                       free_valid_q;
  logic                       free_load;
  abt_free_t                  free_req_q;

  // Input FIFOs
  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width($bits(abt_bufm_end_t)),
      .Depth(EndFifoDepth)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_ready (end_ready),
      .in_data  (end_event),
      .out_valid(end_fifo_valid),
      .out_ready(end_fifo_pop),
      .out_data (end_fifo_event),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width(CountW + ClassW),
      .Depth(CreditFifoDepth)
  ) u_credit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (credit_valid),
      .in_ready (credit_ready),
      .in_data  ({credit_cells, credit_class}),
      .out_valid(credit_fifo_valid),
      .out_ready(credit_fifo_pop),
      .out_data ({credit_fifo_cells, credit_fifo_class}),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // Shared pool size
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Classes / 2; i++) begin
        reserve_pair_q[i] <= '0;
      end
      reserve_sum_q <= '0;
      pool_size_q   <= '0;
    end else begin
      for (int i = 0; i < Classes / 2; i++) begin
        reserve_pair_q[i] <= SumW'(quota_cfg.reserve[2*i]) + SumW'(quota_cfg.reserve[2*i+1]);
      end
      reserve_sum_q <= reserve_pair_q[0] + reserve_pair_q[1] + reserve_pair_q[2] +
          reserve_pair_q[3];
      if (reserve_sum_q + SumW'(InFlightReserve) >= SumW'(NumCells)) begin
        pool_size_q <= '0;
      end else begin
        pool_size_q <= CountW'(SumW'(NumCells) - SumW'(InFlightReserve) - reserve_sum_q);
      end
    end
  end

  // Decision
  assign take_event = !apply_q && end_fifo_valid && !free_valid_q;
  assign take_credit = !apply_q && !take_event && credit_fifo_valid;
  assign end_fifo_pop = take_event;
  assign credit_fifo_pop = take_credit;

  assign decide_class = take_event ? end_fifo_event.tclass : credit_fifo_class;
  assign decide_cells = take_event ? end_fifo_event.cells : credit_fifo_cells;

  assign to_reserve = (decide_cells <= reserve_room_q[decide_class]) ? decide_cells :
      reserve_room_q[decide_class];
  assign to_shared = decide_cells - to_reserve;
  assign fits = (to_shared <= shared_room_q[decide_class]) && (to_shared <= pool_room_q);
  assign from_shared = (decide_cells <= shared_used_q[decide_class]) ? decide_cells :
      shared_used_q[decide_class];

  always_comb begin
    decide_action = ActCredit;
    if (take_event) begin
      unique case (end_fifo_event.kind)
        EndCommit:   decide_action = fits ? ActAdmit : ActDrop;
        EndNoBuffer: decide_action = ActDrop;
        default:     decide_action = ActAbort;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q        <= 1'b0;
      apply_action_q <= ActAbort;
    end else begin
      apply_q <= take_event || take_credit;
      if (take_event || take_credit) begin
        apply_action_q <= decide_action;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_event || take_credit) begin
      apply_class_q   <= decide_class;
      apply_event_q   <= end_fifo_event;
      apply_reserve_q <= take_credit ? decide_cells - from_shared : to_reserve;
      apply_shared_q  <= take_credit ? from_shared : to_shared;
    end
  end

  // Counter update
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      reserve_used_d[c] = reserve_used_q[c];
      shared_used_d[c]  = shared_used_q[c];
    end
    pool_used_d = pool_used_q;
    if (apply_q && (apply_action_q == ActAdmit)) begin
      reserve_used_d[apply_class_q] = reserve_used_q[apply_class_q] + apply_reserve_q;
      shared_used_d[apply_class_q]  = shared_used_q[apply_class_q] + apply_shared_q;
      pool_used_d                   = pool_used_q + apply_shared_q;
    end else if (apply_q && (apply_action_q == ActCredit)) begin
      reserve_used_d[apply_class_q] = reserve_used_q[apply_class_q] - apply_reserve_q;
      shared_used_d[apply_class_q]  = shared_used_q[apply_class_q] - apply_shared_q;
      pool_used_d                   = pool_used_q - apply_shared_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Classes; c++) begin
        reserve_used_q[c] <= '0;
        shared_used_q[c]  <= '0;
        reserve_room_q[c] <= '0;
        shared_room_q[c]  <= '0;
      end
      pool_used_q <= '0;
      pool_room_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        reserve_used_q[c] <= reserve_used_d[c];
        shared_used_q[c] <= shared_used_d[c];
        reserve_room_q[c] <= (quota_cfg.reserve[c] > reserve_used_d[c]) ?
            quota_cfg.reserve[c] - reserve_used_d[c] : '0;
        shared_room_q[c] <= (quota_cfg.shared_limit[c] > shared_used_d[c]) ?
            quota_cfg.shared_limit[c] - shared_used_d[c] : '0;
      end
      pool_used_q <= pool_used_d;
      pool_room_q <= (pool_size_q > pool_used_d) ? pool_size_q - pool_used_d : '0;
    end
  end

  // Admitted frame to the commit queue
  assign commit_push_valid = apply_q && (apply_action_q == ActAdmit);
  assign commit_push_head = apply_event_q.head[PtrW-1:0];

  // Chain of a dropped or aborted frame
  assign free_load = apply_q && (apply_action_q inside {ActDrop, ActAbort}) &&
      (apply_event_q.cells != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (free_load) begin
      free_valid_q <= 1'b1;
    end else if (free_ready) begin
      free_valid_q <= 1'b0;
    end
  end

  // A credit may pass through the slot while this waits, so load it only
  // with the chain it belongs to
  always_ff @(posedge clk) begin
    if (free_load) begin
      free_req_q.head   <= apply_event_q.head;
      free_req_q.tail   <= apply_event_q.tail;
      free_req_q.cells  <= apply_event_q.cells;
      free_req_q.tclass <= apply_event_q.tclass;
    end
  end

  assign free_valid = free_valid_q;
  assign free_req   = free_req_q;
  assign drop_valid = apply_q && (apply_action_q == ActDrop);

endmodule
