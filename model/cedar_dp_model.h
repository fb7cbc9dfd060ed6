/* cedar_dp_model: bit-exact reference model of one channel of the shared channel datapath
 * (baseline tracker, IIR sections 1 and 2, peak detector), sample by sample, as the
 * specification's "Channel datapath" chapter describes it, plus a double-precision reference
 * of the two IIR sections for resolution and bound checks. Plain C99.
 */
#ifndef CEDAR_DP_MODEL_H
#define CEDAR_DP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Widths and constants of the datapath formats (Channel datapath, "Formats"). */
#define CDM_SAMPLE_MAX 16383            /* 14-bit raw code full scale */
#define CDM_FRAC_W 12                   /* fractional bits of baseline and filter state */
#define CDM_FILT_MAX ((INT64_C(1) << 26) - 1)   /* signed Q15.12, 27 bits */
#define CDM_FILT_MIN (-(INT64_C(1) << 26))
#define CDM_D_MAX 16383                 /* baseline-corrected difference clamp */
#define CDM_PEAK_MAX ((INT64_C(1) << 24) - 1)   /* unsigned Q14.10, 24 bits */

/* Record word 0 layout (Record path, "Record layout"). */
#define CDM_REC_CHANNEL_SHIFT 28
#define CDM_REC_FLAGS_SHIFT 24
#define CDM_REC_FLAG_OVER_RANGE 0x1u
#define CDM_REC_FLAG_LONG_PULSE 0x2u
#define CDM_REC_FLAG_GAP 0x4u
#define CDM_REC_PEAK_MASK 0xFFFFFFu

/* Peak detector states. */
enum cdm_peak_state { CDM_PEAK_IDLE = 0, CDM_PEAK_ARMED = 1, CDM_PEAK_LONG = 2 };

/* Per-channel state; every field is reset to zero by cdm_init. */
typedef struct {
  int channel;        /* global channel number 0..15, written into records */
  /* baseline tracker */
  int64_t b;          /* unsigned Q14.12 */
  int seeded;
  uint32_t hold;      /* 8-bit hold-off counter */
  uint32_t over;      /* 16-bit count of consecutive samples beyond the guard */
  /* IIR sections */
  int64_t y1;         /* signed Q15.12 */
  int64_t y2;         /* signed Q15.12 */
  /* peak detector */
  int pk_state;       /* enum cdm_peak_state */
  int64_t pk_max;     /* signed Q15.12 */
  uint64_t pk_max_ts; /* 48 bits */
  uint32_t pk_len;    /* 16 bits */
  int pk_ovr;
} cdm_state;

/* The channel's active set for one sample: coefficient bank {k1, k2, threshold}, channel
 * configuration {enable, negative, shift, guard, holdoff}, and the configuration's
 * long_pulse_limit. Fields are masked to their widths by cdm_step. */
typedef struct {
  uint32_t k1;               /* unsigned Q0.16 code */
  uint32_t k2;               /* unsigned Q0.16 code */
  uint32_t threshold;        /* 14-bit codes */
  int enable;                /* records are emitted only when set */
  int negative;              /* pulses go below the baseline */
  uint32_t shift;            /* baseline shift S, 0..15 */
  uint32_t guard;            /* baseline guard G, 14-bit codes */
  uint32_t holdoff;          /* baseline hold-off H, 8-bit samples */
  uint32_t long_pulse_limit; /* 2..65535 samples; also the tracker's re-seed count */
} cdm_params;

/* Outputs of one sample. */
typedef struct {
  int32_t d;          /* baseline-corrected difference, signed integer */
  int32_t y1;         /* section 1 output, signed Q15.12 */
  int32_t y2;         /* section 2 output, signed Q15.12 */
  int record_valid;   /* the peak detector emits a record with this sample */
  uint32_t word0;     /* channel 31:28, flags 27:24 (gap always 0), peak 23:0 */
  uint32_t word1;     /* timestamp of the maximum, low 32 bits */
} cdm_out;

/* Reset one channel's state (as after reset) and bind it to a global channel number. */
void cdm_init(cdm_state *state, int channel);

/* Fill params from the packed words the hardware uses: k1, k2, threshold as in the
 * coefficient bank, cfg_word as the channel configuration word (holdoff 31:24, guard 21:8,
 * shift 7:4, negative 1, enable 0). */
void cdm_params_from_words(cdm_params *params, uint32_t k1, uint32_t k2, uint32_t threshold,
                           uint32_t cfg_word, uint32_t long_pulse_limit);

/* Process one sample of the channel: raw 14-bit code, its 48-bit timestamp, and whether it
 * belongs to a running period. params is the channel's active set for this sample. */
void cdm_step(cdm_state *state, const cdm_params *params, uint16_t code, uint64_t ts,
              int running, cdm_out *out);

/* The stages of cdm_step, for unit tests of one stage. cdm_baseline_step returns d;
 * cdm_iir_step updates *y with input u (Q15.12) and coefficient code k and returns it;
 * cdm_peak_step takes section 2's output v and fills the record fields of out. */
int64_t cdm_baseline_step(cdm_state *state, const cdm_params *params, uint16_t code);
int64_t cdm_iir_step(int64_t *y, uint32_t k_code, int64_t u);
void cdm_peak_step(cdm_state *state, const cdm_params *params, int64_t v, int or_flag,
                   uint64_t ts, int running, cdm_out *out);

/* Floor of v / 2^s for any sign of v (an arithmetic right shift), 0 <= s < 62. */
int64_t cdm_floor_shift(int64_t v, unsigned s);

/* Double-precision reference of the two IIR sections: the exact recursion
 * y[n] = y[n-1] + k (u[n] - y[n-1]) with k = k_code / 65536, in integer units. */
typedef struct {
  double y1;
  double y2;
} cdm_ref_state;

void cdm_ref_init(cdm_ref_state *ref);

/* One step with input u (the baseline-corrected difference d); returns section 2's output. */
double cdm_ref_step(cdm_ref_state *ref, uint32_t k1, uint32_t k2, double u);

#ifdef __cplusplus
}
#endif

#endif
