// tb_capture: unit test of cedar_strobe_gen and cedar_sample_capture against a reference from
// the specification, for 16, 6 and 1 channels side by side behind one reset synchronizer.
// Plusargs: +seed=N, +test=random|carry|reset.
module tb_capture;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned BUS_W = cedar_pkg::MAX_CHANNELS * cedar_pkg::SAMPLE_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam longint unsigned WATCHDOG_CYCLES = 1_000_000;
  // Periods run after a timestamp preset, so each carry is passed and followed for a while.
  localparam int unsigned PERIODS_AFTER_PRESET = 256;
  // Length of the random tests; resets in operation in the reset test.
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam longint unsigned RESET_TEST_RESETS = 200;
  // Time after an asynchronous reset assertion at which the outputs must already be reset.
  localparam realtime RESET_SETTLE = 0.05ns;

  function automatic cedar_pkg::cfg_t with_channels(input int unsigned channels);
    cedar_pkg::cfg_t cfg = cedar_pkg::CFG_DEFAULT;
    cfg.channels = 5'(channels);
    return cfg;
  endfunction

  localparam cedar_pkg::cfg_t CFG_FULL = cedar_pkg::CFG_DEFAULT;
  localparam cedar_pkg::cfg_t CFG_SIX = with_channels(6);
  localparam cedar_pkg::cfg_t CFG_ONE = with_channels(1);

  // ---------------------------------------------------------------------------------------
  // Clock, watchdog and random source
  // ---------------------------------------------------------------------------------------
  logic clk = 1'b0;
  longint unsigned cycle_count = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test hung after %0d cycles", cycle_count);
  end

  // xorshift64*, seeded from +seed: fast and the same on every run.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus: the pad reset, the sample bus (new random words every cycle, so a capture at
  // any other edge is seen) and the run flag (a register in the command controller).
  // ---------------------------------------------------------------------------------------
  logic pad_rst_n = 1'b1;
  logic rst_n;
  logic run = 1'b0;
  logic [BUS_W-1:0] bus = '0;
  bit drive_enable = 1'b0;

  always @(posedge clk) begin
    if (drive_enable) begin
      logic [BUS_W-1:0] next_bus;
      for (int word = 0; word < BUS_W; word += 64) next_bus[word+:64] = rand64();
      bus <= next_bus;
      if (rand_below(8) == 0) run <= ~run;
    end
  end

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk),
      .rst_ni     (pad_rst_n),
      .rst_sync_no(rst_n)
  );

  capture_check #(
      .CFG(CFG_FULL)
  ) u_check_full (
      .clk_i     (clk),
      .pad_rst_ni(pad_rst_n),
      .rst_ni    (rst_n),
      .run_i     (run),
      .bus_i     (bus)
  );

  capture_check #(
      .CFG(CFG_SIX)
  ) u_check_six (
      .clk_i     (clk),
      .pad_rst_ni(pad_rst_n),
      .rst_ni    (rst_n),
      .run_i     (run),
      .bus_i     (bus)
  );

  capture_check #(
      .CFG(CFG_ONE)
  ) u_check_one (
      .clk_i     (clk),
      .pad_rst_ni(pad_rst_n),
      .rst_ni    (rst_n),
      .run_i     (run),
      .bus_i     (bus)
  );

  // ---------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------
  longint unsigned presets = 0;
  longint unsigned resets_in_operation = 0;

  // Waits for a rising edge, then a random time clear of both clock edges (the reference
  // and the units would otherwise race with an asynchronous reset edge).
  task automatic wait_off_edge();
    realtime offset;
    @(posedge clk);
    offset = (0.1 + 2.1 * real'(rand_below(1000)) / 1000.0) * 1ns;
    if (offset > 1.1ns && offset < 1.4ns) offset += 0.4ns;
    // verilator lint_off ZERODLY  // the offset is at least 0.1 ns
    #(offset);
    // verilator lint_on ZERODLY
  endtask

  task automatic check_all_now();
    u_check_full.check_now();
    u_check_six.check_now();
    u_check_one.check_now();
  endtask

  // Asserts the pad reset at a random point of a cycle and checks at once that every unit is
  // in reset (asynchronous assertion); releases it after a random time, sometimes shorter
  // than a cycle, again between edges.
  task automatic pulse_reset();
    int unsigned cycles;
    wait_off_edge();
    pad_rst_n = 1'b0;
    #(RESET_SETTLE);
    check_all_now();
    cycles = rand_below(4) == 0 ? 0 : 1 + rand_below(12);
    if (cycles == 0) begin
      // A glitch that ends before the next edge.
      #(0.15ns);
    end else begin
      repeat (cycles - 1) @(posedge clk);
      wait_off_edge();
    end
    pad_rst_n = 1'b1;
  endtask

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Presets the timestamp of every instance, right after a capture edge. The units' own
  // assertion that the timestamp steps by one per period would flag the deposited jump, so
  // assertions are off for the three edges that see it.
  task automatic preset_all(input logic [TS_W-1:0] value);
    do @(negedge clk); while (!u_check_full.after_capture_edge());
    #(0.3ns);
    $assertoff;
    u_check_full.preset_timestamp(value);
    u_check_six.preset_timestamp(value);
    u_check_one.preset_timestamp(value);
    presets++;
    repeat (3) @(posedge clk);
    #(0.3ns);
    $asserton;
  endtask

  // A random preset: fully random, or with the low 16 or 32 bits a few periods below a carry.
  function automatic logic [TS_W-1:0] random_preset();
    logic [TS_W-1:0] value = TS_W'(rand64());
    int unsigned below = 1 + rand_below(6);
    int unsigned kind = rand_below(3);
    unique case (kind)
      0: ;
      1: value[15:0] = 16'(-below);
      default: value[31:0] = 32'(-below);
    endcase
    return value;
  endfunction

  task automatic test_random();
    int unsigned done = 0;
    while (done < RANDOM_CYCLES) begin
      int unsigned chunk = 200 + rand_below(1500);
      int unsigned action;
      run_cycles(chunk);
      done += chunk;
      action = rand_below(4);
      unique case (action)
        0: begin
          pulse_reset();
          resets_in_operation++;
        end
        1: ;
        default: preset_all(random_preset());
      endcase
    end
  endtask

  // The carries of the three 16-bit segments, each reached a few periods before it happens.
  task automatic test_carry();
    logic [TS_W-1:0] points[$];
    points.push_back(48'h0000_0000_FFFD);  // first low carry
    points.push_back(48'h0000_0001_FFFE);  // low carry into a non-zero middle
    points.push_back(48'h0000_FFFF_FFFC);  // carry into the high segment
    points.push_back(48'h7FFF_FFFF_FFFE);
    points.push_back(48'hFFFF_0000_FFFE);  // low carry under a full high segment
    points.push_back(48'hFFFF_FFFE_FFFF);  // low carry one below the middle carry
    points.push_back(48'hFFFF_FFFF_FFFD);  // wrap to zero
    for (int point = 0; point < 24; point++) points.push_back(random_preset());
    // From reset the count starts at zero; the carries come only from the presets.
    run_cycles(400);
    foreach (points[point]) begin
      preset_all(points[point]);
      run_cycles(PERIODS_AFTER_PRESET * cedar_pkg::STAGE_CYCLES + rand_below(4));
    end
  endtask

  task automatic test_reset();
    for (longint unsigned reset = 0; reset < RESET_TEST_RESETS; reset++) begin
      // Sometimes before the first capture edge, sometimes after many periods.
      run_cycles(rand_below(4) == 0 ? rand_below(6) : 1 + rand_below(300));
      pulse_reset();
      resets_in_operation++;
    end
    run_cycles(200);
  endtask

  // ---------------------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------------------
  bit failed = 1'b0;

  function automatic void need(input string what, input longint unsigned count,
                               input longint unsigned minimum);
    if (count < minimum) begin
      $display("FAIL: %s: %0d counted, at least %0d needed", what, count, minimum);
      failed = 1'b1;
    end
  endfunction

  `define CAPTURE_SUMMARY(inst, name, partial) \
    begin \
      $display("%s: %0d cycles, %0d reset cycles, %0d strobes, %0d captures, %0d samples, %0d invalid slots, %0d running sets, %0d releases, %0d resets in operation (%0d after a capture), carries low/mid/wrap %0d/%0d/%0d, %0d errors", \
               name, inst.cycles_checked, inst.reset_cycles_checked, inst.strobes_checked, \
               inst.captures_checked, inst.samples_checked, inst.invalid_slots_checked, \
               inst.running_sets, inst.releases, inst.resets_in_operation, \
               inst.resets_after_capture, inst.low_carries, inst.mid_carries, \
               inst.wraps, inst.errors); \
      if (inst.errors != 0) failed = 1'b1; \
      need({name, " cycles"}, inst.cycles_checked, 1000); \
      need({name, " reset cycles"}, inst.reset_cycles_checked, 1); \
      need({name, " strobes"}, inst.strobes_checked, 100); \
      need({name, " captures"}, inst.captures_checked, 100); \
      need({name, " samples"}, inst.samples_checked, 100); \
      need({name, " running sets"}, inst.running_sets, 10); \
      if (partial) need({name, " invalid slots"}, inst.invalid_slots_checked, 100); \
      if (test_name == "carry") begin \
        need({name, " low carries"}, inst.low_carries, 7); \
        need({name, " middle carries"}, inst.mid_carries, 3); \
        need({name, " wraps"}, inst.wraps, 1); \
      end \
      if (test_name == "reset") begin \
        need({name, " resets in operation"}, inst.resets_in_operation, RESET_TEST_RESETS / 2); \
        need({name, " resets after a capture"}, inst.resets_after_capture, RESET_TEST_RESETS / 4); \
      end \
    end

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state ^= 64'(seed) * 64'h0000_0100_0000_01B3;
    void'(rand64());
    $display("tb_capture: test %s, seed %0d", test_name, seed);
    // Power-up: the flops hold their random initial state until the pad reset falls. The
    // synchronizer may start at zero, in which case the simulated units first see their reset
    // at the next clock edge; the reference checks from the first cycle midpoint.
    #(0.5ns);
    pad_rst_n = 1'b0;
    drive_enable = 1'b1;
    run_cycles(3 + rand_below(5));
    wait_off_edge();
    pad_rst_n = 1'b1;
    unique case (test_name)
      "random": test_random();
      "carry":  test_carry();
      "reset":  test_reset();
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    run_cycles(8);
    `CAPTURE_SUMMARY(u_check_full, "16 channels", 1'b0)
    `CAPTURE_SUMMARY(u_check_six, "6 channels", 1'b1)
    `CAPTURE_SUMMARY(u_check_one, "1 channel", 1'b1)
    $display("%0d timestamp presets, %0d resets in operation, %0d cycles", presets,
             resets_in_operation, cycle_count);
    if (test_name == "random") need("resets in operation", resets_in_operation, 3);
    if (test_name == "random") need("presets", presets, 3);
    if (failed) begin
      $display("TEST FAILED");
      $fatal(1, "tb_capture: %s failed", test_name);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
