#include <fenv.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

#include "bk_model.h"

#ifdef __FAST_MATH__
#error "the reference model needs strict IEEE arithmetic"
#endif

#define MAX_SLOTS 64
#define BIT(k) (1ull << (k))
#define SEARCH_BUDGET 4000000

typedef uint64_t mask_t;

typedef struct {
  uint8_t value[BK_SECTOR_BYTES];
  mask_t applied;
  uint64_t hash;
} conf_t;

typedef struct {
  int in_use;
  int is_read;
  int source;
  int sector;
  int slot;
  int done;
  int optional;
  uint64_t seq;
  uint64_t end_seq;
  int kind;
  uint64_t strb;
  uint8_t data[BK_SECTOR_BYTES];
} op_t;

/* a sector is searched lazily once its set of states outgrows the limit */
typedef struct {
  uint64_t addr;
  int saturated;
  int untracked;
  int lazy;
  int droppable;
  mask_t slots;
  int slot_op[MAX_SLOTS];
  int conf_count;
  int conf_cap;
  conf_t *conf;
  int read_count;
  int read_cap;
  int *reads;
} sector_t;

static sector_t *sectors;
static int sector_count;
static int sector_cap;
static int *index_table;
static int index_size;

static op_t *ops;
static int op_cap;
static int *free_ops;
static int free_count;

static uint64_t next_seq = 1;
static int conf_limit = 4096;
static long stat_checks;
static long stat_saturations;
static long stat_max_configs;
static long stat_lazy;

static uint64_t mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

static uint64_t conf_hash(const uint8_t *value, mask_t applied) {
  uint64_t h = mix64(applied + 0x9e3779b97f4a7c15ULL);
  for (int i = 0; i < BK_SECTOR_BYTES; i += 8) {
    uint64_t w;
    memcpy(&w, value + i, 8);
    h = mix64(h ^ w);
  }
  return h;
}

/* arithmetic */

/* on x86 the control register is read directly, so the model needs no libm */
int bk_ref_fp_env_ok(void) {
#if defined(__x86_64__) || defined(__i386__)
  /* rounding control (bits 14:13), flush-to-zero (bit 15) and denormals-are-zero (bit 6) must be clear */
  return (_mm_getcsr() & 0xe040) == 0;
#else
  return fegetround() == FE_TONEAREST;
#endif
}

static uint32_t fp32_add(uint32_t old_bits, uint32_t addend_bits) {
  volatile float a, b, sum;
  uint32_t bits;
  memcpy((void *)&a, &old_bits, 4);
  memcpy((void *)&b, &addend_bits, 4);
  sum = a + b;
  memcpy(&bits, (const void *)&sum, 4);
  /* every NaN result is delivered as the canonical quiet NaN */
  if ((bits & 0x7f800000u) == 0x7f800000u && (bits & 0x007fffffu)) bits = 0x7fc00000u;
  return bits;
}

void bk_ref_apply(int kind, uint8_t *value, const uint8_t *data, uint64_t strb) {
  if (kind == BK_REF_WRITE) {
    for (int b = 0; b < BK_SECTOR_BYTES; b++)
      if ((strb >> b) & 1) value[b] = data[b];
    return;
  }
  for (int lane = 0; lane < BK_SECTOR_BYTES / 4; lane++) {
    if (((strb >> (lane * 4)) & 0xf) != 0xf) continue;
    uint32_t old_bits, addend;
    memcpy(&old_bits, value + lane * 4, 4);
    memcpy(&addend, data + lane * 4, 4);
    uint32_t result = (kind == BK_REF_ADD_FP32) ? fp32_add(old_bits, addend) : old_bits + addend;
    memcpy(value + lane * 4, &result, 4);
  }
}

/* tables */

static void index_insert(int index);

static void index_grow(void) {
  free(index_table);
  index_size = index_size ? index_size * 2 : 8192;
  index_table = (int *)malloc(sizeof(int) * index_size);
  for (int i = 0; i < index_size; i++) index_table[i] = -1;
  for (int i = 0; i < sector_count; i++) index_insert(i);
}

static void index_insert(int index) {
  uint64_t i = mix64(sectors[index].addr) & (index_size - 1);
  while (index_table[i] >= 0) i = (i + 1) & (index_size - 1);
  index_table[i] = index;
}

static int find_sector(uint64_t addr, int create) {
  if (index_size) {
    uint64_t i = mix64(addr) & (index_size - 1);
    while (index_table[i] >= 0) {
      if (sectors[index_table[i]].addr == addr) return index_table[i];
      i = (i + 1) & (index_size - 1);
    }
  }
  if (!create) return -1;
  if (sector_count == sector_cap) {
    sector_cap = sector_cap ? sector_cap * 2 : 4096;
    sectors = (sector_t *)realloc(sectors, sizeof(sector_t) * sector_cap);
  }
  if ((sector_count + 1) * 2 > index_size) index_grow();
  sector_t *s = &sectors[sector_count];
  memset(s, 0, sizeof(*s));
  s->addr = addr;
  s->conf_cap = 4;
  s->conf = (conf_t *)malloc(sizeof(conf_t) * s->conf_cap);
  s->conf_count = 1;
  bk_store_pattern(addr, s->conf[0].value);
  s->conf[0].applied = 0;
  s->conf[0].hash = conf_hash(s->conf[0].value, 0);
  sector_count++;
  index_insert(sector_count - 1);
  return sector_count - 1;
}

static int new_op(void) {
  if (!free_count) {
    int old = op_cap;
    op_cap = op_cap ? op_cap * 2 : 1024;
    ops = (op_t *)realloc(ops, sizeof(op_t) * op_cap);
    free_ops = (int *)realloc(free_ops, sizeof(int) * op_cap);
    for (int i = op_cap - 1; i >= old; i--) {
      ops[i].in_use = 0;
      free_ops[free_count++] = i;
    }
  }
  int h = free_ops[--free_count];
  memset(&ops[h], 0, sizeof(op_t));
  ops[h].in_use = 1;
  ops[h].seq = next_seq++;
  return h;
}

static void release_op(int h) {
  ops[h].in_use = 0;
  free_ops[free_count++] = h;
}

static int valid_handle(int h) { return h >= 0 && h < op_cap && ops[h].in_use; }

/* configurations */

static int conf_add(sector_t *s, const uint8_t *value, mask_t applied) {
  uint64_t h = conf_hash(value, applied);
  for (int i = 0; i < s->conf_count; i++)
    if (s->conf[i].hash == h && s->conf[i].applied == applied &&
        !memcmp(s->conf[i].value, value, BK_SECTOR_BYTES))
      return 0;
  if (s->conf_count >= conf_limit) return -1;
  if (s->conf_count == s->conf_cap) {
    s->conf_cap *= 2;
    s->conf = (conf_t *)realloc(s->conf, sizeof(conf_t) * s->conf_cap);
  }
  conf_t *c = &s->conf[s->conf_count++];
  memcpy(c->value, value, BK_SECTOR_BYTES);
  c->applied = applied;
  c->hash = h;
  if (s->conf_count > stat_max_configs) stat_max_configs = s->conf_count;
  return 1;
}

/* a pending write acts only after the older writes of its source, and an optional one never after a younger */
static void order_masks(sector_t *s, mask_t *older, mask_t *younger) {
  for (int k = 0; k < MAX_SLOTS; k++) {
    older[k] = 0;
    younger[k] = 0;
    if (!(s->slots & BIT(k))) continue;
    op_t *w = &ops[s->slot_op[k]];
    for (int j = 0; j < MAX_SLOTS; j++) {
      if (!(s->slots & BIT(j)) || j == k) continue;
      op_t *o = &ops[s->slot_op[j]];
      if (o->source != w->source) continue;
      if (o->seq < w->seq && !o->optional) older[k] |= BIT(j);
      if (o->seq > w->seq) younger[k] |= BIT(j);
    }
  }
}

static int can_apply(sector_t *s, int k, mask_t applied, const mask_t *older, const mask_t *younger) {
  if (!(s->slots & BIT(k)) || (applied & BIT(k))) return 0;
  if (older[k] & ~applied) return 0;
  if (ops[s->slot_op[k]].optional && (younger[k] & applied)) return 0;
  return 1;
}

static void saturate(sector_t *s) {
  if (!s->saturated) stat_saturations++;
  s->saturated = 1;
  s->lazy = 0;
  s->conf_count = 0;
}

static void close_configs(sector_t *s) {
  mask_t older[MAX_SLOTS], younger[MAX_SLOTS];
  if (s->saturated || s->lazy) return;
  order_masks(s, older, younger);
  for (int i = 0; i < s->conf_count; i++) {
    for (int k = 0; k < MAX_SLOTS; k++) {
      if (!can_apply(s, k, s->conf[i].applied, older, younger)) continue;
      op_t *w = &ops[s->slot_op[k]];
      uint8_t value[BK_SECTOR_BYTES];
      memcpy(value, s->conf[i].value, BK_SECTOR_BYTES);
      bk_ref_apply(w->kind, value, w->data, w->strb);
      if (conf_add(s, value, s->conf[i].applied | BIT(k)) < 0) {
        /* the states found so far stay as roots of a search made at each check */
        s->lazy = 1;
        stat_lazy++;
        return;
      }
    }
  }
}

/* a drop loses every write that had taken effect, so memory's value stands with any set of the pending
   writes counted as applied, and the others may still act on it */
static void add_store_value(sector_t *s) {
  uint8_t value[BK_SECTOR_BYTES];
  int pending[MAX_SLOTS];
  int count = 0;
  if (s->saturated) return;
  bk_store_read(s->addr, value);
  for (int k = 0; k < MAX_SLOTS; k++)
    if (s->slots & BIT(k)) pending[count++] = k;
  if (count > 6) {
    saturate(s);
    return;
  }
  for (int subset = 0; subset < (1 << count); subset++) {
    mask_t applied = 0;
    for (int i = 0; i < count; i++)
      if (subset & (1 << i)) applied |= BIT(pending[i]);
    if (conf_add(s, value, applied) < 0) {
      saturate(s);
      return;
    }
  }
  close_configs(s);
}

/* lazy search over the states reachable from the roots */

typedef struct {
  uint8_t value[BK_SECTOR_BYTES];
  mask_t applied;
} node_t;

typedef struct {
  uint64_t *keys;
  uint64_t size;
  uint64_t used;
} seen_t;

static int seen_insert(seen_t *set, uint64_t key) {
  if ((set->used + 1) * 2 > set->size) {
    uint64_t *old = set->keys;
    uint64_t old_size = set->size;
    set->size = old_size ? old_size * 2 : 1024;
    set->keys = (uint64_t *)calloc(set->size, sizeof(uint64_t));
    set->used = 0;
    for (uint64_t i = 0; i < old_size; i++)
      if (old[i]) seen_insert(set, old[i]);
    free(old);
  }
  if (!key) key = 1;
  uint64_t i = key & (set->size - 1);
  while (set->keys[i]) {
    if (set->keys[i] == key) return 0;
    i = (i + 1) & (set->size - 1);
  }
  set->keys[i] = key;
  set->used++;
  return 1;
}

/* returns 1 when a state matches, 0 when none does, -1 when the budget ran out; with collect set, every
   state that has all of need applied is added to collect instead */
static int search(sector_t *s, mask_t need, mask_t forbid, const uint8_t *target, sector_t *collect) {
  mask_t older[MAX_SLOTS], younger[MAX_SLOTS];
  seen_t seen = {0, 0, 0};
  node_t *stack = NULL;
  long depth = 0, cap = 0, visits = 0;
  int result = 0;
  order_masks(s, older, younger);
  for (int i = 0; i < s->conf_count; i++) {
    if (s->conf[i].applied & forbid) continue;
    if (!seen_insert(&seen, conf_hash(s->conf[i].value, s->conf[i].applied))) continue;
    if (depth == cap) {
      cap = cap ? cap * 2 : 256;
      stack = (node_t *)realloc(stack, sizeof(node_t) * cap);
    }
    memcpy(stack[depth].value, s->conf[i].value, BK_SECTOR_BYTES);
    stack[depth++].applied = s->conf[i].applied;
  }
  while (depth > 0 && result == 0) {
    node_t node = stack[--depth];
    if (++visits > SEARCH_BUDGET) {
      result = -1;
      break;
    }
    if ((node.applied & need) == need) {
      if (collect) {
        if (conf_add(collect, node.value, 0) < 0) {
          result = -1;
          break;
        }
      } else if (!memcmp(node.value, target, BK_SECTOR_BYTES)) {
        result = 1;
        break;
      }
    }
    for (int k = 0; k < MAX_SLOTS; k++) {
      if ((forbid & BIT(k)) || !can_apply(s, k, node.applied, older, younger)) continue;
      node_t next;
      op_t *w = &ops[s->slot_op[k]];
      memcpy(next.value, node.value, BK_SECTOR_BYTES);
      bk_ref_apply(w->kind, next.value, w->data, w->strb);
      next.applied = node.applied | BIT(k);
      if (!seen_insert(&seen, conf_hash(next.value, next.applied))) continue;
      if (depth == cap) {
        cap = cap ? cap * 2 : 256;
        stack = (node_t *)realloc(stack, sizeof(node_t) * cap);
      }
      stack[depth++] = next;
    }
  }
  free(stack);
  free(seen.keys);
  return result;
}

static void drop_slot(sector_t *s, int slot, int keep_without) {
  mask_t bit = BIT(slot);
  conf_t *old = s->conf;
  int old_count = s->conf_count;
  s->conf = (conf_t *)malloc(sizeof(conf_t) * s->conf_cap);
  s->conf_count = 0;
  for (int i = 0; i < old_count; i++) {
    if (!(old[i].applied & bit) && !keep_without) continue;
    conf_add(s, old[i].value, old[i].applied & ~bit);
  }
  free(old);
  s->slots &= ~bit;
}

/* once every write of a lazy sector has finished and no read is open, its final values become the roots */
static void settle(sector_t *s) {
  mask_t need = 0;
  for (int k = 0; k < MAX_SLOTS; k++) {
    if (!(s->slots & BIT(k))) continue;
    if (!ops[s->slot_op[k]].done) return;
    if (!ops[s->slot_op[k]].optional) need |= BIT(k);
  }
  sector_t result;
  memset(&result, 0, sizeof result);
  result.conf_cap = 4;
  result.conf = (conf_t *)malloc(sizeof(conf_t) * result.conf_cap);
  int found = search(s, need, 0, NULL, &result);
  for (int k = 0; k < MAX_SLOTS; k++)
    if (s->slots & BIT(k)) release_op(s->slot_op[k]);
  s->slots = 0;
  s->lazy = 0;
  free(s->conf);
  s->conf = result.conf;
  s->conf_cap = result.conf_cap;
  s->conf_count = result.conf_count;
  if (found < 0 || s->conf_count == 0) saturate(s);
}

/* a finished write is folded in once no open read started before it finished */
static void fold(sector_t *s) {
  if (s->lazy) {
    if (!s->read_count) settle(s);
    return;
  }
  for (int k = 0; k < MAX_SLOTS; k++) {
    if (!(s->slots & BIT(k))) continue;
    int h = s->slot_op[k];
    if (!ops[h].done) continue;
    int blocked = 0;
    for (int r = 0; r < s->read_count; r++)
      if (ops[s->reads[r]].seq < ops[h].end_seq) blocked = 1;
    if (blocked) continue;
    if (!s->saturated) drop_slot(s, k, ops[h].optional);
    s->slots &= ~BIT(k);
    release_op(h);
    if (!s->saturated) close_configs(s);
  }
}

/* operations */

void bk_ref_init(void) {
  for (int i = 0; i < sector_count; i++) {
    free(sectors[i].conf);
    free(sectors[i].reads);
  }
  free(sectors);
  free(index_table);
  free(ops);
  free(free_ops);
  sectors = NULL;
  index_table = NULL;
  ops = NULL;
  free_ops = NULL;
  sector_count = sector_cap = index_size = op_cap = free_count = 0;
  next_seq = 1;
  stat_checks = stat_saturations = stat_max_configs = stat_lazy = 0;
#if defined(__x86_64__) || defined(__i386__)
  _mm_setcsr(_mm_getcsr() & ~0xe040u);
#else
  fesetround(FE_TONEAREST);
#endif
}

void bk_ref_set_limit(int max_configs) { conf_limit = max_configs; }

int bk_ref_write_begin(int source, uint64_t sector_addr, int kind, const uint8_t *data, uint64_t strb) {
  int si = find_sector(sector_addr, 1);
  int h = new_op();
  sector_t *s = &sectors[si];
  op_t *w = &ops[h];
  w->source = source;
  w->sector = si;
  w->kind = kind;
  w->strb = strb;
  memcpy(w->data, data, BK_SECTOR_BYTES);
  int slot = -1;
  for (int k = 0; k < MAX_SLOTS && slot < 0; k++)
    if (!(s->slots & BIT(k))) slot = k;
  if (slot < 0) {
    /* more writes in flight on one sector than the model tracks */
    saturate(s);
    s->untracked++;
    w->slot = -1;
    return h;
  }
  w->slot = slot;
  s->slots |= BIT(slot);
  s->slot_op[slot] = h;
  close_configs(s);
  if (s->droppable) add_store_value(s);
  return h;
}

/* an aborted write (error response) may or may not have acted */
static int finish_write(int h, int aborted) {
  if (!valid_handle(h) || ops[h].is_read) return BK_REF_BAD_HANDLE;
  op_t *w = &ops[h];
  sector_t *s = &sectors[w->sector];
  if (w->slot < 0) {
    s->untracked--;
    release_op(h);
    return BK_REF_SATURATED;
  }
  if (s->droppable) add_store_value(s);
  w->done = 1;
  w->optional = aborted;
  w->end_seq = next_seq++;
  if (aborted && !s->lazy && !s->saturated) {
    drop_slot(s, w->slot, 1);
    release_op(h);
    close_configs(s);
  }
  fold(s);
  return BK_REF_OK;
}

int bk_ref_write_end(int handle) { return finish_write(handle, 0); }

int bk_ref_write_abort(int handle) { return finish_write(handle, 1); }

int bk_ref_read_begin(int source, uint64_t sector_addr) {
  int si = find_sector(sector_addr, 1);
  int h = new_op();
  sector_t *s = &sectors[si];
  ops[h].is_read = 1;
  ops[h].source = source;
  ops[h].sector = si;
  if (s->read_count == s->read_cap) {
    s->read_cap = s->read_cap ? s->read_cap * 2 : 8;
    s->reads = (int *)realloc(s->reads, sizeof(int) * s->read_cap);
  }
  s->reads[s->read_count++] = h;
  return h;
}

static void remove_read(sector_t *s, int h) {
  for (int r = 0; r < s->read_count; r++) {
    if (s->reads[r] == h) {
      s->reads[r] = s->reads[--s->read_count];
      break;
    }
  }
}

/* which slots an observation must include and exclude */
static void constraints(sector_t *s, const op_t *reader, mask_t *need, mask_t *forbid) {
  *need = 0;
  *forbid = 0;
  for (int k = 0; k < MAX_SLOTS; k++) {
    if (!(s->slots & BIT(k))) continue;
    op_t *w = &ops[s->slot_op[k]];
    if (!reader) {
      if (w->done && !w->optional) *need |= BIT(k);
      continue;
    }
    if (w->done && !w->optional && w->end_seq < reader->seq) *need |= BIT(k);
    if (w->source == reader->source) {
      if (w->seq < reader->seq) {
        if (!w->optional) *need |= BIT(k);
      } else {
        *forbid |= BIT(k);
      }
    }
  }
}

static int match_and_narrow(sector_t *s, const op_t *reader, const uint8_t *data) {
  mask_t need, forbid;
  if (s->droppable) add_store_value(s);
  if (s->saturated) return BK_REF_SATURATED;
  constraints(s, reader, &need, &forbid);
  stat_checks++;
  if (s->lazy) {
    int found = search(s, need, forbid, data, NULL);
    if (found < 0) {
      stat_saturations++;
      return BK_REF_SATURATED;
    }
    return found ? BK_REF_OK : BK_REF_MISMATCH;
  }
  int matches = 0;
  for (int i = 0; i < s->conf_count; i++) {
    conf_t *c = &s->conf[i];
    if ((c->applied & need) != need || (c->applied & forbid)) continue;
    if (memcmp(c->value, data, BK_SECTOR_BYTES)) continue;
    matches++;
  }
  if (!matches) return BK_REF_MISMATCH;

  /* narrowing is skipped while another read is open, because that read may have taken an older value */
  if (s->read_count == 0) {
    int keep = 0;
    for (int i = 0; i < s->conf_count; i++) {
      conf_t *c = &s->conf[i];
      if ((c->applied & need) == need && !(c->applied & forbid) && !memcmp(c->value, data, BK_SECTOR_BYTES))
        s->conf[keep++] = *c;
    }
    s->conf_count = keep;
    close_configs(s);
  }
  return BK_REF_OK;
}

/* a write the model could not track may still act, so it keeps the sector saturated */
static int resync_if_quiet(sector_t *s, const uint8_t *data) {
  if (s->slots || s->read_count || s->untracked) return 0;
  s->saturated = 0;
  s->lazy = 0;
  s->conf_count = 0;
  conf_add(s, data, 0);
  return 1;
}

int bk_ref_read_end(int handle, const uint8_t *data) {
  if (!valid_handle(handle) || !ops[handle].is_read) return BK_REF_BAD_HANDLE;
  op_t *r = &ops[handle];
  sector_t *s = &sectors[r->sector];
  int result;
  remove_read(s, handle);
  if (s->saturated) {
    resync_if_quiet(s, data);
    result = BK_REF_SATURATED;
  } else {
    result = match_and_narrow(s, r, data);
  }
  release_op(handle);
  fold(s);
  return result;
}

void bk_ref_read_cancel(int handle) {
  if (!valid_handle(handle) || !ops[handle].is_read) return;
  sector_t *s = &sectors[ops[handle].sector];
  remove_read(s, handle);
  release_op(handle);
  fold(s);
}

int bk_ref_observe(uint64_t sector_addr, const uint8_t *data) {
  int si = find_sector(sector_addr, 1);
  sector_t *s = &sectors[si];
  if (s->saturated) {
    resync_if_quiet(s, data);
    return BK_REF_SATURATED;
  }
  return match_and_narrow(s, NULL, data);
}

int bk_ref_final(uint64_t sector_addr, const uint8_t *data) {
  int si = find_sector(sector_addr, 0);
  if (si < 0) {
    uint8_t pattern[BK_SECTOR_BYTES];
    bk_store_pattern(sector_addr, pattern);
    return memcmp(pattern, data, BK_SECTOR_BYTES) ? BK_REF_MISMATCH : BK_REF_OK;
  }
  sector_t *s = &sectors[si];
  if (s->slots || s->read_count) return BK_REF_ORDER;
  if (s->saturated) return BK_REF_SATURATED;
  return match_and_narrow(s, NULL, data);
}

/* after a reset every copy is lost and the store holds the only value */
void bk_ref_resync_all(void) {
  for (int i = 0; i < sector_count; i++) {
    sector_t *s = &sectors[i];
    uint8_t value[BK_SECTOR_BYTES];
    bk_store_read(s->addr, value);
    s->slots = 0;
    s->read_count = 0;
    s->saturated = 0;
    s->untracked = 0;
    s->lazy = 0;
    s->conf_count = 0;
    conf_add(s, value, 0);
  }
  for (int h = 0; h < op_cap; h++)
    if (ops[h].in_use) release_op(h);
}

/* an invalidate drops dirty device-bias data, so the older value in memory becomes legal again */
void bk_ref_allow_store(uint64_t sector_addr) { add_store_value(&sectors[find_sector(sector_addr, 1)]); }

/* while set, a drop may happen at any time, so memory's value stays legal throughout */
void bk_ref_set_droppable(uint64_t sector_addr, int on) {
  sector_t *s = &sectors[find_sector(sector_addr, 1)];
  s->droppable = on;
  add_store_value(s);
}

int bk_ref_sector_count(void) { return sector_count; }

uint64_t bk_ref_sector_addr(int index) { return (index >= 0 && index < sector_count) ? sectors[index].addr : 0; }

int bk_ref_pending(uint64_t sector_addr) {
  int si = find_sector(sector_addr, 0);
  if (si < 0) return 0;
  return __builtin_popcountll(sectors[si].slots) + sectors[si].read_count;
}

int bk_ref_configs(uint64_t sector_addr) {
  int si = find_sector(sector_addr, 0);
  return si < 0 ? 1 : sectors[si].conf_count;
}

void bk_ref_stats(long *checks, long *saturations, long *max_configs) {
  *checks = stat_checks;
  *saturations = stat_saturations;
  *max_configs = stat_max_configs;
}

static void print_value(const char *label, const uint8_t *value) {
  printf("  %s", label);
  for (int b = BK_SECTOR_BYTES - 1; b >= 0; b--) {
    printf("%02x", value[b]);
    if (b && !(b % 16)) printf("_");
  }
  printf("\n");
}

void bk_ref_explain(uint64_t sector_addr, const uint8_t *seen) {
  int si = find_sector(sector_addr, 0);
  printf("reference model, sector 0x%012llx\n", (unsigned long long)sector_addr);
  if (seen) print_value("seen     ", seen);
  if (si < 0) return;
  sector_t *s = &sectors[si];
  printf("  %d %s, %d writes pending, %d reads open%s\n", s->conf_count,
         s->lazy ? "search roots" : "legal values",
         __builtin_popcountll(s->slots), s->read_count, s->saturated ? ", saturated" : "");
  for (int i = 0; i < s->conf_count && i < 4; i++) {
    char label[32];
    snprintf(label, sizeof label, "legal %016llx ", (unsigned long long)s->conf[i].applied);
    print_value(label, s->conf[i].value);
  }
  for (int k = 0; k < MAX_SLOTS; k++) {
    if (!(s->slots & BIT(k))) continue;
    op_t *w = &ops[s->slot_op[k]];
    printf("  slot %d: source %d seq %llu kind %d strb %016llx%s\n", k, w->source,
           (unsigned long long)w->seq, w->kind, (unsigned long long)w->strb, w->done ? " done" : "");
  }
}
