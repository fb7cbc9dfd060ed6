// wave_source: drives the sample bus as the board's deserializers do: the next set is loaded
// at the capture edge, the rising edge that ends a strobe cycle. Each channel has its own
// mode: a DC baseline with noise and random pulses of either polarity (clipped at the rails,
// with lone rail codes 0 and 16383), or a counting code that makes every sample of a trace
// tell its own timestamp and channel, so a missing or misplaced sample cannot go unseen.
// Directed pulses and directed codes start at a given timestamp.
class wave_source;
  typedef enum int {
    MODE_PULSES,
    MODE_COUNT,
    MODE_CONST,
    MODE_SCRIPT
  } mode_e;

  typedef struct {
    longint unsigned ts;
    int channel;
    int amplitude;  // signed: negative pulses go below the baseline
    int rise;
    int fall;
  } pulse_req_t;

  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int FULL_SCALE = int'(cedar_pkg::SAMPLE_FULL_SCALE);

  virtual wave_pins_if vif;
  cedar_rng_pkg::cedar_rng rng;
  bit drive_strobe;  // the source also makes the strobe (stand-alone bench)

  // Per-channel stimulus.
  mode_e mode[CH];
  int baseline[CH];
  int noise[CH];  // uniform in [-noise, +noise]
  bit negative[CH];  // random pulses go below the baseline
  int unsigned rate[CH];  // chance per idle period of a random pulse, in 1/65536
  int amp_min[CH];
  int amp_max[CH];
  int script[CH][$];  // MODE_SCRIPT: the next codes, one per set; the baseline once empty
  int count_step[CH];  // MODE_COUNT: code = (offset + step * ts) mod 16384
  int count_offset[CH];
  int rise_min;
  int rise_max;
  int fall_min;
  int fall_max;
  int unsigned rail_rate;  // chance per sample of a lone rail code, in 1/65536

  // Pulse in progress per channel.
  local int position[CH];
  local int length[CH];
  local int amplitude[CH];
  local int rise[CH];
  local int fall[CH];
  local pulse_req_t scheduled[$];
  // External trigger: trigger_i is high with the sets of these timestamps (one sample period
  // each, seen at that set's capture edge). trigger_rate adds random ones (1/65536 per set).
  bit trigger_rows[longint unsigned];
  int unsigned trigger_rate;
  int unsigned triggers_driven;
  // One-cycle glitches on trigger_i in any cycle (1/65536 per cycle): only a glitch in a
  // strobe cycle is seen at a capture edge.
  int unsigned glitch_rate;
  local bit row_trigger;

  // Strobe generation.
  local int unsigned phase;
  local int unsigned strobe_delay;  // cycles after reset release before the first strobe
  local int unsigned since_release;

  longint unsigned driven_ts;  // timestamp of the set now on the bus
  longint unsigned sets_driven;
  int unsigned pulses_started;
  int unsigned rail_codes;

  function new(virtual wave_pins_if pins, longint unsigned seed);
    vif = pins;
    rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678);
    drive_strobe = 1'b1;
    rise_min = 1;
    rise_max = 4;
    fall_min = 2;
    fall_max = 10;
    rail_rate = 0;
    trigger_rate = 0;
    glitch_rate = 0;
    strobe_delay = 4;
    for (int ch = 0; ch < int'(CH); ch++) begin
      mode[ch] = MODE_PULSES;
      baseline[ch] = 800 + 113 * ch;
      noise[ch] = 3;
      negative[ch] = 1'b0;
      rate[ch] = 0;
      amp_min[ch] = 100;
      amp_max[ch] = 6000;
      count_step[ch] = 1;
      count_offset[ch] = 1021 * ch;
    end
    clear_pulses();
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(rng.next32() % (high - low + 1));
  endfunction

  function bit chance(int unsigned per_65536);
    return (rng.next32() & 32'hFFFF) < per_65536;
  endfunction

  function void clear_pulses();
    for (int ch = 0; ch < int'(CH); ch++) position[ch] = -1;
    scheduled.delete();
  endfunction

  // Random settings for every channel: modes, baselines near either rail or mid-scale,
  // polarities, noise and rates.
  function void randomize_channels(int unsigned count_pct, int unsigned rate_per_65536);
    for (int ch = 0; ch < int'(CH); ch++) begin
      mode[ch] = (range(0, 99) < int'(count_pct)) ? MODE_COUNT : MODE_PULSES;
      negative[ch] = range(0, 1) == 1;
      case (range(
          0, 3
      ))
        0: baseline[ch] = negative[ch] ? range(FULL_SCALE - 300, FULL_SCALE) : range(0, 300);
        default: baseline[ch] = range(1000, FULL_SCALE - 1000);
      endcase
      noise[ch] = range(0, 8);
      rate[ch] = rate_per_65536;
      count_step[ch] = range(1, 5);
      count_offset[ch] = range(0, FULL_SCALE);
    end
  endfunction

  function void add_pulse(longint unsigned ts, int channel, int amp, int rise_len, int fall_len);
    pulse_req_t req;
    req.ts = ts;
    req.channel = channel;
    req.amplitude = amp;
    req.rise = rise_len;
    req.fall = fall_len;
    scheduled.push_back(req);
  endfunction

  local function void start_pulse(int ch, int amp, int rise_len, int fall_len);
    pulses_started++;
    position[ch] = 0;
    amplitude[ch] = amp;
    rise[ch] = (rise_len < 1) ? 1 : rise_len;
    fall[ch] = (fall_len < 1) ? 1 : fall_len;
    length[ch] = rise[ch] + fall[ch];
  endfunction

  // Triangle: rises to the amplitude in `rise` samples, falls over `fall`; a strict maximum.
  local function int pulse_value(int ch);
    int pos = position[ch];
    if (pos < rise[ch]) return (amplitude[ch] * (pos + 1)) / rise[ch];
    return (amplitude[ch] * (rise[ch] + fall[ch] - pos)) / (fall[ch] + 1);
  endfunction

  local function bit [cedar_pkg::SAMPLE_W-1:0] next_code(int ch, longint unsigned ts);
    int value;
    case (mode[ch])
      MODE_COUNT:
      return cedar_pkg::SAMPLE_W'(longint'(count_offset[ch]) +
                                              longint'(count_step[ch]) * longint'(ts));
      MODE_CONST: return cedar_pkg::SAMPLE_W'(baseline[ch]);
      MODE_SCRIPT:
      return cedar_pkg::SAMPLE_W'((script[ch].size() != 0) ? script[ch].pop_front() : baseline[ch]);
      default: ;
    endcase
    value = baseline[ch];
    if (position[ch] < 0 && rate[ch] != 0 && chance(rate[ch])) begin
      int amp = range(amp_min[ch], amp_max[ch]);
      start_pulse(ch, negative[ch] ? -amp : amp, range(rise_min, rise_max), range(fall_min, fall_max
                  ));
    end
    if (position[ch] >= 0) begin
      value += pulse_value(ch);
      position[ch]++;
      if (position[ch] >= length[ch]) position[ch] = -1;
    end
    if (noise[ch] > 0) value += range(-noise[ch], noise[ch]);
    if (rail_rate != 0 && chance(rail_rate)) begin
      value = range(0, 1) ? FULL_SCALE : 0;
      rail_codes++;
    end
    if (value < 0) value = 0;
    if (value > FULL_SCALE) value = FULL_SCALE;
    return cedar_pkg::SAMPLE_W'(value);
  endfunction

  local function void make_set(longint unsigned ts, bit at_edge);
    logic [cedar_pkg::SAMPLE_W*CH-1:0] bus = '0;
    bit trig;
    for (int idx = scheduled.size() - 1; idx >= 0; idx--) begin
      if (scheduled[idx].ts == ts) begin
        start_pulse(scheduled[idx].channel, scheduled[idx].amplitude, scheduled[idx].rise,
                    scheduled[idx].fall);
        scheduled.delete(idx);
      end
    end
    for (int ch = 0; ch < int'(CH); ch++) begin
      bus[ch*cedar_pkg::SAMPLE_W+:cedar_pkg::SAMPLE_W] = next_code(ch, ts);
    end
    trig = trigger_rows.exists(ts) || (trigger_rate != 0 && chance(trigger_rate));
    if (trigger_rows.exists(ts)) trigger_rows.delete(ts);
    if (trig) triggers_driven++;
    row_trigger = trig;
    if (at_edge) begin
      vif.sample  <= bus;
      vif.trigger <= trig;
    end else begin
      vif.sample  = bus;
      vif.trigger = trig;
    end
    sets_driven++;
  endfunction

  // The set on the bus during reset is the one the first capture edge takes: timestamp 0.
  function void restart(int unsigned first_strobe_delay = 4);
    driven_ts = 0;
    trigger_rows.delete();
    phase = 0;
    since_release = 0;
    strobe_delay = first_strobe_delay;
    make_set(0, 1'b0);
    if (drive_strobe) vif.sample_strobe = 1'b0;
  endfunction

  // Strobe (when driven here): low in reset and for strobe_delay cycles after the release,
  // then high one cycle in four. The bus changes at each rising edge that ends a strobe cycle.
  task run();
    bit strobe_q;
    restart();
    forever begin
      @(posedge vif.clk);
      strobe_q = vif.sample_strobe === 1'b1;
      if (vif.rst_n !== 1'b1) begin
        since_release = 0;
        phase = 0;
        if (drive_strobe) vif.sample_strobe <= 1'b0;
        continue;
      end
      if (strobe_q) begin
        driven_ts++;
        make_set(driven_ts, 1'b1);
      end
      if (glitch_rate != 0) vif.trigger <= row_trigger || chance(glitch_rate);
      else if (!strobe_q) vif.trigger <= row_trigger;
      if (drive_strobe) begin
        if (since_release < strobe_delay) begin
          since_release++;
          vif.sample_strobe <= 1'b0;
        end else begin
          vif.sample_strobe <= (phase == 3);
          phase = (phase + 1) % 4;
        end
      end
    end
  endtask
endclass
