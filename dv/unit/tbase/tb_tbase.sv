// Unit testbench of abt_tbase against an exact 96-bit model
module tb_tbase;
  import abt_pkg::*;

  // Latencies from a command cycle to the first exported cycle it changes,
  // and from a commit to the step event
  localparam int CommitLatency = 7;
  localparam int StepKnown = 2;
  localparam int LoadKnown = 5;
  localparam int LoadShow = 7;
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
  logic hold_ready;
  logic egate_ready;
  logic step_busy;
  logic step_pending;

  abt_tbase u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_tbase_ctl         (ctl),
      .hold_tbase_ready      (hold_ready),
      .egate_tbase_ready     (egate_ready),
      .tbase_local_time      (local_time),
      .tbase_sched_time      (sched_time),
      .tbase_sched_offset    (sched_offset),
      .tbase_step            (step),
      .tbase_csr_busy        (busy),
      .tbase_step_busy       (step_busy),
      .tbase_csr_step_pending(step_pending)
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

  // Applied steps and loads keyed by the exported cycle of their event
  typedef struct {
    bit          load;
    logic [79:0] value;
  } adjust_event_t;
  adjust_event_t adjust_events[int];

  // The step or load that waits for the readies. A load runs forward from
  // the cycle in which it would have shown without waiting.
  typedef struct {
    bit          active;
    bit          load;
    logic [79:0] value;
    int          strobe_cycle;
  } waiting_t;
  waiting_t waiting;

  typedef struct {
    int          show_cycle;
    logic [79:0] value;
    logic [95:0] run;
  } load_run_t;
  load_run_t loads_running[$];
  int last_commit;
  int commits_seen;
  int ignored_seen;
  int wait_cycles_max;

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

    foreach (loads_running[i]) begin
      if (cycle == loads_running[i].show_cycle) begin
        loads_running[i].run = {loads_running[i].value, model_local[15:0]} + incr_wide;
      end else if (cycle > loads_running[i].show_cycle) begin
        loads_running[i].run = loads_running[i].run + incr_wide;
      end
    end

    expect_step = 0;
    expect_size = '0;
    if (adjust_events.exists(cycle)) begin
      expect_step = 1;
      if (adjust_events[cycle].load) begin
        logic [95:0] change;
        load_run_t applied;
        applied = loads_running.pop_front();
        if (cycle <= applied.show_cycle) begin
          errors++;
          $display("ERROR: model applies a load at cycle %0d before it runs", cycle);
        end
        change = applied.run - (model_local + incr_wide);
        if (change[15:0] != 0) begin
          errors++;
          $display("ERROR: model load change %h has hidden bits", change);
        end
        expect_size = change[95:16];
        model_local = applied.run;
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

  // Handshake of the waiting step for the current cycle: pending and busy
  // as the ports should show them, then the commit if the readies allow it
  function automatic bit step_busy_at(int k);
    return last_commit >= 0 && k > last_commit && k <= last_commit + CommitLatency;
  endfunction

  task automatic handshake_cycle();
    bit expect_pending;
    int known;
    expect_pending = waiting.active && cycle > waiting.strobe_cycle;
    if (step_pending !== expect_pending) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR: step pending at cycle %0d expected %0d seen %0d",
            cycle,
            expect_pending,
            step_pending
        );
    end
    if (step_busy !== step_busy_at(cycle)) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR: step busy at cycle %0d expected %0d seen %0d",
            cycle,
            step_busy_at(
                cycle
            ),
            step_busy
        );
    end
    if (!expect_pending) return;
    known = waiting.strobe_cycle + (waiting.load ? LoadKnown : StepKnown);
    if (cycle >= known && hold_ready && egate_ready && !step_busy_at(cycle)) begin
      adjust_events[cycle+CommitLatency] = '{load: waiting.load, value: waiting.value};
      if (cycle - waiting.strobe_cycle > wait_cycles_max) begin
        wait_cycles_max = cycle - waiting.strobe_cycle;
      end
      last_commit = cycle;
      commits_seen++;
      waiting.active = 0;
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
      handshake_cycle();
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

  // Each command sets its strobe for the current cycle and books the model.
  // A step or load that meets a pending one is dropped, and a load beats a
  // step in the same cycle.
  task automatic cmd_step(logic [79:0] value);
    ctl.step_write = 1;
    ctl.step = value;
    if (waiting.active) begin
      ignored_seen++;
      return;
    end
    waiting = '{active: 1, load: 0, value: value, strobe_cycle: cycle};
  endtask

  task automatic cmd_load(logic [79:0] value);
    ctl.load_write = 1;
    ctl.load_time  = value;
    if (waiting.active && waiting.strobe_cycle != cycle) begin
      ignored_seen++;
      return;
    end
    if (waiting.active) ignored_seen++;
    waiting = '{active: 1, load: 1, value: value, strobe_cycle: cycle};
    loads_running.push_back('{show_cycle: cycle + LoadShow, value: value, run: '0});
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
    while ((busy || waiting.active || step_busy) && guard < 200000) begin
      tick();
      guard++;
    end
    tick(TrimLatency);
  endtask

  // Readies: both high, one or both held low, or random in every cycle
  typedef enum int {
    ReadyHigh,
    ReadyHoldLow,
    ReadyEgateLow,
    ReadyBothLow,
    ReadyToggle,
    ReadyMostly
  } ready_mode_e;
  ready_mode_e ready_mode;

  always @(posedge clk) begin
    #1;
    unique case (ready_mode)
      ReadyHigh: {hold_ready, egate_ready} = 2'b11;
      ReadyHoldLow: {hold_ready, egate_ready} = 2'b01;
      ReadyEgateLow: {hold_ready, egate_ready} = 2'b10;
      ReadyBothLow: {hold_ready, egate_ready} = 2'b00;
      ReadyToggle: {hold_ready, egate_ready} = 2'($urandom);
      default: begin
        hold_ready  = $urandom_range(0, 9) != 0;
        egate_ready = $urandom_range(0, 9) != 0;
      end
    endcase
  end

  // Cycle of the last step event, for the latency checks
  int last_event;

  always @(negedge clk) begin
    if (rst_n && step.valid) last_event = cycle;
  end

  task automatic expect_event_at(string what, int expected);
    if (last_event != expected) begin
      errors++;
      $display("ERROR: %s event expected at cycle %0d seen %0d", what, expected, last_event);
    end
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
    waiting.active = 0;
    loads_running.delete();
    last_commit = -1;
    last_event  = -1;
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
    waiting.active = 0;
    last_commit = -1;
    last_event = -1;
    ready_mode = ReadyHigh;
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

    // Adjustments one per cycle: all but the first meet a pending one
    cmd_step(ns(3));
    tick();
    cmd_load({64'h0000_0002_FFFF_FFFF, 16'hFFF0});
    tick();
    cmd_step(-ns(9));
    tick();
    cmd_load({64'h0000_0002_FFFF_FFFA, 16'h0});
    tick(20);

    $display("phase handshake at cycle %0d", cycle);
    // With both readies high a step commits two cycles after its strobe
    // and a load five, and the event follows the commit by seven cycles
    begin
      int strobe;
      strobe = cycle;
      cmd_step(ns(40));
      tick(30);
      expect_event_at("step with readies high", strobe + StepKnown + CommitLatency);
      strobe = cycle;
      cmd_load({64'd7_000_000, 16'h0});
      tick(30);
      expect_event_at("load with readies high", strobe + LoadKnown + CommitLatency);
    end

    // Either ready low holds a step back, both high let it through
    begin
      ready_mode_e lows[3] = '{ReadyHoldLow, ReadyEgateLow, ReadyBothLow};
      foreach (lows[i]) begin
        int release_cycle;
        ready_mode = lows[i];
        tick();
        cmd_step(-ns(250 + i));
        tick(300);
        if (step_pending !== 1'b1 || last_event > cycle - 290) begin
          errors++;
          $display("ERROR: step with ready mode %s expected to wait", ready_mode.name());
        end
        ready_mode = ReadyHigh;
        release_cycle = cycle;
        tick(20);
        expect_event_at("step released by the readies", release_cycle + CommitLatency);
      end
    end

    // A load that waits 1,000 cycles keeps the time that passed meanwhile
    ready_mode = ReadyHoldLow;
    tick();
    cmd_load({64'd9_000_000_000, 16'h1234});
    tick(1000);
    ready_mode = ReadyHigh;
    tick(20);
    if (local_time.ns < 64'd9_000_002_700 || local_time.ns > 64'd9_000_002_900) begin
      errors++;
      $display("ERROR: load after 1,000 cycles expected about 9,000,002,800 ns seen %0d",
               local_time.ns);
    end

    // Readies toggling at random, steps and loads as soon as pending clears
    ready_mode = ReadyToggle;
    for (int i = 0; i < 200; i++) begin
      int guard = 0;
      while (waiting.active && guard < 100) begin
        tick();
        guard++;
      end
      if (i % 3 == 0) cmd_load({64'd12_000_000_000 + 64'(i) * 64'd77, 16'($urandom)});
      else cmd_step(80'($signed({$urandom, 16'($urandom)})));
      tick($urandom_range(1, 12));
    end
    ready_mode = ReadyHigh;
    tick(40);

    // A strobe in the commit cycle is dropped, one in the cycle after is kept
    ready_mode = ReadyBothLow;
    tick();
    cmd_step(ns(11));
    tick(10);
    ready_mode = ReadyHigh;
    cmd_step(ns(13));
    tick();
    cmd_step(ns(17));
    tick(30);

    // Reset while a step and then a load wait: neither is ever applied
    ready_mode = ReadyBothLow;
    tick();
    cmd_step(ns(500));
    tick(50);
    reset_dut(2);
    if (step_pending !== 1'b0 || step_busy !== 1'b0) begin
      errors++;
      $display("ERROR: after reset expected no pending step seen pending %b busy %b", step_pending,
               step_busy);
    end
    ready_mode = ReadyHigh;
    tick(100);
    ready_mode = ReadyEgateLow;
    cmd_load({64'd3_000_000, 16'h0});
    tick(10);
    reset_dut(3);
    ready_mode = ReadyHigh;
    tick(100);
    ready_mode = ReadyMostly;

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
      if ($urandom_range(0, 199) == 0) begin
        ready_mode = ready_mode_e'($urandom_range(ReadyHoldLow, ReadyBothLow));
        tick($urandom_range(50, 400));
        ready_mode = ReadyMostly;
      end
      tick($urandom_range(0, 1) ? 1 : $urandom_range(1, 40));
    end
    ready_mode = ReadyHigh;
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
    $display("figures: commits %0d, dropped strobes %0d, longest wait %0d cycles", commits_seen,
             ignored_seen, wait_cycles_max);
    if (adjust_events.size() != 0) begin
      errors++;
      $display("ERROR: adjustments left expected 0 seen %0d", adjust_events.size());
    end
    if (!synced || steps_seen < 100 || loads_seen < 50 || backward_seen < 50 ||
        slew_cycles_seen < 1000 || trim_changes_seen < 10 || ignored_seen < 20 ||
        wait_cycles_max < 900) begin
      errors++;
      $display("ERROR: coverage of commands too low");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d mismatches", errors);
    $finish;
  end

endmodule
