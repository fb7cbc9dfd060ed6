// dp_tests: the datapath bench's tests. Each schedules stimulus, coefficient writes, run
// changes and resets; the environments check every output on every edge. A test then drains
// the datapaths, checks that it exercised what it is for, and prints TEST PASSED.
class dp_tests;
  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned FULL = int'(cedar_pkg::SAMPLE_FULL_SCALE);
  // Peak resolution target: 12 effective bits (Channel datapath, peak detector).
  localparam real TARGET_BITS = 12.0;

  dp_env envs[$];
  dp_ctrl ctrl;
  dp_rng rng;
  virtual dp_if clock_vif;

  function new(dp_ctrl ctrl, dp_rng rng, virtual dp_if clock_vif);
    this.ctrl = ctrl;
    this.rng = rng;
    this.clock_vif = clock_vif;
  endfunction

  function void add_env(dp_env env);
    envs.push_back(env);
  endfunction

  function void require(bit condition, string what);
    if (!condition) $fatal(1, "test did not exercise its purpose: %s", what);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Time and reset
  // ---------------------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clock_vif.clk_i);
  endtask

  task automatic wait_periods(int unsigned count);
    wait_cycles(SLOTS * count);
  endtask

  function longint unsigned now_ts();
    return envs[0].ts_now;
  endfunction

  task automatic wait_until_ts(longint unsigned ts);
    while (now_ts() < ts) @(negedge clock_vif.clk_i);
  endtask

  // Asserts reset asynchronously inside a cycle and releases it after a clock edge, as the
  // reset synchronizer does.
  task automatic reset_pulse(int unsigned cycles);
    @(negedge clock_vif.clk_i);
    #((0.05 + 0.3 * rng.uniform()) * 1ns);
    foreach (envs[index]) envs[index].vif.rst_ni = 1'b0;
    repeat (cycles) @(posedge clock_vif.clk_i);
    foreach (envs[index]) envs[index].vif.rst_ni <= 1'b1;
    @(negedge clock_vif.clk_i);
  endtask

  task automatic wait_writes_done(int unsigned limit_cycles = 20000);
    int unsigned waited = 0;
    foreach (envs[index]) begin
      while (!envs[index].writes_done()) begin
        @(negedge clock_vif.clk_i);
        if (++waited > limit_cycles) $fatal(1, "coefficient writes did not complete");
      end
    end
  endtask

  // Waits until everything that entered so far has left and been checked.
  task automatic drain();
    longint unsigned mark = envs[0].cycle;
    int unsigned waited = 0;
    foreach (envs[index]) begin
      while (!envs[index].drained_to(
          mark
      )) begin
        @(negedge clock_vif.clk_i);
        if (++waited > 4 * cedar_pkg::DP_LATENCY + 16)
          $fatal(
              1,
              "[%s] samples still in flight %0d cycles after the drain mark",
              envs[index].name,
              waited
          );
      end
    end
  endtask

  task automatic finish();
    wait_writes_done();
    drain();
    foreach (envs[index]) envs[index].report();
    require(envs[0].latency > 0, "no sample came out");
    foreach (envs[index]) begin
      longint unsigned out_valid = 0;
      foreach (envs[index].n_out_valid[slot]) out_valid += envs[index].n_out_valid[slot];
      // Every sample that left passed each stage output on its way (a reset may cut a sample
      // off between a stage and the output, never the other way round).
      for (int tap = 0; tap < TAP_COUNT; tap++)
      require(envs[index].n_tap_checks[tap] >= out_valid && out_valid > 0, $sformatf(
              "%s: stage %0d outputs compared for every sample", envs[index].name, tap));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------
  // Random pulses on one channel between two timestamps; sign +1, -1, or 0 for either.
  function void schedule_pulses(dp_env env, int slot, longint unsigned from_ts,
                                longint unsigned to_ts, int gap_low, int gap_high, real amp_low,
                                real amp_high, int sign, real fall_low = 4.0,
                                real fall_high = 60.0);
    longint unsigned ts = from_ts + longint'(rng.below(gap_high));
    while (ts < to_ts) begin
      real amp = amp_low * $pow(amp_high / amp_low, rng.uniform());
      real rise = 0.5 + 4.0 * rng.uniform();
      real fall = rise + fall_low + (fall_high - fall_low) * rng.uniform();
      int  pulse_sign = sign != 0 ? sign : (rng.chance(50) ? 1 : -1);
      env.src[slot].add_pulse(ts, pulse_sign * amp, rise, fall, rng.uniform());
      ts += longint'(rng.range(gap_low, gap_high));
    end
  endfunction

  function void random_coef_write(dp_env env, int slot);
    int unsigned k1, k2, threshold;
    // The extremes are a tenth each: a frozen section or a full-scale threshold silences the
    // channel until its next write.
    case (rng.below(
        10
    ))
      0: k1 = 0;  // freezes the section
      1: k1 = 'hFFFF;
      default: k1 = rng.range('h0400, 'hFFFF);
    endcase
    case (rng.below(
        10
    ))
      0: k2 = 1;
      1: k2 = 'hFFFF;
      default: k2 = rng.range('h0400, 'hFFFF);
    endcase
    case (rng.below(
        10
    ))
      0: threshold = 0;
      1: threshold = FULL;
      default: threshold = rng.range(20, 800);
    endcase
    env.write_coef(slot, k1, k2, threshold);
  endfunction

  function void random_cfg_write(dp_env env, int slot, bit negative);
    env.write_cfg(slot, rng.chance(85), negative, rng.below(16), rng.range(8, 400), rng.below(256));
  endfunction

  // Random traffic on every valid channel of every datapath for a timestamp window, with
  // long_pulses pulses longer than the long-pulse limit spread over it where it has room.
  // Ordinary pulses keep clear of a long pulse, so its plateau stays above the threshold.
  function void random_traffic(longint unsigned from_ts, longint unsigned to_ts,
                               int unsigned long_pulses = 1, int gap_high = 400);
    localparam longint unsigned CLEAR_BEFORE = 600;  // ordinary pulse tails decayed by then
    localparam longint unsigned CLEAR_AFTER = 200;  // plateau fall time constant 10 samples
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        longint unsigned cursor = from_ts;
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = 1000.0 + 14000.0 * rng.uniform();
        envs[index].src[slot].noise = 4.0 * rng.uniform();
        for (int unsigned pulse = 0; pulse < long_pulses; pulse++) begin
          longint unsigned share = (to_ts - from_ts) / longint'(long_pulses);
          longint unsigned start;
          int unsigned length;
          if (share <= 3 * envs[index].long_limit) break;
          length = rng.range(envs[index].long_limit * 11 / 10, envs[index].long_limit * 3 / 2);
          // anywhere in its share, so that a run cut short by a reset is not all long pulse
          start = from_ts + longint'(pulse) * share + 50 +
              longint'(rng.below(int'(share) - length - int'(CLEAR_AFTER) - 50));
          envs[index].src[slot].add_flat_pulse(start, 3000.0 + 5000.0 * rng.uniform(), length, 3.0,
                                               10.0);
          if (start > cursor + CLEAR_BEFORE)
            schedule_pulses(envs[index], slot, cursor, start - CLEAR_BEFORE, 15, gap_high, 4.0,
                            16000.0, 0);
          cursor = start + longint'(length) + CLEAR_AFTER;
        end
        if (to_ts > cursor)
          schedule_pulses(envs[index], slot, cursor, to_ts, 15, gap_high, 4.0, 16000.0, 0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task automatic run(string name);
    ctrl.run_req = 1'b1;
    case (name)
      "dc_steps": test_dc_steps();
      "dc_step_reseed": test_dc_step_reseed();
      "pulses": test_pulses();
      "amp_sweep": test_amp_sweep();
      "over_range": test_over_range();
      "simultaneous": test_simultaneous();
      "coef_mid_pulse": test_coef_mid_pulse();
      "coef_all": test_coef_all();
      "long_pulse": test_long_pulse();
      "gating": test_gating();
      "reset_op": test_reset_op();
      "random": test_random();
      "random_init": test_random_init();
      "throughput": test_throughput();
      default: $fatal(1, "unknown test '%s'", name);
    endcase
  endtask

  // DC offset steps of every size and sign, to the rails too, with several baseline shifts.
  task automatic test_dc_steps();
    int unsigned shifts[SLOTS] = '{0, 3, 6, 15};
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = real'(rng.range(200, 4000));
        envs[index].src[slot].noise = 1.0;
        envs[index].write_cfg(slot, 1'b1, 1'b0, shifts[(slot+index)%SLOTS], 64, 32);
      end
    end
    repeat (60) begin
      wait_periods(rng.range(100, 400));
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          real level = envs[index].src[slot].base;
          if (!envs[index].slot_valid(slot)) continue;
          case (rng.below(
              10
          ))
            0: level = 0.0;
            1: level = real'(FULL);
            2, 3, 4: level += real'(rng.range(-63, 63));  // within the guard
            5, 6: level += real'(rng.range(100, 5000));
            default: level -= real'(rng.range(100, 5000));
          endcase
          if (level < 0.0) level = 0.0;
          if (level > real'(FULL)) level = real'(FULL);
          envs[index].src[slot].base = level;
        end
      end
    end
    finish();
    foreach (envs[index]) require(envs[index].total_records() > 0, "records from DC steps");
  endtask

  // DC offset steps larger than the guard, up, down and up again, with positive and negative
  // channels: each step is frozen out like one long pulse (a long-pulse record when it goes the
  // channel's way, none when it goes against it), then the tracker re-seeds on the new level
  // and ordinary pulses are detected again.
  task automatic test_dc_step_reseed();
    localparam real BASE = 6000.0;
    localparam real STEP = 3000.0;
    localparam int unsigned SETTLE = 300;  // after the re-seed, for the filters to settle
    localparam int unsigned PULSE_WINDOW = 1500;
    real steps[3] = '{STEP, -2.0 * STEP, STEP};
    int unsigned longest = 0;
    longint unsigned ordinary[2][SLOTS];
    foreach (envs[index]) begin
      if (envs[index].long_limit > int'(longest)) longest = envs[index].long_limit;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].write_cfg(slot, 1'b1, slot % 2 == 1, 6, 64, 32);
        envs[index].src[slot].base  = BASE;
        envs[index].src[slot].noise = 1.0;
      end
    end
    wait_writes_done();
    foreach (steps[step]) begin
      longint unsigned pulses_from;
      wait_periods(50);
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!envs[index].slot_valid(slot)) continue;
          envs[index].src[slot].base += steps[step];
        end
      end
      pulses_from = now_ts() + longint'(longest) + SETTLE;
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!envs[index].slot_valid(slot)) continue;
          schedule_pulses(envs[index], slot, pulses_from, pulses_from + PULSE_WINDOW, 100, 300,
                          200.0, 2500.0, slot % 2 == 1 ? -1 : 1, 2.0, 8.0);
          ordinary[index][slot] = envs[index].n_records[slot] - envs[index].n_long_slot[slot];
        end
      end
      wait_until_ts(pulses_from + PULSE_WINDOW + 200);
      drain();
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          longint unsigned now_ordinary;
          if (!envs[index].slot_valid(slot)) continue;
          now_ordinary = envs[index].n_records[slot] - envs[index].n_long_slot[slot];
          require(now_ordinary >= ordinary[index][slot] + 3, $sformatf(
                  "%s slot %0d: pulses detected after step %0d", envs[index].name, slot, step));
        end
      end
    end
    finish();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        // positive channels see two steps their way, negative channels one
        longint unsigned expected = slot % 2 == 1 ? 1 : 2;
        if (!envs[index].slot_valid(slot)) continue;
        require(envs[index].n_long_slot[slot] == expected, $sformatf(
                "%s slot %0d: %0d long-pulse records for %0d steps its way",
                envs[index].name,
                slot,
                envs[index].n_long_slot[slot],
                expected
                ));
      end
    end
  endtask

  // Pulses of both polarities; negative channels configured negative, with a share of pulses
  // of the wrong polarity on each.
  task automatic test_pulses();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        bit negative = slot % 2 == 1;
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].write_cfg(slot, 1'b1, negative, 6, 64, 32);
        envs[index].src[slot].base  = 8000.0;
        envs[index].src[slot].noise = 2.0;
      end
    end
    wait_writes_done();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        schedule_pulses(envs[index], slot, now_ts() + 10, now_ts() + 12000, 30, 150, 20.0, 7500.0,
                        slot % 2 == 1 ? -1 : 1);
        schedule_pulses(envs[index], slot, now_ts() + 10, now_ts() + 12000, 800, 1500, 50.0, 3000.0,
                        slot % 2 == 1 ? 1 : -1);
      end
    end
    wait_until_ts(now_ts() + 12500);
    finish();
    foreach (envs[index])
      for (int slot = 0; slot < SLOTS; slot++)
        if (envs[index].slot_valid(slot))
          require(envs[index].n_records[slot] >= 30, $sformatf(
                  "%s slot %0d records", envs[index].name, slot));
  endtask

  // Peak resolution: pulses from 4 to 16000 codes through the reset coefficients; the rms
  // relative difference between the design's peak field and the peak of the exact filter.
  // The baseline tracker must let every pulse through whole: with a guard of 2 codes a pulse's
  // tail holds the tracker frozen for hundreds of samples, and a deviation that lasts the
  // long-pulse limit re-seeds it (specification, Baseline tracker). So each pulse starts only
  // after the previous one's tail has decayed to a quarter code and the tracker has settled
  // (its hold-off, or a last freeze of up to the shorter long-pulse limit ending in a re-seed
  // on the base line, and a time constant of its shift); then the tracker cannot re-seed before
  // a pulse's filtered peak, and the exact filter's peak of each record lies within a code of
  // the pulse's own ideal peak.
  task automatic test_amp_sweep();
    int unsigned amplitudes[] = '{
        4,
        5,
        6,
        8,
        10,
        13,
        16,
        25,
        40,
        63,
        100,
        160,
        250,
        400,
        630,
        1000,
        1600,
        2500,
        4000,
        6300,
        10000,
        16000
    };
    localparam int unsigned PULSES = 12;
    localparam real BASE = 200.0;  // base + 16000 stays below full scale: nothing clips
    localparam int unsigned GUARD = 2;
    localparam int unsigned HOLDOFF = 32;
    localparam int unsigned SHIFT = 6;
    localparam real RISE = 2.0;
    localparam real FALL = 64.0;
    localparam int unsigned JITTER = 40;  // pulse origins vary by up to this many samples
    localparam real RESIDUAL = 0.25;  // codes left of a tail when the next pulse starts
    // Rounding to integer codes (half a code through filters of unit DC gain and positive
    // impulse response) plus the residual tails.
    localparam real IDEAL_TOLERANCE = 1.0;
    localparam int unsigned K1 = int'(cedar_pkg::COEF_RESET.k1);
    localparam int unsigned K2 = int'(cedar_pkg::COEF_RESET.k2);
    real worst_bits = 1.0e9;
    real worst_ideal = 0.0;
    int unsigned settle = HOLDOFF + (1 << SHIFT);  // samples for the tracker after a tail
    int unsigned shortest_limit = envs[0].long_limit;
    foreach (envs[index])
      if (envs[index].long_limit < int'(shortest_limit)) shortest_limit = envs[index].long_limit;
    settle += shortest_limit;
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].write_cfg(slot, 1'b1, 1'b0, SHIFT, GUARD, HOLDOFF);
        envs[index].src[slot].base  = BASE;
        envs[index].src[slot].noise = 0.0;
      end
    end
    foreach (amplitudes[step]) begin
      int unsigned amp = amplitudes[step];
      int unsigned threshold = amp / 4 > 0 ? amp / 4 : 1;
      int unsigned spacing = int'($ceil(
          dp_source::tail_length(dp_source::make_pulse(0, real'(amp), RISE, FALL, 0.0), RESIDUAL)
      )) + JITTER + settle;
      longint unsigned start;
      longint unsigned rail_codes = 0;
      int pulses = 0;
      int count = 0;
      real sum_sq = 0.0, peak_sum = 0.0, rms, bits;
      real ideal[][SLOTS][$] = new[envs.size()];
      foreach (envs[index])
      for (int slot = 0; slot < SLOTS; slot++)
      if (envs[index].slot_valid(slot)) envs[index].write_coef(slot, K1, K2, threshold);
      wait_writes_done();
      wait_periods(spacing);
      foreach (envs[index]) begin
        envs[index].clear_resolution();
        rail_codes += envs[index].n_code_zero + envs[index].n_code_full;
      end
      ctrl.measuring = 1'b1;
      start = now_ts() + 20;
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!envs[index].slot_valid(slot)) continue;
          for (int pulse = 0; pulse < PULSES; pulse++) begin
            longint unsigned origin = start + longint'(pulse) * spacing;
            dp_pulse_t this_pulse;
            origin += longint'(rng.below(JITTER));
            this_pulse = dp_source::make_pulse(origin, real'(amp), RISE, FALL, rng.uniform());
            envs[index].src[slot].add(this_pulse);
            ideal[index][slot].push_back(dp_source::ideal_filtered_peak(this_pulse, K1, K2));
            pulses++;
          end
        end
      end
      wait_until_ts(start + PULSES * spacing + JITTER);
      drain();
      ctrl.measuring = 1'b0;
      foreach (envs[index]) begin
        sum_sq += envs[index].res_sum_sq;
        peak_sum += envs[index].res_peak_sum;
        count += envs[index].res_count;
        rail_codes -= envs[index].n_code_zero + envs[index].n_code_full;
      end
      require(rail_codes == 0, $sformatf("amplitude %0d: no code at a rail", amp));
      require(count == pulses, $sformatf(
              "amplitude %0d: %0d records for %0d pulses", amp, count, pulses));
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!envs[index].slot_valid(slot)) continue;
          require(envs[index].res_ref_peaks[slot].size() == ideal[index][slot].size(), $sformatf(
                  "amplitude %0d, %s slot %0d: one record per pulse", amp, envs[index].name, slot));
          foreach (ideal[index][slot][pulse]) begin
            real error = envs[index].res_ref_peaks[slot][pulse] - ideal[index][slot][pulse];
            if (error < 0.0) error = -error;
            if (error > worst_ideal) worst_ideal = error;
            require(error <= IDEAL_TOLERANCE, $sformatf(
                    "amplitude %0d, %s slot %0d, pulse %0d: exact filter peak %.3f, ideal %.3f",
                    amp,
                    envs[index].name,
                    slot,
                    pulse,
                    envs[index].res_ref_peaks[slot][pulse],
                    ideal[index][slot][pulse]
                    ));
          end
        end
      end
      rms  = $sqrt(sum_sq / count);
      bits = rms > 0.0 ? -$ln(rms) / $ln(2.0) : 99.0;
      if (bits < worst_bits) worst_bits = bits;
      $display("amplitude %5d codes: %0d pulses %0d apart, mean filtered peak %9.3f codes,", amp,
               count, spacing, peak_sum / count);
      $display("  rms error %.3e of the peak, effective bits %6.2f (target %.0f) %s", rms, bits,
               TARGET_BITS, bits >= TARGET_BITS ? "ok" : "BELOW TARGET");
    end
    $display("pulses seen whole: exact filter peaks within %.3f codes of the ideal pulses'",
             worst_ideal);
    finish();
    $display("worst effective bits over 4..16000 codes: %.2f (target %.0f)", worst_bits,
             TARGET_BITS);
    if (worst_bits < TARGET_BITS)
      $fatal(1, "peak resolution %.2f bits is below the %.0f-bit target", worst_bits, TARGET_BITS);
  endtask

  // Over-range codes 0 and 16383: clipped pulses, rails as baselines, noise touching them.
  task automatic test_over_range();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        case (slot)
          0: begin
            envs[index].src[slot].base = 8000.0;
            schedule_pulses(envs[index], slot, 50, 8000, 60, 200, 500.0, 30000.0, 1);
          end
          1: begin
            envs[index].write_cfg(slot, 1'b1, 1'b1, 6, 64, 32);
            envs[index].src[slot].base = 8000.0;
            schedule_pulses(envs[index], slot, 50, 8000, 60, 200, 500.0, 30000.0, -1);
          end
          2: begin
            envs[index].write_cfg(slot, 1'b1, 1'b1, 6, 64, 32);
            envs[index].src[slot].base  = real'(FULL) + 2.0;
            envs[index].src[slot].noise = 2.0;
            schedule_pulses(envs[index], slot, 50, 8000, 60, 200, 200.0, 16000.0, -1);
          end
          default: begin
            envs[index].src[slot].base  = -2.0;
            envs[index].src[slot].noise = 2.0;
            schedule_pulses(envs[index], slot, 50, 8000, 60, 200, 200.0, 20000.0, 1);
          end
        endcase
      end
    end
    wait_until_ts(8300);
    finish();
    foreach (envs[index]) begin
      require(envs[index].n_code_zero > 0 && envs[index].n_code_full > 0, $sformatf(
              "%s: codes 0 and 16383 on the input", envs[index].name));
      // slot 0 clips at 16383, slot 1 (negative pulses) at 0, inside the pulses
      require(envs[index].n_over_range_slot[0] > 0 && envs[index].n_over_range_slot[1] > 0,
              $sformatf("%s: over-range records from both rails", envs[index].name));
      require(envs[index].n_over_range > 0, "over-range records");
      require(envs[index].total_records() > envs[index].n_over_range, "in-range records");
    end
  endtask

  // Pulses starting together on all four channels: equal, different, and mixed polarity.
  task automatic test_simultaneous();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = 6000.0;
        envs[index].src[slot].noise = 1.0;
      end
    end
    for (int round = 0; round < 90; round++) begin
      longint unsigned start = now_ts() + 10;
      real amp = 30.0 + 8000.0 * rng.uniform();
      real frac = rng.uniform();
      bit mixed = round >= 60;
      if (round == 60) begin
        foreach (envs[index])
        for (int slot = 0; slot < SLOTS; slot++)
        if (envs[index].slot_valid(slot))
          envs[index].write_cfg(slot, 1'b1, slot % 2 == 1, 6, 64, 32);
        wait_writes_done();
      end
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          real this_amp = round < 30 ? amp : 30.0 + 5000.0 * rng.uniform();
          if (mixed && slot % 2 == 1) this_amp = -this_amp;
          envs[index].src[slot].add_pulse(start, this_amp, 2.0, 20.0, frac);
        end
      end
      wait_periods(160);
    end
    finish();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++)
      if (envs[index].slot_valid(slot))
        require(envs[index].n_records[slot] >= 85, $sformatf(
                "%s slot %0d records", envs[index].name, slot));
      require(envs[index].n_full_periods >= 20, "records on every slot in one period");
    end
  endtask

  // New coefficients (and sometimes a new channel configuration) in the middle of pulses.
  task automatic test_coef_mid_pulse();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = 3000.0;
        envs[index].src[slot].noise = 1.0;
      end
    end
    for (int round = 0; round < 80; round++) begin
      longint unsigned start = now_ts() + 10;
      foreach (envs[index])
      for (int slot = 0; slot < SLOTS; slot++)
      if (envs[index].slot_valid(slot))
        envs[index].src[slot].add_pulse(start + longint'(rng.below(8)),
                                        1500.0 + 8000.0 * rng.uniform(), 3.0, 120.0, rng.uniform());
      wait_until_ts(start + 4 + longint'(rng.below(150)));
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!envs[index].slot_valid(slot)) continue;
          if (rng.chance(25)) random_cfg_write(envs[index], slot, 1'b0);
          envs[index].write_coef(slot, rng.range('h0800, 'hFFFF), rng.range('h0800, 'hFFFF),
                                 rng.range(50, 1200));
        end
      end
      wait_until_ts(start + 700);
    end
    finish();
    foreach (envs[index]) begin
      require(envs[index].n_switches >= 80 * envs[index].valid_slots(), "switches");
      require(envs[index].total_records() > 0, "records");
      for (int delay = 1; delay <= SLOTS; delay++)
      require(envs[index].switch_delay[delay] > 0, $sformatf(
              "%s: a switch %0d cycles after its write", envs[index].name, delay));
    end
  endtask

  // A write on every channel at once, then a second write to each right behind it (held
  // until the first has drained), under pulse traffic.
  task automatic test_coef_all();
    random_traffic(0, 12000);
    foreach (envs[index]) envs[index].write_jitter = 1'b0;
    for (int round = 0; round < 100; round++) begin
      wait_periods(rng.range(5, 200));
      wait_cycles(rng.below(SLOTS));
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (envs[index].slot_valid(slot)) random_coef_write(envs[index], slot);
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (envs[index].slot_valid(slot) && rng.chance(60))
            random_cfg_write(envs[index], slot, rng.chance(20));
        end
      end
    end
    wait_until_ts(12000);
    finish();
    foreach (envs[index]) begin
      require(envs[index].n_waits > 0, "writes held while their channel was busy");
      require(envs[index].n_switches == envs[index].n_writes, "one switch per write");
      require(envs[index].n_applied == envs[index].n_switches, "one report per switch");
      for (int delay = 1; delay <= SLOTS; delay++)
      require(envs[index].switch_delay[delay] > 0, $sformatf(
              "%s: a switch %0d cycles after its write", envs[index].name, delay));
    end
  endtask

  // Pulses longer than long_pulse_limit (4096 on one datapath, 100 on the other), and just
  // shorter. After a pulse longer than the limit the tracker has re-seeded on its plateau and
  // needs the limit again to re-seed on the base line, so the next pulse waits for that.
  task automatic test_long_pulse();
    int unsigned lengths[] = '{6000, 2000, 4300, 3900};
    localparam int unsigned MARGIN = 800;
    localparam int unsigned SLOT_STRETCH = 37;  // each slot's pulse a little longer
    localparam int unsigned MIN_STEP = 6400;  // room for the short pulses of the other datapath
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = 2000.0;
        envs[index].src[slot].noise = 1.0;
      end
    end
    foreach (lengths[step]) begin
      longint unsigned start = now_ts() + 10;
      longint unsigned step_len = MIN_STEP;
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          int unsigned length;
          if (!envs[index].slot_valid(slot)) continue;
          length = envs[index].long_limit > 1000 ? lengths[step] + SLOT_STRETCH * slot :
              rng.range(40, 160);
          if (length > envs[index].long_limit &&
              length + envs[index].long_limit + MARGIN > step_len)
            step_len = length + envs[index].long_limit + MARGIN;
          envs[index].src[slot].add_flat_pulse(start, slot == 3 ? 16000.0 : 3000.0, length, 3.0,
                                               8.0);
          if (envs[index].long_limit <= 1000) begin
            for (int extra = 1; extra < 20; extra++)
            envs[index].src[slot].add_flat_pulse(start + 300 * extra, 3000.0, rng.range(40, 160),
                                                 3.0, 8.0);
          end
        end
      end
      wait_until_ts(start + step_len);
    end
    finish();
    foreach (envs[index]) begin
      require(envs[index].n_long > 0, "long-pulse records");
      require(envs[index].total_records() > envs[index].n_long, "ordinary records");
      require(envs[index].transitions[TR_LONG_IDLE] > 0, "end of a long pulse");
    end
  endtask

  // Run toggled at random periods and enable toggled per channel, under pulse traffic.
  task automatic test_gating();
    longint unsigned stop_ts = 16000;
    random_traffic(0, stop_ts);
    while (now_ts() < stop_ts) begin
      wait_periods(rng.range(10, 400));
      ctrl.run_req = rng.chance(50);
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (envs[index].slot_valid(slot) && rng.chance(30))
            envs[index].write_cfg(slot, rng.chance(50), 1'b0, 6, 64, 32);
        end
      end
    end
    ctrl.run_req = 1'b1;
    finish();
    foreach (envs[index]) begin
      require(envs[index].n_gated > 0, "emissions suppressed by run or enable");
      require(envs[index].total_records() > 0, "records emitted");
    end
  endtask

  // Reset in operation: mid-pulse, with a write pending, with a switching sample in flight.
  task automatic test_reset_op();
    for (int round = 0; round < 16; round++) begin
      longint unsigned start = now_ts();
      random_traffic(start, start + 3000);
      wait_periods(rng.range(50, 2000));
      foreach (envs[index])
      for (int slot = 0; slot < SLOTS; slot++)
      if (envs[index].slot_valid(slot) && rng.chance(50)) random_coef_write(envs[index], slot);
      wait_cycles(rng.below(30));
      reset_pulse(rng.range(1, 10));
      foreach (envs[index]) foreach (envs[index].src[slot]) envs[index].src[slot].clear();
    end
    random_traffic(now_ts(), now_ts() + 2000);
    wait_until_ts(now_ts() + 2000);
    finish();
    foreach (envs[index]) require(envs[index].n_resets == 16, "resets in operation");
  endtask

  // Everything at random: traffic, writes, run, resets. A random write (a polarity flip, a
  // full-scale threshold, a frozen section) would end nearly every pulse before the 4096-sample
  // long-pulse limit, so writes to a channel near one of its long pulses keep it detectable:
  // positive polarity, a threshold below the plateau, both sections moving.
  task automatic test_random();
    localparam int unsigned STEPS = 300;
    localparam longint unsigned HORIZON = 40000;
    localparam int unsigned LONG_PULSES = 3;
    localparam int GAP_HIGH = 120;
    localparam longint unsigned LONG_LEAD = 400;  // longer than the longest step
    random_traffic(now_ts(), now_ts() + HORIZON, LONG_PULSES, GAP_HIGH);
    for (int step = 0; step < STEPS; step++) begin
      wait_periods(rng.range(5, 300));
      // Stopped spells are short, so most pulses end in a running period.
      if (rng.chance(ctrl.run_req ? 10 : 40)) ctrl.run_req = !ctrl.run_req;
      foreach (envs[index]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          bit near_long;
          if (!envs[index].slot_valid(slot)) continue;
          near_long = envs[index].src[slot].near_long(now_ts(), LONG_LEAD);
          if (near_long && !envs[index].long_guard[slot]) begin
            long_pulse_write(envs[index], slot, 1'b1, 1'b1);
          end else begin
            bit coef = rng.chance(20);
            bit cfg = rng.chance(10);
            if (near_long) long_pulse_write(envs[index], slot, coef, cfg);
            else begin
              if (coef) random_coef_write(envs[index], slot);
              if (cfg) random_cfg_write(envs[index], slot, rng.chance(30));
            end
          end
          envs[index].long_guard[slot] = near_long;
        end
      end
      if (rng.chance(2)) begin
        reset_pulse(rng.range(1, 6));
        foreach (envs[index]) foreach (envs[index].src[slot]) envs[index].src[slot].clear();
        random_traffic(now_ts(), now_ts() + HORIZON, LONG_PULSES, GAP_HIGH);
      end
    end
    ctrl.run_req = 1'b1;
    finish();
    foreach (envs[index]) begin
      for (int kind = 0; kind < TR_COUNT; kind++)
      require(envs[index].transitions[kind] > 0, $sformatf(
              "%s peak transition %0d", envs[index].name, kind));
      require(envs[index].n_switches > 10, "switches");
      require(envs[index].total_records() > 100, "records");
    end
  endtask

  // Random writes that keep a positive long pulse above threshold in both sections.
  function void long_pulse_write(dp_env env, int slot, bit coef, bit cfg);
    if (coef)
      env.write_coef(slot, rng.range('h0400, 'hFFFF), rng.range('h0400, 'hFFFF), rng.range(20, 800
                     ));
    if (cfg)
      env.write_cfg(slot, rng.chance(85), 1'b0, rng.below(16), rng.range(8, 400), rng.below(256));
  endfunction

  // Short resets straight into traffic, several times: unreset datapath registers must not
  // reach an output before they are written.
  task automatic test_random_init();
    for (int round = 0; round < 8; round++) begin
      random_traffic(now_ts(), now_ts() + 1500);
      foreach (envs[index])
      for (int slot = 0; slot < SLOTS; slot++)
      if (envs[index].slot_valid(slot) && rng.chance(50)) random_coef_write(envs[index], slot);
      wait_until_ts(now_ts() + 1500);
      reset_pulse(rng.range(1, 3));
      foreach (envs[index]) foreach (envs[index].src[slot]) envs[index].src[slot].clear();
    end
    random_traffic(now_ts(), now_ts() + 500);
    wait_until_ts(now_ts() + 500);
    finish();
    foreach (envs[index]) require(envs[index].total_records() > 0, "records");
  endtask

  // All four slots busy every cycle for 20,000 periods with dense pulses: every valid input
  // sample must come out once.
  task automatic test_throughput();
    localparam int unsigned PERIODS = 20000;
    longint unsigned start;
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!envs[index].slot_valid(slot)) continue;
        envs[index].src[slot].base  = 4000.0;
        envs[index].src[slot].noise = 3.0;
        schedule_pulses(envs[index], slot, now_ts() + 4, now_ts() + longint'(PERIODS) + 100, 10, 40,
                        150.0, 3000.0, 1, 1.0, 3.0);
      end
    end
    wait_periods(2);
    start = now_ts();
    ctrl.counting = 1'b1;
    wait_periods(PERIODS);
    ctrl.counting = 1'b0;
    $display("throughput window: timestamps %0d .. %0d", start, now_ts());
    finish();
    foreach (envs[index]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        $display("[%s] slot %0d: %0d valid samples in, %0d out_valid_o out, %0d records",
                 envs[index].name, slot, envs[index].n_counted_in[slot],
                 envs[index].n_counted_out[slot], envs[index].n_records[slot]);
        if (envs[index].n_counted_in[slot] != envs[index].n_counted_out[slot])
          $fatal(
              1,
              "[%s] slot %0d lost %0d samples",
              envs[index].name,
              slot,
              envs[index].n_counted_in[slot] - envs[index].n_counted_out[slot]
          );
        if (envs[index].slot_valid(slot)) begin
          if (envs[index].n_counted_in[slot] != longint'(PERIODS))
            $fatal(
                1,
                "[%s] slot %0d carried %0d samples in %0d periods",
                envs[index].name,
                slot,
                envs[index].n_counted_in[slot],
                PERIODS
            );
          require(envs[index].n_records[slot] > 300, "dense records");
        end
      end
    end
  endtask
endclass
