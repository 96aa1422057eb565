// Unit testbench of abt_tbase against an exact 96-bit model
module tb_tbase;
  import abt_pkg::*;

  // Latencies from a command cycle to the first exported cycle it changes
  localparam int StepLatency = 7;
  localparam int SlewLatency = 10;
  localparam int TrimLatency = 72;
  localparam int TrimBusyLast = 64;
  localparam int TrimCancel = 63;
  localparam int StartCycle = 6;
  localparam int WatchdogCycles = 400000;
  localparam logic [39:0] IncrReset = 40'h02_C71C71C7;
  localparam logic [127:0] TrimFactor = 128'd18014399;

  logic clk;
  logic rst_n;
  abt_tbase_ctl_t ctl;
  abt_time_t local_time;
  abt_time_t sched_time;
  abt_offset_t sched_offset;
  abt_step_t step;
  logic busy;

  abt_tbase u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_tbase_ctl     (ctl),
      .tbase_local_time  (local_time),
      .tbase_sched_time  (sched_time),
      .tbase_sched_offset(sched_offset),
      .tbase_step        (step),
      .tbase_csr_busy    (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;
  bit synced;

  // Model state, each value as exported in the current cycle (96 bits with hidden)
  logic [95:0] model_local;
  logic [95:0] model_sched;
  logic [95:0] model_offset;
  logic [39:0] model_base;
  logic [31:0] model_trim;
  logic [39:0] model_incr_trim;

  // Pending events keyed by exported cycle
  typedef struct {
    bit          load;
    logic [79:0] value;
  } adjust_event_t;
  adjust_event_t adjust_events[int];

  typedef struct {
    int          write_cycle;
    logic [39:0] incr;
  } trim_event_t;
  trim_event_t trim_events[$];
  int trim_writes[$];

  typedef struct {
    int           write_cycle;
    bit           negative;
    logic [127:0] total;
    logic [127:0] rate;
    longint       length;
  } slew_record_t;
  slew_record_t slews[$];

  // Figures
  int steps_seen;
  int loads_seen;
  int backward_seen;
  int slew_cycles_seen;
  int trim_changes_seen;

  function automatic logic [39:0] trimmed_incr(logic [39:0] base, logic [31:0] trim);
    logic [127:0] magnitude;
    logic [127:0] delta;
    magnitude = trim[31] ? 128'(-$signed(trim)) : 128'(trim);
    delta = (128'(base) * magnitude * TrimFactor) >> 62;
    return trim[31] ? base - delta[39:0] : base + delta[39:0];
  endfunction

  // A slew adjusts by the rate each cycle, and by what is left in its last cycle
  function automatic void slew_plan(logic [47:0] slew, logic [23:0] rate, ref slew_record_t record);
    logic [47:0] magnitude;
    magnitude = slew[47] ? -slew : slew;
    record.negative = slew[47];
    record.total = 128'(magnitude) << 16;
    record.rate = 128'(rate);
    record.length = (rate == 0) ? 0 : longint'((record.total + record.rate - 1) / record.rate);
  endfunction

  function automatic logic [23:0] slew_step(slew_record_t record, longint index);
    if (index < record.length - 1) return record.rate[23:0];
    return 24'(record.total - 128'(record.length - 1) * record.rate);
  endfunction

  // Slew adjustment seen in exported cycle t
  function automatic logic signed [40:0] slew_adjust_at(int t);
    for (int i = slews.size() - 1; i >= 0; i--) begin
      if (slews[i].write_cycle + SlewLatency - 1 <= t) begin
        longint index = t - (slews[i].write_cycle + SlewLatency);
        if (index >= 0 && index < slews[i].length) begin
          return slews[i].negative ? -41'(slew_step(slews[i], index)) :
              41'(slew_step(slews[i], index));
        end
        return 0;
      end
    end
    return 0;
  endfunction

  function automatic bit busy_at(int k);
    for (int i = 0; i < trim_writes.size(); i++) begin
      if (k >= trim_writes[i] + 2 && k <= trim_writes[i] + TrimBusyLast) return 1;
    end
    for (int i = slews.size() - 1; i >= 0; i--) begin
      if (slews[i].write_cycle + 2 <= k) begin
        return (k - (slews[i].write_cycle + 2)) < slews[i].length;
      end
    end
    return 0;
  endfunction

  task automatic check_value(string what, logic [79:0] seen, logic [79:0] expected);
    if (seen !== expected) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR: %s at cycle %0d expected %h seen %h", what, cycle, expected, seen);
      end
    end
  endtask

  // Model step for one exported cycle
  task automatic model_cycle();
    logic [39:0] incr;
    logic signed [40:0] adjust;
    logic [95:0] incr_wide;
    bit expect_step;
    logic [79:0] expect_size;

    for (int i = 0; i < trim_events.size(); i++) begin
      if (trim_events[i].write_cycle + TrimLatency == cycle) begin
        model_incr_trim = trim_events[i].incr;
        trim_changes_seen++;
      end
    end
    adjust = slew_adjust_at(cycle);
    if (adjust != 0) slew_cycles_seen++;
    incr = model_incr_trim + 40'(adjust);
    incr_wide = 96'(incr);

    expect_step = 0;
    expect_size = '0;
    if (adjust_events.exists(cycle)) begin
      expect_step = 1;
      if (adjust_events[cycle].load) begin
        expect_size = adjust_events[cycle].value - model_local[95:16];
        model_local = {adjust_events[cycle].value, model_local[15:0]} + incr_wide;
        loads_seen++;
      end else begin
        expect_size = adjust_events[cycle].value;
        model_local = model_local + incr_wide + {expect_size, 16'h0};
        steps_seen++;
      end
      if (expect_size[79]) begin
        model_sched  = model_sched + incr_wide;
        model_offset = model_offset - {expect_size, 16'h0};
        backward_seen++;
      end else begin
        model_sched = model_sched + incr_wide + {expect_size, 16'h0};
      end
      adjust_events.delete(cycle);
    end else begin
      model_local = model_local + incr_wide;
      model_sched = model_sched + incr_wide;
    end

    check_value("local time", local_time, model_local[95:16]);
    check_value("schedule time", sched_time, model_sched[95:16]);
    check_value("schedule offset", sched_offset, model_offset[95:16]);
    if (step.valid !== expect_step) begin
      errors++;
      $display("ERROR: step valid at cycle %0d expected %0d seen %0d", cycle, expect_step,
               step.valid);
    end else if (expect_step) begin
      check_value("step size", step.size, expect_size);
    end
    if (busy !== busy_at(cycle)) begin
      errors++;
      if (errors < 20)
        $display("ERROR: busy at cycle %0d expected %0d seen %0d", cycle, busy_at(cycle), busy);
    end
  endtask

  // Count at the edge, sample in the middle of the cycle
  int total_cycles;

  always @(posedge clk) begin
    total_cycles++;
    if (rst_n) cycle++;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (!synced) begin
        if (local_time != '0) begin
          // The counter starts from zero with one reset increment
          synced = 1;
          model_local = 96'(IncrReset);
          model_sched = 96'(IncrReset);
          model_offset = '0;
          check_value("first local time", local_time, model_local[95:16]);
          check_value("first schedule time", sched_time, model_sched[95:16]);
          check_value("first offset", sched_offset, '0);
          $display("counter starts in cycle %0d after reset", cycle);
          if (cycle != StartCycle) begin
            errors++;
            $display("ERROR: counter start expected in cycle %0d seen %0d", StartCycle, cycle);
          end
        end
      end else begin
        model_cycle();
      end
    end
  end

  // Command drivers, called between edges
  task automatic idle_ctl();
    ctl.incr_write = 0;
    ctl.trim_write = 0;
    ctl.load_write = 0;
    ctl.step_write = 0;
    ctl.slew_write = 0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      idle_ctl();
    end
  endtask

  // Each command sets its strobe for the current cycle and books the model
  task automatic cmd_step(logic [79:0] value);
    ctl.step_write = 1;
    ctl.step = value;
    if (!ctl.load_write) adjust_events[cycle+StepLatency] = '{load: 0, value: value};
  endtask

  task automatic cmd_load(logic [79:0] value);
    ctl.load_write = 1;
    ctl.load_time = value;
    adjust_events[cycle+StepLatency] = '{load: 1, value: value};
  endtask

  task automatic book_trim();
    while (trim_events.size() > 0 && cycle - trim_events[$].write_cycle <= TrimCancel) begin
      void'(trim_events.pop_back());
    end
    trim_events.push_back('{write_cycle: cycle, incr: trimmed_incr(model_base, model_trim)});
    trim_writes.push_back(cycle);
  endtask

  task automatic cmd_trim(logic [31:0] value);
    ctl.trim_write = 1;
    ctl.trim = value;
    model_trim = value;
    book_trim();
  endtask

  task automatic cmd_incr(logic [39:0] value);
    ctl.incr_write = 1;
    ctl.incr = value;
    model_base = value;
    book_trim();
  endtask

  task automatic cmd_slew(logic [47:0] value, logic [23:0] rate);
    slew_record_t record;
    ctl.slew_write = 1;
    ctl.slew = value;
    ctl.slew_rate = rate;
    record.write_cycle = cycle;
    slew_plan(value, rate, record);
    slews.push_back(record);
  endtask

  function automatic logic [79:0] ns(longint value);
    return {64'(value), 16'h0};
  endfunction

  task automatic wait_idle();
    int guard = 0;
    tick(2);
    while (busy && guard < 200000) begin
      tick();
      guard++;
    end
    tick(TrimLatency);
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // Reset in the middle of activity; the model starts again from zero
  task automatic reset_dut(int cycles);
    @(posedge clk);
    #3;
    rst_n = 0;
    adjust_events.delete();
    trim_events.delete();
    trim_writes.delete();
    slews.delete();
    model_base = IncrReset;
    model_trim = 0;
    model_incr_trim = IncrReset;
    synced = 0;
    cycle = 0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1;
    idle_ctl();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    synced = 0;
    model_base = IncrReset;
    model_trim = 0;
    model_incr_trim = IncrReset;
    ctl = '0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    tick(30);

    // Carry of the nanosecond segment, both halves
    cmd_load({64'h0000_0000_FFFF_FFF0, 16'hFF00});
    tick(60);
    cmd_load({64'hFFFF_FFFF_FFFF_FFE0, 16'hABCD});
    tick(60);
    if (local_time.ns > 64'd1000) begin
      errors++;
      $display("ERROR: nanosecond wrap expected below 1000 seen %0d", local_time.ns);
    end

    $display("phase steps at cycle %0d", cycle);
    // Steps both ways, with fractions
    cmd_step(ns(1000));
    tick(20);
    cmd_step(-ns(5000) - 80'h8000);
    tick(20);
    cmd_step(80'h1234);
    tick(5);
    cmd_step(-80'h1);
    tick(1);
    cmd_step(ns(7));
    tick(1);
    cmd_step(-ns(100_000));
    tick(20);
    // Steps past 2^62 ns, where only the top bit gives the sign
    cmd_step({2'b01, 78'h0});
    tick(20);
    cmd_step({2'b11, 78'h0});
    tick(20);

    // Loads both ways
    cmd_load({64'd5_000_000_000, 16'h4000});
    tick(20);
    cmd_load({64'd4_999_999_000, 16'h0});
    tick(20);

    // Load and step in one cycle: the load wins
    cmd_load({64'h0000_0001_0000_0000, 16'h0});
    cmd_step(ns(12345));
    tick(20);

    // Back-to-back adjustments, one per cycle
    cmd_step(ns(3));
    tick();
    cmd_load({64'h0000_0002_FFFF_FFFF, 16'hFFF0});
    tick();
    cmd_step(-ns(9));
    tick();
    cmd_load({64'h0000_0002_FFFF_FFFA, 16'h0});
    tick(20);

    $display("phase trim at cycle %0d", cycle);
    // Trim both signs and a new base increment
    cmd_trim(32'd25600);
    wait_idle();
    cmd_trim(-32'd2560000);
    wait_idle();
    cmd_trim(32'h7FFF_FFFF);
    wait_idle();
    cmd_trim(32'h8000_0000);
    wait_idle();
    cmd_incr(40'hFF_FFFF_FF00);
    wait_idle();
    cmd_trim(32'd1);
    tick(30);
    cmd_trim(-32'd77);
    wait_idle();
    cmd_incr(40'h03_3333_3333);
    cmd_trim(32'd123456);
    wait_idle();

    $display("phase slew at cycle %0d", cycle);
    // Slew both ways, short and long
    cmd_slew(48'h0000_0001_8000, 24'h10_0000);
    wait_idle();
    cmd_slew(-48'h0000_0000_0123, 24'h00_1000);
    wait_idle();
    $display("phase slew high at cycle %0d", cycle);
    cmd_slew(48'h0000_0005_0000, 24'hFF_FFFF);
    wait_idle();
    cmd_slew(-48'h0000_0003_2222, 24'h80_0001);
    tick(500);
    // A new slew replaces one in progress
    cmd_slew(48'h0000_0000_4000, 24'h01_2345);
    wait_idle();
    cmd_slew(48'h0000_0002_0000, 24'h00_0000);
    tick(20);

    // Everything at once during a trim and a slew
    cmd_trim(-32'd999999);
    cmd_slew(-48'h0000_0000_8000, 24'h00_4000);
    tick(10);
    cmd_step(-ns(2));
    cmd_slew(48'h0000_0000_0800, 24'h00_0400);
    cmd_incr(40'h02_0000_0000);
    tick();
    cmd_load({64'h0000_0001_7FFF_FFFF, 16'hFFFF});
    tick(3);
    cmd_step(ns(1));
    wait_idle();

    $display("phase random at cycle %0d", cycle);
    // Random commands
    for (int i = 0; i < 3000; i++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 30) begin
        cmd_step(80'($signed({$urandom, $urandom, 16'($urandom)}) >>> $urandom_range(20, 79)));
      end
      if (choice >= 25 && choice < 40) begin
        cmd_load({
                 32'($urandom_range(0, 2)) - 32'd1,
                 32'hFFFF_FFFF - 32'($urandom_range(0, 200)),
                 16'($urandom)
                 });
      end
      if (choice >= 40 && choice < 45) cmd_trim($urandom >>> $urandom_range(0, 31));
      if (choice >= 45 && choice < 47) cmd_incr({8'($urandom_range(1, 255)), 32'($urandom)});
      if (choice >= 47 && choice < 52) begin
        cmd_slew(
            {16'($urandom_range(0, 1) ? 16'hFFFF : 16'h0), 16'($urandom_range(0, 3)), 16'($urandom)
            }, 24'($urandom_range(24'h01_0000, 24'hFF_FFFF)));
      end
      tick($urandom_range(0, 1) ? 1 : $urandom_range(1, 40));
    end
    cmd_slew('0, '0);
    wait_idle();

    // Reset during a trim, a slew and a step, then a command in the first cycle
    $display("phase reset at cycle %0d", cycle);
    cmd_trim(32'd5000);
    tick();
    cmd_slew(48'h0000_0001_0000, 24'h00_1000);
    tick(3);
    cmd_step(-ns(50));
    tick(2);
    reset_dut(2);
    if (busy !== 1'b0 || local_time !== '0 || sched_offset !== '0) begin
      errors++;
      $display("ERROR: state after reset expected idle and zero seen busy %b time %h offset %h",
               busy, local_time, sched_offset);
    end
    cmd_step(-ns(1));
    tick();
    cmd_trim(-32'd3000);
    tick(5);
    cmd_load({64'd10_000, 16'h0});
    wait_idle();

    $display("figures: cycles %0d, steps %0d, loads %0d, backward %0d", total_cycles, steps_seen,
             loads_seen, backward_seen);
    $display("figures: slew cycles %0d, trim changes %0d", slew_cycles_seen, trim_changes_seen);
    if (adjust_events.size() != 0) begin
      errors++;
      $display("ERROR: adjustments left expected 0 seen %0d", adjust_events.size());
    end
    if (!synced || steps_seen < 100 || loads_seen < 50 || backward_seen < 50 ||
        slew_cycles_seen < 1000 || trim_changes_seen < 10) begin
      errors++;
      $display("ERROR: coverage of commands too low");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d mismatches", errors);
    $finish;
  end

endmodule
