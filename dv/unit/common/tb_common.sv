// Wrapper tests: RAM shapes against a reference array, read data held
// between reads, FIFO against a queue
module tb_common;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) begin
      $display("ERROR: watchdog expired");
      $finish;
    end
  end

  // One RAM under test with its own reference
  `define RAM_UNDER_TEST(NAME, DEPTH, WIDTH) \
    logic                       NAME``_en; \
    logic                       NAME``_we; \
    logic [$clog2(DEPTH)-1:0]   NAME``_addr; \
    logic [WIDTH-1:0]           NAME``_wdata; \
    logic [WIDTH-1:0]           NAME``_rdata; \
    logic [WIDTH-1:0]           NAME``_model [DEPTH]; \
    logic [WIDTH-1:0]           NAME``_expect; \
    logic                       NAME``_check = 1'b0; \
    bit                         NAME``_written [DEPTH]; \
    bit                         NAME``_known = 1'b0; \
    abt_ram_sp #(.Depth(DEPTH), .Width(WIDTH)) u_``NAME ( \
      .clk  (clk), \
      .en   (NAME``_en), \
      .we   (NAME``_we), \
      .addr (NAME``_addr), \
      .wdata(NAME``_wdata), \
      .rdata(NAME``_rdata) \
    ); \
    logic [WIDTH-1:0]           NAME``_held; \
    bit                         NAME``_held_known = 1'b0; \
    always @(posedge clk) begin \
      if (NAME``_check && NAME``_known && NAME``_rdata !== NAME``_expect) begin \
        $display("ERROR: %s read expected %h seen %h", `"NAME`", NAME``_expect, NAME``_rdata); \
        errors++; \
      end \
      if (!NAME``_check && NAME``_held_known && NAME``_rdata !== NAME``_held) begin \
        $display("ERROR: %s held data expected %h seen %h", `"NAME`", NAME``_held, NAME``_rdata); \
        errors++; \
      end \
      if (NAME``_check) begin \
        NAME``_held       <= NAME``_expect; \
        NAME``_held_known <= NAME``_known; \
      end \
      NAME``_check <= 1'b0; \
      if (NAME``_en) begin \
        NAME``_check  <= 1'b1; \
        NAME``_expect <= NAME``_model[NAME``_addr]; \
        NAME``_known  <= NAME``_written[NAME``_addr]; \
        if (NAME``_we) begin \
          NAME``_model[NAME``_addr]   <= NAME``_wdata; \
          NAME``_written[NAME``_addr] <= 1'b1; \
        end \
      end \
      NAME``_en    <= rst_n && ($urandom_range(3) != 0); \
      NAME``_we    <= $urandom_range(1); \
      NAME``_addr  <= $urandom_range(DEPTH - 1); \
      NAME``_wdata <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, \
                              $urandom, $urandom}); \
    end

  `RAM_UNDER_TEST(flops, 32, 16)
  `RAM_UNDER_TEST(shallow, 64, 256)
  `RAM_UNDER_TEST(narrow, 256, 50)
  `RAM_UNDER_TEST(deep, 2048, 140)
  `RAM_UNDER_TEST(wide, 4096, 256)

  // FIFO of a depth that is not a power of two
  localparam int unsigned FifoDepth = 5;
  logic        fifo_in_valid;
  logic        fifo_in_ready;
  logic [15:0] fifo_in_data;
  logic        fifo_out_valid;
  logic        fifo_out_ready;
  logic [15:0] fifo_out_data;
  logic [2:0]  fifo_count;
  logic [15:0] fifo_model[$];
  int          fifo_pushes = 0;
  int          fifo_pops = 0;

  abt_sync_fifo #(
    .Width(16),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fifo_in_valid),
    .in_ready (fifo_in_ready),
    .in_data  (fifo_in_data),
    .out_valid(fifo_out_valid),
    .out_ready(fifo_out_ready),
    .out_data (fifo_out_data),
    .count    (fifo_count)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      if (fifo_out_valid && fifo_out_ready) begin
        if (fifo_model.size() == 0) begin
          $display("ERROR: FIFO pop expected empty seen %h", fifo_out_data);
          errors++;
        end else begin
          if (fifo_out_data !== fifo_model[0]) begin
            $display("ERROR: FIFO data expected %h seen %h", fifo_model[0], fifo_out_data);
            errors++;
          end
          void'(fifo_model.pop_front());
          fifo_pops++;
        end
      end
      if (fifo_in_valid && fifo_in_ready) begin
        fifo_model.push_back(fifo_in_data);
        fifo_pushes++;
      end
    end
    fifo_in_valid  <= rst_n && ($urandom_range(2) != 0);
    fifo_in_data   <= 16'($urandom);
    fifo_out_ready <= ($urandom_range(2) != 0);
  end

  // FIFO level against the model, sampled between edges
  always @(negedge clk) begin
    if (rst_n && int'(fifo_count) != fifo_model.size()) begin
      $display("ERROR: FIFO count expected %0d seen %0d", fifo_model.size(), fifo_count);
      errors++;
    end
  end

  initial begin
    fifo_in_valid  = 1'b0;
    fifo_out_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (50000) @(posedge clk);
    $display("FIFO pushes %0d pops %0d", fifo_pushes, fifo_pops);
    if (fifo_pushes < 1000 || fifo_pops < 1000) begin
      $display("ERROR: FIFO traffic expected over 1000 each seen %0d %0d", fifo_pushes, fifo_pops);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
