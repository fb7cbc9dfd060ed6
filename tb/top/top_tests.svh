// top_tests: the top-level tests, selected with +test=<name>. Each prints its measured figures
// next to the specification's target and ends with TEST PASSED; any mismatch ends it with
// $fatal.
class top_tests;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned IDLE_CHECK_CYCLES = 3000;
  // full_rate's long pulse: its flat top, the periods it lasts beyond long_pulse_limit, and
  // the quiet window of the other channels of its datapath around the long-pulse record.
  localparam int LONG_PULSE_CHANNEL = 0;
  localparam int LONG_PULSE_HEIGHT = 3000;
  localparam int LONG_PULSE_RISE = 3;
  localparam int LONG_PULSE_EXTRA = 200;
  localparam int LONG_PULSE_GUARD = 4000;
  localparam int LONG_PULSE_SHIFT = 15;
  localparam longint unsigned LONG_HUSH_BEFORE = 100;
  localparam longint unsigned LONG_HUSH_AFTER = 30;

  cedar_pkg::cfg_t cfg;
  top_env env;
  top_payload pc;
  top_scoreboard sb;
  top_pulse_source source;
  top_rng rng;
  string name;
  longint unsigned seed;

  function new(cedar_pkg::cfg_t cfg, virtual top_pins_if pins, virtual cedar_mem_if mem,
               virtual cedar_spi_if spi_pins);
    this.cfg = cfg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "echo";
    if (name.len() > 4 && name.substr(0, 3) == "top_") name = name.substr(4, name.len() - 1);
    env = new(cfg, pins, mem, spi_pins, seed);
    pc = env.pc;
    sb = env.sb;
    source = env.source;
    rng = new(seed * 7 + 6);
  endfunction

  function void fail(string msg);
    $fatal(1, "%s: %s", name, msg);
  endfunction

  function void expect_status(top_reply reply, cedar_pkg::status_e status);
    if (reply.status != status)
      fail($sformatf(
           "command 0x%08h: status 0x%02h, expected %s",
           reply.mailbox[0],
           reply.status,
           status.name()
           ));
  endfunction

  static function bit [31:0] chan_cfg_word(bit enable, bit negative, int shift, int guard,
                                           int holdoff);
    cedar_pkg::chan_cfg_t word;
    word = '0;
    word.enable = enable;
    word.negative = negative;
    word.shift = 4'(shift);
    word.guard = 14'(guard);
    word.holdoff = 8'(holdoff);
    return word;
  endfunction

  // Each channel's pulse polarity, baseline and the matching channel configuration. The
  // baseline tracker seeds from the first sample after reset and takes a new DC level beyond
  // its guard only after long_pulse_limit samples, so the chip is reset here instead.
  task setup_channels(int unsigned negative_mask, int noise, int amp_low, int amp_high);
    top_reply reply;
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      bit negative = negative_mask[ch];
      source.negative[ch] = negative;
      source.baseline[ch] = negative ? rng.range(11000, 15500) : rng.range(300, 4000);
      source.noise[ch] = noise;
      source.amp_min[ch] = amp_low;
      source.amp_max[ch] = amp_high;
    end
    env.reset_chip(rng.range(4, 12));
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      if (negative_mask[ch]) begin
        pc.chan_cfg_cmd(ch, chan_cfg_word(1'b1, 1'b1, 6, 64, 32), reply);
        expect_status(reply, cedar_pkg::ST_OK);
      end
    end
  endtask

  // The record-rate tests are sized for the default merge FIFOs; shallower ones drop records
  // at the merge under bursts, as the specification allows (record merge, drops).
  function bit shallow_merge();
    return cfg.merge_fifo_depth < cedar_pkg::CFG_DEFAULT.merge_fifo_depth;
  endfunction

  task run_on();
    top_reply reply;
    pc.run_cmd(reply);
    expect_status(reply, cedar_pkg::ST_OK);
  endtask

  task stop_off();
    top_reply reply;
    pc.stop_cmd(reply);
    expect_status(reply, cedar_pkg::ST_OK);
  endtask

  task run();
    env.start();
    env.grant_always();
    env.reset_chip(rng.range(4, 12));
    if (shallow_merge()) begin
      sb.drops_allowed = 1'b1;
      sb.loose_gaps = 1'b1;
    end
    $display("%s: seed %0d, channels %0d, sclk_div %0d, ring %0d blocks, staging %0d records",
             name, seed, cfg.channels, cfg.sclk_div, cfg.ring_blocks, cfg.staging_depth);
    case (name)
      "echo": test_echo();
      "stream": test_stream();
      "full_rate": test_full_rate();
      "simultaneous": test_simultaneous();
      "coef_mid_pulse": test_coef_mid_pulse();
      "spi_rw": test_spi_rw();
      "refused": test_refused();
      "bad_command": test_bad_command();
      "grant_withheld": test_grant_withheld();
      "ring_full": test_ring_full();
      "reset_op": test_reset_op();
      "random_init": test_random_init();
      "random_mix": test_random_mix();
      "ts_carry": test_ts_carry();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
    $display("TEST PASSED");
  endtask

  // --- echo --------------------------------------------------------------------------------
  task test_echo();
    env.watchdog_limit = 200_000;
    for (int round = 0; round < 40; round++) begin
      bit [31:0] args[$];
      int count = round < 16 ? round : rng.range(0, cedar_pkg::MAX_ARGS);
      for (int index = 0; index < count; index++) args.push_back(rng.next32());
      if (round % 8 == 7) env.grant_random(50, 6, 1, 4);
      else if (round % 8 == 0) env.grant_always();
      pc.echo(args);
    end
    env.grant_always();
    env.finish(name);
    $display("echo: %0d echo commands, reply latency mean %0d max %0d cycles (no target)",
             pc.latency_count[cedar_pkg::OP_ECHO],
             pc.latency_sum[cedar_pkg::OP_ECHO] / pc.latency_count[cedar_pkg::OP_ECHO],
             pc.latency_max[cedar_pkg::OP_ECHO]);
  endtask

  // --- stream ------------------------------------------------------------------------------
  task test_stream();
    top_reply reply;
    int unsigned blocks_before;
    env.watchdog_limit = 200_000;
    // A bounded stream with grant always high: one word per cycle for each whole block.
    pc.stream_cmd(3, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.wait_blocks(3, 20_000);
    env.wait_cycles(5000);
    if (env.consumer.exposed != 3)
      fail($sformatf("stream of 3 blocks exposed %0d", env.consumer.exposed));
    for (int index = 0; index < 3; index++) begin
      if (env.block_check.span_cycles[index] != top_block_checker::block_issue_words())
        fail($sformatf(
             "stream block %0d took %0d cycles for %0d words, target one per cycle",
             index,
             env.block_check.span_cycles[index],
             top_block_checker::block_issue_words()
             ));
    end
    pc.status_cmd(reply);
    if (reply.words[9][cedar_pkg::STATE_STREAMING])
      fail("streaming bit still set after the last block");
    // Until stop, then stop in the middle of a block.
    pc.stream_cmd(0, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.wait_blocks(8, 30_000);
    env.wait_cycles(rng.range(100, 900));
    stop_off();
    blocks_before = env.consumer.exposed;
    env.wait_cycles(5000);
    if (env.consumer.exposed != blocks_before)
      fail($sformatf("%0d blocks exposed after the stop reply", env.consumer.exposed - blocks_before
           ));
    // A stream under random grant withholding and read latency.
    env.grant_random(40, 12, 1, 6);
    pc.stream_cmd(4, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.wait_blocks(blocks_before + 4, 60_000);
    env.wait_cycles(3000);
    env.grant_always();
    env.finish(name);
    $display(
        "stream: %0d stream blocks checked; first 3 blocks %0d/%0d/%0d cycles for %0d words (target %0d: one word per cycle)",
        sb.stream_blocks, env.block_check.span_cycles[0], env.block_check.span_cycles[1],
        env.block_check.span_cycles[2], top_block_checker::block_issue_words(),
        top_block_checker::block_issue_words());
  endtask

  // --- full rate ---------------------------------------------------------------------------
  task test_full_rate();
    top_reply status_before;
    top_reply after;
    top_reply run_reply;
    top_reply stop_reply;
    longint unsigned periods;
    longint unsigned delta;
    longint unsigned delta_lo;
    longint unsigned delta_hi;
    longint unsigned long_start;
    longint unsigned long_due;
    int long_dp_first;
    int long_dp_last;
    int unsigned run_periods = 6000;
    void'($value$plusargs("periods=%d", run_periods));
    env.watchdog_limit = 4 * run_periods + 120_000;
    setup_channels(16'hA55A, 3, 400, 9000);
    // Fast sections and a higher threshold, so that pulses close together stay apart.
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      top_reply reply;
      pc.coef_cmd(ch, 32'hC000, 32'hB000, 32'd250, reply);
      expect_status(reply, cedar_pkg::ST_OK);
    end
    begin
      top_reply reply;
      pc.chan_cfg_cmd(LONG_PULSE_CHANNEL, chan_cfg_word(
                      1'b1, 1'b0, LONG_PULSE_SHIFT, LONG_PULSE_GUARD, 32), reply);
      expect_status(reply, cedar_pkg::ST_OK);
    end
    // Two channels reach the rails: over-range codes in their records.
    source.amp_max[3] = 16000;
    source.amp_max[12] = 16000;
    source.rail_rate = 20;
    // Short pulses close together: about one pulse every 12 periods on each channel, so the
    // record path carries about one record per period, half the writer's word rate.
    source.rise_max = 3;
    source.fall_min = 2;
    source.fall_max = 5;
    source.gap_min = 2;
    source.set_rate_all(20000);
    env.wait_periods(300);
    pc.status_cmd(status_before);
    pc.run_cmd(run_reply);
    expect_status(run_reply, cedar_pkg::ST_OK);
    // One pulse longer than long_pulse_limit: a record with the long-pulse flag, none for
    // its tail. Its channel is positive-going, so the pulse stays inside the code range. A
    // deviation beyond the guard for long_pulse_limit samples would re-seed the baseline and
    // let the filtered value fall back before the detector counts long_pulse_limit samples,
    // so the channel's guard lies above the flat top plus noise: the tracker never freezes
    // or re-seeds on it and only creeps towards it with the slowest shift (at most an eighth
    // of the height over the default limit), leaving the filtered value about ten times the
    // threshold. A lone rail code would end the pulse early. The merge FIFOs of the shallow
    // configuration drop under bursts of one datapath, so the other channels of the pulse's
    // datapath start no pulse around the long-pulse record and its FIFO is empty when it
    // arrives.
    source.rail_off[LONG_PULSE_CHANNEL] = 1'b1;
    long_start = sb.captures + 100;
    long_due = long_start + longint'(cfg.long_pulse_limit);
    long_dp_first = LONG_PULSE_CHANNEL - LONG_PULSE_CHANNEL % cedar_pkg::SLOTS_PER_DP;
    long_dp_last = long_dp_first + cedar_pkg::SLOTS_PER_DP - 1;
    if (long_dp_last >= int'(cfg.channels)) long_dp_last = int'(cfg.channels) - 1;
    for (int ch = long_dp_first; ch <= long_dp_last; ch++) begin
      if (ch == LONG_PULSE_CHANNEL) continue;
      source.hush_from[ch]  = long_due - LONG_HUSH_BEFORE;
      source.hush_until[ch] = long_due + LONG_HUSH_AFTER;
    end
    source.add_pulse(long_start, LONG_PULSE_CHANNEL, LONG_PULSE_HEIGHT, LONG_PULSE_RISE,
                     int'(cfg.long_pulse_limit) + LONG_PULSE_EXTRA, top_pulse_source::SHAPE_FLAT);
    env.wait_periods(run_periods);
    pc.stop_cmd(stop_reply);
    expect_status(stop_reply, cedar_pkg::ST_OK);
    pc.status_cmd(after);
    source.set_rate_all(0);
    env.finish(name);
    periods = stop_reply.reply_ts() - run_reply.reply_ts();
    delta = {after.words[2][15:0], after.words[1]} -
        {status_before.words[2][15:0], status_before.words[1]};
    delta_lo = longint'(cfg.channels) * (after.ts_doorbell - status_before.ts_irq -
                                         top_payload::DRAIN_PERIODS);
    delta_hi = longint'(cfg.channels) * (after.ts_irq - status_before.ts_doorbell +
                                         top_payload::DRAIN_PERIODS);
    $display(
        "full_rate: run from period %0d to %0d: %0d periods, samples in %0d (channels x periods), records %0d, dropped %0d (target 0 with the default merge FIFOs)",
        run_reply.reply_ts(), stop_reply.reply_ts(), periods, cfg.channels * periods,
        sb.records_emitted, sb.records_dropped);
    $display(
        "full_rate: samples processed between the two status replies %0d, channels x periods between them within [%0d, %0d] (target: equal, zero dropped samples)",
        delta, delta_lo, delta_hi);
    $display(
        "full_rate: records bit-exact with the C model: %0d of %0d (target all); max records in one period %0d; over-range %0d, long pulse %0d",
        sb.records_matched, sb.records_emitted, sb.max_records_per_period, sb.over_range_records,
        sb.long_records);
    $display(
        "full_rate: long pulse from period %0d (long_pulse_limit %0d): the model emitted %0d long-pulse records, the last in period %0d (quiet window of its datapath %0d..%0d)",
        long_start, cfg.long_pulse_limit, sb.model_long_records, sb.model_long_emit_ts,
        long_due - LONG_HUSH_BEFORE, long_due + LONG_HUSH_AFTER - 1);
    if (sb.model_long_records == 0)
      fail("the model emitted no long-pulse record: the stimulus did not reach the limit");
    if (sb.model_long_emit_ts < long_due - LONG_HUSH_BEFORE ||
        sb.model_long_emit_ts >= long_due + LONG_HUSH_AFTER)
      fail("the long-pulse record fell outside the quiet window of its datapath");
    if (sb.over_range_records == 0 || sb.long_records == 0)
      fail("no over-range or no long-pulse record: the stimulus did not reach them");
    if (!shallow_merge() && (sb.records_dropped != 0 || sb.records_matched != sb.records_emitted))
      fail("records dropped at full rate with grant always high");
    if (delta < delta_lo || delta > delta_hi) fail("samples processed outside channels x periods");
    if (sb.records_emitted < 1000) fail("too few records to measure the full-rate target");
  endtask

  // --- simultaneous pulses -----------------------------------------------------------------
  task test_simultaneous();
    int unsigned rounds = 30;
    env.watchdog_limit = 400_000;
    // No noise: equal pulses on channels with different baselines then give equal filter
    // outputs, so their records fall due in the same period.
    setup_channels(16'h00F0, 0, 100, 100);
    source.set_rate_all(0);
    env.wait_periods(200);
    run_on();
    for (int round = 0; round < int'(rounds); round++) begin
      longint unsigned start = sb.captures + 20;
      bit all_channels = round % 6 >= 3;
      int first = all_channels ? 0 : 4;
      int last = all_channels ? int'(cfg.channels) - 1 : 7;
      // Below the rails for every baseline, so that equal pulses stay equal.
      int amp = rng.range(1500, 9000);
      int rise = rng.range(1, 5);
      int fall = rng.range(4, 20);
      for (int ch = first; ch <= last; ch++) begin
        // Equal pulses in some rounds, different heights and shapes in the others.
        if (round % 2 == 0) source.add_pulse(start, ch, amp, rise, fall);
        else
          source.add_pulse(
              start, ch, rng.range(1500, 14000), rng.range(1, 5), rng.range(4, 20), rng.range(0, 1
              ) ? top_pulse_source::SHAPE_EXPONENTIAL : top_pulse_source::SHAPE_TRIANGLE);
      end
      env.wait_periods(150);
    end
    stop_off();
    env.finish(name);
    $display(
        "simultaneous: %0d rounds, records %0d bit-exact and in emission order, max records in one period %0d (%0d expected), dropped %0d (target 0)",
        rounds, sb.records_matched, sb.max_records_per_period, cfg.channels, sb.records_dropped);
    if (sb.max_records_per_period < cfg.channels)
      fail($sformatf("no period had %0d simultaneous records", cfg.channels));
    // Rounds are far apart, so each round's burst meets empty merge FIFOs: at every legal
    // depth one record on every channel in one period passes without a drop (record rate).
    if (sb.records_matched < 4 * rounds) fail("fewer records than four per round");
    if (sb.records_dropped != 0) fail("records dropped under simultaneous pulses");
    if (sb.records_matched != sb.records_emitted) fail("records missing");
  endtask

  // --- coefficient change in the middle of a pulse -----------------------------------------
  task test_coef_mid_pulse();
    top_reply reply;
    int unsigned switches_inside = 0;
    int unsigned rounds = 16;
    env.watchdog_limit = 500_000;
    setup_channels(16'h0400, 1, 100, 100);
    source.set_rate_all(0);
    env.wait_periods(200);
    run_on();
    for (int round = 0; round < int'(rounds); round++) begin
      int ch = (round % 2 == 0) ? 5 : 10;
      int neighbour = (round % 2 == 0) ? 6 : 9;
      longint unsigned start = sb.captures + 6;
      int length = 70;
      int offset = rng.range(2, 40);
      source.add_pulse(
          start, ch, rng.range(2000, 9000), 6, length - 6,
          round % 4 < 2 ? top_pulse_source::SHAPE_FLAT : top_pulse_source::SHAPE_EXPONENTIAL);
      source.add_pulse(start + 3, neighbour, rng.range(2000, 9000), 4, 30);
      env.wait_periods(6 + offset);
      case (round % 4)
        0, 1:
        pc.coef_cmd(ch, rng.range(16'h0800, 16'hF000), rng.range(16'h0800, 16'hF000), rng.range(
                    40, 600), reply);
        2:
        pc.chan_cfg_cmd(ch, chan_cfg_word(
                        1'b1, ch == 10, rng.range(0, 12), rng.range(8, 400), rng.range(0, 255)),
                        reply);
        default: begin
          // Two writes to the same channel back to back: the second waits for the first.
          pc.coef_cmd(ch, rng.range(16'h0800, 16'hF000), rng.range(16'h0800, 16'hF000), rng.range(
                      40, 600), reply);
          pc.coef_cmd(ch, rng.range(16'h0800, 16'hF000), rng.range(16'h0800, 16'hF000), rng.range(
                      40, 600), reply);
        end
      endcase
      expect_status(reply, cedar_pkg::ST_OK);
      if (reply.reply_ts() > start && reply.reply_ts() < start + length) switches_inside++;
      env.wait_periods(length + 80);
    end
    // Disabling a channel in the middle of its pulse suppresses that pulse's record.
    begin
      longint unsigned start = sb.captures + 6;
      source.add_pulse(start, 5, 6000, 6, 60, top_pulse_source::SHAPE_FLAT);
      env.wait_periods(20);
      pc.chan_cfg_cmd(5, chan_cfg_word(1'b0, 1'b0, 6, 64, 32), reply);
      expect_status(reply, cedar_pkg::ST_OK);
      env.wait_periods(150);
    end
    stop_off();
    env.finish(name);
    $display(
        "coef_mid_pulse: %0d of %0d switches inside a pulse (target all); switching period at most %0d periods after the doorbell and %0d before the reply; records %0d bit-exact",
        switches_inside, rounds, pc.apply_delay_max, pc.apply_to_irq_max, sb.records_matched);
    if (switches_inside != rounds) fail("a switch fell outside its pulse: the test did not test");
  endtask

  // --- SPI ---------------------------------------------------------------------------------
  task test_spi_rw();
    top_reply reply;
    byte unsigned presels[3];
    env.watchdog_limit = 400_000;
    presels[0] = cfg.presel_adc;
    presels[1] = cfg.presel_clk;
    presels[2] = cfg.presel_dac;
    for (int part = 0; part < 3; part++) begin
      bit [7:0] written[int];
      cedar_spi_part_model model = env.spi.part_for(presels[part]);
      for (int index = 0; index < 3; index++) begin
        int reg_addr = rng.range(0, 127);
        bit [7:0] data = 8'(rng.next32());
        pc.spi_cmd(presels[part], 1'b0, 7'(reg_addr), data, reply);
        expect_status(reply, cedar_pkg::ST_OK);
        written[reg_addr] = data;
      end
      foreach (written[reg_addr]) begin
        pc.spi_cmd(presels[part], 1'b1, 7'(reg_addr), 8'(rng.next32()), reply);
        expect_status(reply, cedar_pkg::ST_OK);
        if (reply.words[1] != {24'h0, written[reg_addr]})
          fail($sformatf(
               "spi read of part %0d register 0x%02h: 0x%08h, written 0x%02h",
               part,
               reg_addr,
               reply.words[1],
               written[reg_addr]
               ));
      end
      for (int index = 0; index < 2; index++) begin
        int reg_addr = rng.range(0, 127);
        bit [7:0] want = written.exists(reg_addr) ? written[reg_addr] : model.reset_value(reg_addr);
        pc.spi_cmd(presels[part], 1'b1, 7'(reg_addr), 8'h00, reply);
        expect_status(reply, cedar_pkg::ST_OK);
        if (reply.words[1] != {24'h0, want})
          fail($sformatf(
               "spi read of part %0d register 0x%02h: 0x%08h, expected 0x%02h",
               part,
               reg_addr,
               reply.words[1],
               want
               ));
      end
    end
    env.finish(name);
    $display(
        "spi_rw: %0d frames checked (write and read with turnaround to each part); SCLK period %0d cycles = %0d.%0d MHz (target clk / sclk_div = %0d cycles, %0d.%0d MHz; 4 MHz by default); spi reply latency max %0d cycles",
        pc.spi_frames_checked, pc.sclk_period, 400 / pc.sclk_period, (4000 / pc.sclk_period) % 10,
        cfg.sclk_div, 400 / cfg.sclk_div, (4000 / cfg.sclk_div) % 10,
        pc.latency_max[cedar_pkg::OP_SPI]);
    if (pc.sclk_period != cfg.sclk_div) fail("SCLK period differs from sclk_div");
  endtask

  // --- refusals ----------------------------------------------------------------------------
  task test_refused();
    top_reply reply;
    bit [7:0] candidates[$] = '{8'h00, 8'h81, 8'h83, 8'h86, 8'hFF, 8'h04, 8'h05, 8'h80, 8'h84};
    bit [7:0] bad_presel[$];
    bit [31:0] bad_channels[$] = '{32'd16, 32'd17, 32'h0001_0003, 32'hFFFF_FFFF};
    longint unsigned activity_before = pc.spi_activity;
    env.watchdog_limit = 300_000;
    foreach (candidates[index]) begin
      if (candidates[index] != cfg.presel_adc && candidates[index] != cfg.presel_clk &&
          candidates[index] != cfg.presel_dac)
        bad_presel.push_back(candidates[index]);
    end
    // The first channel past the last one, and for fewer than 16 channels a slot of the last
    // datapath that carries no channel.
    bad_channels.push_back(32'(cfg.channels));
    for (int index = 0; index < 5; index++) begin
      bit [7:0] value = 8'(rng.next32());
      if (value != cfg.presel_adc && value != cfg.presel_clk && value != cfg.presel_dac)
        bad_presel.push_back(value);
    end
    foreach (bad_presel[index]) begin
      pc.spi_cmd(bad_presel[index], index % 2 == 0, 7'(rng.range(0, 127)), 8'(rng.next32()), reply);
      expect_status(reply, cedar_pkg::ST_REFUSED_DEVICE);
    end
    if (pc.spi_activity != activity_before) fail("SPI pins moved for a refused byte");
    pc.spi_cmd(cfg.presel_clk, 1'b1, 7'h11, 8'h00, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    // Channels at or beyond CFG.channels, the whole word compared.
    foreach (bad_channels[index]) begin
      pc.coef_cmd(bad_channels[index], 16'h1000, 16'h1000, 200, reply);
      expect_status(reply, cedar_pkg::ST_REFUSED_CHANNEL);
      pc.chan_cfg_cmd(bad_channels[index], chan_cfg_word(1'b1, 1'b0, 4, 64, 32), reply);
      expect_status(reply, cedar_pkg::ST_REFUSED_CHANNEL);
    end
    // Run and stream exclude each other.
    pc.stream_cmd(0, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.wait_cycles(500);
    pc.stream_cmd(1, reply);
    expect_status(reply, cedar_pkg::ST_REFUSED_BUSY);
    pc.run_cmd(reply);
    expect_status(reply, cedar_pkg::ST_REFUSED_BUSY);
    stop_off();
    run_on();
    pc.stream_cmd(2, reply);
    expect_status(reply, cedar_pkg::ST_REFUSED_BUSY);
    stop_off();
    env.finish(name);
    $display(
        "refused: %0d refused preselection bytes with no SPI pin activity, %0d commands refused in all (statuses: device %0d, channel %0d, busy %0d)",
        bad_presel.size(),
        pc.per_status[cedar_pkg::ST_REFUSED_DEVICE] + pc.per_status[cedar_pkg::ST_REFUSED_CHANNEL] + pc.per_status[cedar_pkg::ST_REFUSED_BUSY],
        pc.per_status[cedar_pkg::ST_REFUSED_DEVICE], pc.per_status[cedar_pkg::ST_REFUSED_CHANNEL],
        pc.per_status[cedar_pkg::ST_REFUSED_BUSY]);
  endtask

  // --- bad commands and recovery -----------------------------------------------------------
  task send_and_recover(bit [31:0] word, int unsigned args, cedar_pkg::status_e status);
    top_reply reply;
    bit [31:0] arg_words[$];
    bit [31:0] echo_words[$];
    for (int index = 0; index < int'(args) && index < int'(cedar_pkg::MAX_ARGS); index++)
      arg_words.push_back(rng.next32());
    pc.send(word, arg_words, reply);
    expect_status(reply, status);
    echo_words.push_back(rng.next32());
    echo_words.push_back(rng.next32());
    pc.command(cedar_pkg::OP_ECHO, echo_words, reply);
    expect_status(reply, cedar_pkg::ST_OK);
  endtask

  function bit [31:0] raw_word(bit [7:0] sync, bit [7:0] args, bit [7:0] opcode);
    pc.tag++;
    return {sync, pc.tag, args, opcode};
  endfunction

  task test_bad_command();
    top_reply reply;
    top_reply first;
    top_reply held;
    bit [31:0] words[$];
    bit [7:0] unknown[$] = '{8'h00, 8'h09, 8'h10, 8'h7F, 8'h80, 8'hFF};
    bit [7:0] syncs[$] = '{8'h00, 8'h5A, 8'hA4, 8'hFF};
    int counts[$] = '{0, 2};
    env.watchdog_limit = 400_000;
    foreach (unknown[index])
      send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 0, unknown[index]), 0,
                       cedar_pkg::ST_ERR_OPCODE);
    foreach (syncs[index]) begin
      send_and_recover(raw_word(syncs[index], 0, cedar_pkg::OP_STATUS), 0, cedar_pkg::ST_ERR_SYNC);
    end
    // Validation order: sync before length before opcode before argument count.
    send_and_recover(raw_word(8'h5A, 8'd40, 8'h33), 0, cedar_pkg::ST_ERR_SYNC);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd16, cedar_pkg::OP_ECHO), 15,
                     cedar_pkg::ST_ERR_LENGTH);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd255, cedar_pkg::OP_RUN), 15,
                     cedar_pkg::ST_ERR_LENGTH);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd17, 8'h42), 15, cedar_pkg::ST_ERR_LENGTH);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd3, 8'h42), 3, cedar_pkg::ST_ERR_OPCODE);
    foreach (counts[index]) begin
      send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'(counts[index]), cedar_pkg::OP_STREAM),
                       counts[index], cedar_pkg::ST_ERR_ARGS);
      send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'(counts[index]), cedar_pkg::OP_SPI),
                       counts[index], cedar_pkg::ST_ERR_ARGS);
    end
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd3, cedar_pkg::OP_COEF), 3,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd5, cedar_pkg::OP_COEF), 5,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd1, cedar_pkg::OP_RUN), 1,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd1, cedar_pkg::OP_STOP), 1,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd2, cedar_pkg::OP_STATUS), 2,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd1, cedar_pkg::OP_CHAN_CFG), 1,
                     cedar_pkg::ST_ERR_ARGS);
    send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 8'd15, cedar_pkg::OP_CHAN_CFG), 15,
                     cedar_pkg::ST_ERR_ARGS);
    // Doorbell during execution: held one deep; a further edge is an overrun.
    words.push_back({8'h00, cfg.presel_dac, 1'b0, 7'h21, 8'h5C});
    first = pc.prepare(pc.command_word(cedar_pkg::OP_SPI, 1), words);
    sb.hold();
    pc.mark_doorbell(first);
    pc.ring_doorbell(1'b1);
    // The next two doorbells come while the SPI frame is on the pins, whatever SCLK is.
    begin
      int unsigned waited = 0;
      while (env.spi_pins.cs_n !== 1'b0) begin
        env.wait_cycles(1);
        if (++waited > 10_000) fail("the SPI command never started its frame");
      end
    end
    words.delete();
    words.push_back(32'h0123_4567);
    words.push_back(32'h89AB_CDEF);
    words.push_back(32'h0000_0001);
    held = pc.prepare(pc.command_word(cedar_pkg::OP_ECHO, 3), words);
    pc.ring_doorbell(1'b1);
    pc.ring_doorbell(1'b0);
    if (env.spi_pins.cs_n !== 1'b0)
      fail("the SPI frame ended before the held and overrun doorbells");
    cedar_cmd_dpi_count(5, 1);
    pc.wait_reply(first);
    pc.check_reply(first, 1'b0);
    expect_status(first, cedar_pkg::ST_OK);
    pc.mark_doorbell(held);
    pc.wait_reply(held);
    pc.check_reply(held, 1'b0);
    expect_status(held, cedar_pkg::ST_OK);
    sb.release_hold();
    // A read response with no read outstanding: counted, sticky state bit.
    env.wait_cycles(100);
    env.inject_stray();
    cedar_cmd_dpi_count(6, 1);
    env.wait_cycles(100);
    pc.status_cmd(reply);
    if (reply.words[8] != 1 || !reply.words[9][cedar_pkg::STATE_PROTOCOL_ERROR])
      fail($sformatf(
           "stray rvalid: protocol errors %0d, state 0x%0h", reply.words[8], reply.words[9]));
    env.finish(name);
    $display(
        "bad_command: %0d error replies, each followed by a good command; overruns %0d (1 expected), protocol errors %0d (1 expected)",
        pc.per_status[cedar_pkg::ST_ERR_OPCODE] + pc.per_status[cedar_pkg::ST_ERR_SYNC] + pc.per_status[cedar_pkg::ST_ERR_LENGTH] + pc.per_status[cedar_pkg::ST_ERR_ARGS],
        reply.words[7], reply.words[8]);
  endtask

  // --- grant withheld until staging fills --------------------------------------------------
  task test_grant_withheld();
    top_reply reply;
    longint unsigned withheld_from;
    env.watchdog_limit = 800_000;
    sb.drops_allowed   = 1'b1;
    setup_channels(16'h0F0F, 2, 200, 6000);
    source.set_rate_all(4000);
    source.fall_max = 8;
    // Shallow merge FIFOs drop under bursts of one datapath; with one pulsing channel per
    // datapath every drop is a staging-full drop, which this test measures.
    // Those channels get short, dense pulses and fast sections, as in full_rate.
    if (shallow_merge()) begin
      source.rise_max = 3;
      source.fall_min = 2;
      source.fall_max = 5;
      source.gap_min  = 2;
      for (int ch = 0; ch < int'(cfg.channels); ch++) begin
        source.rate[ch] = ch % 4 == 0 ? 20000 : 0;
        source.amp_min[ch] = 400;
        if (ch % 4 == 0) begin
          pc.coef_cmd(ch, 32'hC000, 32'hB000, 32'd250, reply);
          expect_status(reply, cedar_pkg::ST_OK);
        end
      end
    end
    env.wait_periods(200);
    run_on();
    env.wait_periods(600);
    // Grant held low: staging fills, then whole records drop.
    sb.mark_cycle = env.sram.cycle;
    sb.mark_set = 1'b1;
    withheld_from = env.sram.withheld_cycles;
    env.sram.withhold_until = 1'b1;
    env.wait_periods(1500);
    env.sram.withhold_until = 1'b0;
    env.wait_periods(2000);
    env.sram.withhold_until = 1'b1;
    env.wait_periods(400);
    env.sram.withhold_until = 1'b0;
    env.wait_periods(1500);
    // Random withholding and read latency with the chip running.
    env.grant_random(40, 30, 1, 8);
    env.wait_periods(3000);
    pc.status_cmd(reply);
    env.wait_periods(1000);
    stop_off();
    env.grant_always();
    env.finish(name);
    $display(
        "grant_withheld: records held in the chip when grant withholding first dropped one: %0d (target: staging depth %0d, plus at most the writer's record)",
        sb.accepted_after_mark, cfg.staging_depth);
    $display(
        "grant_withheld: dropped %0d whole records (status agrees), gap-flagged records %0d, blocks with the drop flag %0d, longest drop run %0d",
        sb.records_dropped, sb.gap_records, sb.drop_flag_blocks, sb.max_drop_run);
    if (sb.records_dropped == 0 || sb.gap_records == 0 || sb.drop_flag_blocks == 0)
      fail("grant withheld did not produce drops, gap flags and header drop counts");
    // Drops begin once staging holds staging_depth records; besides staging only the writer
    // holds records (the one whose words wait for grant, and at most one taken after it).
    if (sb.accepted_after_mark < cfg.staging_depth ||
        sb.accepted_after_mark > cfg.staging_depth + 2)
      fail($sformatf(
           "%0d records held when the first record dropped, staging holds %0d",
           sb.accepted_after_mark,
           cfg.staging_depth
           ));
  endtask

  // --- ring full with a slow consumer ------------------------------------------------------
  task test_ring_full();
    top_reply reply;
    int unsigned polls_before;
    int unsigned min_gap = 0;
    int unsigned max_gap = 0;
    int unsigned gaps = 0;
    env.watchdog_limit = 900_000;
    sb.drops_allowed   = 1'b1;
    setup_channels(16'h3C3C, 2, 200, 6000);
    source.set_rate_all(9000);
    source.fall_max = 6;
    source.gap_min = 2;
    env.consumer.hold = 1'b1;
    env.wait_periods(200);
    run_on();
    env.wait_blocks(cfg.ring_blocks, 200_000);
    polls_before = env.consumer.consumer_reads.size();
    env.wait_periods(3000);
    pc.status_cmd(reply);
    if (!reply.words[9][cedar_pkg::STATE_RING_FULL]) fail("ring-full state bit not set");
    for (int index = polls_before + 1; index < env.consumer.consumer_reads.size(); index++) begin
      int unsigned gap = int'(env.consumer.consumer_reads[index] -
                             env.consumer.consumer_reads[index-1]);
      if (gaps == 0 || gap < min_gap) min_gap = gap;
      if (gap > max_gap) max_gap = gap;
      gaps++;
    end
    if (gaps < 10) fail($sformatf("only %0d consumer-index polls while the ring was full", gaps));
    if (min_gap < cfg.poll_interval || max_gap > cfg.poll_interval + 16)
      fail($sformatf(
           "consumer-index polls every %0d..%0d cycles, poll_interval %0d",
           min_gap,
           max_gap,
           cfg.poll_interval
           ));
    if (env.consumer.exposed != cfg.ring_blocks) fail("a block was exposed with the ring full");
    // A slow consumer, then a fast one.
    env.consumer.delay_min = 3000;
    env.consumer.delay_max = 8000;
    env.consumer.hold = 1'b0;
    env.wait_periods(8000);
    env.consumer.delay_min = 0;
    env.consumer.delay_max = 64;
    env.wait_periods(2000);
    stop_off();
    env.finish(name);
    $display(
        "ring_full: ring of %0d blocks filled, %0d consumer-index polls %0d..%0d cycles apart (poll_interval %0d), dropped %0d records only with staging full, blocks %0d",
        cfg.ring_blocks, gaps + 1, min_gap, max_gap, cfg.poll_interval, sb.records_dropped,
        sb.blocks_checked);
    if (sb.records_dropped == 0) fail("ring full did not lead to staging drops");
  endtask

  // --- reset in operation ------------------------------------------------------------------
  task test_reset_op();
    top_reply reply;
    bit [31:0] args[$];
    bit spi_done;
    int unsigned resets_before;
    env.watchdog_limit = 600_000;
    setup_channels(16'h0000, 2, 200, 5000);
    resets_before = env.resets;
    source.set_rate_all(5000);
    env.wait_periods(200);
    // Reset while running with blocks being written.
    run_on();
    env.wait_blocks(2, 100_000);
    env.wait_cycles(rng.range(1, 600));
    env.reset_chip(rng.range(3, 20));
    args.push_back(32'hCAFE_F00D);
    pc.echo(args);
    pc.status_cmd(reply);
    if (reply.words[3] != 0 || reply.words[5] != 0 || reply.words[9] != 0)
      fail("status counters not reset");
    env.wait_periods(100);
    run_on();
    env.wait_blocks(2, 100_000);
    stop_off();
    // Reset in the middle of a SPI frame: pins back to idle, the next frame works.
    spi_done = 1'b0;
    fork
      begin
        top_reply lost;
        pc.spi_cmd(cfg.presel_adc, 1'b0, 7'h05, 8'hA7, lost);
        if (!lost.aborted) fail("the SPI command was not interrupted by the reset");
        spi_done = 1'b1;
      end
    join_none
    // Reset somewhere inside the frame (50 half periods of SCLK from chip select to its rise).
    while (env.spi_pins.cs_n !== 1'b0) env.wait_cycles(1);
    env.wait_cycles(rng.range(1, 40 * (cfg.sclk_div / 2)));
    env.reset_chip(rng.range(3, 20));
    while (!spi_done) env.wait_cycles(1);
    env.wait_cycles(2);
    if (!env.spi.pins_idle()) fail("SPI pins not idle after reset");
    pc.spi_cmd(cfg.presel_dac, 1'b1, 7'h05, 8'h00, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    // Reset while grant is withheld and requests wait.
    run_on();
    env.wait_periods(300);
    env.sram.withhold_until = 1'b1;
    env.wait_periods(400);
    env.reset_chip(rng.range(3, 20));
    env.grant_always();
    run_on();
    env.wait_blocks(1, 100_000);
    stop_off();
    env.finish(name);
    $display(
        "reset_op: %0d resets in operation (running, mid SPI frame, grant withheld); after each the next doorbell worked and counters restarted",
        env.resets - resets_before);
  endtask

  // --- random initial state ----------------------------------------------------------------
  task check_quiet_after_reset();
    longint unsigned writes = env.sram.write_count;
    longint unsigned reads = env.sram.read_count;
    longint unsigned replies = env.reply_irq_rises;
    longint unsigned blocks = env.block_irq_rises;
    longint unsigned activity = pc.spi_activity;
    env.wait_cycles(IDLE_CHECK_CYCLES);
    if (env.sram.write_count != writes || env.sram.read_count != reads)
      fail("memory accessed with no command after reset");
    if (env.reply_irq_rises != replies || env.block_irq_rises != blocks)
      fail("interrupt with no command after reset");
    if (pc.spi_activity != activity) fail("SPI pins moved with no command after reset");
  endtask

  task test_random_init();
    top_reply reply;
    bit [31:0] args[$];
    env.watchdog_limit = 200_000;
    // The simulator started every flop at a random value; reset alone must make it quiet.
    check_quiet_after_reset();
    pc.status_cmd(reply);
    if (reply.words[3] != 0 || reply.words[4] != 0 || reply.words[5] != 0 ||
        reply.words[6] != 0 || reply.words[7] != 0 || reply.words[8] != 0 || reply.words[9] != 0)
      fail("status counters not zero after reset");
    args.push_back(rng.next32());
    pc.echo(args);
    env.reset_chip(rng.range(1, 30));
    check_quiet_after_reset();
    pc.echo(args);
    run_on();
    env.wait_periods(200);
    stop_off();
    env.finish(name);
    $display(
        "random_init: from random flop state, reset alone left the chip quiet for %0d cycles (no memory access, interrupt or SPI activity) twice, counters zero",
        IDLE_CHECK_CYCLES);
  endtask

  // --- timestamp carry ---------------------------------------------------------------------
  // The timestamp is built in 16-bit segments with registered carries: run across the first
  // carry (period 2^16) with pulses on every channel around it, records checked bit-exact.
  task test_ts_carry();
    localparam longint unsigned CARRY = 64'h1_0000;
    top_reply reply;
    env.watchdog_limit = 4 * CARRY + 100_000;
    setup_channels(16'h0F0F, 2, 400, 8000);
    source.set_rate_all(0);
    run_on();
    env.wait_periods(int'(CARRY - 1500 - sb.captures));
    source.set_rate_all(6000);
    env.wait_periods(1500);
    for (int ch = 0; ch < int'(cfg.channels); ch++) source.add_pulse(CARRY + ch, ch, 5000, 2, 5);
    pc.status_cmd(reply);
    env.wait_periods(1500);
    source.set_rate_all(0);
    stop_off();
    env.finish(name);
    $display(
        "ts_carry: ran from period 0 to %0d across the timestamp's first segment carry at %0d; %0d records bit-exact (%0d dropped, target 0), stream blocks %0d, event blocks %0d",
        sb.captures, CARRY, sb.records_matched, sb.records_dropped, sb.stream_blocks,
        sb.event_blocks);
    if (sb.captures <= CARRY + 1000 || sb.records_matched < cfg.channels)
      fail("the test did not reach the carry with records around it");
  endtask

  // --- long random mix ---------------------------------------------------------------------
  task random_bad_command();
    top_reply reply;
    bit [31:0] args[$];
    bit [31:0] word;
    case (rng.range(
        0, 3
    ))
      0: word = raw_word(8'(rng.next32()), 8'(rng.range(0, 15)), 8'(rng.range(1, 8)));
      1: word = raw_word(cedar_pkg::CMD_SYNC, 8'(rng.range(16, 255)), 8'(rng.range(1, 8)));
      2: word = raw_word(cedar_pkg::CMD_SYNC, 0, 8'(rng.range(9, 255)));
      default: word = raw_word(cedar_pkg::CMD_SYNC, 8'(rng.range(5, 15)), cedar_pkg::OP_COEF);
    endcase
    for (int index = 0; index < 15; index++) args.push_back(rng.next32());
    pc.send(word, args, reply);
  endtask

  task test_random_mix();
    top_reply reply;
    int unsigned ops = 160;
    int unsigned resets_left = 2;
    int unsigned resets_before;
    bit running = 1'b0;
    bit [7:0] presels[3];
    void'($value$plusargs("ops=%d", ops));
    env.watchdog_limit = 300_000 + ops * 6000;
    presels[0] = cfg.presel_adc;
    presels[1] = cfg.presel_clk;
    presels[2] = cfg.presel_dac;
    sb.drops_allowed = 1'b1;
    setup_channels(16'h6C21, 3, 150, 7000);
    resets_before = env.resets;
    source.set_rate_all(1500);
    source.rail_rate = 5;
    for (int op = 0; op < int'(ops); op++) begin
      int choice = rng.range(0, 99);
      if (choice < 14) begin
        bit [31:0] args[$];
        int count = rng.range(0, cedar_pkg::MAX_ARGS);
        for (int index = 0; index < count; index++) args.push_back(rng.next32());
        pc.echo(args);
      end else if (choice < 22) begin
        pc.status_cmd(reply);
      end else if (choice < 32) begin
        bit [31:0] channel = rng.range(0, 19) < 18 ? rng.range(0, cfg.channels - 1) : rng.next32();
        pc.coef_cmd(channel, rng.next32(), rng.next32(), rng.next32(), reply);
      end else if (choice < 40) begin
        int ch = rng.range(0, cfg.channels - 1);
        bit negative = rng.range(0, 9) < 8 ? source.negative[ch] : !source.negative[ch];
        pc.chan_cfg_cmd(
            ch, chan_cfg_word(
            rng.range(0, 9) != 0, negative, rng.range(0, 15), rng.range(8, 2000), rng.range(0, 255)
            ) | (rng.next32() & 32'h00C0_000C), reply);
      end else if (choice < 48) begin
        bit [7:0] presel = rng.range(0, 4) == 0 ? 8'(rng.next32()) : presels[rng.range(0, 2)];
        pc.spi_cmd(presel, rng.range(0, 1), 7'(rng.range(0, 127)), 8'(rng.next32()), reply);
      end else if (choice < 60) begin
        if (running) pc.stop_cmd(reply);
        else pc.run_cmd(reply);
        running = cedar_cmd_dpi_running() != 0;
      end else if (choice < 64) begin
        if (!running) begin
          pc.stream_cmd(rng.range(1, 2), reply);
          // Wait for the stream to end so that later commands see a settled state.
          while (sb.stream_active) env.wait_cycles(100);
          env.wait_cycles(200);
        end
      end else if (choice < 71) begin
        random_bad_command();
      end else if (choice < 78) begin
        if (rng.range(0, 2) == 0) env.grant_always();
        else env.grant_random(rng.range(30, 95), rng.range(1, 40), 1, rng.range(1, 6));
      end else if (choice < 80) begin
        env.wait_cycles(20);
        env.inject_stray();
        cedar_cmd_dpi_count(6, 1);
        env.wait_cycles(20);
      end else if (choice < 84) begin
        source.set_rate_all(rng.range(0, 3000));
      end else if (choice < 85 && resets_left > 0) begin
        resets_left--;
        env.reset_chip(rng.range(2, 20));
        running = 1'b0;
      end else begin
        env.wait_cycles(rng.range(10, 3000));
      end
    end
    env.grant_always();
    if (running) stop_off();
    env.finish(name);
    $display(
        "random_mix: %0d operations, %0d commands (ok %0d, errors %0d, refused %0d), records %0d matched %0d dropped, %0d resets in operation",
        ops, pc.commands, pc.per_status[cedar_pkg::ST_OK],
        pc.per_status[cedar_pkg::ST_ERR_OPCODE] + pc.per_status[cedar_pkg::ST_ERR_SYNC] + pc.per_status[cedar_pkg::ST_ERR_LENGTH] + pc.per_status[cedar_pkg::ST_ERR_ARGS],
        pc.per_status[cedar_pkg::ST_REFUSED_DEVICE] + pc.per_status[cedar_pkg::ST_REFUSED_CHANNEL] + pc.per_status[cedar_pkg::ST_REFUSED_BUSY],
        sb.total_matched + sb.records_matched, sb.total_dropped + sb.records_dropped,
        env.resets - resets_before);
  endtask
endclass
