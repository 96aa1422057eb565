// Beat side of the read engine. Rows read from the data RAM wait in a small
// FIFO and are handed out as beats. A frame's first beat waits until two of
// its rows (or its only row) are in the FIFO or landing, so that once a
// frame has started its beats follow each other without a gap.
module abt_bufm_read_beat #(
    parameter int unsigned RowFifoDepth = 3,
    localparam int unsigned RowW = abt_pkg::RowW,
    localparam int unsigned DataW = abt_pkg::DataW
) (
    input logic clk,
    input logic rst_n,

    // Row reads in flight
    input  logic                                        row_issue,
    input  abt_bufm_pkg::abt_bufm_row_meta_t            row_issue_meta,
    input  logic                             [RowW-1:0] row_data,
    output logic                                        row_credit,

    // Beats
    output logic               bufm_beat_valid,
    input  logic               bufm_beat_ready,
    output abt_pkg::abt_beat_t bufm_beat
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned CountW = $clog2(RowFifoDepth + 1);

  logic                            issued_q;
  abt_bufm_row_meta_t              issued_meta_q;

  logic                            row_valid;
  logic                            row_pop;
  logic               [  RowW-1:0] row_out;
  abt_bufm_row_meta_t              row_meta;
  logic               [CountW-1:0] row_count;

  logic                            in_frame_q;
  logic               [       1:0] beat_q;
  logic                            can_start;
  logic                            emit;
  logic                            emit_last;
  logic                            beat_in_ready;
  abt_beat_t                       beat_in;

  // Rows arrive one cycle after their read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= row_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (row_issue) begin
      issued_meta_q <= row_issue_meta;
    end
  end

  // Room counts the row in flight
  assign row_credit = ({1'b0, row_count} + (CountW + 1)'(issued_q)) < (CountW + 1)'(RowFifoDepth);

  // Room is counted by row_credit, so in_ready is not needed
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width(RowW + $bits(abt_bufm_row_meta_t)),
      .Depth(RowFifoDepth)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issued_q),
      .in_ready (),
      .in_data  ({row_data, issued_meta_q}),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data ({row_out, row_meta}),
      .count    (row_count)
  );

  // verilator lint_on PINCONNECTEMPTY

  // Beat splitter
  // The second row may still be on its way from the RAM, it lands next cycle
  assign can_start = ((CountW + 1)'(row_count) + (CountW + 1)'(issued_q) >= (CountW + 1)'(2)) ||
      row_meta.frame_last;
  assign emit = row_valid && beat_in_ready && (in_frame_q || can_start);
  assign emit_last = row_meta.frame_last && (beat_q == row_meta.beats_less_one);
  assign row_pop = emit && (beat_q == row_meta.beats_less_one);

  always_comb begin
    beat_in.data = row_out[beat_q*DataW+:DataW];
    beat_in.keep = emit_last ? row_meta.last_keep : '1;
    beat_in.last = emit_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      beat_q     <= '0;
    end else if (emit) begin
      in_frame_q <= !emit_last;
      beat_q     <= row_pop ? 2'd0 : beat_q + 2'd1;
    end
  end

  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width($bits(abt_beat_t)),
      .Depth(2)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(bufm_beat_valid),
      .out_ready(bufm_beat_ready),
      .out_data (bufm_beat),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

endmodule
