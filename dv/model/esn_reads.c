/* Descriptors, row pointer tables, masks and weights as a chain must read them */
#include "esn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define BEAT 16u
#define LANES 16u
#define MAX_CHAINS 4
#define MAX_LAYERS 64u
#define DESC_FIELD_BEATS 5u
#define DESC_FIELDS_READ ((1u << DESC_FIELD_BEATS) - 1u)
#define TABLE_ENTRY_LIMIT 0x8000u
#define REPORT_LIMIT 8u

/* The space of a structure is what its descriptor fields place it in (for masks, one block's
   stride), and its extent is the part the layer reads. They differ only for masks. */
typedef struct {
  int kind;
  int layer;
  int block;
  uint32_t space;
  uint32_t space_bytes;
  uint32_t base;
  uint32_t bytes;
} extent;

/* Beats of one structure share its number, so that full reads can be counted */
typedef struct {
  int kind;
  int layer;
  int block;
  uint32_t structure;
  uint32_t addr;
} required_beat;

/* The beats of one or two row pointer entries that break the table rules */
typedef struct {
  int layer;
  int block;
  uint32_t first;
  uint32_t second;
} table_fault;

typedef struct {
  uint32_t chain_base;
  extent *extents;
  size_t extent_count;
  size_t extent_capacity;
  required_beat *required;
  size_t required_count;
  size_t required_capacity;
  uint32_t structures;
  table_fault *faults;
  size_t fault_count;
  size_t fault_capacity;
  uint32_t layers;
  int failed_layer;
  uint8_t fields_read[MAX_LAYERS];
} chain_plan;

typedef struct {
  uint32_t *beats;
  size_t count;
  size_t capacity;
} beat_log;

/* A use is the chain's plan index plus one, 0 for none, or one of the codes below */
enum { USE_NONE = 0, USE_UNKNOWN_CHAIN = -1, USE_NOT_STARTED = -2 };

static struct {
  chain_plan chains[MAX_CHAINS];
  int chain_count;
  int current;
  int ended;
  beat_log log;
  beat_log ended_log;
  uint32_t reported;
} reads;

/* Kinds whose structures must be read exactly once in a use, bit k for kind k */
static unsigned int once_kinds;

static const char *kind_name(int kind) {
  switch (kind) {
    case ESN_AREA_DESCRIPTOR: return "descriptor";
    case ESN_AREA_ROWPTR: return "row pointer table";
    case ESN_AREA_MASK: return "mask entries";
    case ESN_AREA_WEIGHT: return "weights";
    case ESN_AREA_COUNT: return "class counts";
    default: return "structure";
  }
}

static uint32_t ceil_div(uint32_t value, uint32_t divisor) { return (value + divisor - 1u) / divisor; }

static void add_extent(chain_plan *plan, int kind, int layer, int block, uint32_t space, uint32_t space_bytes,
                       uint32_t base, uint32_t bytes) {
  if (plan->extent_count == plan->extent_capacity) {
    plan->extent_capacity = plan->extent_capacity ? 2u * plan->extent_capacity : 64u;
    plan->extents = (extent *)realloc(plan->extents, plan->extent_capacity * sizeof(extent));
  }
  extent *item = &plan->extents[plan->extent_count++];
  item->kind = kind;
  item->layer = layer;
  item->block = block;
  item->space = space;
  item->space_bytes = space_bytes;
  item->base = base;
  item->bytes = bytes;
}

static void require(chain_plan *plan, int kind, int layer, int block, uint32_t addr) {
  if (plan->required_count == plan->required_capacity) {
    plan->required_capacity = plan->required_capacity ? 2u * plan->required_capacity : 1024u;
    plan->required = (required_beat *)realloc(plan->required, plan->required_capacity * sizeof(required_beat));
  }
  required_beat *item = &plan->required[plan->required_count++];
  item->kind = kind;
  item->layer = layer;
  item->block = block;
  item->structure = plan->structures;
  item->addr = addr & ~(BEAT - 1u);
}

static void require_range(chain_plan *plan, int kind, int layer, int block, uint32_t base, uint32_t bytes) {
  for (uint32_t offset = 0; offset < bytes; offset += BEAT) require(plan, kind, layer, block, base + offset);
  plan->structures++;
}

static void add_fault(chain_plan *plan, int layer, int block, uint32_t first, uint32_t second) {
  if (plan->fault_count == plan->fault_capacity) {
    plan->fault_capacity = plan->fault_capacity ? 2u * plan->fault_capacity : 64u;
    plan->faults = (table_fault *)realloc(plan->faults, plan->fault_capacity * sizeof(table_fault));
  }
  table_fault *item = &plan->faults[plan->fault_count++];
  item->layer = layer;
  item->block = block;
  item->first = first & ~(BEAT - 1u);
  item->second = second & ~(BEAT - 1u);
}

/* A table is usable when its entries stay below 2^15, never decrease and no row holds more
   than W_out entries. Each entry or pair of entries that breaks a rule is kept, because a
   MASK_TABLE stop needs at least one of them read. */
static int check_table(chain_plan *plan, int layer, int block, uint32_t table_base, const uint32_t *table,
                       uint32_t rows, uint32_t width) {
  int usable = 1;
  for (uint32_t row = 0; row <= rows; row++) {
    if (table[row] >= TABLE_ENTRY_LIMIT) {
      add_fault(plan, layer, block, table_base + 4u * row, table_base + 4u * row);
      usable = 0;
    }
    if (row < rows && (table[row + 1u] < table[row] || table[row + 1u] - table[row] > width)) {
      add_fault(plan, layer, block, table_base + 4u * row, table_base + 4u * (row + 1u));
      usable = 0;
    }
  }
  return usable;
}

static void plan_layer(chain_plan *plan, const esn_image *image, int layer, const esn_descriptor *desc) {
  uint32_t out_height = esn_out_size(desc->in_height, desc->kernel, desc->stride, desc->pad);
  uint32_t out_width = esn_out_size(desc->in_width, desc->kernel, desc->stride, desc->pad);
  uint32_t in_blocks = ceil_div(desc->in_channels, LANES);
  uint32_t out_blocks = ceil_div(desc->out_channels, LANES);
  uint32_t kernel_area = desc->kernel * desc->kernel;
  uint32_t table_bytes = BEAT * ceil_div(out_height + 1u, 4u);
  uint32_t *table = (uint32_t *)malloc((out_height + 1u) * sizeof(uint32_t));

  uint32_t weight_bytes = out_blocks * in_blocks * kernel_area * ESN_WEIGHT_BLOCK_BYTES;
  add_extent(plan, ESN_AREA_WEIGHT, layer, -1, desc->weight_base, weight_bytes, desc->weight_base, weight_bytes);

  for (uint32_t block = 0; block < out_blocks; block++) {
    uint32_t table_base = desc->rowptr_base + block * table_bytes;
    add_extent(plan, ESN_AREA_ROWPTR, layer, (int)block, table_base, table_bytes, table_base, table_bytes);
    require_range(plan, ESN_AREA_ROWPTR, layer, (int)block, table_base, table_bytes);
    for (uint32_t row = 0; row <= out_height; row++) table[row] = esn_image_read32(image, table_base + 4u * row);

    /* The interface does not say where the masks behind a broken table end. The check keeps
       such reads within the block's stride. */
    uint32_t stream = desc->mask_base + block * desc->mask_ob_stride;
    if (!check_table(plan, layer, (int)block, table_base, table, out_height, out_width)) {
      add_extent(plan, ESN_AREA_MASK, layer, (int)block, stream, desc->mask_ob_stride, stream, desc->mask_ob_stride);
      continue;
    }

    uint32_t first = stream + 4u * table[0], end = stream + 4u * table[out_height];
    uint32_t base = first & ~(BEAT - 1u);
    uint32_t bytes = end > first ? ((end + BEAT - 1u) & ~(BEAT - 1u)) - base : 0u;
    uint32_t space_bytes = desc->mask_ob_stride;
    if (bytes && base + bytes - stream > space_bytes) space_bytes = base + bytes - stream;
    add_extent(plan, ESN_AREA_MASK, layer, (int)block, stream, space_bytes, base, bytes);
    if (bytes) require_range(plan, ESN_AREA_MASK, layer, (int)block, base, bytes);

    /* The block runs pairs when an entry retains a lane below C_out. Each pair reads the
       header of its weight block and the columns it names as present. */
    uint32_t lanes = desc->out_channels - block * LANES;
    uint32_t lane_mask = lanes >= LANES ? 0xFFFFu : (1u << lanes) - 1u;
    int runs = 0;
    for (uint32_t ordinal = table[0]; ordinal < table[out_height] && !runs; ordinal++)
      runs = ((esn_image_read32(image, stream + 4u * ordinal) >> 16) & lane_mask) != 0;
    if (!runs) continue;
    for (uint32_t in_block = 0; in_block < in_blocks; in_block++) {
      for (uint32_t position = 0; position < kernel_area; position++) {
        uint32_t header_addr =
            desc->weight_base + ((block * in_blocks + in_block) * kernel_area + position) * ESN_WEIGHT_BLOCK_BYTES;
        uint32_t header = esn_image_read32(image, header_addr);
        require(plan, ESN_AREA_WEIGHT, layer, (int)block, header_addr);
        for (uint32_t column = 0; column < 8u; column++) {
          uint32_t field = (header >> (6u * (column >> 1) + 3u * (column & 1u))) & 7u;
          uint32_t channel = in_block * LANES + 4u * (column >> 1) + (field & 3u);
          if ((field & 4u) && channel < desc->in_channels)
            require(plan, ESN_AREA_WEIGHT, layer, (int)block, header_addr + BEAT * (1u + column));
        }
        plan->structures++;
      }
    }
  }
  free(table);
}

/* Walks the chain as the block would, up to its last layer or the first descriptor that fails
   its checks. With counts, the class counts of the last classifier layer are read back. */
void esn_reads_plan_chain(const esn_image *image, uint32_t chain_base, int counts) {
  if (reads.chain_count == MAX_CHAINS) {
    printf("esn_reads: more than %d chains\n", MAX_CHAINS);
    return;
  }
  chain_plan *plan = &reads.chains[reads.chain_count++];
  memset(plan, 0, sizeof *plan);
  plan->chain_base = chain_base;
  plan->failed_layer = -1;

  uint32_t addr = chain_base;
  int class_layer = -1;
  esn_descriptor classifier;
  memset(&classifier, 0, sizeof classifier);
  for (uint32_t layer = 0; layer < MAX_LAYERS; layer++) {
    uint32_t words[ESN_DESC_WORDS];
    esn_descriptor desc;
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++) words[word] = esn_image_read32(image, addr + 4u * word);
    esn_descriptor_unpack(words, &desc);
    add_extent(plan, ESN_AREA_DESCRIPTOR, (int)layer, -1, addr, ESN_DESC_BYTES, addr, ESN_DESC_BYTES);
    require_range(plan, ESN_AREA_DESCRIPTOR, (int)layer, -1, addr, DESC_FIELD_BEATS * BEAT);
    plan->layers = layer + 1u;
    if (esn_descriptor_check(&desc) != ESN_ERR_NONE) {
      plan->failed_layer = (int)layer;
      break;
    }
    plan_layer(plan, image, (int)layer, &desc);
    if (desc.classifier) {
      class_layer = (int)layer;
      classifier = desc;
    }
    if (desc.last) break;
    addr = desc.next;
  }

  if (counts && class_layer >= 0) {
    uint32_t bytes = BEAT * 4u * ceil_div(classifier.out_channels, LANES);
    add_extent(plan, ESN_AREA_COUNT, class_layer, -1, classifier.count_base, bytes, classifier.count_base, bytes);
    require_range(plan, ESN_AREA_COUNT, class_layer, -1, classifier.count_base,
                  BEAT * ceil_div(classifier.out_channels, 4u));
  }
}

void esn_reads_clear(void) {
  for (int index = 0; index < reads.chain_count; index++) {
    free(reads.chains[index].extents);
    free(reads.chains[index].required);
    free(reads.chains[index].faults);
  }
  reads.chain_count = 0;
  reads.current = USE_NONE;
  reads.ended = USE_NONE;
  reads.log.count = 0;
  reads.ended_log.count = 0;
  reads.reported = 0;
}

void esn_reads_once(unsigned int kinds) { once_kinds = kinds; }

/* A use of a chain starts with its START (or binner start) and ends when the chain ends */
void esn_reads_begin(unsigned int chain_base) {
  reads.current = USE_UNKNOWN_CHAIN;
  for (int index = 0; index < reads.chain_count; index++)
    if (reads.chains[index].chain_base == chain_base) reads.current = index + 1;
  if (reads.current < 0) printf("esn_reads: no chain of the scenario starts at 0x%08x\n", chain_base);
  if (reads.current > 0) memset(reads.chains[reads.current - 1].fields_read, 0, MAX_LAYERS);
  reads.log.count = 0;
}

/* Ends the use under way, and keeps its reads for esn_reads_check. Without a use under way and
   with reads logged, the reads belong to no use, which the check then reports. */
void esn_reads_freeze(void) {
  if (reads.current == USE_NONE && reads.log.count == 0) return;
  beat_log swap = reads.ended_log;
  reads.ended_log = reads.log;
  reads.log = swap;
  reads.log.count = 0;
  reads.ended = reads.current == USE_NONE ? USE_NOT_STARTED : reads.current;
  reads.current = USE_NONE;
}

/* Chains can share structures, so the plan of the use under way is searched first */
static const extent *plan_space(const chain_plan *plan, uint32_t addr) {
  for (size_t index = 0; index < plan->extent_count; index++)
    if (addr - plan->extents[index].space < plan->extents[index].space_bytes) return &plan->extents[index];
  return NULL;
}

static const extent *find_space(uint32_t addr, chain_plan **owner) {
  int preferred = reads.current > 0 ? reads.current - 1 : -1;
  if (preferred >= 0) {
    const extent *space = plan_space(&reads.chains[preferred], addr);
    if (space) {
      *owner = &reads.chains[preferred];
      return space;
    }
  }
  for (int chain = 0; chain < reads.chain_count; chain++) {
    const extent *space = chain == preferred ? NULL : plan_space(&reads.chains[chain], addr);
    if (space) {
      *owner = &reads.chains[chain];
      return space;
    }
  }
  return NULL;
}

static int in_extent(uint32_t addr, int kind, int layer) {
  for (int chain = 0; chain < reads.chain_count; chain++) {
    const chain_plan *plan = &reads.chains[chain];
    for (size_t index = 0; index < plan->extent_count; index++) {
      const extent *item = &plan->extents[index];
      if (item->kind == kind && item->layer == layer && addr - item->base < item->bytes) return 1;
    }
  }
  return 0;
}

static void report_burst(uint32_t addr, uint32_t beats, uint32_t beat_addr, const extent *structure, const char *why) {
  if (reads.reported >= REPORT_LIMIT) return;
  printf("esn_reads: burst at 0x%08x of %u beats: beat 0x%08x (layer %d %s", addr, beats, beat_addr,
         structure->layer, kind_name(structure->kind));
  if (structure->block >= 0) printf(" of ob %d", structure->block);
  printf(") %s\n", why);
  reads.reported++;
}

/* One read burst: every beat is logged for the use under way. A beat in the space of a structure
   must lie in its extent, a burst that touches a structure stays in the structures of that kind
   and layer, and a layer's tables, masks and weights are read only after every field beat of its
   descriptor has been requested. Returns the beats that break a rule. */
int esn_reads_note(unsigned int addr, unsigned int beats) {
  const extent *first = NULL;
  chain_plan *owner = NULL;
  chain_plan *current = reads.current > 0 ? &reads.chains[reads.current - 1] : NULL;
  int bad = 0;
  for (uint32_t beat = 0; beat < beats && !first; beat++) first = find_space((addr & ~(BEAT - 1u)) + BEAT * beat, &owner);
  for (uint32_t beat = 0; beat < beats; beat++) {
    uint32_t beat_addr = (addr & ~(BEAT - 1u)) + BEAT * beat;
    if (reads.log.count == reads.log.capacity) {
      reads.log.capacity = reads.log.capacity ? 2u * reads.log.capacity : 4096u;
      reads.log.beats = (uint32_t *)realloc(reads.log.beats, reads.log.capacity * sizeof(uint32_t));
    }
    reads.log.beats[reads.log.count++] = beat_addr;
    if (!first) continue;

    const extent *space = find_space(beat_addr, &owner);
    const char *why = NULL;
    if (!space || space->kind != first->kind || space->layer != first->layer)
      why = "leaves the structure the burst started in";
    else if (!in_extent(beat_addr, space->kind, space->layer))
      why = "lies past the end of what the layer reads";
    else if (owner == current && space->layer < (int)MAX_LAYERS) {
      if (space->kind == ESN_AREA_DESCRIPTOR && (beat_addr - space->base) / BEAT < DESC_FIELD_BEATS)
        current->fields_read[space->layer] |= (uint8_t)(1u << ((beat_addr - space->base) / BEAT));
      else if (space->kind != ESN_AREA_DESCRIPTOR && space->kind != ESN_AREA_COUNT &&
               current->fields_read[space->layer] != DESC_FIELDS_READ)
        why = "is read before every field beat of the layer's descriptor";
    }
    if (!why) continue;
    if (!bad) report_burst(addr, beats, beat_addr, first, why);
    bad++;
  }
  return bad;
}

static int by_value(const void *left, const void *right) {
  uint32_t a = *(const uint32_t *)left, b = *(const uint32_t *)right;
  return a < b ? -1 : a > b;
}

static size_t first_at_least(const beat_log *log, uint32_t addr) {
  size_t low = 0, high = log->count;
  while (low < high) {
    size_t middle = (low + high) / 2u;
    if (log->beats[middle] < addr)
      low = middle + 1u;
    else
      high = middle;
  }
  return low;
}

/* Times a beat was read in the use */
static uint32_t times_read(const beat_log *log, uint32_t addr) {
  size_t low = first_at_least(log, addr);
  size_t high = low;
  while (high < log->count && log->beats[high] == addr) high++;
  return (uint32_t)(high - low);
}

static void report_beat(const chain_plan *plan, const required_beat *item, const char *what) {
  printf("esn_reads: chain at 0x%08x: beat 0x%08x of layer %d %s", plan->chain_base, item->addr, item->layer,
         kind_name(item->kind));
  if (item->block >= 0) printf(" of ob %d", item->block);
  printf(" %s\n", what);
}

/* Whether the chain's outcome lets a structure of this kind and layer be read. A chain that
   stops may have read the descriptor, tables, masks and weights of the layer after the one in
   which it stopped, unless it stopped on a descriptor, which is then the last thing read. */
static int may_read(int kind, int layer, uint32_t layers_done, uint32_t code) {
  int descriptor_failed = code >= ESN_ERR_DESC_RANGE && code <= ESN_ERR_DESC_ALIGN;
  if (kind == ESN_AREA_COUNT || layer < (int)layers_done) return 1;
  if (layer == (int)layers_done) return kind == ESN_AREA_DESCRIPTOR || !descriptor_failed;
  return layer == (int)layers_done + 1 && code >= ESN_ERR_MASK_TABLE;
}

/* Whether a beat of the plan must have been read, given how the chain ended. With a descriptor
   or table error of layer D, D's descriptor has been checked, so its field beats are read. */
static int must_read(const required_beat *item, uint32_t layers_done, uint32_t code, int counts_sent) {
  if (item->kind == ESN_AREA_COUNT) return counts_sent;
  if (item->layer < (int)layers_done) return 1;
  return item->layer == (int)layers_done && item->kind == ESN_AREA_DESCRIPTOR && code >= ESN_ERR_DESC_RANGE &&
         code <= ESN_ERR_MASK_TABLE;
}

/* Least and most full reads of the structures of one kind */
typedef struct {
  uint32_t least;
  uint32_t most;
  uint32_t structures;
} read_counts;

/* Checks the ended use against its chain's outcome: layers_done and the error code as the
   block reports them, and whether the class frame was sent. Every required beat of the layers
   done must have been read, and of the layer that stopped as described at must_read. A table
   error needs a broken entry of that layer read, and no structure beyond what may_read allows
   may have been read. How often each structure was read is printed. The interface fixes no
   count, so it is checked only for the kinds given to esn_reads_once, whose required beats
   must then be read once each. Returns the number of failures. */
int esn_reads_check(unsigned int layers_done, unsigned int err_code, int counts_sent) {
  if (reads.ended <= 0) {
    printf("esn_reads: %s\n", reads.ended == USE_NOT_STARTED      ? "reads were logged with no chain started"
                              : reads.ended == USE_UNKNOWN_CHAIN ? "the chain that ended is not in the scenario"
                                                                 : "no chain use has ended");
    return 1;
  }
  const chain_plan *plan = &reads.chains[reads.ended - 1];
  beat_log *log = &reads.ended_log;
  int failures = 0;
  uint32_t reported = 0;

  /* Structures beyond the chain's outcome, in address order of the log */
  for (size_t index = 0; index < log->count; index++) {
    const extent *lowest = NULL;
    for (size_t other = 0; other < plan->extent_count; other++) {
      const extent *item = &plan->extents[other];
      if (log->beats[index] - item->space < item->space_bytes && (!lowest || item->layer < lowest->layer))
        lowest = item;
    }
    if (!lowest || may_read(lowest->kind, lowest->layer, layers_done, err_code)) continue;
    failures++;
    if (reported++ < REPORT_LIMIT)
      printf("esn_reads: chain at 0x%08x: beat 0x%08x of layer %d %s was read, the chain ended with code %u after "
             "%u layers\n",
             plan->chain_base, log->beats[index], lowest->layer, kind_name(lowest->kind), err_code, layers_done);
  }

  qsort(log->beats, log->count, sizeof(uint32_t), by_value);

  read_counts counts[ESN_AREA_GUARD + 1];
  memset(counts, 0, sizeof counts);
  size_t checked = 0;
  uint32_t structure_reads = 0;
  for (size_t index = 0; index < plan->required_count; index++) {
    const required_beat *item = &plan->required[index];
    int last_of_structure = index + 1u == plan->required_count || plan->required[index + 1u].structure != item->structure;
    if (!must_read(item, layers_done, err_code, counts_sent)) continue;
    checked++;
    uint32_t times = times_read(log, item->addr);
    if (!times) {
      failures++;
      if (reported++ < REPORT_LIMIT) report_beat(plan, item, "was never read");
    } else if (times > 1u && ((once_kinds >> item->kind) & 1u)) {
      char text[48];
      snprintf(text, sizeof text, "was read %u times, once is required", times);
      failures++;
      if (reported++ < REPORT_LIMIT) report_beat(plan, item, text);
    }
    if (index == 0 || plan->required[index - 1u].structure != item->structure || times < structure_reads)
      structure_reads = times;
    if (!last_of_structure) continue;
    read_counts *kind = &counts[item->kind];
    if (!kind->structures || structure_reads < kind->least) kind->least = structure_reads;
    if (structure_reads > kind->most) kind->most = structure_reads;
    kind->structures++;
  }

  if (err_code == ESN_ERR_MASK_TABLE) {
    int witnessed = 0, broken = 0;
    for (size_t index = 0; index < plan->fault_count && !witnessed; index++) {
      const table_fault *fault = &plan->faults[index];
      if (fault->layer != (int)layers_done) continue;
      broken++;
      witnessed = times_read(log, fault->first) && times_read(log, fault->second);
    }
    if (!witnessed) {
      failures++;
      printf("esn_reads: chain at 0x%08x stopped with MASK_TABLE on layer %u, %s\n", plan->chain_base, layers_done,
             broken ? "but no entry that breaks its tables was read" : "which has no broken row pointer table");
    }
  }

  printf("esn_reads: chain at 0x%08x, code %u after %u layers: %zu beats that must be read, %zu beats read, "
         "%d failures\n",
         plan->chain_base, err_code, layers_done, checked, log->count, failures);
  static const int order[] = {ESN_AREA_DESCRIPTOR, ESN_AREA_ROWPTR, ESN_AREA_MASK, ESN_AREA_WEIGHT, ESN_AREA_COUNT};
  static const char *const names[] = {"descriptors", "row pointer tables", "mask streams", "weight blocks",
                                      "class count reads"};
  const char *separator = ":";
  if (once_kinds) {
    printf("esn_reads: one read required of every");
    for (size_t index = 0, named = 0; index < sizeof order / sizeof order[0]; index++)
      if ((once_kinds >> order[index]) & 1u) printf("%s %s", named++ ? "," : "", kind_name(order[index]));
    printf("\n");
  }
  printf("esn_reads: full reads per structure%s",
         once_kinds ? "" : ", for information because the interface fixes no count");
  for (size_t index = 0; index < sizeof order / sizeof order[0]; index++) {
    const read_counts *kind = &counts[order[index]];
    if (!kind->structures) continue;
    printf("%s %u to %u of %u %s", separator, kind->least, kind->most, kind->structures, names[index]);
    separator = ",";
  }
  printf("%s\n", *separator == ':' ? ": no structure of a layer done" : "");
  reads.ended = USE_NONE;
  return failures;
}
