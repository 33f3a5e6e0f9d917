#include <stdio.h>
#include <string.h>

#include "bk_model.h"

static int failures;

#define EXPECT(cond, what)                              \
  do {                                                  \
    if (!(cond)) {                                      \
      printf("FAIL line %d: %s\n", __LINE__, what);    \
      failures++;                                       \
    }                                                   \
  } while (0)

static void fill_word(uint8_t *value, int lane, uint32_t word) { memcpy(value + lane * 4, &word, 4); }

static uint32_t word_of(const uint8_t *value, int lane) {
  uint32_t word;
  memcpy(&word, value + lane * 4, 4);
  return word;
}

static uint32_t fp_add(uint32_t a, uint32_t b) {
  uint8_t value[BK_SECTOR_BYTES] = {0}, data[BK_SECTOR_BYTES] = {0};
  fill_word(value, 0, a);
  fill_word(data, 0, b);
  bk_ref_apply(BK_REF_ADD_FP32, value, data, 0xf);
  return word_of(value, 0);
}

static void arithmetic(void) {
  static const struct {
    uint32_t a, b, sum;
    const char *what;
  } cases[] = {
      {0x3f800000, 0x33800000, 0x3f800000, "tie to even, down"},
      {0x3f800001, 0x33800000, 0x3f800002, "tie to even, up"},
      {0x3f800000, 0x33800001, 0x3f800001, "above half rounds up"},
      {0x00000001, 0x00000001, 0x00000002, "subnormal sum kept"},
      {0x00800000, 0x80000001, 0x007fffff, "normal minus ulp gives subnormal"},
      {0x00000000, 0x80000000, 0x00000000, "+0 + -0"},
      {0x80000000, 0x80000000, 0x80000000, "-0 + -0"},
      {0x3f800000, 0xbf800000, 0x00000000, "x - x is +0"},
      {0x7f7fffff, 0x7f7fffff, 0x7f800000, "overflow to infinity"},
      {0x7f800000, 0xff800000, 0x7fc00000, "inf - inf is the canonical NaN"},
      {0x7f800001, 0x3f800000, 0x7fc00000, "signalling NaN operand"},
      {0xffc12345, 0x3f800000, 0x7fc00000, "NaN payload dropped"},
      {0x4b800000, 0x3f800000, 0x4b800000, "2^24 + 1 ties to even"},
  };
  for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    uint32_t got = fp_add(cases[i].a, cases[i].b);
    if (got != cases[i].sum) {
      printf("FAIL fp32 %s: %08x + %08x = %08x, expected %08x\n", cases[i].what, cases[i].a, cases[i].b, got,
             cases[i].sum);
      failures++;
    }
  }

  uint8_t value[BK_SECTOR_BYTES] = {0}, data[BK_SECTOR_BYTES] = {0};
  fill_word(value, 0, 0x7fffffff);
  fill_word(value, 1, 0xffffffff);
  fill_word(value, 2, 5);
  fill_word(data, 0, 1);
  fill_word(data, 1, 1);
  fill_word(data, 2, 7);
  bk_ref_apply(BK_REF_ADD_INT32, value, data, 0x0ff);
  EXPECT(word_of(value, 0) == 0x80000000u, "int32 wrap to negative");
  EXPECT(word_of(value, 1) == 0, "int32 wrap to zero");
  EXPECT(word_of(value, 2) == 5, "lane without strobe unchanged");

  memset(value, 0x11, sizeof value);
  memset(data, 0xaa, sizeof data);
  bk_ref_apply(BK_REF_WRITE, value, data, 0x8000000000000001ull);
  EXPECT(value[0] == 0xaa && value[63] == 0xaa && value[1] == 0x11, "byte strobes");
}

static void write_value(uint8_t *out, uint8_t fill) { memset(out, fill, BK_SECTOR_BYTES); }

static void ordering(void) {
  const uint64_t a = 0x1000, b = 0x1040, c = 0x1080, d = 0x10c0;
  uint8_t initial[BK_SECTOR_BYTES], v1[BK_SECTOR_BYTES], v2[BK_SECTOR_BYTES], seen[BK_SECTOR_BYTES];
  const uint64_t all = ~0ull;

  /* same source: a read after a write sees it, a read before does not */
  bk_store_pattern(a, initial);
  write_value(v1, 0x5a);
  int r0 = bk_ref_read_begin(0, a);
  int w = bk_ref_write_begin(0, a, BK_REF_WRITE, v1, all);
  int r1 = bk_ref_read_begin(0, a);
  int rx = bk_ref_read_begin(1, a);
  EXPECT(bk_ref_read_end(r1, initial) == BK_REF_MISMATCH, "younger read must see the write");
  r1 = bk_ref_read_begin(0, a);
  EXPECT(bk_ref_read_end(r1, v1) == BK_REF_OK, "younger read sees the write");
  EXPECT(bk_ref_read_end(r0, v1) == BK_REF_MISMATCH, "older read must not see the write");
  r0 = bk_ref_read_begin(2, a);
  EXPECT(bk_ref_write_end(w) == BK_REF_OK, "write end");
  EXPECT(bk_ref_read_end(r0, initial) == BK_REF_OK, "read open across the write may return the old value");
  EXPECT(bk_ref_read_end(rx, v1) == BK_REF_OK, "other source may see the new value");
  int late = bk_ref_read_begin(3, a);
  EXPECT(bk_ref_read_end(late, initial) == BK_REF_MISMATCH, "read after completion sees the write");
  late = bk_ref_read_begin(3, a);
  EXPECT(bk_ref_read_end(late, v1) == BK_REF_OK, "read after completion");

  /* two inexact adds from two sources: either order, then narrowed */
  uint8_t add1[BK_SECTOR_BYTES] = {0}, add2[BK_SECTOR_BYTES] = {0}, base[BK_SECTOR_BYTES] = {0};
  fill_word(base, 0, 0x3f800000);
  int wb = bk_ref_write_begin(9, b, BK_REF_WRITE, base, 0xf);
  bk_ref_write_end(wb);
  fill_word(add1, 0, 0x33800000);
  fill_word(add2, 0, 0x33800000);
  int p = bk_ref_write_begin(0, b, BK_REF_ADD_FP32, add1, 0xf);
  int q = bk_ref_write_begin(1, b, BK_REF_ADD_FP32, add2, 0xf);
  bk_ref_write_end(p);
  bk_ref_write_end(q);
  EXPECT(bk_ref_configs(b) == 1, "1 + tiny + tiny rounds the same in both orders");
  bk_store_pattern(b, seen);
  fill_word(seen, 0, 0x3f800000);
  int rb = bk_ref_read_begin(4, b);
  EXPECT(bk_ref_read_end(rb, seen) == BK_REF_OK, "two ties to even stay at 1.0");

  fill_word(add1, 0, 0x4b800000);
  fill_word(add2, 0, 0xcb800000);
  uint8_t tiny[BK_SECTOR_BYTES] = {0};
  fill_word(tiny, 0, 0x3f800000);
  p = bk_ref_write_begin(0, b, BK_REF_ADD_FP32, add1, 0xf);
  q = bk_ref_write_begin(1, b, BK_REF_ADD_FP32, add2, 0xf);
  int t = bk_ref_write_begin(2, b, BK_REF_ADD_FP32, tiny, 0xf);
  bk_ref_write_end(p);
  bk_ref_write_end(q);
  bk_ref_write_end(t);
  EXPECT(bk_ref_configs(b) >= 2, "non-associative adds leave several legal values");
  fill_word(seen, 0, 0x40400000);
  int bad = bk_ref_read_begin(5, b);
  EXPECT(bk_ref_read_end(bad, seen) == BK_REF_MISMATCH, "3.0 is not a legal sum");
  fill_word(seen, 0, 0x40000000);
  int ok = bk_ref_read_begin(5, b);
  EXPECT(bk_ref_read_end(ok, seen) == BK_REF_OK, "2.0 is a legal sum");
  EXPECT(bk_ref_configs(b) == 1, "observation narrows the set");
  fill_word(seen, 0, 0x3f800000);
  ok = bk_ref_read_begin(6, b);
  EXPECT(bk_ref_read_end(ok, seen) == BK_REF_MISMATCH, "after narrowing 1.0 is no longer legal");

  /* same-source completion order */
  write_value(v1, 1);
  write_value(v2, 2);
  int first = bk_ref_write_begin(7, c, BK_REF_WRITE, v1, all);
  int second = bk_ref_write_begin(7, c, BK_REF_WRITE, v2, all);
  EXPECT(bk_ref_write_end(second) == BK_REF_OK, "younger write may respond first");
  uint8_t between[BK_SECTOR_BYTES];
  memcpy(between, v1, sizeof between);
  int rc = bk_ref_read_begin(8, c);
  EXPECT(bk_ref_read_end(rc, between) == BK_REF_MISMATCH, "the older write cannot be the last one");
  bk_ref_write_end(first);
  EXPECT(bk_ref_observe(c, v2) == BK_REF_OK, "observe the younger value");
  EXPECT(bk_ref_observe(c, v1) == BK_REF_MISMATCH, "observe the older value after both");

  /* an aborted write may or may not have acted */
  write_value(v1, 0x77);
  bk_store_pattern(d, initial);
  int ab = bk_ref_write_begin(3, d, BK_REF_WRITE, v1, all);
  bk_ref_write_abort(ab);
  EXPECT(bk_ref_configs(d) == 2, "abort keeps both values");
  EXPECT(bk_ref_final(d, initial) == BK_REF_OK, "final value without the aborted write");
  EXPECT(bk_ref_final(d, v1) == BK_REF_MISMATCH, "narrowed by the final check");
}

/* many unordered adds push a sector into lazy search, and it settles once they finish */
static void lazy_search(void) {
  const uint64_t e = 0x2000;
  uint8_t base[BK_SECTOR_BYTES], seen[BK_SECTOR_BYTES];
  int handles[20];
  bk_ref_set_limit(64);
  bk_store_pattern(e, base);
  for (int i = 0; i < 20; i++) {
    uint8_t add[BK_SECTOR_BYTES] = {0};
    fill_word(add, 0, 1u << i);
    handles[i] = bk_ref_write_begin(i, e, BK_REF_ADD_INT32, add, 0xf);
  }
  long checks, saturations, max_configs;
  bk_ref_stats(&checks, &saturations, &max_configs);
  EXPECT(saturations == 0 && max_configs == 64, "twenty adds outgrow a limit of 64 without saturating");

  memcpy(seen, base, sizeof seen);
  fill_word(seen, 0, word_of(base, 0) + 0x5);
  int r = bk_ref_read_begin(30, e);
  EXPECT(bk_ref_read_end(r, seen) == BK_REF_OK, "any subset of the adds is legal");
  fill_word(seen, 0, word_of(base, 0) + 0x100000);
  r = bk_ref_read_begin(30, e);
  EXPECT(bk_ref_read_end(r, seen) == BK_REF_MISMATCH, "an addend never issued is not");
  fill_word(seen, 0, word_of(base, 0) + 0x4);
  r = bk_ref_read_begin(2, e);
  EXPECT(bk_ref_read_end(r, seen) == BK_REF_OK, "a source sees its own add");
  fill_word(seen, 0, word_of(base, 0) + 0x1);
  r = bk_ref_read_begin(2, e);
  EXPECT(bk_ref_read_end(r, seen) == BK_REF_MISMATCH, "a source must see its own add");

  for (int i = 0; i < 20; i++) bk_ref_write_end(handles[i]);
  EXPECT(bk_ref_configs(e) == 1 && bk_ref_pending(e) == 0, "settled to one value");
  fill_word(seen, 0, word_of(base, 0) + 0xfffff);
  EXPECT(bk_ref_final(e, seen) == BK_REF_OK, "every add is counted");

  const uint64_t g = 0x2040;
  int many[70];
  for (int i = 0; i < 70; i++) {
    uint8_t add[BK_SECTOR_BYTES] = {0};
    fill_word(add, 0, 1);
    many[i] = bk_ref_write_begin(i, g, BK_REF_ADD_INT32, add, 0xf);
  }
  bk_ref_stats(&checks, &saturations, &max_configs);
  EXPECT(saturations == 1, "more writes in flight than slots saturate");
  for (int i = 0; i < 70; i++) bk_ref_write_end(many[i]);
  memset(seen, 0, sizeof seen);
  EXPECT(bk_ref_observe(g, seen) == BK_REF_SATURATED, "saturated sector resyncs");
  EXPECT(bk_ref_observe(g, seen) == BK_REF_OK, "after resync the observed value holds");
  bk_ref_set_limit(4096);
}

static void reset(void) {
  const uint64_t f = 0x3000;
  uint8_t v1[BK_SECTOR_BYTES], stored[BK_SECTOR_BYTES];
  write_value(v1, 0x42);
  int w = bk_ref_write_begin(0, f, BK_REF_WRITE, v1, ~0ull);
  bk_ref_write_end(w);
  write_value(stored, 0x24);
  bk_store_write(f, stored, ~0ull);
  bk_ref_resync_all();
  EXPECT(bk_ref_final(f, stored) == BK_REF_OK, "after reset the store value holds");
  EXPECT(bk_ref_final(f, v1) == BK_REF_MISMATCH, "after reset the cached write is gone");
}

/* an invalidate may drop a device-bias write, so memory's older value becomes legal beside it */
static void dropped(void) {
  const uint64_t f = 0x4000;
  uint8_t old_value[BK_SECTOR_BYTES], written[BK_SECTOR_BYTES], other[BK_SECTOR_BYTES];
  write_value(old_value, 0x31);
  write_value(written, 0x32);
  write_value(other, 0x33);
  bk_store_write(f, old_value, ~0ull);
  int w = bk_ref_write_begin(0, f, BK_REF_WRITE, written, ~0ull);
  bk_ref_write_end(w);
  EXPECT(bk_ref_observe(f, old_value) == BK_REF_MISMATCH, "a completed write cannot be undone");
  bk_ref_allow_store(f);
  EXPECT(bk_ref_observe(f, other) == BK_REF_MISMATCH, "a dropped write allows only the value in memory");
  EXPECT(bk_ref_observe(f, old_value) == BK_REF_OK, "a dropped write allows the value in memory");
  EXPECT(bk_ref_observe(f, written) == BK_REF_MISMATCH, "once memory's value is seen the write stays lost");

  /* while droppable, a write may be lost before or after it completes, and a later one acts on memory's value */
  const uint64_t g = 0x5000;
  uint8_t later[BK_SECTOR_BYTES], merged[BK_SECTOR_BYTES];
  write_value(later, 0x34);
  memcpy(merged, old_value, BK_SECTOR_BYTES);
  memset(merged, 0x34, 8);
  bk_store_write(g, old_value, ~0ull);
  bk_ref_set_droppable(g, 1);
  w = bk_ref_write_begin(1, g, BK_REF_WRITE, written, ~0ull);
  bk_ref_write_end(w);
  w = bk_ref_write_begin(1, g, BK_REF_WRITE, later, 0xffull);
  bk_ref_write_end(w);
  EXPECT(bk_ref_observe(g, merged) == BK_REF_OK, "a write after a drop acts on memory's value");
  EXPECT(bk_ref_observe(g, other) == BK_REF_MISMATCH, "a drop allows no other value");
  bk_ref_set_droppable(g, 0);
}

int bk_ref_selftest(void) {
  bk_store_seed(1);
  bk_ref_init();
  EXPECT(bk_ref_fp_env_ok(), "round to nearest, no flush to zero");
  arithmetic();
  ordering();
  lazy_search();
  reset();
  dropped();
  if (failures) {
    printf("%d failures\n", failures);
    return 1;
  }
  printf("PASS\n");
  return 0;
}
