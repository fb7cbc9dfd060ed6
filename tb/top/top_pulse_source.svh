// top_pulse_source: drives the sample bus the way the board's deserializers do. Each channel has
// a DC baseline, noise, random pulses of its polarity (triangular or exponential tail), rail
// codes and directed pulses; the next word is loaded at the capture edge that ends a strobe
// cycle. Every set is handed to the scoreboard with the timestamp the chip gives it.
class top_pulse_source;
  typedef enum int {
    SHAPE_TRIANGLE,
    SHAPE_EXPONENTIAL,
    SHAPE_FLAT
  } shape_e;

  typedef struct {
    longint unsigned ts;
    int channel;
    int amplitude;
    int rise;
    int fall;
    shape_e shape;
  } pulse_req_t;

  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int FULL_SCALE = int'(cedar_pkg::SAMPLE_FULL_SCALE);

  virtual top_pins_if vif;
  top_scoreboard sb;
  top_rng rng;
  int unsigned channels;

  // Stimulus settings, per channel.
  int baseline[CH];
  int noise[CH];  // uniform noise in [-noise, +noise] codes
  bit negative[CH];  // pulses go below the baseline
  int unsigned rate[CH];  // chance per idle period of a random pulse start, in 1/65536
  int amp_min[CH];
  int amp_max[CH];
  int rise_min = 1;
  int rise_max = 4;
  int fall_min = 3;
  int fall_max = 12;
  int gap_min = 4;  // quiet periods after a random pulse before the next may start
  int unsigned rail_rate = 0;  // chance per sample of a lone rail code, in 1/65536
  bit rail_off[CH];  // channels that get no lone rail codes
  // Quiet window per channel: no random pulse starts and no lone rail code in the sets of
  // timestamps hush_from .. hush_until-1 (a pulse already started runs to its end).
  longint unsigned hush_from[CH];
  longint unsigned hush_until[CH];

  // Pulse in progress, per channel.
  local int position[CH];
  local int length[CH];
  local int amplitude[CH];
  local int rise[CH];
  local int fall[CH];
  local shape_e shape[CH];
  local int quiet[CH];

  local bit strobe_seen;
  pulse_req_t scheduled[$];
  longint unsigned driven_ts;  // timestamp the chip gives the set now on the bus
  longint unsigned sets_driven;  // sets since the bench started, over resets
  int unsigned rail_codes;
  int unsigned pulses_started;

  function new(virtual top_pins_if vif, top_scoreboard sb, longint unsigned seed,
               int unsigned channels);
    this.vif = vif;
    this.sb = sb;
    this.rng = new(seed);
    this.channels = channels;
    for (int ch = 0; ch < CH; ch++) begin
      baseline[ch] = 1000 + 97 * ch;
      noise[ch] = 2;
      negative[ch] = 1'b0;
      rate[ch] = 0;
      amp_min[ch] = 200;
      amp_max[ch] = 4000;
      hush_from[ch] = 0;
      hush_until[ch] = 0;
    end
    clear_pulses();
  endfunction

  function void clear_pulses();
    for (int ch = 0; ch < CH; ch++) begin
      position[ch] = -1;
      quiet[ch] = 0;
    end
  endfunction

  // Directed pulse starting with the set of timestamp ts.
  function void add_pulse(longint unsigned ts, int channel, int amp, int rise_len, int fall_len,
                          shape_e pulse_shape = SHAPE_TRIANGLE);
    pulse_req_t req;
    req.ts = ts;
    req.channel = channel;
    req.amplitude = amp;
    req.rise = rise_len;
    req.fall = fall_len;
    req.shape = pulse_shape;
    scheduled.push_back(req);
  endfunction

  function void set_rate_all(int unsigned per_65536);
    for (int ch = 0; ch < CH; ch++) rate[ch] = per_65536;
  endfunction

  local function void start_pulse(int ch, int amp, int rise_len, int fall_len, shape_e pulse_shape);
    pulses_started++;
    position[ch] = 0;
    amplitude[ch] = amp;
    rise[ch] = (rise_len < 1) ? 1 : rise_len;
    fall[ch] = (fall_len < 1) ? 1 : fall_len;
    shape[ch] = pulse_shape;
    case (pulse_shape)
      SHAPE_EXPONENTIAL: length[ch] = rise[ch] + 6 * fall[ch];
      default: length[ch] = rise[ch] + fall[ch];
    endcase
  endfunction

  // Pulse height above (or below) the baseline at the current position.
  local function int pulse_value(int ch);
    int  pos = position[ch];
    real tail;
    if (pos < rise[ch]) return (amplitude[ch] * (pos + 1)) / rise[ch];
    case (shape[ch])
      SHAPE_EXPONENTIAL: begin
        tail = real'(amplitude[ch]) * $exp(-real'(pos - rise[ch]) / real'(fall[ch]));
        return int'($floor(tail));
      end
      SHAPE_FLAT: return amplitude[ch];
      default: return (amplitude[ch] * (rise[ch] + fall[ch] - pos)) / (fall[ch] + 1);
    endcase
  endfunction

  function bit hushed(int ch, longint unsigned ts);
    return ts >= hush_from[ch] && ts < hush_until[ch];
  endfunction

  local function bit [cedar_pkg::SAMPLE_W-1:0] next_code(int ch, bit quiet_window);
    int value = baseline[ch];
    if (position[ch] >= 0) begin
      value += negative[ch] ? -pulse_value(ch) : pulse_value(ch);
      position[ch]++;
      if (position[ch] >= length[ch]) begin
        position[ch] = -1;
        quiet[ch] = gap_min;
      end
    end
    if (noise[ch] > 0) value += rng.range(-noise[ch], noise[ch]);
    if (rail_rate != 0 && !rail_off[ch] && !quiet_window && rng.chance(rail_rate)) begin
      value = rng.range(0, 1) ? FULL_SCALE : 0;
      rail_codes++;
    end
    if (value < 0) value = 0;
    if (value > FULL_SCALE) value = FULL_SCALE;
    return value[cedar_pkg::SAMPLE_W-1:0];
  endfunction

  // Builds the set of timestamp ts, drives it and gives it to the scoreboard.
  local function void make_set(longint unsigned ts, bit at_edge);
    logic [cedar_pkg::SAMPLE_W*CH-1:0] bus = '0;
    bit [cedar_pkg::SAMPLE_W-1:0] codes[CH];
    for (int idx = scheduled.size() - 1; idx >= 0; idx--) begin
      if (scheduled[idx].ts == ts) begin
        start_pulse(scheduled[idx].channel, scheduled[idx].amplitude, scheduled[idx].rise,
                    scheduled[idx].fall, scheduled[idx].shape);
        scheduled.delete(idx);
      end
    end
    for (int ch = 0; ch < CH; ch++) begin
      if (ch < int'(channels)) begin
        bit quiet_window = hushed(ch, ts);
        if (position[ch] < 0) begin
          if (quiet[ch] > 0) quiet[ch]--;
          else if (rate[ch] != 0 && !quiet_window && rng.chance(rate[ch]))
            start_pulse(ch, rng.range(amp_min[ch], amp_max[ch]), rng.range(rise_min, rise_max),
                        rng.range(fall_min, fall_max), rng.range(0, 1
                        ) ? SHAPE_EXPONENTIAL : SHAPE_TRIANGLE);
        end
        codes[ch] = next_code(ch, quiet_window);
      end else begin
        codes[ch] = '0;
      end
      bus[ch*cedar_pkg::SAMPLE_W+:cedar_pkg::SAMPLE_W] = codes[ch];
    end
    if (at_edge) vif.sample <= bus;
    else vif.sample = bus;
    sets_driven++;
    sb.add_samples(ts, codes);
  endfunction

  // The set driven during reset gets timestamp 0: the first capture edge after release.
  function void restart(bit at_edge);
    strobe_seen = 1'b0;
    driven_ts   = 0;
    make_set(0, at_edge);
  endfunction

  task run();
    restart(1'b0);
    fork
      forever begin
        @(negedge vif.clk);
        strobe_seen = (vif.sample_strobe === 1'b1) && (vif.rst_n === 1'b1);
      end
    join_none
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      // The strobe was sampled at the previous falling edge; this rising edge ends that cycle.
      if (strobe_seen) begin
        sb.capture_edge(driven_ts);
        driven_ts++;
        make_set(driven_ts, 1'b1);
      end
    end
  endtask
endclass
