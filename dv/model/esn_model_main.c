/* Command-line driver of the reference model and the scenario generator */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "esn_model.h"

static int usage(void) {
  fprintf(stderr,
          "usage: esn_model run IN.img OUT.img\n"
          "       esn_model build SPEC SEED OUT.img\n");
  return 2;
}

static void print_value(const char *name, uint64_t value, int known) {
  if (known)
    printf("%s %llu\n", name, (unsigned long long)value);
  else
    printf("%s ?\n", name);
}

static int run(const char *input, const char *output) {
  uint32_t chain_base;
  esn_image *image = esn_image_load(input, &chain_base);
  if (!image) {
    fprintf(stderr, "esn_model: cannot read %s\n", input);
    return 1;
  }
  esn_model_result result;
  int status = esn_model_run(image, chain_base, NULL, &result);
  print_value("err_code", result.err_code, 1);
  print_value("err_addr", result.err_addr, result.known_err_addr);
  print_value("layers_done", result.layers_done, 1);
  print_value("malformed_rows", result.malformed_rows, result.known_malformed);
  print_value("stream_err", (uint64_t)result.stream_err, result.known_stream);
  print_value("events", result.events, result.known_events);
  print_value("adds", result.adds, result.known_adds);
  static const char *const saturation_names[ESN_SAT_KINDS] = {
      "saturated_current_high", "saturated_current_low", "saturated_membrane_high",
      "saturated_membrane_low", "saturated_current_decides"};
  for (int kind = 0; kind < ESN_SAT_KINDS; kind++) print_value(saturation_names[kind], result.saturated[kind], 1);
  if (esn_image_save(image, chain_base, output)) {
    fprintf(stderr, "esn_model: cannot write %s\n", output);
    status = 1;
  }
  esn_model_result_free(&result);
  esn_image_free(image);
  return status ? 1 : 0;
}

static int build(const char *spec, const char *seed, const char *output) {
  esn_image *image = esn_image_new();
  esn_scenario scenario;
  int status = esn_scenario_generate(spec, (uint32_t)strtoul(seed, NULL, 0), image, &scenario);
  if (!status) {
    printf("chain_base %u\nlayers %u\n", scenario.chain_base, scenario.layers);
    status = esn_image_save(image, scenario.chain_base, output);
  }
  esn_scenario_free(&scenario);
  esn_image_free(image);
  return status ? 1 : 0;
}

int main(int argc, char **argv) {
  if (argc == 4 && !strcmp(argv[1], "run")) return run(argv[2], argv[3]);
  if (argc == 5 && !strcmp(argv[1], "build")) return build(argv[2], argv[3], argv[4]);
  return usage();
}
