#include <stdlib.h>
#include <string.h>

#include "bk_model.h"

typedef struct {
  uint64_t key;
  int used;
  uint8_t data[BK_SECTOR_BYTES];
} store_entry_t;

static store_entry_t *table;
static uint64_t table_size;
static uint64_t table_used;
static uint64_t pattern_seed = 1;
static uint64_t *keys;
static uint64_t keys_size;

static uint64_t mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

/* every word starts as a small integer in binary32, so that random adds stay exact */
void bk_store_pattern(uint64_t sector_addr, uint8_t *out) {
  for (int word = 0; word < BK_SECTOR_BYTES / 4; word++) {
    uint64_t h = mix64(sector_addr * 16 + word + pattern_seed * 0x9e3779b97f4a7c15ULL);
    int value = (int)(h % 2001) - 1000;
    float f = (float)value;
    uint32_t bits;
    memcpy(&bits, &f, 4);
    for (int b = 0; b < 4; b++) out[word * 4 + b] = (uint8_t)(bits >> (8 * b));
  }
}

static store_entry_t *lookup(uint64_t key, int create);

static void grow(void) {
  store_entry_t *old = table;
  uint64_t old_size = table_size;
  table_size = old_size ? old_size * 2 : 4096;
  table = (store_entry_t *)calloc(table_size, sizeof(store_entry_t));
  table_used = 0;
  for (uint64_t i = 0; i < old_size; i++) {
    if (old[i].used) {
      store_entry_t *e = lookup(old[i].key, 1);
      memcpy(e->data, old[i].data, BK_SECTOR_BYTES);
    }
  }
  free(old);
}

static store_entry_t *lookup(uint64_t key, int create) {
  if (create && (table_used + 1) * 2 > table_size) grow();
  if (!table_size) return NULL;
  uint64_t i = mix64(key) & (table_size - 1);
  while (table[i].used) {
    if (table[i].key == key) return &table[i];
    i = (i + 1) & (table_size - 1);
  }
  if (!create) return NULL;
  table[i].used = 1;
  table[i].key = key;
  bk_store_pattern(key, table[i].data);
  table_used++;
  return &table[i];
}

static store_entry_t *insert(uint64_t key) {
  store_entry_t *e = lookup(key, 0);
  if (e) return e;
  if (table_used == keys_size) {
    keys_size = keys_size ? keys_size * 2 : 4096;
    keys = (uint64_t *)realloc(keys, keys_size * sizeof(uint64_t));
  }
  keys[table_used] = key;
  return lookup(key, 1);
}

void bk_store_seed(uint64_t seed) {
  free(table);
  free(keys);
  keys = NULL;
  keys_size = 0;
  table = NULL;
  table_size = 0;
  table_used = 0;
  pattern_seed = seed;
}

void bk_store_read(uint64_t sector_addr, uint8_t *out) {
  store_entry_t *e = lookup(sector_addr, 0);
  if (e)
    memcpy(out, e->data, BK_SECTOR_BYTES);
  else
    bk_store_pattern(sector_addr, out);
}

void bk_store_write(uint64_t sector_addr, const uint8_t *data, uint64_t strb) {
  store_entry_t *e = insert(sector_addr);
  for (int b = 0; b < BK_SECTOR_BYTES; b++)
    if ((strb >> b) & 1) e->data[b] = data[b];
}

int bk_store_count(void) { return (int)table_used; }

uint64_t bk_store_nth(int index) { return (index >= 0 && (uint64_t)index < table_used) ? keys[index] : 0; }
