// tb_dp: unit test of cedar_channel_dp. Two datapaths run in step: index 0 of a 16-channel
// configuration and index 3 of a 14-channel one (slots 2 and 3 carry no channel, and a short
// long-pulse limit). Plusargs: +test=NAME, +seed=N, +ts_base=N, +watchdog=CYCLES.
module tb_dp;
  timeunit 1ns; timeprecision 1ps;
  import cedar_pkg::*;
  import tb_dp_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned RESET_CYCLES = 5;
  localparam longint unsigned WATCHDOG_DEFAULT = 3_000_000;
  localparam int unsigned SECOND_DP_INDEX = 3;
  localparam logic [4:0] SECOND_CHANNELS = 5'd14;
  localparam logic [15:0] SECOND_LONG_LIMIT = 16'd100;

  function automatic cfg_t second_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.channels = SECOND_CHANNELS;
    cfg.long_pulse_limit = SECOND_LONG_LIMIT;
    return cfg;
  endfunction

  localparam cfg_t CFG_FIRST = CFG_DEFAULT;
  localparam cfg_t CFG_SECOND = second_cfg();

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;
  longint unsigned watchdog_cycles = WATCHDOG_DEFAULT;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > watchdog_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles", cycle_count);
  end

  dp_if first_if (.clk_i(clk));
  dp_if second_if (.clk_i(clk));

  cedar_channel_dp #(
      .CFG(CFG_FIRST),
      .DP_INDEX(0)
  ) u_dp_first (
      .clk_i(clk),
      .rst_ni(first_if.rst_ni),
      .in_valid_i(first_if.in_valid),
      .in_tick_i(first_if.in_tick),
      .in_slot_i(first_if.in_slot),
      .in_sample_i(first_if.in_sample),
      .in_ts_i(first_if.in_ts),
      .in_run_i(first_if.in_run),
      .bank_wr_valid_i(first_if.bank_wr_valid),
      .bank_wr_i(first_if.bank_wr),
      .bank_busy_o(first_if.bank_busy),
      .bank_applied_o(first_if.bank_applied),
      .bank_applied_slot_o(first_if.bank_applied_slot),
      .bank_applied_ts_o(first_if.bank_applied_ts),
      .out_tick_o(first_if.out_tick),
      .out_slot_o(first_if.out_slot),
      .out_valid_o(first_if.out_valid),
      .rec_valid_o(first_if.rec_valid),
      .rec_o(first_if.rec)
  );

  cedar_channel_dp #(
      .CFG(CFG_SECOND),
      .DP_INDEX(SECOND_DP_INDEX)
  ) u_dp_second (
      .clk_i(clk),
      .rst_ni(second_if.rst_ni),
      .in_valid_i(second_if.in_valid),
      .in_tick_i(second_if.in_tick),
      .in_slot_i(second_if.in_slot),
      .in_sample_i(second_if.in_sample),
      .in_ts_i(second_if.in_ts),
      .in_run_i(second_if.in_run),
      .bank_wr_valid_i(second_if.bank_wr_valid),
      .bank_wr_i(second_if.bank_wr),
      .bank_busy_o(second_if.bank_busy),
      .bank_applied_o(second_if.bank_applied),
      .bank_applied_slot_o(second_if.bank_applied_slot),
      .bank_applied_ts_o(second_if.bank_applied_ts),
      .out_tick_o(second_if.out_tick),
      .out_slot_o(second_if.out_slot),
      .out_valid_o(second_if.out_valid),
      .rec_valid_o(second_if.rec_valid),
      .rec_o(second_if.rec)
  );

  // The stage outputs of each datapath, compared sample by sample with the model.
  assign first_if.tap_base_tick = u_dp_first.u_baseline.tick_o;
  assign first_if.tap_base_valid = u_dp_first.u_baseline.valid_o;
  assign first_if.tap_base_slot = u_dp_first.u_baseline.slot_o;
  assign first_if.tap_base_d = u_dp_first.u_baseline.corrected_o;
  assign first_if.tap_sec1_tick = u_dp_first.u_section1.tick_o;
  assign first_if.tap_sec1_valid = u_dp_first.u_section1.valid_o;
  assign first_if.tap_sec1_slot = u_dp_first.u_section1.slot_o;
  assign first_if.tap_sec1_y = u_dp_first.u_section1.filter_out_o;
  assign first_if.tap_sec2_tick = u_dp_first.u_section2.tick_o;
  assign first_if.tap_sec2_valid = u_dp_first.u_section2.valid_o;
  assign first_if.tap_sec2_slot = u_dp_first.u_section2.slot_o;
  assign first_if.tap_sec2_y = u_dp_first.u_section2.filter_out_o;
  assign second_if.tap_base_tick = u_dp_second.u_baseline.tick_o;
  assign second_if.tap_base_valid = u_dp_second.u_baseline.valid_o;
  assign second_if.tap_base_slot = u_dp_second.u_baseline.slot_o;
  assign second_if.tap_base_d = u_dp_second.u_baseline.corrected_o;
  assign second_if.tap_sec1_tick = u_dp_second.u_section1.tick_o;
  assign second_if.tap_sec1_valid = u_dp_second.u_section1.valid_o;
  assign second_if.tap_sec1_slot = u_dp_second.u_section1.slot_o;
  assign second_if.tap_sec1_y = u_dp_second.u_section1.filter_out_o;
  assign second_if.tap_sec2_tick = u_dp_second.u_section2.tick_o;
  assign second_if.tap_sec2_valid = u_dp_second.u_section2.valid_o;
  assign second_if.tap_sec2_slot = u_dp_second.u_section2.slot_o;
  assign second_if.tap_sec2_y = u_dp_second.u_section2.filter_out_o;

  initial begin
    string test_name;
    longint unsigned seed = 1;
    longint unsigned ts_base = 0;
    dp_ctrl ctrl;
    dp_rng rng;
    dp_env first_env;
    dp_env second_env;
    dp_tests tests;

    // A falling reset edge before the first clock edge, as at power-up, so that the
    // asynchronous reset acts whatever the random initial state.
    first_if.rst_ni  = 1'b1;
    second_if.rst_ni = 1'b1;
    #(CLK_PERIOD / 8);
    first_if.rst_ni  = 1'b0;
    second_if.rst_ni = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ts_base=%d", ts_base));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    $display("tb_dp: test %s, seed %0d, timestamp base %0d", test_name, seed, ts_base);

    ctrl = new();
    ctrl.ts_base = ts_base;
    rng = new(seed);
    first_env = new("dp0", first_if, ctrl, rng, 0, int'(CFG_FIRST.channels),
                    int'(CFG_FIRST.long_pulse_limit));
    second_env = new(
        "dp3",
        second_if,
        ctrl,
        rng,
        SECOND_DP_INDEX,
        int'(CFG_SECOND.channels),
        int'(CFG_SECOND.long_pulse_limit)
    );
    tests = new(ctrl, rng, first_if);
    tests.add_env(first_env);
    tests.add_env(second_env);

    fork
      forever @(posedge clk) first_env.on_edge();
      forever @(posedge clk) second_env.on_edge();
    join_none

    repeat (RESET_CYCLES) @(posedge clk);
    first_if.rst_ni  <= 1'b1;
    second_if.rst_ni <= 1'b1;
    tests.run(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
