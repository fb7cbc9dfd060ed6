// wave_tests: the cedar_wave tests, selected with +test=<name>. Each drives the block through
// the environment, which checks every trace, sample and block word against the model and the
// bus; each ends with the environment's final checks (counters exact, nothing left over) and
// TEST PASSED. Any mismatch ends the test with $fatal.
class wave_tests;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned READOUT_TARGET = 4500;

  wave_env env;
  wave_source source;
  cedar_rng_pkg::cedar_rng rng;
  string name;
  int unsigned seed;
  int unsigned channels;

  function new(int unsigned cfg_channels, int unsigned ring_blocks, cedar_addr_t ring_base,
               cedar_addr_t ctrl_base, int unsigned irq_pulse_cycles, virtual wave_pins_if pins,
               virtual cedar_mem_if mem, virtual cedar_reg_if regs, virtual wave_hook_if hook);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "sw_basic";
    channels = cfg_channels;
    env = new(name, cfg_channels, ring_blocks, ring_base, ctrl_base, pins, mem, regs, hook, seed);
    source = env.source;
    env.irq_cycles = irq_pulse_cycles;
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

  function bit [15:0] random_mask();
    bit [15:0] mask = 16'(rng.next32()) & all_channels();
    if (mask == 0) mask = 16'h1;
    return mask;
  endfunction

  task run();
    env.start();
    env.grant_always();
    env.reset_dut(range(4, 12));
    $display("%s: seed %0d, channels %0d", name, seed, channels);
    case (name)
      "model_selftest": test_model_selftest();
      "registers": test_registers();
      "sw_basic": test_sw_basic();
      "swap_positions": test_swap_positions();
      "back_to_back": test_back_to_back();
      "both_busy": test_both_busy();
      "window_edges": test_window_edges();
      "reg_during_capture": test_reg_during_capture();
      "self_trigger": test_self_trigger();
      "ext_latency": test_ext_latency();
      "ring_full": test_ring_full();
      "flush": test_flush();
      "reset_op": test_reset_op();
      "random_init": test_random_init();
      "random_mix": test_random_mix();
      "readout_target": test_readout_target();
      "sw_phase": test_sw_phase();
      "grant_stall": test_grant_stall();
      "lost_saturate": test_lost_saturate();
      "self_levels": test_self_levels();
      "ext_internal": test_ext_internal();
      "trigger_glitch": test_trigger_glitch();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
    $display("TEST PASSED");
  endtask

  // ---- helpers ----
  task setup(bit [2:0] ctrl, int unsigned pre, int unsigned win, bit [15:0] mask,
             int unsigned latency = 0);
    env.set_window(pre, win);
    env.reg_write(cedar_wave_pkg::REG_CHAN_MASK, {16'h0, mask});
    env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, latency);
    env.reg_write(cedar_wave_pkg::REG_CTRL, {29'h0, ctrl});
  endtask

  // External trigger with the set of timestamp row (which must not be on the bus yet).
  function void trigger_at(longint unsigned row);
    if (row <= source.driven_ts) fail($sformatf("trigger row %0d already driven", row));
    source.trigger_rows[row] = 1'b1;
  endfunction

  function longint unsigned next_free_row(int unsigned ahead = 2);
    return source.driven_ts + ahead;
  endfunction

  task wait_releases(int unsigned count, int unsigned timeout_cycles = 200_000);
    int unsigned target = env.releases + count;
    int unsigned waited = 0;
    while (env.releases < target) begin
      @(posedge env.pins.clk);
      waited++;
      if (waited > timeout_cycles) fail("no ring released");
    end
  endtask

  task wait_frozen(int unsigned count, int unsigned timeout_cycles = 200_000);
    int unsigned target = env.windows_frozen + count;
    int unsigned waited = 0;
    while (env.windows_frozen < target) begin
      @(posedge env.pins.clk);
      waited++;
      if (waited > timeout_cycles) fail("no window frozen");
    end
  endtask

  function void random_levels();
    for (int ch = 0; ch < int'(channels); ch++) begin
      int level;
      int hyst = range(0, 60);
      bit negative = source.negative[ch];
      if (source.mode[ch] == wave_source::MODE_COUNT) level = range(0, 16383);
      else if (negative) level = source.baseline[ch] - range(30, 400);
      else level = source.baseline[ch] + range(30, 400);
      if (level < 0) level = 0;
      if (level > 16383) level = 16383;
      self_level_words[ch] = {negative, 1'b0, 14'(hyst), 2'b00, 14'(level)};
    end
  endfunction

  bit [31:0] self_level_words[CH];

  task write_levels();
    for (int ch = 0; ch < int'(channels); ch++)
      env.reg_write(cedar_wave_pkg::REG_SELF_LEVEL + 8'(ch), self_level_words[ch]);
  endtask

  // ---- model selftest ----
  task test_model_selftest();
    int failures = cwm_dpi_selftest(0);
    if (failures != 0) fail($sformatf("model selftest: %0d checks failed", failures));
  endtask

  // ---- register map ----
  task test_registers();
    bit [31:0] data;
    bit [ 7:0] addr;
    env.reg_read(8'h00, data);
    if (data != 32'hCEDA_0310) fail($sformatf("ID reads 0x%08h", data));
    // Defined bits of every RW register, random values, read back (the monitor compares).
    repeat (40) begin
      env.reg_write(cedar_wave_pkg::REG_CTRL, rng.next32() & 32'h7);
      env.reg_write(cedar_wave_pkg::REG_CHAN_MASK, rng.next32() & 32'hFFFF);
      env.reg_write(cedar_wave_pkg::REG_SELF_MASK, rng.next32() & 32'hFFFF);
      env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, rng.next32() & 32'h3F);
      begin
        int unsigned win = range(1, 256);
        env.set_window(range(0, win - 1), win);
      end
      env.reg_write(cedar_wave_pkg::REG_SELF_LEVEL + 8'(range(0, channels - 1)),
                    rng.next32() & 32'hBFFF_3FFF);
      for (int a = 0; a <= 8'h2F; a++) begin
        if (a >= 8'h0F && a < 8'h20) continue;
        if (a >= 8'h20 + channels) continue;
        env.reg_read(8'(a), data);
      end
    end
    // Refused writes change nothing (the monitor compares the read-backs with the model).
    env.reg_write(cedar_wave_pkg::REG_WINDOW, 32'h0);  // W = 0
    env.reg_write(cedar_wave_pkg::REG_WINDOW, {7'h0, 9'd257, 16'h0});
    env.reg_write(cedar_wave_pkg::REG_WINDOW, {7'h0, 9'd511, 16'h0});
    env.reg_write(cedar_wave_pkg::REG_WINDOW, {7'h0, 9'd40, 8'h0, 8'd40});  // P = W
    env.reg_write(cedar_wave_pkg::REG_WINDOW, {7'h0, 9'd1, 8'h0, 8'd200});  // P > W
    env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, 32'd64);
    env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, 32'h8000_0001);
    env.reg_read(cedar_wave_pkg::REG_WINDOW, data);
    env.reg_read(cedar_wave_pkg::REG_EXT_LATENCY, data);
    // Read-only registers refuse writes.
    for (int a = 0; a <= 8'h0E; a++) begin
      if (a >= 1 && a <= 6) continue;
      env.reg_write(8'(a), rng.next32());
      env.reg_read(8'(a), data);
    end
    // CMD reads 0 and never refuses.
    env.reg_read(cedar_wave_pkg::REG_CMD, data);
    if (data != 0) fail("CMD does not read 0");
    // Unmapped: the gap after BLOCKS, SELF_LEVEL of absent channels, and above.
    for (int a = 8'h0F; a < 8'h20; a++) begin
      env.reg_write(8'(a), rng.next32());
      env.reg_read(8'(a), data);
    end
    for (int a = 8'h20 + channels; a < 8'h30; a++) begin
      env.reg_write(8'(a), rng.next32());
      env.reg_read(8'(a), data);
    end
    repeat (60) begin
      addr = 8'(range(8'h30, 8'hFF));
      if (rng.next32() % 2 == 0) env.reg_write(addr, rng.next32());
      else env.reg_read(addr, data);
    end
    if (env.master.max_wait != 0)
      fail($sformatf(
           "ready came %0d cycles into an access phase, expected the first cycle",
           env.master.max_wait
           ));
    if (env.reg_errors < 100) fail($sformatf("only %0d refused accesses seen", env.reg_errors));
    // The block still captures with what the writes left.
    setup(3'b010, 4, 12, all_channels());
    env.wait_rows(20);
    env.software_trigger();
    env.wait_rows(40);
    env.finish(1);
    $display("%s: %0d register accesses, %0d refused, longest access phase %0d cycles", name,
             env.reg_writes + env.reg_reads, env.reg_errors, env.master.max_wait + 1);
  endtask

  // ---- software triggers, random windows and grant ----
  task test_sw_basic();
    source.randomize_channels(50, 300);
    env.grant_random(70, 6);
    repeat (12) begin
      int unsigned win = range(1, 64);
      setup(3'b010, range(0, win - 1), win, random_mask());
      env.wait_rows(range(1, 300));
      env.software_trigger();
      if (rng.next32() % 3 == 0) env.software_trigger();  // merges or is lost
      env.wait_rows(range(0, 100));
    end
    env.finish(channels >= 4 ? 12 : 6);
  endtask

  // ---- triggers at every position relative to the ring hand-overs ----
  // A window A, then B at k rows after A's freeze (k from inside A's window to past P), then
  // a trigger on every row from B's freeze until a few rows after A's ring is released.
  task test_swap_positions();
    int unsigned configs[4][3] = '{'{8, 16, 0}, '{3, 5, 2}, '{0, 4, 0}, '{15, 16, 5}};
    source.randomize_channels(60, 0);
    env.grant_random(85, 4);
    foreach (configs[index]) begin
      int unsigned pre = configs[index][0];
      int unsigned win = configs[index][1];
      int unsigned latency = configs[index][2];
      int unsigned post = win - pre;
      setup(3'b001, pre, win, all_channels(), latency);
      for (int k = -2; k <= int'(pre) + 3; k++) begin
        longint unsigned row_a;
        longint unsigned freeze_a;
        int unsigned releases_before;
        env.wait_idle();
        // A must find its trigger row in the live ring, which may have just become live.
        env.wait_rows(latency + range(1, 3));
        row_a = next_free_row(2);
        trigger_at(row_a);
        // A's freeze decision is at its last row T + W - P - 1 or at its own row, whichever
        // is later (the trigger row is the capture row minus L).
        freeze_a = row_a;
        if (post - 1 > latency) freeze_a = row_a + (post - 1 - latency);
        if (longint'(freeze_a) + longint'(k) > longint'(row_a))
          trigger_at(longint'(freeze_a) + longint'(k));
        releases_before = env.releases;
        wait_frozen(1);
        env.wait_rows(1);
        // Every row until A's ring is released, then a few more.
        source.trigger_rate = 65536;
        while (env.releases == releases_before) @(posedge env.pins.clk);
        env.wait_rows(range(1, 4));
        source.trigger_rate = 0;
      end
    end
    env.finish(20);
  endtask

  // ---- a trigger every sample period ----
  task test_back_to_back();
    source.randomize_channels(50, 0);
    env.grant_random(90, 3);
    setup(3'b011, 2, 8, random_mask());
    source.trigger_rate = 65536;
    repeat (6) begin
      env.wait_rows(range(200, 600));
      env.software_trigger();
      setup(3'b011, range(0, 6), range(7, 20), random_mask(), range(0, 3));
      source.trigger_rate = 65536;
    end
    source.trigger_rate = 0;
    if (env.lost_total == 0) fail("no trigger was lost");
    env.finish(30);
    if (env.lost_flag_traces == 0) fail("no trace carried the lost flag");
  endtask

  // ---- both rings busy: triggers lost, counted and flagged ----
  task test_both_busy();
    source.randomize_channels(50, 0);
    env.grant_random(80, 8);
    setup(3'b011, 32, 128, all_channels());
    env.wait_rows(300);
    repeat (3) begin
      longint unsigned row;
      env.wait_idle();
      row = next_free_row(2);
      trigger_at(row);
      // B soon after A's freeze, in the other ring; then triggers while both are busy.
      trigger_at(row + 96 + range(1, 40));
      for (int index = 0; index < 20; index++) trigger_at(row + 300 + 7 * index);
      env.wait_rows(500);
    end
    if (env.lost_total < 20) fail($sformatf("only %0d triggers lost", env.lost_total));
    env.finish(3 * 2 * int'(channels));
    if (env.lost_flag_traces == 0 || env.short_flag_traces == 0)
      fail($sformatf(
           "traces with the lost flag %0d, with the short flag %0d: expected some of each",
           env.lost_flag_traces,
           env.short_flag_traces
           ));
  endtask

  // ---- P = 0, P = W - 1, W = 1, W = 256 ----
  task test_window_edges();
    int unsigned cases[6][2] = '{'{0, 1}, '{0, 256}, '{255, 256}, '{0, 2}, '{1, 2}, '{0, 0}};
    source.randomize_channels(60, 200);
    env.grant_random(90, 4);
    env.wait_rows(260);
    foreach (cases[index]) begin
      int unsigned pre = cases[index][0];
      int unsigned win = cases[index][1];
      if (win == 0) begin
        win = range(3, 255);
        pre = win - 1;
      end
      setup(3'b011, pre, win, random_mask());
      repeat (3) begin
        env.wait_idle();
        env.wait_rows(range(0, 300));
        if (rng.next32() % 2 == 0) env.software_trigger();
        else trigger_at(next_free_row(range(2, 5)));
        env.wait_rows(win + 2);
      end
    end
    env.finish(channels >= 4 ? 12 : 6);
  endtask

  // ---- register writes while windows are captured: they take effect at the next window ----
  task test_reg_during_capture();
    source.randomize_channels(50, 400);
    random_levels();
    write_levels();
    env.grant_random(80, 5);
    setup(3'b111, 10, 40, all_channels());
    env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
    source.trigger_rate = 600;
    repeat (400) begin
      int unsigned choice = range(0, 7);
      int unsigned win = range(1, 80);
      case (choice)
        0: env.set_window(range(0, win - 1), win);
        1: env.reg_write(cedar_wave_pkg::REG_CHAN_MASK, {16'h0, random_mask()});
        2: env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, range(0, 20));
        3: env.reg_write(cedar_wave_pkg::REG_CTRL, {29'h0, 3'(range(1, 7))});
        4: env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
        5: begin
          int unsigned ch = range(0, channels - 1);
          random_levels();
          env.reg_write(cedar_wave_pkg::REG_SELF_LEVEL + 8'(ch), self_level_words[ch]);
        end
        6: env.software_trigger();
        default: begin
          // Counters read while windows run (bounded by the model's values around the read).
          bit [31:0] data;
          env.reg_read(8'(range(cedar_wave_pkg::REG_ACCEPTED, cedar_wave_pkg::REG_DEAD)), data);
        end
      endcase
      env.wait_cycles(range(0, 30));
    end
    source.trigger_rate = 0;
    env.finish(20);
  endtask

  // ---- self-trigger: levels, polarity, hysteresis ----
  task test_self_trigger();
    source.randomize_channels(0, 0);
    for (int ch = 0; ch < int'(channels); ch++) begin
      source.baseline[ch] = source.negative[ch] ? range(9000, 15000) : range(500, 6000);
      source.noise[ch] = range(0, 30);
      source.rate[ch] = range(100, 800);
      source.amp_min[ch] = 50;
      source.amp_max[ch] = 3000;
    end
    source.rail_rate = 40;
    random_levels();
    write_levels();
    env.grant_random(85, 4);
    setup(3'b100, 4, 16, random_mask());
    env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, all_channels()});
    repeat (8) begin
      env.wait_rows(range(300, 900));
      random_levels();
      write_levels();
      env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
    end
    env.reg_write(cedar_wave_pkg::REG_CTRL, 32'h0);  // comparators keep running, nothing counts
    env.wait_rows(300);
    env.reg_write(cedar_wave_pkg::REG_CTRL, 32'h4);
    env.wait_rows(600);
    env.finish(channels >= 4 ? 20 : 8);
  endtask

  // ---- self-trigger comparators at their boundaries: codes at and beside the level and the
  // re-arm level of each channel, levels near both rails (clamped re-arm levels) ----
  task test_self_levels();
    env.grant_random(90, 3);
    for (int ch = 0; ch < int'(channels); ch++) begin
      int level;
      int hyst = (rng.next32() % 4 == 0) ? 0 : range(1, 60);
      bit negative = rng.next32() [0];
      int points[$];
      // Channel 0 gets a level that can fire (a clamped re-arm level at a rail never re-arms).
      int unsigned where = (ch == 0) ? 2 : range(0, 3);
      case (where)
        0: level = range(0, 40);
        1: level = range(16343, 16383);
        default: level = range(100, 16283);
      endcase
      self_level_words[ch] = {negative, 1'b0, 14'(hyst), 2'b00, 14'(level)};
      points = '{
          level - hyst - 1,
          level - hyst,
          level - hyst + 1,
          level - 1,
          level,
          level + 1,
          level + hyst - 1,
          level + hyst,
          level + hyst + 1,
          0,
          16383
      };
      source.mode[ch] = wave_source::MODE_SCRIPT;
      source.baseline[ch] = negative ? 16383 : 0;
      for (int index = 0; index < 1500; index++) begin
        int code = points[range(0, points.size()-1)];
        if (code < 0) code = 0;
        if (code > 16383) code = 16383;
        source.script[ch].push_back(code);
      end
    end
    write_levels();
    setup(3'b100, 0, 1, 16'(1 << range(0, channels - 1)));
    env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, all_channels()});
    env.wait_rows(700);
    env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
    env.wait_rows(900);
    if (env.accepted_total < 100)
      fail($sformatf("only %0d self-triggered windows", env.accepted_total));
    env.finish(100);
  endtask

  // ---- an external trigger with L > 0 and an internal one on the same row: the external one
  // is taken, the internal one lost and counted in the next window's header ----
  task test_ext_internal();
    env.master.idle_max = 0;
    source.randomize_channels(100, 0);
    env.grant_random(90, 3);
    for (int round = 0; round < 4; round++) begin
      setup(3'b011, range(0, 2), range(3, 6), random_mask(), range(1, 6));
      for (int phase = 0; phase < 12; phase++) begin
        longint unsigned row;
        env.wait_idle();
        env.wait_rows(8);
        row = next_free_row(3);
        trigger_at(row);
        // A software trigger written at each cycle around the external trigger's row.
        env.wait_row_driven(row - 1);
        env.wait_cycles(phase);
        env.software_trigger();
        env.wait_rows(12);
      end
    end
    if (env.lost_total == 0) fail("no trigger lost");
    env.finish(20);
    if (env.lost_flag_traces == 0) fail("no trace carried the lost flag");
  endtask

  // ---- one-cycle pulses on trigger_i at random cycles: only those in a strobe cycle count ----
  task test_trigger_glitch();
    source.randomize_channels(80, 0);
    env.grant_random(90, 3);
    setup(3'b001, 2, 8, random_mask(), range(0, 3));
    source.glitch_rate = 1200;
    env.wait_rows(3000);
    source.glitch_rate = 0;
    if (env.accepted_total < 20) fail($sformatf("only %0d triggers accepted", env.accepted_total));
    env.finish(20);
  endtask

  // ---- external latency, with L + P beyond the ring ----
  task test_ext_latency();
    source.randomize_channels(70, 0);
    env.grant_random(85, 4);
    repeat (14) begin
      int unsigned win = range(1, 256);
      int unsigned pre = range(0, win - 1);
      if (rng.next32() % 3 == 0) begin
        win = 256;
        pre = range(200, 255);
      end
      setup(3'b011, pre, win, random_mask(), range(0, 63));
      env.wait_idle();
      env.wait_rows(range(0, 300));
      trigger_at(next_free_row(range(2, 4)));
      if (rng.next32() % 2 == 0) env.software_trigger();  // same row or near: lost or first
      env.wait_rows(win + 70);
    end
    env.finish(channels >= 4 ? 14 : 5);
  endtask

  // ---- consumer stalls: the writer's ring fills, whole traces are dropped and counted ----
  task test_ring_full();
    source.randomize_channels(50, 0);
    env.drops_allowed = 1'b1;
    env.grant_random(90, 3);
    setup(3'b010, 32, 128, all_channels());
    env.consumer.hold = 1'b1;
    repeat (12) begin
      env.wait_idle();
      env.wait_rows(range(0, 20));
      env.software_trigger();
      env.wait_rows(130);
    end
    env.wait_idle();
    env.consumer.hold = 1'b0;
    repeat (3) begin
      env.wait_idle();
      env.software_trigger();
      env.wait_rows(130);
    end
    env.finish(10);
    if (env.traces_dropped == 0 || env.gap_flag_traces == 0)
      fail($sformatf(
           "with the ring held full: %0d traces dropped, %0d with the gap flag",
           env.traces_dropped,
           env.gap_flag_traces
           ));
  endtask

  // ---- flush: nothing open, an open block, during a readout ----
  task test_flush();
    int unsigned exposed;
    source.randomize_channels(50, 0);
    env.grant_random(80, 4);
    setup(3'b010, 8, 32, random_mask());
    env.wait_rows(50);
    exposed = env.consumer.exposed;
    env.flush();
    env.wait_cycles(3000);
    if (env.consumer.exposed != exposed) fail("a flush with nothing open exposed a block");
    repeat (4) begin
      env.software_trigger();
      env.wait_rows(range(26, 40));  // the readout may still run: the flush waits for it
      env.flush();
      env.wait_idle();
      env.wait_cycles(3000);
    end
    if (env.padded_blocks < 4) fail($sformatf("only %0d padded blocks", env.padded_blocks));
    env.finish(4);
  endtask

  // ---- reset in operation ----
  task test_reset_op();
    source.randomize_channels(50, 300);
    env.grant_random(75, 6);
    repeat (4) begin
      int unsigned win = range(8, 200);
      setup(3'b011, range(0, win - 1), win, random_mask(), range(0, 10));
      source.trigger_rate = 200;
      env.wait_cycles(range(500, 6000));
      env.reset_dut(range(2, 20), 1'b1);
      source.trigger_rate = 0;
    end
    setup(3'b011, 5, 30, all_channels());
    env.wait_rows(40);
    env.software_trigger();
    source.trigger_rate = 300;
    env.wait_rows(2000);
    source.trigger_rate = 0;
    env.finish(channels);
  endtask

  // ---- random initial state: garbage on every input in reset, then a random run ----
  task test_random_init();
    env.reset_dut(range(2, 30), 1'b1);
    source.randomize_channels(50, 300);
    env.grant_random(80, 5);
    setup(3'b011, 6, 30, random_mask(), range(0, 4));
    source.trigger_rate = 300;
    env.wait_rows(3000);
    source.trigger_rate = 0;
    env.finish(1);
  endtask

  // ---- long random mix ----
  task test_random_mix();
    int unsigned ops;
    if (!$value$plusargs("ops=%d", ops)) ops = 300;
    source.randomize_channels(40, 300);
    source.rail_rate = 30;
    random_levels();
    write_levels();
    env.grant_random(80, 6);
    setup(3'b111, 10, 40, random_mask());
    env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
    for (int op = 0; op < int'(ops); op++) begin
      int unsigned choice = range(0, 11);
      int unsigned win = range(1, 256);
      case (choice)
        0:  env.set_window(range(0, win - 1), win);
        1:  env.reg_write(cedar_wave_pkg::REG_CHAN_MASK, {16'h0, random_mask()});
        2:  env.reg_write(cedar_wave_pkg::REG_EXT_LATENCY, range(0, 63));
        3:  env.reg_write(cedar_wave_pkg::REG_CTRL, {29'h0, 3'(range(0, 7))});
        4:  env.reg_write(cedar_wave_pkg::REG_SELF_MASK, {16'h0, random_mask()});
        5: begin
          random_levels();
          write_levels();
        end
        6:  env.software_trigger();
        7:  source.trigger_rate = (rng.next32() % 4 == 0) ? 65536 : range(0, 2000);
        8:  env.grant_random(range(30, 100), range(1, 20));
        9:  env.flush();
        10: if (rng.next32() % 8 == 0) env.reset_dut(range(2, 10), 1'b1);
        default: begin
          bit [31:0] data;
          env.reg_read(8'(range(0, 8'h2F)), data);
        end
      endcase
      env.wait_cycles(range(0, 400));
    end
    source.trigger_rate = 0;
    env.finish(20);
  endtask

  // ---- grant withheld for long stretches: the readout waits, the frozen ring stays held,
  // triggers are lost and counted, and no trace is dropped or cut ----
  task test_grant_stall();
    source.randomize_channels(50, 0);
    env.grant_random(90, 4);
    setup(3'b011, 20, 100, all_channels());
    env.wait_rows(120);
    repeat (3) begin
      int unsigned lost_before = env.lost_total;
      env.software_trigger();
      env.wait_rows(range(90, 200));
      env.sram.withhold_until = 1'b1;
      source.trigger_rate = 2000;
      env.wait_cycles(range(8000, 20000));
      source.trigger_rate = 0;
      env.sram.withhold_until = 1'b0;
      if (env.lost_total == lost_before) fail("no trigger lost while grant was withheld");
      env.wait_idle();
    end
    env.finish(3 * channels);
    if (env.traces_dropped != 0) fail("traces dropped with the ring not full");
  endtask

  // ---- more than 65535 triggers lost before one window: its header count saturates ----
  task test_lost_saturate();
    env.grant_always();
    setup(3'b001, 0, 1, 16'h1);
    env.wait_rows(10);
    trigger_at(next_free_row(2));
    env.wait_rows(3);
    // The frozen ring cannot be read while grant is withheld; a trigger every period is lost.
    env.sram.withhold_until = 1'b1;
    env.wait_rows(4);
    trigger_at(next_free_row(2));
    env.wait_rows(5);
    source.trigger_rate = 65536;
    env.wait_rows(66_000);
    source.trigger_rate = 0;
    env.sram.withhold_until = 1'b0;
    env.wait_idle();
    env.wait_rows(4);
    trigger_at(next_free_row(2));
    env.wait_rows(10);
    if (env.lost_total < 65536) fail($sformatf("only %0d triggers lost", env.lost_total));
    env.finish(3);
    if (env.max_lost_count != 16'hFFFF)
      fail($sformatf(
           "largest lost count in a header %0d, expected the saturated 65535", env.max_lost_count));
  endtask

  // ---- software trigger written at every cycle of the sample period ----
  // With no idle cycles the transfer's ready comes two edges after it starts; the trigger row
  // is the first whose cycle 2 comes after the ready cycle, so each phase is pinned.
  task test_sw_phase();
    env.master.idle_max = 0;
    source.randomize_channels(100, 0);
    setup(3'b010, 0, 1, all_channels());
    env.wait_rows(10);
    for (int round = 0; round < 3; round++) begin
      for (int phase = 0; phase < 8; phase++) begin
        env.wait_idle();
        env.wait_rows(2);
        while (env.since_capture != 1) @(posedge env.pins.clk);
        env.wait_cycles(phase);
        env.software_trigger();
        if (round == 2) env.software_trigger();  // a second one: merged or lost
        env.wait_rows(3);
      end
    end
    env.finish(16 * channels);
  endtask

  // ---- readout target: 16 x 256 window, grant always high ----
  task test_readout_target();
    int unsigned worst = 0;
    int unsigned measured = 0;
    source.randomize_channels(50, 200);
    env.grant_always();
    setup(3'b010, 64, 256, all_channels());
    env.wait_rows(300);
    repeat (3) begin
      env.wait_idle();
      env.wait_rows(range(0, 50));
      env.software_trigger();
      env.wait_rows(200);
    end
    env.finish(3 * channels);
    foreach (env.readout_cycles[window]) begin
      measured++;
      if (env.readout_cycles[window] > worst) worst = env.readout_cycles[window];
      $display(
          "%s: window %0d: %0d traces of %0d rows, last row's capture edge to last word's grant %0d cycles",
          name, window, env.window_traces[window], env.window_rows[window],
          env.readout_cycles[window]);
    end
    if (measured != 3) fail($sformatf("%0d windows measured, expected 3", measured));
    $display(
        "%s: readout of a %0d-channel, 256-sample window with grant always high: %0d cycles (target at most %0d)",
        name, channels, worst, READOUT_TARGET);
    if (channels == 16 && worst > READOUT_TARGET)
      fail($sformatf("readout took %0d cycles, target at most %0d", worst, READOUT_TARGET));
  endtask
endclass
