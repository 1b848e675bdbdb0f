/* Hand-worked cases for the reference model, the generator and the DPI side */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "esn_model.h"

int esn_scenario_build(const char *spec, unsigned int seed);
unsigned int esn_scenario_chain_base(void);
unsigned int esn_scenario_fault_beat(void);
unsigned int esn_scenario_held_beat(void);
unsigned int esn_expect_reg(unsigned int offset, int *known);
int esn_scenario_check(void);
int esn_scenario_check_partial(unsigned int layers_done);
int esn_scenario_rebase(void);
void esn_mem_read_beat(unsigned int addr, uint32_t *data);
void esn_mem_write_beat(unsigned int addr, const uint32_t *data, unsigned int strb);
unsigned int esn_mem_resp(unsigned int addr, int is_write);
int esn_read_check(unsigned int addr, unsigned int beats);

static int failures;
static int checks;

#define CHECK(condition, ...)                   \
  do {                                          \
    checks++;                                   \
    if (!(condition)) {                         \
      failures++;                               \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                      \
      printf("\n");                             \
    }                                           \
  } while (0)

static int bit_set(const uint64_t *bits, uint32_t column) { return (int)((bits[column >> 6] >> (column & 63u)) & 1u); }

/* Gap code */

static void test_gap_code(void) {
  uint32_t columns[] = {2, 3, 12};
  uint32_t codes[32];
  uint32_t count = esn_encode_channel(columns, 3, 3, codes, 32);
  CHECK(count == 4 && codes[0] == 2 && codes[1] == 0 && codes[2] == 7 && codes[3] == 1,
        "w = 3 example coded %u words", count);

  uint64_t bits[2] = {0, 0};
  CHECK(!esn_decode_channel(codes, count, 3, 13, bits), "example decodes cleanly");
  CHECK(bits[0] == ((1ull << 2) | (1ull << 3) | (1ull << 12)) && !bits[1], "example columns 0x%llx",
        (unsigned long long)bits[0]);
  bits[0] = bits[1] = 0;
  CHECK(esn_decode_channel(codes, count, 3, 12, bits) == 1, "column 12 of a 12 wide row is malformed");
  CHECK(bits[0] == ((1ull << 2) | (1ull << 3)), "spikes before the bad column stay");

  /* EXT chain ending on the last column */
  uint32_t last[] = {14};
  count = esn_encode_channel(last, 1, 3, codes, 32);
  CHECK(count == 3 && codes[0] == 7 && codes[1] == 7 && codes[2] == 0, "column 14 coded as 7, 7, 0");
  bits[0] = bits[1] = 0;
  CHECK(!esn_decode_channel(codes, count, 3, 15, bits) && bits[0] == 1ull << 14, "column 14 of 15 decodes");
  uint32_t past[] = {7, 7, 1};
  bits[0] = bits[1] = 0;
  CHECK(esn_decode_channel(past, 3, 3, 15, bits) == 1 && !bits[0], "column 15 of 15 is malformed");
  uint32_t trailing[] = {2, 7, 7, 7};
  bits[0] = bits[1] = 0;
  CHECK(!esn_decode_channel(trailing, 4, 3, 8, bits) && bits[0] == 1ull << 2, "EXT past the row end is legal");
  uint32_t drop[] = {1, 9, 0, 0};
  bits[0] = bits[1] = 0;
  CHECK(esn_decode_channel(drop, 4, 4, 8, bits) == 1 && bits[0] == 1ull << 1,
        "codewords after a bad column are dropped");

  uint32_t far[] = {127};
  count = esn_encode_channel(far, 1, 4, codes, 32);
  CHECK(count == 9 && codes[7] == 15 && codes[8] == 7, "column 127 with w = 4 is 8 EXT and 7");
  bits[0] = bits[1] = 0;
  CHECK(!esn_decode_channel(codes, count, 4, 128, bits) && bit_set(bits, 127) && !bits[0], "column 127 decodes");
  count = esn_encode_channel(far, 1, 8, codes, 32);
  CHECK(count == 1 && codes[0] == 127, "column 127 with w = 8 is one codeword");

  uint8_t data[4] = {0, 0, 0, 0};
  esn_put_bits(data, 6, 5, 0x1B);
  CHECK(data[0] == 0xC0 && data[1] == 0x06 && esn_get_bits(data, 6, 5) == 0x1B, "bit string across bytes");
}

/* Neuron */

static void test_neuron(void) {
  int spike;
  CHECK(esn_lif_step(-1, 0, 255, 1, 1, &spike) == -1 && !spike, "-1 * 255 / 256 floors to -1");
  CHECK(esn_lif_step(-3, 0, 128, 1, 1, &spike) == -2, "-1.5 floors to -2");
  CHECK(esn_lif_step(-32768, 0, 255, 1, 1, &spike) == -32640, "most negative membrane decays to -32640");
  CHECK(esn_lif_step(32767, 0, 255, 32767, 1, &spike) == 32639 && !spike, "largest membrane decays to 32639");
  CHECK(esn_lif_step(1234, 0, 0, 1, 1, &spike) == 0 && !spike, "leak 0 clears the membrane");
  CHECK(esn_lif_step(-32768, -40000, 255, 1, 1, &spike) == -32768 && !spike, "negative saturation");
  CHECK(esn_lif_step(32767, 100000, 255, 32767, 1, &spike) == 0 && spike, "saturated membrane fires at 32767");
  CHECK(esn_lif_step(32767, 100000, 255, 32767, 0, &spike) == 0 && spike, "reset to zero");
  CHECK(esn_lif_step(0, 10, 200, 10, 1, &spike) == 0 && spike, "v equal to the threshold fires");
  CHECK(esn_lif_step(0, 9, 200, 10, 1, &spike) == 9 && !spike, "one below the threshold holds");
  CHECK(esn_lif_step(0, 25, 200, 10, 1, &spike) == 15 && spike, "subtract leaves the excess");
  CHECK(esn_lif_step(0, 25, 200, 10, 0, &spike) == 0 && spike, "zero reset drops the excess");
  CHECK(esn_lif_step(100, -5, 0, 10, 1, &spike) == -5 && !spike, "negative current");
  CHECK(esn_lif_step(-32768, 40000, 255, 30000, 1, &spike) == 127 && !spike,
        "the current is clamped before the decayed membrane is added");
  CHECK(esn_lif_step(32767, -40000, 255, 100, 1, &spike) == -129 && !spike,
        "a negative current is clamped before the add");
  CHECK(esn_lif_step(20000, 20000, 255, 32767, 1, &spike) == 0 && spike, "membrane plus current saturates and fires");
  CHECK(esn_lif_step(20000, 20000, 255, 10000, 1, &spike) == 22767 && spike, "subtract from the saturated membrane");
  CHECK(esn_lif_saturation(0, 32767, 255) == 0 && esn_lif_saturation(0, -32768, 255) == 0,
        "the range ends do not saturate");
  CHECK(esn_lif_saturation(0, 32768, 255) == (1u << ESN_SAT_CURRENT_HIGH), "current above the range");
  CHECK(esn_lif_saturation(0, -32769, 255) == (1u << ESN_SAT_CURRENT_LOW), "current below the range");
  CHECK(esn_lif_saturation(1, 32767, 255) == 0, "1 * 255 / 256 floors to 0 and does not saturate");
  CHECK(esn_lif_saturation(2, 32767, 255) == (1u << ESN_SAT_MEMBRANE_HIGH), "membrane plus current above");
  CHECK(esn_lif_saturation(-1, -32768, 255) == (1u << ESN_SAT_MEMBRANE_LOW), "membrane plus current below");
  CHECK(esn_lif_saturation(100, 40000, 255) == (1u << ESN_SAT_CURRENT_HIGH | 1u << ESN_SAT_MEMBRANE_HIGH),
        "both above, the clamp does not change the membrane");
  CHECK(esn_lif_saturation(-32768, 40000, 255) == (1u << ESN_SAT_CURRENT_HIGH | 1u << ESN_SAT_CURRENT_DECIDES),
        "clamp changing the membrane");
  CHECK(esn_lif_saturation(-100, 32800, 255) == (1u << ESN_SAT_CURRENT_HIGH | 1u << ESN_SAT_CURRENT_DECIDES),
        "a clamp by 33 against a membrane of -100 changes it");
  CHECK(esn_lif_saturation(-100, 32700, 0) == 0, "leak 0 drops the membrane");
  CHECK(esn_sat(1 << 23, 24) == (1 << 23) - 1 && esn_sat(-(1 << 23) - 5, 24) == -(1 << 23), "24-bit saturation");
}

/* Hand-built layers */

typedef struct {
  esn_image *image;
  esn_descriptor desc;
  uint32_t desc_addr;
} hand_layer;

static void hand_descriptor(hand_layer *layer) {
  uint32_t words[ESN_DESC_WORDS];
  esn_descriptor_pack(&layer->desc, words);
  for (uint32_t word = 0; word < ESN_DESC_WORDS; word++)
    esn_image_write32(layer->image, layer->desc_addr + 4u * word, words[word]);
}

static void hand_init(hand_layer *layer) {
  memset(layer, 0, sizeof *layer);
  layer->image = esn_image_new();
  layer->desc_addr = 0x1000;
  esn_descriptor *desc = &layer->desc;
  desc->in_base = 0x2000;
  desc->in_t_stride = 0x400;
  desc->in_ib_stride = 0x4000;
  desc->out_base = 0x10000;
  desc->out_t_stride = 0x1000;
  desc->out_ob_stride = 0x8000;
  desc->weight_base = 0x20000;
  desc->mask_base = 0x30000;
  desc->mask_ob_stride = 0x1000;
  desc->rowptr_base = 0x38000;
  desc->membrane_base = 0x40000;
  desc->membrane_ob_stride = 0x4000;
  desc->count_base = 0x50000;
  desc->last = 1;
}

static uint32_t region_entry(const esn_image *image, uint32_t region, uint32_t row) {
  return esn_image_read32(image, region + 4u * row);
}

static int16_t membrane_at(const esn_image *image, uint32_t base, uint32_t ordinal, uint32_t lane) {
  return (int16_t)(esn_image_read8(image, base + 32u * ordinal + 2u * lane) |
                   esn_image_read8(image, base + 32u * ordinal + 2u * lane + 1u) << 8);
}

/* One-channel 1x4 map with k = 1, spikes at 0 and 2 then at 2, weight 8, leak 1/2, threshold 10.
   The row pointer table may start past ordinal 0, which moves the membranes. */
static void test_pointwise(uint32_t first) {
  hand_layer layer;
  hand_init(&layer);
  esn_descriptor *desc = &layer.desc;
  desc->in_height = 1;
  desc->in_width = 4;
  desc->in_channels = 1;
  desc->out_channels = 1;
  desc->kernel = 1;
  desc->stride = 1;
  desc->timesteps = 2;
  desc->in_code_width = 3;
  desc->out_code_width = 3;
  desc->leak = 128;
  desc->threshold = 10;
  desc->reset_subtract = 1;
  desc->write_membranes = 1;
  desc->classifier = 1;
  hand_descriptor(&layer);

  uint8_t beat[16];
  memset(beat, 0, 16);
  esn_image_write32(layer.image, 0x2000, 1u | 2u << 24);
  beat[0] = 2;
  esn_image_write(layer.image, 0x2010, beat, 16);
  memset(beat, 0, 16);
  beat[0] = 0x08;
  esn_image_write(layer.image, 0x2020, beat, 16);
  esn_image_write32(layer.image, 0x2400, 1u | 2u << 24);
  memset(beat, 0, 16);
  beat[0] = 1;
  esn_image_write(layer.image, 0x2410, beat, 16);
  memset(beat, 0, 16);
  beat[0] = 0x02;
  esn_image_write(layer.image, 0x2420, beat, 16);

  /* Column 1 points at channel 1, which is past C_in and so absent */
  esn_image_write32(layer.image, 0x20000, 0x2Cu);
  memset(beat, 0x55, 16);
  beat[0] = 8;
  esn_image_write(layer.image, 0x20010, beat, 16);
  memset(beat, 100, 16);
  esn_image_write(layer.image, 0x20020, beat, 16);

  for (uint32_t column = 0; column < 4; column++)
    esn_image_write32(layer.image, 0x30000 + 4u * (first + column), column | (column == 2 ? 0xFFFFu : 1u) << 16);
  esn_image_write32(layer.image, 0x38000, first);
  esn_image_write32(layer.image, 0x38004, first + 4u);

  esn_model_result result;
  esn_model_run(layer.image, layer.desc_addr, NULL, &result);
  CHECK(result.err_code == 0 && result.layers_done == 1, "pointwise layer ends with code %u", result.err_code);
  CHECK(result.events == 3 && result.adds == 3, "pointwise events %llu adds %llu",
        (unsigned long long)result.events, (unsigned long long)result.adds);
  CHECK(result.malformed_rows == 0 && !result.stream_err, "pointwise input is clean");
  CHECK(region_entry(layer.image, 0x10000, 0) == (1u | 1u << 24), "t 0 row is one empty header beat");
  CHECK(region_entry(layer.image, 0x10000, 1) == 0 && region_entry(layer.image, 0x10000, 3) == 0,
        "unused directory entries are zero");
  CHECK(esn_image_read8(layer.image, 0x10010) == 0, "t 0 header counts zero");
  CHECK(region_entry(layer.image, 0x11000, 0) == (1u | 2u << 24), "t 1 row has one data beat");
  CHECK(esn_image_read8(layer.image, 0x11010) == 1 && esn_image_read8(layer.image, 0x11020) == 2,
        "t 1 spike at column 2 coded as 2");
  CHECK(membrane_at(layer.image, 0x40000, first, 0) == 4 && membrane_at(layer.image, 0x40000, first + 1u, 0) == 0 &&
            membrane_at(layer.image, 0x40000, first + 2u, 0) == 2 &&
            membrane_at(layer.image, 0x40000, first + 3u, 0) == 0,
        "membranes 4, 0, 2, 0 from ordinal %u", first);
  CHECK(membrane_at(layer.image, 0x40000, first + 2u, 5) == 0, "lanes past C_out are written as zero");
  CHECK(esn_image_read32(layer.image, 0x50000) == 1 && esn_image_read32(layer.image, 0x5003C) == 0,
        "class count of channel 0 is one");
  esn_model_result_free(&result);
  esn_image_free(layer.image);
}

/* One spike at column 1 of a 1x4 map with k = 3, s = 2, p = 1. The odd alignment (kx = 1) is no event. */
static void test_stride_two(void) {
  hand_layer layer;
  hand_init(&layer);
  esn_descriptor *desc = &layer.desc;
  desc->in_height = 1;
  desc->in_width = 4;
  desc->in_channels = 1;
  desc->out_channels = 1;
  desc->kernel = 3;
  desc->stride = 2;
  desc->pad = 1;
  desc->timesteps = 1;
  desc->in_code_width = 4;
  desc->out_code_width = 4;
  desc->leak = 0;
  desc->threshold = 1000;
  desc->write_membranes = 1;
  hand_descriptor(&layer);

  uint8_t beat[16];
  esn_image_write32(layer.image, 0x2000, 1u | 2u << 24);
  memset(beat, 0, 16);
  beat[0] = 1;
  esn_image_write(layer.image, 0x2010, beat, 16);
  memset(beat, 0, 16);
  beat[0] = 1;
  esn_image_write(layer.image, 0x2020, beat, 16);

  for (uint32_t kernel_pos = 0; kernel_pos < 9; kernel_pos++) {
    uint32_t block = 0x20000 + kernel_pos * ESN_WEIGHT_BLOCK_BYTES;
    esn_image_write32(layer.image, block, 0x4u);
    memset(beat, 0, 16);
    beat[0] = (uint8_t)(kernel_pos + 1u);
    esn_image_write(layer.image, block + 16u, beat, 16);
  }
  esn_image_write32(layer.image, 0x30000, 0u | 1u << 16);
  esn_image_write32(layer.image, 0x30004, 1u | 1u << 16);
  esn_image_write32(layer.image, 0x38000, 0);
  esn_image_write32(layer.image, 0x38004, 2);

  esn_model_result result;
  esn_model_run(layer.image, layer.desc_addr, NULL, &result);
  CHECK(result.events == 2 && result.adds == 2, "stride 2 events %llu adds %llu", (unsigned long long)result.events,
        (unsigned long long)result.adds);
  CHECK(membrane_at(layer.image, 0x40000, 0, 0) == 6 && membrane_at(layer.image, 0x40000, 1, 0) == 4,
        "stride 2 currents %d and %d", membrane_at(layer.image, 0x40000, 0, 0),
        membrane_at(layer.image, 0x40000, 1, 0));
  esn_model_result_free(&result);
  esn_image_free(layer.image);
}

/* Four rows of 128 fully retained positions tile as rows {0, 1} and {2, 3}. A row pointed at its
   predecessor's packet fails only when the predecessor is in the same window. */
static void window_case(uint32_t corrupt_row, uint32_t *malformed, uint64_t *events, uint32_t *row2_column) {
  hand_layer layer;
  hand_init(&layer);
  esn_descriptor *desc = &layer.desc;
  desc->in_height = 4;
  desc->in_width = 128;
  desc->in_channels = 16;
  desc->out_channels = 16;
  desc->kernel = 1;
  desc->stride = 1;
  desc->timesteps = 2;
  desc->in_code_width = 8;
  desc->out_code_width = 8;
  desc->leak = 0;
  desc->threshold = 1;
  hand_descriptor(&layer);

  uint8_t beat[16];
  for (uint32_t t = 0; t < 2; t++) {
    uint32_t region = 0x2000 + t * 0x400;
    uint32_t offsets[4];
    for (uint32_t row = 0; row < 4; row++) {
      offsets[row] = 1u + 2u * row;
      memset(beat, 0, 16);
      beat[0] = 1;
      esn_image_write(layer.image, region + offsets[row] * 16u, beat, 16);
      memset(beat, 0, 16);
      beat[0] = (uint8_t)row;
      esn_image_write(layer.image, region + offsets[row] * 16u + 16u, beat, 16);
    }
    for (uint32_t row = 0; row < 4; row++) {
      uint32_t offset = row == corrupt_row ? offsets[row - 1u] : offsets[row];
      esn_image_write32(layer.image, region + 4u * row, offset | 2u << 24);
    }
  }
  esn_image_write32(layer.image, 0x20000, 0x4u);
  memset(beat, 1, 16);
  esn_image_write(layer.image, 0x20010, beat, 16);
  for (uint32_t row = 0; row < 4; row++) {
    for (uint32_t column = 0; column < 128; column++)
      esn_image_write32(layer.image, 0x30000 + 4u * (row * 128u + column), column | row << 7 | 0xFFFFu << 16);
    esn_image_write32(layer.image, 0x38000 + 4u * row, row * 128u);
  }
  esn_image_write32(layer.image, 0x38010, 512);

  esn_model_result result;
  esn_model_run(layer.image, layer.desc_addr, NULL, &result);
  *malformed = result.malformed_rows;
  *events = result.events;
  *row2_column = 0xFFFF;
  uint32_t entry = region_entry(layer.image, 0x10000, 2);
  uint32_t packet = 0x10000 + (entry & 0xFFFFFFu) * 16u;
  if (esn_image_read8(layer.image, packet) == 1) *row2_column = esn_image_read8(layer.image, packet + 16u);
  CHECK(result.adds == *events * 16u, "every event adds 16 lanes");
  esn_model_result_free(&result);
  esn_image_free(layer.image);
}

static void test_windows(void) {
  uint32_t malformed, column;
  uint64_t events;
  window_case(2, &malformed, &events, &column);
  CHECK(malformed == 0 && events == 8 && column == 1,
        "row 2 leads its window and reads row 1's packet: malformed %u events %llu column %u", malformed,
        (unsigned long long)events, column);
  window_case(1, &malformed, &events, &column);
  CHECK(malformed == 2 && events == 6 && column == 2,
        "row 1 overlaps row 0 in its window: malformed %u events %llu column %u", malformed,
        (unsigned long long)events, column);
}

/* An 8 x 16 map, one channel, k = 1 and every output retained, row y spiking at column y. Row 3's
   header has a count of 17 and its length of 3 also covers row 4's packet, which starts one beat
   after that header. Row 3 fails on its header but still ends the previous row at beat 11, so row
   4 (offset 9) fails too and row 5 (offset 11) passes. */
static void test_count_overlap(void) {
  hand_layer layer;
  hand_init(&layer);
  esn_descriptor *desc = &layer.desc;
  desc->in_height = 8;
  desc->in_width = 16;
  desc->in_channels = 1;
  desc->out_channels = 1;
  desc->kernel = 1;
  desc->stride = 1;
  desc->timesteps = 1;
  desc->in_code_width = 4;
  desc->out_code_width = 4;
  desc->leak = 0;
  desc->threshold = 1;
  desc->reset_subtract = 1;
  desc->write_membranes = 1;
  desc->classifier = 1;
  hand_descriptor(&layer);

  /* Packets */
  static const uint32_t offsets[8] = {2, 4, 6, 8, 9, 11, 13, 15};
  static const uint32_t lengths[8] = {2, 2, 2, 3, 2, 2, 2, 2};
  uint8_t beat[16];
  for (uint32_t row = 0; row < 8; row++) {
    uint32_t packet = 0x2000 + offsets[row] * 16u;
    memset(beat, 0, 16);
    beat[0] = row == 3 ? 17 : 1;
    esn_image_write(layer.image, packet, beat, 16);
    esn_image_write32(layer.image, 0x2000 + 4u * row, offsets[row] | lengths[row] << 24);
    if (row == 3) continue;
    memset(beat, 0, 16);
    beat[0] = (uint8_t)row;
    esn_image_write(layer.image, packet + 16u, beat, 16);
  }

  /* Weight 1 on channel 0, and all 128 positions retained */
  esn_image_write32(layer.image, 0x20000, 0x4u);
  memset(beat, 0, 16);
  beat[0] = 1;
  esn_image_write(layer.image, 0x20010, beat, 16);
  for (uint32_t row = 0; row < 8; row++) {
    for (uint32_t column = 0; column < 16; column++)
      esn_image_write32(layer.image, 0x30000 + 4u * (row * 16u + column), column | row << 7 | 1u << 16);
    esn_image_write32(layer.image, 0x38000 + 4u * row, row * 16u);
  }
  esn_image_write32(layer.image, 0x38020, 128);

  esn_model_result result;
  esn_model_run(layer.image, layer.desc_addr, NULL, &result);
  CHECK(result.err_code == 0 && result.layers_done == 1, "count overlap layer ends with code %u", result.err_code);
  CHECK(result.malformed_rows == 2 && result.stream_err, "rows 3 and 4 fail: malformed %u stream %d",
        result.malformed_rows, result.stream_err);
  CHECK(result.events == 6 && result.adds == 6, "six spikes pass: events %llu adds %llu",
        (unsigned long long)result.events, (unsigned long long)result.adds);

  /* Output rows 3 and 4 empty, the others one spike at column y */
  uint32_t offset = 2;
  for (uint32_t row = 0; row < 8; row++) {
    int empty = row == 3 || row == 4;
    uint32_t length = empty ? 1u : 2u;
    uint32_t packet = 0x10000 + offset * 16u;
    CHECK(region_entry(layer.image, 0x10000, row) == (offset | length << 24), "output row %u entry 0x%08x", row,
          region_entry(layer.image, 0x10000, row));
    CHECK(esn_image_read8(layer.image, packet) == (empty ? 0 : 1), "output row %u count %u", row,
          esn_image_read8(layer.image, packet));
    if (!empty)
      CHECK((esn_image_read8(layer.image, packet + 16u) & 0xFu) == row, "output row %u spike at column %u", row,
            esn_image_read8(layer.image, packet + 16u) & 0xFu);
    offset += length;
  }
  CHECK(esn_image_read32(layer.image, 0x50000) == 6, "class count %u", esn_image_read32(layer.image, 0x50000));
  esn_model_result_free(&result);
  esn_image_free(layer.image);
}

/* Descriptor checks */

static void test_descriptor(void) {
  hand_layer layer;
  hand_init(&layer);
  esn_descriptor good = layer.desc;
  good.in_height = good.in_width = 8;
  good.in_channels = good.out_channels = 16;
  good.kernel = 3;
  good.stride = 1;
  good.pad = 1;
  good.timesteps = 1;
  good.in_code_width = good.out_code_width = 4;
  good.threshold = 1;
  CHECK(esn_descriptor_check(&good) == 0, "legal descriptor passes");

  esn_descriptor bad = good;
  bad.kernel = 2;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_RANGE, "kernel 2 is out of range");
  bad = good;
  bad.pad = 2;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_RANGE, "pad above (k - 1) / 2");
  bad = good;
  bad.threshold = 32768;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_RANGE, "threshold 32768");
  bad = good;
  bad.timesteps = 33;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_RANGE, "33 timesteps");
  bad = good;
  bad.in_height = 2;
  bad.pad = 0;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_SHAPE, "H_in + 2p below k");
  bad = good;
  bad.membrane_ob_stride = 8;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_ALIGN, "misaligned stride");
  bad = good;
  bad.next = 4;
  CHECK(esn_descriptor_check(&bad) == 0, "next is ignored on the last layer");
  bad.last = 0;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_ALIGN, "misaligned next");
  bad.kernel = 4;
  CHECK(esn_descriptor_check(&bad) == ESN_ERR_DESC_RANGE, "the lowest code wins");

  layer.desc = bad;
  hand_descriptor(&layer);
  esn_model_result result;
  esn_model_run(layer.image, layer.desc_addr, NULL, &result);
  CHECK(result.err_code == ESN_ERR_DESC_RANGE && result.err_addr == layer.desc_addr && result.layers_done == 0,
        "bad descriptor stops the chain at its address");
  esn_model_result_free(&result);
  esn_image_free(layer.image);
}

/* Generator and model together */

static esn_model_result run_spec(const char *spec, uint32_t seed, int *status) {
  esn_image *image = esn_image_new();
  esn_scenario scenario;
  esn_model_result result;
  memset(&result, 0, sizeof result);
  *status = esn_scenario_generate(spec, seed, image, &scenario);
  if (!*status) esn_model_run(image, scenario.chain_base, NULL, &result);
  esn_scenario_free(&scenario);
  esn_image_free(image);
  return result;
}

static void test_generator(void) {
  static const char *const legal[] = {
      "",
      "h=9 w=33 cin=17 cout=33 k=5 s=2 p=2 t=3 wi=3 wo=8 extpad=0.5 edge=0.2 slack=0.5 wdensity=0.5 junk=1",
      "h=64 w=64 cin=32 cout=80 k=3 t=2 density=0.05 retain=0.2; cout=16 k=1; k=3 s=2 cls=1",
      "h=128 w=128 cin=16 cout=16 k=7 p=3 t=1 density=0.02 retain=0.01 pretain=0.2",
  };
  for (uint32_t index = 0; index < sizeof legal / sizeof legal[0]; index++) {
    for (uint32_t seed = 1; seed <= 3; seed++) {
      int status;
      esn_model_result result = run_spec(legal[index], seed, &status);
      CHECK(!status && result.err_code == 0 && result.malformed_rows == 0 && !result.stream_err,
            "legal spec %u seed %u: status %d code %u malformed %u stream %d", index, seed, status,
            result.err_code, result.malformed_rows, result.stream_err);
      esn_model_result_free(&result);
    }
  }

  static const char *const failing[] = {"len0", "lenbig", "offlow", "offend", "count", "short", "countspan"};
  for (uint32_t index = 0; index < sizeof failing / sizeof failing[0]; index++) {
    char spec[128];
    snprintf(spec, sizeof spec, "@malformed=%s:3 h=12 w=20 k=3 t=2 cin=20", failing[index]);
    int status;
    esn_model_result result = run_spec(spec, 7, &status);
    CHECK(!status && result.malformed_rows >= 3 && result.stream_err && result.err_code == 0,
          "%s rows counted %u times", failing[index], result.malformed_rows);
    esn_model_result_free(&result);
  }
  for (uint32_t seed = 1; seed <= 4; seed++) {
    int status;
    esn_model_result result = run_spec("@malformed=countspan h=8 w=16 cin=1 cout=1 k=1 t=1 retain=1", seed, &status);
    CHECK(!status && result.malformed_rows == 2 && result.stream_err && result.err_code == 0,
          "a countspan row and the row it covers fail once each in one window: seed %u malformed %u", seed,
          result.malformed_rows);
    esn_model_result_free(&result);
  }
  {
    int status;
    esn_model_result result = run_spec("@malformed=column:2 h=12 w=20", 7, &status);
    CHECK(!status && result.malformed_rows == 0 && result.stream_err, "a bad column is a stream error only");
    esn_model_result_free(&result);
  }

  static const struct {
    const char *kind;
    uint32_t code;
  } desc_cases[] = {{"height", 1}, {"width", 1},  {"cin", 1},    {"cout", 1},   {"kernel", 1},
                    {"stride", 1}, {"pad", 1},    {"timesteps", 1}, {"inw", 1}, {"outw", 1},
                    {"thresh", 1}, {"shape", 2},  {"align", 3}};
  for (uint32_t index = 0; index < sizeof desc_cases / sizeof desc_cases[0]; index++) {
    for (uint32_t seed = 1; seed <= 4; seed++) {
      char spec[128];
      snprintf(spec, sizeof spec, "@desc=%s:1 h=8 w=8 k=3; cout=16; cout=8", desc_cases[index].kind);
      int status;
      esn_model_result result = run_spec(spec, seed, &status);
      CHECK(!status && result.err_code == desc_cases[index].code && result.layers_done == 1,
            "@desc=%s seed %u gives code %u after %u layers", desc_cases[index].kind, seed, result.err_code,
            result.layers_done);
      esn_model_result_free(&result);
    }
  }
  {
    int status;
    esn_model_result result = run_spec("@desc=next:0 h=8 w=8; cout=8", 1, &status);
    CHECK(!status && result.err_code == 3 && result.layers_done == 0, "misaligned next stops layer 0");
    esn_model_result_free(&result);
    result = run_spec("@desc=next:1 h=8 w=8; cout=8", 1, &status);
    CHECK(!status && result.err_code == 0 && result.layers_done == 2, "next of the last layer is ignored");
    esn_model_result_free(&result);
  }
  {
    int status;
    esn_model_result result = run_spec("@desc=nopad h=1 w=1 k=7", 1, &status);
    CHECK(!status && result.err_code == 2 && result.layers_done == 0, "1 x 1 map, k = 7, pad 0 is a shape error");
    esn_model_result_free(&result);
    result = run_spec("h=1 w=1 k=7 t=3", 1, &status);
    CHECK(!status && result.err_code == 0 && result.layers_done == 1, "1 x 1 map, k = 7, pad 3 runs");
    esn_model_result_free(&result);
  }
  {
    int status;
    esn_model_result result = run_spec("h=8 w=8 t=3 density=0 later=0.5", 1, &status);
    CHECK(!status && result.events > 0, "later timesteps carry spikes");
    esn_model_result_free(&result);
    result = run_spec("h=8 w=8 t=3 density=0.5 later=0", 1, &status);
    esn_model_result first_only = result;
    result = run_spec("h=8 w=8 t=3 density=0.5", 1, &status);
    CHECK(!status && first_only.events > 0 && 2u * first_only.events < result.events,
          "later=0 leaves only the first timestep's spikes (%llu of %llu events)",
          (unsigned long long)first_only.events, (unsigned long long)result.events);
    esn_model_result_free(&first_only);
    esn_model_result_free(&result);
  }
  for (uint32_t seed = 1; seed <= 4; seed++) {
    int status;
    esn_model_result result = run_spec(seed & 1 ? "@masktable=decrease:1 h=10 w=10; cout=40" :
                                                  "@masktable=rowfull:1 h=10 w=10; cout=40", seed, &status);
    CHECK(!status && result.err_code == ESN_ERR_MASK_TABLE && result.layers_done == 1,
          "bad row pointer table seed %u gives code %u", seed, result.err_code);
    esn_model_result_free(&result);
  }

  {
    int status;
    esn_model_result result = run_spec("h=8 w=8 cout=32 pruned=0x3", 2, &status);
    CHECK(!status && result.events == 0 && result.adds == 0 && result.layer_spikes[0] == 0,
          "two pruned blocks of two make no pair: events %llu adds %llu", (unsigned long long)result.events,
          (unsigned long long)result.adds);
    esn_model_result_free(&result);
    result = run_spec("h=8 w=8 cout=32 pruned=0x1", 2, &status);
    CHECK(!status && result.adds > 0, "one pruned block of two leaves adds");
    esn_model_result_free(&result);
  }
  {
    esn_image *image = esn_image_new();
    esn_scenario scenario;
    int status = esn_scenario_generate("h=4 w=16 wi=4 cin=16 t=2 edge=1", 3, image, &scenario);
    CHECK(!status && scenario.input.rows_ext_to_last == 128 && scenario.input.spikes == 128,
          "edge spikes at column 15 end 15-column EXT runs: %u rows", scenario.input.rows_ext_to_last);
    esn_scenario_free(&scenario);
    esn_image_free(image);
    image = esn_image_new();
    status = esn_scenario_generate("h=4 w=5 wi=3 cin=16 t=2 density=0 extpad=1", 3, image, &scenario);
    CHECK(!status && scenario.input.rows_ext_over_width == 128 && scenario.input.rows_ext_past_end == 128 &&
              !scenario.input.rows_ext_to_last,
          "EXT runs on empty rows of width 5: %u longer than the row", scenario.input.rows_ext_over_width);
    esn_scenario_free(&scenario);
    esn_image_free(image);
  }

  static const char *const refused[] = {"h=8 w=8 cin=16; h=9", "k=4", "colour=1", "@err=read:sky:1"};
  for (uint32_t index = 0; index < sizeof refused / sizeof refused[0]; index++) {
    int status;
    esn_model_result result = run_spec(refused[index], 1, &status);
    CHECK(status != 0, "spec \"%s\" is refused", refused[index]);
    esn_model_result_free(&result);
  }
}

/* DPI determinism, comparison, guard bands and injected errors */

static void write_expected_as_dut(const esn_image *before, const esn_image *after) {
  for (uint32_t page = 0; page < ESN_PAGE_COUNT; page++) {
    const uint8_t *new_page = esn_image_page(after, page);
    if (!new_page) continue;
    const uint8_t *old_page = esn_image_page(before, page);
    for (uint32_t beat = 0; beat < ESN_PAGE_BYTES; beat += 16u) {
      if (old_page && !memcmp(old_page + beat, new_page + beat, 16)) continue;
      uint32_t data[4];
      memcpy(data, new_page + beat, 16);
      esn_mem_write_beat((page << ESN_PAGE_BITS) + beat, data, 0xFFFFu);
    }
  }
}

static void test_dpi(void) {
  const char *spec = "h=12 w=12 cin=20 cout=20 k=3 t=2 cls=1; cout=8 k=1";
  CHECK(esn_scenario_build(spec, 5) == 0, "scenario builds");
  CHECK(esn_scenario_check() > 0, "an untouched memory does not pass");

  esn_image *image = esn_image_new();
  esn_scenario scenario;
  esn_scenario_generate(spec, 5, image, &scenario);
  CHECK(scenario.chain_base == esn_scenario_chain_base(), "generator is deterministic");
  esn_image *expected = esn_image_copy(image);
  esn_model_result result;
  esn_model_run(expected, scenario.chain_base, NULL, &result);
  write_expected_as_dut(image, expected);
  CHECK(esn_scenario_check() == 0, "memory written as the model expects passes");

  int known;
  CHECK(esn_expect_reg(0x018, &known) == 0 && known, "ERR_CODE 0");
  CHECK(esn_expect_reg(0x00C, &known) == 1 && known, "IRQ_STATUS DONE");
  CHECK(esn_expect_reg(0x024, &known) == 2 && known, "LAYERS_DONE 2");
  CHECK(esn_expect_reg(0x038, &known) == (uint32_t)result.events && known, "EVENTS_LO");
  CHECK(esn_expect_reg(0x030, &known) == 0 && !known, "CYCLES_LO is not predicted");

  const esn_area *guard = NULL, *output = NULL;
  for (size_t index = 0; index < scenario.areas.count; index++) {
    if (!guard && scenario.areas.items[index].kind == ESN_AREA_GUARD) guard = &scenario.areas.items[index];
    if (!output && scenario.areas.items[index].kind == ESN_AREA_OUTPUT) output = &scenario.areas.items[index];
  }
  uint32_t data[4] = {0xDEADBEEFu, 0, 0, 0};
  uint32_t saved[4];
  esn_mem_read_beat(guard->base, saved);
  esn_mem_write_beat(guard->base, data, 0x1u);
  CHECK(esn_scenario_check() == 1, "a byte written into a guard band is caught");
  esn_mem_write_beat(guard->base, saved, 0xFFFFu);
  CHECK(esn_scenario_check() == 0, "restored guard band passes");
  esn_mem_read_beat(output->base + 16u, saved);
  uint32_t flipped[4] = {saved[0] ^ 0x100u, saved[1], saved[2], saved[3]};
  esn_mem_write_beat(output->base + 16u, flipped, 0xFFFFu);
  CHECK(esn_scenario_check() == 1, "one flipped output byte is caught");
  CHECK(esn_scenario_check_partial(1) == 1, "layers before the one that stopped are compared");
  esn_mem_write_beat(output->base + 16u, saved, 0xFFFFu);
  CHECK(esn_scenario_check_partial(1) == 0, "the layer that stopped is not compared");
  CHECK(esn_scenario_check_partial(0) > 0, "layers after the one that stopped must be untouched");
  esn_model_result_free(&result);
  esn_scenario_free(&scenario);
  esn_image_free(image);
  esn_image_free(expected);

  CHECK(esn_scenario_build("@err=read:weight:2 h=8 w=8; cout=8", 3) == 0, "read error scenario builds");
  uint32_t beat = esn_scenario_fault_beat();
  CHECK(beat != 0 && esn_mem_resp(beat, 0) == 2 && esn_mem_resp(beat, 1) == 0 && esn_mem_resp(beat + 16u, 0) == 0,
        "SLVERR on exactly one read beat");
  CHECK(esn_expect_reg(0x018, &known) == ESN_ERR_AXI_READ && known, "ERR_CODE AXI_READ");
  esn_expect_reg(0x01C, &known);
  CHECK(!known, "ERR_ADDR of a burst is not predicted");
  CHECK(esn_expect_reg(0x024, &known) == 0 && known, "no layer done");
  CHECK(esn_expect_reg(0x00C, &known) == 2 && known, "IRQ_STATUS ERROR");
  CHECK(esn_scenario_rebase() == 0 && esn_mem_resp(beat, 0) == 0, "rebase disarms the error");
  CHECK(esn_expect_reg(0x018, &known) == 0 && esn_expect_reg(0x024, &known) == 2, "rebased chain runs clean");

  CHECK(esn_scenario_build("@err=write:output:5:1 @resp=decerr h=8 w=8; cout=8", 3) == 0, "write error builds");
  beat = esn_scenario_fault_beat();
  CHECK(esn_mem_resp(beat, 1) == 3 && esn_mem_resp(beat, 0) == 0, "DECERR on one write beat");
  CHECK(esn_expect_reg(0x018, &known) == ESN_ERR_AXI_WRITE && esn_expect_reg(0x024, &known) == 1,
        "write error stops layer 1");

  for (unsigned int seed = 1; seed <= 6; seed++) {
    CHECK(esn_scenario_build("@err=read h=8 w=8; cout=8 mem=0", seed) == 0 &&
              esn_expect_reg(0x018, &known) == ESN_ERR_AXI_READ,
          "read error drawn from seed %u", seed);
    CHECK(esn_scenario_build("@err=write h=8 w=8 mem=0; cout=8 cls=1", seed) == 0 &&
              esn_expect_reg(0x018, &known) == ESN_ERR_AXI_WRITE,
          "write error drawn from seed %u", seed);
  }

  CHECK(esn_scenario_build("@desc=align:1 h=8 w=8; cout=8", 3) == 0, "alignment error builds");
  CHECK(esn_expect_reg(0x018, &known) == ESN_ERR_DESC_ALIGN, "ERR_CODE DESC_ALIGN");
  uint32_t addr = esn_expect_reg(0x01C, &known);
  CHECK(known && addr != 0 && addr != esn_scenario_chain_base(), "ERR_ADDR is the second descriptor");
  CHECK(esn_scenario_build("h=8 w=8 colour=2", 3) != 0, "bad spec is refused");

  /* Reads ruled out after a descriptor error on layer 1 of 3, and after a clean chain */
  CHECK(esn_scenario_build("@desc=cin:1 h=8 w=8; cout=8; cout=16", 3) == 0, "descriptor error builds");
  const esn_area_list *areas = &esn_dpi_scenario()->areas;
  int seen = 0;
  for (size_t index = 0; index < areas->count; index++) {
    const esn_area *area = &areas->items[index];
    int expected = -1;
    if (area->kind == ESN_AREA_DESCRIPTOR) expected = area->layer >= 2;
    if (area->kind == ESN_AREA_WEIGHT || area->kind == ESN_AREA_MASK) expected = area->layer >= 1;
    if (area->kind == ESN_AREA_OUTPUT) expected = 1;
    if (area->kind == ESN_AREA_INPUT) expected = 0;
    if (expected < 0) continue;
    seen++;
    CHECK((esn_read_check(area->base, 1) != 0) == expected, "read of area kind %d of layer %d %s", area->kind,
          area->layer, expected ? "is ruled out" : "is allowed");
  }
  CHECK(seen > 6, "areas of every kind are found");

  /* A stop on layer 1 of 4 allows layer 2's descriptor, tables, masks and weights, but not its
     input, and nothing of layer 2 but its descriptor when that descriptor fails */
  for (int failing = 0; failing < 2; failing++) {
    CHECK(esn_scenario_build(failing ? "@masktable=decrease:1 @desc=cout:2 h=8 w=8; cout=8; cout=16; cout=8"
                                     : "@masktable=decrease:1 h=8 w=8; cout=8; cout=16; cout=8",
                             5) == 0,
          "table error builds");
    for (size_t index = 0; index < areas->count; index++) {
      const esn_area *area = &areas->items[index];
      int expected = -1;
      if (area->kind == ESN_AREA_DESCRIPTOR) expected = area->layer >= 3;
      if (area->kind == ESN_AREA_WEIGHT || area->kind == ESN_AREA_MASK || area->kind == ESN_AREA_ROWPTR)
        expected = area->layer >= 3 || (area->layer == 2 && failing);
      if (area->kind == ESN_AREA_OUTPUT) expected = area->layer >= 1;
      if (expected < 0) continue;
      CHECK((esn_read_check(area->base, 1) != 0) == expected, "after a table error on layer 1%s: read of area kind %d of layer %d %s",
            failing ? " and a bad descriptor on layer 2" : "", area->kind, area->layer,
            expected ? "is ruled out" : "is allowed");
    }
  }
  CHECK(esn_scenario_build("h=8 w=8; cout=8", 3) == 0, "clean chain builds");
  for (size_t index = 0; index < areas->count; index++) {
    const esn_area *area = &areas->items[index];
    if (area->kind != ESN_AREA_OUTPUT) continue;
    CHECK((esn_read_check(area->base, 2) != 0) == (area->layer == 1), "output of layer %d read %s", area->layer,
          area->layer == 1 ? "is ruled out" : "is allowed");
  }

  /* Guard bands, membranes, class counts and memory outside every structure are never read */
  int written_kinds = 0;
  uint32_t highest = 0;
  for (size_t index = 0; index < areas->count; index++) {
    const esn_area *area = &areas->items[index];
    if (area->base + area->bytes > highest) highest = area->base + area->bytes;
    if (area->kind < ESN_AREA_MEMBRANE) continue;
    written_kinds |= 1 << (area->kind - ESN_AREA_MEMBRANE);
    CHECK(esn_read_check(area->base, 1) != 0, "read of area kind %d of layer %d is ruled out", area->kind,
          area->layer);
  }
  CHECK(written_kinds == 7, "membrane, count and guard areas are found");
  CHECK(esn_read_check((highest + 0x1000u) & ~15u, 1) != 0, "read past every structure is ruled out");
  CHECK(esn_read_check(esn_scenario_chain_base() - 0x100000u, 2) == 2, "both beats below every structure count");
}

/* Structures read in full, past their end, out of order and beyond the chain's outcome */
static void read_area(const esn_area *area, uint32_t bytes, int *bad) {
  for (uint32_t offset = 0; offset < bytes; offset += 16u * 16u) {
    uint32_t beats = (bytes - offset) / 16u < 16u ? (bytes - offset) / 16u : 16u;
    *bad += esn_reads_note(area->base + offset, beats);
  }
}

static const esn_area *table_of(const esn_area_list *areas, const esn_area *mask) {
  for (size_t index = 0; index < areas->count; index++)
    if (areas->items[index].kind == ESN_AREA_ROWPTR && areas->items[index].layer == mask->layer &&
        areas->items[index].block == mask->block)
      return &areas->items[index];
  return NULL;
}

/* Every descriptor first, then the tables, masks and weights of each layer. With skip_header
   the first weight header is left out. */
static int read_chain(int skip_header, const esn_area **empty_block, const esn_area **first_weights) {
  const esn_area_list *areas = &esn_dpi_scenario()->areas;
  const esn_image *image = esn_dpi_live_image();
  int bad = 0;
  for (size_t index = 0; index < areas->count; index++)
    if (areas->items[index].kind == ESN_AREA_DESCRIPTOR) read_area(&areas->items[index], areas->items[index].bytes, &bad);
  for (size_t index = 0; index < areas->count; index++) {
    const esn_area *area = &areas->items[index];
    if (area->kind == ESN_AREA_ROWPTR) read_area(area, area->bytes, &bad);
    if (area->kind == ESN_AREA_WEIGHT) {
      if (!*first_weights) *first_weights = area;
      if (skip_header && area == *first_weights) {
        esn_area rest = *area;
        bad += esn_reads_note(area->base + 16u, 15u);
        rest.base += 256u;
        read_area(&rest, area->bytes - 256u, &bad);
      } else {
        read_area(area, area->bytes, &bad);
      }
    }
    if (area->kind == ESN_AREA_MASK) {
      const esn_area *table = table_of(areas, area);
      uint32_t total = esn_image_read32(image, table->base + 4u * 8u);
      if (!total && area->layer == 0) *empty_block = area;
      read_area(area, (4u * total + 15u) & ~15u, &bad);
    }
  }
  return bad;
}

static void test_reads(void) {
  CHECK(esn_scenario_build("h=8 w=8 cin=16 cout=32 k=3 pruned=0x2; cout=16 k=1; cout=16 k=1", 3) == 0,
        "scenario builds");
  const esn_area_list *areas = &esn_dpi_scenario()->areas;
  uint32_t chain_base = esn_scenario_chain_base();
  const esn_area *empty_block = NULL, *first_weights = NULL;

  for (int skip = 0; skip < 2; skip++) {
    esn_reads_begin(chain_base);
    int bad = read_chain(skip, &empty_block, &first_weights);
    CHECK(bad == 0, "whole structures read in bursts of up to 16 beats break no rule (%d beats)", bad);
    esn_reads_freeze();
    int missing = esn_reads_check(3, ESN_ERR_NONE, 0);
    CHECK(skip ? missing == 1 : missing == 0, "%s: %d failures", skip ? "one weight header skipped" : "every structure read",
          missing);
  }

  /* One read of every descriptor, when it is required */
  esn_reads_once(1u << ESN_AREA_DESCRIPTOR);
  for (int passes = 1; passes <= 2; passes++) {
    esn_reads_begin(chain_base);
    for (int pass = 0; pass < passes; pass++) read_chain(0, &empty_block, &first_weights);
    esn_reads_freeze();
    int failures = esn_reads_check(3, ESN_ERR_NONE, 0);
    CHECK((failures != 0) == (passes > 1), "descriptors required once and read %d times: %d failures", passes, failures);
  }
  esn_reads_once(0);

  /* The layer that stopped and the layers after it */
  uint32_t outcomes[][3] = {{0, ESN_ERR_ABORTED, 1}, {1, ESN_ERR_AXI_READ, 0}, {2, ESN_ERR_AXI_WRITE, 0},
                            {1, ESN_ERR_DESC_RANGE, 1}, {2, ESN_ERR_DESC_ALIGN, 1}};
  for (size_t outcome = 0; outcome < sizeof outcomes / sizeof outcomes[0]; outcome++) {
    esn_reads_begin(chain_base);
    read_chain(0, &empty_block, &first_weights);
    esn_reads_freeze();
    int failures = esn_reads_check(outcomes[outcome][0], outcomes[outcome][1], 0);
    CHECK((failures != 0) == (outcomes[outcome][2] != 0), "code %u after %u layers with every structure read: %d failures",
          outcomes[outcome][1], outcomes[outcome][0], failures);
  }
  esn_reads_begin(chain_base);
  esn_reads_note(chain_base, 1);
  esn_reads_freeze();
  CHECK(esn_reads_check(0, ESN_ERR_DESC_RANGE, 0) > 0, "a failed descriptor read in part misses its other fields");

  /* Order, ends and uses */
  const esn_area *first_table = NULL;
  for (size_t index = 0; index < areas->count && !first_table; index++)
    if (areas->items[index].kind == ESN_AREA_ROWPTR && areas->items[index].layer == 0) first_table = &areas->items[index];
  esn_reads_begin(chain_base);
  CHECK(first_table && esn_reads_note(first_table->base, 1) == 1, "a table read before its descriptor is caught");
  esn_reads_begin(chain_base);
  CHECK(esn_reads_note(chain_base, 4) == 0, "four descriptor beats are fine");
  CHECK(first_table && esn_reads_note(first_table->base, 1) == 1, "a table read before descriptor beat 4 is caught");
  CHECK(esn_reads_note(chain_base + 64u, 4) == 0 && esn_reads_note(first_table->base, 1) == 0,
        "the table may follow the descriptor's last field beat, and the reserved beats may be read");
  CHECK(empty_block && esn_reads_note(empty_block->base, 1) == 1, "a mask read of a block without entries is past its end");
  CHECK(esn_reads_note(chain_base, 9) == 1, "a ninth descriptor beat leaves the descriptor");
  CHECK(esn_reads_note(first_weights->base + first_weights->bytes - 16u, 2) == 1, "a read past the weights is caught");
  esn_reads_freeze();
  CHECK(esn_reads_check(1, ESN_ERR_NONE, 0) > 0, "a use that read one descriptor and one table misses the rest of layer 0");
  CHECK(esn_reads_check(0, ESN_ERR_NONE, 0) == 1, "a second check of the same use fails");
  esn_reads_note(chain_base, 1);
  esn_reads_freeze();
  CHECK(esn_reads_check(0, ESN_ERR_NONE, 0) == 1, "reads with no chain started fail the check");
  esn_reads_begin(chain_base + 16u);
  esn_reads_freeze();
  CHECK(esn_reads_check(0, ESN_ERR_NONE, 0) == 1, "a chain that is not in the scenario fails the check");

  /* A MASK_TABLE stop needs a broken entry read */
  CHECK(esn_scenario_build("@masktable=decrease h=8 w=8", 5) == 0, "scenario with a broken table builds");
  areas = &esn_dpi_scenario()->areas;
  chain_base = esn_scenario_chain_base();
  for (int with_tables = 0; with_tables < 2; with_tables++) {
    int bad = 0;
    esn_reads_begin(chain_base);
    for (size_t index = 0; index < areas->count; index++) {
      const esn_area *area = &areas->items[index];
      if (area->kind == ESN_AREA_DESCRIPTOR || (with_tables && area->kind == ESN_AREA_ROWPTR))
        read_area(area, area->bytes, &bad);
    }
    esn_reads_freeze();
    int failures = esn_reads_check(0, ESN_ERR_MASK_TABLE, 0);
    CHECK(bad == 0 && (failures == 0) == (with_tables != 0), "MASK_TABLE %s the tables read: %d failures",
          with_tables ? "with" : "without", failures);
  }
}

/* A row pointer table that keeps its row rules but has entries of 2^15 and more */
static void test_table_limit(void) {
  int known;
  CHECK(esn_scenario_build("h=8 w=8", 11) == 0, "scenario builds");
  CHECK(esn_expect_reg(0x018, &known) == 0 && known, "the chain runs clean before the table is moved");
  const esn_area_list *areas = &esn_dpi_scenario()->areas;
  for (size_t index = 0; index < areas->count; index++) {
    const esn_area *area = &areas->items[index];
    if (area->kind != ESN_AREA_ROWPTR || area->layer != 0) continue;
    for (uint32_t offset = 0; offset < area->bytes; offset += 16u) {
      uint32_t beat[4];
      esn_mem_read_beat(area->base + offset, beat);
      for (uint32_t word = 0; word < 4u; word++) beat[word] += 0x8000u;
      esn_mem_write_beat(area->base + offset, beat, 0xFFFFu);
    }
  }
  CHECK(esn_scenario_rebase() == 0 && esn_expect_reg(0x018, &known) == 4u && known,
        "entries of 2^15 and more stop the chain with MASK_TABLE");
  CHECK(esn_scenario_build("@masktable=large:1 h=8 w=8; h=8 w=8", 12) == 0 && esn_expect_reg(0x018, &known) == 4u &&
            esn_expect_reg(0x024, &known) == 1u,
        "@masktable=large on layer 1 stops the chain after layer 0");
}

/* A second read error, held for the next layer, that the model does not see */
static void test_held_fault(void) {
  int known_code, known_layers;
  CHECK(esn_scenario_build("@err=write:count:1 @held=read:rowptr:1:1 h=8 w=8 cls=1; cout=16", 7) == 0,
        "scenario with a held error builds");
  uint32_t held = esn_scenario_held_beat();
  uint32_t fault = esn_scenario_fault_beat();
  CHECK(held && fault && esn_mem_resp(held, 0) == 6u && esn_mem_resp(held, 1) == 0 && esn_mem_resp(fault, 1) == 2u,
        "the held beat answers SLVERR with its mark, the other error stays plain");
  CHECK(esn_expect_reg(0x018, &known_code) == 6u && known_code && esn_expect_reg(0x024, &known_layers) == 0 &&
            known_layers,
        "the model stops in layer 0 with AXI_WRITE");
  CHECK(esn_scenario_rebase() == 0 && esn_scenario_held_beat() == 0 && esn_mem_resp(held, 0) == 0,
        "rebase disarms the held error");
  CHECK(esn_scenario_build("@held=read:rowptr:1:1 h=8 w=8; cout=16", 7) != 0, "a held error needs an @err");
  CHECK(esn_scenario_build("@err=write:count:1 @held=read:rowptr:1 h=8 w=8 cls=1; cout=16", 7) != 0,
        "a held error names its layer");
}

int main(void) {
  test_gap_code();
  test_neuron();
  test_pointwise(0);
  test_pointwise(1000);
  test_stride_two();
  test_windows();
  test_count_overlap();
  test_descriptor();
  test_generator();
  test_dpi();
  test_reads();
  test_held_fault();
  test_table_limit();
  printf("model-test: %d checks, %d failed, %s\n", checks, failures, failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
