// Two-stage wrap-safe compare of 80-bit times: a is before b when a - b is
// negative. Segment differences are formed for both borrows and registered,
// then the borrow chain picks the sign, so no add is wider than 33 bits.
module abt_hold_cmp (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic [79:0] a,
    input  logic [79:0] b,
    output logic        a_less
);

  logic        low_borrow;
  logic        mid_borrow_out;
  logic        mid_borrow_out_in;
  // Only the sign bit of the top segment is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] top_difference;
  logic [15:0] top_difference_borrow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        low_borrow_q;
  logic        mid_borrow_q;
  logic        mid_borrow_in_q;
  logic        top_sign_q;
  logic        top_sign_borrow_q;
  logic        mid_borrow;

  assign low_borrow            = a[31:0] < b[31:0];
  assign mid_borrow_out        = a[63:32] < b[63:32];
  assign mid_borrow_out_in     = a[63:32] <= b[63:32];
  assign top_difference        = a[79:64] - b[79:64];
  assign top_difference_borrow = a[79:64] - b[79:64] - 16'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_borrow_q      <= 1'b0;
      mid_borrow_q      <= 1'b0;
      mid_borrow_in_q   <= 1'b0;
      top_sign_q        <= 1'b0;
      top_sign_borrow_q <= 1'b0;
    end else if (en) begin
      low_borrow_q      <= low_borrow;
      mid_borrow_q      <= mid_borrow_out;
      mid_borrow_in_q   <= mid_borrow_out_in;
      top_sign_q        <= top_difference[15];
      top_sign_borrow_q <= top_difference_borrow[15];
    end
  end

  assign mid_borrow = low_borrow_q ? mid_borrow_in_q : mid_borrow_q;
  assign a_less     = mid_borrow ? top_sign_borrow_q : top_sign_q;

endmodule
