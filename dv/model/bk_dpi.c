#include <string.h>

#include "svdpi.h"
#include "bk_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static void to_bytes(const svBitVecVal *vector, uint8_t *bytes) {
  for (int w = 0; w < BK_SECTOR_BYTES / 4; w++)
    for (int b = 0; b < 4; b++) bytes[w * 4 + b] = (uint8_t)(vector[w] >> (8 * b));
}

static void from_bytes(const uint8_t *bytes, svBitVecVal *vector) {
  for (int w = 0; w < BK_SECTOR_BYTES / 4; w++) {
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) word |= (uint32_t)bytes[w * 4 + b] << (8 * b);
    vector[w] = word;
  }
}

int bk_dpi_init(long long seed) {
  bk_store_seed((uint64_t)seed);
  bk_ref_init();
  return bk_ref_fp_env_ok();
}

void bk_dpi_set_limit(int max_configs) { bk_ref_set_limit(max_configs); }

int bk_dpi_write_begin(int source, long long sector_addr, int kind, const svBitVecVal *data, long long strb) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(data, bytes);
  return bk_ref_write_begin(source, (uint64_t)sector_addr, kind, bytes, (uint64_t)strb);
}

int bk_dpi_write_end(int handle) { return bk_ref_write_end(handle); }

int bk_dpi_write_abort(int handle) { return bk_ref_write_abort(handle); }

int bk_dpi_read_begin(int source, long long sector_addr) {
  return bk_ref_read_begin(source, (uint64_t)sector_addr);
}

int bk_dpi_read_end(int handle, const svBitVecVal *data) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(data, bytes);
  return bk_ref_read_end(handle, bytes);
}

void bk_dpi_read_cancel(int handle) { bk_ref_read_cancel(handle); }

int bk_dpi_observe(long long sector_addr, const svBitVecVal *data) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(data, bytes);
  return bk_ref_observe((uint64_t)sector_addr, bytes);
}

int bk_dpi_final(long long sector_addr, const svBitVecVal *data) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(data, bytes);
  return bk_ref_final((uint64_t)sector_addr, bytes);
}

void bk_dpi_resync(void) { bk_ref_resync_all(); }

void bk_dpi_allow_store(long long sector_addr) { bk_ref_allow_store((uint64_t)sector_addr); }

void bk_dpi_set_droppable(long long sector_addr, int on) { bk_ref_set_droppable((uint64_t)sector_addr, on); }

int bk_dpi_sector_count(void) { return bk_ref_sector_count(); }

long long bk_dpi_sector_addr(int index) { return (long long)bk_ref_sector_addr(index); }

int bk_dpi_pending(long long sector_addr) { return bk_ref_pending((uint64_t)sector_addr); }

void bk_dpi_explain(long long sector_addr, const svBitVecVal *seen) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(seen, bytes);
  bk_ref_explain((uint64_t)sector_addr, bytes);
}

void bk_dpi_stats(long long *checks, long long *saturations, long long *max_configs) {
  long c, s, m;
  bk_ref_stats(&c, &s, &m);
  *checks = c;
  *saturations = s;
  *max_configs = m;
}

void bk_dpi_store_read(long long sector_addr, svBitVecVal *data) {
  uint8_t bytes[BK_SECTOR_BYTES];
  bk_store_read((uint64_t)sector_addr, bytes);
  from_bytes(bytes, data);
}

void bk_dpi_store_write(long long sector_addr, const svBitVecVal *data, long long strb) {
  uint8_t bytes[BK_SECTOR_BYTES];
  to_bytes(data, bytes);
  bk_store_write((uint64_t)sector_addr, bytes, (uint64_t)strb);
}

/* binary32 encoding of a small integer, for exact addends */
int bk_dpi_fp32_of_int(int value) {
  float f = (float)value;
  uint32_t bits;
  memcpy(&bits, &f, 4);
  return (int)bits;
}

int bk_dpi_fp32_add(int old_bits, int addend_bits) {
  uint8_t value[BK_SECTOR_BYTES] = {0}, data[BK_SECTOR_BYTES] = {0};
  memcpy(value, &old_bits, 4);
  memcpy(data, &addend_bits, 4);
  bk_ref_apply(BK_REF_ADD_FP32, value, data, 0xf);
  int result;
  memcpy(&result, value, 4);
  return result;
}

#ifdef __cplusplus
}
#endif
