// Sequential remainder of a 64-bit difference by a 32-bit divisor. We form
// d = minuend + offset - subtrahend in 32-bit halves, fold its sign, then run
// one restoring shift-and-subtract step per clock over the 64 magnitude bits,
// so an answer takes 71 clocks from start. Every step goes through one 33-bit
// adder. A new start aborts the run.
module abt_egate_remainder (
    input logic clk,
    input logic rst_n,

    // Offset, subtrahend and divisor are read during the run, so the user
    // holds them until done or starts again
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
  logic       [63:0] magnitude_q;
  logic              carry_q;
  logic              negative_q;
  logic       [31:0] rest_q;
  logic       [ 5:0] bit_q;

  // Shared adder
  logic       [31:0] add_a;
  logic       [31:0] add_b;
  logic              add_carry;
  logic       [32:0] add_sum;
  logic       [32:0] step_shifted;

  assign step_shifted = {rest_q, magnitude_q[63]};

  always_comb begin
    add_a     = minuend_q[31:0];
    add_b     = '0;
    add_carry = carry_q;
    unique case (state_q)
      RemAddLow: begin
        add_b     = offset;
        add_carry = 1'b0;
      end
      RemAddHigh: add_a = minuend_q[63:32];
      RemSubLow: begin
        add_b     = ~subtrahend[31:0];
        add_carry = 1'b1;
      end
      RemSubHigh: begin
        add_a = minuend_q[63:32];
        add_b = ~subtrahend[63:32];
      end
      // Two's complement of a negative difference
      RemNegLow: begin
        add_a     = ~magnitude_q[31:0];
        add_carry = 1'b1;
      end
      RemNegHigh: add_a = ~magnitude_q[63:32];
      // One restoring step, the carry out set when the divisor fits
      RemIterate: begin
        add_a     = step_shifted[31:0];
        add_b     = ~divisor;
        add_carry = 1'b1;
      end
      default:    ;
    endcase
  end

  assign add_sum = {1'b0, add_a} + {1'b0, add_b} + {32'd0, add_carry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= RemIdle;
      minuend_q   <= '0;
      magnitude_q <= '0;
      carry_q     <= 1'b0;
      negative_q  <= 1'b0;
      rest_q      <= '0;
      bit_q       <= '0;
    end else if (start) begin
      state_q   <= RemAddLow;
      minuend_q <= minuend;
    end else begin
      unique case (state_q)
        RemIdle: ;

        RemAddLow: begin
          {carry_q, minuend_q[31:0]} <= add_sum;
          state_q <= RemAddHigh;
        end

        RemAddHigh: begin
          minuend_q[63:32] <= add_sum[31:0];
          state_q <= RemSubLow;
        end

        RemSubLow: begin
          {carry_q, magnitude_q[31:0]} <= add_sum;
          state_q <= RemSubHigh;
        end

        RemSubHigh: begin
          magnitude_q[63:32] <= add_sum[31:0];
          state_q <= RemNegLow;
        end

        RemNegLow: begin
          negative_q <= magnitude_q[63];
          if (magnitude_q[63]) begin
            {carry_q, magnitude_q[31:0]} <= add_sum;
          end
          state_q <= RemNegHigh;
        end

        RemNegHigh: begin
          if (negative_q) begin
            magnitude_q[63:32] <= add_sum[31:0];
          end
          rest_q  <= '0;
          bit_q   <= '0;
          state_q <= RemIterate;
        end

        RemIterate: begin
          rest_q      <= (step_shifted[32] || add_sum[32]) ? add_sum[31:0] : step_shifted[31:0];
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
