// coinc_sys_test: cedar_coinc's trigger_o drives cedar_wave's trigger_i (EXT_LATENCY = the
// coincidence trigger's stated latency, 2 periods). Coincidences of a few channels are scripted
// far enough apart that every window is read out before the next; single hits that make no
// coincidence come between them. Each block's own environment checks it against its own model;
// the test then checks that every triggering period has a window on every channel whose trigger
// row is that period's timestamp, at pre-trigger position P, and that the sample there on each
// channel that hit is the crossing sample that fired the trigger.
class coinc_sys_test;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned PRE = 16;
  localparam int unsigned WIN = 48;
  localparam int unsigned SPACING = 400;  // sample periods between coincidences
  localparam int unsigned COINC_LATENCY = 2;  // periods: the coincidence chapter's latency
  localparam int unsigned LEVEL = 8000;
  localparam int unsigned HIGH = 9000;

  coinc_env coinc;
  wave_env wave;
  cedar_rng_pkg::cedar_rng rng;
  string name;
  int unsigned seed;
  int unsigned channels;
  int unsigned coincidences;

  function new(int unsigned cfg_channels, cedar_addr_t coinc_ring_base,
               cedar_addr_t coinc_ctrl_base, int unsigned coinc_ring_blocks,
               cedar_addr_t wave_ring_base, cedar_addr_t wave_ctrl_base,
               int unsigned wave_ring_blocks, int unsigned wave_irq_cycles,
               virtual coinc_pins_if pins, virtual cedar_mem_if mem, virtual cedar_reg_if regs,
               virtual wave_pins_if wave_pins, virtual cedar_mem_if wave_mem,
               virtual cedar_reg_if wave_regs, virtual wave_hook_if wave_hook);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("coincidences=%d", coincidences)) coincidences = 40;
    name = "coinc_sys";
    channels = cfg_channels;
    coinc = new(
        name,
        channels,
        coinc_ring_blocks,
        coinc_ring_base,
        coinc_ctrl_base,
        pins,
        mem,
        regs,
        seed * 3 + 1
    );
    coinc.keep_history = 1'b1;
    wave = new(
        name,
        channels,
        wave_ring_blocks,
        wave_ring_base,
        wave_ctrl_base,
        wave_pins,
        wave_mem,
        wave_regs,
        wave_hook,
        seed * 3 + 2
    );
    wave.own_pins = 1'b0;
    wave.keep_traces = 1'b1;
    wave.irq_cycles = wave_irq_cycles;
    rng = new(64'h2545_F491_4F6C_DD1D ^ {32'h0, seed});
  endfunction

  function void fail(string msg);
    $fatal(1, "%s: %s", name, msg);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rng.next32() % (high - low + 1);
  endfunction

  task run();
    bit [15:0] require;
    coinc.start();
    wave.start();
    coinc.sram.set_grant(85, 3);
    wave.grant_random(80, 4);
    // One reset for both blocks.
    wave.note_reset(1'b1);
    coinc.reset_dut(range(3, 10));
    wave.note_reset(1'b0);
    coinc.wait_cycles(8);
    $display("%s: seed %0d, %0d channels, %0d coincidences", name, seed, channels, coincidences);
    // cedar_wave: external trigger only, every channel, window P of W, latency 2.
    wave.set_window(PRE, WIN);
    wave.reg_write(cedar_wave_pkg::REG_CHAN_MASK, 32'hFFFF);
    wave.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, COINC_LATENCY);
    wave.reg_write(cedar_wave_pkg::REG_CTRL, 32'h1 << cedar_wave_pkg::CTRL_EXT_EN);
    // cedar_coinc: every channel positive at LEVEL, gate 4; term 0 wants 2 of a random mask.
    require = 16'(rng.next32()) | 16'h3;
    for (int ch = 0; ch < int'(channels); ch++) begin
      coinc.set_level(ch, LEVEL, 100, 1'b0);
      coinc.set_gate(ch, 4);
      coinc.source.mode[ch] = coinc_source::MODE_SCRIPT;
      coinc.source.idle_code[ch] = range(0, 7000);
    end
    coinc.set_term(0, require, 16'h0, 2, 1'b1, 1);
    coinc.restart_gate();
    coinc.wait_periods(50);
    for (int index = 0; index < int'(coincidences); index++) begin
      bit [15:0] pair = 16'h0;
      int unsigned lone;
      // Two to four channels of the mask cross together.
      while ($countones(pair) < 2) pair |= 16'(1 << range(0, channels - 1)) & require;
      if (range(0, 1)) pair |= 16'(1 << range(0, channels - 1)) & require;
      lone = range(0, channels - 1);
      for (int ch = 0; ch < int'(CH); ch++) begin
        // A lone hit half way, then the coincidence, each code a random crossing value.
        repeat (SPACING / 2) coinc.source.script[ch].push_back(coinc.source.idle_code[ch]);
        coinc.source.script[ch].push_back((ch == int'(lone)) ? range(LEVEL, 16383
                                          ) : coinc.source.idle_code[ch]);
        repeat (SPACING / 2) coinc.source.script[ch].push_back(coinc.source.idle_code[ch]);
        coinc.source.script[ch].push_back(pair[ch] ? range(LEVEL, 16383
                                          ) : coinc.source.idle_code[ch]);
      end
    end
    while (coinc.source.script[0].size() != 0) coinc.wait_cycles(64);
    coinc.wait_periods(200);
    coinc.finish();
    wave.finish(coinc.triggers_expected * channels);
    compare();
    $display("TEST PASSED");
    $finish;
  endtask

  protected function void compare();
    int unsigned matched = 0;
    int unsigned samples = 0;
    if (coinc.trigger_log.size() < coincidences)
      fail($sformatf("%0d triggers for %0d coincidences", coinc.trigger_log.size(), coincidences));
    foreach (coinc.trigger_log[tidx]) begin
      longint unsigned ts = coinc.trigger_log[tidx].ts;
      bit [15:0] hits = coinc.trigger_log[tidx].hits;
      bit [15:0] found = 16'h0;
      foreach (wave.seen[widx]) begin
        int unsigned ch = wave.seen[widx].channel;
        logic [cedar_pkg::SAMPLE_W*CH-1:0] bus;
        int unsigned code;
        if (wave.seen[widx].trig_ts != ts) continue;
        if (ts - wave.seen[widx].first_row != PRE)
          fail($sformatf(
               "window of the trigger at ts %0d, channel %0d: trigger row at position %0d, not %0d",
               ts,
               ch,
               ts - wave.seen[widx].first_row,
               PRE
               ));
        found[ch] = 1'b1;
        if (!coinc.history.exists(ts)) fail($sformatf("bench: no set kept for ts %0d", ts));
        bus  = coinc.history[ts];
        code = bus[ch*cedar_pkg::SAMPLE_W+:cedar_pkg::SAMPLE_W];
        if (wave.seen[widx].samples[PRE] != code)
          fail($sformatf(
               "window at ts %0d channel %0d: sample %0d at the trigger row, the bus had %0d",
               ts,
               ch,
               wave.seen[widx].samples[PRE],
               code
               ));
        if (hits[ch] && code < LEVEL)
          fail($sformatf("ts %0d channel %0d hit with code %0d below the level", ts, ch, code));
        if (hits[ch]) samples++;
      end
      if (found != ((channels >= 16) ? 16'hFFFF : 16'((1 << channels) - 1)))
        fail($sformatf("trigger at ts %0d: windows on channels %04h only", ts, found));
      if ($countones(hits) < 2)
        fail($sformatf("trigger at ts %0d with %0d hits", ts, $countones(hits)));
      matched++;
    end
    $display(
        "%s: %0d triggers, each with a window on every channel at P = %0d; %0d crossing samples found at the trigger row",
        name, matched, PRE, samples);
  endfunction
endclass
