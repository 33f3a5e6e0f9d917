#define _XOPEN_SOURCE 700
#include <stdint.h>
#include <stdio.h>
#include <ucontext.h>

#include "../../sw/bk_cache_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* the test runs on its own stack and switches back to the testbench for every access, because an
   exported task that waits for the clock is not portable across simulators */

enum action {
  ACT_END = 0,
  ACT_READ = 1,
  ACT_WRITE = 2,
  ACT_WAIT = 3,
  ACT_STIM = 4,
  ACT_COUNTER = 5,
  ACT_IRQ = 6
};

/* stimulus codes, decoded by the testbench */
enum stimulus {
  STIM_WRITE_LINE = 1,
  STIM_READ_SECTOR = 2,
  STIM_GRANT_ERROR = 3,
  STIM_IDLE_GRANT = 4,
  STIM_WRONG_SECTOR = 5,
  STIM_MEM_ERRORS = 6,
  STIM_SNOOP = 7,
  STIM_UPGRADE = 8,
  STIM_IDLE_WB_ACK = 9
};

/* counter names and numbers as the specification's Counters table gives them */
static const struct {
  const char *name;
  uint32_t header_index;
  int table_index;
} counters[] = {
    {"hits", BK_CNT_HITS, 0},
    {"misses", BK_CNT_MISSES, 1},
    {"host fills", BK_CNT_FILLS_HOST, 2},
    {"memory fills", BK_CNT_FILLS_MEM, 3},
    {"host write-backs", BK_CNT_WB_HOST, 4},
    {"memory write-backs", BK_CNT_WB_MEM, 5},
    {"upgrades", BK_CNT_UPGRADES, 6},
    {"snoops", BK_CNT_SNOOPS, 7},
    {"snoop data", BK_CNT_SNOOP_DATA, 8},
    {"victim hits", BK_CNT_VICTIM_HITS, 9},
    {"flips", BK_CNT_FLIPS, 10},
    {"errors", BK_CNT_ERRORS, 11},
};

#define TABLE_COUNTERS ((int)(sizeof counters / sizeof counters[0]))

static ucontext_t bench_context;
static ucontext_t test_context;
static char test_stack[1 << 17];

static int instance;
static int finished;
static int failures;
static int request_kind;
static uint32_t request_addr;
static uint32_t request_data;
static uint32_t result_data;
static uint32_t result_high;
static int result_error;

static void yield(int kind, uint32_t addr, uint32_t data) {
  request_kind = kind;
  request_addr = addr;
  request_data = data;
  swapcontext(&test_context, &bench_context);
}

static void fail(const char *what, uint64_t seen, uint64_t expected) {
  failures++;
  printf("register header test, instance %d: %s is 0x%llx, expected 0x%llx\n", instance, what,
         (unsigned long long)seen, (unsigned long long)expected);
}

static void check(const char *what, uint64_t seen, uint64_t expected) {
  if (seen != expected) fail(what, seen, expected);
}

static uint32_t rd(uint32_t offset) {
  yield(ACT_READ, offset, 0);
  if (result_error) fail("PSLVERR of a read", offset, 0);
  return result_data;
}

static void wr(uint32_t offset, uint32_t value) {
  yield(ACT_WRITE, offset, value);
  if (result_error) fail("PSLVERR of a write", offset, 0);
}

static void stim(int code, uint32_t argument) { yield(ACT_STIM, (uint32_t)code, argument); }

static int irq(void) {
  yield(ACT_IRQ, 0, 0);
  return (int)result_data;
}

static uint32_t poll(uint32_t offset, uint32_t bit, const char *what) {
  uint32_t value = rd(offset);
  for (int tries = 0; !(value & bit) && tries < 20000; tries++) {
    yield(ACT_WAIT, 0, 16);
    value = rd(offset);
  }
  if (!(value & bit)) fail(what, value, bit);
  return value;
}

static uint64_t error_address(void) {
  uint32_t low = rd(BK_REG_ERR_ADDR_LO);
  uint32_t high = (rd(BK_REG_ERR_ADDR_HI) & BK_ERR_ADDR_HI_MASK) >> BK_ERR_ADDR_HI_SHIFT;
  return ((uint64_t)high << 32) | low;
}

/* an error of one code: its status bit, the error interrupt, then both cleared */
static void expect_error(int code, uint64_t address, uint32_t count) {
  char what[64];
  snprintf(what, sizeof what, "ERR_STATUS after error %d", code);
  uint32_t status = rd(BK_REG_ERR_STATUS);
  check(what, status, BK_ERR_BIT(code));
  check("ERR_STATUS outside its mask", status & ~BK_ERR_STATUS_MASK, 0);
  snprintf(what, sizeof what, "ERR_ADDR after error %d", code);
  check(what, error_address(), address);
  check("ERR_COUNT", rd(BK_REG_ERR_COUNT), count);
  check("IRQ_STATUS error bit", rd(BK_REG_IRQ_STATUS) & BK_IRQ_ERROR, BK_IRQ_ERROR);
  check("irq with the error interrupt enabled", (uint64_t)irq(), 1);
  wr(BK_REG_ERR_STATUS, BK_ERR_BIT(code));
  check("ERR_STATUS after clearing", rd(BK_REG_ERR_STATUS), 0);
  wr(BK_REG_IRQ_STATUS, BK_IRQ_ERROR);
  check("irq after clearing IRQ_STATUS", (uint64_t)irq(), 0);
}

static void set_range(uint64_t first_line, uint64_t last_line) {
  uint64_t first = first_line << BK_LINE_SHIFT;
  uint64_t last = last_line << BK_LINE_SHIFT;
  check("line address field", BK_MAINT_LO_ADDR_SHIFT, BK_LINE_SHIFT);
  wr(BK_REG_MAINT_START_LO, (uint32_t)first & BK_MAINT_LO_ADDR_MASK);
  wr(BK_REG_MAINT_START_HI, ((uint32_t)(first >> 32) << BK_MAINT_HI_ADDR_SHIFT) & BK_MAINT_HI_ADDR_MASK);
  wr(BK_REG_MAINT_END_LO, (uint32_t)last & BK_MAINT_LO_ADDR_MASK);
  wr(BK_REG_MAINT_END_HI, ((uint32_t)(last >> 32) << BK_MAINT_HI_ADDR_SHIFT) & BK_MAINT_HI_ADDR_MASK);
  check("MAINT_START_LO", rd(BK_REG_MAINT_START_LO), (uint32_t)first & 0xffffff00u);
  check("MAINT_START_HI", rd(BK_REG_MAINT_START_HI), (uint32_t)(first >> 32) & 0xffffu);
  check("MAINT_END_LO", rd(BK_REG_MAINT_END_LO), (uint32_t)last & 0xffffff00u);
  check("MAINT_END_HI", rd(BK_REG_MAINT_END_HI), (uint32_t)(last >> 32) & 0xffffu);
}

static void flush(uint64_t first_line, uint64_t last_line) {
  set_range(first_line, last_line);
  wr(BK_REG_MAINT_CMD, BK_MAINT_CMD_FLUSH);
  poll(BK_REG_MAINT_STATUS, BK_MAINT_STATUS_DONE, "MAINT_STATUS.done after a flush");
  check("MAINT_STATUS.busy after done", rd(BK_REG_MAINT_STATUS) & BK_MAINT_STATUS_BUSY, 0);
  wr(BK_REG_MAINT_STATUS, BK_MAINT_STATUS_DONE | BK_MAINT_STATUS_REFUSED);
}

static void flip(uint32_t page, int to_device) {
  wr(BK_REG_FLIP_PAGE, (page << BK_FLIP_PAGE_SHIFT) & BK_FLIP_PAGE_MASK);
  check("FLIP_PAGE", rd(BK_REG_FLIP_PAGE), page & 0xffffu);
  wr(BK_REG_FLIP_CMD, BK_FLIP_CMD_GO | (to_device ? BK_FLIP_CMD_TO_DEVICE : 0));
  check("STATUS.flip_busy after a flip command", rd(BK_REG_STATUS) & BK_STATUS_FLIP_BUSY, BK_STATUS_FLIP_BUSY);
  check("FLIP_STATUS.busy after a flip command", rd(BK_REG_FLIP_STATUS) & BK_FLIP_STATUS_BUSY,
        BK_FLIP_STATUS_BUSY);
  poll(BK_REG_FLIP_STATUS, BK_FLIP_STATUS_DONE, "FLIP_STATUS.done after a flip");
  check("FLIP_STATUS.busy after done", rd(BK_REG_FLIP_STATUS) & BK_FLIP_STATUS_BUSY, 0);
  check("FLIP_STATUS.refused after an accepted flip", rd(BK_REG_FLIP_STATUS) & BK_FLIP_STATUS_REFUSED, 0);
  wr(BK_REG_FLIP_STATUS, BK_FLIP_STATUS_DONE);
}

static void test_program(void) {
  const uint64_t window = 0x250000000ull;
  const uint32_t page = 0x00a7;
  const uint64_t page_line = (window + ((uint64_t)page << BK_PAGE_SHIFT)) >> BK_LINE_SHIFT;
  const uint32_t error_line = 0x51234567u;
  const uint32_t flush_line = 0x71000020u;
  uint32_t errors = 0;
  uint32_t value;

  /* identification */
  check("ID", rd(BK_REG_ID), BK_ID_VALUE);
  check("AGENT", (rd(BK_REG_AGENT) & BK_AGENT_ID_MASK) >> BK_AGENT_ID_SHIFT, (uint64_t)instance);
  check("STATUS", rd(BK_REG_STATUS), BK_STATUS_INIT_DONE);
  yield(ACT_READ, BK_REG_CNT_LO(BK_CNT_COUNT), 0);
  check("PSLVERR of CNT_LO past the last counter", (uint64_t)result_error, 1);

  /* single-bit fields sit at their shifts */
  static const struct {
    const char *name;
    uint32_t bit;
    int shift;
    uint32_t spec_bit;
  } bits[] = {
      {"STATUS.init_done", BK_STATUS_INIT_DONE, BK_STATUS_INIT_DONE_SHIFT, 1u << 0},
      {"STATUS.maint_busy", BK_STATUS_MAINT_BUSY, BK_STATUS_MAINT_BUSY_SHIFT, 1u << 1},
      {"STATUS.flip_busy", BK_STATUS_FLIP_BUSY, BK_STATUS_FLIP_BUSY_SHIFT, 1u << 2},
      {"WINDOW_LO.enable", BK_WINDOW_LO_ENABLE, BK_WINDOW_LO_ENABLE_SHIFT, 1u << 0},
      {"MAINT_CMD.flush", BK_MAINT_CMD_FLUSH, BK_MAINT_CMD_FLUSH_SHIFT, 1u << 0},
      {"MAINT_CMD.invalidate", BK_MAINT_CMD_INVAL, BK_MAINT_CMD_INVAL_SHIFT, 1u << 1},
      {"MAINT_STATUS.busy", BK_MAINT_STATUS_BUSY, BK_MAINT_STATUS_BUSY_SHIFT, 1u << 0},
      {"MAINT_STATUS.done", BK_MAINT_STATUS_DONE, BK_MAINT_STATUS_DONE_SHIFT, 1u << 1},
      {"MAINT_STATUS.refused", BK_MAINT_STATUS_REFUSED, BK_MAINT_STATUS_REFUSED_SHIFT, 1u << 2},
      {"FLIP_CMD.go", BK_FLIP_CMD_GO, BK_FLIP_CMD_GO_SHIFT, 1u << 0},
      {"FLIP_CMD.direction", BK_FLIP_CMD_TO_DEVICE, BK_FLIP_CMD_TO_DEVICE_SHIFT, 1u << 1},
      {"FLIP_STATUS.busy", BK_FLIP_STATUS_BUSY, BK_FLIP_STATUS_BUSY_SHIFT, 1u << 0},
      {"FLIP_STATUS.done", BK_FLIP_STATUS_DONE, BK_FLIP_STATUS_DONE_SHIFT, 1u << 1},
      {"FLIP_STATUS.refused", BK_FLIP_STATUS_REFUSED, BK_FLIP_STATUS_REFUSED_SHIFT, 1u << 2},
      {"IRQ.error", BK_IRQ_ERROR, BK_IRQ_ERROR_SHIFT, 1u << 0},
      {"IRQ.maintenance done", BK_IRQ_MAINT_DONE, BK_IRQ_MAINT_DONE_SHIFT, 1u << 1},
      {"IRQ.flip done", BK_IRQ_FLIP_DONE, BK_IRQ_FLIP_DONE_SHIFT, 1u << 2},
      {"IRQ.flip refused", BK_IRQ_FLIP_REFUSED, BK_IRQ_FLIP_REFUSED_SHIFT, 1u << 3},
  };
  for (unsigned i = 0; i < sizeof bits / sizeof bits[0]; i++) {
    check(bits[i].name, bits[i].bit, 1u << bits[i].shift);
    check(bits[i].name, bits[i].bit, bits[i].spec_bit);
  }
  check("IRQ mask", BK_IRQ_MASK, BK_IRQ_ERROR | BK_IRQ_MAINT_DONE | BK_IRQ_FLIP_DONE | BK_IRQ_FLIP_REFUSED);
  check("ERR_COUNT limit", BK_ERR_COUNT_MAX, 0xffffffffu);
  check("counter registers", BK_REG_CNT_HI(3) - BK_REG_CNT_LO(3), 4);
  check("counter base", BK_REG_CNT_LO(0), BK_REG_CNT_BASE);
  check("counter stride", BK_REG_CNT_LO(1) - BK_REG_CNT_LO(0), BK_REG_CNT_STRIDE);

  /* read-write fields take exactly their masks */
  static const struct {
    const char *name;
    uint32_t offset;
    uint32_t mask;
    uint32_t spec_mask;
  } fields[] = {
      {"WINDOW_LO", BK_REG_WINDOW_LO, BK_WINDOW_LO_ENABLE | BK_WINDOW_LO_BASE_MASK, 0xf0000001u},
      {"WINDOW_HI", BK_REG_WINDOW_HI, BK_WINDOW_HI_BASE_MASK, 0x0000ffffu},
      {"MAINT_START_LO", BK_REG_MAINT_START_LO, BK_MAINT_LO_ADDR_MASK, 0xffffff00u},
      {"MAINT_START_HI", BK_REG_MAINT_START_HI, BK_MAINT_HI_ADDR_MASK, 0x0000ffffu},
      {"MAINT_END_LO", BK_REG_MAINT_END_LO, BK_MAINT_LO_ADDR_MASK, 0xffffff00u},
      {"MAINT_END_HI", BK_REG_MAINT_END_HI, BK_MAINT_HI_ADDR_MASK, 0x0000ffffu},
      {"FLIP_PAGE", BK_REG_FLIP_PAGE, BK_FLIP_PAGE_MASK, 0x0000ffffu},
      {"IRQ_ENABLE", BK_REG_IRQ_ENABLE, BK_IRQ_MASK, 0x0000000fu},
  };
  for (unsigned i = 0; i < sizeof fields / sizeof fields[0]; i++) {
    wr(fields[i].offset, 0xffffffffu);
    check(fields[i].name, rd(fields[i].offset), fields[i].mask);
    check(fields[i].name, fields[i].mask, fields[i].spec_mask);
    wr(fields[i].offset, 0);
  }

  /* errors with and without an address */
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_ERROR);
  stim(STIM_GRANT_ERROR, error_line);
  expect_error(BK_ERR_GRANT_STATUS, (uint64_t)error_line << BK_LINE_SHIFT, ++errors);
  stim(STIM_IDLE_GRANT, 100);
  expect_error(BK_ERR_GRANT_IDLE, 0, ++errors);
  stim(STIM_WRONG_SECTOR, error_line + 0x1000);
  expect_error(BK_ERR_GRANT_SECTOR, (uint64_t)(error_line + 0x1000) << BK_LINE_SHIFT, ++errors);
  stim(STIM_IDLE_WB_ACK, 77);
  expect_error(BK_ERR_WB_ACK, 0, ++errors);
  static const int codes[] = {BK_ERR_GRANT_IDLE, BK_ERR_GRANT_SECTOR, BK_ERR_WB_ACK, BK_ERR_FLIT_COUNT,
                              BK_ERR_SNP_DEVICE, BK_ERR_GRANT_STATUS, BK_ERR_AXI_READ, BK_ERR_AXI_WRITE,
                              BK_ERR_FLIP_BUSY, BK_ERR_AXI_ID};
  for (int i = 0; i < (int)(sizeof codes / sizeof codes[0]); i++) check("error code", (uint64_t)codes[i], (uint64_t)(i + 1));

  /* a flip while the window is disabled is refused */
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_FLIP_REFUSED);
  wr(BK_REG_FLIP_PAGE, (page << BK_FLIP_PAGE_SHIFT) & BK_FLIP_PAGE_MASK);
  wr(BK_REG_FLIP_CMD, BK_FLIP_CMD_GO | BK_FLIP_CMD_TO_DEVICE);
  check("FLIP_STATUS after a refused flip", rd(BK_REG_FLIP_STATUS), BK_FLIP_STATUS_REFUSED);
  check("IRQ_STATUS after a refused flip", rd(BK_REG_IRQ_STATUS), BK_IRQ_FLIP_REFUSED | BK_IRQ_ERROR);
  check("irq after a refused flip", (uint64_t)irq(), 1);
  wr(BK_REG_FLIP_STATUS, BK_FLIP_STATUS_REFUSED);
  wr(BK_REG_IRQ_STATUS, BK_IRQ_FLIP_REFUSED);
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_ERROR);
  expect_error(BK_ERR_FLIP_BUSY, 0, ++errors);

  /* device window and a flip of one page */
  wr(BK_REG_WINDOW_HI, ((uint32_t)(window >> 32) << BK_WINDOW_HI_BASE_SHIFT) & BK_WINDOW_HI_BASE_MASK);
  wr(BK_REG_WINDOW_LO,
     ((((uint32_t)(window >> 28) & 0xfu) << BK_WINDOW_LO_BASE_SHIFT) & BK_WINDOW_LO_BASE_MASK) | BK_WINDOW_LO_ENABLE);
  check("window size", BK_WINDOW_SIZE, 0x10000000ull);
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_FLIP_DONE);
  flip(page, 1);
  check("irq after a flip", (uint64_t)irq(), 1);
  check("IRQ_STATUS after a flip", rd(BK_REG_IRQ_STATUS), BK_IRQ_FLIP_DONE);
  wr(BK_REG_IRQ_STATUS, BK_IRQ_FLIP_DONE);
  stim(STIM_READ_SECTOR, (uint32_t)page_line);
  stim(STIM_WRITE_LINE, (uint32_t)page_line + 1);
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_MAINT_DONE);
  flush(page_line + 1, page_line + 1);
  check("irq after a flush", (uint64_t)irq(), 1);
  check("IRQ_STATUS after a flush", rd(BK_REG_IRQ_STATUS), BK_IRQ_MAINT_DONE);
  wr(BK_REG_IRQ_STATUS, BK_IRQ_MAINT_DONE);

  /* AXI errors of the page */
  wr(BK_REG_IRQ_ENABLE, BK_IRQ_ERROR);
  stim(STIM_WRITE_LINE, (uint32_t)page_line + 2);
  stim(STIM_MEM_ERRORS, 100);
  stim(STIM_READ_SECTOR, (uint32_t)page_line + 3);
  expect_error(BK_ERR_AXI_READ, (page_line + 3) << BK_LINE_SHIFT, errors + 1);
  errors = rd(BK_REG_ERR_COUNT);
  flush(page_line + 2, page_line + 2);
  yield(ACT_WAIT, 0, 300);
  stim(STIM_MEM_ERRORS, 0);
  expect_error(BK_ERR_AXI_WRITE, (page_line + 2) << BK_LINE_SHIFT, ++errors);
  wr(BK_REG_IRQ_ENABLE, 0);
  flip(page, 0);
  wr(BK_REG_WINDOW_LO, 0);
  wr(BK_REG_WINDOW_HI, 0);

  /* a flush of one line with address bits above 31, and a refused command while busy */
  stim(STIM_WRITE_LINE, flush_line);
  flush(flush_line, flush_line);
  for (uint32_t i = 0; i < 32; i++) stim(STIM_WRITE_LINE, flush_line + 0x100 + i);
  set_range(flush_line, flush_line + 0x1000);
  wr(BK_REG_MAINT_CMD, BK_MAINT_CMD_FLUSH);
  check("STATUS.maint_busy during a flush", rd(BK_REG_STATUS) & BK_STATUS_MAINT_BUSY, BK_STATUS_MAINT_BUSY);
  wr(BK_REG_MAINT_CMD, BK_MAINT_CMD_INVAL);
  value = rd(BK_REG_MAINT_STATUS);
  check("MAINT_STATUS.busy during a flush", value & BK_MAINT_STATUS_BUSY, BK_MAINT_STATUS_BUSY);
  check("MAINT_STATUS.refused after a command while busy", value & BK_MAINT_STATUS_REFUSED,
        BK_MAINT_STATUS_REFUSED);
  poll(BK_REG_MAINT_STATUS, BK_MAINT_STATUS_DONE, "MAINT_STATUS.done after a flush");
  wr(BK_REG_MAINT_STATUS, BK_MAINT_STATUS_DONE | BK_MAINT_STATUS_REFUSED);
  check("MAINT_STATUS after clearing", rd(BK_REG_MAINT_STATUS), 0);

  /* snoops, snoop data and upgrades */
  for (uint32_t i = 0; i < 3; i++) stim(STIM_UPGRADE, flush_line + 0x200 + i);
  for (uint32_t i = 0; i < 5; i++) stim(STIM_SNOOP, flush_line + 0x200 + i);
  wr(BK_REG_IRQ_STATUS, 0xf);

  /* every counter at its index */
  for (int i = 0; i < TABLE_COUNTERS; i++) {
    char what[64];
    check("counter index", counters[i].header_index, (uint64_t)counters[i].table_index);
    uint32_t low = rd(BK_REG_CNT_LO(counters[i].header_index));
    uint32_t high = rd(BK_REG_CNT_HI(counters[i].header_index));
    uint64_t count = ((uint64_t)high << 32) | low;
    yield(ACT_COUNTER, (uint32_t)counters[i].table_index, 0);
    printf("register header test, instance %d: counter %s reads %llu, expected %u to %u\n", instance,
           counters[i].name, (unsigned long long)count, result_data, result_high);
    snprintf(what, sizeof what, "counter %s", counters[i].name);
    if (count < result_data || count > result_high) fail(what, count, result_data);
  }
  check("counter count", BK_CNT_COUNT, TABLE_COUNTERS);
}

static void test_entry(void) {
  test_program();
  finished = 1;
  request_kind = ACT_END;
}

int bk_hdr_start(int inst) {
  instance = inst;
  finished = 0;
  failures = 0;
  getcontext(&test_context);
  test_context.uc_stack.ss_sp = test_stack;
  test_context.uc_stack.ss_size = sizeof test_stack;
  test_context.uc_link = &bench_context;
  makecontext(&test_context, test_entry, 0);
  return 0;
}

/* resumes the test with the outcome of its last request and returns its next one */
int bk_hdr_next(int data, int high, int error, int *addr, int *value) {
  result_data = (uint32_t)data;
  result_high = (uint32_t)high;
  result_error = error;
  if (finished) return ACT_END;
  swapcontext(&bench_context, &test_context);
  *addr = (int)request_addr;
  *value = (int)request_data;
  return finished ? ACT_END : request_kind;
}

int bk_hdr_failures(void) { return failures; }

#ifdef __cplusplus
}
#endif
