/* cedar_dp_dpi: DPI-C access to the channel datapath model for SystemVerilog testbenches.
 *
 * The glue holds the state of all 16 channels (index = global channel number, which is also
 * the channel field of the records) and, beside each, a double-precision reference of the
 * two IIR sections fed with the same baseline-corrected difference d. The testbench decides
 * which active set applies to each sample (the coefficient switching rule of the
 * specification) and passes it with the sample; the model itself holds no coefficients.
 *
 * SystemVerilog imports (tb/dp/cedar_dp_dpi_pkg.sv declares them):
 *
 *   import "DPI-C" function void dpi_dp_init(input int channel);
 *       Reset one channel's model state and reference, as the datapath's reset does.
 *   import "DPI-C" function void dpi_dp_step(
 *       input int channel, input int k1, input int k2, input int thr, input int cfg_word,
 *       input int long_limit, input int code, input longint ts, input int running,
 *       output int d, output int y1, output int y2, output int rec_valid,
 *       output int rec_w0, output int rec_w1);
 *       Process one sample of the channel. k1, k2 (16-bit codes) and thr (14-bit) are the
 *       sample's active coefficient set; cfg_word is its channel configuration in the
 *       chan_cfg_t layout (holdoff 31:24, guard 21:8, shift 7:4, negative 1, enable 0);
 *       long_limit is CFG.long_pulse_limit; code the raw 14-bit sample; ts its 48-bit
 *       timestamp; running its run flag. Outputs: d, y1, y2 (Q15.12), and the record:
 *       rec_valid, rec_w0 (word 0: channel 31:28, flags 27:24, peak 23:0) and rec_w1
 *       (timestamp of the maximum, low 32 bits) as in the record layout of the
 *       specification, the gap flag always 0.
 *   import "DPI-C" function real dpi_dp_ref_y2(input int channel);
 *       The double-precision section 2 output after the last step, in integer units.
 *   import "DPI-C" function void dpi_dp_ref_max_clear(input int channel);
 *   import "DPI-C" function real dpi_dp_ref_max(input int channel);
 *       Running maximum of the double-precision section 2 output since the last clear
 *       (or init), for peak resolution measurements.
 *   import "DPI-C" function int dpi_dp_peak_state(input int channel);
 *       The peak detector state after the last step: 0 IDLE, 1 ARMED, 2 LONG.
 *
 * Channel numbers outside 0..15 are ignored (outputs zero).
 */
#include <float.h>
#include <limits.h>

#include "../cedar_dp_model.h"

#define DPI_CHANNELS 16

static cdm_state dpi_states[DPI_CHANNELS];
static cdm_ref_state dpi_refs[DPI_CHANNELS];
static double dpi_ref_max[DPI_CHANNELS];
static int dpi_ready[DPI_CHANNELS];

#ifdef __cplusplus
extern "C" {
#endif

void dpi_dp_init(int channel);
void dpi_dp_step(int channel, int k1, int k2, int thr, int cfg_word, int long_limit, int code,
                 long long ts, int running, int *d, int *y1, int *y2, int *rec_valid,
                 int *rec_w0, int *rec_w1);
double dpi_dp_ref_y2(int channel);
void dpi_dp_ref_max_clear(int channel);
double dpi_dp_ref_max(int channel);
int dpi_dp_peak_state(int channel);

/* Two's-complement reinterpretation without implementation-defined conversion. */
static int dpi_word_to_int(uint32_t word) {
  if (word > (uint32_t)INT_MAX) {
    return (int)(word - UINT32_C(0x80000000)) + INT_MIN;
  }
  return (int)word;
}

static int dpi_channel_ok(int channel) { return channel >= 0 && channel < DPI_CHANNELS; }

static void dpi_ensure(int channel) {
  if (!dpi_ready[channel]) {
    dpi_dp_init(channel);
  }
}

void dpi_dp_init(int channel) {
  if (!dpi_channel_ok(channel)) {
    return;
  }
  cdm_init(&dpi_states[channel], channel);
  cdm_ref_init(&dpi_refs[channel]);
  dpi_ref_max[channel] = -DBL_MAX;
  dpi_ready[channel] = 1;
}

void dpi_dp_step(int channel, int k1, int k2, int thr, int cfg_word, int long_limit, int code,
                 long long ts, int running, int *d, int *y1, int *y2, int *rec_valid,
                 int *rec_w0, int *rec_w1) {
  cdm_params params;
  cdm_out out;
  double ref_y2;
  if (!dpi_channel_ok(channel)) {
    *d = 0;
    *y1 = 0;
    *y2 = 0;
    *rec_valid = 0;
    *rec_w0 = 0;
    *rec_w1 = 0;
    return;
  }
  dpi_ensure(channel);
  cdm_params_from_words(&params, (uint32_t)k1, (uint32_t)k2, (uint32_t)thr, (uint32_t)cfg_word,
                        (uint32_t)long_limit);
  cdm_step(&dpi_states[channel], &params, (uint16_t)code, (uint64_t)ts, running != 0, &out);
  ref_y2 = cdm_ref_step(&dpi_refs[channel], params.k1, params.k2, (double)out.d);
  if (ref_y2 > dpi_ref_max[channel]) {
    dpi_ref_max[channel] = ref_y2;
  }
  *d = out.d;
  *y1 = out.y1;
  *y2 = out.y2;
  *rec_valid = out.record_valid;
  *rec_w0 = dpi_word_to_int(out.word0);
  *rec_w1 = dpi_word_to_int(out.word1);
}

double dpi_dp_ref_y2(int channel) {
  if (!dpi_channel_ok(channel)) {
    return 0.0;
  }
  dpi_ensure(channel);
  return dpi_refs[channel].y2;
}

void dpi_dp_ref_max_clear(int channel) {
  if (dpi_channel_ok(channel)) {
    dpi_ensure(channel);
    dpi_ref_max[channel] = -DBL_MAX;
  }
}

double dpi_dp_ref_max(int channel) {
  if (!dpi_channel_ok(channel)) {
    return 0.0;
  }
  dpi_ensure(channel);
  return dpi_ref_max[channel];
}

int dpi_dp_peak_state(int channel) {
  if (!dpi_channel_ok(channel)) {
    return 0;
  }
  dpi_ensure(channel);
  return dpi_states[channel].pk_state;
}

#ifdef __cplusplus
}
#endif
