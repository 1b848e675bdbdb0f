/* Scenario generator for layer chains in memory

   A spec is a list of layers separated by ';', each a list of key=value pairs separated by
   spaces. Keys starting with '@' apply to the whole scenario and may stand in any segment.
   An empty spec gives one layer with every default.

   Layer keys (default)
     h, w         input height and width, 1 to 128 (16, 16)
     cin, cout    input and output channels, 1 to 512 (16, 16)
     k, s, p      kernel 1/3/5/7, stride 1/2, padding (3, 1, (k - 1) / 2)
     t            timesteps, 1 to 32 (2)
     wi, wo       input and output codeword widths, 3 to 8 (4, 4)
     leak, thr    leak fraction in 1/256 and threshold (224, 64)
     reset        zero or sub (sub)
     mem, cls     write membranes, write class counts (1, 0)
     density      spike probability per input position and timestep (0.2)
     later        spike probability of the timesteps after the first (density)
     retain       probability that a lane of a considered position is retained (0.5)
     pretain      probability that a position is considered for the mask (1.0)
     pruned       output blocks left without mask entries, bit b for block b (0)
     wdensity     probability that each of the two slots of a 2:4 group is valid (1.0)
     wmin, wmax   weight range (-64, 64)
     alternate    1: input lanes 8 to 15 of every block take the mirrored weight range
                  (-1 - wmax to -1 - wmin), and in layer 0 lanes 0 to 7 spike only at even
                  timesteps and lanes 8 to 15 only at odd ones, so that currents change sign (0)
     junk         set random lanes at or above cout in mask entries (0)
     extpad       probability of 1 to 3 trailing EXT codewords after a channel's last spike (0)
     edge         probability that a channel row holds one spike on its last column (0)
     slack        probability of a gap before a packet and spare beats after it (0)
     layout       order of output regions, ob (ob adjacent) or t (t adjacent) (from the seed)
     rowentries   exactly this many mask entries in every output row of every block (0: by retain)
     present      channels of a block forced present in every weight block, bit c for channel c,
                  at most two per group of four (0)
     fill         channel of every input block that spikes in every row (none)
     lone=C:R     channel C of every input block spikes only in row R (none)

   Layer n+1 reads the output regions of layer n, so its h, w, cin and wi follow from layer n
   and t may only shrink. Giving a different value is an error. Spike keys act on layer 0 only.

   Scenario keys
     @err=read:KIND:N[:L]   SLVERR on the N-th beat (from 1, wrapping) of a read kind, among
                            the beats the block must read, counted over layer L or the chain.
                            KIND is desc, input, rowptr, mask or weight (headers). A missing
                            KIND or N is drawn from the seed.
     @err=write:KIND:N[:L]  as above for output, membrane or count writes
     @resp=decerr           answer the injected beat with DECERR instead of SLVERR
     @held=read:KIND:N:L    SLVERR on a second read beat, picked as for @err, which the block
                            holds as a next-layer error. The model does not see it, so @err
                            must stop the chain in an earlier layer.
     @malformed=KIND[:N]    corrupt N (1) input rows of layer 0. KIND is len0, lenbig, offlow,
                            offend, overlap, count, short, column or countspan. The key may
                            repeat. A countspan row y keeps only a header with a count above
                            W_in, row y+1's packet starts on the next beat, and row y's length
                            covers it (up to L_max).
     @desc=KIND[:L]         corrupt the descriptor of layer L (0): height, width, cin, cout,
                            kernel, stride, pad, timesteps, inw, outw, thresh, shape, nopad, align,
                            next
     @masktable=KIND[:L]    corrupt a row pointer table of layer L (0): decrease, rowfull, or
                            large (2^15 added to every entry, the rows keep their counts)
     @base=ADDR             first allocated byte (from the seed)
     @gap=N                 up to N random beats between structures (8)
     @guard=BYTES           guard band around output, membrane and count areas (64)
*/
#include "esn_model.h"

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_LAYERS 64
#define MAX_CORRUPTIONS 64
#define LANES 16u
#define BEAT 16u

/* splitmix64 */

typedef struct {
  uint64_t state;
} rng;

static uint64_t rng_next(rng *random) {
  uint64_t z = (random->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t rng_below(rng *random, uint32_t limit) {
  return (uint32_t)(((rng_next(random) >> 32) * (uint64_t)limit) >> 32);
}

static int rng_chance(rng *random, double probability) {
  return (double)(rng_next(random) >> 11) * (1.0 / 9007199254740992.0) < probability;
}

static int rng_range(rng *random, int low, int high) {
  return low + (int)rng_below(random, (uint32_t)(high - low + 1));
}

/* Spec */

enum { MALFORMED_LEN0, MALFORMED_LENBIG, MALFORMED_OFFLOW, MALFORMED_OFFEND, MALFORMED_OVERLAP,
       MALFORMED_COUNT, MALFORMED_SHORT, MALFORMED_COLUMN, MALFORMED_COUNTSPAN, MALFORMED_KINDS };

static const char *const malformed_names[MALFORMED_KINDS] = {
    "len0", "lenbig", "offlow", "offend", "overlap", "count", "short", "column", "countspan"};

enum { DESC_HEIGHT, DESC_WIDTH, DESC_CIN, DESC_COUT, DESC_KERNEL, DESC_STRIDE, DESC_PAD,
       DESC_TIMESTEPS, DESC_INW, DESC_OUTW, DESC_THRESH, DESC_SHAPE, DESC_NOPAD, DESC_ALIGN, DESC_NEXT,
       DESC_KINDS };

static const char *const desc_names[DESC_KINDS] = {
    "height", "width", "cin", "cout", "kernel", "stride", "pad",
    "timesteps", "inw", "outw", "thresh", "shape", "nopad", "align", "next"};

enum { GIVEN_H = 1, GIVEN_W = 2, GIVEN_CIN = 4, GIVEN_WI = 8, GIVEN_T = 16, GIVEN_P = 32 };

typedef struct {
  uint32_t height, width, in_channels, out_channels;
  uint32_t kernel, stride, pad, timesteps;
  uint32_t in_code_width, out_code_width, leak, threshold;
  uint32_t reset_subtract, write_membranes, classifier;
  uint32_t pruned_blocks;
  uint32_t alternate;
  double density, later_density, retain, position_retain, weight_density, ext_pad, edge, slack;
  int weight_min, weight_max;
  int junk_lanes;
  int layout;
  uint32_t row_entries;
  uint32_t present;
  int fill_channel;
  int lone_channel;
  uint32_t lone_row;
  unsigned given;
} layer_spec;

typedef struct {
  int kind;
  int layer;
} corruption;

typedef struct {
  layer_spec layers[MAX_LAYERS];
  uint32_t layer_count;
  esn_fault_request fault;
  esn_fault_request held;
  uint32_t malformed[MALFORMED_KINDS];
  corruption desc[MAX_CORRUPTIONS];
  uint32_t desc_count;
  corruption table[MAX_CORRUPTIONS];
  uint32_t table_count;
  int has_base;
  uint32_t base;
  uint32_t gap;
  uint32_t guard;
} scenario_spec;

static void layer_defaults(layer_spec *layer) {
  memset(layer, 0, sizeof *layer);
  layer->height = layer->width = 16;
  layer->in_channels = layer->out_channels = 16;
  layer->kernel = 3;
  layer->stride = 1;
  layer->timesteps = 2;
  layer->in_code_width = layer->out_code_width = 4;
  layer->leak = 224;
  layer->threshold = 64;
  layer->reset_subtract = 1;
  layer->write_membranes = 1;
  layer->density = 0.2;
  layer->later_density = -1.0;
  layer->retain = 0.5;
  layer->position_retain = 1.0;
  layer->weight_density = 1.0;
  layer->weight_min = -64;
  layer->weight_max = 64;
  layer->layout = -1;
  layer->fill_channel = -1;
  layer->lone_channel = -1;
}

static int parse_number(const char *text, long *value) {
  char *end;
  *value = strtol(text, &end, 0);
  return *text && !*end ? 0 : -1;
}

static int parse_unsigned(const char *text, uint32_t *value) {
  char *end;
  unsigned long parsed = strtoul(text, &end, 0);
  *value = (uint32_t)parsed;
  return *text && !*end && text[0] != '-' ? 0 : -1;
}

static int parse_probability(const char *text, double *value) {
  char *end;
  *value = strtod(text, &end);
  return *text && !*end && *value >= 0.0 && *value <= 1.0 ? 0 : -1;
}

static int name_index(const char *const *names, int count, const char *text, size_t length) {
  for (int index = 0; index < count; index++)
    if (strlen(names[index]) == length && !strncmp(names[index], text, length)) return index;
  return -1;
}

static int parse_layer_key(layer_spec *layer, const char *key, const char *value) {
  struct {
    const char *name;
    uint32_t *field;
    unsigned given;
  } numbers[] = {{"h", &layer->height, GIVEN_H},         {"w", &layer->width, GIVEN_W},
                 {"cin", &layer->in_channels, GIVEN_CIN}, {"cout", &layer->out_channels, 0},
                 {"k", &layer->kernel, 0},                {"s", &layer->stride, 0},
                 {"p", &layer->pad, GIVEN_P},             {"t", &layer->timesteps, GIVEN_T},
                 {"wi", &layer->in_code_width, GIVEN_WI}, {"wo", &layer->out_code_width, 0},
                 {"leak", &layer->leak, 0},               {"thr", &layer->threshold, 0},
                 {"mem", &layer->write_membranes, 0},     {"cls", &layer->classifier, 0},
                 {"pruned", &layer->pruned_blocks, 0},    {"rowentries", &layer->row_entries, 0},
                 {"present", &layer->present, 0},         {"alternate", &layer->alternate, 0}};
  struct {
    const char *name;
    double *field;
  } probabilities[] = {{"density", &layer->density},        {"later", &layer->later_density},
                       {"retain", &layer->retain},
                       {"pretain", &layer->position_retain}, {"wdensity", &layer->weight_density},
                       {"extpad", &layer->ext_pad},          {"edge", &layer->edge},
                       {"slack", &layer->slack}};

  for (size_t index = 0; index < sizeof numbers / sizeof numbers[0]; index++) {
    if (strcmp(key, numbers[index].name)) continue;
    layer->given |= numbers[index].given;
    return parse_unsigned(value, numbers[index].field);
  }
  for (size_t index = 0; index < sizeof probabilities / sizeof probabilities[0]; index++)
    if (!strcmp(key, probabilities[index].name)) return parse_probability(value, probabilities[index].field);

  long number;
  if (!strcmp(key, "fill")) {
    if (parse_number(value, &number) || number < 0 || number >= (long)LANES) return -1;
    layer->fill_channel = (int)number;
    return 0;
  }
  if (!strcmp(key, "lone")) {
    unsigned channel, row;
    char tail;
    if (sscanf(value, "%u:%u%c", &channel, &row, &tail) != 2 || channel >= LANES || row >= 128u) return -1;
    layer->lone_channel = (int)channel;
    layer->lone_row = row;
    return 0;
  }
  if (!strcmp(key, "reset")) {
    if (!strcmp(value, "zero")) layer->reset_subtract = 0;
    else if (!strcmp(value, "sub")) layer->reset_subtract = 1;
    else return -1;
    return 0;
  }
  if (!strcmp(key, "layout")) {
    if (!strcmp(value, "ob")) layer->layout = 0;
    else if (!strcmp(value, "t")) layer->layout = 1;
    else return -1;
    return 0;
  }
  if (!strcmp(key, "wmin") || !strcmp(key, "wmax") || !strcmp(key, "junk")) {
    if (parse_number(value, &number)) return -1;
    if (key[0] == 'j') layer->junk_lanes = number != 0;
    else if (number < -128 || number > 127) return -1;
    else if (!strcmp(key, "wmin")) layer->weight_min = (int)number;
    else layer->weight_max = (int)number;
    return 0;
  }
  return -1;
}

/* KIND[:N] with N optional */
static int split_kind(const char *value, const char *const *names, int count, int *kind, long *number) {
  const char *colon = strchr(value, ':');
  size_t length = colon ? (size_t)(colon - value) : strlen(value);
  *kind = name_index(names, count, value, length);
  if (*kind < 0) return -1;
  return colon ? parse_number(colon + 1, number) : 0;
}

/* DIRECTION[:KIND[:N[:L]]], where a missing kind or index is drawn from the seed */
static int parse_fault(esn_fault_request *fault, const char *value) {
  static const char *const read_kinds[] = {"desc", "input", "rowptr", "mask", "weight"};
  static const char *const write_kinds[] = {"output", "membrane", "count"};
  char text[128];
  snprintf(text, sizeof text, "%s", value);
  char *direction = strtok(text, ":");
  char *kind = strtok(NULL, ":");
  char *index = strtok(NULL, ":");
  char *layer = strtok(NULL, ":");
  if (!direction) return -1;
  fault->is_write = !strcmp(direction, "write");
  if (!fault->is_write && strcmp(direction, "read")) return -1;
  fault->kind = -1;
  if (kind) {
    fault->kind = fault->is_write ? name_index(write_kinds, 3, kind, strlen(kind))
                                  : name_index(read_kinds, 5, kind, strlen(kind));
    if (fault->kind < 0) return -1;
    if (fault->is_write) fault->kind += ESN_ACCESS_OUTPUT;
  }
  long number;
  fault->index = 0;
  if (index && (parse_number(index, &number) || number < 1)) return -1;
  if (index) fault->index = (uint32_t)number;
  fault->layer = -1;
  if (layer && (parse_number(layer, &number) || number < 0)) return -1;
  if (layer) fault->layer = (int)number;
  fault->active = 1;
  if (!fault->resp) fault->resp = 2;
  return 0;
}

static int parse_scenario_key(scenario_spec *spec, const char *key, const char *value) {
  long number = 0;
  int kind;
  if (!strcmp(key, "@err")) return parse_fault(&spec->fault, value);
  if (!strcmp(key, "@held")) {
    if (parse_fault(&spec->held, value) || spec->held.is_write || spec->held.kind < 0 || !spec->held.index ||
        spec->held.layer < 0)
      return -1;
    return 0;
  }
  if (!strcmp(key, "@resp")) {
    if (!strcmp(value, "decerr")) spec->fault.resp = 3;
    else if (!strcmp(value, "slverr")) spec->fault.resp = 2;
    else return -1;
    return 0;
  }
  if (!strcmp(key, "@malformed")) {
    number = 1;
    if (split_kind(value, malformed_names, MALFORMED_KINDS, &kind, &number) || number < 0) return -1;
    spec->malformed[kind] += (uint32_t)number;
    return 0;
  }
  if (!strcmp(key, "@desc") || !strcmp(key, "@masktable")) {
    static const char *const table_names[] = {"decrease", "rowfull", "large"};
    int is_desc = key[1] == 'd';
    corruption *list = is_desc ? spec->desc : spec->table;
    uint32_t *count = is_desc ? &spec->desc_count : &spec->table_count;
    if (*count >= MAX_CORRUPTIONS) return -1;
    if (split_kind(value, is_desc ? desc_names : table_names, is_desc ? DESC_KINDS : 3, &kind, &number) ||
        number < 0)
      return -1;
    list[*count].kind = kind;
    list[*count].layer = (int)number;
    (*count)++;
    return 0;
  }
  if (!strcmp(key, "@base")) {
    spec->has_base = 1;
    return parse_unsigned(value, &spec->base) || (spec->base & 15u) ? -1 : 0;
  }
  if (!strcmp(key, "@gap")) return parse_unsigned(value, &spec->gap);
  if (!strcmp(key, "@guard")) return parse_unsigned(value, &spec->guard) || (spec->guard & 15u) ? -1 : 0;
  return -1;
}

static int parse_spec(const char *text, scenario_spec *spec) {
  memset(spec, 0, sizeof *spec);
  spec->gap = 8;
  spec->guard = 64;
  size_t length = strlen(text);
  char *copy = (char *)malloc(length + 1u);
  memcpy(copy, text, length + 1u);

  int status = 0;
  char *segment = copy;
  while (segment && !status) {
    char *separator = strchr(segment, ';');
    if (separator) *separator = '\0';
    layer_spec layer;
    layer_defaults(&layer);
    int layer_keys = 0;
    char *token = segment;
    while (*token && !status) {
      while (isspace((unsigned char)*token)) token++;
      if (!*token) break;
      char *end = token;
      while (*end && !isspace((unsigned char)*end)) end++;
      char saved = *end;
      *end = '\0';
      char *equals = strchr(token, '=');
      if (!equals) {
        printf("esn_scenario: '%s' is not key=value\n", token);
        status = -1;
        break;
      }
      *equals = '\0';
      int bad = token[0] == '@' ? parse_scenario_key(spec, token, equals + 1)
                                : parse_layer_key(&layer, token, equals + 1);
      if (bad) {
        printf("esn_scenario: bad key or value '%s=%s'\n", token, equals + 1);
        status = -1;
      }
      layer_keys += token[0] != '@';
      *end = saved;
      token = end;
    }
    if (layer_keys && !status) {
      if (spec->layer_count >= MAX_LAYERS) {
        printf("esn_scenario: more than %d layers\n", MAX_LAYERS);
        status = -1;
      } else {
        spec->layers[spec->layer_count++] = layer;
      }
    }
    segment = separator ? separator + 1 : NULL;
  }
  free(copy);
  if (!status && !spec->layer_count) layer_defaults(&spec->layers[spec->layer_count++]);
  return status;
}

/* At most two forced channels in each group of four */
static int present_fits(uint32_t present) {
  for (uint32_t group = 0; group < 4u; group++)
    if (__builtin_popcount((present >> (4u * group)) & 0xFu) > 2) return 0;
  return 1;
}

/* Derive each input from the previous output and reject what cannot chain */
static int settle_layers(scenario_spec *spec) {
  for (uint32_t index = 0; index < spec->layer_count; index++) {
    layer_spec *layer = &spec->layers[index];
    if (!(layer->given & GIVEN_P)) layer->pad = (layer->kernel - 1u) / 2u;
    if (index > 0) {
      const layer_spec *previous = &spec->layers[index - 1u];
      uint32_t height = esn_out_size(previous->height, previous->kernel, previous->stride, previous->pad);
      uint32_t width = esn_out_size(previous->width, previous->kernel, previous->stride, previous->pad);
      if (((layer->given & GIVEN_H) && layer->height != height) ||
          ((layer->given & GIVEN_W) && layer->width != width) ||
          ((layer->given & GIVEN_CIN) && layer->in_channels != previous->out_channels) ||
          ((layer->given & GIVEN_WI) && layer->in_code_width != previous->out_code_width) ||
          ((layer->given & GIVEN_T) && layer->timesteps > previous->timesteps)) {
        printf("esn_scenario: layer %u does not fit the output of layer %u\n", index, index - 1u);
        return -1;
      }
      layer->height = height;
      layer->width = width;
      layer->in_channels = previous->out_channels;
      layer->in_code_width = previous->out_code_width;
      if (!(layer->given & GIVEN_T)) layer->timesteps = previous->timesteps;
    }
    int kernel_ok = layer->kernel == 1 || layer->kernel == 3 || layer->kernel == 5 || layer->kernel == 7;
    if (layer->height < 1 || layer->height > 128 || layer->width < 1 || layer->width > 128 ||
        layer->in_channels < 1 || layer->in_channels > 512 || layer->out_channels < 1 ||
        layer->out_channels > 512 || !kernel_ok || layer->stride < 1 || layer->stride > 2 ||
        layer->pad > (layer->kernel - 1u) / 2u || layer->height + 2u * layer->pad < layer->kernel ||
        layer->width + 2u * layer->pad < layer->kernel || layer->timesteps < 1 ||
        layer->timesteps > 32 || layer->in_code_width < 3 || layer->in_code_width > 8 ||
        layer->out_code_width < 3 || layer->out_code_width > 8 || layer->leak > 255 ||
        layer->threshold < 1 || layer->threshold > 32767 || layer->reset_subtract > 1 ||
        layer->write_membranes > 1 || layer->classifier > 1 || layer->alternate > 1 ||
        layer->weight_min > layer->weight_max ||
        layer->present > 0xFFFFu || !present_fits(layer->present)) {
      printf("esn_scenario: layer %u is outside the legal ranges\n", index);
      return -1;
    }
  }
  for (uint32_t index = 0; index < spec->desc_count; index++)
    if ((uint32_t)spec->desc[index].layer >= spec->layer_count) return -1;
  for (uint32_t index = 0; index < spec->table_count; index++)
    if ((uint32_t)spec->table[index].layer >= spec->layer_count) return -1;
  if (spec->fault.active && spec->fault.layer >= (int)spec->layer_count) return -1;
  if (spec->held.active && (spec->held.layer >= (int)spec->layer_count || !spec->fault.active)) return -1;
  return 0;
}

/* Allocation */

typedef struct {
  rng random;
  esn_image *image;
  esn_scenario *scenario;
  uint64_t cursor;
  uint32_t gap;
  uint32_t guard;
  int overflow;
} builder;

static uint32_t align16(uint64_t value) { return (uint32_t)((value + 15u) & ~(uint64_t)15u); }

static uint32_t allocate(builder *build, uint64_t bytes) {
  uint64_t addr = build->cursor + (uint64_t)BEAT * rng_below(&build->random, build->gap + 1u);
  build->cursor = addr + align16(bytes);
  if (build->cursor > 0xFFFFFFF0ull) build->overflow = 1;
  return (uint32_t)addr;
}

/* Items with a guard band before the first and after each one */
static uint32_t allocate_guarded(builder *build, int kind, int layer, uint32_t items, uint32_t item_bytes,
                                 uint32_t *stride) {
  *stride = align16(item_bytes) + build->guard;
  uint32_t start = allocate(build, (uint64_t)build->guard + (uint64_t)items * *stride);
  uint32_t base = start + build->guard;
  esn_area_add(&build->scenario->areas, ESN_AREA_GUARD, layer, -1, -1, start, build->guard, (uint32_t)kind);
  for (uint32_t item = 0; item < items; item++)
    esn_area_add(&build->scenario->areas, ESN_AREA_GUARD, layer, -1, -1,
                 base + item * *stride + align16(item_bytes), build->guard, (uint32_t)kind);
  return base;
}

/* Layer 0 input */

typedef struct {
  int t, block, row, kind;
} row_target;

static int pick_targets(builder *build, const scenario_spec *spec, const layer_spec *layer,
                        row_target *targets, uint32_t *count) {
  uint32_t out_height = esn_out_size(layer->height, layer->kernel, layer->stride, layer->pad);
  int last_row = (int)((out_height - 1u) * layer->stride) - (int)layer->pad + (int)layer->kernel - 1;
  if (last_row > (int)layer->height - 1) last_row = (int)layer->height - 1;
  uint32_t blocks = (layer->in_channels + LANES - 1u) / LANES;
  *count = 0;
  for (int kind = 0; kind < MALFORMED_KINDS; kind++) {
    for (uint32_t repeat = 0; repeat < spec->malformed[kind]; repeat++) {
      int first = kind == MALFORMED_OVERLAP ? 1 : 0;
      int last = kind == MALFORMED_COUNTSPAN ? last_row - 1 : last_row;
      if (first > last || *count >= MAX_CORRUPTIONS) {
        printf("esn_scenario: no room for a %s row\n", malformed_names[kind]);
        return -1;
      }
      row_target target;
      int unique;
      uint32_t tries = 0;
      do {
        target.t = (int)rng_below(&build->random, layer->timesteps);
        target.block = (int)rng_below(&build->random, blocks);
        target.row = rng_range(&build->random, first, last);
        target.kind = kind;
        unique = 1;
        /* A countspan row is picked last and keeps its own row and the next one to itself */
        for (uint32_t index = 0; index < *count; index++) {
          int row = targets[index].row;
          int taken = row == target.row;
          if (kind == MALFORMED_COUNTSPAN)
            taken = taken || row == target.row + 1 ||
                    (targets[index].kind == MALFORMED_COUNTSPAN && row + 1 == target.row);
          if (targets[index].t == target.t && targets[index].block == target.block && taken) unique = 0;
        }
      } while (!unique && ++tries < 1000u);
      targets[(*count)++] = target;
    }
  }
  return 0;
}

static int target_kind(const row_target *targets, uint32_t count, uint32_t t, uint32_t block, uint32_t row) {
  for (uint32_t index = 0; index < count; index++)
    if (targets[index].t == (int)t && targets[index].block == (int)block && targets[index].row == (int)row)
      return targets[index].kind;
  return -1;
}

/* Where a channel row's EXT runs end: on the last column with a zero residual, past the row
   end, or after covering more than the whole row */
static void count_stream(esn_stream_stats *stats, const uint32_t *codewords, uint32_t count,
                         uint32_t code_width, uint32_t width) {
  uint32_t ext = (1u << code_width) - 1u;
  uint32_t x = 0, run = 0;
  int to_last = 0, over_width = 0;
  for (uint32_t index = 0; index < count; index++) {
    if (codewords[index] == ext) {
      x += ext;
      run++;
      if (run * ext > width) over_width = 1;
      continue;
    }
    if (run && codewords[index] == 0 && x == width - 1u) to_last = 1;
    x += codewords[index];
    if (x < width) stats->spikes++;
    x++;
    run = 0;
  }
  stats->rows_ext_to_last += (uint32_t)to_last;
  stats->rows_ext_past_end += run && x >= width;
  stats->rows_ext_over_width += (uint32_t)over_width;
}

static void write_input(builder *build, const layer_spec *layer, const esn_descriptor *desc,
                        const row_target *targets, uint32_t target_count) {
  uint32_t width = layer->in_code_width;
  uint32_t ext = (1u << width) - 1u;
  uint32_t blocks = (layer->in_channels + LANES - 1u) / LANES;
  uint32_t dir_beats = (layer->height + 3u) / 4u;
  uint32_t bound = esn_packet_bound(layer->width, width);
  uint8_t *directory = (uint8_t *)malloc(dir_beats * BEAT);
  uint32_t *entries = (uint32_t *)malloc(layer->height * sizeof(uint32_t));
  uint32_t *needed = (uint32_t *)malloc(layer->height * sizeof(uint32_t));
  uint8_t packet[BEAT * 160];
  uint32_t columns[136], codewords[192];

  for (uint32_t t = 0; t < layer->timesteps; t++) {
    double density = t > 0 && layer->later_density >= 0.0 ? layer->later_density : layer->density;
    for (uint32_t block = 0; block < blocks; block++) {
      uint32_t region = desc->in_base + t * desc->in_t_stride + block * desc->in_ib_stride;
      uint32_t offset = dir_beats;

      for (uint32_t row = 0; row < layer->height; row++) {
        int kind = target_kind(targets, target_count, t, block, row);
        uint32_t live = layer->in_channels - block * LANES;
        if (live > LANES) live = LANES;
        uint32_t column_channel = rng_below(&build->random, live);
        uint32_t count_channel = rng_below(&build->random, LANES);
        uint32_t bit = 0;
        memset(packet, 0, sizeof packet);

        for (uint32_t channel = 0; channel < LANES; channel++) {
          uint32_t spikes = 0;
          int spiking = channel < live && !(layer->alternate && (channel >= LANES / 2u) != (t & 1u));
          if (spiking && (int)channel == layer->lone_channel) {
            if (row == layer->lone_row) columns[spikes++] = rng_below(&build->random, layer->width);
          } else if (spiking && (int)channel == layer->fill_channel) {
            for (uint32_t column = 0; column < layer->width; column++)
              if (rng_chance(&build->random, 0.5)) columns[spikes++] = column;
            if (!spikes) columns[spikes++] = rng_below(&build->random, layer->width);
          } else if (spiking && rng_chance(&build->random, layer->edge))
            columns[spikes++] = layer->width - 1u;
          else if (spiking)
            for (uint32_t column = 0; column < layer->width; column++)
              if (rng_chance(&build->random, density)) columns[spikes++] = column;
          if (kind == MALFORMED_COLUMN && channel == column_channel)
            columns[spikes++] = layer->width + rng_below(&build->random, 4);
          uint32_t count = esn_encode_channel(columns, spikes, width, codewords, 192);

          /* A count past the width gets codewords to match, so that only the count check fails */
          if (kind == MALFORMED_COUNT && channel == count_channel)
            for (uint32_t extra = layer->width + 1u + rng_below(&build->random, 3); count < extra;)
              codewords[count++] = 0;
          if (channel < live && rng_chance(&build->random, layer->ext_pad)) {
            uint32_t extra = 1u + rng_below(&build->random, 3);
            for (; extra && count < layer->width; extra--) codewords[count++] = ext;
          }
          if (channel < live) count_stream(&build->scenario->input, codewords, count, width, layer->width);
          packet[channel] = (uint8_t)count;
          for (uint32_t index = 0; index < count; index++, bit += width)
            esn_put_bits(packet + BEAT, bit, width, codewords[index]);
        }

        uint32_t length = 1u + (bit + 127u) / 128u;
        int spanned = row > 0 &&
                      target_kind(targets, target_count, t, block, row - 1u) == MALFORMED_COUNTSPAN;
        if (kind == MALFORMED_COUNTSPAN) {
          packet[count_channel] = (uint8_t)(layer->width + 1u + rng_below(&build->random, 3));
          length = 1;
        }
        needed[row] = length;
        uint32_t budget = dir_beats + (row + 1u) * bound;
        if (kind != MALFORMED_COUNTSPAN && rng_chance(&build->random, layer->slack)) {
          uint32_t skip = rng_below(&build->random, 3);
          if (!spanned && offset + skip + length <= budget) offset += skip;
          uint32_t spare = 1u + rng_below(&build->random, 2);
          for (; spare && length < bound && offset + length < budget; spare--, length++)
            for (uint32_t byte = 0; byte < BEAT; byte++)
              packet[length * BEAT + byte] = (uint8_t)rng_next(&build->random);
        }
        esn_image_write(build->image, region + offset * BEAT, packet, length * BEAT);
        entries[row] = offset | length << 24;
        offset += length;
      }

      /* Corrupt directory entries and headers after the rows are packed */
      for (uint32_t row = 0; row < layer->height; row++) {
        int kind = target_kind(targets, target_count, t, block, row);
        uint32_t start = entries[row] & 0xFFFFFFu, length = entries[row] >> 24;
        uint32_t header = region + start * BEAT;
        switch (kind) {
          case MALFORMED_LEN0: length = 0; break;
          case MALFORMED_LENBIG: length = bound + 1u + rng_below(&build->random, 255u - bound); break;
          case MALFORMED_OFFLOW: start = rng_below(&build->random, dir_beats); break;
          case MALFORMED_OFFEND:
            start = dir_beats + layer->height * bound - length + 1u + rng_below(&build->random, 16);
            break;
          case MALFORMED_OVERLAP: start = entries[row - 1u] & 0xFFFFFFu; break;
          case MALFORMED_COUNTSPAN:
            length = 1u + (entries[row + 1u] >> 24);
            if (length > bound) length = bound;
            break;
          case MALFORMED_SHORT:
            if (needed[row] > 1u) length = needed[row] - 1u;
            else esn_image_write8(build->image, header + rng_below(&build->random, LANES), 1);
            break;
          default: break;
        }
        entries[row] = (start & 0xFFFFFFu) | length << 24;
      }

      memset(directory, 0, dir_beats * BEAT);
      for (uint32_t row = 0; row < layer->height; row++)
        for (uint32_t byte = 0; byte < 4u; byte++) directory[4u * row + byte] = (uint8_t)(entries[row] >> (8u * byte));
      esn_image_write(build->image, region, directory, dir_beats * BEAT);
    }
  }
  free(directory);
  free(entries);
  free(needed);
}

/* Weights, masks and row pointers */

static void write_weights(builder *build, const layer_spec *layer, uint32_t base) {
  uint32_t in_blocks = (layer->in_channels + LANES - 1u) / LANES;
  uint32_t out_blocks = (layer->out_channels + LANES - 1u) / LANES;
  uint32_t blocks = out_blocks * in_blocks * layer->kernel * layer->kernel;
  uint8_t data[ESN_WEIGHT_BLOCK_BYTES];
  for (uint32_t block = 0; block < blocks; block++) {
    uint32_t header = 0;
    for (uint32_t group = 0; group < 4u; group++) {
      int valid0 = rng_chance(&build->random, layer->weight_density);
      int valid1 = rng_chance(&build->random, layer->weight_density);
      uint32_t first = rng_below(&build->random, 4);
      uint32_t second = rng_below(&build->random, 3);
      uint32_t forced = (layer->present >> (4u * group)) & 0xFu;
      if (forced) {
        /* Forced channels take slot 0 and, for a second one, slot 1, in index order */
        uint32_t low = (uint32_t)__builtin_ctz(forced);
        uint32_t high = forced & (forced - 1u) ? 31u - (uint32_t)__builtin_clz(forced) : low;
        valid0 = 1;
        first = low;
        if (high != low) {
          valid1 = 1;
          second = high;
        } else {
          second = rng_below(&build->random, 3);
          if (second >= first) second++;
        }
        if (valid1 && second < first) {
          uint32_t swap = first;
          first = second;
          second = swap;
        }
      } else if (valid0 && valid1) {
        if (second >= first) second++;
        if (second < first) {
          uint32_t swap = first;
          first = second;
          second = swap;
        }
      } else {
        second = first;
      }
      header |= ((valid0 ? 4u : 0u) | first | ((valid1 ? 4u : 0u) | second) << 3) << (6u * group);
    }
    memset(data, 0, BEAT);
    for (uint32_t byte = 0; byte < 4u; byte++) data[byte] = (uint8_t)(header >> (8u * byte));
    for (uint32_t column = 0; column < 8u; column++) {
      int valid = (header >> (6u * (column >> 1) + 3u * (column & 1u) + 2u)) & 1u;
      int mirrored = layer->alternate && column >= 4u;
      for (uint32_t lane = 0; lane < LANES; lane++) {
        int weight = valid ? rng_range(&build->random, layer->weight_min, layer->weight_max) : 0;
        data[BEAT * (1u + column) + lane] =
            valid ? (uint8_t)(mirrored ? -1 - weight : weight) : (uint8_t)rng_next(&build->random);
      }
    }
    esn_image_write(build->image, base + block * ESN_WEIGHT_BLOCK_BYTES, data, sizeof data);
  }
}

typedef struct {
  uint32_t *entries;
  uint32_t *rowptr;
  uint32_t total;
} mask_stream;

static void make_masks(builder *build, const layer_spec *layer, mask_stream *streams, uint32_t out_height,
                       uint32_t out_width) {
  uint32_t out_blocks = (layer->out_channels + LANES - 1u) / LANES;
  for (uint32_t block = 0; block < out_blocks; block++) {
    mask_stream *stream = &streams[block];
    uint32_t live = layer->out_channels - block * LANES;
    uint32_t valid = live >= LANES ? 0xFFFFu : (1u << live) - 1u;
    int pruned = block < 32u && ((layer->pruned_blocks >> block) & 1u);
    stream->entries = (uint32_t *)malloc((size_t)out_height * out_width * sizeof(uint32_t) + 4u);
    stream->rowptr = (uint32_t *)malloc((out_height + 1u) * sizeof(uint32_t));
    stream->total = 0;
    for (uint32_t row = 0; row < out_height; row++) {
      stream->rowptr[row] = stream->total;
      uint64_t chosen[2] = {0, 0};
      if (layer->row_entries) {
        uint32_t wanted = layer->row_entries < out_width ? layer->row_entries : out_width;
        for (uint32_t picked = 0; picked < wanted;) {
          uint32_t column = rng_below(&build->random, out_width);
          if ((chosen[column >> 6] >> (column & 63u)) & 1u) continue;
          chosen[column >> 6] |= 1ull << (column & 63u);
          picked++;
        }
      }
      for (uint32_t column = 0; column < out_width; column++) {
        int wanted = (chosen[column >> 6] >> (column & 63u)) & 1u;
        if (pruned || (layer->row_entries ? !wanted : !rng_chance(&build->random, layer->position_retain)))
          continue;
        uint32_t lanes = 0;
        for (uint32_t lane = 0; lane < LANES; lane++)
          if (((valid >> lane) & 1u) && rng_chance(&build->random, layer->retain)) lanes |= 1u << lane;
        if (!lanes && wanted) lanes = 1u << rng_below(&build->random, live < LANES ? live : LANES);
        if (!lanes) continue;
        if (layer->junk_lanes) lanes |= (uint32_t)rng_next(&build->random) & ~valid & 0xFFFFu;
        stream->entries[stream->total++] = column | row << 7 | lanes << 16;
      }
    }
    stream->rowptr[out_height] = stream->total;
  }
}

static void corrupt_table(builder *build, int kind, uint32_t *table, uint32_t out_height, uint32_t out_width) {
  uint32_t row = rng_below(&build->random, out_height);
  if (kind == 0) {
    table[row] = table[row + 1u] + 1u + rng_below(&build->random, 3);
  } else if (kind == 2) {
    for (uint32_t index = 0; index <= out_height; index++) table[index] += 0x8000u;
  } else {
    uint32_t extra = out_width + 1u - (table[row + 1u] - table[row]);
    for (uint32_t index = row + 1u; index <= out_height; index++) table[index] += extra;
  }
}

static void corrupt_descriptor(builder *build, int kind, esn_descriptor *desc) {
  rng *random = &build->random;
  uint32_t *fields[] = {&desc->in_base,     &desc->in_t_stride,   &desc->in_ib_stride,  &desc->out_base,
                        &desc->out_t_stride, &desc->out_ob_stride, &desc->weight_base,   &desc->mask_base,
                        &desc->mask_ob_stride, &desc->rowptr_base, &desc->membrane_base,
                        &desc->membrane_ob_stride, &desc->count_base, &desc->next};
  uint32_t either = rng_below(random, 2);
  switch (kind) {
    case DESC_HEIGHT: desc->in_height = either ? 0u : 129u + rng_below(random, 127); break;
    case DESC_WIDTH: desc->in_width = either ? 0u : 129u + rng_below(random, 127); break;
    case DESC_CIN: desc->in_channels = either ? 0u : 513u + rng_below(random, 511); break;
    case DESC_COUT: desc->out_channels = either ? 0u : 513u + rng_below(random, 511); break;
    case DESC_KERNEL: {
      static const uint32_t bad[] = {0, 2, 4, 6, 8, 9, 10, 11, 12, 13, 14, 15};
      desc->kernel = bad[rng_below(random, 12)];
      break;
    }
    case DESC_STRIDE: desc->stride = either ? 0u : 3u; break;
    case DESC_PAD:
      if (desc->kernel == 7u) desc->kernel = 5u;
      desc->pad = (desc->kernel - 1u) / 2u + 1u + rng_below(random, 7u - (desc->kernel - 1u) / 2u);
      break;
    case DESC_TIMESTEPS: desc->timesteps = either ? 0u : 33u + rng_below(random, 31); break;
    case DESC_INW: desc->in_code_width = either ? rng_below(random, 3) : 9u + rng_below(random, 7); break;
    case DESC_OUTW: desc->out_code_width = either ? rng_below(random, 3) : 9u + rng_below(random, 7); break;
    case DESC_THRESH: desc->threshold = either ? 0u : 32768u + rng_below(random, 32768); break;
    case DESC_SHAPE:
      if (desc->kernel < 3u) desc->kernel = 3u;
      desc->pad = 0;
      if (either) desc->in_height = desc->kernel - 1u;
      else desc->in_width = desc->kernel - 1u;
      break;
    case DESC_NOPAD: desc->pad = 0; break;
    case DESC_ALIGN: {
      uint32_t choices = desc->last ? 13u : 14u;
      *fields[rng_below(random, choices)] += 4u * (1u + rng_below(random, 3));
      break;
    }
    case DESC_NEXT: desc->next += 8u; break;
    default: break;
  }
}

/* Generation */

int esn_scenario_generate(const char *text, uint32_t seed, esn_image *image, esn_scenario *scenario) {
  scenario_spec *spec = (scenario_spec *)malloc(sizeof(scenario_spec));
  memset(scenario, 0, sizeof *scenario);
  if (parse_spec(text ? text : "", spec) || settle_layers(spec)) {
    free(spec);
    return -1;
  }

  builder build;
  memset(&build, 0, sizeof build);
  build.random.state = 0x45534E01ull << 32 | seed;
  build.image = image;
  build.scenario = scenario;
  build.gap = spec->gap;
  build.guard = spec->guard;
  build.cursor = spec->has_base ? spec->base : 0x01000000u + BEAT * rng_below(&build.random, 0x00100000u);

  uint32_t count = spec->layer_count;
  esn_descriptor *descs = (esn_descriptor *)calloc(count, sizeof(esn_descriptor));
  uint32_t *desc_addrs = (uint32_t *)calloc(count, sizeof(uint32_t));
  row_target targets[MAX_CORRUPTIONS];
  uint32_t target_count = 0;
  int status = 0;

  for (uint32_t index = 0; index < count; index++) {
    desc_addrs[index] = allocate(&build, ESN_DESC_BYTES);
    esn_area_add(&scenario->areas, ESN_AREA_DESCRIPTOR, (int)index, -1, -1, desc_addrs[index], ESN_DESC_BYTES, 0);
  }

  for (uint32_t index = 0; index < count && !status; index++) {
    const layer_spec *layer = &spec->layers[index];
    esn_descriptor *desc = &descs[index];
    uint32_t out_height = esn_out_size(layer->height, layer->kernel, layer->stride, layer->pad);
    uint32_t out_width = esn_out_size(layer->width, layer->kernel, layer->stride, layer->pad);
    uint32_t in_blocks = (layer->in_channels + LANES - 1u) / LANES;
    uint32_t out_blocks = (layer->out_channels + LANES - 1u) / LANES;

    desc->in_height = layer->height;
    desc->in_width = layer->width;
    desc->in_channels = layer->in_channels;
    desc->out_channels = layer->out_channels;
    desc->kernel = layer->kernel;
    desc->stride = layer->stride;
    desc->pad = layer->pad;
    desc->timesteps = layer->timesteps;
    desc->in_code_width = layer->in_code_width;
    desc->out_code_width = layer->out_code_width;
    desc->leak = layer->leak;
    desc->threshold = layer->threshold;
    desc->reset_subtract = layer->reset_subtract;
    desc->write_membranes = layer->write_membranes;
    desc->classifier = layer->classifier;
    desc->last = index + 1u == count;
    desc->next = desc->last ? 0u : desc_addrs[index + 1u];

    /* Input regions, own for layer 0 and the previous output after it */
    if (index == 0) {
      uint32_t region_bytes = ((layer->height + 3u) / 4u + layer->height *
                               esn_packet_bound(layer->width, layer->in_code_width)) * BEAT;
      uint32_t regions = layer->timesteps * in_blocks;
      uint32_t start = allocate(&build, (uint64_t)regions * region_bytes);
      int t_adjacent = rng_below(&build.random, 2);
      desc->in_base = start;
      desc->in_t_stride = t_adjacent ? region_bytes : in_blocks * region_bytes;
      desc->in_ib_stride = t_adjacent ? layer->timesteps * region_bytes : region_bytes;
      for (uint32_t t = 0; t < layer->timesteps; t++)
        for (uint32_t block = 0; block < in_blocks; block++)
          esn_area_add(&scenario->areas, ESN_AREA_INPUT, 0, (int)t, (int)block,
                       start + t * desc->in_t_stride + block * desc->in_ib_stride, region_bytes, 0);
      if (pick_targets(&build, spec, layer, targets, &target_count)) {
        status = -1;
        break;
      }
      write_input(&build, layer, desc, targets, target_count);
    } else {
      desc->in_base = descs[index - 1u].out_base;
      desc->in_t_stride = descs[index - 1u].out_t_stride;
      desc->in_ib_stride = descs[index - 1u].out_ob_stride;
    }

    uint32_t weight_bytes = out_blocks * in_blocks * layer->kernel * layer->kernel * ESN_WEIGHT_BLOCK_BYTES;
    desc->weight_base = allocate(&build, weight_bytes);
    esn_area_add(&scenario->areas, ESN_AREA_WEIGHT, (int)index, -1, -1, desc->weight_base, weight_bytes, 0);
    write_weights(&build, layer, desc->weight_base);

    mask_stream *streams = (mask_stream *)calloc(out_blocks, sizeof(mask_stream));
    make_masks(&build, layer, streams, out_height, out_width);
    uint32_t most = 1;
    for (uint32_t block = 0; block < out_blocks; block++)
      if (streams[block].total > most) most = streams[block].total;
    desc->mask_ob_stride = align16(4u * most) + BEAT * rng_below(&build.random, 2);
    desc->mask_base = allocate(&build, (uint64_t)out_blocks * desc->mask_ob_stride);
    uint32_t table_stride = 16u * ((out_height + 4u) / 4u);
    desc->rowptr_base = allocate(&build, (uint64_t)out_blocks * table_stride);
    for (uint32_t block = 0; block < out_blocks; block++) {
      mask_stream *stream = &streams[block];
      uint32_t mask_base = desc->mask_base + block * desc->mask_ob_stride;
      uint32_t table_base = desc->rowptr_base + block * table_stride;
      esn_area_add(&scenario->areas, ESN_AREA_MASK, (int)index, -1, (int)block, mask_base, desc->mask_ob_stride, 0);
      esn_area_add(&scenario->areas, ESN_AREA_ROWPTR, (int)index, -1, (int)block, table_base, table_stride, 0);
      for (uint32_t ordinal = 0; ordinal < stream->total; ordinal++)
        esn_image_write32(image, mask_base + 4u * ordinal, stream->entries[ordinal]);
      for (uint32_t word = 0; word < table_stride / 4u; word++)
        esn_image_write32(image, table_base + 4u * word, word <= out_height ? stream->rowptr[word] : 0u);
    }
    for (uint32_t item = 0; item < spec->table_count; item++) {
      if (spec->table[item].layer != (int)index) continue;
      uint32_t block = rng_below(&build.random, out_blocks);
      uint32_t table_base = desc->rowptr_base + block * table_stride;
      corrupt_table(&build, spec->table[item].kind, streams[block].rowptr, out_height, out_width);
      for (uint32_t word = 0; word <= out_height; word++)
        esn_image_write32(image, table_base + 4u * word, streams[block].rowptr[word]);
    }

    /* Output regions, membranes and counts, each behind guard bands */
    uint32_t region_bytes = ((out_height + 3u) / 4u + out_height *
                             esn_packet_bound(out_width, layer->out_code_width)) * BEAT;
    uint32_t span;
    uint32_t regions = layer->timesteps * out_blocks;
    uint32_t out_base = allocate_guarded(&build, ESN_AREA_OUTPUT, (int)index, regions, region_bytes, &span);
    int t_adjacent = layer->layout >= 0 ? layer->layout : (int)rng_below(&build.random, 2);
    desc->out_base = out_base;
    desc->out_t_stride = t_adjacent ? span : out_blocks * span;
    desc->out_ob_stride = t_adjacent ? layer->timesteps * span : span;
    for (uint32_t t = 0; t < layer->timesteps; t++)
      for (uint32_t block = 0; block < out_blocks; block++)
        esn_area_add(&scenario->areas, ESN_AREA_OUTPUT, (int)index, (int)t, (int)block,
                     out_base + t * desc->out_t_stride + block * desc->out_ob_stride, region_bytes, out_height);

    uint32_t most_entries = 0;
    for (uint32_t block = 0; block < out_blocks; block++)
      if (streams[block].total > most_entries) most_entries = streams[block].total;
    desc->membrane_base = allocate_guarded(&build, ESN_AREA_MEMBRANE, (int)index, out_blocks,
                                           32u * most_entries, &desc->membrane_ob_stride);
    uint32_t count_stride;
    desc->count_base = allocate_guarded(&build, ESN_AREA_COUNT, (int)index, 1, out_blocks * LANES * 4u,
                                        &count_stride);
    for (uint32_t block = 0; block < out_blocks; block++)
      esn_area_add(&scenario->areas, ESN_AREA_MEMBRANE, (int)index, -1, (int)block,
                   desc->membrane_base + block * desc->membrane_ob_stride, 32u * most_entries, 0);
    esn_area_add(&scenario->areas, ESN_AREA_COUNT, (int)index, -1, -1, desc->count_base, out_blocks * LANES * 4u, 0);

    for (uint32_t block = 0; block < out_blocks; block++) {
      free(streams[block].entries);
      free(streams[block].rowptr);
    }
    free(streams);
  }

  if (!status && build.overflow) {
    printf("esn_scenario: the scenario does not fit below 4 GB\n");
    status = -1;
  }
  for (uint32_t index = 0; index < count && !status; index++) {
    for (uint32_t item = 0; item < spec->desc_count; item++)
      if (spec->desc[item].layer == (int)index) corrupt_descriptor(&build, spec->desc[item].kind, &descs[index]);
    uint32_t words[ESN_DESC_WORDS];
    esn_descriptor_pack(&descs[index], words);
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
      esn_image_write32(image, desc_addrs[index] + 4u * word, words[word]);
  }

  scenario->chain_base = desc_addrs[0];
  scenario->layers = count;
  scenario->fault = spec->fault;
  scenario->fault.drawn = scenario->fault.kind < 0;
  if (scenario->fault.active && scenario->fault.kind < 0)
    scenario->fault.kind = scenario->fault.is_write ? ESN_ACCESS_OUTPUT + (int)rng_below(&build.random, 3)
                                                    : (int)rng_below(&build.random, 5);
  if (scenario->fault.active && !scenario->fault.index) scenario->fault.index = 1u + rng_below(&build.random, 64);
  scenario->held = spec->held;
  free(descs);
  free(desc_addrs);
  free(spec);
  return status;
}

void esn_scenario_free(esn_scenario *scenario) { esn_area_clear(&scenario->areas); }
