// dp_source: the analog front end of one channel as the datapath sees it: a DC baseline,
// Gaussian noise and a list of pulses (double-exponential, or flat-topped for long pulses),
// summed, rounded and clipped to the 14-bit code range as a saturating ADC would.
typedef struct {
  longint unsigned start;  // timestamp of the pulse origin
  real frac;  // origin offset within the period, 0..1
  real amp;  // signed amplitude, codes
  real rise;  // time constants, samples
  real fall;
  int flat;  // plateau length, samples; 0 for a double-exponential pulse
  real norm;  // peak of the unscaled double-exponential
  real span;  // samples after which the pulse is dropped
} dp_pulse_t;

class dp_source;
  real base;
  real noise;
  dp_pulse_t pulses[$];
  local dp_rng rng;

  function new(dp_rng rng);
    this.rng = rng;
    base = 1000.0;
    noise = 0.0;
  endfunction

  // Double-exponential pulse with its maximum of amp (rise < fall).
  static function dp_pulse_t make_pulse(longint unsigned start, real amp, real rise, real fall,
                                        real frac);
    dp_pulse_t pulse;
    real t_peak;
    if (fall <= rise) fall = rise + 1.0;
    t_peak = $ln(fall / rise) * rise * fall / (fall - rise);
    pulse.start = start;
    pulse.frac = frac;
    pulse.amp = amp;
    pulse.rise = rise;
    pulse.fall = fall;
    pulse.flat = 0;
    pulse.norm = $exp(-t_peak / fall) - $exp(-t_peak / rise);
    pulse.span = 16.0 * fall;
    return pulse;
  endfunction

  function void add(dp_pulse_t pulse);
    pulses.push_back(pulse);
  endfunction

  function void add_pulse(longint unsigned start, real amp, real rise, real fall, real frac);
    add(make_pulse(start, amp, rise, fall, frac));
  endfunction

  // Samples from a double-exponential pulse's origin after which it stays below level codes:
  // its tail is below |amp| exp(-t / fall) / norm.
  static function real tail_length(dp_pulse_t pulse, real level);
    real start_level = (pulse.amp < 0.0 ? -pulse.amp : pulse.amp) / pulse.norm;
    return start_level > level ? pulse.fall * $ln(start_level / level) : 0.0;
  endfunction

  // Section 2's maximum for a double-exponential pulse alone, sampled as code_at samples it
  // but neither rounded nor clipped, through the exact recursion of both IIR sections
  // (k = k_code / 65536) from rest: the peak an ideal baseline tracker would let through.
  static function real ideal_filtered_peak(dp_pulse_t pulse, int unsigned k1_code,
                                           int unsigned k2_code);
    real k1 = real'(k1_code) / 65536.0;
    real k2 = real'(k2_code) / 65536.0;
    real y1 = 0.0, y2 = 0.0, peak = 0.0;
    for (int sample = 0; real'(sample) - pulse.frac <= pulse.span; sample ++) begin
      real t = real'(sample) - pulse.frac;
      real u = t < 0.0 ? 0.0 : pulse.amp * shape(pulse, t);
      y1 = y1 + k1 * (u - y1);
      y2 = y2 + k2 * (y1 - y2);
      if (y2 > peak) peak = y2;
    end
    return peak;
  endfunction

  // Flat-topped pulse: rises to amp, holds for flat samples, decays.
  function void add_flat_pulse(longint unsigned start, real amp, int flat, real rise, real fall);
    dp_pulse_t pulse;
    pulse.start = start;
    pulse.frac  = 0.0;
    pulse.amp   = amp;
    pulse.rise  = rise;
    pulse.fall  = fall;
    pulse.flat  = flat;
    pulse.norm  = 1.0;
    pulse.span  = real'(flat) + 16.0 * fall;
    pulses.push_back(pulse);
  endfunction

  // True if a flat-topped pulse starts within lead samples of ts or is still in progress.
  function bit near_long(longint unsigned ts, longint unsigned lead);
    foreach (pulses[index]) begin
      if (pulses[index].flat == 0) continue;
      if (ts + lead >= pulses[index].start &&
          ts <= pulses[index].start + longint'(pulses[index].span))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function void clear();
    pulses.delete();
  endfunction

  // The code of this channel at a timestamp; timestamps are asked in increasing order.
  function int unsigned code_at(longint unsigned ts);
    real value = base;
    dp_pulse_t kept[$];
    foreach (pulses[index]) begin
      real t = real'(longint'(ts - pulses[index].start)) - pulses[index].frac;
      if (ts < pulses[index].start) begin
        kept.push_back(pulses[index]);
        continue;
      end
      if (t > pulses[index].span) continue;
      kept.push_back(pulses[index]);
      if (t < 0.0) continue;
      value += pulses[index].amp * shape(pulses[index], t);
    end
    pulses = kept;
    if (noise > 0.0) value += noise * rng.gauss();
    if (value < 0.0) return 0;
    if (value > real'(cedar_pkg::SAMPLE_FULL_SCALE)) return int'(cedar_pkg::SAMPLE_FULL_SCALE);
    return int'($floor(value + 0.5));
  endfunction

  local static function real shape(dp_pulse_t pulse, real t);
    if (pulse.flat > 0) begin
      if (t < real'(pulse.flat)) return 1.0 - $exp(-t / pulse.rise);
      return (1.0 - $exp(
          -real'(pulse.flat) / pulse.rise
      )) * $exp(
          -(t - real'(pulse.flat)) / pulse.fall
      );
    end
    return ($exp(-t / pulse.fall) - $exp(-t / pulse.rise)) / pulse.norm;
  endfunction
endclass
