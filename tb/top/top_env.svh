// top_env: the top-level environment: SRAM model and block consumer on the memory port, the
// three SPI parts on the SPI pins, the register-file slaves behind the register decoder, the
// pulse source on the sample bus, the payload computer, the scoreboard, reset in operation
// and the cycle watchdog.
class top_env;
  cedar_pkg::cfg_t cfg;
  virtual top_pins_if pins;
  virtual cedar_mem_if mem;
  virtual cedar_spi_if spi_pins;
  longint unsigned seed;

  cedar_sram_model sram;
  cedar_block_consumer consumer;
  cedar_spi_bus spi;
  cedar_reg_slave_model slaves[$];  // block b of the register decoder
  top_scoreboard sb;
  top_block_checker block_check;
  top_pulse_source source;
  top_payload pc;
  top_rng rng;

  longint unsigned cycle;
  longint unsigned watchdog_limit;
  int unsigned resets;
  int unsigned strays;  // stray rvalids injected since the last reset
  longint unsigned reply_irq_rises;
  longint unsigned block_irq_rises;
  longint unsigned block_irq_at_reset;  // block_irq_rises when the chip was last reset

  function new(cedar_pkg::cfg_t cfg, virtual top_pins_if pins, virtual cedar_mem_if mem,
               virtual cedar_spi_if spi_pins, virtual cedar_reg_if reg_0,
               virtual cedar_reg_if reg_1, virtual cedar_reg_if reg_2, longint unsigned seed);
    cedar_addr_t ctrl_base;
    cedar_addr_t ring_base;
    int unsigned ring_blocks;
    byte unsigned presel_adc;
    byte unsigned presel_clk;
    byte unsigned presel_dac;
    int unsigned half_period;
    int unsigned channels;
    cedar_reg_slave_model slave;
    this.cfg = cfg;
    this.pins = pins;
    this.mem = mem;
    this.spi_pins = spi_pins;
    this.seed = seed;
    rng = new(seed);
    sram = new(mem, 32'(seed * 7 + 1));
    sram.max_outstanding = cfg.max_reads;
    sb = new(cfg);
    block_check = new(sb, sram);
    // Fields of the packed configuration go through typed locals: Verilator 5.052 passes a
    // packed-struct field to a constructor argument without masking it to its width.
    ctrl_base = cfg.ctrl_base;
    ring_base = cfg.ring_base;
    ring_blocks = cfg.ring_blocks;
    presel_adc = cfg.presel_adc;
    presel_clk = cfg.presel_clk;
    presel_dac = cfg.presel_dac;
    half_period = cfg.sclk_div / 2;
    channels = cfg.channels;
    consumer = new(sram, ctrl_base, ring_base, ring_blocks, 32'(seed * 7 + 2));
    spi = new(spi_pins, presel_adc, presel_clk, presel_dac, half_period, 32'(seed * 7 + 3));
    source = new(pins, sb, seed * 7 + 4, channels);
    // Three companions' register ports: waveform capture, coincidence trigger, PSD.
    slave = new("reg block 0", reg_0, cedar_pkg::BLOCK_TYPE_WAVE, 32'(seed * 11 + 1));
    slaves.push_back(slave);
    slave = new("reg block 1", reg_1, cedar_pkg::BLOCK_TYPE_COINC, 32'(seed * 11 + 2));
    slaves.push_back(slave);
    slave = new("reg block 2", reg_2, cedar_pkg::BLOCK_TYPE_PSD, 32'(seed * 11 + 3));
    slaves.push_back(slave);
    pc = new(cfg, pins, sram, spi, sb, seed * 7 + 5);
    pc.slaves = slaves;
    watchdog_limit = 1_000_000;
    if ($test$plusargs("mem_verbose")) sram.verbose = 1'b1;
    if ($test$plusargs("block_verbose")) consumer.verbose = 1'b1;
  endfunction

  function void fail(string msg);
    $fatal(1, "env @%0d: %s", cycle, msg);
  endfunction

  task start();
    // Power-on: the pad reset is low from time zero. The simulator starts the pin at a random
    // value, so it is driven high for a moment first: the falling edge then resets every
    // asynchronously reset flop before the first clock edge, as the level does in silicon.
    pins.rst_n = 1'b1;
    #0.001;
    pins.rst_n = 1'b0;
    pins.doorbell = 1'b0;
    sram.start();
    // The slaves wait for the first reset release: before it the chip's flops may still hold
    // their random initial values (no reset edge reaches them before the first clock edge).
    foreach (slaves[block]) begin
      slaves[block].set_reset(1'b1);
      slaves[block].start();
    end
    consumer.start();
    spi.run();
    fork
      source.run();
      pc.monitor();
      count_cycles();
      watch_pins();
      take_blocks();
    join_none
  endtask

  local task count_cycles();
    forever begin
      @(posedge pins.clk);
      cycle++;
      pc.cycle = cycle;
      if (cycle > watchdog_limit)
        $fatal(1, "watchdog: test still running after %0d cycles", watchdog_limit);
    end
  endtask

  // SPI pin activity (any pin away from idle) and interrupt edges, sampled between edges.
  local task watch_pins();
    bit reply_q = 1'b0;
    bit block_q = 1'b0;
    forever begin
      @(negedge pins.clk);
      if (pins.rst_n === 1'b1) begin
        if (spi_pins.cs_n !== 1'b1 || spi_pins.sclk !== 1'b0 || spi_pins.sdio_oe !== 1'b0)
          pc.spi_activity++;
        if (pins.reply_irq === 1'b1 && !reply_q) reply_irq_rises++;
        if (pins.block_irq === 1'b1 && !block_q) block_irq_rises++;
      end
      reply_q = pins.reply_irq === 1'b1;
      block_q = pins.block_irq === 1'b1;
    end
  endtask

  // The consumer keeps every block it read in its queue; the scoreboard takes them from there.
  local task take_blocks();
    forever begin
      @(negedge pins.clk);
      while (consumer.blocks.size() != 0) block_check.check_block(consumer.blocks.pop_front());
    end
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge pins.clk);
  endtask

  task wait_periods(int unsigned periods);
    longint unsigned target = sb.captures + periods;
    while (sb.captures < target) @(posedge pins.clk);
  endtask

  // Outputs while reset is held: known and inactive.
  function void check_reset_outputs();
    foreach (slaves[block])
    if (!slaves[block].port_idle())
      fail($sformatf("register port of block %0d open in reset", block));
    if (mem.req !== 1'b0 || pins.reply_irq !== 1'b0 || pins.block_irq !== 1'b0 ||
        pins.sample_strobe !== 1'b0 || spi_pins.cs_n !== 1'b1 || spi_pins.sclk !== 1'b0 ||
        spi_pins.sdio_oe !== 1'b0)
      fail($sformatf(
           "outputs in reset: req %b reply_irq %b block_irq %b strobe %b cs_n %b sclk %b oe %b",
           mem.req,
           pins.reply_irq,
           pins.block_irq,
           pins.sample_strobe,
           spi_pins.cs_n,
           spi_pins.sclk,
           spi_pins.sdio_oe
           ));
  endfunction

  // Reset asserted and released between clock edges, as from a pad.
  task reset_chip(int unsigned cycles);
    @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    pins.rst_n = 1'b0;
    pins.doorbell = 1'b0;
    sram.set_reset(1'b1);
    foreach (slaves[block]) slaves[block].set_reset(1'b1);
    spi.enable(1'b0);
    pc.abort();
    sb.chip_reset();
    consumer.reset();
    block_check.next_number = 0;
    // Flight software clears the control area while the chip is in reset.
    sram.write_word(pc.producer_addr, '0);
    source.restart(1'b0);
    strays = 0;
    resets++;
    block_irq_at_reset = block_irq_rises;
    #0.1;
    check_reset_outputs();
    repeat (cycles) @(posedge pins.clk);
    #0.1;
    check_reset_outputs();
    @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    pins.rst_n = 1'b1;
    sram.set_reset(1'b0);
    foreach (slaves[block]) slaves[block].set_reset(1'b0);
    repeat (2) @(posedge pins.clk);
    spi.enable(1'b1);
  endtask

  function void grant_always();
    sram.withhold_until = 1'b0;
    sram.set_grant(100, 1);
    sram.set_read_latency(1, 1);
  endfunction

  function void grant_random(int unsigned percent, int unsigned burst, int unsigned lat_min,
                             int unsigned lat_max);
    sram.withhold_until = 1'b0;
    sram.set_grant(percent, burst);
    sram.set_read_latency(lat_min, lat_max);
  endfunction

  // Deposits value into a counter of the chip (see cedar_daq_checks) between clock edges and
  // returns what it held just before.
  task preset(preset_target_e target, longint unsigned value, output longint unsigned previous);
    preset_t request;
    request.target = target;
    request.value  = value;
    preset_queue.push_back(request);
    while (preset_queue.size() != 0) @(posedge pins.clk);
    previous = preset_before;
  endtask

  function void inject_stray();
    sram.inject_stray();
    strays++;
  endfunction

  // Waits until the payload computer has taken every block the chip exposed.
  task wait_blocks(int unsigned count, int unsigned timeout_cycles);
    int unsigned waited = 0;
    while (consumer.exposed < count) begin
      @(posedge pins.clk);
      waited++;
      if (waited > timeout_cycles)
        fail($sformatf(
             "only %0d of %0d blocks exposed after %0d cycles",
             consumer.exposed,
             count,
             timeout_cycles
             ));
    end
  endtask

  // Samples the chip got and the status figures, for the report lines.
  function void print_figures(string test);
    int unsigned full_blocks = 0;
    int unsigned fast_blocks = 0;
    int unsigned best_span = 0;
    int unsigned worst_span = 0;
    // Stream blocks have their whole payload ready, so they show the writer's issue rate;
    // event blocks wait for records.
    foreach (block_check.span_cycles[index]) begin
      int unsigned span = block_check.span_cycles[index];
      if (block_check.span_type[index] != cedar_pkg::BLOCK_TYPE_STREAM) continue;
      full_blocks++;
      if (span == top_block_checker::block_issue_words()) fast_blocks++;
      if (best_span == 0 || span < best_span) best_span = span;
      if (span > worst_span) worst_span = span;
    end
    $display("%s: samples in %0d (sets %0d x %0d channels), processed %0d (last status)", test,
             source.sets_driven * cfg.channels, source.sets_driven, cfg.channels, pc.last_samples);
    $display("%s: pulses started %0d, lone rail codes %0d", test, source.pulses_started,
             source.rail_codes);
    $display("%s: records expected %0d, in blocks %0d, dropped %0d (this reset: %0d/%0d/%0d)",
             test, sb.total_emitted + sb.records_emitted, sb.total_matched + sb.records_matched,
             sb.total_dropped + sb.records_dropped, sb.records_emitted, sb.records_matched,
             sb.records_dropped);
    $display(
        "%s: blocks checked %0d (event %0d, stream %0d, padded %0d, drop flag %0d); stream blocks at one word per cycle (%0d words in %0d cycles, target): %0d of %0d (best %0d, worst %0d cycles)",
        test, sb.blocks_checked, sb.event_blocks, sb.stream_blocks, sb.padded_blocks,
        sb.drop_flag_blocks, top_block_checker::block_issue_words(),
        top_block_checker::block_issue_words(), fast_blocks, full_blocks, best_span, worst_span);
    $display("%s: commands %0d, memory writes %0d reads %0d, grant withheld %0d cycles, cycles %0d",
             test, pc.commands, sram.write_count, sram.read_count, sram.withheld_cycles, cycle);
  endfunction

  // End of a test: everything exposed is checked, nothing is left over, and a final status
  // shows exactly the counts the models predict.
  task finish(string test);
    top_reply reply;
    wait_cycles(200);
    while (consumer.exposed != pc.producer_index()) @(posedge pins.clk);
    sb.finish();
    if (consumer.unexposed_words() != 0)
      fail($sformatf(
           "%0d ring words written that belong to no exposed block", consumer.unexposed_words()));
    pc.status_cmd(reply, 1'b1);
    // Preset counters are checked by their test.
    if (!pc.counters_preset && reply.words[3] != sb.records_emitted)
      fail($sformatf(
           "final status: records emitted %0d, model %0d", reply.words[3], sb.records_emitted));
    if (!pc.counters_preset && reply.words[5] != consumer.exposed)
      fail($sformatf(
           "final status: blocks exposed %0d, consumer saw %0d", reply.words[5], consumer.exposed));
    if (spi.error_count() != 0) fail("SPI part models flagged errors");
    // One block interrupt per exposed block, none for anything else.
    if (block_irq_rises - block_irq_at_reset != consumer.exposed)
      fail($sformatf(
           "%0d block interrupts since reset for %0d exposed blocks",
           block_irq_rises - block_irq_at_reset,
           consumer.exposed
           ));
    print_figures(test);
  endtask
endclass
