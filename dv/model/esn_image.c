/* Sparse byte-addressed memory with a fill pattern for unwritten bytes */
#include "esn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LEAF_BITS 10u
#define LEAF_SIZE (1u << LEAF_BITS)
#define TOP_SIZE (ESN_PAGE_COUNT >> LEAF_BITS)

static const char image_magic[8] = {'E', 'S', 'N', 'I', 'M', 'G', '0', '1'};

struct esn_image {
  uint8_t **leaf[TOP_SIZE];
};

esn_image *esn_image_new(void) { return (esn_image *)calloc(1, sizeof(esn_image)); }

void esn_image_free(esn_image *image) {
  if (!image) return;
  for (uint32_t top = 0; top < TOP_SIZE; top++) {
    if (!image->leaf[top]) continue;
    for (uint32_t index = 0; index < LEAF_SIZE; index++) free(image->leaf[top][index]);
    free(image->leaf[top]);
  }
  free(image);
}

/* Unwritten bytes hash their address so that a stray read never looks like zeros */
uint8_t esn_image_fill(uint32_t addr) {
  uint32_t hash = (addr >> 2) * 0x9E3779B1u;
  hash ^= hash >> 15;
  return (uint8_t)((hash >> 8) ^ (addr & 3u) * 0x5Bu);
}

const uint8_t *esn_image_page(const esn_image *image, uint32_t page_index) {
  uint8_t **leaf = image->leaf[page_index >> LEAF_BITS];
  return leaf ? leaf[page_index & (LEAF_SIZE - 1u)] : NULL;
}

static uint8_t *page_for_write(esn_image *image, uint32_t page_index) {
  uint8_t ***leaf = &image->leaf[page_index >> LEAF_BITS];
  if (!*leaf) *leaf = (uint8_t **)calloc(LEAF_SIZE, sizeof(uint8_t *));
  uint8_t **page = &(*leaf)[page_index & (LEAF_SIZE - 1u)];
  if (!*page) {
    *page = (uint8_t *)malloc(ESN_PAGE_BYTES);
    uint32_t base = page_index << ESN_PAGE_BITS;
    for (uint32_t offset = 0; offset < ESN_PAGE_BYTES; offset++)
      (*page)[offset] = esn_image_fill(base + offset);
  }
  return *page;
}

esn_image *esn_image_copy(const esn_image *image) {
  esn_image *copy = esn_image_new();
  for (uint32_t top = 0; top < TOP_SIZE; top++) {
    if (!image->leaf[top]) continue;
    copy->leaf[top] = (uint8_t **)calloc(LEAF_SIZE, sizeof(uint8_t *));
    for (uint32_t index = 0; index < LEAF_SIZE; index++) {
      if (!image->leaf[top][index]) continue;
      copy->leaf[top][index] = (uint8_t *)malloc(ESN_PAGE_BYTES);
      memcpy(copy->leaf[top][index], image->leaf[top][index], ESN_PAGE_BYTES);
    }
  }
  return copy;
}

uint8_t esn_image_read8(const esn_image *image, uint32_t addr) {
  const uint8_t *page = esn_image_page(image, addr >> ESN_PAGE_BITS);
  return page ? page[addr & (ESN_PAGE_BYTES - 1u)] : esn_image_fill(addr);
}

void esn_image_write8(esn_image *image, uint32_t addr, uint8_t value) {
  page_for_write(image, addr >> ESN_PAGE_BITS)[addr & (ESN_PAGE_BYTES - 1u)] = value;
}

void esn_image_read(const esn_image *image, uint32_t addr, void *data, uint32_t bytes) {
  uint8_t *out = (uint8_t *)data;
  for (uint32_t offset = 0; offset < bytes; offset++)
    out[offset] = esn_image_read8(image, addr + offset);
}

void esn_image_write(esn_image *image, uint32_t addr, const void *data, uint32_t bytes) {
  const uint8_t *in = (const uint8_t *)data;
  for (uint32_t offset = 0; offset < bytes; offset++) esn_image_write8(image, addr + offset, in[offset]);
}

uint32_t esn_image_read32(const esn_image *image, uint32_t addr) {
  uint8_t bytes[4];
  esn_image_read(image, addr, bytes, 4);
  return (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
         (uint32_t)bytes[3] << 24;
}

void esn_image_write32(esn_image *image, uint32_t addr, uint32_t value) {
  uint8_t bytes[4] = {(uint8_t)value, (uint8_t)(value >> 8), (uint8_t)(value >> 16),
                      (uint8_t)(value >> 24)};
  esn_image_write(image, addr, bytes, 4);
}

/* Image files */

static void put32(FILE *file, uint32_t value) {
  uint8_t bytes[4] = {(uint8_t)value, (uint8_t)(value >> 8), (uint8_t)(value >> 16),
                      (uint8_t)(value >> 24)};
  fwrite(bytes, 1, 4, file);
}

static int get32(FILE *file, uint32_t *value) {
  uint8_t bytes[4];
  if (fread(bytes, 1, 4, file) != 4) return -1;
  *value = (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
           (uint32_t)bytes[3] << 24;
  return 0;
}

int esn_image_save(const esn_image *image, uint32_t chain_base, const char *path) {
  FILE *file = fopen(path, "wb");
  if (!file) return -1;
  uint32_t pages = 0;
  for (uint32_t page = 0; page < ESN_PAGE_COUNT; page++)
    if (esn_image_page(image, page)) pages++;
  fwrite(image_magic, 1, sizeof image_magic, file);
  put32(file, chain_base);
  put32(file, pages);
  for (uint32_t page = 0; page < ESN_PAGE_COUNT; page++) {
    const uint8_t *data = esn_image_page(image, page);
    if (!data) continue;
    put32(file, page << ESN_PAGE_BITS);
    put32(file, ESN_PAGE_BYTES);
    fwrite(data, 1, ESN_PAGE_BYTES, file);
  }
  return fclose(file) ? -1 : 0;
}

/* A file is the magic, the chain base, a segment count and segments of (address, length, bytes) */
esn_image *esn_image_load(const char *path, uint32_t *chain_base) {
  FILE *file = fopen(path, "rb");
  if (!file) return NULL;
  char magic[sizeof image_magic];
  uint32_t segments = 0;
  if (fread(magic, 1, sizeof magic, file) != sizeof magic || memcmp(magic, image_magic, sizeof magic) ||
      get32(file, chain_base) || get32(file, &segments)) {
    fclose(file);
    return NULL;
  }
  esn_image *image = esn_image_new();
  uint8_t *buffer = NULL;
  for (uint32_t segment = 0; segment < segments; segment++) {
    uint32_t addr, bytes;
    if (get32(file, &addr) || get32(file, &bytes)) goto fail;
    buffer = (uint8_t *)realloc(buffer, bytes ? bytes : 1);
    if (fread(buffer, 1, bytes, file) != bytes) goto fail;
    esn_image_write(image, addr, buffer, bytes);
  }
  free(buffer);
  fclose(file);
  return image;

fail:
  free(buffer);
  fclose(file);
  esn_image_free(image);
  return NULL;
}
