/* Transaction-level reference model of the Espanola-SNN layer chain */
#include "esn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define BEAT 16u
#define LANES 16u
#define MAX_SIZE 128u
#define PASS_BLOCKS 4u
#define TILE_ROWS 32u
#define TILE_ENTRIES 256u
#define WINDOW_POSITIONS 2048u
#define DEFAULT_MAX_LAYERS 1024u
#define TABLE_ENTRY_LIMIT 0x8000u

static uint32_t ceil_div(uint32_t value, uint32_t divisor) { return (value + divisor - 1u) / divisor; }

static uint32_t popcount128(const uint64_t *bits) {
  return (uint32_t)(__builtin_popcountll(bits[0]) + __builtin_popcountll(bits[1]));
}

/* Descriptor */

void esn_descriptor_unpack(const uint32_t *words, esn_descriptor *desc) {
  desc->in_height = words[0] & 0xFFu;
  desc->in_width = (words[0] >> 8) & 0xFFu;
  desc->in_channels = (words[0] >> 16) & 0x3FFu;
  desc->out_channels = words[1] & 0x3FFu;
  desc->kernel = (words[1] >> 10) & 0xFu;
  desc->stride = (words[1] >> 14) & 0x3u;
  desc->pad = (words[1] >> 16) & 0x7u;
  desc->timesteps = (words[1] >> 19) & 0x3Fu;
  desc->in_code_width = words[2] & 0xFu;
  desc->out_code_width = (words[2] >> 4) & 0xFu;
  desc->leak = (words[2] >> 8) & 0xFFu;
  desc->threshold = words[2] >> 16;
  desc->reset_subtract = words[3] & 1u;
  desc->write_membranes = (words[3] >> 1) & 1u;
  desc->classifier = (words[3] >> 2) & 1u;
  desc->last = (words[3] >> 3) & 1u;
  desc->in_base = words[4];
  desc->in_t_stride = words[5];
  desc->in_ib_stride = words[6];
  desc->out_base = words[7];
  desc->out_t_stride = words[8];
  desc->out_ob_stride = words[9];
  desc->weight_base = words[10];
  desc->mask_base = words[11];
  desc->mask_ob_stride = words[12];
  desc->rowptr_base = words[13];
  desc->membrane_base = words[14];
  desc->membrane_ob_stride = words[15];
  desc->count_base = words[16];
  desc->next = words[17];
}

void esn_descriptor_pack(const esn_descriptor *desc, uint32_t *words) {
  memset(words, 0, ESN_DESC_WORDS * sizeof(uint32_t));
  words[0] = (desc->in_height & 0xFFu) | (desc->in_width & 0xFFu) << 8 |
             (desc->in_channels & 0x3FFu) << 16;
  words[1] = (desc->out_channels & 0x3FFu) | (desc->kernel & 0xFu) << 10 |
             (desc->stride & 0x3u) << 14 | (desc->pad & 0x7u) << 16 |
             (desc->timesteps & 0x3Fu) << 19;
  words[2] = (desc->in_code_width & 0xFu) | (desc->out_code_width & 0xFu) << 4 |
             (desc->leak & 0xFFu) << 8 | (desc->threshold & 0xFFFFu) << 16;
  words[3] = (desc->reset_subtract & 1u) | (desc->write_membranes & 1u) << 1 |
             (desc->classifier & 1u) << 2 | (desc->last & 1u) << 3;
  words[4] = desc->in_base;
  words[5] = desc->in_t_stride;
  words[6] = desc->in_ib_stride;
  words[7] = desc->out_base;
  words[8] = desc->out_t_stride;
  words[9] = desc->out_ob_stride;
  words[10] = desc->weight_base;
  words[11] = desc->mask_base;
  words[12] = desc->mask_ob_stride;
  words[13] = desc->rowptr_base;
  words[14] = desc->membrane_base;
  words[15] = desc->membrane_ob_stride;
  words[16] = desc->count_base;
  words[17] = desc->next;
}

uint32_t esn_out_size(uint32_t in_size, uint32_t kernel, uint32_t stride, uint32_t pad) {
  return ((in_size + 2u * pad - kernel) >> (stride - 1u)) + 1u;
}

uint32_t esn_packet_bound(uint32_t width, uint32_t code_width) {
  return 1u + ceil_div(16u * width * code_width, 128u);
}

uint32_t esn_packet_beats(uint32_t codewords, uint32_t code_width) {
  return 1u + ceil_div(codewords * code_width, 128u);
}

/* Several failures in one descriptor report the lowest code */
int esn_descriptor_check(const esn_descriptor *desc) {
  int kernel_ok = desc->kernel == 1 || desc->kernel == 3 || desc->kernel == 5 || desc->kernel == 7;
  if (desc->in_height < 1 || desc->in_height > 128 || desc->in_width < 1 || desc->in_width > 128 ||
      desc->in_channels < 1 || desc->in_channels > 512 || desc->out_channels < 1 ||
      desc->out_channels > 512 || !kernel_ok || desc->stride < 1 || desc->stride > 2 ||
      desc->pad > (desc->kernel - 1u) / 2u || desc->timesteps < 1 || desc->timesteps > 32 ||
      desc->in_code_width < 3 || desc->in_code_width > 8 || desc->out_code_width < 3 ||
      desc->out_code_width > 8 || desc->threshold < 1 || desc->threshold > 32767)
    return ESN_ERR_DESC_RANGE;

  if (desc->in_height + 2u * desc->pad < desc->kernel || desc->in_width + 2u * desc->pad < desc->kernel ||
      esn_out_size(desc->in_height, desc->kernel, desc->stride, desc->pad) > MAX_SIZE ||
      esn_out_size(desc->in_width, desc->kernel, desc->stride, desc->pad) > MAX_SIZE)
    return ESN_ERR_DESC_SHAPE;

  uint32_t addresses = desc->in_base | desc->in_t_stride | desc->in_ib_stride | desc->out_base |
                       desc->out_t_stride | desc->out_ob_stride | desc->weight_base |
                       desc->mask_base | desc->mask_ob_stride | desc->rowptr_base |
                       desc->membrane_base | desc->membrane_ob_stride | desc->count_base;
  if (!desc->last) addresses |= desc->next;
  if (addresses & 0xFu) return ESN_ERR_DESC_ALIGN;
  return ESN_ERR_NONE;
}

/* Gap code */

void esn_put_bits(uint8_t *data, uint32_t bit, uint32_t width, uint32_t value) {
  for (uint32_t index = 0; index < width; index++, bit++) {
    uint8_t mask = (uint8_t)(1u << (bit & 7u));
    if ((value >> index) & 1u)
      data[bit >> 3] |= mask;
    else
      data[bit >> 3] &= (uint8_t)~mask;
  }
}

uint32_t esn_get_bits(const uint8_t *data, uint32_t bit, uint32_t width) {
  uint32_t value = 0;
  for (uint32_t index = 0; index < width; index++, bit++)
    value |= (uint32_t)((data[bit >> 3] >> (bit & 7u)) & 1u) << index;
  return value;
}

/* Returns the codeword count, which may exceed capacity (extra codewords are not stored) */
uint32_t esn_encode_channel(const uint32_t *columns, uint32_t spikes, uint32_t code_width,
                            uint32_t *codewords, uint32_t capacity) {
  uint32_t ext = (1u << code_width) - 1u;
  uint32_t count = 0, position = 0;
  for (uint32_t index = 0; index < spikes; index++) {
    uint32_t gap = columns[index] - position;
    for (; gap >= ext; gap -= ext, count++)
      if (count < capacity) codewords[count] = ext;
    if (count < capacity) codewords[count] = gap;
    count++;
    position = columns[index] + 1u;
  }
  return count;
}

/* Returns 1 when a spike lands at or past the width, which drops it and the rest of the channel */
int esn_decode_channel(const uint32_t *codewords, uint32_t count, uint32_t code_width,
                       uint32_t width, uint64_t *row_bits) {
  uint32_t ext = (1u << code_width) - 1u;
  uint32_t position = 0;
  for (uint32_t index = 0; index < count; index++) {
    if (codewords[index] == ext) {
      position += ext;
      continue;
    }
    uint32_t column = position + codewords[index];
    if (column >= width) return 1;
    row_bits[column >> 6] |= 1ull << (column & 63u);
    position = column + 1u;
  }
  return 0;
}

/* Neuron */

int32_t esn_sat(int64_t value, uint32_t bits) {
  int64_t high = ((int64_t)1 << (bits - 1u)) - 1;
  int64_t low = -high - 1;
  return (int32_t)(value > high ? high : value < low ? low : value);
}

static int32_t lif_decay(int32_t v0, uint32_t leak) {
  int32_t product = v0 * (int32_t)leak;
  return product >= 0 ? product >> 8 : -((-product + 255) >> 8);
}

int32_t esn_lif_step(int32_t v0, int32_t current, uint32_t leak, int32_t threshold,
                     int reset_subtract, int *spike) {
  int32_t v = esn_sat((int64_t)lif_decay(v0, leak) + esn_sat(current, 16), 16);
  *spike = v >= threshold;
  if (*spike) v = reset_subtract ? v - threshold : 0;
  return v;
}

uint32_t esn_lif_saturation(int32_t v0, int32_t current, uint32_t leak) {
  int64_t decayed = lif_decay(v0, leak);
  int64_t sum = decayed + esn_sat(current, 16);
  uint32_t kinds = 0;
  if (current > 32767) kinds |= 1u << ESN_SAT_CURRENT_HIGH;
  if (current < -32768) kinds |= 1u << ESN_SAT_CURRENT_LOW;
  if (sum > 32767) kinds |= 1u << ESN_SAT_MEMBRANE_HIGH;
  if (sum < -32768) kinds |= 1u << ESN_SAT_MEMBRANE_LOW;
  if (esn_sat(sum, 16) != esn_sat(decayed + current, 16)) kinds |= 1u << ESN_SAT_CURRENT_DECIDES;
  return kinds;
}

/* Per-layer state */

typedef struct {
  uint32_t columns;
  uint32_t channel[8];
  int8_t weight[8][LANES];
} weight_block;

typedef struct {
  esn_image *image;
  const esn_model_options *options;
  int layer;
  int faulted;
  esn_descriptor desc;

  uint32_t out_height, out_width;
  uint32_t in_blocks, out_blocks;
  uint32_t in_dir_beats, in_packet_bound, in_region_beats;
  uint32_t out_dir_beats, out_packet_bound;
  uint32_t kernel_area;

  uint32_t **rowptr;
  uint32_t **entry_column;
  uint16_t **entry_lanes;
  int32_t **position;
  int32_t **membrane;
  weight_block *weights;
  uint64_t *out_bits;
  uint64_t *class_counts;

  uint64_t window[LANES][MAX_SIZE][2];
  uint8_t residual[LANES][MAX_SIZE];
  int32_t psum[PASS_BLOCKS][TILE_ROWS][MAX_SIZE][LANES];

  uint64_t events, adds;
  uint64_t saturated[ESN_SAT_KINDS];
  uint32_t malformed_rows;
  int stream_err;
} layer_state;

static void access_beat(layer_state *state, int kind, uint32_t addr, int is_write) {
  const esn_model_options *options = state->options;
  addr &= ~(BEAT - 1u);
  if (options->hook) options->hook(options->hook_context, state->layer, kind, addr, is_write);
  if (options->fault && options->fault->active && options->fault->addr == addr &&
      options->fault->is_write == is_write)
    state->faulted = 1;
}

static uint16_t lane_mask(const layer_state *state, uint32_t block) {
  uint32_t valid = state->desc.out_channels - block * LANES;
  return valid >= LANES ? 0xFFFFu : (uint16_t)((1u << valid) - 1u);
}

static uint32_t rowptr_addr(const layer_state *state, uint32_t block, uint32_t row) {
  return state->desc.rowptr_base + block * 16u * ceil_div(state->out_height + 1u, 4u) + 4u * row;
}

static uint32_t mask_addr(const layer_state *state, uint32_t block, uint32_t ordinal) {
  return state->desc.mask_base + block * state->desc.mask_ob_stride + 4u * ordinal;
}

static uint32_t weight_addr(const layer_state *state, uint32_t out_block, uint32_t in_block,
                            uint32_t kernel_pos) {
  return state->desc.weight_base +
         ((out_block * state->in_blocks + in_block) * state->kernel_area + kernel_pos) *
             ESN_WEIGHT_BLOCK_BYTES;
}

static uint64_t *out_row_bits(layer_state *state, uint32_t t, uint32_t block, uint32_t row,
                              uint32_t lane) {
  size_t index = (((size_t)t * state->out_blocks + block) * state->out_height + row) * LANES + lane;
  return &state->out_bits[index * 2u];
}

static void layer_free(layer_state *state) {
  for (uint32_t block = 0; block < state->out_blocks; block++) {
    if (state->rowptr) free(state->rowptr[block]);
    if (state->entry_column) free(state->entry_column[block]);
    if (state->entry_lanes) free(state->entry_lanes[block]);
    if (state->position) free(state->position[block]);
    if (state->membrane) free(state->membrane[block]);
  }
  free(state->rowptr);
  free(state->entry_column);
  free(state->entry_lanes);
  free(state->position);
  free(state->membrane);
  free(state->weights);
  free(state->out_bits);
  free(state->class_counts);
}

/* Mask tables, read as the table says without trusting it */
static int load_tables(layer_state *state) {
  int bad = 0;
  state->rowptr = (uint32_t **)calloc(state->out_blocks, sizeof(uint32_t *));
  for (uint32_t block = 0; block < state->out_blocks; block++) {
    uint32_t *table = (uint32_t *)malloc((state->out_height + 1u) * sizeof(uint32_t));
    state->rowptr[block] = table;
    for (uint32_t row = 0; row <= state->out_height; row++) {
      access_beat(state, ESN_ACCESS_ROWPTR, rowptr_addr(state, block, row), 0);
      table[row] = esn_image_read32(state->image, rowptr_addr(state, block, row));
      if (table[row] >= TABLE_ENTRY_LIMIT ||
          (row > 0 && (table[row] < table[row - 1] || table[row] - table[row - 1] > state->out_width)))
        bad = 1;
    }
  }
  if (bad) return ESN_ERR_MASK_TABLE;

  state->entry_column = (uint32_t **)calloc(state->out_blocks, sizeof(uint32_t *));
  state->entry_lanes = (uint16_t **)calloc(state->out_blocks, sizeof(uint16_t *));
  state->position = (int32_t **)calloc(state->out_blocks, sizeof(int32_t *));
  state->membrane = (int32_t **)calloc(state->out_blocks, sizeof(int32_t *));
  for (uint32_t block = 0; block < state->out_blocks; block++) {
    const uint32_t *table = state->rowptr[block];
    uint32_t entries = table[state->out_height] - table[0];
    size_t positions = (size_t)state->out_height * state->out_width;
    state->entry_column[block] = (uint32_t *)calloc(entries + 1u, sizeof(uint32_t));
    state->entry_lanes[block] = (uint16_t *)calloc(entries + 1u, sizeof(uint16_t));
    state->membrane[block] = (int32_t *)calloc(((size_t)entries + 1u) * LANES, sizeof(int32_t));
    state->position[block] = (int32_t *)malloc(positions * sizeof(int32_t));
    for (size_t index = 0; index < positions; index++) state->position[block][index] = -1;
    for (uint32_t row = 0; row < state->out_height; row++) {
      for (uint32_t ordinal = table[row]; ordinal < table[row + 1]; ordinal++) {
        uint32_t entry = esn_image_read32(state->image, mask_addr(state, block, ordinal));
        uint32_t column = entry & 0x7Fu;
        state->entry_column[block][ordinal - table[0]] = column;
        state->entry_lanes[block][ordinal - table[0]] = (uint16_t)(entry >> 16) & lane_mask(state, block);
        if (column < state->out_width)
          state->position[block][row * state->out_width + column] = (int32_t)(ordinal - table[0]);
      }
    }
  }
  return ESN_ERR_NONE;
}

static void load_weights(layer_state *state) {
  size_t blocks = (size_t)state->out_blocks * state->in_blocks * state->kernel_area;
  state->weights = (weight_block *)calloc(blocks, sizeof(weight_block));
  for (uint32_t out_block = 0; out_block < state->out_blocks; out_block++) {
    for (uint32_t in_block = 0; in_block < state->in_blocks; in_block++) {
      for (uint32_t kernel_pos = 0; kernel_pos < state->kernel_area; kernel_pos++) {
        weight_block *block =
            &state->weights[((size_t)out_block * state->in_blocks + in_block) * state->kernel_area +
                            kernel_pos];
        uint32_t base = weight_addr(state, out_block, in_block, kernel_pos);
        uint32_t header = esn_image_read32(state->image, base);
        for (uint32_t column = 0; column < 8u; column++) {
          uint32_t group = column >> 1;
          uint32_t field = (header >> (6u * group + 3u * (column & 1u))) & 7u;
          uint32_t channel = in_block * LANES + 4u * group + (field & 3u);
          if (!(field & 4u) || channel >= state->desc.in_channels) continue;
          block->channel[block->columns] = channel - in_block * LANES;
          esn_image_read(state->image, base + BEAT * (1u + column), block->weight[block->columns], LANES);
          block->columns++;
        }
      }
    }
  }
}

/* Decode rows first..last of one input region, checking each row as it is loaded */
static void load_window(layer_state *state, uint32_t t, uint32_t in_block, uint32_t first,
                        uint32_t last) {
  const esn_descriptor *desc = &state->desc;
  uint32_t region = desc->in_base + t * desc->in_t_stride + in_block * desc->in_ib_stride;
  uint32_t previous_end = 0;
  uint8_t data[2048];
  uint32_t codewords[MAX_SIZE];

  for (uint32_t row = first; row <= last; row++) {
    uint32_t slot = row - first;
    for (uint32_t channel = 0; channel < LANES; channel++) {
      state->window[channel][slot][0] = state->window[channel][slot][1] = 0;
      state->residual[channel][slot] = 0;
    }

    access_beat(state, ESN_ACCESS_INPUT, region + 4u * row, 0);
    uint32_t entry = esn_image_read32(state->image, region + 4u * row);
    uint32_t offset = entry & 0xFFFFFFu;
    uint32_t length = entry >> 24;
    int ok = length != 0 && length <= state->in_packet_bound && offset >= state->in_dir_beats &&
             offset + length <= state->in_region_beats && offset >= previous_end;

    uint8_t counts[LANES];
    uint32_t total = 0;
    uint32_t packet = region + offset * BEAT;
    if (ok) {
      previous_end = offset + length;
      access_beat(state, ESN_ACCESS_INPUT, packet, 0);
      esn_image_read(state->image, packet, counts, LANES);
      for (uint32_t channel = 0; channel < LANES; channel++) {
        if (counts[channel] > desc->in_width) ok = 0;
        total += counts[channel];
      }
      if (ok && esn_packet_beats(total, desc->in_code_width) > length) ok = 0;
    }
    if (!ok) {
      state->malformed_rows++;
      state->stream_err = 1;
      continue;
    }

    uint32_t data_beats = esn_packet_beats(total, desc->in_code_width) - 1u;
    for (uint32_t beat = 0; beat < data_beats; beat++)
      access_beat(state, ESN_ACCESS_INPUT, packet + BEAT * (1u + beat), 0);
    esn_image_read(state->image, packet + BEAT, data, data_beats * BEAT);

    uint32_t bit = 0;
    for (uint32_t channel = 0; channel < LANES; channel++) {
      for (uint32_t index = 0; index < counts[channel]; index++, bit += desc->in_code_width)
        codewords[index] = esn_get_bits(data, bit, desc->in_code_width);
      /* A residual past the row end is only seen by a decoder that reads this channel */
      state->residual[channel][slot] = (uint8_t)(esn_decode_channel(
          codewords, counts[channel], desc->in_code_width, desc->in_width, state->window[channel][slot]) != 0);
    }
  }
}

static uint32_t tile_end(const layer_state *state, uint32_t first_block, uint32_t blocks,
                         uint32_t start) {
  const esn_descriptor *desc = &state->desc;
  uint32_t end = start + 1u;
  while (end < state->out_height) {
    uint32_t grown = end + 1u;
    if (grown - start > TILE_ROWS) break;
    int fits = 1;
    for (uint32_t block = first_block; block < first_block + blocks; block++)
      if (state->rowptr[block][grown] - state->rowptr[block][start] > TILE_ENTRIES) fits = 0;
    int low = (int)(start * desc->stride) - (int)desc->pad;
    int high = (int)((grown - 1u) * desc->stride) - (int)desc->pad + (int)desc->kernel - 1;
    if (low < 0) low = 0;
    if (high > (int)desc->in_height - 1) high = (int)desc->in_height - 1;
    if ((uint32_t)(high - low + 1) * desc->in_width > WINDOW_POSITIONS) fits = 0;
    if (!fits) break;
    end = grown;
  }
  return end;
}

/* Events, adds and partial sums of one weight block on one tile row */
static void run_pair_row(layer_state *state, uint32_t slot_block, uint32_t block,
                         const weight_block *weights, uint32_t kernel_x, uint32_t row,
                         uint32_t tile_row, uint32_t window_row) {
  const esn_descriptor *desc = &state->desc;
  uint32_t shift = desc->stride - 1u;
  for (uint32_t column = 0; column < weights->columns; column++)
    if (state->residual[weights->channel[column]][window_row]) state->stream_err = 1;

  int lowest = (int)kernel_x - (int)desc->pad;
  int highest = (int)(state->out_width * desc->stride) - 1 + (int)kernel_x - (int)desc->pad;
  if (lowest < 0) lowest = 0;
  if (highest > (int)desc->in_width - 1) highest = (int)desc->in_width - 1;
  if (highest < lowest) return;

  uint64_t range[2] = {0, 0};
  for (int column = lowest; column <= highest; column++)
    if (!((column + (int)desc->pad - (int)kernel_x) & (int)shift)) range[column >> 6] |= 1ull << (column & 63);

  uint64_t any[2] = {0, 0};
  for (uint32_t column = 0; column < weights->columns; column++) {
    const uint64_t *bits = state->window[weights->channel[column]][window_row];
    any[0] |= bits[0] & range[0];
    any[1] |= bits[1] & range[1];
  }
  state->events += popcount128(any);

  const int32_t *position = &state->position[block][row * state->out_width];
  const uint16_t *lanes = state->entry_lanes[block];
  for (uint32_t column = 0; column < weights->columns; column++) {
    const uint64_t *bits = state->window[weights->channel[column]][window_row];
    for (uint32_t word = 0; word < 2u; word++) {
      uint64_t pending = bits[word] & range[word];
      while (pending) {
        uint32_t x = word * 64u + (uint32_t)__builtin_ctzll(pending);
        pending &= pending - 1u;
        uint32_t aligned = x + desc->pad - kernel_x;
        uint32_t out_x = aligned >> shift;
        if (position[out_x] >= 0)
          state->adds += (uint64_t)__builtin_popcount(lanes[position[out_x]]);
        int32_t *sum = state->psum[slot_block][tile_row][out_x];
        for (uint32_t lane = 0; lane < LANES; lane++) sum[lane] += weights->weight[column][lane];
      }
    }
  }
}

static void run_tile(layer_state *state, uint32_t first_block, uint32_t blocks, uint32_t start,
                     uint32_t end) {
  const esn_descriptor *desc = &state->desc;
  int low = (int)(start * desc->stride) - (int)desc->pad;
  int high = (int)((end - 1u) * desc->stride) - (int)desc->pad + (int)desc->kernel - 1;
  uint32_t first = low < 0 ? 0u : (uint32_t)low;
  uint32_t last = high > (int)desc->in_height - 1 ? desc->in_height - 1u : (uint32_t)high;

  int active[PASS_BLOCKS] = {0, 0, 0, 0};
  for (uint32_t slot = 0; slot < blocks; slot++) {
    const uint32_t *table = state->rowptr[first_block + slot];
    active[slot] = table[end] > table[start];
    for (uint32_t ordinal = table[start]; ordinal < table[end]; ordinal++)
      access_beat(state, ESN_ACCESS_MASK, mask_addr(state, first_block + slot, ordinal), 0);
  }

  for (uint32_t t = 0; t < desc->timesteps; t++) {
    for (uint32_t slot = 0; slot < blocks; slot++)
      memset(state->psum[slot], 0, (end - start) * sizeof state->psum[slot][0]);

    for (uint32_t in_block = 0; in_block < state->in_blocks; in_block++) {
      load_window(state, t, in_block, first, last);
      for (uint32_t slot = 0; slot < blocks; slot++) {
        if (!active[slot]) continue;
        uint32_t block = first_block + slot;
        for (uint32_t kernel_pos = 0; kernel_pos < state->kernel_area; kernel_pos++) {
          uint32_t kernel_y = kernel_pos / desc->kernel, kernel_x = kernel_pos % desc->kernel;
          const weight_block *weights =
              &state->weights[((size_t)block * state->in_blocks + in_block) * state->kernel_area +
                              kernel_pos];
          access_beat(state, ESN_ACCESS_WEIGHT, weight_addr(state, block, in_block, kernel_pos), 0);
          if (!weights->columns) continue;
          for (uint32_t row = start; row < end; row++) {
            int y = (int)(row * desc->stride) - (int)desc->pad + (int)kernel_y;
            if (y < 0 || y >= (int)desc->in_height) continue;
            run_pair_row(state, slot, block, weights, kernel_x, row, row - start, (uint32_t)y - first);
          }
        }
      }
    }

    /* Both 24-bit partial sums saturate only past 2^23, which no legal layer reaches, so one
       exact sum saturated once stands in for the pair. */
    for (uint32_t slot = 0; slot < blocks; slot++) {
      uint32_t block = first_block + slot;
      const uint32_t *table = state->rowptr[block];
      for (uint32_t row = start; row < end; row++) {
        for (uint32_t ordinal = table[row]; ordinal < table[row + 1]; ordinal++) {
          uint32_t slot_entry = ordinal - table[0];
          uint32_t column = state->entry_column[block][slot_entry];
          uint16_t lanes = state->entry_lanes[block][slot_entry];
          for (uint32_t lane = 0; lane < LANES; lane++) {
            if (!((lanes >> lane) & 1u)) continue;
            int32_t current = column < state->out_width
                                  ? esn_sat(state->psum[slot][row - start][column][lane], 24)
                                  : 0;
            int32_t *membrane = &state->membrane[block][(size_t)slot_entry * LANES + lane];
            int32_t before = t ? *membrane : 0;
            uint32_t kinds = esn_lif_saturation(before, current, desc->leak);
            for (uint32_t kind = 0; kind < ESN_SAT_KINDS; kind++) state->saturated[kind] += (kinds >> kind) & 1u;
            int spike;
            *membrane = esn_lif_step(before, current, desc->leak, (int32_t)desc->threshold,
                                     (int)desc->reset_subtract, &spike);
            if (!spike || column >= state->out_width) continue;
            out_row_bits(state, t, block, row, lane)[column >> 6] |= 1ull << (column & 63u);
            state->class_counts[block * LANES + lane]++;
          }
        }
      }
    }
  }
}

/* Directory and packets of one spike region, returns the beats written from its start */
uint32_t esn_write_region(esn_image *image, uint32_t region, uint32_t height, uint32_t width,
                          uint32_t code_width, esn_row_bits row_bits, void *context) {
  uint32_t dir_beats = ceil_div(height, 4u);
  uint32_t offset = dir_beats;
  uint8_t directory[MAX_SIZE / 4u * BEAT];
  uint8_t packet[BEAT * 130];
  uint32_t columns[MAX_SIZE], codewords[MAX_SIZE];
  memset(directory, 0, sizeof directory);

  for (uint32_t row = 0; row < height; row++) {
    uint32_t bit = 0;
    memset(packet, 0, sizeof packet);
    for (uint32_t lane = 0; lane < LANES; lane++) {
      const uint64_t *bits = row_bits(context, row, lane);
      uint32_t spikes = 0;
      for (uint32_t column = 0; column < width; column++)
        if ((bits[column >> 6] >> (column & 63u)) & 1u) columns[spikes++] = column;
      uint32_t count = esn_encode_channel(columns, spikes, code_width, codewords, MAX_SIZE);
      packet[lane] = (uint8_t)count;
      for (uint32_t index = 0; index < count; index++, bit += code_width)
        esn_put_bits(packet + BEAT, bit, code_width, codewords[index]);
    }
    uint32_t length = 1u + ceil_div(bit, 128u);
    esn_image_write(image, region + offset * BEAT, packet, length * BEAT);
    uint32_t entry = offset | length << 24;
    directory[4u * row] = (uint8_t)entry;
    directory[4u * row + 1u] = (uint8_t)(entry >> 8);
    directory[4u * row + 2u] = (uint8_t)(entry >> 16);
    directory[4u * row + 3u] = (uint8_t)(entry >> 24);
    offset += length;
  }

  esn_image_write(image, region, directory, dir_beats * BEAT);
  return offset;
}

typedef struct {
  layer_state *state;
  uint32_t t;
  uint32_t block;
} output_region;

static const uint64_t *output_row_bits(void *context, uint32_t row, uint32_t lane) {
  output_region *output = (output_region *)context;
  return out_row_bits(output->state, output->t, output->block, row, lane);
}

static void write_outputs(layer_state *state, esn_area_list *written) {
  const esn_descriptor *desc = &state->desc;
  uint32_t region_bytes = (state->out_dir_beats + state->out_height * state->out_packet_bound) * BEAT;

  for (uint32_t t = 0; t < desc->timesteps; t++) {
    for (uint32_t block = 0; block < state->out_blocks; block++) {
      uint32_t region = desc->out_base + t * desc->out_t_stride + block * desc->out_ob_stride;
      output_region source = {state, t, block};
      esn_area_add(written, ESN_AREA_OUTPUT, state->layer, (int)t, (int)block, region, region_bytes,
                   state->out_height);
      uint32_t beats = esn_write_region(state->image, region, state->out_height, state->out_width,
                                        desc->out_code_width, output_row_bits, &source);
      for (uint32_t beat = 0; beat < beats; beat++)
        access_beat(state, ESN_ACCESS_OUTPUT, region + beat * BEAT, 1);
    }
  }

  if (desc->write_membranes) {
    for (uint32_t block = 0; block < state->out_blocks; block++) {
      const uint32_t *table = state->rowptr[block];
      uint32_t base = desc->membrane_base + block * desc->membrane_ob_stride;
      esn_area_add(written, ESN_AREA_MEMBRANE, state->layer, -1, (int)block, base + 32u * table[0],
                   32u * (table[state->out_height] - table[0]), table[0]);
      for (uint32_t ordinal = table[0]; ordinal < table[state->out_height]; ordinal++) {
        uint8_t record[32];
        size_t slot_entry = ordinal - table[0];
        uint16_t lanes = state->entry_lanes[block][slot_entry];
        for (uint32_t lane = 0; lane < LANES; lane++) {
          int32_t value = ((lanes >> lane) & 1u) ? state->membrane[block][slot_entry * LANES + lane] : 0;
          record[2u * lane] = (uint8_t)value;
          record[2u * lane + 1u] = (uint8_t)((uint32_t)value >> 8);
        }
        esn_image_write(state->image, base + 32u * ordinal, record, 32);
        access_beat(state, ESN_ACCESS_MEMBRANE, base + 32u * ordinal, 1);
        access_beat(state, ESN_ACCESS_MEMBRANE, base + 32u * ordinal + BEAT, 1);
      }
    }
  }

  if (desc->classifier) {
    uint32_t channels = state->out_blocks * LANES;
    esn_area_add(written, ESN_AREA_COUNT, state->layer, -1, -1, desc->count_base, 4u * channels, 0);
    for (uint32_t channel = 0; channel < channels; channel++) {
      uint64_t count = state->class_counts[channel];
      esn_image_write32(state->image, desc->count_base + 4u * channel,
                        count > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)count);
    }
    for (uint32_t beat = 0; beat < channels / 4u; beat++)
      access_beat(state, ESN_ACCESS_COUNT, desc->count_base + beat * BEAT, 1);
  }
}

/* Areas a stopped layer may have written, left out of the comparison */
static void mark_undefined(layer_state *state, esn_area_list *written) {
  const esn_descriptor *desc = &state->desc;
  uint32_t region_bytes = (state->out_dir_beats + state->out_height * state->out_packet_bound) * BEAT;
  for (size_t index = 0; index < written->count; index++)
    if (written->items[index].layer == state->layer) written->items[index].undefined = 1;

  if (!written->count || written->items[written->count - 1u].layer != state->layer) {
    for (uint32_t t = 0; t < desc->timesteps; t++)
      for (uint32_t block = 0; block < state->out_blocks; block++)
        esn_area_add(written, ESN_AREA_OUTPUT, state->layer, (int)t, (int)block,
                     desc->out_base + t * desc->out_t_stride + block * desc->out_ob_stride,
                     region_bytes, state->out_height);
    if (desc->write_membranes) {
      for (uint32_t block = 0; block < state->out_blocks; block++) {
        uint32_t lowest = 0xFFFFFFFFu, highest = 0;
        for (uint32_t row = 0; row <= state->out_height; row++) {
          if (state->rowptr[block][row] < lowest) lowest = state->rowptr[block][row];
          if (state->rowptr[block][row] > highest) highest = state->rowptr[block][row];
        }
        uint32_t entries = highest - lowest > MAX_SIZE * MAX_SIZE ? MAX_SIZE * MAX_SIZE : highest - lowest;
        esn_area_add(written, ESN_AREA_MEMBRANE, state->layer, -1, (int)block,
                     desc->membrane_base + block * desc->membrane_ob_stride + 32u * lowest, 32u * entries, lowest);
      }
    }
    if (desc->classifier)
      esn_area_add(written, ESN_AREA_COUNT, state->layer, -1, -1, desc->count_base,
                   4u * state->out_blocks * LANES, 0);
    for (size_t index = 0; index < written->count; index++)
      if (written->items[index].layer == state->layer) written->items[index].undefined = 1;
  }
}

/* A layer whose every input row passes in a window of the whole map passes in any window */
static void scan_input(layer_state *state, int *clean, int *has_spikes) {
  const esn_descriptor *desc = &state->desc;
  uint32_t malformed = state->malformed_rows;
  int stream = state->stream_err;
  const esn_model_options *options = state->options;
  esn_model_options quiet = {NULL, NULL, NULL, 0};
  state->options = &quiet;
  state->stream_err = 0;
  *has_spikes = 0;
  for (uint32_t t = 0; t < desc->timesteps; t++) {
    for (uint32_t in_block = 0; in_block < state->in_blocks; in_block++) {
      load_window(state, t, in_block, 0, desc->in_height - 1u);
      for (uint32_t channel = 0; channel < LANES; channel++)
        for (uint32_t row = 0; row < desc->in_height; row++)
          if (state->window[channel][row][0] | state->window[channel][row][1]) *has_spikes = 1;
    }
  }
  *clean = state->malformed_rows == malformed && !state->stream_err;
  state->malformed_rows = malformed;
  state->stream_err = stream;
  state->options = options;
}

static void stop_chain(esn_model_result *result, int layer, uint32_t code, uint32_t addr) {
  result->err_code = code;
  result->err_addr = addr;
  result->stopped_layer = layer;
}

static void run_layer(layer_state *state, esn_model_result *result, uint32_t desc_addr) {
  const esn_descriptor *desc = &state->desc;
  state->out_height = esn_out_size(desc->in_height, desc->kernel, desc->stride, desc->pad);
  state->out_width = esn_out_size(desc->in_width, desc->kernel, desc->stride, desc->pad);
  state->in_blocks = ceil_div(desc->in_channels, LANES);
  state->out_blocks = ceil_div(desc->out_channels, LANES);
  state->in_dir_beats = ceil_div(desc->in_height, 4u);
  state->in_packet_bound = esn_packet_bound(desc->in_width, desc->in_code_width);
  state->in_region_beats = state->in_dir_beats + desc->in_height * state->in_packet_bound;
  state->out_dir_beats = ceil_div(state->out_height, 4u);
  state->out_packet_bound = esn_packet_bound(state->out_width, desc->out_code_width);
  state->kernel_area = desc->kernel * desc->kernel;

  if (load_tables(state) != ESN_ERR_NONE) {
    int clean, has_spikes;
    scan_input(state, &clean, &has_spikes);
    stop_chain(result, state->layer, ESN_ERR_MASK_TABLE, desc_addr);
    result->known_malformed = result->known_stream = clean;
    result->known_events = result->known_adds = clean && !has_spikes;
    mark_undefined(state, &result->written);
    return;
  }
  load_weights(state);
  state->out_bits = (uint64_t *)calloc((size_t)desc->timesteps * state->out_blocks * state->out_height * LANES * 2u,
                                       sizeof(uint64_t));
  state->class_counts = (uint64_t *)calloc((size_t)state->out_blocks * LANES, sizeof(uint64_t));

  for (uint32_t first_block = 0; first_block < state->out_blocks; first_block += PASS_BLOCKS) {
    uint32_t blocks = state->out_blocks - first_block;
    if (blocks > PASS_BLOCKS) blocks = PASS_BLOCKS;
    for (uint32_t start = 0; start < state->out_height;) {
      uint32_t end = tile_end(state, first_block, blocks, start);
      run_tile(state, first_block, blocks, start, end);
      start = end;
    }
  }
  write_outputs(state, &result->written);

  if (state->faulted) {
    const esn_fault *fault = state->options->fault;
    stop_chain(result, state->layer, fault->is_write ? ESN_ERR_AXI_WRITE : ESN_ERR_AXI_READ, 0);
    result->known_err_addr = 0;
    result->known_malformed = result->known_stream = !state->malformed_rows && !state->stream_err;
    result->known_events = !state->events;
    result->known_adds = !state->adds;
    mark_undefined(state, &result->written);
  }
}

const char *esn_access_name(int kind) {
  static const char *const names[ESN_ACCESS_KINDS] = {"desc",   "input",  "rowptr",   "mask",
                                                      "weight", "output", "membrane", "count"};
  return kind >= 0 && kind < ESN_ACCESS_KINDS ? names[kind] : "?";
}

int esn_model_run(esn_image *image, uint32_t chain_base, const esn_model_options *options,
                  esn_model_result *result) {
  esn_model_options defaults = {NULL, NULL, NULL, 0};
  if (!options) options = &defaults;
  uint32_t max_layers = options->max_layers ? options->max_layers : DEFAULT_MAX_LAYERS;

  memset(result, 0, sizeof *result);
  result->stopped_layer = -1;
  result->known_err_addr = result->known_malformed = result->known_stream = 1;
  result->known_events = result->known_adds = 1;
  if (options->fault && options->fault->active) result->fault_beat = options->fault->addr;

  layer_state *state = (layer_state *)malloc(sizeof(layer_state));
  uint32_t desc_addr = chain_base & ~(BEAT - 1u);
  for (int layer = 0;; layer++) {
    if ((uint32_t)layer >= max_layers) {
      result->runaway = 1;
      break;
    }
    memset(state, 0, sizeof *state);
    state->image = image;
    state->options = options;
    state->layer = layer;

    uint32_t words[ESN_DESC_WORDS];
    for (uint32_t beat = 0; beat < 5u; beat++) access_beat(state, ESN_ACCESS_DESC, desc_addr + beat * BEAT, 0);
    for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
      words[word] = esn_image_read32(image, desc_addr + 4u * word);
    if (state->faulted) {
      stop_chain(result, layer, ESN_ERR_AXI_READ, 0);
      result->known_err_addr = 0;
      break;
    }
    esn_descriptor_unpack(words, &state->desc);
    int code = esn_descriptor_check(&state->desc);
    if (code != ESN_ERR_NONE) {
      stop_chain(result, layer, (uint32_t)code, desc_addr);
      break;
    }

    run_layer(state, result, desc_addr);
    if ((uint32_t)layer < ESN_LAYER_LOG) {
      result->layer_events[layer] = state->events;
      result->layer_adds[layer] = state->adds;
      if (state->class_counts)
        for (uint32_t channel = 0; channel < state->out_blocks * LANES; channel++)
          result->layer_spikes[layer] += state->class_counts[channel];
    }
    result->malformed_rows += state->malformed_rows;
    result->stream_err |= state->stream_err;
    result->events += state->events;
    result->adds += state->adds;
    for (uint32_t kind = 0; kind < ESN_SAT_KINDS; kind++) result->saturated[kind] += state->saturated[kind];
    layer_free(state);
    if (result->stopped_layer >= 0) break;

    result->layers_done++;
    if (state->desc.last) break;
    desc_addr = state->desc.next;
  }
  free(state);
  return result->runaway ? -1 : 0;
}

void esn_model_result_free(esn_model_result *result) { esn_area_clear(&result->written); }
