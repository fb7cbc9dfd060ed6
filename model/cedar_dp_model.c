/* cedar_dp_model: bit-exact reference model of one channel of the shared channel datapath.
 * Every step follows the pseudo-code of the specification's "Channel datapath" chapter in
 * int64_t arithmetic; shifts of signed values are floor divisions written out, so nothing
 * depends on the implementation-defined right shift of negative numbers.
 */
#include "cedar_dp_model.h"

#include <string.h>

#define CDM_CODE_MASK 0x3FFFu
#define CDM_COEF_MASK 0xFFFFu
#define CDM_SHIFT_MASK 0xFu
#define CDM_HOLD_MASK 0xFFu
#define CDM_LEN_MASK 0xFFFFu
#define CDM_TS_MASK ((UINT64_C(1) << 48) - 1)
#define CDM_ROUND_HALF (INT64_C(1) << 15)
#define CDM_COEF_SHIFT 16
#define CDM_PEAK_ROUND 2
#define CDM_PEAK_SHIFT 2

int64_t cdm_floor_shift(int64_t v, unsigned s) {
  const uint64_t divisor = UINT64_C(1) << s;
  uint64_t magnitude;
  if (v >= 0) {
    return (int64_t)((uint64_t)v / divisor);
  }
  /* floor(v / 2^s) = -ceil(-v / 2^s) for negative v */
  magnitude = (uint64_t)(-v);
  return -(int64_t)((magnitude + divisor - 1) / divisor);
}

static int64_t sat(int64_t v, int64_t lo, int64_t hi) {
  if (v < lo) {
    return lo;
  }
  if (v > hi) {
    return hi;
  }
  return v;
}

void cdm_init(cdm_state *state, int channel) {
  memset(state, 0, sizeof(*state));
  state->channel = channel;
  state->pk_state = CDM_PEAK_IDLE;
}

void cdm_params_from_words(cdm_params *params, uint32_t k1, uint32_t k2, uint32_t threshold,
                           uint32_t cfg_word, uint32_t long_pulse_limit) {
  params->k1 = k1 & CDM_COEF_MASK;
  params->k2 = k2 & CDM_COEF_MASK;
  params->threshold = threshold & CDM_CODE_MASK;
  params->enable = (int)(cfg_word & 0x1u);
  params->negative = (int)((cfg_word >> 1) & 0x1u);
  params->shift = (cfg_word >> 4) & CDM_SHIFT_MASK;
  params->guard = (cfg_word >> 8) & CDM_CODE_MASK;
  params->holdoff = (cfg_word >> 24) & CDM_HOLD_MASK;
  params->long_pulse_limit = long_pulse_limit & CDM_LEN_MASK;
}

/* Baseline tracker: returns d and updates b, seeded, hold, over. A deviation beyond the
 * guard for long_pulse_limit consecutive samples re-seeds b from the last of them. */
int64_t cdm_baseline_step(cdm_state *state, const cdm_params *params, uint16_t code) {
  const int64_t x = (int64_t)(code & CDM_CODE_MASK);
  const int64_t x_q = x * (INT64_C(1) << CDM_FRAC_W);
  const int64_t b_use = state->seeded ? state->b : x_q;
  /* b_use is unsigned Q14.12, so its integer part is a plain floor */
  const int64_t dev = x - cdm_floor_shift(b_use, CDM_FRAC_W);
  const int64_t diff = x_q - b_use;
  const int64_t abs_dev = dev < 0 ? -dev : dev;
  const int beyond = abs_dev > (int64_t)(params->guard & CDM_CODE_MASK);
  const uint32_t over_next = (state->over + 1) & CDM_LEN_MASK;
  int64_t d;

  if (!state->seeded) {
    state->b = x_q;
    state->hold = 0;
    state->over = 0;
  } else if (beyond && over_next == (params->long_pulse_limit & CDM_LEN_MASK)) {
    /* re-seed: the level has been beyond the guard for long_pulse_limit samples */
    state->b = x_q;
    state->hold = 0;
    state->over = 0;
  } else if (beyond) {
    state->b = b_use;
    state->hold = params->holdoff & CDM_HOLD_MASK;
    state->over = over_next;
  } else if (state->hold > 0) {
    state->b = b_use;
    state->hold = (state->hold - 1) & CDM_HOLD_MASK;
    state->over = 0;
  } else {
    state->b = b_use + cdm_floor_shift(diff, params->shift & CDM_SHIFT_MASK);
    state->hold = 0;
    state->over = 0;
  }
  state->seeded = 1;
  /* d of a re-seeding sample still comes from the old b_use */
  d = params->negative ? -dev : dev;
  return sat(d, -CDM_D_MAX, CDM_D_MAX);
}

/* One IIR section: y += round(k * (u - y)), saturated to Q15.12. */
int64_t cdm_iir_step(int64_t *y, uint32_t k_code, int64_t u) {
  const int64_t e = u - *y;
  const int64_t p = e * (int64_t)(k_code & CDM_COEF_MASK);
  const int64_t delta = cdm_floor_shift(p + CDM_ROUND_HALF, CDM_COEF_SHIFT);
  *y = sat(*y + delta, CDM_FILT_MIN, CDM_FILT_MAX);
  return *y;
}

static uint32_t record_word0(int channel, int64_t max, int ovr, int long_pulse) {
  int64_t peak = cdm_floor_shift(max + CDM_PEAK_ROUND, CDM_PEAK_SHIFT);
  uint32_t flags = 0;
  peak = sat(peak, 0, CDM_PEAK_MAX);
  if (ovr) {
    flags |= CDM_REC_FLAG_OVER_RANGE;
  }
  if (long_pulse) {
    flags |= CDM_REC_FLAG_LONG_PULSE;
  }
  return ((uint32_t)(channel & 0xF) << CDM_REC_CHANNEL_SHIFT) |
         (flags << CDM_REC_FLAGS_SHIFT) | ((uint32_t)peak & CDM_REC_PEAK_MASK);
}

/* Peak detector: IDLE, ARMED, LONG on section 2's output v. */
void cdm_peak_step(cdm_state *state, const cdm_params *params, int64_t v, int or_flag,
                   uint64_t ts, int running, cdm_out *out) {
  const int64_t thr_q = (int64_t)(params->threshold & CDM_CODE_MASK) * (INT64_C(1) << CDM_FRAC_W);
  const uint32_t limit = params->long_pulse_limit & CDM_LEN_MASK;
  const int above = v > thr_q;
  int emit = 0;
  int emit_long = 0;

  ts &= CDM_TS_MASK;
  switch (state->pk_state) {
    case CDM_PEAK_IDLE:
      if (above) {
        state->pk_state = CDM_PEAK_ARMED;
        state->pk_max = v;
        state->pk_max_ts = ts;
        state->pk_len = 1;
        state->pk_ovr = or_flag;
      }
      break;
    case CDM_PEAK_ARMED:
      if (above) {
        state->pk_len = (state->pk_len + 1) & CDM_LEN_MASK;
        state->pk_ovr |= or_flag;
        /* strictly greater: the first maximum wins on ties */
        if (v > state->pk_max) {
          state->pk_max = v;
          state->pk_max_ts = ts;
        }
        if (state->pk_len == limit) {
          emit = 1;
          emit_long = 1;
          state->pk_state = CDM_PEAK_LONG;
        }
      } else {
        emit = 1;
        state->pk_state = CDM_PEAK_IDLE;
      }
      break;
    default: /* CDM_PEAK_LONG: no record for the tail */
      if (!above) {
        state->pk_state = CDM_PEAK_IDLE;
      }
      break;
  }

  /* the state machine runs always; emission is gated by run and enable */
  out->record_valid = emit && running && params->enable;
  if (out->record_valid) {
    out->word0 = record_word0(state->channel, state->pk_max, state->pk_ovr, emit_long);
    out->word1 = (uint32_t)(state->pk_max_ts & 0xFFFFFFFFu);
  } else {
    out->word0 = 0;
    out->word1 = 0;
  }
}

void cdm_step(cdm_state *state, const cdm_params *params, uint16_t code, uint64_t ts,
              int running, cdm_out *out) {
  const uint32_t x = code & CDM_CODE_MASK;
  const int or_flag = (x == 0) || (x == CDM_SAMPLE_MAX);
  const int64_t d = cdm_baseline_step(state, params, code);
  const int64_t y1 = cdm_iir_step(&state->y1, params->k1, d * (INT64_C(1) << CDM_FRAC_W));
  /* section 2 takes section 1's new output, not truncated */
  const int64_t y2 = cdm_iir_step(&state->y2, params->k2, y1);

  out->d = (int32_t)d;
  out->y1 = (int32_t)y1;
  out->y2 = (int32_t)y2;
  cdm_peak_step(state, params, y2, or_flag, ts, running, out);
}

void cdm_ref_init(cdm_ref_state *ref) {
  ref->y1 = 0.0;
  ref->y2 = 0.0;
}

double cdm_ref_step(cdm_ref_state *ref, uint32_t k1, uint32_t k2, double u) {
  const double k1_real = (double)(k1 & CDM_COEF_MASK) / 65536.0;
  const double k2_real = (double)(k2 & CDM_COEF_MASK) / 65536.0;
  ref->y1 = ref->y1 + k1_real * (u - ref->y1);
  ref->y2 = ref->y2 + k2_real * (ref->y1 - ref->y2);
  return ref->y2;
}
