// Eight class queues as linked lists indexed by head cell. The next pointers
// and the few fields needed at dequeue sit in two one-port RAMs, while head,
// tail and the head's fields are kept in flops so that selection sees every
// head at once. An enqueue waits in its register while a dequeue uses a RAM.
module abt_egate_queue
  import abt_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    parameter int unsigned GuardAllowanceNs = 128,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input logic clk,
    input logic rst_n,

    input  logic      seq_egate_valid,
    output logic      seq_egate_ready,
    input  abt_desc_t seq_egate_desc,
    input  logic      hold_egate_valid,
    output logic      hold_egate_ready,
    input  abt_desc_t hold_egate_desc,
    input  abt_time_t hold_egate_sched,

    input  logic              deq_valid,
    input  logic [ClassW-1:0] deq_class,
    output logic              deq_ready,

    output logic                            [Classes-1:0]           head_valid,
    output logic                            [Classes-1:0]           head_new,
    output logic                            [Classes-1:0][PtrW-1:0] head_cell,
    output abt_egate_pkg::abt_egate_entry_t [Classes-1:0]           head_entry
);

  import abt_egate_pkg::*;

  localparam int unsigned EntryW = $bits(abt_egate_entry_t);
  // Preamble, FCS and inter-frame gap, in bytes
  localparam int unsigned WireOverhead = 24;
  // 2^18 / 5, rounded up
  localparam logic [32:0] FifthScaled = 33'd52429;

  // Input choice, hold first
  logic                          enq_valid_q;
  logic             [  PtrW-1:0] enq_cell_q;
  logic             [ClassW-1:0] enq_class_q;
  abt_egate_entry_t              enq_entry_q;
  logic                          enq_fire;
  logic                          enq_take;
  abt_desc_t                     in_desc;
  logic                          in_gated;
  logic             [      16:0] in_scaled;
  logic             [      32:0] in_product;

  assign enq_take         = !enq_valid_q || enq_fire;
  assign hold_egate_ready = enq_take;
  assign seq_egate_ready  = enq_take && !hold_egate_valid;
  assign in_gated         = hold_egate_valid;
  assign in_desc          = hold_egate_valid ? hold_egate_desc : seq_egate_desc;

  // Wire time of the frame: ceil((len + 24) x 0.8) ns as 4(len+24)+4 over 5,
  // the division done by multiplying with 52429 / 2^18
  assign in_scaled        = {(in_desc.len + LenW'(WireOverhead)), 2'b00} + 17'd4;
  assign in_product       = in_scaled * FifthScaled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_q <= 1'b0;
      enq_cell_q  <= '0;
      enq_class_q <= '0;
      enq_entry_q <= '0;
    end else if (enq_take) begin
      enq_valid_q <= hold_egate_valid || seq_egate_valid;
      if (hold_egate_valid || seq_egate_valid) begin
        enq_cell_q           <= in_desc.head[PtrW-1:0];
        enq_class_q          <= in_desc.tclass;
        enq_entry_q.need     <= 16'(in_product[32:18]) + 16'(GuardAllowanceNs);
        enq_entry_q.gated    <= in_gated;
        enq_entry_q.sched_ns <= hold_egate_sched.ns[31:0];
        enq_entry_q.sched_fr <= hold_egate_sched.frac;
        enq_entry_q.sync     <= in_desc.flags.sync;
        enq_entry_q.vlan     <= in_desc.flags.vlan;
      end
    end
  end

  // Lists
  logic             [Classes-1:0]           empty_q;
  logic             [Classes-1:0][PtrW-1:0] head_q;
  logic             [Classes-1:0][PtrW-1:0] tail_q;
  abt_egate_entry_t [Classes-1:0]           entry_q;
  logic             [Classes-1:0]           head_valid_q;
  logic             [Classes-1:0]           head_new_q;

  // Dequeue in three steps: next pointer, entry, head load
  logic                                     deq_fire;
  logic                                     step_next_q;
  logic                                     step_entry_q;
  logic             [ ClassW-1:0]           step_class_q;
  logic                                     deq_last;

  assign deq_ready = !step_next_q && !step_entry_q;
  assign deq_fire  = deq_valid && deq_ready && head_valid_q[deq_class];
  assign deq_last  = (head_q[deq_class] == tail_q[deq_class]);
  assign enq_fire  = enq_valid_q && !deq_fire && !step_next_q;

  logic                        next_en;
  logic                        next_we;
  logic             [PtrW-1:0] next_addr;
  logic             [PtrW-1:0] next_rdata;
  logic                        entry_en;
  logic                        entry_we;
  logic             [PtrW-1:0] entry_addr;
  abt_egate_entry_t            entry_rdata;
  logic                        enq_append;

  assign enq_append = enq_fire && !empty_q[enq_class_q];

  always_comb begin
    next_en   = 1'b0;
    next_we   = 1'b0;
    next_addr = tail_q[enq_class_q];
    if (deq_fire && !deq_last) begin
      next_en   = 1'b1;
      next_addr = head_q[deq_class];
    end else if (enq_append) begin
      next_en = 1'b1;
      next_we = 1'b1;
    end
  end

  always_comb begin
    entry_en   = 1'b0;
    entry_we   = 1'b0;
    entry_addr = enq_cell_q;
    if (step_next_q) begin
      entry_en   = 1'b1;
      entry_addr = next_rdata;
    end else if (enq_append) begin
      entry_en = 1'b1;
      entry_we = 1'b1;
    end
  end

  abt_ram_sp #(
      .Depth(NumCells),
      .Width(PtrW)
  ) u_next_ram (
      .clk  (clk),
      .en   (next_en),
      .we   (next_we),
      .addr (next_addr),
      .wdata(enq_cell_q),
      .rdata(next_rdata)
  );

  abt_ram_sp #(
      .Depth(NumCells),
      .Width(EntryW)
  ) u_entry_ram (
      .clk  (clk),
      .en   (entry_en),
      .we   (entry_we),
      .addr (entry_addr),
      .wdata(enq_entry_q),
      .rdata(entry_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q      <= '1;
      head_q       <= '0;
      tail_q       <= '0;
      entry_q      <= '0;
      head_valid_q <= '0;
      head_new_q   <= '0;
      step_next_q  <= 1'b0;
      step_entry_q <= 1'b0;
      step_class_q <= '0;
    end else begin
      head_new_q   <= '0;
      step_next_q  <= deq_fire && !deq_last;
      step_entry_q <= step_next_q;

      if (deq_fire) begin
        step_class_q            <= deq_class;
        head_valid_q[deq_class] <= 1'b0;
        if (deq_last) begin
          empty_q[deq_class] <= 1'b1;
        end
      end

      if (step_next_q) begin
        head_q[step_class_q] <= next_rdata;
      end

      if (step_entry_q) begin
        entry_q[step_class_q]      <= entry_rdata;
        head_valid_q[step_class_q] <= 1'b1;
        head_new_q[step_class_q]   <= 1'b1;
      end

      if (enq_fire) begin
        tail_q[enq_class_q]  <= enq_cell_q;
        empty_q[enq_class_q] <= 1'b0;
        if (empty_q[enq_class_q]) begin
          head_q[enq_class_q]       <= enq_cell_q;
          entry_q[enq_class_q]      <= enq_entry_q;
          head_valid_q[enq_class_q] <= 1'b1;
          head_new_q[enq_class_q]   <= 1'b1;
        end
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head_new   = head_new_q;
  assign head_cell  = head_q;
  assign head_entry = entry_q;

  // Only head, length, class and flags of an incoming descriptor are used
  logic unused_queue;
  assign unused_queue = ^{in_desc.tail, in_desc.stream, in_desc.seq, in_desc.ingress,
                          in_desc.flags.hold, in_desc.head, in_product[17:0]};

endmodule
