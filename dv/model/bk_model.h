#ifndef BK_MODEL_H
#define BK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BK_SECTOR_BYTES 64

enum bk_ref_kind {
  BK_REF_WRITE = 1,
  BK_REF_ADD_FP32 = 2,
  BK_REF_ADD_INT32 = 3
};

enum bk_ref_result {
  BK_REF_OK = 0,
  BK_REF_MISMATCH = 1,
  BK_REF_ORDER = 2,
  BK_REF_SATURATED = 3,
  BK_REF_BAD_HANDLE = 4
};

/* backing store shared by the host and device memory models */
void bk_store_seed(uint64_t seed);
void bk_store_pattern(uint64_t sector_addr, uint8_t *out);
void bk_store_read(uint64_t sector_addr, uint8_t *out);
void bk_store_write(uint64_t sector_addr, const uint8_t *data, uint64_t strb);
int bk_store_count(void);
uint64_t bk_store_nth(int index);

/* reference model */
void bk_ref_init(void);
int bk_ref_fp_env_ok(void);
void bk_ref_apply(int kind, uint8_t *value, const uint8_t *data, uint64_t strb);
int bk_ref_write_begin(int source, uint64_t sector_addr, int kind, const uint8_t *data, uint64_t strb);
int bk_ref_write_end(int handle);
int bk_ref_write_abort(int handle);
int bk_ref_read_begin(int source, uint64_t sector_addr);
int bk_ref_read_end(int handle, const uint8_t *data);
void bk_ref_read_cancel(int handle);
int bk_ref_observe(uint64_t sector_addr, const uint8_t *data);
int bk_ref_final(uint64_t sector_addr, const uint8_t *data);
void bk_ref_resync_all(void);
void bk_ref_allow_store(uint64_t sector_addr);
void bk_ref_set_droppable(uint64_t sector_addr, int on);
int bk_ref_sector_count(void);
uint64_t bk_ref_sector_addr(int index);
int bk_ref_pending(uint64_t sector_addr);
int bk_ref_configs(uint64_t sector_addr);
void bk_ref_set_limit(int max_configs);
void bk_ref_stats(long *checks, long *saturations, long *max_configs);
void bk_ref_explain(uint64_t sector_addr, const uint8_t *seen);

#ifdef __cplusplus
}
#endif

#endif
