/* Command-line driver of the binner model for the NumPy cross-check */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "esn_binner_model.h"

static esn_binner binner;
static esn_binner_inference taken;

static void print_window(void *context, uint32_t window, uint32_t inference, uint32_t t, const esn_bitmap *bitmap) {
  (void)context;
  printf("window %u inference %u t %u\n", window, inference, t);
  for (uint32_t polarity = 0; polarity < ESN_BINNER_POLARITIES; polarity++)
    for (uint32_t row = 0; row < binner.settings.height; row++)
      if ((*bitmap)[polarity][row][0] | (*bitmap)[polarity][row][1])
        printf("row %u %u %016llx %016llx\n", polarity, row, (unsigned long long)(*bitmap)[polarity][row][0],
               (unsigned long long)(*bitmap)[polarity][row][1]);
}

static int take(uint32_t set, const char *path) {
  if (esn_binner_take(&binner, set, &taken)) {
    printf("take refused %u\n", set);
    return 0;
  }
  esn_image *image = esn_image_new();
  esn_binner_write_regions(&binner.settings, &taken, image);
  int status = esn_image_save(image, 0, path);
  esn_image_free(image);
  printf("take %u inference %u\n", set, taken.number);
  return status;
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr,
            "usage: esn_binner FILE\n"
            "FILE holds one command a line:\n"
            "  enable WINDOW WIDTH HEIGHT TIMESTEPS CODE_WIDTH SET0 SET1 T_STRIDE (hex addresses)\n"
            "  word HEX | idle | discard | take SET IMAGE\n");
    return 2;
  }
  FILE *input = fopen(argv[1], "r");
  if (!input) {
    fprintf(stderr, "esn_binner: cannot read %s\n", argv[1]);
    return 1;
  }
  binner.hook = print_window;

  char line[512], path[400];
  unsigned long long word;
  esn_binner_settings settings;
  unsigned set;
  int status = 0;
  for (unsigned number = 1; !status && fgets(line, sizeof line, input); number++) {
    memset(&settings, 0, sizeof settings);
    if (sscanf(line, "enable %u %u %u %u %u %x %x %x", &settings.window, &settings.width, &settings.height,
               &settings.timesteps, &settings.code_width, &settings.set_base[0], &settings.set_base[1],
               &settings.t_stride) == 8) {
      if (!esn_binner_settings_check(&settings)) {
        fprintf(stderr, "esn_binner: line %u: settings out of range\n", number);
        status = 1;
      }
      esn_binner_enable(&binner, &settings);
    } else if (sscanf(line, "word %llx", &word) == 1) {
      esn_binner_word(&binner, (uint64_t)word);
    } else if (!strncmp(line, "idle", 4)) {
      esn_binner_idle(&binner);
    } else if (!strncmp(line, "discard", 7)) {
      esn_binner_discard(&binner);
    } else if (sscanf(line, "take %u %399s", &set, path) == 2) {
      status = take(set, path);
    } else if (line[0] != '\n' && line[0] != '#') {
      fprintf(stderr, "esn_binner: line %u not understood: %s", number, line);
      status = 1;
    }
  }
  fclose(input);
  printf("counters %u %u %u %u %u\n", binner.counters.events, binner.counters.backward, binner.counters.range,
         binner.counters.windows, binner.counters.starts);
  printf("pending %u\n", binner.pending_count);
  esn_binner_free(&binner);
  return status;
}
