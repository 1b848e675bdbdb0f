/* Memory areas and the comparison of a written memory against the expected image */
#include "esn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

void esn_area_add(esn_area_list *list, int kind, int layer, int t, int block, uint32_t base,
                  uint32_t bytes, uint32_t rows) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2u * list->capacity : 64u;
    list->items = (esn_area *)realloc(list->items, list->capacity * sizeof(esn_area));
  }
  esn_area *area = &list->items[list->count++];
  area->kind = kind;
  area->layer = layer;
  area->t = t;
  area->block = block;
  area->base = base;
  area->bytes = bytes;
  area->rows = rows;
  area->undefined = 0;
}

const esn_area *esn_area_find(const esn_area_list *list, uint32_t addr) {
  for (size_t index = 0; index < list->count; index++)
    if (addr - list->items[index].base < list->items[index].bytes) return &list->items[index];
  return NULL;
}

void esn_area_clear(esn_area_list *list) {
  free(list->items);
  list->items = NULL;
  list->count = list->capacity = 0;
}

static const char *area_name(int kind) {
  switch (kind) {
    case ESN_AREA_DESCRIPTOR: return "descriptor";
    case ESN_AREA_INPUT: return "input";
    case ESN_AREA_WEIGHT: return "weights";
    case ESN_AREA_MASK: return "mask";
    case ESN_AREA_ROWPTR: return "row pointers";
    case ESN_AREA_OUTPUT: return "output";
    case ESN_AREA_MEMBRANE: return "membranes";
    case ESN_AREA_COUNT: return "class counts";
    case ESN_AREA_GUARD: return "guard band";
    default: return "area";
  }
}

void esn_area_describe(const esn_area *area, const esn_image *expected, uint32_t addr, char *text,
                       size_t size) {
  if (!area) {
    snprintf(text, size, "outside every structure");
    return;
  }
  uint32_t offset = addr - area->base;
  char owner[48] = "";
  if (area->t >= 0) snprintf(owner, sizeof owner, " t %d", area->t);
  if (area->block >= 0)
    snprintf(owner + strlen(owner), sizeof owner - strlen(owner), " %s %d",
             area->kind == ESN_AREA_INPUT ? "ib" : "ob", area->block);
  int used = snprintf(text, size, "layer %d %s%s", area->layer, area_name(area->kind), owner);
  if (used < 0 || (size_t)used >= size) return;

  if (area->kind == ESN_AREA_OUTPUT) {
    uint32_t dir_beats = (area->rows + 3u) / 4u;
    uint32_t beat = offset / 16u;
    if (beat < dir_beats) {
      if (offset / 4u < area->rows)
        snprintf(text + used, size - (size_t)used, " directory row %u", offset / 4u);
      else
        snprintf(text + used, size - (size_t)used, " directory padding");
      return;
    }
    for (uint32_t row = 0; row < area->rows; row++) {
      uint32_t entry = esn_image_read32(expected, area->base + 4u * row);
      uint32_t start = entry & 0xFFFFFFu, length = entry >> 24;
      if (beat >= start && beat < start + length) {
        snprintf(text + used, size - (size_t)used, " row %u packet beat %u", row, beat - start);
        return;
      }
    }
    snprintf(text + used, size - (size_t)used, " past the last packet");
  } else if (area->kind == ESN_AREA_MEMBRANE) {
    snprintf(text + used, size - (size_t)used, " ordinal %u lane %u", area->rows + offset / 32u, (offset % 32u) / 2u);
  } else if (area->kind == ESN_AREA_COUNT) {
    snprintf(text + used, size - (size_t)used, " channel %u", offset / 4u);
  } else if (area->kind == ESN_AREA_GUARD) {
    snprintf(text + used, size - (size_t)used, " of %s", area_name((int)area->rows));
  }
}

/* Written areas sorted by base, for a binary search per byte */
typedef struct {
  const esn_area **items;
  size_t count;
} area_index;

static int by_base(const void *left, const void *right) {
  uint32_t a = (*(const esn_area *const *)left)->base, b = (*(const esn_area *const *)right)->base;
  return a < b ? -1 : a > b;
}

static const esn_area *index_find(const area_index *index, uint32_t addr) {
  size_t low = 0, high = index->count;
  while (low < high) {
    size_t middle = (low + high) / 2u;
    if (index->items[middle]->base <= addr)
      low = middle + 1u;
    else
      high = middle;
  }
  for (size_t step = 0; step < 8u && low > 0; step++) {
    const esn_area *area = index->items[--low];
    if (addr - area->base < area->bytes) return area;
  }
  return NULL;
}

static const uint8_t *page_or_fill(const esn_image *image, uint32_t page, uint8_t *fill) {
  const uint8_t *data = image ? esn_image_page(image, page) : NULL;
  if (data) return data;
  for (uint32_t offset = 0; offset < ESN_PAGE_BYTES; offset++)
    fill[offset] = esn_image_fill((page << ESN_PAGE_BITS) + offset);
  return fill;
}

uint32_t esn_compare_images(const esn_image *actual, const esn_image *expected,
                            const esn_image *snapshot, const esn_area_list *written,
                            const esn_area_list *areas, int stop_layer, uint32_t report_limit) {
  area_index index;
  index.count = written->count;
  index.items = (const esn_area **)malloc((written->count + 1u) * sizeof(esn_area *));
  for (size_t item = 0; item < written->count; item++) index.items[item] = &written->items[item];
  qsort(index.items, index.count, sizeof(esn_area *), by_base);

  static uint8_t fill_actual[ESN_PAGE_BYTES], fill_expected[ESN_PAGE_BYTES], fill_snapshot[ESN_PAGE_BYTES];
  uint32_t mismatches = 0, reported = 0;
  uint32_t last_beat = 1;

  for (uint32_t page = 0; page < ESN_PAGE_COUNT; page++) {
    int present = esn_image_page(actual, page) || esn_image_page(expected, page) ||
                  (snapshot && esn_image_page(snapshot, page));
    if (!present) continue;
    const uint8_t *got = page_or_fill(actual, page, fill_actual);
    const uint8_t *want = page_or_fill(expected, page, fill_expected);
    const uint8_t *before = stop_layer >= 0 ? page_or_fill(snapshot, page, fill_snapshot) : want;
    if (!memcmp(got, want, ESN_PAGE_BYTES) && !memcmp(got, before, ESN_PAGE_BYTES)) continue;

    for (uint32_t offset = 0; offset < ESN_PAGE_BYTES; offset++) {
      uint32_t addr = (page << ESN_PAGE_BITS) + offset;
      uint8_t value = want[offset];
      const esn_area *area = index_find(&index, addr);
      if (area && area->undefined) continue;
      if (area && stop_layer >= 0) {
        if (area->layer == stop_layer) continue;
        if (area->layer > stop_layer) value = before[offset];
      }
      if (got[offset] == value) continue;
      mismatches++;

      uint32_t beat = addr & ~15u;
      if (reported >= report_limit || beat == last_beat) continue;
      last_beat = beat;
      reported++;
      char where[160];
      const esn_area *owner = area ? area : esn_area_find(areas, addr);
      esn_area_describe(owner, expected, addr, where, sizeof where);
      printf("esn_scenario_check: 0x%08x %s: expected", addr, where);
      for (uint32_t byte = offset & ~15u; byte <= (offset | 15u); byte++) {
        const esn_area *byte_area = index_find(&index, beat + (byte & 15u));
        uint8_t byte_value = want[byte];
        if (byte_area && stop_layer >= 0 && byte_area->layer > stop_layer) byte_value = before[byte];
        printf(" %02x", byte_value);
      }
      printf(", actual");
      for (uint32_t byte = offset & ~15u; byte <= (offset | 15u); byte++) printf(" %02x", got[byte]);
      printf("\n");
    }
  }
  free(index.items);
  return mismatches;
}
