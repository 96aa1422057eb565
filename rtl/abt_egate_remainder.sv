// Sequential remainder of a 64-bit difference by a 32-bit divisor. We form
// d = minuend + offset - subtrahend in 32-bit halves, fold its sign, then run
// one restoring shift-and-subtract step per clock over the 64 magnitude bits,
// so an answer takes 71 clocks from start. A new start aborts the run.
module abt_egate_remainder (
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic [63:0] minuend,
    input logic [31:0] offset,
    input logic [63:0] subtrahend,
    input logic [31:0] divisor,

    output logic        done,
    output logic [63:0] sum,
    output logic        negative,
    output logic        zero,
    output logic [31:0] remainder
);

  typedef enum logic [3:0] {
    RemIdle,
    RemAddLow,
    RemAddHigh,
    RemSubLow,
    RemSubHigh,
    RemNegLow,
    RemNegHigh,
    RemIterate,
    RemDone
  } rem_state_e;

  rem_state_e        state_q;
  logic       [63:0] minuend_q;
  logic       [63:0] subtrahend_q;
  logic       [31:0] offset_q;
  logic       [31:0] divisor_q;
  logic       [63:0] magnitude_q;
  logic              carry_q;
  logic              negative_q;
  logic       [31:0] rest_q;
  logic       [ 5:0] bit_q;

  // One restoring step
  logic       [32:0] step_shifted;
  logic       [32:0] step_diff;
  logic              step_take;

  assign step_shifted = {rest_q, magnitude_q[63]};
  assign step_diff    = {1'b0, step_shifted[31:0]} - {1'b0, divisor_q};
  assign step_take    = step_shifted[32] | ~step_diff[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RemIdle;
      minuend_q    <= '0;
      subtrahend_q <= '0;
      offset_q     <= '0;
      divisor_q    <= '0;
      magnitude_q  <= '0;
      carry_q      <= 1'b0;
      negative_q   <= 1'b0;
      rest_q       <= '0;
      bit_q        <= '0;
    end else if (start) begin
      state_q      <= RemAddLow;
      minuend_q    <= minuend;
      offset_q     <= offset;
      subtrahend_q <= subtrahend;
      divisor_q    <= divisor;
    end else begin
      unique case (state_q)
        RemIdle: ;

        RemAddLow: begin
          {carry_q, minuend_q[31:0]} <= {1'b0, minuend_q[31:0]} + {1'b0, offset_q};
          state_q <= RemAddHigh;
        end

        RemAddHigh: begin
          minuend_q[63:32] <= minuend_q[63:32] + {31'd0, carry_q};
          state_q <= RemSubLow;
        end

        RemSubLow: begin
          {carry_q, magnitude_q[31:0]} <= {1'b0, minuend_q[31:0]} +
                                          {1'b0, ~subtrahend_q[31:0]} + 33'd1;
          state_q <= RemSubHigh;
        end

        RemSubHigh: begin
          magnitude_q[63:32] <= minuend_q[63:32] + ~subtrahend_q[63:32] + {31'd0, carry_q};
          state_q <= RemNegLow;
        end

        // Two's complement of a negative difference
        RemNegLow: begin
          negative_q <= magnitude_q[63];
          if (magnitude_q[63]) begin
            {carry_q, magnitude_q[31:0]} <= {1'b0, ~magnitude_q[31:0]} + 33'd1;
          end
          state_q <= RemNegHigh;
        end

        RemNegHigh: begin
          if (negative_q) begin
            magnitude_q[63:32] <= ~magnitude_q[63:32] + {31'd0, carry_q};
          end
          rest_q  <= '0;
          bit_q   <= '0;
          state_q <= RemIterate;
        end

        RemIterate: begin
          rest_q      <= step_take ? step_diff[31:0] : step_shifted[31:0];
          magnitude_q <= {magnitude_q[62:0], 1'b0};
          bit_q       <= bit_q + 6'd1;
          if (bit_q == 6'd63) begin
            state_q <= RemDone;
          end
        end

        RemDone: state_q <= RemIdle;

        default: state_q <= RemIdle;
      endcase
    end
  end

  assign done      = (state_q == RemDone);
  assign sum       = minuend_q;
  assign negative  = negative_q;
  assign zero      = (rest_q == '0);
  assign remainder = rest_q;

endmodule
