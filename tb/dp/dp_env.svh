// dp_env: drives one cedar_channel_dp as cedar_sample_capture and the command controller
// would, and checks every stage output (d, y1, y2), every record and every bank signal against
// the C model over DPI and the coefficient switching rule of the specification. Called once
// per rising edge: it checks the outputs of the cycle that just ended, then drives the next.

// The test-wide controls both datapaths share, as all datapaths share capture and run.
class dp_ctrl;
  bit run_req;  // the command controller's run
  longint unsigned ts_base;  // timestamp of the first period after the first reset
  bit counting;  // throughput accounting window open
  bit measuring;  // peak resolution accounting window open
endclass

// One slot on the datapath input, with what the model expects when it leaves.
typedef struct {
  longint unsigned cycle_in;
  int slot;
  bit valid;
  bit rec_valid;
  logic [31:0] word0;
  logic [31:0] word1;
  bit switching;  // this sample is its slot's switching sample
  bit counted;  // entered inside the throughput window
  real ref_peak;  // double-precision filter peak for this record
  bit measured;  // entered inside the resolution window
  longint d;  // the model's stage outputs for this sample
  longint y1;
  longint y2;
} dp_expect_t;

typedef struct {
  longint unsigned cycle_in;
  int slot;
  longint unsigned ts;
} dp_applied_t;

// One slot on the datapath input, with the value the model expects at one stage's output.
typedef struct {
  longint unsigned cycle_in;
  int slot;
  bit valid;
  longint value;
} dp_tap_t;

// The stage outputs compared with the model: baseline d, section 1 y1, section 2 y2.
typedef enum int {
  TAP_BASE,
  TAP_SEC1,
  TAP_SEC2,
  TAP_COUNT
} dp_tap_e;

// Model-side peak detector transitions, for the state coverage report.
typedef enum int {
  TR_IDLE_ARMED,
  TR_ARMED_IDLE,
  TR_ARMED_LONG,
  TR_LONG_IDLE,
  TR_COUNT
} dp_transition_e;

class dp_env;
  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  // Cycles after the switching sample's input cycle within which bank_applied_o must pulse.
  localparam int unsigned APPLIED_DELAY_MAX = 2;
  localparam int unsigned COEF_BITS = $bits(cedar_pkg::coef_set_t);
  localparam int unsigned BANK_WR_BITS = $bits(cedar_pkg::bank_wr_t);
  // Each stage is a four-cycle ring: stage n's output carries the sample 4n cycles later.
  localparam int unsigned STAGE_CYCLES = cedar_pkg::STAGE_CYCLES;

  string name;
  bit verbose;  // +verbose: log writes, switches and reports
  virtual dp_if vif;
  dp_ctrl ctrl;
  dp_rng rng;
  int dp_index;
  int channels;
  int long_limit;
  dp_source src[SLOTS];

  // Bank model, per slot.
  cedar_pkg::coef_set_t active_coef[SLOTS];
  cedar_pkg::coef_set_t shadow_coef[SLOTS];
  cedar_pkg::chan_cfg_t active_cfg[SLOTS];
  cedar_pkg::chan_cfg_t shadow_cfg[SLOTS];
  bit pending[SLOTS];  // accepted, switching sample not yet on the input
  bit draining[SLOTS];  // switching sample inside the datapath
  bit [SLOTS-1:0] busy_expected;  // bank_busy_o expected in the cycle being driven

  // Writes waiting for the controller to present them, in order.
  cedar_pkg::bank_wr_t write_queue[$];
  bit presenting;  // a write is presented in the cycle being driven
  cedar_pkg::bank_wr_t presented;
  bit head_waited;
  bit write_jitter;  // the controller presents each write 0 to 3 cycles late, at random
  bit long_guard[SLOTS];  // the random test keeps this slot's writes benign near a long pulse
  bit head_delay_set;
  int unsigned head_delay;
  longint unsigned accept_cycle[SLOTS];

  // Schedule.
  longint unsigned cycle;  // index of the cycle being driven, from the start
  longint unsigned rel;  // index of the cycle being driven, from reset release
  bit in_reset;
  bit reset_checked;
  bit first_epoch;
  bit run_latched;
  longint unsigned ts_now;  // timestamp of the set on the input
  longint unsigned ts_offset;
  int latency;
  int applied_delay;
  dp_expect_t expect_queue[$];
  dp_applied_t applied_queue[$];
  dp_tap_t tap_queue[TAP_COUNT][$];

  // Statistics.
  longint unsigned n_in_valid[SLOTS];
  longint unsigned n_out_valid[SLOTS];
  longint unsigned n_counted_in[SLOTS];
  longint unsigned n_counted_out[SLOTS];
  longint unsigned n_records[SLOTS];
  longint unsigned n_over_range;
  longint unsigned n_over_range_slot[SLOTS];
  longint unsigned n_code_zero;  // valid samples with code 0 and 16383 on the input
  longint unsigned n_code_full;
  longint unsigned n_tap_checks[TAP_COUNT];  // valid stage outputs compared
  longint unsigned n_long;
  longint unsigned n_long_slot[SLOTS];
  longint unsigned n_gated;  // model emissions suppressed by run or enable
  longint unsigned n_writes;
  longint unsigned n_waits;  // writes held because their channel was busy
  longint unsigned n_switches;
  longint unsigned n_applied;
  longint unsigned n_resets;
  longint unsigned transitions[TR_COUNT];
  // Switching samples by the number of cycles from the write's cycle (1 to 4: the slot's
  // position in the ring when the write came).
  longint unsigned switch_delay[SLOTS+1];
  // Output periods in which every valid slot emitted a record.
  int period_records;
  longint unsigned n_full_periods;
  // Peak resolution accumulators.
  real res_sum_sq;
  real res_peak_sum;
  int res_count;
  real res_ref_peaks[SLOTS][$];  // the exact filter's peak of each measured record, per slot

  function new(string name, virtual dp_if vif, dp_ctrl ctrl, dp_rng rng, int dp_index, int channels,
               int long_limit);
    this.name = name;
    this.vif = vif;
    this.ctrl = ctrl;
    this.rng = rng;
    this.dp_index = dp_index;
    this.channels = channels;
    this.long_limit = long_limit;
    foreach (src[slot]) src[slot] = new(rng);
    latency = -1;
    applied_delay = -1;
    verbose = $test$plusargs("verbose");
    write_jitter = 1'b1;
    first_epoch = 1'b1;
    in_reset = 1'b1;
    reset_model();
  endfunction

  function int channel_of(int slot);
    return SLOTS * dp_index + slot;
  endfunction

  function bit slot_valid(int slot);
    return channel_of(slot) < channels;
  endfunction

  function int valid_slots();
    int count = 0;
    for (int slot = 0; slot < SLOTS; slot++) count += slot_valid(slot) ? 1 : 0;
    return count;
  endfunction

  function void fail(string message);
    $fatal(1, "[%s] cycle %0d: %s", name, cycle - 1, message);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Requests from the tests
  // -----------------------------------------------------------------------------------------
  function void write_coef(int slot, int unsigned k1, int unsigned k2, int unsigned threshold);
    cedar_pkg::bank_wr_t wr;
    wr.channel = 4'(channel_of(slot));
    wr.bank = cedar_pkg::BANK_COEF;
    wr.coef.k1 = 16'(k1);
    wr.coef.k2 = 16'(k2);
    wr.coef.threshold = 14'(threshold);
    wr.cfg = cedar_pkg::chan_cfg_t'(rng.next32());  // ignored by a coefficient write
    write_queue.push_back(wr);
  endfunction

  function void write_cfg(int slot, bit enable, bit negative, int unsigned shift,
                          int unsigned guard, int unsigned holdoff);
    cedar_pkg::bank_wr_t wr;
    wr.channel = 4'(channel_of(slot));
    wr.bank = cedar_pkg::BANK_CHAN;
    wr.coef = cedar_pkg::coef_set_t'(COEF_BITS'(rng.next64()));  // ignored
    wr.cfg = cedar_pkg::chan_cfg_t'(rng.next32());  // reserved bits stay random
    wr.cfg.enable = enable;
    wr.cfg.negative = negative;
    wr.cfg.shift = 4'(shift);
    wr.cfg.guard = 14'(guard);
    wr.cfg.holdoff = 8'(holdoff);
    write_queue.push_back(wr);
  endfunction

  function bit writes_done();
    if (write_queue.size() != 0 || presenting) return 1'b0;
    foreach (pending[slot]) if (pending[slot] || draining[slot]) return 1'b0;
    return 1'b1;
  endfunction

  function void clear_resolution();
    res_sum_sq = 0.0;
    res_peak_sum = 0.0;
    res_count = 0;
    foreach (res_ref_peaks[slot]) res_ref_peaks[slot].delete();
  endfunction

  // True when every sample that entered at or before cycle mark has left and been checked.
  function bit drained_to(longint unsigned mark);
    foreach (tap_queue[tap])
    if (tap_queue[tap].size() != 0 && tap_queue[tap][0].cycle_in <= mark) return 1'b0;
    return (expect_queue.size() == 0 || expect_queue[0].cycle_in > mark) &&
        (applied_queue.size() == 0 || applied_queue[0].cycle_in > mark);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Reset
  // -----------------------------------------------------------------------------------------
  function void reset_model();
    foreach (active_coef[slot]) begin
      active_coef[slot] = cedar_pkg::COEF_RESET;
      shadow_coef[slot] = cedar_pkg::COEF_RESET;
      active_cfg[slot] = cedar_pkg::CHAN_CFG_RESET;
      shadow_cfg[slot] = cedar_pkg::CHAN_CFG_RESET;
      pending[slot] = 1'b0;
      draining[slot] = 1'b0;
      if (slot_valid(slot)) cedar_dp_dpi_pkg::dpi_dp_init(channel_of(slot));
    end
    busy_expected = '0;
    presenting = 1'b0;
    expect_queue.delete();
    applied_queue.delete();
    foreach (tap_queue[tap]) tap_queue[tap].delete();
    run_latched = 1'b0;
    // Timestamps restart with the next epoch; tests schedule stimulus from now on.
    ts_now = first_epoch ? ctrl.ts_base : 0;
  endfunction

  // Outputs while reset is asserted.
  function void check_reset_outputs();
    if (vif.out_tick !== 1'b0 || vif.out_valid !== 1'b0 || vif.rec_valid !== 1'b0)
      fail("out_tick/out_valid/rec_valid not low in reset");
    if (vif.bank_busy !== '0) fail($sformatf("bank_busy_o %b in reset", vif.bank_busy));
    if (vif.bank_applied !== 1'b0) fail("bank_applied_o high in reset");
  endfunction

  // -----------------------------------------------------------------------------------------
  // Per-edge work
  // -----------------------------------------------------------------------------------------
  task automatic on_edge();
    bit [SLOTS-1:0] busy_next;
    // The cycle that just ended is cycle - 1 (if any); this edge starts cycle.
    if (vif.rst_ni !== 1'b1) begin
      check_reset_outputs();
      if (!in_reset || !reset_checked) begin
        n_resets += in_reset ? 0 : 1;
        reset_model();
        reset_checked = 1'b1;
      end
      in_reset = 1'b1;
      drive_idle();
      drive_no_write();
      cycle++;
      return;
    end
    if (in_reset) begin
      // The cycle that just ended was the first after release: phase 0.
      in_reset = 1'b0;
      reset_checked = 1'b0;
      rel = 0;
      ts_offset = first_epoch ? ctrl.ts_base : 0;
      first_epoch = 1'b0;
    end else begin
      rel++;
    end
    busy_next = busy_expected;
    check_outputs(busy_next);
    accept_write(busy_next);
    busy_expected = busy_next;
    drive_inputs();
    drive_write();
    cycle++;
  endtask

  // Checks the outputs of the cycle that just ended and retires its output slot.
  function void check_outputs(ref bit [SLOTS-1:0] busy_next);
    longint unsigned this_cycle = cycle - 1;
    if (vif.bank_busy !== busy_expected)
      fail($sformatf("bank_busy_o %b, expected %b", vif.bank_busy, busy_expected));
    check_applied(this_cycle);
    check_tap(TAP_BASE, this_cycle, vif.tap_base_tick, vif.tap_base_valid, vif.tap_base_slot,
              longint'(vif.tap_base_d));
    check_tap(TAP_SEC1, this_cycle, vif.tap_sec1_tick, vif.tap_sec1_valid, vif.tap_sec1_slot,
              longint'(vif.tap_sec1_y));
    check_tap(TAP_SEC2, this_cycle, vif.tap_sec2_tick, vif.tap_sec2_valid, vif.tap_sec2_slot,
              longint'(vif.tap_sec2_y));
    if (vif.out_tick === 1'b1) begin
      dp_expect_t entry;
      if (expect_queue.size() == 0) fail("out_tick_o with no sample in flight");
      entry = expect_queue.pop_front();
      if (latency < 0) begin
        latency = int'(this_cycle - entry.cycle_in);
        $display("[%s] datapath latency %0d cycles (limit DP_LATENCY %0d)", name, latency,
                 cedar_pkg::DP_LATENCY);
        if (latency > int'(cedar_pkg::DP_LATENCY) || latency < 1)
          fail($sformatf("latency %0d outside 1..DP_LATENCY", latency));
      end else if (int'(this_cycle - entry.cycle_in) != latency) begin
        fail($sformatf(
             "slot %0d left after %0d cycles, latency was %0d",
             entry.slot,
             this_cycle - entry.cycle_in,
             latency
             ));
      end
      check_slot(entry);
      if (entry.switching) begin
        // The switching sample has left the last stage: busy falls for the next cycle.
        draining[entry.slot]  = 1'b0;
        busy_next[entry.slot] = 1'b0;
      end
    end else begin
      if (vif.out_tick !== 1'b0) fail("out_tick_o unknown");
      if (vif.out_valid !== 1'b0 || vif.rec_valid !== 1'b0)
        fail("out_valid_o or rec_valid_o without out_tick_o");
      if (expect_queue.size() != 0) begin
        longint unsigned age = this_cycle - expect_queue[0].cycle_in;
        if (latency >= 0 && age >= longint'(latency))
          fail($sformatf(
               "slot %0d entered at cycle %0d did not leave after %0d cycles",
               expect_queue[0].slot,
               expect_queue[0].cycle_in,
               latency
               ));
        if (age > longint'(cedar_pkg::DP_LATENCY))
          fail($sformatf("no output within DP_LATENCY of cycle %0d", expect_queue[0].cycle_in));
      end
    end
  endfunction

  // One stage output: the slot that entered STAGE_CYCLES * (tap + 1) cycles before, with the
  // model's value for a valid slot. Values of slots without a channel are not specified.
  function void check_tap(dp_tap_e tap, longint unsigned this_cycle, logic tick, logic valid,
                          logic [cedar_pkg::SLOT_W-1:0] slot, longint value);
    string label = tap == TAP_BASE ? "baseline d" : (tap == TAP_SEC1 ? "section 1 y1" :
        "section 2 y2");
    longint unsigned delay = longint'(STAGE_CYCLES) * (longint'(tap) + 1);
    dp_tap_t entry;
    if (tick === 1'b1) begin
      if (tap_queue[tap].size() == 0) fail($sformatf("%s: slot leaves with none in flight", label));
      entry = tap_queue[tap].pop_front();
      if (this_cycle - entry.cycle_in != delay)
        fail($sformatf(
             "%s: slot %0d left after %0d cycles, expected %0d",
             label,
             entry.slot,
             this_cycle - entry.cycle_in,
             delay
             ));
      if (slot !== 2'(entry.slot) || valid !== entry.valid)
        fail($sformatf(
             "%s: slot %0d valid %b, expected slot %0d valid %b",
             label,
             slot,
             valid,
             entry.slot,
             entry.valid
             ));
      if (entry.valid) begin
        if (value != entry.value)
          fail(
              $sformatf(
              "%s of channel %0d: %0d, model %0d", label, channel_of(entry.slot), value, entry.value
              ));
        n_tap_checks[tap]++;
      end
    end else begin
      if (tick !== 1'b0) fail($sformatf("%s: tick unknown", label));
      if (tap_queue[tap].size() != 0 && this_cycle - tap_queue[tap][0].cycle_in >= delay)
        fail($sformatf(
             "%s: slot %0d did not leave after %0d cycles", label, tap_queue[tap][0].slot, delay));
    end
  endfunction

  function void check_slot(dp_expect_t entry);
    cedar_pkg::record_t got;
    if (vif.out_slot !== 2'(entry.slot))
      fail($sformatf("out_slot_o %0d, expected %0d", vif.out_slot, entry.slot));
    if (vif.out_valid !== entry.valid)
      fail($sformatf("slot %0d out_valid_o %b, expected %b", entry.slot, vif.out_valid, entry.valid
           ));
    if (vif.rec_valid !== entry.rec_valid)
      fail($sformatf(
           "slot %0d (channel %0d) rec_valid_o %b, expected %b (model record %h %h)",
           entry.slot,
           channel_of(
               entry.slot
           ),
           vif.rec_valid,
           entry.rec_valid,
           entry.word1,
           entry.word0
           ));
    if (entry.slot == 0) period_records = 0;
    if (entry.rec_valid) period_records++;
    if (entry.slot == SLOTS - 1 && period_records == valid_slots()) n_full_periods++;
    if (entry.valid) begin
      n_out_valid[entry.slot]++;
      if (entry.counted) n_counted_out[entry.slot]++;
    end
    if (!entry.rec_valid) return;
    got = vif.rec;
    if (got[31:0] !== entry.word0 || got[63:32] !== entry.word1)
      fail($sformatf(
           "channel %0d record word0 %h word1 %h, expected word0 %h word1 %h",
           channel_of(
               entry.slot
           ),
           got[31:0],
           got[63:32],
           entry.word0,
           entry.word1
           ));
    n_records[entry.slot]++;
    if (got.flags[cedar_pkg::FLAG_OVER_RANGE]) begin
      n_over_range++;
      n_over_range_slot[entry.slot]++;
    end
    if (got.flags[cedar_pkg::FLAG_LONG_PULSE]) begin
      n_long++;
      n_long_slot[entry.slot]++;
    end
    if (entry.measured) begin
      // The design's own peak field against the exact filter's peak.
      real peak_codes = real'(got.peak) / real'(1 << cedar_pkg::PEAK_FRAC_W);
      real relative = (peak_codes - entry.ref_peak) / entry.ref_peak;
      res_sum_sq += relative * relative;
      res_peak_sum += entry.ref_peak;
      res_count++;
      res_ref_peaks[entry.slot].push_back(entry.ref_peak);
    end
  endfunction

  function void check_applied(longint unsigned this_cycle);
    int limit = applied_delay >= 0 ? applied_delay : int'(APPLIED_DELAY_MAX);
    if (vif.bank_applied === 1'b1) begin
      dp_applied_t expected;
      int delay;
      if (applied_queue.size() == 0) fail("bank_applied_o with no switching sample");
      expected = applied_queue.pop_front();
      delay = int'(this_cycle - expected.cycle_in);
      if (applied_delay < 0) begin
        if (delay > int'(APPLIED_DELAY_MAX))
          fail($sformatf("bank_applied_o %0d cycles after the switching sample", delay));
        applied_delay = delay;
        $display("[%s] bank_applied_o follows the switching sample's input cycle by %0d", name,
                 delay);
      end else if (delay != applied_delay) begin
        fail($sformatf(
             "bank_applied_o %0d cycles after the switching sample, was %0d", delay, applied_delay
             ));
      end
      if (vif.bank_applied_slot !== 2'(expected.slot) ||
          vif.bank_applied_ts !== cedar_pkg::timestamp_t'(expected.ts))
        fail($sformatf(
             "bank_applied slot %0d ts %0d, expected slot %0d ts %0d",
             vif.bank_applied_slot,
             vif.bank_applied_ts,
             expected.slot,
             expected.ts
             ));
      n_applied++;
    end else begin
      if (vif.bank_applied !== 1'b0) fail("bank_applied_o unknown");
      if (applied_queue.size() != 0 && this_cycle - applied_queue[0].cycle_in >= longint'(limit))
        fail($sformatf(
             "no bank_applied_o for slot %0d switching at ts %0d",
             applied_queue[0].slot,
             applied_queue[0].ts
             ));
    end
  endfunction

  // A write presented in the cycle that just ended was accepted at this edge (the controller
  // only presents it while the channel is not busy).
  function void accept_write(ref bit [SLOTS-1:0] busy_next);
    int slot;
    if (!presenting) return;
    slot = int'(presented.channel) - SLOTS * dp_index;
    if (presented.bank == cedar_pkg::BANK_COEF) shadow_coef[slot] = presented.coef;
    else shadow_cfg[slot] = presented.cfg;
    pending[slot] = 1'b1;
    accept_cycle[slot] = cycle - 1;
    busy_next[slot] = 1'b1;
    presenting = 1'b0;
    n_writes++;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Input side: the sample capture's schedule
  // -----------------------------------------------------------------------------------------
  task automatic drive_idle();
    vif.in_tick <= 1'b0;
    vif.in_valid <= 1'b0;
    vif.in_slot <= 2'(rng.next32());
    vif.in_sample <= 14'(rng.next32());
    vif.in_ts <= 48'(rng.next64());
    vif.in_run <= 1'(rng.next32());
  endtask

  task automatic drive_inputs();
    int slot;
    longint unsigned ts;
    int unsigned code;
    bit valid;
    dp_expect_t entry;
    // rel + 1 is the cycle being driven, counted from reset release; the first capture edge
    // ends the fourth cycle (phase 3), and its set enters from the fifth.
    if (rel + 1 < longint'(SLOTS)) begin
      drive_idle();
      return;
    end
    slot = int'((rel + 1) % longint'(SLOTS));
    ts   = ts_offset + (rel + 1 - longint'(SLOTS)) / longint'(SLOTS);
    if (slot == 0) run_latched = ctrl.run_req;  // the capture edge latches run
    ts_now = ts;
    valid  = slot_valid(slot);
    code   = valid ? src[slot].code_at(ts) : rng.below(1 << cedar_pkg::SAMPLE_W);
    vif.in_tick <= 1'b1;
    vif.in_valid <= valid;
    vif.in_slot <= 2'(slot);
    vif.in_sample <= 14'(code);
    vif.in_ts <= 48'(ts);
    vif.in_run <= run_latched;
    entry = '{default: 0};
    entry.cycle_in = cycle;
    entry.slot = slot;
    entry.valid = valid;
    if (valid) begin
      if (pending[slot]) begin
        // First sample of the channel in a cycle after the accepted write.
        active_coef[slot] = shadow_coef[slot];
        active_cfg[slot] = shadow_cfg[slot];
        pending[slot] = 1'b0;
        draining[slot] = 1'b1;
        entry.switching = 1'b1;
        applied_queue.push_back('{cycle_in: cycle, slot: slot, ts: ts});
        if (verbose)
          $display("[%s] cycle %0d: switching sample slot %0d ts %0d", name, cycle, slot, ts);
        n_switches++;
        if (cycle - accept_cycle[slot] <= longint'(SLOTS))
          switch_delay[int'(cycle-accept_cycle[slot])]++;
      end
      model_step(slot, code, ts, entry);
      n_in_valid[slot]++;
      if (code == 0) n_code_zero++;
      if (code == int'(cedar_pkg::SAMPLE_FULL_SCALE)) n_code_full++;
      if (ctrl.counting) begin
        entry.counted = 1'b1;
        n_counted_in[slot]++;
      end
    end
    expect_queue.push_back(entry);
    tap_queue[TAP_BASE].push_back('{cycle, slot, valid, entry.d});
    tap_queue[TAP_SEC1].push_back('{cycle, slot, valid, entry.y1});
    tap_queue[TAP_SEC2].push_back('{cycle, slot, valid, entry.y2});
  endtask

  function void model_step(int slot, int unsigned code, longint unsigned ts, ref dp_expect_t entry);
    int d, y1, y2, rec_valid, word0, word1;
    int state_before, state_after;
    int channel = channel_of(slot);
    state_before = cedar_dp_dpi_pkg::dpi_dp_peak_state(channel);
    cedar_dp_dpi_pkg::dpi_dp_step(channel, int'(active_coef[slot].k1), int'(active_coef[slot].k2),
                                  int'(active_coef[slot].threshold), int'(active_cfg[slot]),
                                  long_limit, int'(code), longint'(ts), int'(run_latched), d, y1,
                                  y2, rec_valid, word0, word1);
    state_after = cedar_dp_dpi_pkg::dpi_dp_peak_state(channel);
    entry.d = longint'(d);
    entry.y1 = longint'(y1);
    entry.y2 = longint'(y2);
    entry.rec_valid = rec_valid != 0;
    entry.word0 = word0;
    entry.word1 = word1;
    if (state_before == 0 && state_after == 1) transitions[TR_IDLE_ARMED]++;
    if (state_before == 1 && state_after == 0) transitions[TR_ARMED_IDLE]++;
    if (state_before == 1 && state_after == 2) transitions[TR_ARMED_LONG]++;
    if (state_before == 2 && state_after == 0) transitions[TR_LONG_IDLE]++;
    if (state_before == 1 && state_after != 1 && rec_valid == 0) n_gated++;
    if (rec_valid != 0) begin
      entry.ref_peak = cedar_dp_dpi_pkg::dpi_dp_ref_max(channel);
      entry.measured = ctrl.measuring;
      cedar_dp_dpi_pkg::dpi_dp_ref_max_clear(channel);
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Coefficient writes: the command controller's side of the bank interface
  // -----------------------------------------------------------------------------------------
  task automatic drive_no_write();
    vif.bank_wr_valid <= 1'b0;
    vif.bank_wr <= cedar_pkg::bank_wr_t'(BANK_WR_BITS'({rng.next64(), rng.next64()}));
    presenting = 1'b0;
  endtask

  task automatic drive_write();
    int slot;
    if (write_queue.size() == 0) begin
      drive_no_write();
      return;
    end
    slot = int'(write_queue[0].channel) - SLOTS * dp_index;
    if (busy_expected[slot]) begin
      // Held, not lost: a second write waits until the channel has drained.
      if (!head_waited) n_waits++;
      head_waited = 1'b1;
      drive_no_write();
      return;
    end
    if (write_jitter && !head_delay_set) begin
      head_delay = rng.below(SLOTS);
      head_delay_set = 1'b1;
    end
    if (write_jitter && head_delay > 0) begin
      head_delay--;
      drive_no_write();
      return;
    end
    head_delay_set = 1'b0;
    head_waited = 1'b0;
    presented = write_queue.pop_front();
    presenting = 1'b1;
    if (verbose)
      $display(
          "[%s] cycle %0d: present write channel %0d bank %0d",
          name,
          cycle,
          presented.channel,
          presented.bank
      );
    vif.bank_wr_valid <= 1'b1;
    vif.bank_wr <= presented;
  endtask

  // -----------------------------------------------------------------------------------------
  // Reports
  // -----------------------------------------------------------------------------------------
  function void report();
    $display("[%s] samples in %0d/%0d/%0d/%0d, out %0d/%0d/%0d/%0d, records %0d/%0d/%0d/%0d", name,
             n_in_valid[0], n_in_valid[1], n_in_valid[2], n_in_valid[3], n_out_valid[0],
             n_out_valid[1], n_out_valid[2], n_out_valid[3], n_records[0], n_records[1],
             n_records[2], n_records[3]);
    $display("[%s] over-range %0d, long %0d, gated %0d, writes %0d (held %0d), switches %0d,",
             name, n_over_range, n_long, n_gated, n_writes, n_waits, n_switches);
    $display("[%s] applied %0d, resets %0d; peak transitions idle>armed %0d armed>idle %0d", name,
             n_applied, n_resets, transitions[TR_IDLE_ARMED], transitions[TR_ARMED_IDLE]);
    $display("[%s] armed>long %0d long>idle %0d; switches 1/2/3/4 cycles after the write", name,
             transitions[TR_ARMED_LONG], transitions[TR_LONG_IDLE]);
    $display("[%s]   %0d/%0d/%0d/%0d; periods with a record on every slot %0d", name,
             switch_delay[1], switch_delay[2], switch_delay[3], switch_delay[4], n_full_periods);
    $display("[%s] stage outputs compared with the model: d %0d, y1 %0d, y2 %0d", name,
             n_tap_checks[TAP_BASE], n_tap_checks[TAP_SEC1], n_tap_checks[TAP_SEC2]);
  endfunction

  function longint unsigned total_records();
    longint unsigned total = 0;
    foreach (n_records[slot]) total += n_records[slot];
    return total;
  endfunction
endclass
