/* Reference model of the esn_sensor event binner */
#ifndef ESN_BINNER_MODEL_H
#define ESN_BINNER_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "esn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ESN_BINNER_MAX_SIZE 128u
#define ESN_BINNER_MAX_TIMESTEPS 32u
#define ESN_BINNER_POLARITIES 2u

/* Register offsets */
enum {
  ESN_BIN_CTRL = 0x100,
  ESN_BIN_STATUS = 0x104,
  ESN_BIN_WINDOW = 0x108,
  ESN_BIN_IDLE = 0x10C,
  ESN_BIN_SHAPE = 0x110,
  ESN_BIN_SET0_BASE = 0x114,
  ESN_BIN_SET1_BASE = 0x118,
  ESN_BIN_T_STRIDE = 0x11C,
  ESN_BIN_CHAIN0 = 0x120,
  ESN_BIN_CHAIN1 = 0x124,
  ESN_BIN_EVENTS = 0x128,
  ESN_BIN_BACKWARD = 0x12C,
  ESN_BIN_RANGE = 0x130,
  ESN_BIN_WINDOWS = 0x134,
  ESN_BIN_STARTS = 0x138
};

typedef struct {
  uint32_t window;
  uint32_t width;
  uint32_t height;
  uint32_t timesteps;
  uint32_t code_width;
  uint32_t set_base[2];
  uint32_t t_stride;
  uint32_t chain[2];
} esn_binner_settings;

typedef struct {
  uint32_t events;
  uint32_t backward;
  uint32_t range;
  uint32_t windows;
  uint32_t starts;
} esn_binner_counters;

/* Polarity, row, two words of 64 columns */
typedef uint64_t esn_bitmap[ESN_BINNER_POLARITIES][ESN_BINNER_MAX_SIZE][2];

/* The T windows of one inference, waiting for their chain */
typedef struct {
  uint32_t set;
  uint32_t number;
  esn_bitmap bitmaps[ESN_BINNER_MAX_TIMESTEPS];
} esn_binner_inference;

typedef void (*esn_window_hook)(void *context, uint32_t window, uint32_t inference, uint32_t t,
                                const esn_bitmap *bitmap);

typedef struct {
  esn_binner_settings settings;
  esn_binner_counters counters;
  int open;
  uint32_t start;
  uint32_t t;
  uint32_t filling_set;
  uint32_t inferences;
  esn_bitmap bitmap;
  esn_binner_inference filling;
  esn_binner_inference *pending;
  uint32_t pending_count;
  uint32_t pending_capacity;
  esn_window_hook hook;
  void *hook_context;
} esn_binner;

int esn_binner_settings_check(const esn_binner_settings *settings);
uint32_t esn_binner_shape(const esn_binner_settings *settings);
uint32_t esn_binner_region_bytes(const esn_binner_settings *settings);

/* Stream and control, in the order the block sees them */
void esn_binner_enable(esn_binner *binner, const esn_binner_settings *settings);
void esn_binner_free(esn_binner *binner);
void esn_binner_discard(esn_binner *binner);
int esn_binner_advance(esn_binner *binner, uint64_t word);
void esn_binner_word(esn_binner *binner, uint64_t word);
void esn_binner_idle(esn_binner *binner);

/* Chains */
int esn_binner_take(esn_binner *binner, uint32_t set, esn_binner_inference *inference);
void esn_binner_write_regions(const esn_binner_settings *settings, const esn_binner_inference *inference,
                              esn_image *image);

/* Words */
uint64_t esn_binner_event(uint32_t timestamp, uint32_t x, uint32_t y, uint32_t polarity);
uint64_t esn_binner_marker(uint32_t timestamp);

#ifdef __cplusplus
}
#endif

#endif
