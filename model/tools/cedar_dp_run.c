/* cedar_dp_run: runs the channel datapath model over a text stimulus. Input, one sample per
 * line: channel code ts running k1 k2 thr cfg_word (decimal or 0x hex; '#' starts a comment
 * line). Output, one line per sample: d y1 y2 rec_valid word0 word1 (y1, y2 in Q15.12 units,
 * words in hex). Option -l N sets long_pulse_limit (default 4096). Each of the 16 channels
 * keeps its own state, reset at start.
 */
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../cedar_dp_model.h"

#define RUN_CHANNELS 16
#define RUN_LINE_MAX 512
#define RUN_DEFAULT_LONG_LIMIT 4096u

int main(int argc, char **argv) {
  cdm_state states[RUN_CHANNELS];
  char line[RUN_LINE_MAX];
  unsigned long long fields[8];
  uint32_t long_limit = RUN_DEFAULT_LONG_LIMIT;
  FILE *input = stdin;
  long line_number = 0;
  int channel;
  int arg;

  for (arg = 1; arg < argc; arg++) {
    if (strcmp(argv[arg], "-l") == 0 && arg + 1 < argc) {
      long_limit = (uint32_t)strtoul(argv[++arg], NULL, 0);
    } else if (input == stdin && argv[arg][0] != '-') {
      input = fopen(argv[arg], "r");
      if (input == NULL) {
        fprintf(stderr, "cedar_dp_run: cannot open %s\n", argv[arg]);
        return 2;
      }
    } else {
      fprintf(stderr, "usage: cedar_dp_run [-l long_pulse_limit] [stimulus]\n");
      return 2;
    }
  }

  for (channel = 0; channel < RUN_CHANNELS; channel++) {
    cdm_init(&states[channel], channel);
  }

  while (fgets(line, sizeof(line), input) != NULL) {
    cdm_params params;
    cdm_out out;
    char *cursor = line;
    char *end;
    int count;
    line_number++;
    while (*cursor == ' ' || *cursor == '\t') {
      cursor++;
    }
    if (*cursor == '#' || *cursor == '\n' || *cursor == '\0') {
      continue;
    }
    for (count = 0; count < 8; count++) {
      fields[count] = strtoull(cursor, &end, 0);
      if (end == cursor) {
        break;
      }
      cursor = end;
    }
    if (count != 8 || fields[0] >= RUN_CHANNELS) {
      fprintf(stderr, "cedar_dp_run: bad stimulus line %ld\n", line_number);
      return 2;
    }
    cdm_params_from_words(&params, (uint32_t)fields[4], (uint32_t)fields[5],
                          (uint32_t)fields[6], (uint32_t)fields[7], long_limit);
    cdm_step(&states[fields[0]], &params, (uint16_t)fields[1], (uint64_t)fields[2],
             fields[3] != 0, &out);
    printf("%" PRId32 " %" PRId32 " %" PRId32 " %d 0x%08" PRIx32 " 0x%08" PRIx32 "\n", out.d,
           out.y1, out.y2, out.record_valid, out.word0, out.word1);
  }
  if (input != stdin) {
    fclose(input);
  }
  return 0;
}
