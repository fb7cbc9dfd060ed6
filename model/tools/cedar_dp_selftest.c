/* cedar_dp_selftest: checks the datapath model against small cases worked out by hand from
 * the pseudo-code of the specification's "Channel datapath" chapter. Each expected value is
 * derived in the comment beside it. Prints one line per failed check and a summary; exits
 * non-zero on any failure.
 */
#include <stdio.h>
#include <stdint.h>
#include <inttypes.h>

#include "../cedar_dp_model.h"

static int checks;
static int failures;

static void check(const char *what, int64_t got, int64_t expected) {
  checks++;
  if (got != expected) {
    failures++;
    printf("FAIL %s: got %" PRId64 " expected %" PRId64 "\n", what, got, expected);
  }
}

static cdm_params make_params(uint32_t k1, uint32_t k2, uint32_t thr, int enable, int negative,
                              uint32_t shift, uint32_t guard, uint32_t holdoff,
                              uint32_t limit) {
  cdm_params params;
  params.k1 = k1;
  params.k2 = k2;
  params.threshold = thr;
  params.enable = enable;
  params.negative = negative;
  params.shift = shift;
  params.guard = guard;
  params.holdoff = holdoff;
  params.long_pulse_limit = limit;
  return params;
}

static void test_floor_shift(void) {
  check("floor_shift(-1,1)", cdm_floor_shift(-1, 1), -1);
  check("floor_shift(-3,1)", cdm_floor_shift(-3, 1), -2);
  check("floor_shift(5,1)", cdm_floor_shift(5, 1), 2);
  check("floor_shift(-4,2)", cdm_floor_shift(-4, 2), -1);
  check("floor_shift(-5,2)", cdm_floor_shift(-5, 2), -2);
  check("floor_shift(0,3)", cdm_floor_shift(0, 3), 0);
  check("floor_shift(-65536,16)", cdm_floor_shift(-65536, 16), -1);
  check("floor_shift(-65537,16)", cdm_floor_shift(-65537, 16), -2);
}

static void test_params_from_words(void) {
  cdm_params params;
  /* holdoff 0x21, rsvd 0x3 (ignored), guard 0x1234, shift 0x9, rsvd 0x3, negative 1, enable 0 */
  const uint32_t word = (0x21u << 24) | (0x3u << 22) | (0x1234u << 8) | (0x9u << 4) | 0xEu;
  cdm_params_from_words(&params, 0x12345u, 0xABCDu, 0x7FFFu, word, 4096);
  check("words k1 masked to 16 bits", params.k1, 0x2345);
  check("words k2", params.k2, 0xABCD);
  check("words threshold masked to 14 bits", params.threshold, 0x3FFF);
  check("words holdoff", params.holdoff, 0x21);
  check("words guard", params.guard, 0x1234);
  check("words shift", params.shift, 0x9);
  check("words negative", params.negative, 1);
  check("words enable", params.enable, 0);
}

static void test_baseline(void) {
  cdm_state state;
  cdm_params params = make_params(0, 0, 0, 1, 0, 6, 64, 2, 4096);
  cdm_init(&state, 0);
  /* seeding sample: b = 1000 << 12 = 4096000, d = 0 */
  check("bl s1 d", cdm_baseline_step(&state, &params, 1000), 0);
  check("bl s1 b", state.b, 4096000);
  /* dev = 10, diff = 10 << 12 = 40960, b += 40960 >> 6 = 640 */
  check("bl s2 d", cdm_baseline_step(&state, &params, 1010), 10);
  check("bl s2 b", state.b, 4096640);
  /* int(b) = 1000, dev = 10, diff = 4136960 - 4096640 = 40320, >> 6 = 630 */
  check("bl s3 d", cdm_baseline_step(&state, &params, 1010), 10);
  check("bl s3 b", state.b, 4097270);
  /* dev = 200 > G: freeze, hold = H = 2 */
  check("bl s4 d", cdm_baseline_step(&state, &params, 1200), 200);
  check("bl s4 b", state.b, 4097270);
  check("bl s4 hold", state.hold, 2);
  /* hold-off counts down with b frozen */
  check("bl s5 d", cdm_baseline_step(&state, &params, 1000), 0);
  check("bl s5 hold", state.hold, 1);
  check("bl s5 b", state.b, 4097270);
  check("bl s6 d", cdm_baseline_step(&state, &params, 1000), 0);
  check("bl s6 hold", state.hold, 0);
  check("bl s6 b", state.b, 4097270);
  /* tracking again: diff = 4096000 - 4097270 = -1270, floor(-1270 / 64) = -20 */
  check("bl s7 d", cdm_baseline_step(&state, &params, 1000), 0);
  check("bl s7 b", state.b, 4097250);
  /* negative polarity: dev = 990 - 1000 = -10, d = 10;
   * diff = 990*4096 - 4097250 = -42210, floor(-42210 / 64) = -660 */
  params.negative = 1;
  check("bl s8 d", cdm_baseline_step(&state, &params, 990), 10);
  check("bl s8 b", state.b, 4096590);
  /* |dev| equal to the guard does not freeze: int(b) = 1000, x = 1064, dev = 64;
   * diff = 1064*4096 - 4096590 = 261554, >> 6 = 4086 (floor of 4086.78) */
  params.negative = 0;
  check("bl s9 d", cdm_baseline_step(&state, &params, 1064), 64);
  check("bl s9 b", state.b, 4100676);
  check("bl s9 hold", state.hold, 0);
  /* shift 0 follows x at once: int(b) = 1001, dev = 500 - 1001 = -501 (within guard 16383) */
  params.shift = 0;
  params.guard = 16383;
  check("bl s10 d", cdm_baseline_step(&state, &params, 500), -501);
  check("bl s10 b", state.b, 500 * 4096);
  /* full-scale swing: dev = 16383 - 500 = 15883, clamp range not reached */
  check("bl s11 d", cdm_baseline_step(&state, &params, 16383), 15883);
  /* dev = 0 - 16383 = -16383 with negative polarity: d = 16383 (at the clamp) */
  params.negative = 1;
  check("bl s12 d", cdm_baseline_step(&state, &params, 0), 16383);
  /* reset seeds again from the next sample */
  cdm_init(&state, 0);
  check("bl reseed d", cdm_baseline_step(&state, &params, 7), 0);
  check("bl reseed b", state.b, 7 * 4096);
}

static void test_iir(void) {
  int64_t y;
  /* k = 1: delta = (e + 2^15) >> 16 with e = u - y */
  y = 0;
  check("iir round 0.5 up", cdm_iir_step(&y, 1, 32768), 1);
  y = 0;
  check("iir round 0.4375 down", cdm_iir_step(&y, 1, 28672), 0);
  y = 0;
  check("iir round -0.5 up to 0", cdm_iir_step(&y, 1, -32768), 0);
  y = 0;
  check("iir round -0.5625 to -1", cdm_iir_step(&y, 1, -36864), -1);
  y = 0;
  check("iir round -1.5 up to -1", cdm_iir_step(&y, 1, -98304), -1);
  y = 0;
  check("iir round below -1.5 to -2", cdm_iir_step(&y, 1, -98305), -2);
  /* k = 0.25, u = 100 << 12: y = 409600/4 = 102400, then + 307200/4 = 179200 */
  y = 0;
  check("iir k 0x4000 step 1", cdm_iir_step(&y, 0x4000, 409600), 102400);
  check("iir k 0x4000 step 2", cdm_iir_step(&y, 0x4000, 409600), 179200);
  /* k = 0 freezes */
  check("iir k 0 freezes", cdm_iir_step(&y, 0, 0), 179200);
  /* k = 0xFFFF: 409600 * 65535 = 26843136000, + 32768, / 65536 = 409594.25 -> 409594 */
  y = 0;
  check("iir k 0xFFFF", cdm_iir_step(&y, 0xFFFF, 409600), 409594);
  /* saturation at the Q15.12 rails (only reachable with inputs beyond the legal range) */
  y = CDM_FILT_MAX;
  check("iir sat high", cdm_iir_step(&y, 0xFFFF, CDM_FILT_MAX + 100000), CDM_FILT_MAX);
  y = CDM_FILT_MIN;
  check("iir sat low", cdm_iir_step(&y, 0xFFFF, CDM_FILT_MIN - 100000), CDM_FILT_MIN);
}

static void test_peak(void) {
  cdm_state state;
  cdm_out out;
  /* threshold 10 codes: above means v > 40960; long pulse limit 4; channel 5 */
  cdm_params params = make_params(0, 0, 10, 1, 0, 6, 64, 32, 4);
  cdm_init(&state, 5);
  cdm_peak_step(&state, &params, 40960, 0, 100, 1, &out);
  check("pk equal to threshold stays idle", state.pk_state, CDM_PEAK_IDLE);
  check("pk no record", out.record_valid, 0);
  cdm_peak_step(&state, &params, 40961, 0, 101, 1, &out);
  check("pk arms", state.pk_state, CDM_PEAK_ARMED);
  check("pk arm len", state.pk_len, 1);
  cdm_peak_step(&state, &params, 50000, 0, 102, 1, &out);
  cdm_peak_step(&state, &params, 50000, 0, 103, 1, &out); /* tie: first maximum wins */
  check("pk tie keeps ts", (int64_t)state.pk_max_ts, 102);
  check("pk len 3 no record", out.record_valid, 0);
  /* len reaches 4 = limit: long record, peak (50000 + 2) >> 2 = 12500, ts 102 */
  cdm_peak_step(&state, &params, 45000, 0, 104, 1, &out);
  check("pk long record", out.record_valid, 1);
  check("pk long word0", out.word0, (5u << 28) | (0x2u << 24) | 12500u);
  check("pk long word1", out.word1, 102);
  check("pk long state", state.pk_state, CDM_PEAK_LONG);
  /* LONG: no record for the tail */
  cdm_peak_step(&state, &params, 60000, 0, 105, 1, &out);
  check("pk tail no record", out.record_valid, 0);
  cdm_peak_step(&state, &params, 40960, 0, 106, 1, &out);
  check("pk tail end no record", out.record_valid, 0);
  check("pk tail end idle", state.pk_state, CDM_PEAK_IDLE);
  /* over-range on the arming sample; max 41002 rounds half up: 41004 >> 2 = 10251 */
  cdm_peak_step(&state, &params, 41002, 1, 0x123456789ABCull, 1, &out);
  cdm_peak_step(&state, &params, 41001, 0, 0x123456789ABDull, 1, &out);
  cdm_peak_step(&state, &params, 40000, 0, 0x123456789ABEull, 1, &out);
  check("pk ovr record", out.record_valid, 1);
  check("pk ovr word0", out.word0, (5u << 28) | (0x1u << 24) | 10251u);
  check("pk ts low 32 bits", out.word1, 0x56789ABCu);
  /* over-range on a later sample of the pulse; max 41001: 41003 >> 2 = 10250 */
  cdm_peak_step(&state, &params, 41001, 0, 200, 1, &out);
  cdm_peak_step(&state, &params, 41000, 1, 201, 1, &out);
  cdm_peak_step(&state, &params, 0, 1, 202, 1, &out); /* falling sample's flag not counted */
  check("pk later ovr word0", out.word0, (5u << 28) | (0x1u << 24) | 10250u);
  check("pk later ovr word1", out.word1, 200);
  /* falling sample over range, pulse not: no flag */
  cdm_peak_step(&state, &params, 41001, 0, 300, 1, &out);
  cdm_peak_step(&state, &params, 0, 1, 301, 1, &out);
  check("pk falling ovr ignored", out.word0, (5u << 28) | 10250u);
  /* run gating: the state machine runs, the record is not emitted */
  cdm_peak_step(&state, &params, 50000, 0, 400, 1, &out);
  cdm_peak_step(&state, &params, 0, 0, 401, 0, &out);
  check("pk not running no record", out.record_valid, 0);
  check("pk not running idle", state.pk_state, CDM_PEAK_IDLE);
  /* armed while stopped, ends running: emitted */
  cdm_peak_step(&state, &params, 50000, 0, 500, 0, &out);
  cdm_peak_step(&state, &params, 0, 0, 501, 1, &out);
  check("pk end running emits", out.record_valid, 1);
  check("pk end running word1", out.word1, 500);
  /* enable gating */
  params.enable = 0;
  cdm_peak_step(&state, &params, 50000, 0, 600, 1, &out);
  cdm_peak_step(&state, &params, 0, 0, 601, 1, &out);
  check("pk disabled no record", out.record_valid, 0);
  check("pk disabled idle", state.pk_state, CDM_PEAK_IDLE);
}

static void test_chain(void) {
  cdm_state state;
  cdm_out out;
  /* k1 = k2 = 0xFFFF, threshold 0, guard 16383, shift 15, channel 2 */
  cdm_params params = make_params(0xFFFF, 0xFFFF, 0, 1, 0, 15, 16383, 0, 100);
  cdm_init(&state, 2);
  cdm_step(&state, &params, 16382, 10, 1, &out);
  check("chain s1 d", out.d, 0);
  check("chain s1 y2", out.y2, 0);
  /* d = 1, u = 4096: 4096*65535 + 32768 = 268464128, / 65536 = 4096.5 -> 4096 in both */
  cdm_step(&state, &params, 16383, 11, 1, &out);
  check("chain s2 d", out.d, 1);
  check("chain s2 y1", out.y1, 4096);
  check("chain s2 y2", out.y2, 4096);
  check("chain s2 no record", out.record_valid, 0);
  /* b unchanged (4096 >> 15 = 0), d = 0: e = -4096, -268431360 + 32768 -> -4095.5 -> -4096 */
  cdm_step(&state, &params, 16382, 12, 1, &out);
  check("chain s3 d", out.d, 0);
  check("chain s3 y1", out.y1, 0);
  check("chain s3 y2", out.y2, 0);
  check("chain s3 record", out.record_valid, 1);
  /* peak (4096 + 2) >> 2 = 1024, over-range from code 16383, channel 2, ts 11 */
  check("chain s3 word0", out.word0, 0x21000400u);
  check("chain s3 word1", out.word1, 11);
  /* code 0 is over range too (negative detector) */
  params.negative = 1;
  cdm_init(&state, 3);
  cdm_step(&state, &params, 1, 20, 1, &out);
  cdm_step(&state, &params, 0, 21, 1, &out);
  check("chain zero d", out.d, 1);
  cdm_step(&state, &params, 1, 22, 1, &out);
  check("chain zero word0", out.word0, 0x31000400u);
  check("chain zero word1", out.word1, 21);
  /* codes 1 and 16382 are not over range */
  params.negative = 0;
  cdm_init(&state, 3);
  cdm_step(&state, &params, 16381, 30, 1, &out);
  cdm_step(&state, &params, 16382, 31, 1, &out);
  cdm_step(&state, &params, 16381, 32, 1, &out);
  check("chain no ovr word0", out.word0, 0x30000400u);
}


static void test_corners(void) {
  cdm_state state;
  cdm_out out;
  int64_t y;
  /* threshold 16383: above means v > 16383 * 4096 = 67104768; limit 2; channel 9 */
  cdm_params params = make_params(0, 0, 16383, 1, 0, 6, 64, 0, 2);
  cdm_init(&state, 9);
  /* max at the Q15.12 rail 2^26 - 1: (2^26 + 1) >> 2 = 2^24, clamped to 2^24 - 1 */
  cdm_peak_step(&state, &params, CDM_FILT_MAX, 0, 7, 1, &out);
  check("corner rail arms", state.pk_state, CDM_PEAK_ARMED);
  cdm_peak_step(&state, &params, 0, 0, 8, 1, &out);
  check("corner peak clamp word0", out.word0, (9u << 28) | 0xFFFFFFu);
  check("corner peak clamp word1", out.word1, 7);
  /* limit 2 reached on a new maximum: the long record carries it, (60000 + 2) >> 2 = 15000 */
  params.threshold = 10;
  cdm_peak_step(&state, &params, 50000, 0, 20, 1, &out);
  cdm_peak_step(&state, &params, 60000, 0, 21, 1, &out);
  check("corner long at limit record", out.record_valid, 1);
  check("corner long at limit word0", out.word0, (9u << 28) | (0x2u << 24) | 15000u);
  check("corner long at limit word1", out.word1, 21);
  /* LONG to IDLE and straight back to ARMED on the next sample above */
  cdm_peak_step(&state, &params, 0, 0, 22, 1, &out);
  check("corner long ends", state.pk_state, CDM_PEAK_IDLE);
  cdm_peak_step(&state, &params, 45000, 0, 23, 1, &out);
  check("corner re-arms", state.pk_state, CDM_PEAK_ARMED);
  check("corner re-arm len", state.pk_len, 1);

  /* hold-off 0: the sample after a freeze tracks again at once */
  params = make_params(0, 0, 0, 1, 0, 15, 64, 0, 4096);
  cdm_init(&state, 0);
  check("corner seed 0 d", cdm_baseline_step(&state, &params, 0), 0);
  check("corner seed 0 b", state.b, 0);
  /* dev = 16383 > 64: freeze, hold = 0 */
  check("corner full swing d", cdm_baseline_step(&state, &params, 16383), 16383);
  check("corner full swing b", state.b, 0);
  check("corner full swing hold", state.hold, 0);
  /* dev = 1, diff = 4096, 4096 >> 15 = 0: b unchanged */
  check("corner tracks d", cdm_baseline_step(&state, &params, 1), 1);
  check("corner tracks b", state.b, 0);
  /* negative diff floors: b = 1000 << 12, x = 999, diff = -4096, floor(-4096 / 2^15) = -1 */
  cdm_init(&state, 0);
  cdm_baseline_step(&state, &params, 1000);
  check("corner floor d", cdm_baseline_step(&state, &params, 999), -1);
  check("corner floor b", state.b, 4096000 - 1);
  /* int(b) is now 999: x = 1000 gives dev = 1, diff = 4096000 - 4095999 = 1, >> 15 = 0 */
  check("corner int part d", cdm_baseline_step(&state, &params, 1000), 1);
  check("corner int part b", state.b, 4096000 - 1);

  /* k = 0.5, e = -3 LSB: -98304 + 32768 = -65536, >> 16 = -1 (half rounds up) */
  y = 0;
  check("corner iir -1.5 lsb", cdm_iir_step(&y, 0x8000, -3), -1);
  /* k = 0.5, e = +3 LSB: 98304 + 32768 = 131072, >> 16 = 2 */
  y = 0;
  check("corner iir +1.5 lsb", cdm_iir_step(&y, 0x8000, 3), 2);
  /* dead band: k = 1/65536 moves y by one LSB once |e| >= 2^15 LSB */
  y = 0;
  check("corner iir small k below", cdm_iir_step(&y, 1, 32767), 0);
  check("corner iir small k at", cdm_iir_step(&y, 1, 32768), 1);
}

static void test_reseed(void) {
  cdm_state state;
  /* guard 64, hold-off 5, shift 6, long_pulse_limit L = 3 */
  cdm_params params = make_params(0, 0, 0, 1, 0, 6, 64, 5, 3);
  cdm_init(&state, 0);
  cdm_baseline_step(&state, &params, 1000);
  /* a step of +1000: frozen for two samples (over 1, 2), hold-off loaded */
  check("reseed s1 d", cdm_baseline_step(&state, &params, 2000), 1000);
  check("reseed s1 over", state.over, 1);
  check("reseed s1 hold", state.hold, 5);
  check("reseed s2 d", cdm_baseline_step(&state, &params, 2000), 1000);
  check("reseed s2 b", state.b, 1000 * 4096);
  check("reseed s2 over", state.over, 2);
  /* third deviating sample: over + 1 == L re-seeds; d still from the old b */
  check("reseed s3 d", cdm_baseline_step(&state, &params, 2000), 1000);
  check("reseed s3 b", state.b, 2000 * 4096);
  check("reseed s3 over", state.over, 0);
  check("reseed s3 hold", state.hold, 0);
  /* the new level is the baseline: d = 0, tracking (diff 0) */
  check("reseed s4 d", cdm_baseline_step(&state, &params, 2000), 0);
  check("reseed s4 b", state.b, 2000 * 4096);
  /* a sample back within the guard restarts the count: 2 deviating, 1 inside, 2 deviating */
  check("reseed gap s1 d", cdm_baseline_step(&state, &params, 1000), -1000);
  check("reseed gap s2 d", cdm_baseline_step(&state, &params, 1000), -1000);
  check("reseed gap s2 over", state.over, 2);
  /* dev = 10 inside the guard, hold-off 5 running: frozen, over cleared */
  check("reseed gap s3 d", cdm_baseline_step(&state, &params, 2010), 10);
  check("reseed gap s3 over", state.over, 0);
  check("reseed gap s3 hold", state.hold, 4);
  check("reseed gap s4 d", cdm_baseline_step(&state, &params, 1000), -1000);
  check("reseed gap s5 d", cdm_baseline_step(&state, &params, 1000), -1000);
  check("reseed gap s5 b", state.b, 2000 * 4096);
  check("reseed gap s5 over", state.over, 2);
  /* third consecutive: re-seeds downwards */
  check("reseed gap s6 d", cdm_baseline_step(&state, &params, 1000), -1000);
  check("reseed gap s6 b", state.b, 1000 * 4096);
  check("reseed gap s7 d", cdm_baseline_step(&state, &params, 1000), 0);
  /* negative polarity: d is negated, the count is on |dev| */
  params.negative = 1;
  cdm_baseline_step(&state, &params, 0);
  cdm_baseline_step(&state, &params, 0);
  check("reseed neg s3 d", cdm_baseline_step(&state, &params, 0), 1000);
  check("reseed neg s3 b", state.b, 0);
  check("reseed neg s4 d", cdm_baseline_step(&state, &params, 0), 0);
}

int main(void) {
  test_floor_shift();
  test_params_from_words();
  test_baseline();
  test_iir();
  test_peak();
  test_chain();
  test_corners();
  test_reseed();
  printf("model self-test: %d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
