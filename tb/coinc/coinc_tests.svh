// coinc_tests: the cedar_coinc tests, selected with +test=<name>. Each drives the block through
// the environment, which checks trigger_o and trigger_term_o in every cycle, every register
// answer and every block word against the model; each checks that its stimulus produced what
// it is about (firings, triggers, drops, blocks) and ends with the environment's final checks
// and TEST PASSED. Any mismatch ends the test with $fatal.
class coinc_tests;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned LOW = 0;  // directed stimulus: re-arms a level of 8000, H 100
  localparam int unsigned HIGH = 9000;  // crosses it

  coinc_env env;
  coinc_source source;
  cedar_rng_pkg::cedar_rng rng;
  string name;
  int unsigned seed;
  int unsigned channels;

  function new(int unsigned cfg_channels, int unsigned ring_blocks, cedar_addr_t ring_base,
               cedar_addr_t ctrl_base, virtual coinc_pins_if pins, virtual cedar_mem_if mem,
               virtual cedar_reg_if regs);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "regs";
    channels = cfg_channels;
    env = new(name, cfg_channels, ring_blocks, ring_base, ctrl_base, pins, mem, regs, seed);
    source = env.source;
    rng = new(64'h94D0_49BB_1331_11EB ^ {32'h0, seed});
  endfunction

  function void fail(string msg);
    $fatal(1, "%s: %s", name, msg);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rng.next32() % (high - low + 1);
  endfunction

  function bit [15:0] all_channels();
    return (channels >= 16) ? 16'hFFFF : 16'((1 << channels) - 1);
  endfunction

  function bit [15:0] random_mask(int unsigned max_bits = 16);
    bit [15:0] mask = 16'(rng.next32()) & all_channels();
    while ($countones(mask) > max_bits) mask &= mask - 1;
    if (mask == 0) mask = 16'(1 << range(0, channels - 1));
    return mask;
  endfunction

  task run();
    env.start();
    env.reset_dut(range(3, 12));
    env.wait_cycles(range(4, 12));
    $display("%s: seed %0d, channels %0d", name, seed, channels);
    case (name)
      "model_selftest": test_model_selftest();
      "regs": test_regs();
      "random_full": test_random(1'b1);
      "random_rates": test_random(1'b0);
      "multiplicity": test_multiplicity();
      "veto": test_veto();
      "gate_length": test_gate_length();
      "prescale": test_prescale();
      "counters": test_counters();
      "mid_gate_writes": test_mid_gate_writes();
      "reset_op": test_reset_op();
      "random_init": test_random_init();
      "overload": test_overload();
      "boundary": test_boundary();
      "ring_full": test_ring_full();
      "flush": test_flush();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
    $display("TEST PASSED");
    $finish;
  endtask

  // ---- stimulus helpers ----

  // Every channel at level 8000, hysteresis 100, positive, gate G; the source scripts sets.
  task directed_setup(int unsigned gate);
    for (int ch = 0; ch < int'(channels); ch++) begin
      env.set_level(ch, 8000, 100, 1'b0);
      env.set_gate(ch, gate);
      source.mode[ch] = coinc_source::MODE_SCRIPT;
      source.idle_code[ch] = LOW;
    end
    for (int t = 0; t < 4; t++) env.set_term(t, 16'h0, 16'h0, 1, 1'b0, 1);
  endtask

  // Scripted sets: each mask is one period, its channels cross; every set is followed by
  // gap sets of LOW (re-arm, nothing gated anew).
  function void script_sets(bit [15:0] masks[$], int unsigned gap);
    foreach (masks[idx]) begin
      for (int ch = 0; ch < int'(CH); ch++) begin
        source.script[ch].push_back(masks[idx][ch] ? HIGH : LOW);
        repeat (gap) source.script[ch].push_back(LOW);
      end
    end
  endfunction

  task wait_script();
    int unsigned guard = 0;
    while (source.script[0].size() != 0) begin
      env.wait_cycles(4);
      guard++;
      if (guard > 1_000_000) fail("script never ran out");
    end
    env.wait_periods(8);
  endtask

  // New settings take effect from the next gate: end the current one now.
  task apply_settings();
    env.restart_gate();
    env.wait_periods(2);
  endtask

  // Random discriminator setting of one channel and a stimulus that crosses it: pulses of
  // either polarity past the level (some falling short of it), noise around the level
  // (within and beyond the hysteresis), codes alternating across it at every set (full rate),
  // or uniform random codes.
  task random_channel(int unsigned ch, bit full_rate);
    int unsigned level = range(300, 16000);
    int unsigned hyst = (range(0, 3) == 0) ? range(0, 16383) : range(0, 200);
    bit negative = range(0, 1);
    int choice = range(0, 9);
    if (range(0, 15) == 0) level = range(0, 1) ? 0 : 16383;
    env.set_level(ch, level, hyst, negative);
    env.set_gate(ch, (range(0, 3) == 0) ? range(1, 64) : range(1, 6));
    source.noise[ch] = 0;
    if (full_rate && choice < 7) begin
      source.mode[ch] = coinc_source::MODE_ALTERNATE;
      if (!negative) begin
        source.idle_code[ch] = (level > hyst) ? range(0, level - hyst - 1) : 0;
        source.high_code[ch] = range(level, 16383);
      end else begin
        source.idle_code[ch] = (level + hyst < 16383) ? range(level + hyst + 1, 16383) : 16383;
        source.high_code[ch] = range(0, level);
      end
      return;
    end
    if (choice < 6) begin
      int unsigned margin = range(1, 300);
      source.mode[ch] = coinc_source::MODE_PULSES;
      source.negative[ch] = negative;
      source.rate[ch] = full_rate ? range(8000, 40000) : range(300, 12000);
      source.noise[ch] = range(0, 5);
      source.len_min[ch] = 1;
      source.len_max[ch] = range(1, 12);
      if (!negative) begin
        int idle = int'(level) - int'(hyst) - int'(margin);
        source.idle_code[ch] = (idle < 0) ? 0 : idle;
        source.amp_min[ch]   = int'(level) - source.idle_code[ch] - 3;
      end else begin
        int idle = int'(level) + int'(hyst) + int'(margin);
        source.idle_code[ch] = (idle > 16383) ? 16383 : idle;
        source.amp_min[ch]   = source.idle_code[ch] - int'(level) - 3;
      end
      if (source.amp_min[ch] < 0) source.amp_min[ch] = 0;
      source.amp_max[ch] = source.amp_min[ch] + range(3, 3000);
    end else if (choice < 9) begin
      source.mode[ch] = coinc_source::MODE_NOISE;
      source.idle_code[ch] = level;
      source.noise[ch] = int'(hyst) + range(1, 20);
    end else begin
      source.mode[ch] = coinc_source::MODE_RANDOM;
    end
  endtask

  // Random term: require mask, multiplicity mostly within the mask (sometimes above it), veto
  // mask mostly empty or small and disjoint, prescale mostly 1.
  task random_term(int unsigned t, bit big_prescale = 1'b1);
    bit [15:0] require = random_mask(range(1, 8));
    bit [15:0] veto = 16'h0;
    int unsigned mult = range(1, $countones(require));
    int unsigned prescale = 1;
    if (range(0, 9) == 0) mult = range(1, 16);
    if (range(0, 2) == 0) veto = random_mask(2) & ~require;
    case (range(
        0, 5
    ))
      0: prescale = range(2, 5);
      1: prescale = big_prescale ? range(1, 65535) : range(1, 3);
      default: prescale = 1;
    endcase
    env.set_term(t, require, veto, mult, range(0, 7) != 0, prescale);
  endtask

  task random_grant();
    case (range(
        0, 3
    ))
      0: env.sram.set_grant(100, 1);
      1: env.sram.set_grant(90, 3);
      2: env.sram.set_grant(75, 4);
      default: env.sram.set_grant(60, 2);
    endcase
  endtask

  // ---- tests ----

  task test_model_selftest();
    int failures = ccm_dpi_selftest(1);
    if (failures != 0) fail($sformatf("model self-test: %0d failures", failures));
  endtask

  // Every address read and written: unmapped addresses and read-only registers answer slverr
  // and change nothing (every read after is checked against the model); illegal values of
  // RATE_GATE, TERM_CTRL, TERM_PRESCALE and CH_GATE are refused.
  task test_regs();
    bit [31:0] data;
    int unsigned slverr_before;
    for (int addr = 0; addr < 256; addr++) env.read(8'(addr), data);
    for (int addr = 0; addr < 256; addr++) begin
      bit [31:0] value = rng.next32();
      if (addr == cedar_coinc_pkg::REG_CMD) value = 32'h1 | (value & ~32'h3);
      env.write(8'(addr), value);
      env.read(8'(addr), data);
    end
    for (int addr = 0; addr < 256; addr++) env.read(8'(addr), data);
    slverr_before = env.reg_slverrs;
    env.write(cedar_coinc_pkg::REG_RATE_GATE, 0);
    env.write(cedar_coinc_pkg::REG_CH_GATE_BASE, 0);
    env.write(cedar_coinc_pkg::REG_CH_GATE_BASE, 65);
    env.write(cedar_coinc_pkg::REG_CH_GATE_BASE, 127);
    env.write(cedar_coinc_pkg::REG_TERM_BASE + 2, 32'h0000_0001);
    env.write(cedar_coinc_pkg::REG_TERM_BASE + 2, 32'h0000_1101);
    env.write(cedar_coinc_pkg::REG_TERM_BASE + 3, 32'h0001_0000);
    if (env.reg_slverrs - slverr_before != 7) fail("an illegal setting was not refused");
    env.write(cedar_coinc_pkg::REG_CH_GATE_BASE, 64);
    env.write(cedar_coinc_pkg::REG_CH_GATE_BASE + 1, 1);
    env.write(cedar_coinc_pkg::REG_TERM_BASE + 2, 32'h0000_1001);
    env.write(cedar_coinc_pkg::REG_TERM_BASE + 3, 32'hFFFF_FFFF);
    env.write(cedar_coinc_pkg::REG_RATE_GATE, 32'hFFFF_FFFF);
    for (int addr = 0; addr < 256; addr++) env.read(8'(addr), data);
    if (env.reg_reads < 1024 || env.reg_slverrs < 100)
      fail($sformatf("only %0d reads, %0d slverr", env.reg_reads, env.reg_slverrs));
    env.finish();
  endtask

  // Random hits on every channel under random settings and grant, the latched set read from
  // time to time; full_rate puts most channels at a crossing every other period.
  task test_random(bit full_rate);
    int unsigned rounds = full_rate ? 6 : 8;
    int unsigned seq;
    bit consistent;
    if ($value$plusargs("rounds=%d", rounds)) $display("%s: %0d rounds", name, rounds);
    for (int round = 0; round < int'(rounds); round++) begin
      for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, full_rate);
      for (int t = 0; t < 4; t++) random_term(t);
      // Most rounds keep one term on single hits of a few channels, so that every round
      // triggers whatever the other terms draw.
      // Their gates are one period long, so that a channel crossing at every other set
      // makes the condition fall in between.
      if (range(0, 3) != 0) begin
        bit [15:0] singles = random_mask(3);
        for (int ch = 0; ch < int'(channels); ch++) if (singles[ch]) env.set_gate(ch, 1);
        env.set_term(range(0, 3), singles, 16'h0, 1, 1'b1, 1);
      end
      env.write(cedar_coinc_pkg::REG_RATE_GATE, range(0, 2) == 0 ? range(1, 40) : range(100, 3000));
      random_grant();
      // Settings apply at the next gate start: now, or when the running gate ends.
      if (round == 0 || range(0, 1)) apply_settings();
      repeat (range(
          3, 6
      )) begin
        env.wait_periods(range(200, 1500));
        env.read_latched_set(consistent, seq);
      end
    end
    env.finish();
    if (env.consistent_sets < 3)
      fail($sformatf("only %0d consistent latched sets", env.consistent_sets));
    if (env.triggers_expected < 20 * rounds)
      fail($sformatf("only %0d triggers in %0d rounds", env.triggers_expected, rounds));
    if (env.blocks_checked < 1) fail("no block checked");
  endtask

  // M = 1, M = the mask size, M above it (never fires, even with every channel hit), M = 16
  // on all channels; hits in one period and spread within the gate.
  task test_multiplicity();
    bit [15:0] require = random_mask(6) | 16'h1;
    int unsigned size;
    bit [15:0] masks[$];
    int unsigned count_before;
    directed_setup(3);
    size = $countones(require);
    // M = 1: each single hit of a required channel fires once.
    env.set_term(0, require, 16'h0, 1, 1'b1, 1);
    // M = mask size: every required channel within the gate.
    env.set_term(1, require, 16'h0, size, 1'b1, 1);
    // M one above the mask size: never.
    env.set_term(2, require, 16'h0, size + 1, 1'b1, 1);
    // M = 16 over every channel (only with 16 channels can it fire).
    env.set_term(3, all_channels(), 16'h0, 16, 1'b1, 1);
    apply_settings();
    count_before = env.term_triggers[1];
    masks.delete();
    for (int ch = 0; ch < int'(CH); ch++) if (require[ch]) masks.push_back(16'(1 << ch));
    script_sets(masks, 4);  // single hits, gates closed in between
    masks = '{require, require & (require - 1), all_channels(), 16'h0};
    script_sets(masks, 4);
    // Spread over the gate: half of the mask in one period, the rest two periods later.
    masks = '{require & 16'h5555, 16'h0, require & 16'hAAAA};
    script_sets(masks, 0);
    script_sets('{16'h0}, 4);
    wait_script();
    if (env.term_triggers[0] < size) fail("M = 1 did not fire on single hits");
    if (env.term_triggers[1] - count_before < 2) fail("M = mask size did not fire twice");
    if (env.term_fired[2] != 0) fail("model: M above the mask size fired");
    if (channels == 16 && env.term_triggers[3] != 1) fail("M = 16 did not fire once");
    env.finish();
  endtask

  // A veto channel gated in the period the coincidence forms blocks it; one whose gate closed
  // the period count_before does not; a veto gate that closes while the require channels are still
  // gated makes the term true then.
  task test_veto();
    int unsigned gate = range(2, 6);
    int unsigned veto_ch = channels - 1;
    bit [15:0] require = 16'h3;
    bit [15:0] masks[$];
    bit [15:0] pre[$];
    if (channels < 3) begin
      veto_ch = 1;
      require = 16'h1;
    end
    directed_setup(gate);
    env.set_term(0, require, 16'(1 << veto_ch), $countones(require), 1'b1, 1);
    apply_settings();
    for (int lead = 0; lead <= int'(gate) + 1; lead++) begin
      // The veto hits `lead` periods count_before the require channels (0: the same period).
      masks.delete();
      masks.push_back(16'(1 << veto_ch) | ((lead == 0) ? require : 16'h0));
      for (int idx = 1; idx <= lead; idx++) masks.push_back((idx == lead) ? require : 16'h0);
      script_sets(masks, 0);
      script_sets('{16'h0}, 2 * gate + 4);
    end
    // Veto gate closing while the require channels stay gated (require gate longer).
    wait_script();
    for (int ch = 0; ch < int'(channels); ch++) env.set_gate(ch, (ch == int'(veto_ch)) ? 2 : 10);
    apply_settings();
    pre = '{16'(1 << veto_ch) | require, 16'h0, 16'h0, 16'h0};
    script_sets(pre, 0);
    script_sets('{16'h0}, 20);
    wait_script();
    if (env.term_fired[0] < 3) fail($sformatf("veto test fired only %0d times", env.term_fired[0]));
    env.finish();
  endtask

  // Gate lengths 1 and 64: two channels hitting d periods apart coincide when d < G.
  task test_gate_length();
    int unsigned gates[2] = '{1, 64};
    if (channels < 2) begin
      env.finish();
      return;
    end
    foreach (gates[idx]) begin
      int unsigned gate = gates[idx];
      int unsigned spans[$] = '{0, 1, 2, gate - 1, gate, gate + 1};
      int unsigned count_before = env.term_triggers[0];
      int unsigned want = 0;
      directed_setup(gate);
      env.set_term(0, 16'h3, 16'h0, 2, 1'b1, 1);
      apply_settings();
      foreach (spans[sidx]) begin
        bit [15:0] masks[$];
        int unsigned span = spans[sidx];
        if (span == 0) masks.push_back(16'h3);
        else begin
          masks.push_back(16'h1);
          repeat (span - 1) masks.push_back(16'h0);
          masks.push_back(16'h2);
        end
        if (span < gate) want++;
        script_sets(masks, 0);
        script_sets('{16'h0}, gate + 3);
      end
      wait_script();
      if (env.term_triggers[0] - count_before != want)
        fail(
            $sformatf(
            "G %0d: %0d coincidences, expected %0d", gate, env.term_triggers[0] - count_before, want
            ));
    end
    env.finish();
  endtask

  // Prescale 1 passes every firing; N passes firings 1, N + 1, ...; 65535 only the first of
  // many; a new N is used from the next pass.
  task test_prescale();
    int unsigned big = range(1000, 65535);
    int unsigned mid = range(2, 9);
    bit [15:0] masks[$];
    directed_setup(1);
    env.set_term(0, 16'h1, 16'h0, 1, 1'b1, 1);
    env.set_term(1, 16'h1, 16'h0, 1, 1'b1, mid);
    env.set_term(2, 16'h1, 16'h0, 1, 1'b1, big);
    env.set_term(3, 16'h1, 16'h0, 1, 1'b1, 65535);
    apply_settings();
    for (int idx = 0; idx < 600; idx++) masks.push_back(16'h1);
    script_sets(masks, 1);
    wait_script();
    if (env.term_fired[0] != 600 || env.term_triggers[0] != 600) fail("N = 1 did not pass all");
    if (env.term_triggers[1] != (600 + mid - 1) / mid) fail("N = mid miscounted in the model");
    if (env.term_triggers[3] != 1) fail("N = 65535 passed more than once");
    // New N from the next pass.
    env.set_term(1, 16'h1, 16'h0, 1, 1'b1, 3);
    apply_settings();
    masks.delete();
    for (int idx = 0; idx < 100; idx++) masks.push_back(16'h1);
    script_sets(masks, 1);
    wait_script();
    env.finish();
  endtask

  // Short rate gates, counters exact across gates and read as consistent sets; gates ended
  // early by CMD; one-period gates.
  task test_counters();
    int unsigned seq, last_seq;
    bit consistent;
    for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, range(0, 1));
    for (int t = 0; t < 4; t++) random_term(t, 1'b0);
    random_grant();
    last_seq = 0;
    for (int round = 0; round < 12; round++) begin
      // Gates of one period up to longer than a whole set of reads.
      env.write(cedar_coinc_pkg::REG_RATE_GATE, (round % 4 == 3) ? 1 : range(8, 120));
      if (round == 0) apply_settings();
      repeat (range(
          2, 5
      )) begin
        env.wait_cycles(range(1, 200));
        env.read_latched_set(consistent, seq);
        if (seq < last_seq) fail("GATE_SEQ went backwards");
        last_seq = seq;
        if (range(0, 2) == 0) env.restart_gate();
      end
    end
    if (last_seq < 20) fail($sformatf("only %0d gates latched", last_seq));
    if (env.consistent_sets < 5)
      fail($sformatf("only %0d consistent latched sets", env.consistent_sets));
    env.finish();
  endtask

  // Settings written at random moments of running gates: they apply at the next gate start,
  // the active set never a mix (every trigger is checked against the model).
  task test_mid_gate_writes();
    for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, 1'b1);
    for (int t = 0; t < 4; t++) random_term(t);
    env.write(cedar_coinc_pkg::REG_RATE_GATE, range(20, 60));
    random_grant();
    apply_settings();
    repeat (300) begin
      int unsigned ch = range(0, channels - 1);
      env.wait_cycles(range(0, 60));
      case (range(
          0, 6
      ))
        0: random_channel(ch, range(0, 3) != 0);
        1: env.set_gate(ch, range(1, 64));
        2: random_term(range(0, 3));
        3:
        env.write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * range(0, 3) + 2), {
                  19'h0, 5'(range(1, 3)), 7'h0, 1'(range(0, 3) != 0)});
        4: env.write(cedar_coinc_pkg::REG_RATE_GATE, range(1, 80));
        5: env.write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * range(0, 3) + 3), range(1, 4));
        default: env.write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * range(0, 3)), rng.next32());
      endcase
    end
    env.wait_periods(200);
    if (env.gate_starts < 20) fail($sformatf("only %0d gate starts", env.gate_starts));
    if (env.triggers_expected < 20) fail($sformatf("only %0d triggers", env.triggers_expected));
    env.finish();
  endtask

  // Reset in operation, at random moments, with blocks and records in flight.
  task test_reset_op();
    repeat (4) begin
      for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, 1'b1);
      for (int t = 0; t < 4; t++) random_term(t);
      env.write(cedar_coinc_pkg::REG_RATE_GATE, range(10, 100));
      random_grant();
      apply_settings();
      env.wait_periods(range(300, 3000));
      env.reset_dut(range(1, 10), range(0, 1));
      env.wait_cycles(range(4, 12));
    end
    for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, 1'b0);
    for (int t = 0; t < 4; t++) random_term(t, 1'b0);
    apply_settings();
    env.wait_periods(1500);
    if (env.resets < 5) fail("reset count");
    if (env.triggers_expected < 100) fail($sformatf("only %0d triggers", env.triggers_expected));
    env.finish();
  endtask

  // From random initial state (the simulator's random reset values), a reset of one cycle
  // with garbage on the bus and strobe, then operation.
  task test_random_init();
    env.reset_dut(1, 1'b1);
    env.wait_cycles(range(3, 8));
    for (int ch = 0; ch < int'(channels); ch++) random_channel(ch, 1'b1);
    for (int t = 0; t < 4; t++) random_term(t, 1'b0);
    // Term 0 fires on every hit of one channel with a one-period gate.
    begin
      int unsigned ch = range(0, channels - 1);
      env.set_gate(ch, 1);
      env.set_term(0, 16'(1 << ch), 16'h0, 1, 1'b1, 1);
    end
    apply_settings();
    env.wait_periods(2000);
    if (env.triggers_expected < 50) fail($sformatf("only %0d triggers", env.triggers_expected));
    env.finish();
  endtask

  // Writes and reads timed to the cycle around the edges where settings load and the latched
  // set changes: a CH_LEVEL write ending 5 cycles before to 5 after a gate's first capture
  // edge (one ending at that edge waits for the next gate), a CMD restart ending around a
  // capture edge, and GATE_SEQ reads whose setup cycle ends 2 before to 2 after the stage 5
  // edge of a gate's first period. Channel 0 alternates across level 8000 at every set, so
  // whether it hits shows which level a period used.
  task test_boundary();
    localparam int unsigned RATE = 6;
    coinc_reg_result_t result;
    int unsigned at_start = 0;
    bit [31:0] level_hit = {18'h64, 14'd8000};
    bit [31:0] level_miss = {18'h64, 14'd9500};
    bit toggle = 1'b0;
    env.master.idle_max = 0;
    directed_setup(1);
    source.mode[0] = coinc_source::MODE_ALTERNATE;
    source.idle_code[0] = LOW;
    source.high_code[0] = HIGH;
    env.set_term(0, 16'h1, 16'h0, 1, 1'b1, 1);
    env.write(cedar_coinc_pkg::REG_RATE_GATE, RATE);
    apply_settings();
    for (int round = 0; round < 3; round++) begin
      for (longint offset = -5; offset <= 5; offset++) begin
        longint unsigned next = env.last_gate_start + 4 * RATE;
        while (next + offset < bench_cycle() + 8) next += 4 * RATE;
        env.at_edge(next + offset - 3);
        toggle = !toggle;
        env.master.transfer(1'b1, cedar_coinc_pkg::REG_CH_LEVEL_BASE,
                            toggle ? level_miss : level_hit, result);
        if (result.done_cycle != next + offset)
          fail($sformatf("bench: write ended at %0d, aimed at %0d", result.done_cycle, next + offset
               ));
        if (offset == 0) at_start++;
        env.wait_periods(range(1, 2 * RATE));
      end
      for (longint offset = -4; offset <= 4; offset++) begin
        longint unsigned next = env.last_gate_start + 4 * RATE;
        while (next + offset < bench_cycle() + 8) next += 4 * RATE;
        env.at_edge(next + offset - 3);
        env.master.transfer(1'b1, cedar_coinc_pkg::REG_CMD, 32'h1, result);
        env.wait_periods(range(1, RATE));
      end
      for (longint offset = -2; offset <= 2; offset++) begin
        longint unsigned next = env.last_gate_start + 4 * RATE;
        while (next + 5 + offset < bench_cycle() + 8) next += 4 * RATE;
        env.at_edge(next + 5 + offset - 2);
        env.master.transfer(1'b0, cedar_coinc_pkg::REG_GATE_SEQ, 32'h0, result);
        env.master.transfer(1'b0, cedar_coinc_pkg::REG_CH_HITS_BASE, 32'h0, result);
      end
    end
    if (at_start != 3) fail("no write ended at a gate's first capture edge");
    if (env.triggers_expected < 20) fail($sformatf("only %0d triggers", env.triggers_expected));
    env.finish();
  endtask

  // Bursts of coincidences, each followed by a quiet spell and a flush (CMD bit 1): the open
  // block is closed padded and exposed; sometimes two flushes back to back (the second is
  // passed on after the first and finds nothing open), sometimes a flush with nothing open.
  task test_flush();
    bit [31:0] data;
    int unsigned exposed_before;
    directed_setup(1);
    env.set_term(0, 16'h1, 16'h0, 1, 1'b1, 1);
    apply_settings();
    source.idle_code[0] = LOW;
    random_grant();
    for (int round = 0; round < 8; round++) begin
      int unsigned waited = 0;
      source.mode[0] = coinc_source::MODE_ALTERNATE;
      env.wait_periods(range(2, 400));
      source.mode[0] = coinc_source::MODE_SCRIPT;
      env.wait_periods(8);
      exposed_before = env.consumer.exposed;
      env.write(cedar_coinc_pkg::REG_CMD, 32'h2);
      if (range(0, 2) == 0) env.write(cedar_coinc_pkg::REG_CMD, 32'h2);
      do begin
        env.read(cedar_coinc_pkg::REG_STATUS, data);
        waited++;
        if (waited > 2000) fail("flush never completed");
      end while (data[cedar_coinc_pkg::STATUS_FLUSH_BIT] || env.consumer.exposed == exposed_before);
      if (ccm_dpi_items_left(env.model) != 0)
        fail($sformatf("%0d records not in a block after the flush", ccm_dpi_items_left(env.model)
             ));
      if (range(0, 2) == 0) begin
        // Nothing open: the flush exposes nothing.
        exposed_before = env.consumer.exposed;
        env.write(cedar_coinc_pkg::REG_CMD, 32'h2);
        env.wait_cycles(600);
        if (env.consumer.exposed != exposed_before)
          fail("a flush with nothing open exposed a block");
      end
    end
    if (env.blocks_checked < 8) fail($sformatf("only %0d blocks", env.blocks_checked));
    env.finish();
  endtask

  // The consumer stops releasing slots: the writer's ring fills (STATUS bit 0), the record
  // FIFO behind it fills and drops whole records, counted and flagged on the next one pushed;
  // trigger_o keeps every trigger. Then the consumer catches up and every block is checked.
  task test_ring_full();
    bit [31:0] data;
    int unsigned polls = 0;
    env.drops_allowed = 1'b1;
    directed_setup(1);
    env.set_term(0, 16'h1, 16'h0, 1, 1'b1, 1);
    env.set_term(1, 16'h2, 16'h0, 1, 1'b1, 1);
    apply_settings();
    source.mode[0] = coinc_source::MODE_ALTERNATE;
    source.idle_code[0] = LOW;
    source.high_code[0] = HIGH;
    if (channels > 1) begin
      source.mode[1] = coinc_source::MODE_PULSES;
      source.idle_code[1] = LOW;
      source.rate[1] = 20000;
      source.amp_min[1] = HIGH;
      source.amp_max[1] = HIGH + 2000;
    end
    random_grant();
    env.consumer.hold = 1'b1;
    // Two records every four periods at most: the ring of ring_blocks blocks of 338 fills.
    do begin
      env.wait_periods(200);
      env.read(cedar_coinc_pkg::REG_STATUS, data);
      polls++;
      if (polls > 200) fail("the ring never showed full in STATUS");
    end while (!data[cedar_coinc_pkg::STATUS_RING_FULL_BIT]);
    env.wait_periods(400);
    env.read(cedar_coinc_pkg::REG_DROPPED, data);
    if (data == 0) fail("no record dropped while the ring was full");
    env.consumer.hold = 1'b0;
    env.wait_periods(3000);
    env.finish();
    if (ccm_dpi_records_dropped(env.model) == 0) fail("no drop seen in the blocks");
    $display("%s: ring full after %0d polls, %0d records dropped", name, polls,
             ccm_dpi_records_dropped(env.model));
  endtask

  // Grant withheld long enough that the record FIFO fills: whole records dropped and
  // counted, the next one flagged, trigger_o and counters unaffected.
  task test_overload();
    env.drops_allowed = 1'b1;
    directed_setup(1);
    env.set_term(0, 16'h1, 16'h0, 1, 1'b1, 1);
    apply_settings();
    source.mode[0] = coinc_source::MODE_ALTERNATE;
    source.idle_code[0] = LOW;
    source.high_code[0] = HIGH;
    env.wait_periods(20);
    env.sram.withhold_until = 1'b1;
    env.wait_periods(200);
    env.sram.withhold_until = 1'b0;
    env.wait_periods(400);
    env.sram.withhold_until = 1'b1;
    env.wait_periods(150);
    env.sram.withhold_until = 1'b0;
    env.wait_periods(100);
    env.finish();
    if (ccm_dpi_records_dropped(env.model) < 50)
      fail($sformatf("only %0d records dropped", ccm_dpi_records_dropped(env.model)));
  endtask
endclass
