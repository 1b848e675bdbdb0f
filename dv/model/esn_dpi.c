/* DPI-C functions for the testbench memory, scenario and expectation */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "esn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void esn_mem_read_beat(unsigned int addr, uint32_t *data);
void esn_mem_write_beat(unsigned int addr, const uint32_t *data, unsigned int strb);
unsigned int esn_mem_resp(unsigned int addr, int is_write);
int esn_scenario_build(const char *spec, unsigned int seed);
unsigned int esn_scenario_chain_base(void);
unsigned int esn_scenario_saturations(int kind);
unsigned int esn_scenario_layers(void);
unsigned int esn_scenario_fault_beat(void);
unsigned int esn_scenario_held_beat(void);
unsigned int esn_expect_reg(unsigned int offset, int *known);
int esn_scenario_check(void);
int esn_scenario_check_partial(unsigned int layers_done);
int esn_scenario_rebase(void);
unsigned int esn_reset_reg(unsigned int offset, int *mapped);
int esn_read_check(unsigned int addr, unsigned int beats);
int esn_first_input_read(unsigned int addr, unsigned int beats);
int esn_area_at(unsigned int addr, int *kind, int *layer);

#ifdef __cplusplus
}
#endif

#define REPORT_LIMIT 8u
#define BEAT_BYTES 16u

static struct {
  esn_image *live;
  esn_image *snapshot;
  esn_image *expected;
  esn_scenario scenario;
  esn_model_result result;
  esn_fault fault;
  esn_fault held;
  int model_status;
  int next_descriptor;
  int next_data;
  uint64_t input_layers_read;
} bench;

static esn_image *live_image(void) {
  if (!bench.live) bench.live = esn_image_new();
  return bench.live;
}

esn_image *esn_dpi_live_image(void) { return live_image(); }

const esn_scenario *esn_dpi_scenario(void) { return &bench.scenario; }

/* One faulty beat, or none with resp 0 */
void esn_dpi_set_fault(uint32_t addr, int is_write, uint32_t resp) {
  bench.fault.active = resp != 0;
  bench.fault.addr = addr & ~15u;
  bench.fault.is_write = is_write;
  bench.fault.resp = resp;
}

/* Memory */

void esn_mem_read_beat(unsigned int addr, uint32_t *data) {
  uint8_t bytes[16];
  esn_image_read(live_image(), addr & ~15u, bytes, 16);
  for (uint32_t word = 0; word < 4u; word++)
    data[word] = (uint32_t)bytes[4u * word] | (uint32_t)bytes[4u * word + 1u] << 8 |
                 (uint32_t)bytes[4u * word + 2u] << 16 | (uint32_t)bytes[4u * word + 3u] << 24;
}

void esn_mem_write_beat(unsigned int addr, const uint32_t *data, unsigned int strb) {
  for (uint32_t byte = 0; byte < 16u; byte++)
    if ((strb >> byte) & 1u)
      esn_image_write8(live_image(), (addr & ~15u) + byte, (uint8_t)(data[byte >> 2] >> (8u * (byte & 3u))));
}

/* Bit 2 marks the beat of the held next-layer error, so that the memory can keep it apart */
unsigned int esn_mem_resp(unsigned int addr, int is_write) {
  if (bench.fault.active && bench.fault.addr == (addr & ~15u) && bench.fault.is_write == (is_write != 0))
    return bench.fault.resp;
  if (bench.held.active && bench.held.addr == (addr & ~15u) && bench.held.is_write == (is_write != 0))
    return bench.held.resp | 4u;
  return 0;
}

/* Scenario */

typedef struct {
  int kind;
  int layer;
  uint64_t *beats;
  size_t count;
  size_t capacity;
} beat_list;

static void collect_beat(void *context, int layer, int kind, uint32_t addr, int is_write) {
  beat_list *list = (beat_list *)context;
  (void)is_write;
  if (kind != list->kind || (list->layer >= 0 && layer != list->layer)) return;
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2u * list->capacity : 1024u;
    list->beats = (uint64_t *)realloc(list->beats, list->capacity * sizeof(uint64_t));
  }
  list->beats[list->count++] = (uint64_t)layer << 32 | addr;
}

static int by_value(const void *left, const void *right) {
  uint64_t a = *(const uint64_t *)left, b = *(const uint64_t *)right;
  return a < b ? -1 : a > b;
}

/* The n-th distinct beat of a kind, in layer then address order, among beats the block must access */
static int resolve_fault(const esn_fault_request *request, esn_fault *fault) {
  beat_list list = {request->kind, request->layer, NULL, 0, 0};
  esn_model_options options = {NULL, collect_beat, &list, 0};
  esn_model_result result;
  esn_image *scratch = esn_image_copy(bench.snapshot);
  esn_model_run(scratch, bench.scenario.chain_base, &options, &result);
  esn_model_result_free(&result);
  esn_image_free(scratch);

  /* A kind drawn from the seed falls back to one every layer has */
  if (!list.count && request->drawn) {
    esn_fault_request fallback = *request;
    fallback.kind = request->is_write ? ESN_ACCESS_OUTPUT : ESN_ACCESS_DESC;
    fallback.drawn = 0;
    free(list.beats);
    return resolve_fault(&fallback, fault);
  }

  qsort(list.beats, list.count, sizeof(uint64_t), by_value);
  size_t distinct = 0;
  for (size_t index = 0; index < list.count; index++)
    if (!distinct || list.beats[index] != list.beats[distinct - 1u]) list.beats[distinct++] = list.beats[index];
  if (!distinct) {
    printf("esn_scenario_build: the block makes no %s access to inject an error on\n",
           esn_access_name(request->kind));
    free(list.beats);
    return -1;
  }
  uint64_t chosen = list.beats[(request->index - 1u) % distinct];
  fault->active = 1;
  fault->addr = (uint32_t)chosen;
  fault->is_write = request->is_write;
  fault->resp = request->resp;
  printf("esn_scenario_build: %s on %s beat 0x%08x of layer %u%s\n", request->resp == 3 ? "DECERR" : "SLVERR",
         esn_access_name(request->kind), (uint32_t)chosen, (uint32_t)(chosen >> 32),
         fault == &bench.held ? ", held as a next-layer error" : "");
  free(list.beats);
  return 0;
}

static void read_descriptor(const esn_image *image, uint32_t addr, esn_descriptor *desc) {
  uint32_t words[ESN_DESC_WORDS];
  for (uint32_t word = 0; word < ESN_DESC_WORDS; word++) words[word] = esn_image_read32(image, addr + 4u * word);
  esn_descriptor_unpack(words, desc);
}

/* A chain that stops may have read the descriptor of the layer after the stopped one, and that
   layer's tables, masks and weights when its descriptor passes its checks. A descriptor failure
   or the end of the chain reaches no further. */
static void find_next_layer_reach(void) {
  const esn_model_result *result = &bench.result;
  uint32_t code = result->err_code;
  bench.next_descriptor = bench.next_data = 0;
  bench.input_layers_read = 0;
  if (result->stopped_layer < 0 || (code >= ESN_ERR_DESC_RANGE && code <= ESN_ERR_DESC_ALIGN)) return;
  if (bench.fault.active && !bench.fault.is_write) {
    const esn_area *faulted = esn_area_find(&bench.scenario.areas, bench.fault.addr);
    if (faulted && faulted->kind == ESN_AREA_DESCRIPTOR && faulted->layer == result->stopped_layer) return;
  }

  esn_descriptor desc;
  uint32_t addr = bench.scenario.chain_base & ~(BEAT_BYTES - 1u);
  for (int layer = 0; layer <= result->stopped_layer; layer++) {
    read_descriptor(bench.snapshot, addr, &desc);
    addr = desc.next;
  }
  if (desc.last) return;
  esn_descriptor next;
  read_descriptor(bench.snapshot, desc.next, &next);
  bench.next_descriptor = 1;
  bench.next_data = esn_descriptor_check(&next) == ESN_ERR_NONE;
}

static int run_expectation(void) {
  esn_model_result_free(&bench.result);
  esn_image_free(bench.expected);
  bench.expected = esn_image_copy(bench.snapshot);
  esn_model_options options = {&bench.fault, NULL, NULL, 0};
  bench.model_status = esn_model_run(bench.expected, bench.scenario.chain_base, &options, &bench.result);
  if (bench.model_status) printf("esn_scenario: the chain does not end within the layer limit\n");
  else find_next_layer_reach();
  return bench.model_status;
}

static void drop_scenario(void) {
  esn_image_free(bench.live);
  esn_image_free(bench.snapshot);
  esn_image_free(bench.expected);
  esn_scenario_free(&bench.scenario);
  esn_model_result_free(&bench.result);
  memset(&bench, 0, sizeof bench);
}

int esn_scenario_build(const char *spec, unsigned int seed) {
  drop_scenario();
  if (esn_scenario_generate(spec, seed, live_image(), &bench.scenario)) {
    printf("esn_scenario_build: bad spec \"%s\"\n", spec ? spec : "");
    return 1;
  }
  bench.snapshot = esn_image_copy(bench.live);
  esn_reads_clear();
  esn_reads_plan_chain(bench.snapshot, bench.scenario.chain_base, 0);
  if (bench.scenario.fault.active && resolve_fault(&bench.scenario.fault, &bench.fault)) return 1;
  if (bench.scenario.held.active && resolve_fault(&bench.scenario.held, &bench.held)) return 1;
  if (run_expectation()) return 1;
  printf("esn_scenario_build: %u layers, chain at 0x%08x, expect code %u after %u layers\n",
         bench.scenario.layers, bench.scenario.chain_base, bench.result.err_code, bench.result.layers_done);
  const esn_stream_stats *input = &bench.scenario.input;
  printf("esn_scenario_build: layer 0 input: %u spikes, channel rows with an EXT run ending on the last "
         "column %u, ending past the row %u, longer than the row %u\n",
         input->spikes, input->rows_ext_to_last, input->rows_ext_past_end, input->rows_ext_over_width);
  uint32_t run = bench.result.layers_done + (bench.result.stopped_layer >= 0 ? 1u : 0u);
  for (uint32_t layer = 0; layer < run && layer < ESN_LAYER_LOG; layer++)
    printf("esn_scenario_build: layer %u: %llu events, %llu adds, %llu output spikes\n", layer,
           (unsigned long long)bench.result.layer_events[layer], (unsigned long long)bench.result.layer_adds[layer],
           (unsigned long long)bench.result.layer_spikes[layer]);
  const uint64_t *saturated = bench.result.saturated;
  printf("esn_scenario_build: saturated neuron updates: current above 32767 %llu, below -32768 %llu, "
         "membrane above 32767 %llu, below -32768 %llu, current clamp changing the membrane %llu\n",
         (unsigned long long)saturated[ESN_SAT_CURRENT_HIGH], (unsigned long long)saturated[ESN_SAT_CURRENT_LOW],
         (unsigned long long)saturated[ESN_SAT_MEMBRANE_HIGH], (unsigned long long)saturated[ESN_SAT_MEMBRANE_LOW],
         (unsigned long long)saturated[ESN_SAT_CURRENT_DECIDES]);
  return 0;
}

unsigned int esn_scenario_saturations(int kind) {
  if (kind < 0 || kind >= ESN_SAT_KINDS) return 0;
  uint64_t count = bench.result.saturated[kind];
  return count > 0xFFFFFFFFu ? 0xFFFFFFFFu : (unsigned int)count;
}

unsigned int esn_scenario_chain_base(void) { return bench.scenario.chain_base; }

unsigned int esn_scenario_layers(void) { return bench.scenario.layers; }

unsigned int esn_scenario_fault_beat(void) { return bench.fault.active ? bench.fault.addr : 0u; }

unsigned int esn_scenario_held_beat(void) { return bench.held.active ? bench.held.addr : 0u; }

/* Expected registers */

uint32_t esn_expect_result_reg(const esn_model_result *result, uint32_t chain_base, uint32_t offset,
                               int *known) {
  uint32_t code = result->err_code;
  uint32_t value = 0;
  *known = 1;
  switch (offset & 0xFFCu) {
    case 0x000: value = 0x45534E01u; break;
    case 0x008:
      value = result->stream_err ? 4u : 0u;
      *known &= result->known_stream;
      break;
    case 0x00C:
      value = (code == 0 ? 1u : 0u) | (code >= 1 && code <= 6 ? 2u : 0u) | (code == 7 ? 4u : 0u) |
              (result->stream_err ? 8u : 0u);
      *known &= result->known_stream;
      break;
    case 0x014: value = chain_base; break;
    case 0x018: value = code; break;
    case 0x01C:
      value = result->err_addr;
      *known &= result->known_err_addr;
      break;
    case 0x020:
      value = result->malformed_rows;
      *known &= result->known_malformed;
      break;
    case 0x024: value = result->layers_done; break;
    case 0x038:
      value = (uint32_t)result->events;
      *known &= result->known_events;
      break;
    case 0x03C:
      value = (uint32_t)(result->events >> 32);
      *known &= result->known_events;
      break;
    case 0x040:
      value = (uint32_t)result->adds;
      *known &= result->known_adds;
      break;
    case 0x044:
      value = (uint32_t)(result->adds >> 32);
      *known &= result->known_adds;
      break;
    default: *known = 0; break;
  }
  return *known ? value : 0u;
}

unsigned int esn_expect_reg(unsigned int offset, int *known) {
  uint32_t value = esn_expect_result_reg(&bench.result, bench.scenario.chain_base, offset, known);
  if (!bench.expected || bench.model_status) *known = 0;
  return *known ? value : 0u;
}

/* Comparison */

static int report(uint32_t mismatches) {
  if (mismatches)
    printf("esn_scenario_check: %u bytes differ from the expectation\n", mismatches);
  else
    printf("esn_scenario_check: memory matches the expectation\n");
  return (int)mismatches;
}

int esn_scenario_check(void) {
  if (!bench.expected) return report(1);
  return report(esn_compare_images(live_image(), bench.expected, bench.snapshot, &bench.result.written,
                                   &bench.scenario.areas, -1, REPORT_LIMIT));
}

/* After an abort the layer that stopped is undefined and later layers must be untouched */
int esn_scenario_check_partial(unsigned int layers_done) {
  if (!bench.expected) return report(1);
  return report(esn_compare_images(live_image(), bench.expected, bench.snapshot, &bench.result.written,
                                   &bench.scenario.areas, (int)layers_done, REPORT_LIMIT));
}

/* Injected errors are disarmed so that the next chain runs clean */
int esn_scenario_rebase(void) {
  if (!bench.snapshot) return 1;
  esn_image_free(bench.snapshot);
  bench.snapshot = esn_image_copy(live_image());
  bench.fault.active = 0;
  bench.held.active = 0;
  return run_expectation();
}

/* Reads that the chain rules out. A layer reads its descriptor, input, weights, masks and tables,
   and the output regions of the layer before it are its input. Nothing is read beyond the layer
   where the chain ends or stops, except the next layer's descriptor, tables, masks and weights
   after a stop (find_next_layer_reach). A layer whose descriptor fails is read no further than
   its descriptor. A beat outside every structure of the scenario, in a guard band, or in a
   membrane or class-count area (written, never read, by esn_mem) is always wrong. The early
   directory beats of input region (0, 0) lie inside that region, so they need no exception. */
int esn_read_check(unsigned int addr, unsigned int beats) {
  static uint32_t reported = 0;
  if (!bench.expected) return 0;
  if (bench.model_status) {
    int bad = 0;
    for (uint32_t beat = 0; beat < beats; beat++) {
      const esn_area *area = esn_area_find(&bench.scenario.areas, (addr & ~15u) + BEAT_BYTES * beat);
      if (!area || area->kind >= ESN_AREA_MEMBRANE) bad++;
    }
    if (bad && reported < REPORT_LIMIT) {
      printf("esn_read_check: burst at 0x%08x reads %d beats outside the readable structures\n", addr, bad);
      reported++;
    }
    return bad;
  }
  uint32_t code = bench.result.err_code;
  int last = bench.result.stopped_layer >= 0 ? bench.result.stopped_layer : (int)bench.result.layers_done - 1;
  int descriptor_failed = code >= ESN_ERR_DESC_RANGE && code <= ESN_ERR_DESC_ALIGN;
  int bad = 0;
  for (uint32_t beat = 0; beat < beats; beat++) {
    uint32_t beat_addr = (addr & ~15u) + BEAT_BYTES * beat;
    const esn_area *area = esn_area_find(&bench.scenario.areas, beat_addr);
    int reader = -1;
    if (area) {
      switch (area->kind) {
        case ESN_AREA_DESCRIPTOR:
        case ESN_AREA_INPUT:
        case ESN_AREA_WEIGHT:
        case ESN_AREA_MASK:
        case ESN_AREA_ROWPTR: reader = area->layer; break;
        case ESN_AREA_OUTPUT: reader = area->layer + 1; break;
        default: break;
      }
    }
    if (reader < 0) {
      if (!bad && reported < REPORT_LIMIT) {
        char text[160];
        if (area) esn_area_describe(area, bench.expected, beat_addr, text, sizeof text);
        printf("esn_read_check: beat 0x%08x is %s, which the block never reads\n", beat_addr,
               area ? text : "outside every structure of the scenario");
        reported++;
      }
      bad++;
      continue;
    }
    int descriptor = area->kind == ESN_AREA_DESCRIPTOR;
    int input = area->kind == ESN_AREA_INPUT || area->kind == ESN_AREA_OUTPUT;
    int allowed;
    if (reader < last) allowed = 1;
    else if (reader == last) allowed = descriptor || !descriptor_failed;
    else if (reader == last + 1) allowed = descriptor ? bench.next_descriptor : !input && bench.next_data;
    else allowed = 0;
    if (allowed) continue;
    if (!bad && reported < REPORT_LIMIT) {
      printf("esn_read_check: beat 0x%08x is %s data of layer %d (%s area of layer %d), the chain ends "
             "at layer %d with code %u\n",
             beat_addr, input ? "input" : "other", reader, descriptor ? "descriptor" : input ? "output or input"
             : "weight, mask or table", area->layer, last, code);
      reported++;
    }
    bad++;
  }
  return bad;
}

/* 1 for the first read of a layer's input that is the previous layer's output, which must wait
   for every write response of that layer */
int esn_first_input_read(unsigned int addr, unsigned int beats) {
  if (!bench.expected) return 0;
  for (uint32_t beat = 0; beat < beats; beat++) {
    const esn_area *area = esn_area_find(&bench.scenario.areas, (addr & ~15u) + BEAT_BYTES * beat);
    if (!area || area->kind != ESN_AREA_OUTPUT || area->layer < 0 || area->layer >= 63) continue;
    uint64_t layer_bit = 1ull << area->layer;
    if (bench.input_layers_read & layer_bit) continue;
    bench.input_layers_read |= layer_bit;
    return 1;
  }
  return 0;
}

/* Kind and layer of the area that holds a byte, 0 outside every area */
int esn_area_at(unsigned int addr, int *kind, int *layer) {
  const esn_area *area = esn_area_find(&bench.scenario.areas, addr);
  if (!area) return 0;
  *kind = area->kind;
  *layer = area->layer;
  return 1;
}

/* Register map of esn_mem and the value of each register after reset */
unsigned int esn_reset_reg(unsigned int offset, int *mapped) {
  uint32_t word = offset & 0xFFCu;
  *mapped = word <= 0x024u || (word >= 0x030u && word <= 0x044u) || (word >= 0x060u && word <= 0x07Cu);
  return word == 0x000u ? 0x45534E01u : 0u;
}
