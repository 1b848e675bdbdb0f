/* DPI-C functions of the esn_sensor testbench: chains, binner model, streams and checks */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "esn_binner_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int esn_scenario_build(const char *spec, unsigned int seed);
int esn_sensor_build(const char *spec, unsigned int seed);
unsigned int esn_sensor_setting(unsigned int offset);
void esn_sensor_enable(unsigned int window);
void esn_sensor_discard(void);
void esn_sensor_word(uint64_t word, uint64_t cycle);
void esn_sensor_idle(void);
uint64_t esn_sensor_idle_due(unsigned int idle);
int esn_sensor_window_open(void);
unsigned int esn_sensor_wrapped_windows(void);
void esn_sensor_region_fault(unsigned int set, unsigned int t, unsigned int resp);
unsigned int esn_sensor_window_status(void);
unsigned int esn_sensor_pending(void);
int esn_sensor_closing_marker(uint64_t *word);
int esn_sensor_chain_start(unsigned int chain);
int esn_sensor_check_regions(unsigned int set);
void esn_sensor_packets_only(unsigned int set);
int esn_sensor_check_chain(void);
int esn_sensor_check_partial(unsigned int layers_done);
void esn_sensor_rebase(void);
unsigned int esn_sensor_expect_reg(unsigned int offset, int *known);
void esn_sensor_chain_stopped(unsigned int code, int counts_known);
void esn_sensor_idle_flush(void);
unsigned int esn_sensor_expect_result(unsigned int offset, int *known);
void esn_sensor_count_fault(unsigned int chain, unsigned int beat, unsigned int resp);
unsigned int esn_sensor_class_words(void);
unsigned int esn_sensor_class_word(unsigned int index);
int esn_sensor_stream(const char *spec, unsigned int seed);
int esn_sensor_stream_next(uint64_t *word, unsigned int *delay, int *aimed, int *offset);
int esn_sensor_read_check(unsigned int addr, unsigned int beats, int chain);
int esn_sensor_first_input_read(unsigned int addr, unsigned int beats, int chain);

#ifdef __cplusplus
}
#endif

#define BEAT 16u
#define REPORT_LIMIT 8u
#define CHAINS 3u
#define APB_CHAIN 2u
#define MAX_CLASSES 512u

typedef struct {
  uint64_t word;
  uint32_t delay;
  int aimed;
  int offset;
} stream_word;

#define MAX_EDGE_OFFSETS 8u

static struct {
  esn_binner binner;
  esn_binner_settings settings;
  esn_image *expected;
  esn_image *before_chain;
  esn_area_list areas;
  size_t areas_end[CHAINS];
  uint32_t chain_base[CHAINS];
  uint32_t layers;
  int class_layer;
  uint64_t outputs_read;
  uint32_t reads_reported;
  int chain;
  int model_status;
  esn_model_result result;
  uint32_t class_count;
  uint32_t classes[MAX_CLASSES];
  int stop_code;
  int stop_counts_known;
  int idle_flush;
  uint64_t last_accept;
  stream_word *stream;
  size_t stream_length;
  size_t stream_position;
  uint32_t wrapped_windows;
  uint32_t wrapped_start;
  int packets_only[2];
} sensor;

/* Chains. Chain 0 is the generated one and reads set 0. Chains 1 and 2 are copies at a
   distance that share its weights, masks and tables: chain 1 reads set 1, and chain 2 is
   started over APB and reads a copy of the generated input. */

static uint32_t relocate_chain(esn_image *image, uint32_t chain_base, uint32_t layers, uint32_t distance) {
  uint32_t addr = chain_base;
  for (uint32_t layer = 0; layer < layers; layer++) {
    uint32_t words[ESN_DESC_WORDS];
    esn_descriptor desc;
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++) words[word] = esn_image_read32(image, addr + 4u * word);
    esn_descriptor_unpack(words, &desc);
    uint32_t next = desc.next;
    desc.in_base += distance;
    desc.out_base += distance;
    desc.membrane_base += distance;
    desc.count_base += distance;
    if (!desc.last) desc.next += distance;
    esn_descriptor_pack(&desc, words);
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
      esn_image_write32(image, addr + distance + 4u * word, words[word]);
    addr = next;
  }
  return chain_base + distance;
}

static void copy_bytes(esn_image *image, uint32_t from, uint32_t to, uint32_t bytes) {
  uint8_t buffer[BEAT];
  for (uint32_t offset = 0; offset < bytes; offset += BEAT) {
    esn_image_read(image, from + offset, buffer, BEAT);
    esn_image_write(image, to + offset, buffer, BEAT);
  }
}

static void relocate_areas(const esn_area_list *source, uint32_t distance) {
  for (size_t index = 0; index < source->count; index++) {
    const esn_area *area = &source->items[index];
    int shared = area->kind == ESN_AREA_WEIGHT || area->kind == ESN_AREA_MASK || area->kind == ESN_AREA_ROWPTR;
    if (!shared)
      esn_area_add(&sensor.areas, area->kind, area->layer, area->t, area->block, area->base + distance, area->bytes,
                   area->rows);
  }
}

int esn_sensor_build(const char *spec, unsigned int seed) {
  esn_binner_free(&sensor.binner);
  esn_image_free(sensor.expected);
  esn_image_free(sensor.before_chain);
  esn_area_clear(&sensor.areas);
  esn_model_result_free(&sensor.result);
  free(sensor.stream);
  memset(&sensor, 0, sizeof sensor);
  sensor.chain = -1;

  if (esn_scenario_build(spec, seed)) return 1;
  esn_image *live = esn_dpi_live_image();
  const esn_scenario *scenario = esn_dpi_scenario();
  uint32_t words[ESN_DESC_WORDS];
  esn_descriptor first;
  for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
    words[word] = esn_image_read32(live, scenario->chain_base + 4u * word);
  esn_descriptor_unpack(words, &first);
  if (first.in_channels != 2u) {
    printf("esn_sensor_build: the first layer has %u input channels, the binner writes 2\n", first.in_channels);
    return 1;
  }

  uint32_t low = 0xFFFFFFFFu, high = 0;
  for (size_t index = 0; index < scenario->areas.count; index++) {
    const esn_area *area = &scenario->areas.items[index];
    if (area->base < low) low = area->base;
    if (area->base + area->bytes > high) high = area->base + area->bytes;
  }
  uint32_t distance = ((high - low + 0xFFFFu) & ~0xFFFFu) + 0x10000u + BEAT * (seed % 64u);

  sensor.layers = scenario->layers;
  sensor.chain_base[0] = scenario->chain_base;
  for (uint32_t chain = 1; chain < CHAINS; chain++)
    sensor.chain_base[chain] = relocate_chain(live, scenario->chain_base, scenario->layers, chain * distance);
  copy_bytes(live, first.in_base, first.in_base + APB_CHAIN * distance, first.timesteps * first.in_t_stride);
  for (uint32_t chain = 0; chain < CHAINS; chain++) {
    relocate_areas(&scenario->areas, chain * distance);
    sensor.areas_end[chain] = sensor.areas.count;
  }

  /* The class counts that a chain reads back are those of its last classifier layer */
  sensor.class_layer = -1;
  uint32_t addr = scenario->chain_base;
  for (uint32_t layer = 0; layer < sensor.layers; layer++) {
    esn_descriptor desc;
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++) words[word] = esn_image_read32(live, addr + 4u * word);
    esn_descriptor_unpack(words, &desc);
    if (desc.classifier) sensor.class_layer = (int)layer;
    addr = desc.next;
  }
  esn_reads_clear();
  for (uint32_t chain = 0; chain < CHAINS; chain++) esn_reads_plan_chain(live, sensor.chain_base[chain], 1);

  sensor.settings.width = first.in_width;
  sensor.settings.height = first.in_height;
  sensor.settings.timesteps = first.timesteps;
  sensor.settings.code_width = first.in_code_width;
  sensor.settings.set_base[0] = first.in_base;
  sensor.settings.set_base[1] = first.in_base + distance;
  sensor.settings.t_stride = first.in_t_stride;
  sensor.settings.chain[0] = sensor.chain_base[0];
  sensor.settings.chain[1] = sensor.chain_base[1];
  sensor.expected = esn_image_copy(live);
  printf("esn_sensor_build: %u layers, chains at 0x%08x, 0x%08x and 0x%08x, sets at 0x%08x and 0x%08x\n",
         sensor.layers, sensor.chain_base[0], sensor.chain_base[1], sensor.chain_base[2], sensor.settings.set_base[0],
         sensor.settings.set_base[1]);
  return 0;
}

/* An error response to every write of the first beat of one region */
void esn_sensor_region_fault(unsigned int set, unsigned int t, unsigned int resp) {
  esn_dpi_set_fault(sensor.settings.set_base[set & 1u] + t * sensor.settings.t_stride, 1, resp);
}

unsigned int esn_sensor_setting(unsigned int offset) {
  const esn_binner_settings *settings = &sensor.settings;
  switch (offset) {
    case 0x014: return sensor.chain_base[APB_CHAIN];
    case ESN_BIN_SHAPE: return esn_binner_shape(settings);
    case ESN_BIN_SET0_BASE: return settings->set_base[0];
    case ESN_BIN_SET1_BASE: return settings->set_base[1];
    case ESN_BIN_T_STRIDE: return settings->t_stride;
    case ESN_BIN_CHAIN0: return settings->chain[0];
    case ESN_BIN_CHAIN1: return settings->chain[1];
    default: return 0;
  }
}

/* Binner model */

void esn_sensor_enable(unsigned int window) {
  sensor.settings.window = window;
  esn_binner_enable(&sensor.binner, &sensor.settings);
}

void esn_sensor_discard(void) { esn_binner_discard(&sensor.binner); }

/* Windows that open before 2^32 and end after it are counted, to show that a stream crossed it */
void esn_sensor_word(uint64_t word, uint64_t cycle) {
  const esn_binner *binner = &sensor.binner;
  sensor.last_accept = cycle;
  esn_binner_word(&sensor.binner, word);
  if (binner->open && (uint32_t)(binner->start + binner->settings.window - 1u) < binner->start &&
      !(sensor.wrapped_windows && sensor.wrapped_start == binner->start)) {
    sensor.wrapped_windows++;
    sensor.wrapped_start = binner->start;
  }
}

unsigned int esn_sensor_wrapped_windows(void) { return sensor.wrapped_windows; }

void esn_sensor_idle(void) { esn_binner_idle(&sensor.binner); }

/* The cycle in which the idle timeout closes the open window if no word is accepted before it:
   the last word was accepted in cycle c and binned in c + 1, and the window closes in the
   BIN_IDLE-th cycle after that. A word accepted in that cycle is still binned in the window, so
   the close needs no word up to and including it. 0 when no window is open or the timeout is
   off. The model assumes that the open window has its bitmap and that no word is held. */
uint64_t esn_sensor_idle_due(unsigned int idle) {
  if (!idle || !sensor.binner.open) return 0;
  return sensor.last_accept + 1u + idle;
}

int esn_sensor_window_open(void) { return sensor.binner.open; }

/* BIN_STATUS fields of the open window, or of the one the next word opens */
unsigned int esn_sensor_window_status(void) { return sensor.binner.t << 8 | sensor.binner.filling_set << 16; }

unsigned int esn_sensor_pending(void) { return sensor.binner.pending_count; }

/* A marker that closes the open window and every later one of its inference */
int esn_sensor_closing_marker(uint64_t *word) {
  const esn_binner *binner = &sensor.binner;
  if (!binner->open) return 0;
  *word = esn_binner_marker(binner->start + (binner->settings.timesteps - binner->t) * binner->settings.window);
  return 1;
}

/* Chain start: the inference's regions go into the expected memory, then the chain runs on it */
int esn_sensor_chain_start(unsigned int chain) {
  if (chain >= CHAINS) return 1;
  if (chain != APB_CHAIN) {
    esn_binner_inference *inference = (esn_binner_inference *)malloc(sizeof(esn_binner_inference));
    int status = esn_binner_take(&sensor.binner, chain, inference);
    if (!status) {
      esn_binner_write_regions(&sensor.settings, inference, sensor.expected);
      printf("esn_sensor: chain %u reads inference %u\n", chain, inference->number);
    } else if (sensor.binner.pending_count) {
      printf("esn_sensor: chain %u started, but set %u filled first\n", chain, sensor.binner.pending[0].set);
    } else {
      printf("esn_sensor: chain %u started, but no set is full\n", chain);
    }
    free(inference);
    if (status) return 1;
  }

  esn_image_free(sensor.before_chain);
  sensor.before_chain = esn_image_copy(sensor.expected);
  esn_model_result_free(&sensor.result);
  sensor.chain = (int)chain;
  sensor.outputs_read = 0;
  sensor.stop_code = 0;
  sensor.stop_counts_known = 0;
  sensor.idle_flush = 0;
  sensor.model_status = esn_model_run(sensor.expected, sensor.chain_base[chain], NULL, &sensor.result);

  sensor.class_count = 0;
  uint32_t addr = sensor.chain_base[chain];
  for (uint32_t layer = 0; layer < sensor.result.layers_done && !sensor.result.err_code; layer++) {
    uint32_t words[ESN_DESC_WORDS];
    esn_descriptor desc;
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
      words[word] = esn_image_read32(sensor.expected, addr + 4u * word);
    esn_descriptor_unpack(words, &desc);
    if (desc.classifier) {
      sensor.class_count = desc.out_channels;
      for (uint32_t channel = 0; channel < desc.out_channels; channel++)
        sensor.classes[channel] = esn_image_read32(sensor.expected, desc.count_base + 4u * channel);
    }
    addr = desc.next;
  }
  return sensor.model_status;
}

unsigned int esn_sensor_class_words(void) { return sensor.class_count; }

unsigned int esn_sensor_class_word(unsigned int index) {
  return index < sensor.class_count ? sensor.classes[index] : 0u;
}

/* Registers of the last chain and the binner counters */
unsigned int esn_sensor_expect_reg(unsigned int offset, int *known) {
  const esn_binner_counters *counters = &sensor.binner.counters;
  uint32_t value;
  *known = 1;
  switch (offset) {
    case ESN_BIN_EVENTS: return counters->events;
    case ESN_BIN_BACKWARD: return counters->backward;
    case ESN_BIN_RANGE: return counters->range;
    case ESN_BIN_WINDOWS: return counters->windows;
    case ESN_BIN_STARTS: return counters->starts;
    case 0x014: *known = 0; return 0;
    default: break;
  }
  if (sensor.chain < 0 || sensor.model_status) {
    *known = 0;
    return 0;
  }
  value = esn_expect_result_reg(&sensor.result, sensor.chain_base[sensor.chain], offset, known);
  if (offset == 0x00C && sensor.class_count) value |= 0x10u;
  return *known ? value : 0u;
}

/* Chain results. A chain that the model runs to its end gives every field. A chain stopped by
   an event the model does not see (ABORT, an error response on a scan write or on the count
   read-back) keeps its binner fields and code, and its counts only when the stop came after its
   last layer. The flush that follows a scan's write error with no chain running ends a chain of
   its own, with no layer done. For RES_INFO, known is 2 when every field but STREAM_ERR is
   known. */
void esn_sensor_chain_stopped(unsigned int code, int counts_known) {
  sensor.stop_code = (int)code;
  sensor.stop_counts_known = counts_known;
}

void esn_sensor_idle_flush(void) {
  sensor.chain = -1;
  sensor.idle_flush = 1;
  sensor.stop_code = ESN_ERR_AXI_WRITE;
  sensor.stop_counts_known = 0;
}

/* An error response to one beat of a chain's class counts (four counts a beat) */
void esn_sensor_count_fault(unsigned int chain, unsigned int beat, unsigned int resp) {
  uint32_t addr = sensor.chain_base[chain % CHAINS], count_base = 0;
  for (uint32_t layer = 0; layer < sensor.layers; layer++) {
    uint32_t words[ESN_DESC_WORDS];
    esn_descriptor desc;
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
      words[word] = esn_image_read32(sensor.expected, addr + 4u * word);
    esn_descriptor_unpack(words, &desc);
    if (desc.classifier) count_base = desc.count_base;
    addr = desc.next;
  }
  esn_dpi_set_fault(count_base + BEAT * beat, 0, resp);
}

unsigned int esn_sensor_expect_result(unsigned int offset, int *known) {
  int chain_known = sensor.chain >= 0 && !sensor.model_status;
  int binner = chain_known && sensor.chain != (int)APB_CHAIN;
  int counts = chain_known && (!sensor.stop_code || sensor.stop_counts_known);
  const esn_model_result *result = &sensor.result;
  uint32_t code = sensor.stop_code ? (uint32_t)sensor.stop_code : result->err_code;
  *known = 1;
  switch (offset) {
    case 0x140: {
      uint32_t info = code | (binner ? 0x100u : 0u) | (binner && sensor.chain == 1 ? 0x200u : 0u);
      if (!code && sensor.class_count) info |= 0x10000u;
      if (sensor.idle_flush) {
        *known = 2;
        return info;
      }
      if (!chain_known) break;
      if (counts) {
        *known = result->known_stream;
        return info | (result->stream_err ? 0x10u : 0u);
      }
      *known = 2;
      return info;
    }
    case 0x144:
      if (sensor.stop_code == ESN_ERR_ABORTED) return 0;
      if (sensor.stop_code || !chain_known || !result->known_err_addr) break;
      return result->err_addr;
    case 0x148:
      if (sensor.idle_flush) return 0;
      if (!counts) break;
      return result->layers_done;
    case 0x14C:
      if (!counts || !result->known_malformed) break;
      return result->malformed_rows;
    case 0x158:
    case 0x15C:
      if (!counts || !result->known_events) break;
      return (uint32_t)(result->events >> (offset == 0x15C ? 32 : 0));
    case 0x160:
    case 0x164:
      if (!counts || !result->known_adds) break;
      return (uint32_t)(result->adds >> (offset == 0x164 ? 32 : 0));
    default: break;
  }
  *known = 0;
  return 0;
}

/* Reads of the running chain. A chain reads its own descriptors and input regions, the output
   regions of each layer but its last, the weights, masks and tables that the three chains share,
   and the class counts of its last classifier layer, which it reads back for m_axis_cls.
   Membranes, guard bands, another chain's structures and memory outside every structure are
   never read, and nothing is read while no chain runs. */
int esn_sensor_read_check(unsigned int addr, unsigned int beats, int chain) {
  int bad = 0;
  for (uint32_t beat = 0; beat < beats; beat++) {
    uint32_t beat_addr = (addr & ~15u) + BEAT * beat;
    const esn_area *area = esn_area_find(&sensor.areas, beat_addr);
    const char *why = NULL;
    if (chain < 0 || chain >= (int)CHAINS) {
      why = "read while no chain runs";
    } else if (area) {
      size_t index = (size_t)(area - sensor.areas.items);
      int owner = 0;
      while (owner < (int)CHAINS - 1 && index >= sensor.areas_end[owner]) owner++;
      if (owner != chain)
        why = "a structure of another chain";
      else if (area->kind == ESN_AREA_OUTPUT && area->layer + 1 >= (int)sensor.layers)
        why = "the output of the last layer";
      else if (area->kind == ESN_AREA_COUNT && area->layer != sensor.class_layer)
        why = "class counts that no frame sends";
      else if (area->kind != ESN_AREA_DESCRIPTOR && area->kind != ESN_AREA_INPUT && area->kind != ESN_AREA_OUTPUT &&
               area->kind != ESN_AREA_COUNT)
        why = "written, never read";
    } else {
      area = esn_area_find(&esn_dpi_scenario()->areas, beat_addr);
      if (!area || (area->kind != ESN_AREA_WEIGHT && area->kind != ESN_AREA_MASK && area->kind != ESN_AREA_ROWPTR))
        why = "outside every structure of the chains";
    }
    if (!why) continue;
    if (!bad && sensor.reads_reported < REPORT_LIMIT) {
      char text[160];
      esn_area_describe(area, sensor.expected, beat_addr, text, sizeof text);
      printf("esn_sensor_read_check: chain %d, burst at 0x%08x: beat 0x%08x (%s) is %s\n", chain, addr, beat_addr,
             text, why);
      sensor.reads_reported++;
    }
    bad++;
  }
  return bad;
}

/* 1 for the first read of a layer's input that is the previous layer's output in this chain */
int esn_sensor_first_input_read(unsigned int addr, unsigned int beats, int chain) {
  if (chain < 0 || chain >= (int)CHAINS) return 0;
  for (uint32_t beat = 0; beat < beats; beat++) {
    const esn_area *area = esn_area_find(&sensor.areas, (addr & ~15u) + BEAT * beat);
    if (!area || area->kind != ESN_AREA_OUTPUT || area->layer < 0 || area->layer >= 63) continue;
    size_t index = (size_t)(area - sensor.areas.items);
    if (index < (chain ? sensor.areas_end[chain - 1] : 0u) || index >= sensor.areas_end[chain]) continue;
    uint64_t layer_bit = 1ull << area->layer;
    if (sensor.outputs_read & layer_bit) continue;
    sensor.outputs_read |= layer_bit;
    return 1;
  }
  return 0;
}

/* Checks */

static int report(const char *what, uint32_t mismatches) {
  if (mismatches)
    printf("esn_sensor: %s: %u bytes differ from the model\n", what, mismatches);
  else
    printf("esn_sensor: %s: memory matches the model\n", what);
  return (int)mismatches;
}

static void add_set_areas(esn_area_list *list, int undefined) {
  for (uint32_t set = 0; set < 2u; set++) {
    for (uint32_t t = 0; t < sensor.settings.timesteps; t++) {
      esn_area_add(list, ESN_AREA_INPUT, -1, (int)t, (int)set, sensor.settings.set_base[set] + t * sensor.settings.t_stride,
                   sensor.settings.t_stride, 0);
      list->items[list->count - 1u].undefined = undefined;
    }
  }
}

/* A scan that outlived a disable leaves the rest of its regions undefined, so the next check of
   the set compares only the directory and packets of each region */
void esn_sensor_packets_only(unsigned int set) { sensor.packets_only[set & 1u] = 1; }

static uint32_t packet_end(uint32_t region) {
  uint32_t end = (sensor.settings.height + 3u) / 4u;
  for (uint32_t row = 0; row < sensor.settings.height; row++) {
    uint32_t entry = esn_image_read32(sensor.expected, region + 4u * row);
    uint32_t last = (entry & 0xFFFFFFu) + (entry >> 24);
    if (last > end) end = last;
  }
  return end * BEAT;
}

/* The regions of one set, as the chain that reads them starts reading */
int esn_sensor_check_regions(unsigned int set) {
  esn_image *live = esn_dpi_live_image();
  uint32_t mismatches = 0, reported = 0;
  for (uint32_t t = 0; t < sensor.settings.timesteps; t++) {
    uint32_t region = sensor.settings.set_base[set] + t * sensor.settings.t_stride;
    uint32_t region_bytes = sensor.packets_only[set] ? packet_end(region) : esn_binner_region_bytes(&sensor.settings);
    for (uint32_t offset = 0; offset < region_bytes; offset += BEAT) {
      uint8_t want[BEAT], got[BEAT];
      esn_image_read(sensor.expected, region + offset, want, BEAT);
      esn_image_read(live, region + offset, got, BEAT);
      if (!memcmp(want, got, BEAT)) continue;
      for (uint32_t byte = 0; byte < BEAT; byte++) mismatches += want[byte] != got[byte];
      if (reported++ >= REPORT_LIMIT) continue;
      printf("esn_sensor: set %u t %u beat %u at 0x%08x: expected", set, t, offset / BEAT, region + offset);
      for (uint32_t byte = 0; byte < BEAT; byte++) printf(" %02x", want[byte]);
      printf(", actual");
      for (uint32_t byte = 0; byte < BEAT; byte++) printf(" %02x", got[byte]);
      printf("\n");
    }
  }
  sensor.packets_only[set] = 0;
  char what[48];
  snprintf(what, sizeof what, "regions of set %u", set);
  return report(what, mismatches);
}

/* The whole memory once a chain has ended, except the sets, which may be under a scan */
int esn_sensor_check_chain(void) {
  esn_area_list written = {NULL, 0, 0};
  for (size_t index = 0; index < sensor.result.written.count; index++) {
    const esn_area *area = &sensor.result.written.items[index];
    esn_area_add(&written, area->kind, area->layer, area->t, area->block, area->base, area->bytes, area->rows);
  }
  add_set_areas(&written, 1);
  int mismatches = report("memory after the chain", esn_compare_images(esn_dpi_live_image(), sensor.expected, NULL,
                                                                        &written, &sensor.areas, -1, REPORT_LIMIT));
  esn_area_clear(&written);
  return mismatches;
}

/* After a stopped chain: layers before the stopped one as the model wrote them, later ones untouched */
int esn_sensor_check_partial(unsigned int layers_done) {
  esn_area_list written = {NULL, 0, 0};
  for (size_t index = 0; index < sensor.result.written.count; index++) {
    const esn_area *area = &sensor.result.written.items[index];
    esn_area_add(&written, area->kind, area->layer, area->t, area->block, area->base, area->bytes, area->rows);
  }
  add_set_areas(&written, 1);
  int mismatches =
      report("memory after the stopped chain", esn_compare_images(esn_dpi_live_image(), sensor.expected, sensor.before_chain,
                                                                  &written, &sensor.areas, (int)layers_done, REPORT_LIMIT));
  esn_area_clear(&written);
  return mismatches;
}

/* Memory whose content the interface leaves undefined (a stopped chain or scan) becomes expected */
void esn_sensor_rebase(void) {
  esn_image_free(sensor.expected);
  sensor.expected = esn_image_copy(esn_dpi_live_image());
  sensor.chain = -1;
}

/* Streams

   Keys: words=N, step=US (mean timestamp step), gap=CYCLES (mean cycles between words),
   start=TIMESTAMP (the open window's start by default), back=P, range=P, marker=P,
   jump=P (a step of one to three windows), pause=P:CYCLES (a pause after a word),
   events=0 (markers only), edge=P (a word aimed at the idle timeout), edges=A:B:.. (the
   cycles, relative to the closing cycle, that aimed words are taken in, -1:1 by default) */

typedef struct {
  uint64_t state;
} xorshift;

static uint32_t draw(xorshift *random, uint32_t limit) {
  random->state ^= random->state >> 12;
  random->state ^= random->state << 25;
  random->state ^= random->state >> 27;
  return limit ? (uint32_t)(((random->state * 0x2545F4914F6CDD1Dull) >> 32) % limit) : 0u;
}

static int chance(xorshift *random, double probability) { return draw(random, 1000000u) < probability * 1e6; }

int esn_sensor_stream(const char *spec, unsigned int seed) {
  uint32_t words = 100, step = 10, gap = 4, timestamp = 0, pause_cycles = 0;
  double back = 0, range = 0, marker = 0, jump = 0, pause = 0, edge = 0;
  int events = 1, has_start = 0;
  int edge_offsets[MAX_EDGE_OFFSETS] = {-1, 1};
  uint32_t edge_count = 2;
  xorshift random = {0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 17) ^ seed};
  const esn_binner_settings *settings = &sensor.settings;

  char text[512];
  snprintf(text, sizeof text, "%s", spec ? spec : "");
  for (char *token = strtok(text, " "); token; token = strtok(NULL, " ")) {
    unsigned long long value;
    if (sscanf(token, "words=%u", &words) == 1 || sscanf(token, "step=%u", &step) == 1 ||
        sscanf(token, "gap=%u", &gap) == 1 || sscanf(token, "back=%lf", &back) == 1 ||
        sscanf(token, "range=%lf", &range) == 1 || sscanf(token, "marker=%lf", &marker) == 1 ||
        sscanf(token, "jump=%lf", &jump) == 1 || sscanf(token, "pause=%lf:%u", &pause, &pause_cycles) == 2 ||
        sscanf(token, "events=%d", &events) == 1)
      continue;
    if (sscanf(token, "edge=%lf", &edge) == 1) continue;
    if (!strncmp(token, "edges=", 6)) {
      char *cursor = token + 6, *end;
      for (edge_count = 0; *cursor && edge_count < MAX_EDGE_OFFSETS; cursor = *end ? end + 1 : end) {
        edge_offsets[edge_count++] = (int)strtol(cursor, &end, 10);
        if (end == cursor || (*end && *end != ':')) {
          printf("esn_sensor_stream: bad offsets %s\n", token);
          return 1;
        }
      }
      if (!edge_count) return 1;
      continue;
    }
    if (sscanf(token, "start=%llu", &value) == 1) {
      timestamp = (uint32_t)value;
      has_start = 1;
      continue;
    }
    printf("esn_sensor_stream: unknown key %s\n", token);
    return 1;
  }
  if (!has_start) timestamp = sensor.binner.open ? sensor.binner.start : draw(&random, 0xFFFFFFFFu);

  free(sensor.stream);
  sensor.stream = (stream_word *)calloc(words ? words : 1u, sizeof(stream_word));
  sensor.stream_length = words;
  sensor.stream_position = 0;
  uint32_t extra = 0;
  for (uint32_t index = 0; index < words; index++) {
    stream_word *item = &sensor.stream[index];
    timestamp += draw(&random, 2u * step + 1u);
    if (chance(&random, jump)) timestamp += (1u + draw(&random, 3u)) * settings->window;
    uint32_t stamp = chance(&random, back) ? timestamp - 1u - draw(&random, 0x7FFFFFFFu) : timestamp;
    uint32_t x = draw(&random, settings->width), y = draw(&random, settings->height);
    if (chance(&random, range)) {
      if (draw(&random, 2u))
        x = settings->width + draw(&random, 512u - settings->width);
      else
        y = settings->height + draw(&random, 512u - settings->height);
    }
    item->word = !events || chance(&random, marker) ? esn_binner_marker(stamp)
                                                     : esn_binner_event(stamp, x, y, draw(&random, 2u));
    item->delay = extra + draw(&random, 2u * gap + 1u);
    extra = chance(&random, pause) ? pause_cycles : 0u;
    if (index && chance(&random, edge)) {
      item->aimed = 1;
      item->offset = edge_offsets[draw(&random, edge_count)];
    }
  }
  return 0;
}

int esn_sensor_stream_next(uint64_t *word, unsigned int *delay, int *aimed, int *offset) {
  if (sensor.stream_position >= sensor.stream_length) return 0;
  *word = sensor.stream[sensor.stream_position].word;
  *delay = sensor.stream[sensor.stream_position].delay;
  *aimed = sensor.stream[sensor.stream_position].aimed;
  *offset = sensor.stream[sensor.stream_position].offset;
  sensor.stream_position++;
  return 1;
}
