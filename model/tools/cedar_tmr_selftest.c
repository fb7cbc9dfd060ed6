/* cedar_tmr_selftest: runs the configuration store model's self-test stand-alone. */
#include <stdio.h>

#include "../cedar_tmr_model.h"

int main(void) {
  int failures = ctm_selftest(1);
  printf("%s: %d failure(s)\n", failures == 0 ? "PASS" : "FAIL", failures);
  return failures == 0 ? 0 : 1;
}
