/* Reference model of the esn_sensor event binner */
#include "esn_binner_model.h"

#include <stdlib.h>
#include <string.h>

#define BEAT 16u
#define BACKWARD_DISTANCE 0x80000000u

/* Settings */

int esn_binner_settings_check(const esn_binner_settings *settings) {
  uint32_t addresses = settings->set_base[0] | settings->set_base[1] | settings->t_stride |
                       settings->chain[0] | settings->chain[1];
  return settings->window >= 1u && settings->window < BACKWARD_DISTANCE && settings->width >= 1u &&
         settings->width <= ESN_BINNER_MAX_SIZE && settings->height >= 1u &&
         settings->height <= ESN_BINNER_MAX_SIZE && settings->timesteps >= 1u &&
         settings->timesteps <= ESN_BINNER_MAX_TIMESTEPS && settings->code_width >= 3u &&
         settings->code_width <= 8u && !(addresses & (BEAT - 1u));
}

uint32_t esn_binner_shape(const esn_binner_settings *settings) {
  return settings->width | settings->height << 8 | (settings->timesteps - 1u) << 16 |
         settings->code_width << 24;
}

uint32_t esn_binner_region_bytes(const esn_binner_settings *settings) {
  uint32_t directory = (settings->height + 3u) / 4u;
  return (directory + settings->height * esn_packet_bound(settings->width, settings->code_width)) * BEAT;
}

/* Words */

uint64_t esn_binner_event(uint32_t timestamp, uint32_t x, uint32_t y, uint32_t polarity) {
  return (uint64_t)timestamp | (uint64_t)(x & 0x1FFu) << 32 | (uint64_t)(y & 0x1FFu) << 41 |
         (uint64_t)(polarity & 1u) << 50;
}

uint64_t esn_binner_marker(uint32_t timestamp) { return (uint64_t)timestamp | 1ull << 63; }

/* Windows */

static void drop_windows(esn_binner *binner) {
  binner->open = 0;
  binner->t = 0;
  binner->filling_set = 0;
  binner->pending_count = 0;
  memset(binner->bitmap, 0, sizeof binner->bitmap);
}

void esn_binner_enable(esn_binner *binner, const esn_binner_settings *settings) {
  binner->settings = *settings;
  memset(&binner->counters, 0, sizeof binner->counters);
  drop_windows(binner);
}

void esn_binner_free(esn_binner *binner) {
  free(binner->pending);
  binner->pending = NULL;
  binner->pending_count = binner->pending_capacity = 0;
}

/* Disable and flush both lose every window whose set has not started its chain */
void esn_binner_discard(esn_binner *binner) { drop_windows(binner); }

static void close_window(esn_binner *binner) {
  esn_binner_inference *filling = &binner->filling;
  uint32_t window = binner->counters.windows++;
  if (binner->hook) binner->hook(binner->hook_context, window, binner->inferences, binner->t, &binner->bitmap);

  memcpy(filling->bitmaps[binner->t], binner->bitmap, sizeof binner->bitmap);
  memset(binner->bitmap, 0, sizeof binner->bitmap);
  if (++binner->t < binner->settings.timesteps) return;

  filling->set = binner->filling_set;
  filling->number = binner->inferences++;
  if (binner->pending_count == binner->pending_capacity) {
    binner->pending_capacity = binner->pending_capacity ? 2u * binner->pending_capacity : 4u;
    binner->pending = (esn_binner_inference *)realloc(binner->pending,
                                                       binner->pending_capacity * sizeof(esn_binner_inference));
  }
  binner->pending[binner->pending_count++] = *filling;
  binner->filling_set ^= 1u;
  binner->t = 0;
}

/* Opens a window or closes those the word lies past, returns 1 for a backwards word. The
   call may repeat for a word held at the port, because it leaves the word inside the window. */
int esn_binner_advance(esn_binner *binner, uint64_t word) {
  uint32_t timestamp = (uint32_t)word;
  if (!binner->open) {
    binner->open = 1;
    binner->start = timestamp;
    return 0;
  }
  uint32_t distance = timestamp - binner->start;
  if (distance >= BACKWARD_DISTANCE) return 1;
  while (distance >= binner->settings.window) {
    close_window(binner);
    binner->start += binner->settings.window;
    distance -= binner->settings.window;
  }
  return 0;
}

void esn_binner_word(esn_binner *binner, uint64_t word) {
  uint32_t x = (uint32_t)(word >> 32) & 0x1FFu;
  uint32_t y = (uint32_t)(word >> 41) & 0x1FFu;
  uint32_t polarity = (uint32_t)(word >> 50) & 1u;

  if (esn_binner_advance(binner, word)) {
    binner->counters.backward++;
    return;
  }
  if (word >> 63) return;
  if (x >= binner->settings.width || y >= binner->settings.height) {
    binner->counters.range++;
    return;
  }
  binner->bitmap[polarity][y][x >> 6] |= 1ull << (x & 63u);
  binner->counters.events++;
}

void esn_binner_idle(esn_binner *binner) {
  if (!binner->open) return;
  close_window(binner);
  binner->open = 0;
}

/* Chains */

int esn_binner_take(esn_binner *binner, uint32_t set, esn_binner_inference *inference) {
  if (!binner->pending_count || binner->pending[0].set != set) return -1;
  *inference = binner->pending[0];
  binner->pending_count--;
  memmove(binner->pending, binner->pending + 1, binner->pending_count * sizeof(esn_binner_inference));
  binner->counters.starts++;
  return 0;
}

typedef struct {
  const esn_bitmap *bitmap;
  uint64_t empty[2];
} scan_source;

static const uint64_t *scan_row_bits(void *context, uint32_t row, uint32_t channel) {
  scan_source *source = (scan_source *)context;
  return channel < ESN_BINNER_POLARITIES ? (*source->bitmap)[channel][row] : source->empty;
}

void esn_binner_write_regions(const esn_binner_settings *settings, const esn_binner_inference *inference,
                              esn_image *image) {
  for (uint32_t t = 0; t < settings->timesteps; t++) {
    scan_source source = {&inference->bitmaps[t], {0, 0}};
    uint32_t region = settings->set_base[inference->set] + t * settings->t_stride;
    esn_write_region(image, region, settings->height, settings->width, settings->code_width, scan_row_bits,
                     &source);
  }
}
