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
               virtual cedar_spi_if spi_pins, virtual cedar_reg_if reg_0,
               virtual cedar_reg_if reg_1, virtual cedar_reg_if reg_2);
    this.cfg = cfg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "echo";
    if (name.len() > 4 && name.substr(0, 3) == "top_") name = name.substr(4, name.len() - 1);
    env = new(cfg, pins, mem, spi_pins, reg_0, reg_1, reg_2, seed);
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
      "coef_overlap": test_coef_overlap();
      "spi_rw": test_spi_rw();
      "refused": test_refused();
      "bad_command": test_bad_command();
      "grant_withheld": test_grant_withheld();
      "ring_full": test_ring_full();
      "reset_op": test_reset_op();
      "random_init": test_random_init();
      "random_mix": test_random_mix();
      "ts_carry": test_ts_carry();
      "flush_timeout": test_flush_timeout();
      "doorbell_irq": test_doorbell_irq();
      "saturate": test_saturate();
      "record_rate": test_record_rate();
      "ring_wrap": test_ring_wrap();
      "reg": test_reg();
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
    // Without channels 3 and 12 the long-pulse channel itself reaches the rails, outside the
    // long pulse.
    if (cfg.channels < 4) begin
      source.amp_max[LONG_PULSE_CHANNEL] = 16000;
      source.rail_off[LONG_PULSE_CHANNEL] = 1'b0;
      source.hush_from[LONG_PULSE_CHANNEL] = long_start;
      source.hush_until[LONG_PULSE_CHANNEL] = long_due + LONG_PULSE_EXTRA + LONG_HUSH_AFTER;
    end
    long_dp_first = LONG_PULSE_CHANNEL - LONG_PULSE_CHANNEL % cedar_pkg::SLOTS_PER_DP;
    long_dp_last  = long_dp_first + cedar_pkg::SLOTS_PER_DP - 1;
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
    int unsigned required = 0;  // four records a round, or as many as channels pulsed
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
      int last = all_channels || cfg.channels < 8 ? int'(cfg.channels) - 1 : 7;
      // Below the rails for every baseline, so that equal pulses stay equal.
      int amp = rng.range(1500, 9000);
      int rise = rng.range(1, 5);
      int fall = rng.range(4, 20);
      required += last - first + 1 < 4 ? last - first + 1 : 4;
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
    if (sb.records_matched < required)
      fail("fewer records than four per round (or than the channels of a round with fewer)");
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
  // --- a bank write while the channel's bank is still busy ----------------------------------
  // Command A (coef or channel cfg) to channel c; once the chip has read A's arguments,
  // command B (coef or channel cfg, same channel) goes into the mailbox and its doorbell edge
  // comes while A executes, so the edge is held and B starts right after A's reply, with A's
  // switching sample possibly still in the datapath: B's write must wait for the bank
  // (commands, coef and channel cfg; channel datapath, coefficient banks and switching). A
  // pulse on c spans both switches, so a record processed with a mix of sets fails the
  // scoreboard. The bench monitor counts the bank writes that found the bank busy, and the
  // test fails if none did. The controller starts the held command only after the reply
  // interrupt pulse, so with a long pulse (default configuration, 16 cycles) B's write comes
  // after the busy window: the test is run in a configuration with a one-cycle pulse.
  function void bank_args(int ch, bit chan_cfg, ref bit [31:0] args[$]);
    args.delete();
    args.push_back(ch);
    if (chan_cfg) begin
      args.push_back(
          chan_cfg_word(
          1'b1, source.negative[ch], rng.range(0, 12), rng.range(8, 400), rng.range(0, 255)));
    end else begin
      args.push_back(rng.range(16'h0800, 16'hF000));
      args.push_back(rng.range(16'h0800, 16'hF000));
      args.push_back(rng.range(40, 600));
    end
  endfunction

  task test_coef_overlap();
    int unsigned rounds = 64;
    int unsigned busy_rounds = 0;
    int unsigned switches_inside = 0;
    int unsigned per_kind[4] = '{default: 0};
    int unsigned busy_kind[4] = '{default: 0};
    int unsigned wait_cycles_max = 0;
    env.watchdog_limit = 2_000_000;
    pc.reply_timeout   = 20_000;
    setup_channels(rng.next32() & ((1 << cfg.channels) - 1), 1, 100, 100);
    source.set_rate_all(0);
    env.wait_periods(200);
    run_on();
    for (int round = 0; round < int'(rounds); round++) begin
      int ch = rng.range(0, int'(cfg.channels) - 1);
      int kind = round % 4;
      bit a_cfg = kind[0];
      bit b_cfg = kind[1];
      longint unsigned start = sb.captures + 4;
      int length = 90;
      top_reply first;
      top_reply second;
      bit [31:0] args[$];
      int unsigned reads_before;
      int unsigned busy_before;
      int unsigned busy_cycles_before;
      int unsigned irq_rises_before;
      cedar_addr_t last_arg;
      bit first_rung = 1'b0;
      bit second_rung = 1'b0;
      bit irq_high;
      bit held;
      source.add_pulse(
          start, ch, rng.range(2000, 9000), 6, length - 6,
          round % 8 < 4 ? top_pulse_source::SHAPE_FLAT : top_pulse_source::SHAPE_EXPONENTIAL);
      if (cfg.channels > 1 && rng.range(0, 1) == 1) begin
        int other = (ch + rng.range(1, int'(cfg.channels) - 1)) % int'(cfg.channels);
        source.add_pulse(start + rng.range(0, 10), other, rng.range(2000, 9000), 4, 30);
      end
      env.wait_periods(6 + rng.range(2, 30));
      // A, rung as usual.
      bank_args(ch, a_cfg, args);
      first = pc.prepare(
          pc.command_word(a_cfg ? cedar_pkg::OP_CHAN_CFG : cedar_pkg::OP_COEF, args.size()), args);
      last_arg = pc.mailbox_base + cedar_addr_t'(args.size());
      sb.hold();
      pc.mark_doorbell(first);
      reads_before = pc.sram.read_log.size();
      irq_rises_before = env.reply_irq_rises;
      fork
        begin
          pc.ring_doorbell(1'b1);
          first_rung = 1'b1;
        end
      join_none
      // The chip has taken A's last argument word: the mailbox is free for B.
      begin
        bit taken = 1'b0;
        int unsigned waited = 0;
        while (!taken) begin
          @(negedge env.pins.clk);
          for (int index = int'(reads_before); index < pc.sram.read_log.size(); index++)
          if (pc.sram.read_log[index].addr == last_arg) taken = 1'b1;
          if (++waited > 1000) fail("the chip did not read the arguments of command A");
        end
      end
      while (!first_rung) @(negedge env.pins.clk);
      bank_args(ch, b_cfg, args);
      second = pc.prepare(
          pc.command_word(
              b_cfg ? cedar_pkg::OP_CHAN_CFG : cedar_pkg::OP_COEF, args.size()
          ),
          args,
          1'b0
      );
      pc.mark_doorbell(second);
      held = env.reply_irq_rises == irq_rises_before && env.pins.reply_irq !== 1'b1;
      busy_before = bank_waits_busy;
      busy_cycles_before = bank_wait_busy_cycles;
      fork
        begin
          pc.ring_doorbell_at(pc.cycle, irq_high);
          second_rung = 1'b1;
        end
      join_none
      pc.wait_reply(first);
      pc.check_reply(first, 1'b0);
      expect_status(first, cedar_pkg::ST_OK);
      while (!second_rung) @(negedge env.pins.clk);
      if (!held || irq_high)
        fail("test error: B's doorbell edge did not come while A was executing");
      pc.wait_reply(second);
      pc.check_reply(second, 1'b0);
      sb.release_hold();
      expect_status(second, cedar_pkg::ST_OK);
      if (second.reply_ts() <= first.reply_ts())
        fail($sformatf(
             "round %0d: B switched at period %0d, not after A's %0d",
             round,
             second.reply_ts(),
             first.reply_ts()
             ));
      if (first.reply_ts() > start && second.reply_ts() < start + length) switches_inside++;
      per_kind[kind]++;
      if (bank_waits_busy > busy_before) begin
        busy_rounds++;
        busy_kind[kind]++;
      end
      if (bank_wait_busy_cycles - busy_cycles_before > wait_cycles_max)
        wait_cycles_max = bank_wait_busy_cycles - busy_cycles_before;
      env.wait_periods(length + 60);
    end
    stop_off();
    env.finish(name);
    $display(
        "coef_overlap: %0d of %0d rounds found the bank busy when B's write was due (coef/coef %0d of %0d, cfg/coef %0d of %0d, coef/cfg %0d of %0d, cfg/cfg %0d of %0d; A/B), B waited at most %0d cycles (bank waits entered %0d, busy %0d); %0d of %0d switch pairs inside a pulse; records %0d bit-exact",
        busy_rounds, rounds, busy_kind[0], per_kind[0], busy_kind[1], per_kind[1], busy_kind[2],
        per_kind[2], busy_kind[3], per_kind[3], wait_cycles_max, bank_waits, bank_waits_busy,
        switches_inside, rounds, sb.records_matched);
    if (busy_rounds == 0) fail("no round found the bank busy: the test did not test");
    if (switches_inside != rounds) fail("a switch fell outside its pulse: the test did not test");
  endtask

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
    bit [7:0] unknown[$] = '{8'h00, 8'h0A, 8'h10, 8'h7F, 8'h80, 8'hFF};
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

  // One register access of any kind: a block of the decoder or beyond it, any register, and
  // the slave answering at once, late in the access phase, after the timeout or never.
  task random_reg_command();
    top_reply reply;
    int block = rng.range(0, int'(env.slaves.size()));
    int pick = rng.range(0, 9);
    bit [7:0] addr;
    case (rng.range(
        0, 4
    ))
      0: addr = 8'h00;
      1: addr = 8'(rng.range(1, 15));
      2: addr = 8'(rng.range(16, 19));
      3: addr = 8'(rng.range(32, 39));
      default: addr = 8'(rng.next32());
    endcase
    foreach (env.slaves[index]) begin
      env.slaves[index].wait_min = 0;
      env.slaves[index].wait_max = pick < 6 ? 3 : pick < 8 ? 62 : 80;
      env.slaves[index].never_answer = pick == 9;
      env.slaves[index].late_ready_delay = pick == 8 ? rng.range(1, 4) : 0;
    end
    pc.reg_cmd(rng.range(0, 1), 4'(block), addr, rng.next32(), reply);
  endtask

  task test_random_mix();
    top_reply reply;
    int unsigned ops = 160;
    int unsigned resets_left = 2;
    int unsigned resets_before;
    bit running = 1'b0;
    bit [7:0] presels[3];
    // +reg_mix adds register accesses (one operation in ten, drawn before the others).
    bit reg_mix = $test$plusargs("reg_mix");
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
      int choice;
      if (reg_mix && rng.range(0, 9) == 0) begin
        random_reg_command();
        continue;
      end
      choice = rng.range(0, 99);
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
        "random_mix: %0d operations, %0d commands (ok %0d, errors %0d, refused %0d, register errors %0d), register transfers %0d, records %0d matched %0d dropped, %0d resets in operation",
        ops, pc.commands, pc.per_status[cedar_pkg::ST_OK],
        pc.per_status[cedar_pkg::ST_ERR_OPCODE] + pc.per_status[cedar_pkg::ST_ERR_SYNC] + pc.per_status[cedar_pkg::ST_ERR_LENGTH] + pc.per_status[cedar_pkg::ST_ERR_ARGS],
        pc.per_status[cedar_pkg::ST_REFUSED_DEVICE] + pc.per_status[cedar_pkg::ST_REFUSED_CHANNEL] + pc.per_status[cedar_pkg::ST_REFUSED_BUSY],
        pc.per_status[cedar_pkg::ST_REG_SLVERR] + pc.per_status[cedar_pkg::ST_REG_TIMEOUT],
        pc.reg_transfers, sb.total_matched + sb.records_matched,
        sb.total_dropped + sb.records_dropped, env.resets - resets_before);
    if (reg_mix && pc.reg_transfers == 0) fail("no register transfer in the mix");
  endtask

  // --- flush timeout -----------------------------------------------------------------------
  // A few records, then none: the open block is closed, padded and exposed once flush_timeout
  // periods have passed since it opened, its records bit-exact. The SRAM log gives the cycles
  // from the request of the block's first payload word to that of its first pad word.
  task test_flush_timeout();
    localparam int unsigned ROUNDS = 5;
    localparam longint unsigned SLACK_CYCLES = 12;
    longint unsigned timeout_cycles = longint'(cfg.flush_timeout) * cedar_pkg::STAGE_CYCLES;
    longint unsigned delay_min = 0;
    longint unsigned delay_max = 0;
    longint unsigned stop_delay;
    int unsigned timeout_blocks = 0;
    int unsigned exposed_before;
    top_block blk;
    if (cfg.flush_timeout == 0) fail("the configuration has no flush timeout");
    env.watchdog_limit = (ROUNDS + 2) * (timeout_cycles + 30_000) + 100_000;
    setup_channels(16'h0000, 2, 400, 6000);
    source.set_rate_all(0);
    env.wait_periods(200);
    run_on();
    for (int round = 0; round < int'(ROUNDS); round++) begin
      longint unsigned emitted_before = sb.records_emitted;
      int pulses = round == 0 ? 1 : rng.range(2, 6);
      bit grant_high = round < int'(ROUNDS) - 1;
      longint unsigned delay;
      int unsigned count;
      exposed_before = env.consumer.exposed;
      if (grant_high) env.grant_always();
      else env.grant_random(50, 8, 1, 4);
      for (int index = 0; index < pulses; index++)
      source.add_pulse(sb.captures + 10 + 60 * longint'(index), rng.range(0, cfg.channels - 1),
                       rng.range(2000, 6000), 2, 6);
      env.wait_blocks(exposed_before + 1, int'(timeout_cycles) + 240 * pulses + 40_000);
      env.wait_cycles(20);
      blk   = env.block_check.recent[$];
      count = blk.count();
      if (env.consumer.exposed != exposed_before + 1)
        fail($sformatf(
             "round %0d: %0d blocks exposed, expected 1",
             round,
             env.consumer.exposed - exposed_before
             ));
      if (!blk.flags() [cedar_pkg::BLK_FLAG_PADDED]) fail("the timed-out block is not padded");
      if (count == 0 || count != sb.records_emitted - emitted_before)
        fail($sformatf(
             "round %0d: block of %0d records, the model emitted %0d",
             round,
             count,
             sb.records_emitted - emitted_before
             ));
      delay = env.sram.last_write[blk.raw.address+cedar_addr_t'(
          cedar_pkg::HEADER_WORDS+2*count)].req_cycle - blk.raw.first_payload.req_cycle;
      $display(
          "flush_timeout: round %0d: %0d records, first payload word to first pad word %0d cycles (%s)",
          round, count, delay, grant_high ? "grant always high" : "grant random 50%");
      if (delay + cedar_pkg::STAGE_CYCLES < timeout_cycles)
        fail($sformatf(
             "block closed %0d cycles after it opened, flush_timeout is %0d cycles",
             delay,
             timeout_cycles
             ));
      if (grant_high) begin
        if (delay > timeout_cycles + SLACK_CYCLES)
          fail($sformatf(
               "block closed %0d cycles after it opened, flush_timeout is %0d cycles",
               delay,
               timeout_cycles
               ));
        if (delay_min == 0 || delay < delay_min) delay_min = delay;
        if (delay > delay_max) delay_max = delay;
      end
      timeout_blocks++;
      env.wait_periods(rng.range(10, 300));
    end
    // A stop before the timeout pads the open block at once; the empty ring then stays quiet
    // past the timeout.
    env.grant_always();
    exposed_before = env.consumer.exposed;
    source.add_pulse(sb.captures + 10, 0, 5000, 2, 6);
    env.wait_periods(150);
    stop_off();
    env.wait_cycles(20);
    blk = env.block_check.recent[$];
    if (env.consumer.exposed != exposed_before + 1 || !blk.flags() [cedar_pkg::BLK_FLAG_PADDED])
      fail("stop before the timeout did not expose one padded block");
    stop_delay = env.sram.last_write[blk.raw.address+cedar_addr_t'(
        cedar_pkg::HEADER_WORDS+2*blk.count())].req_cycle - blk.raw.first_payload.req_cycle;
    if (stop_delay >= timeout_cycles) fail("the stop's block was closed by the timeout");
    env.wait_cycles(int'(timeout_cycles) + 4000);
    if (env.consumer.exposed != exposed_before + 1) fail("a block was exposed after the stop");
    env.finish(name);
    $display(
        "flush_timeout: %0d blocks closed by the timeout, padded, records bit-exact; first payload word to first pad word %0d..%0d cycles with grant always high (target flush_timeout %0d periods = %0d cycles, allowed %0d..%0d)",
        timeout_blocks, delay_min, delay_max, cfg.flush_timeout, timeout_cycles,
        timeout_cycles - cedar_pkg::STAGE_CYCLES, timeout_cycles + SLACK_CYCLES);
    $display("flush_timeout: a stop %0d cycles after the block opened padded it at once",
             stop_delay);
  endtask

  // --- doorbell edge during the reply interrupt pulse ----------------------------------------
  // The specification's doorbell rule: a command that has replied is done, so an edge while
  // reply_irq_o is still high starts the next command. The edge is placed at every cycle of
  // the pulse (a sample of them for a long pulse), after an echo, and the next command (echo
  // or status) must reply, checked against the model, with no overrun counted.
  task test_doorbell_irq();
    int unsigned pulse = cfg.irq_pulse_cycles;
    int positions[$];
    int unsigned latency_max = 0;
    int position_min = int'(pulse);
    int position_max = 0;
    top_reply reply;
    env.watchdog_limit = 600_000;
    pc.reply_timeout   = 20_000;
    if (pulse <= 24) begin
      for (int position = 0; position < int'(pulse); position++) positions.push_back(position);
    end else begin
      positions = '{0, 1, 2, int'(pulse) - 3, int'(pulse) - 2, int'(pulse) - 1};
      repeat (18) positions.push_back(rng.range(3, int'(pulse) - 4));
    end
    foreach (positions[index]) begin
      top_reply first;
      top_reply second;
      bit [31:0] args[$];
      bit irq_high = 1'b0;
      bit rung = 1'b0;
      bit second_status = index % 3 == 2;
      int position = positions[index];
      // The edge is placed from the falling clock edge that first sees the pulse.
      fork
        begin
          bit irq_q = 1'b1;
          forever begin
            @(negedge env.pins.clk);
            if (env.pins.reply_irq === 1'b1 && !irq_q) break;
            irq_q = env.pins.reply_irq === 1'b1;
          end
          pc.ring_doorbell_at(pc.cycle + longint'(position), irq_high);
          rung = 1'b1;
        end
      join_none
      repeat (rng.range(0, 6)) args.push_back(rng.next32());
      first = pc.prepare(pc.command_word(cedar_pkg::OP_ECHO, args.size()), args);
      sb.hold();
      pc.mark_doorbell(first);
      pc.ring_doorbell(1'b1);
      pc.wait_reply(first);
      pc.check_reply(first, 1'b0);
      sb.release_hold();
      expect_status(first, cedar_pkg::ST_OK);
      // The next command's mailbox is in place before the chip can read it (the doorbell
      // synchronizer alone takes two cycles).
      args.delete();
      if (second_status) begin
        second = pc.prepare(pc.command_word(cedar_pkg::OP_STATUS, 0), args);
      end else begin
        repeat (rng.range(1, 8)) args.push_back(rng.next32());
        second = pc.prepare(pc.command_word(cedar_pkg::OP_ECHO, args.size()), args);
        sb.hold();
      end
      pc.mark_doorbell(second);
      while (!rung) env.wait_cycles(1);
      if (!irq_high)
        fail($sformatf(
             "test error: the doorbell edge at cycle %0d of the pulse came after it", position));
      pc.wait_reply(second);
      pc.check_reply(second, 1'b0);
      if (!second_status) sb.release_hold();
      expect_status(second, cedar_pkg::ST_OK);
      if (second.latency() > latency_max) latency_max = second.latency();
      if (position < position_min) position_min = position;
      if (position > position_max) position_max = position;
      env.wait_cycles(int'(pulse) + rng.range(2, 20));
    end
    // The model counts no overrun: a status reply compares the count exactly.
    pc.status_cmd(reply);
    if (reply.words[7] != 0) fail($sformatf("%0d doorbell overruns counted", reply.words[7]));
    env.finish(name);
    $display(
        "doorbell_irq: %0d doorbell edges inside the reply pulse (irq_pulse_cycles %0d, cycles %0d..%0d of it): each started its command, replies checked, overruns 0; doorbell to reply at most %0d cycles",
        positions.size(), pulse, position_min, position_max, latency_max);
  endtask

  // --- saturation of the counters ------------------------------------------------------------
  // Bench-side presets bring each 32-bit status counter, the 48-bit sample counter and the
  // record merge's 16-bit pending gap count close to their maxima; events then pass them.
  // The status command reads each back at its maximum, twice, and the block holding the
  // record that carries the saturated gap count matches the block model.
  task test_saturate();
    localparam longint unsigned MAX16 = 64'hFFFF;
    localparam longint unsigned MAX32 = 64'hFFFF_FFFF;
    localparam longint unsigned MAX48 = 64'hFFFF_FFFF_FFFF;
    localparam int unsigned CNT_CMD_ERRORS = 4;
    localparam int unsigned CNT_OVERRUNS = 5;
    localparam int unsigned CNT_PROTO = 6;
    top_reply reply;
    longint unsigned previous;
    longint unsigned gap_preset = MAX16;
    longint unsigned samples;
    int unsigned gap_tries = 0;
    bit [31:0] args[$];
    env.watchdog_limit = 1_500_000;
    sb.drops_allowed   = 1'b1;
    setup_channels(16'h0F0F, 2, 200, 6000);
    source.set_rate_all(4000);
    source.fall_max = 8;
    env.wait_periods(200);
    run_on();
    env.wait_periods(300);
    // Counters the model keeps are checked at the preset, then set in the model as well.
    env.preset(PRESET_CMD_ERRORS, MAX32 - 2, previous);
    if (previous != cedar_cmd_dpi_counter(CNT_CMD_ERRORS))
      fail("command errors previous the preset");
    cedar_cmd_dpi_set_counter(CNT_CMD_ERRORS, MAX32 - 2);
    env.preset(PRESET_OVERRUNS, MAX32 - 1, previous);
    if (previous != cedar_cmd_dpi_counter(CNT_OVERRUNS)) fail("overruns previous the preset");
    cedar_cmd_dpi_set_counter(CNT_OVERRUNS, MAX32 - 1);
    env.preset(PRESET_PROTO_ERRORS, MAX32 - 1, previous);
    if (previous != cedar_cmd_dpi_counter(CNT_PROTO)) fail("protocol errors previous the preset");
    cedar_cmd_dpi_set_counter(CNT_PROTO, MAX32 - 1);
    env.preset(PRESET_SAMPLES, MAX48 - 300 * longint'(cfg.channels), previous);
    env.preset(PRESET_RECORDS, MAX32 - 5, previous);
    env.preset(PRESET_DROPS, MAX32 - 5, previous);
    env.preset(PRESET_BLOCKS, MAX32 - 1, previous);
    pc.counters_preset = 1'b1;
    // Right after the presets: every count at or above its preset (none wrapped).
    pc.status_cmd(reply);
    samples = {reply.words[2][15:0], reply.words[1]};
    if (samples < MAX48 - 300 * longint'(cfg.channels) || reply.words[3] < MAX32 - 5 ||
        reply.words[4] < MAX32 - 5 || reply.words[5] < MAX32 - 1)
      fail($sformatf(
           "status after the presets: samples %0h records %0h drops %0h blocks %0h",
           samples,
           reply.words[3],
           reply.words[4],
           reply.words[5]
           ));
    // Command errors, overruns and protocol errors past their maxima.
    for (int index = 0; index < 3; index++)
      send_and_recover(raw_word(cedar_pkg::CMD_SYNC, 0, 8'h7E), 0, cedar_pkg::ST_ERR_OPCODE);
    for (int index = 0; index < 2; index++) doorbell_overrun();
    for (int index = 0; index < 3; index++) begin
      env.wait_cycles(50);
      env.inject_stray();
      cedar_cmd_dpi_count(CNT_PROTO, 1);
    end
    env.wait_cycles(50);
    // Records dropped past the maximum while grant is withheld; the pending gap count preset
    // while drops are pending, so the next record accepted carries a saturated count.
    env.sram.withhold_until = 1'b1;
    env.wait_periods(1000);
    do begin
      env.preset(PRESET_GAP, gap_preset, previous);
      gap_tries++;
      if (previous == 0) env.wait_periods(4);
    end while (previous == 0 && gap_tries < 200);
    if (previous == 0) fail("no drop pending during the grant withholding");
    sb.gap_bias = longint'(gap_preset) - longint'(previous);
    env.wait_periods(500);
    env.sram.withhold_until = 1'b0;
    env.wait_periods(1500);
    for (int round = 0; round < 2; round++) begin
      pc.status_cmd(reply);
      samples = {reply.words[2][15:0], reply.words[1]};
      $display(
          "saturate: status %0d: samples %012h records %08h dropped %08h blocks %08h errors %08h overruns %08h protocol %08h state %0h",
          round, samples, reply.words[3], reply.words[4], reply.words[5], reply.words[6],
          reply.words[7], reply.words[8], reply.words[9]);
      if (samples != MAX48) fail($sformatf("sample counter %012h, not at its maximum", samples));
      for (int index = 3; index <= 8; index++)
      if (reply.words[index] != MAX32)
        fail($sformatf("status word %0d is %08h, not at its maximum", index, reply.words[index]));
      // One more event of each kind the bench makes, then the same maxima again.
      send_and_recover(raw_word(8'h5A, 0, cedar_pkg::OP_STATUS), 0, cedar_pkg::ST_ERR_SYNC);
      env.inject_stray();
      cedar_cmd_dpi_count(CNT_PROTO, 1);
      env.wait_periods(400);
    end
    stop_off();
    env.grant_always();
    env.finish(name);
    $display(
        "saturate: 32-bit counters (records, dropped, blocks, command errors, overruns, protocol errors) and the 48-bit sample counter preset below their maxima, passed them and read back at the maximum twice (target: saturate, never wrap)");
    $display(
        "saturate: pending gap count preset to %04h with %0d drops pending (assertions off for %0d clock edges after it); largest gap count of a record %04h (target ffff), blocks with the drop flag %0d, records matched %0d, dropped %0d",
        gap_preset, previous, assert_off_cycles, sb.max_record_gap, sb.drop_flag_blocks,
        sb.records_matched, sb.records_dropped);
    if (sb.max_record_gap != MAX16) fail("no record carried the saturated gap count");
  endtask

  // One doorbell overrun: an SPI frame runs, a second doorbell is held, a third is ignored.
  task doorbell_overrun();
    top_reply first;
    top_reply held;
    bit [31:0] words[$];
    words.push_back({8'h00, cfg.presel_clk, 1'b0, 7'h12, 8'h34});
    first = pc.prepare(pc.command_word(cedar_pkg::OP_SPI, 1), words);
    sb.hold();
    pc.mark_doorbell(first);
    pc.ring_doorbell(1'b1);
    while (env.spi_pins.cs_n !== 1'b0) env.wait_cycles(1);
    words.delete();
    words.push_back(rng.next32());
    held = pc.prepare(pc.command_word(cedar_pkg::OP_ECHO, 1), words);
    pc.ring_doorbell(1'b1);
    pc.ring_doorbell(1'b0);
    if (env.spi_pins.cs_n !== 1'b0) fail("test error: the SPI frame ended before the overrun");
    cedar_cmd_dpi_count(5, 1);
    pc.wait_reply(first);
    pc.check_reply(first, 1'b0);
    pc.mark_doorbell(held);
    pc.wait_reply(held);
    pc.check_reply(held, 1'b0);
    sb.release_hold();
  endtask

  // --- record rate ---------------------------------------------------------------------------
  // Every channel pulses in the same sample period, in bursts P periods apart, at the rates the
  // specification's record-rate section gives for this configuration: P = ceil(channels /
  // 1.975) for as long as the test runs (the writer keeps up), and closer bursts (five periods
  // apart, and the merge's limit of NDP periods at depth 8 or NDP + 1 at depth 4) for 90% of
  // the bursts staging absorbs, S / (channels / P - 1.975) periods. Each burst must give one
  // period with a record from every channel, every record kept and bit-exact.
  task test_record_rate();
    localparam int unsigned QUIET_PERIODS = 400;
    int unsigned ndp = (cfg.channels + cedar_pkg::SLOTS_PER_DP - 1) / cedar_pkg::SLOTS_PER_DP;
    int unsigned sustain = (cfg.channels * 1000 + 1974) / 1975;
    int unsigned merge_limit = cfg.merge_fifo_depth >= 8 ? ndp : ndp + 1;
    int unsigned sustained_bursts = 150;
    int unsigned spacing[$];
    int unsigned bursts[$];
    int unsigned total = 0;
    longint unsigned start;
    top_reply reply;
    void'($value$plusargs("bursts=%d", sustained_bursts));
    spacing.push_back(sustain);
    bursts.push_back(sustained_bursts);
    if (5 < sustain && 5 > merge_limit) add_rate_phase(5, spacing, bursts);
    if (merge_limit < sustain) add_rate_phase(merge_limit, spacing, bursts);
    env.watchdog_limit = 500_000;
    setup_channels(16'h0000, 0, 100, 100);
    // Sections that follow the input within a sample, so that a pulse of two samples gives its
    // record two periods after it starts and bursts four periods apart stay apart.
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      pc.coef_cmd(ch, 32'hFFFF, 32'hFFFF, 32'd250, reply);
      expect_status(reply, cedar_pkg::ST_OK);
    end
    source.set_rate_all(0);
    env.wait_periods(100);
    run_on();
    start = sb.captures + 20;
    foreach (spacing[phase]) begin
      for (int burst = 0; burst < int'(bursts[phase]); burst++) begin
        int amp = rng.range(1500, 9000);
        for (int ch = 0; ch < int'(cfg.channels); ch++)
        source.add_pulse(start + longint'(burst) * spacing[phase], ch, amp, 1, 1);
      end
      start += longint'(bursts[phase]) * spacing[phase] + QUIET_PERIODS;
      total += bursts[phase];
    end
    env.wait_periods(int'(start - sb.captures));
    stop_off();
    env.finish(name);
    foreach (spacing[phase])
      $display(
          "record_rate: %0d bursts of a record on each of %0d channels in one sample period, %0d periods apart (%0.2f records per period)",
          bursts[phase],
          cfg.channels,
          spacing[phase],
          real'(cfg.channels) / real'(spacing[phase])
      );
    $display(
        "record_rate: specification: the writer keeps up at %0d periods apart, the merge passes bursts %0d apart (depth %0d), staging absorbs the rest; periods with a record from every channel %0d of %0d bursts, records %0d of %0d bit-exact, dropped %0d (target 0)",
        sustain, merge_limit, cfg.merge_fifo_depth, sb.full_periods, total, sb.records_matched,
        sb.records_emitted, sb.records_dropped);
    if (sb.full_periods != total)
      fail($sformatf(
           "%0d periods with a record from every channel, %0d bursts", sb.full_periods, total));
    if (sb.records_dropped != 0 || sb.records_matched != sb.records_emitted)
      fail("records dropped in the bursts");
  endtask

  // Bursts period apart for 90% of the time staging absorbs them (record rate section).
  function void add_rate_phase(int unsigned period, ref int unsigned spacing[$],
                               ref int unsigned bursts[$]);
    real absorb = real'(cfg.staging_depth) / (real'(cfg.channels) / real'(period) - 1.975);
    spacing.push_back(period);
    bursts.push_back(int'($floor(0.9 * absorb / real'(period))));
  endfunction

  // --- a large ring through its wrap with a slow consumer ------------------------------------
  // A stream fills the whole ring (the writer then polls), a consumer that releases each block
  // tens of thousands of cycles after its exposure takes it past two wraps, and event blocks
  // follow in the reused slots; every block is checked against the block model at its slot.
  task test_ring_wrap();
    int unsigned ring = cfg.ring_blocks;
    int unsigned target = 2 * ring + ring / 2;
    int unsigned polls_held;
    int unsigned polls_slow;
    int unsigned stream_end;
    top_reply reply;
    env.watchdog_limit = 3_000_000;
    setup_channels(16'h0000, 2, 400, 6000);
    source.set_rate_all(0);
    env.consumer.hold = 1'b1;
    pc.stream_cmd(0, reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.wait_blocks(ring, ring * 1100 + 20_000);
    polls_held = env.consumer.consumer_reads.size();
    env.wait_cycles(2000 + 8 * int'(cfg.poll_interval));
    if (env.consumer.exposed != ring) fail("a block was exposed with the ring full");
    pc.status_cmd(reply);
    if (!reply.words[9][cedar_pkg::STATE_RING_FULL]) fail("ring-full state bit not set");
    polls_held = env.consumer.consumer_reads.size() - polls_held;
    polls_slow = env.consumer.consumer_reads.size();
    env.consumer.delay_min = ring * 700;
    env.consumer.delay_max = ring * 1400;
    env.consumer.hold = 1'b0;
    env.wait_blocks(target, target * 3000 + 300_000);
    stop_off();
    stream_end = env.consumer.exposed;
    polls_slow = env.consumer.consumer_reads.size() - polls_slow;
    // Event blocks once the slow consumer has released every slot.
    env.consumer.delay_min = 0;
    env.consumer.delay_max = 64;
    while (env.consumer.consumed != env.consumer.exposed) env.wait_cycles(100);
    source.rise_max = 3;
    source.fall_min = 2;
    source.fall_max = 5;
    source.gap_min  = 2;
    source.set_rate_all(20000);
    run_on();
    env.wait_blocks(stream_end + 4, 400_000);
    stop_off();
    source.set_rate_all(0);
    env.finish(name);
    $display(
        "ring_wrap: ring of %0d blocks: %0d stream blocks (%0d wraps), %0d event blocks after them; consumer-index polls %0d with the ring held full, %0d under the slow consumer; every block at its slot and bit-exact (%0d checked)",
        ring, sb.stream_blocks, sb.stream_blocks / ring, sb.event_blocks, polls_held, polls_slow,
        sb.blocks_checked);
    if (sb.stream_blocks < target || sb.event_blocks < 4) fail("the ring did not wrap twice");
    if (polls_slow == 0) fail("the slow consumer never left the ring full");
  endtask
  // --- register access through the decoder ---------------------------------------------------
  // With records flowing: each block's identity, writes read back with the slave answering
  // after 0 .. 12 access cycles, slave errors (read-only and unmapped registers, nothing
  // changed), block numbers the decoder does not have, no answer (timeout) with the chip
  // working on, a late ready ignored, and reset in operation during a transfer.
  task test_reg();
    localparam int unsigned RW_FIRST = cedar_reg_slave_model::RW_HIGH_FIRST;
    localparam int unsigned RW_LAST = cedar_reg_slave_model::RW_HIGH_LAST;
    top_reply reply;
    int unsigned blocks = env.slaves.size();
    int unsigned late_before;
    int unsigned resets_before;
    env.watchdog_limit = 800_000;
    setup_channels(16'h0F0F, 2, 200, 6000);
    resets_before = env.resets;
    source.set_rate_all(3000);
    env.wait_periods(100);
    run_on();
    foreach (env.slaves[block]) begin
      env.slaves[block].wait_min = 0;
      env.slaves[block].wait_max = 3;
      pc.reg_cmd(1'b0, 4'(block), 8'h00, rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_OK);
      if (reply.words[1] != {
              cedar_pkg::BLOCK_ID_MAGIC, env.slaves[block].block_type, cedar_pkg::BLOCK_VERSION_1_0
          })
        fail($sformatf("block %0d identity %08h", block, reply.words[1]));
    end
    for (int round = 0; round < 18; round++) begin
      int block = round % int'(blocks);
      bit [7:0] addr = 8'(rng.range(RW_FIRST, RW_LAST));
      bit [31:0] data = rng.next32();
      env.slaves[block].wait_min = rng.range(0, 12);
      env.slaves[block].wait_max = env.slaves[block].wait_min;
      pc.reg_cmd(1'b1, 4'(block), addr, data, reply);
      expect_status(reply, cedar_pkg::ST_OK);
      pc.reg_cmd(1'b0, 4'(block), addr, rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_OK);
      if (reply.words[1] != data)
        fail($sformatf(
             "block %0d register %02h read %08h, written %08h", block, addr, reply.words[1], data));
    end
    // Slave errors change nothing.
    for (int round = 0; round < 6; round++) begin
      int block = rng.range(0, int'(blocks) - 1);
      bit [7:0] addr = round % 2 == 0 ? 8'(rng.range(16, 19)) : 8'(rng.range(64, 255));
      bit [31:0] keep = env.slaves[block].value(addr);
      // A write to a read-only register, or any access to an unmapped one.
      pc.reg_cmd(round % 2 == 0 || round % 3 != 2, 4'(block), addr, rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_REG_SLVERR);
      if (env.slaves[block].value(addr) != keep) fail("a refused write changed a register");
    end
    // Block numbers beyond the decoder: its own slave error, no slave sees the transfer.
    for (int block = int'(blocks); block < 16; block += 4) begin
      pc.reg_cmd(block % 2 == 0, 4'(block), 8'h00, rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_REG_SLVERR);
    end
    // No answer: timeout, and everything works on.
    env.slaves[1].never_answer = 1'b1;
    pc.reg_cmd(1'b0, 4'd1, 8'h00, rng.next32(), reply);
    expect_status(reply, cedar_pkg::ST_REG_TIMEOUT);
    pc.reg_cmd(1'b1, 4'd1, 8'(RW_FIRST), rng.next32(), reply);
    expect_status(reply, cedar_pkg::ST_REG_TIMEOUT);
    pc.reg_cmd(1'b0, 4'd0, 8'h00, rng.next32(), reply);
    expect_status(reply, cedar_pkg::ST_OK);
    env.slaves[1].never_answer = 1'b0;
    pc.reg_cmd(1'b0, 4'd1, 8'h00, rng.next32(), reply);
    expect_status(reply, cedar_pkg::ST_OK);
    // A ready after the chip gave up is ignored.
    late_before = env.slaves[2].late_readies;
    for (int round = 0; round < 3; round++) begin
      env.slaves[2].wait_min = cedar_pkg::REG_TIMEOUT_CYCLES + 2;
      env.slaves[2].wait_max = cedar_pkg::REG_TIMEOUT_CYCLES + 30;
      env.slaves[2].late_ready_delay = round + 1;
      pc.reg_cmd(1'b1, 4'd2, 8'(RW_FIRST + round), rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_REG_TIMEOUT);
      env.slaves[2].wait_min = 0;
      env.slaves[2].wait_max = 2;
      env.slaves[2].late_ready_delay = 0;
      pc.reg_cmd(1'b0, 4'd2, 8'(RW_FIRST + round), rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_OK);
    end
    if (env.slaves[2].late_readies - late_before != 3) fail("test error: no late ready given");
    // Reset in operation while a transfer waits for ready.
    begin
      bit done = 1'b0;
      env.slaves[0].never_answer = 1'b1;
      fork
        begin
          top_reply lost;
          pc.reg_cmd(1'b0, 4'd0, 8'h01, rng.next32(), lost);
          if (!lost.aborted) fail("the register command was not interrupted by the reset");
          done = 1'b1;
        end
      join_none
      while (!env.slaves[0].busy()) env.wait_cycles(1);
      env.wait_cycles(rng.range(1, 40));
      env.reset_chip(rng.range(3, 20));
      while (!done) env.wait_cycles(1);
      env.slaves[0].never_answer = 1'b0;
      pc.status_cmd(reply);
      if (reply.words[6] != 0) fail("command-error counter not reset");
      pc.reg_cmd(1'b0, 4'd0, 8'h00, rng.next32(), reply);
      expect_status(reply, cedar_pkg::ST_OK);
      run_on();
      env.wait_periods(300);
    end
    stop_off();
    env.finish(name);
    $display(
        "reg: %0d register transfers checked (slave errors %0d, timeouts %0d), %0d accesses beyond the decoder's %0d blocks answered by it, %0d late readies ignored, %0d reset in a transfer; records %0d bit-exact meanwhile",
        pc.reg_transfers, pc.reg_slverrs, pc.reg_timeouts, pc.reg_decoder_errors, blocks,
        env.slaves[2].late_readies - late_before, env.resets - resets_before,
        sb.total_matched + sb.records_matched);
  endtask
endclass
