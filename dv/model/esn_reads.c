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

typedef struct {
  int kind;
  int layer;
  int block;
  uint32_t addr;
} required_beat;

typedef struct {
  uint32_t chain_base;
  extent *extents;
  size_t extent_count;
  size_t extent_capacity;
  required_beat *required;
  size_t required_count;
  size_t required_capacity;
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
  item->addr = addr & ~(BEAT - 1u);
}

static void require_range(chain_plan *plan, int kind, int layer, int block, uint32_t base, uint32_t bytes) {
  for (uint32_t offset = 0; offset < bytes; offset += BEAT) require(plan, kind, layer, block, base + offset);
}

/* A table is usable when its entries never decrease and no row holds more than W_out entries */
static int table_usable(const uint32_t *table, uint32_t rows, uint32_t width) {
  for (uint32_t row = 0; row < rows; row++)
    if (table[row + 1u] < table[row] || table[row + 1u] - table[row] > width) return 0;
  return 1;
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

    /* A broken table stops the layer, and what its masks are is then open */
    uint32_t stream = desc->mask_base + block * desc->mask_ob_stride;
    if (!table_usable(table, out_height, out_width)) {
      add_extent(plan, ESN_AREA_MASK, layer, (int)block, stream, desc->mask_ob_stride, stream, desc->mask_ob_stride);
      continue;
    }

    uint32_t first = stream + 4u * table[0], end = stream + 4u * table[out_height];
    uint32_t base = first & ~(BEAT - 1u);
    uint32_t bytes = end > first ? ((end + BEAT - 1u) & ~(BEAT - 1u)) - base : 0u;
    uint32_t space_bytes = desc->mask_ob_stride;
    if (bytes && base + bytes - stream > space_bytes) space_bytes = base + bytes - stream;
    add_extent(plan, ESN_AREA_MASK, layer, (int)block, stream, space_bytes, base, bytes);
    require_range(plan, ESN_AREA_MASK, layer, (int)block, base, bytes);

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
    if (esn_descriptor_check(&desc) != ESN_ERR_NONE) break;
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
  }
  reads.chain_count = 0;
  reads.current = USE_NONE;
  reads.ended = USE_NONE;
  reads.log.count = 0;
  reads.ended_log.count = 0;
  reads.reported = 0;
}

/* A use of a chain starts with its START (or binner start) and ends when the chain ends */
void esn_reads_begin(unsigned int chain_base) {
  reads.current = USE_UNKNOWN_CHAIN;
  for (int index = 0; index < reads.chain_count; index++)
    if (reads.chains[index].chain_base == chain_base) reads.current = index + 1;
  if (reads.current < 0) printf("esn_reads: no chain of the scenario starts at 0x%08x\n", chain_base);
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

static const extent *find_space(uint32_t addr) {
  for (int chain = 0; chain < reads.chain_count; chain++) {
    const chain_plan *plan = &reads.chains[chain];
    for (size_t index = 0; index < plan->extent_count; index++)
      if (addr - plan->extents[index].space < plan->extents[index].space_bytes) return &plan->extents[index];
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

/* One read burst: every beat is logged for the use under way. A beat in the space of a structure
   must lie in its extent, and a burst that touches a structure stays in the structures of that
   kind and layer. Returns the beats that break either rule. */
int esn_reads_note(unsigned int addr, unsigned int beats) {
  const extent *first = NULL;
  int bad = 0;
  for (uint32_t beat = 0; beat < beats; beat++) {
    const extent *space = find_space((addr & ~(BEAT - 1u)) + BEAT * beat);
    if (space && !first) first = space;
  }
  for (uint32_t beat = 0; beat < beats; beat++) {
    uint32_t beat_addr = (addr & ~(BEAT - 1u)) + BEAT * beat;
    if (reads.log.count == reads.log.capacity) {
      reads.log.capacity = reads.log.capacity ? 2u * reads.log.capacity : 4096u;
      reads.log.beats = (uint32_t *)realloc(reads.log.beats, reads.log.capacity * sizeof(uint32_t));
    }
    reads.log.beats[reads.log.count++] = beat_addr;
    if (!first) continue;

    const extent *space = find_space(beat_addr);
    const char *why = NULL;
    if (!space || space->kind != first->kind || space->layer != first->layer)
      why = "leaves the structure the burst started in";
    else if (!in_extent(beat_addr, space->kind, space->layer))
      why = "lies past the end of what the layer reads";
    if (!why) continue;
    if (!bad && reads.reported < REPORT_LIMIT) {
      printf("esn_reads: burst at 0x%08x of %u beats: beat 0x%08x (layer %d %s", addr, beats, beat_addr,
             first->layer, kind_name(first->kind));
      if (first->block >= 0) printf(" of ob %d", first->block);
      printf(") %s\n", why);
      reads.reported++;
    }
    bad++;
  }
  return bad;
}

static int by_value(const void *left, const void *right) {
  uint32_t a = *(const uint32_t *)left, b = *(const uint32_t *)right;
  return a < b ? -1 : a > b;
}

static int logged(const beat_log *log, uint32_t addr) {
  size_t low = 0, high = log->count;
  while (low < high) {
    size_t middle = (low + high) / 2u;
    if (log->beats[middle] < addr)
      low = middle + 1u;
    else
      high = middle;
  }
  return low < log->count && log->beats[low] == addr;
}

/* Every required beat of the layers the ended use completed, and of the class counts when the
   class frame was sent, must have been read. Returns the beats that were not. */
int esn_reads_check(unsigned int layers_done, int counts_sent) {
  if (reads.ended <= 0) {
    printf("esn_reads: %s\n", reads.ended == USE_NOT_STARTED      ? "reads were logged with no chain started"
                              : reads.ended == USE_UNKNOWN_CHAIN ? "the chain that ended is not in the scenario"
                                                                 : "no chain use has ended");
    return 1;
  }
  const chain_plan *plan = &reads.chains[reads.ended - 1];
  beat_log *log = &reads.ended_log;
  qsort(log->beats, log->count, sizeof(uint32_t), by_value);

  int missing = 0;
  uint32_t reported = 0;
  size_t checked = 0;
  for (size_t index = 0; index < plan->required_count; index++) {
    const required_beat *item = &plan->required[index];
    if (item->layer >= (int)layers_done && item->kind != ESN_AREA_COUNT) continue;
    if (item->kind == ESN_AREA_COUNT && !counts_sent) continue;
    checked++;
    if (logged(log, item->addr)) continue;
    missing++;
    if (reported++ < REPORT_LIMIT) {
      printf("esn_reads: chain at 0x%08x: beat 0x%08x of layer %d %s", plan->chain_base, item->addr, item->layer,
             kind_name(item->kind));
      if (item->block >= 0) printf(" of ob %d", item->block);
      printf(" was never read\n");
    }
  }
  printf("esn_reads: chain at 0x%08x, %u layers done: %zu beats that must be read, %d not read, %zu beats read\n",
         plan->chain_base, layers_done, checked, missing, log->count);
  reads.ended = USE_NONE;
  return missing;
}
