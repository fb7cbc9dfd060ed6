/* cedar_block_selftest: runs the block packer's CRC and packing self-test stand-alone. */
#include <stdio.h>

#include "../cedar_block_model.h"

int main(void) {
  int failures = cbm_selftest(1);
  printf("%s: %d failure(s)\n", failures == 0 ? "PASS" : "FAIL", failures);
  return failures == 0 ? 0 : 1;
}
