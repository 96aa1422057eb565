// Stale bits of the sequence windows. A stream's stale bit says that its
// last acceptance lies 2^16 slices or more in the past, longer than any
// timeout, so the 32-bit difference of slices is no longer needed for it. A
// scrub reads each stream's acceptance time from the state RAM when the port
// is free and sets the bit, a forward jump of schedule time by 2^16 slices
// or more sets every bit at once, and an accepted frame clears its own.
module abt_seq_age
  import abt_pkg::*;
#(
    parameter int unsigned NumStreams = Streams,
    parameter int unsigned IndexW = 8,
    parameter int unsigned SliceW = 32
) (
    input logic clk,
    input logic rst_n,

    // Schedule time, the fraction is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  abt_time_t              tbase_sched_time,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [SliceW-1:0] slice_now,
    output logic                   jump,

    // Scrub reads of the state RAM
    input  logic                  ram_busy,
    input  logic [    SliceW-1:0] ram_last,
    input  logic [NumStreams-1:0] known,
    output logic                  scrub_read,
    output logic [    IndexW-1:0] scrub_index,
    output logic                  scrub_urgent,

    // Acceptances written back from s4
    input logic              refresh_valid,
    input logic [IndexW-1:0] refresh_index,
    input logic              refresh_jumped,

    output logic [NumStreams-1:0] stale
);

  localparam int unsigned UpperW = 32;
  localparam int unsigned LowerW = 16;
  localparam int unsigned ScrubPace = 4;
  localparam int unsigned ScrubPatience = 12;
  localparam int unsigned WaitW = $clog2(ScrubPatience + 1);

  // Jump detector
  // Slices are ns[63:16]. A step of under 2^16 slices leaves the upper 32
  // bits equal or one higher, and the lower 16 bits tell which, so two
  // equality compares and one 16-bit compare replace a 48-bit subtract.
  logic [UpperW-1:0] upper_now;
  logic [LowerW-1:0] lower_now;
  logic [UpperW-1:0] upper_q;
  logic [UpperW-1:0] upper_next_q;
  logic [LowerW-1:0] lower_q;
  logic              small_step;

  assign upper_now = tbase_sched_time.ns[63:32];
  assign lower_now = tbase_sched_time.ns[31:16];
  assign slice_now = tbase_sched_time.ns[47:16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q      <= '0;
      upper_next_q <= UpperW'(1);
      lower_q      <= '0;
    end else begin
      upper_q      <= upper_now;
      upper_next_q <= upper_now + 1'b1;
      lower_q      <= lower_now;
    end
  end

  assign small_step = ((upper_now == upper_q) && (lower_now >= lower_q)) ||
                      ((upper_now == upper_next_q) && (lower_now < lower_q));
  assign jump = !small_step;

  // Scrub pointer and pace
  logic [IndexW-1:0] scrub_index_q;
  logic [ WaitW-1:0] scrub_wait_q;

  assign scrub_read   = (scrub_wait_q >= WaitW'(ScrubPace - 1)) && !ram_busy;
  assign scrub_urgent = (scrub_wait_q == WaitW'(ScrubPatience));
  assign scrub_index  = scrub_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_index_q <= '0;
      scrub_wait_q  <= '0;
    end else if (scrub_read) begin
      scrub_index_q <= (32'(scrub_index_q) == NumStreams - 1) ? '0 : scrub_index_q + 1'b1;
      scrub_wait_q  <= '0;
    end else if (!scrub_urgent) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  // Scrub compare
  // The RAM word was read before any write-back of the same stream that
  // lands in the next two cycles. Such an acceptance makes the read stale,
  // so it cancels the scrub's result. A dropped frame leaves the
  // acceptance time as it was and cancels nothing.
  logic              scrub_q1;
  logic              scrub_q2;
  logic [IndexW-1:0] scrub_index_q1;
  logic [IndexW-1:0] scrub_index_q2;
  logic              cancel_q2;
  logic              old_q2;
  logic [SliceW-1:0] scrub_elapsed;
  logic              scrub_set;

  assign scrub_elapsed = slice_now - ram_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q1 <= 1'b0;
      scrub_q2 <= 1'b0;
    end else begin
      scrub_q1 <= scrub_read;
      scrub_q2 <= scrub_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) begin
      scrub_index_q1 <= scrub_index_q;
    end
    if (scrub_q1) begin
      scrub_index_q2 <= scrub_index_q1;
      cancel_q2      <= refresh_valid && (refresh_index == scrub_index_q1);
      old_q2         <= (scrub_elapsed >= SliceW'(1 << LowerW));
    end
  end

  assign scrub_set = scrub_q2 && old_q2 && known[scrub_index_q2] && !cancel_q2;

  // Stale bits
  // A jump wins over the clear of a frame accepted in the same cycle,
  // because that frame took its acceptance time before the jump. The clear
  // wins over a scrub in the same cycle, whose read came before the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (jump) begin
      stale <= '1;
    end else begin
      if (scrub_set) begin
        stale[scrub_index_q2] <= 1'b1;
      end
      if (refresh_valid && !refresh_jumped) begin
        stale[refresh_index] <= 1'b0;
      end
    end
  end

endmodule
