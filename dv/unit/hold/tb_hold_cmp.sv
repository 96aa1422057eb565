// Unit testbench of the wrap-safe compare against an 80-bit subtraction
module tb_hold_cmp;

  localparam int unsigned RandomPairs = 20000;

  logic        clk;
  logic        rst_n;
  logic        en;
  logic [79:0] a;
  logic [79:0] b;
  logic        a_less;

  abt_hold_cmp dut (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (en),
      .a     (a),
      .b     (b),
      .a_less(a_less)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checked = 0;

  function automatic logic expected_less(logic [79:0] x, logic [79:0] y);
    logic [79:0] difference;
    difference = x - y;
    return difference[79];
  endfunction

  function automatic logic [79:0] random_time();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  // One pair: sampled on a clock with en high, result one clock later
  task automatic compare(logic [79:0] x, logic [79:0] y);
    logic want;
    want = expected_less(x, y);
    @(negedge clk);
    a  = x;
    b  = y;
    en = 1'b1;
    @(negedge clk);
    en = 1'b0;
    a  = random_time();
    b  = random_time();
    checked++;
    if (a_less !== want) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: a_less for a %h b %h expected %0b seen %0b", x, y, want, a_less);
      end
    end
  endtask

  // Segments chosen to hit every borrow path
  function automatic logic [79:0] edge_time(int unsigned pick);
    logic [15:0] top;
    logic [31:0] mid;
    logic [31:0] low;
    top = (pick % 3 == 0) ? 16'h0000 : (pick % 3 == 1) ? 16'h8000 : 16'(($urandom()));
    mid = (pick % 5 == 0) ? 32'h0 : (pick % 5 == 1) ? 32'hFFFF_FFFF : $urandom();
    low = (pick % 7 == 0) ? 32'h0 : (pick % 7 == 1) ? 32'hFFFF_FFFF : $urandom();
    return {top, mid, low};
  endfunction

  initial begin
    int seed;
    logic [79:0] x;
    logic [79:0] y;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset
    rst_n = 1'b0;
    en    = 1'b0;
    a     = '0;
    b     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Equal and adjacent times, each segment carrying the borrow
    compare(80'd0, 80'd0);
    compare(80'd0, 80'd1);
    compare(80'd1, 80'd0);
    compare({16'h0001, 64'd0}, {16'h0000, 64'hFFFF_FFFF_FFFF_FFFF});
    compare({16'h0000, 64'hFFFF_FFFF_FFFF_FFFF}, {16'h0001, 64'd0});
    compare({16'h1234, 32'd5, 32'd7}, {16'h1234, 32'd5, 32'd8});
    compare({16'h1234, 32'd5, 32'd8}, {16'h1234, 32'd5, 32'd7});
    compare({16'h1234, 32'd5, 32'd7}, {16'h1234, 32'd6, 32'd0});
    compare({16'h4000, 64'd3}, {16'h4000, 64'd9});
    compare({16'h7FFF, 64'hFFFF_FFFF_FFFF_FFFF}, {16'h8000, 64'd0});
    compare({16'h8000, 64'd0}, {16'h7FFF, 64'hFFFF_FFFF_FFFF_FFFF});
    compare({16'hFFFF, 64'hFFFF_FFFF_FFFF_FFFF}, 80'd0);
    compare(80'd0, {16'hFFFF, 64'hFFFF_FFFF_FFFF_FFFF});

    // Same top segment, lower segments random
    for (int unsigned i = 0; i < 2000; i++) begin
      x = random_time();
      y = random_time();
      y[79:64] = x[79:64];
      compare(x, y);
    end

    // Near each other across the wrap
    for (int unsigned i = 0; i < 2000; i++) begin
      x = random_time();
      y = x + 80'({$urandom(), $urandom()}) - 80'({$urandom(), $urandom()});
      compare(x, y);
    end

    // Segment edges
    for (int unsigned i = 0; i < 4000; i++) begin
      compare(edge_time($urandom()), edge_time($urandom()));
    end

    // Random pairs
    for (int unsigned i = 0; i < RandomPairs; i++) begin
      compare(random_time(), random_time());
    end

    // Result held while en is low
    x = {16'h0100, 64'd0};
    y = {16'h0100, 64'd1};
    compare(x, y);
    repeat (4) begin
      @(negedge clk);
      if (a_less !== 1'b1) begin
        errors++;
        $display("ERROR: a_less held with en low expected 1 seen %0b", a_less);
      end
    end

    if (errors == 0) $display("TEST PASSED hold_cmp: %0d compares", checked);
    else $display("FAIL hold_cmp: %0d of %0d compares wrong", errors, checked);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (500_000) @(posedge clk);
    $display("ERROR: watchdog expired");
    $finish;
  end

endmodule
