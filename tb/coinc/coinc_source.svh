// coinc_source: drives the strobe and the sample bus as cedar_daq and the deserializers do: the
// strobe is high one cycle in four from a random delay after each reset release, and the next
// sample set is loaded at the capture edge, the rising edge that ends a strobe cycle. Each
// channel has its own mode: a constant, random pulses that cross its discriminator level
// (either polarity), noise around the level (for the hysteresis), two codes alternating at
// every set (a crossing every other period), uniform random codes, or a script of codes.
class coinc_source;
  typedef enum int {
    MODE_CONST,
    MODE_PULSES,
    MODE_NOISE,
    MODE_ALTERNATE,
    MODE_RANDOM,
    MODE_SCRIPT
  } mode_e;

  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int FULL_SCALE = int'(cedar_pkg::SAMPLE_FULL_SCALE);

  virtual coinc_pins_if vif;
  cedar_rng_pkg::cedar_rng rng;

  // Per-channel stimulus.
  mode_e mode[CH];
  int idle_code[CH];  // MODE_CONST value, the base of pulses and the low alternate code
  int high_code[CH];  // the high alternate code
  int noise[CH];  // uniform in [-noise, +noise] around idle_code (pulses, noise)
  bit negative[CH];  // pulses go below idle_code
  int unsigned rate[CH];  // chance per idle set of a pulse, in 1/65536
  int amp_min[CH];
  int amp_max[CH];
  int len_min[CH];  // pulse length in sets
  int len_max[CH];
  int script[CH][$];  // MODE_SCRIPT: the next codes, one per set; idle_code once empty

  local int pulse_left[CH];
  local int pulse_amp[CH];
  local bit alt_state[CH];

  // Strobe timing.
  int unsigned strobe_delay_min;  // cycles from reset release to the first strobe cycle
  int unsigned strobe_delay_max;
  local int unsigned phase;
  local int unsigned delay_left;
  bit running;  // strobe running (reset released and the delay passed)

  longint unsigned sets_driven;
  int unsigned pulses_started;

  function new(virtual coinc_pins_if pins, longint unsigned seed);
    vif = pins;
    rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 64'h5EED_0C01);
    strobe_delay_min = 3;
    strobe_delay_max = 9;
    running = 1'b0;
    sets_driven = 0;
    pulses_started = 0;
    for (int ch = 0; ch < int'(CH); ch++) begin
      mode[ch] = MODE_CONST;
      idle_code[ch] = 1000 + 97 * ch;
      high_code[ch] = 9000;
      noise[ch] = 0;
      negative[ch] = 1'b0;
      rate[ch] = 0;
      amp_min[ch] = 100;
      amp_max[ch] = 8000;
      len_min[ch] = 1;
      len_max[ch] = 12;
      pulse_left[ch] = 0;
      alt_state[ch] = 1'b0;
    end
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(rng.next32() % (high - low + 1));
  endfunction

  function bit chance(int unsigned per_65536);
    return (rng.next32() & 32'hFFFF) < per_65536;
  endfunction

  function void clear_pulses();
    for (int ch = 0; ch < int'(CH); ch++) begin
      pulse_left[ch] = 0;
      script[ch].delete();
    end
  endfunction

  // Set codes[] to the next set of every channel.
  function void next_set(output int codes[CH]);
    for (int ch = 0; ch < int'(CH); ch++) begin
      int value = idle_code[ch];
      case (mode[ch])
        MODE_CONST:  value = idle_code[ch];
        MODE_ALTERNATE: begin
          alt_state[ch] = !alt_state[ch];
          value = alt_state[ch] ? high_code[ch] : idle_code[ch];
        end
        MODE_RANDOM: value = range(0, FULL_SCALE);
        MODE_SCRIPT: value = (script[ch].size() != 0) ? script[ch].pop_front() : idle_code[ch];
        MODE_NOISE:  value = idle_code[ch] + range(-noise[ch], noise[ch]);
        default: begin
          if (pulse_left[ch] == 0 && rate[ch] != 0 && chance(rate[ch])) begin
            pulse_left[ch] = range(len_min[ch], len_max[ch]);
            pulse_amp[ch]  = range(amp_min[ch], amp_max[ch]);
            pulses_started++;
          end
          value = idle_code[ch] + range(-noise[ch], noise[ch]);
          if (pulse_left[ch] > 0) begin
            value += negative[ch] ? -pulse_amp[ch] : pulse_amp[ch];
            pulse_left[ch]--;
          end
        end
      endcase
      if (value < 0) value = 0;
      if (value > FULL_SCALE) value = FULL_SCALE;
      codes[ch] = value;
    end
  endfunction

  // Reset asserted: strobe low until the next release.
  function void note_reset();
    running = 1'b0;
    phase = 0;
    delay_left = strobe_delay_min + rng.next32() % (strobe_delay_max - strobe_delay_min + 1);
  endfunction

  function logic [cedar_pkg::SAMPLE_W*CH-1:0] pack(int codes[CH]);
    logic [cedar_pkg::SAMPLE_W*CH-1:0] bus;
    for (int ch = 0; ch < int'(CH); ch++)
    bus[ch*cedar_pkg::SAMPLE_W+:cedar_pkg::SAMPLE_W] = cedar_pkg::SAMPLE_W'(codes[ch]);
    return bus;
  endfunction

  // Called at every rising edge after the bench has sampled the pins of the ending cycle:
  // capture_edge tells that this edge ended a strobe cycle, so the next set goes on the bus.
  function void step(bit rst_released, bit capture_edge);
    int codes[CH];
    if (!rst_released) begin
      vif.sample_strobe <= 1'b0;
      return;
    end
    if (capture_edge) begin
      next_set(codes);
      vif.sample <= pack(codes);
      sets_driven++;
    end
    if (!running) begin
      if (delay_left > 0) delay_left--;
      if (delay_left == 0) begin
        running = 1'b1;
        phase   = 3;
      end
    end else begin
      phase = (phase + 1) % 4;
    end
    vif.sample_strobe <= running && phase == 3;
  endfunction
endclass
