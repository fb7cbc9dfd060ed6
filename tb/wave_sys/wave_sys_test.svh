// wave_sys_test: pulses on every channel, one at a time. cedar_daq (near-unity filter
// coefficients, so the filtered maximum lies on the raw maximum) records each pulse; cedar_wave
// self-triggers on its leading edge and writes the window. For every record the test finds the
// trace of its channel whose window holds the record's timestamp of the maximum and checks that
// the trace's maximum sits exactly there, and that the trigger row is the first sample at or
// above the self-trigger level.

// The top-level bench's block checker, keeping every event record it passes on.
class sys_daq_blocks extends top_block_checker;
  typedef struct {
    int unsigned channel;
    longint unsigned ts;
    bit [31:0] word0;
  } daq_rec_t;

  daq_rec_t records[$];

  function new(top_scoreboard sb, cedar_sram_model sram);
    super.new(sb, sram);
  endfunction

  virtual function void check_block(cedar_block blk);
    top_block wrapped = new(blk, 0, 0);
    if (wrapped.block_type() == cedar_pkg::BLOCK_TYPE_EVENT) begin
      for (int unsigned index = 0; index < wrapped.count(); index++) begin
        daq_rec_t rec;
        rec.word0 = wrapped.record_word(index, 0);
        rec.channel = rec.word0[31:28];
        rec.ts = wrapped.record_ts(index);
        records.push_back(rec);
      end
    end
    super.check_block(blk);
  endfunction
endclass

class wave_sys_test;
  localparam int unsigned LEVEL_ABOVE = 150;  // self-trigger level above the channel baseline
  localparam int unsigned HYSTERESIS = 20;
  localparam int unsigned PRE = 16;
  localparam int unsigned WIN = 48;
  localparam int unsigned SPACING = 450;  // sample periods between pulses
  localparam bit [31:0] K_NEAR_ONE = 32'h0000_FFFF;

  cedar_pkg::cfg_t cfg;
  int unsigned channels;
  top_env daq;
  top_payload pc;
  top_scoreboard sb;
  top_pulse_source source;
  sys_daq_blocks daq_blocks;
  wave_env wave;
  top_rng rng;
  string name;
  int unsigned seed;
  int unsigned pulses;
  int unsigned level[cedar_pkg::MAX_CHANNELS];
  int unsigned pulse_channel[$];

  function new(cedar_pkg::cfg_t daq_cfg, cedar_wave_pkg::wave_cfg_t wave_cfg,
               virtual top_pins_if pins, virtual cedar_mem_if mem, virtual cedar_spi_if spi,
               virtual cedar_reg_if reg_0, virtual cedar_reg_if reg_1, virtual cedar_reg_if reg_2,
               virtual wave_pins_if wave_pins, virtual cedar_mem_if wave_mem,
               virtual cedar_reg_if wave_regs, virtual wave_hook_if wave_hook);
    cedar_addr_t ring_base = wave_cfg.ring_base;
    cedar_addr_t ctrl_base = wave_cfg.ctrl_base;
    int unsigned ring_blocks = wave_cfg.ring_blocks;
    int unsigned wave_channels = wave_cfg.channels;
    int unsigned irq_cycles = wave_cfg.irq_pulse_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 48;
    name = "wave_sys";
    cfg = daq_cfg;
    channels = daq_cfg.channels;
    if (wave_channels != channels) $fatal(1, "%s: both blocks must see the same channels", name);
    daq = new(daq_cfg, pins, mem, spi, reg_0, reg_1, reg_2, seed);
    pc = daq.pc;
    sb = daq.sb;
    source = daq.source;
    daq_blocks = new(daq.sb, daq.sram);
    daq.block_check = daq_blocks;
    wave = new(
        name,
        wave_channels,
        ring_blocks,
        ring_base,
        ctrl_base,
        wave_pins,
        wave_mem,
        wave_regs,
        wave_hook,
        seed * 3 + 1
    );
    wave.own_pins = 1'b0;
    wave.keep_traces = 1'b1;
    wave.irq_cycles = irq_cycles;
    rng = new(seed * 5 + 2);
  endfunction

  function void fail(string msg);
    $fatal(1, "%s: %s", name, msg);
  endfunction

  task expect_ok(top_reply reply);
    if (reply.status != cedar_pkg::ST_OK)
      fail($sformatf("command 0x%08h: status 0x%02h", reply.mailbox[0], reply.status));
  endtask

  task run();
    top_reply reply;
    longint unsigned first_ts;
    daq.start();
    wave.start();
    // cedar_daq's memory grants always on odd seeds, at random on even ones.
    if (seed % 2 == 0) daq.grant_random(80, 6, 1, 4);
    else daq.grant_always();
    wave.grant_random(80, 4);
    // One reset for both blocks.
    wave.note_reset(1'b1);
    daq.reset_chip(8);
    wave.note_reset(1'b0);
    $display("%s: seed %0d, %0d channels, %0d pulses", name, seed, channels, pulses);
    for (int ch = 0; ch < int'(channels); ch++) begin
      pc.coef_cmd(ch, K_NEAR_ONE, K_NEAR_ONE, 100, reply);
      expect_ok(reply);
    end
    wave.set_window(PRE, WIN);
    wave.reg_write(cedar_wave_pkg::REG_CHAN_MASK, 32'hFFFF);
    for (int ch = 0; ch < int'(channels); ch++) begin
      level[ch] = source.baseline[ch] + LEVEL_ABOVE;
      wave.reg_write(cedar_wave_pkg::REG_SELF_LEVEL + 8'(ch), {
                     2'b00, 14'(HYSTERESIS), 2'b00, 14'(level[ch])});
    end
    wave.reg_write(cedar_wave_pkg::REG_SELF_MASK, 32'hFFFF);
    wave.reg_write(cedar_wave_pkg::REG_CTRL, 32'h1 << cedar_wave_pkg::CTRL_SELF_EN);
    pc.run_cmd(reply);
    expect_ok(reply);
    first_ts = sb.captures + 300;
    for (int index = 0; index < int'(pulses); index++) begin
      int ch = (index + int'(seed)) % int'(channels);
      source.add_pulse(first_ts + longint'(SPACING * index), ch, rng.range(300, 4000), rng.range(
                       1, 4), rng.range(3, 12));
      pulse_channel.push_back(ch);
    end
    daq.wait_periods(300 + SPACING * pulses + 200);
    pc.stop_cmd(reply);
    expect_ok(reply);
    daq.finish(name);
    wave.finish(pulses * channels);
    compare();
    $display("TEST PASSED");
  endtask

  // Timestamps of the two blocks for the same pulses.
  function void compare();
    int unsigned matched = 0;
    if (daq_blocks.records.size() != pulses)
      fail($sformatf("%0d cedar_daq records for %0d pulses", daq_blocks.records.size(), pulses));
    foreach (daq_blocks.records[index]) begin
      sys_daq_blocks::daq_rec_t rec = daq_blocks.records[index];
      int found = -1;
      int unsigned peak_index = 0;
      int unsigned trig_index;
      foreach (wave.seen[trace]) begin
        if (wave.seen[trace].channel == rec.channel && rec.ts >= wave.seen[trace].first_row &&
            rec.ts < wave.seen[trace].first_row + wave.seen[trace].rows &&
            wave.seen[trace].sources[cedar_wave_pkg::SRC_SELF] &&
            wave.seen[trace].self_hits[rec.channel]) begin
          if (found >= 0)
            fail($sformatf(
                 "record of channel %0d at %0d: two self-triggered traces hold it",
                 rec.channel,
                 rec.ts
                 ));
          found = trace;
        end
      end
      if (found < 0)
        fail($sformatf(
             "record of channel %0d, maximum at %0d: no self-triggered trace of the channel holds it",
             rec.channel,
             rec.ts
             ));
      // The trace's maximum (first one on ties, as the peak detector's).
      for (int unsigned sample = 1; sample < wave.seen[found].rows; sample ++) begin
        if (wave.seen[found].samples[sample] > wave.seen[found].samples[peak_index])
          peak_index = sample;
      end
      if (wave.seen[found].first_row + peak_index != rec.ts)
        fail($sformatf(
             "channel %0d: cedar_daq's maximum at %0d, the trace's at %0d (trigger %0d)",
             rec.channel,
             rec.ts,
             wave.seen[found].first_row + peak_index,
             wave.seen[found].trig_ts
             ));
      // The trigger row is the first sample at or above the level.
      trig_index = int'(wave.seen[found].trig_ts - wave.seen[found].first_row);
      if (wave.seen[found].samples[trig_index] < level[rec.channel] ||
          (trig_index > 0 && wave.seen[found].samples[trig_index-1] >= level[rec.channel]))
        fail($sformatf(
             "channel %0d: trigger row %0d is not the level crossing (samples %0d, %0d; level %0d)",
             rec.channel,
             wave.seen[found].trig_ts,
             trig_index > 0 ? wave.seen[found].samples[trig_index-1] : 0,
             wave.seen[found].samples[trig_index],
             level[rec.channel]
             ));
      if (wave.seen[found].trig_ts > rec.ts)
        fail($sformatf(
             "channel %0d: trigger at %0d after the maximum at %0d",
             rec.channel,
             wave.seen[found].trig_ts,
             rec.ts
             ));
      matched++;
    end
    if (matched != pulses) fail($sformatf("%0d of %0d pulses matched", matched, pulses));
    $display(
        "%s: %0d pulses: every cedar_daq record's timestamp of the maximum is the maximum of its channel's trace in the window of the trigger the pulse caused",
        name, matched);
  endfunction
endclass
