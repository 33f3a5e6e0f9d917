#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#define AGENTS_MAX 16
#define WINDOW_LINES (1u << 20)
#define LINE_MASK (WINDOW_LINES - 1)
#define SECTORS 4
#define REQ_IDS 144
#define WB_IDS 128
#define SNOOP_IDS 256
#define FLIP_TXN 128

enum { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3 };
enum { OP_RD_SHARED = 0, OP_RD_OWN = 1, OP_UPGRADE = 2, OP_WRITEBACK = 3, OP_RELEASE = 4 };

typedef struct {
  uint32_t latest;
  uint32_t mem;
  uint32_t state;
  uint16_t may_hold;
  uint16_t wb_flight;
  uint16_t wb_late;
  uint16_t unacked;
  uint8_t lost;
  uint8_t read_err;
  uint8_t touched;
  // agent + 1 that a no-data upgrade granted the sector to, until its release
  uint8_t flip_owner;
} sector_t;

typedef struct {
  int owner;
  int64_t owned_at;
  int64_t released_at;
  uint16_t flipping;
  // agents whose release the home has taken and not yet acknowledged
  uint16_t releasing;
} line_t;

// one record per agent and txn; a cache may have requests for disjoint sectors of its line
// open under one txn, so kind and age are kept per sector
typedef struct {
  int live;
  uint32_t line;
  int remaining;
  int unacked;
  int op[SECTORS];
  int nodata;
  int bad;
  int owner_at_release;
  int64_t accepted[SECTORS];
  // number of the request message that asked for the sector
  long message[SECTORS];
} request_t;

typedef struct {
  int live;
  uint32_t line;
  int mask;
  uint32_t version[SECTORS];
} writeback_t;

typedef struct {
  int live;
  int op;
  uint32_t line;
  int mask;
  int64_t sent;
} snoop_t;

static sector_t *sectors;
static line_t *lines;
static request_t requests[AGENTS_MAX][REQ_IDS];
static writeback_t writebacks[AGENTS_MAX][WB_IDS];
static snoop_t snoops[AGENTS_MAX][SNOOP_IDS];
static int snoops_out[AGENTS_MAX];
static int agent_count;
static int snoop_limit;
static int64_t bound;
static int64_t now;
static int64_t released;
static long request_messages;

// figures and counts
static long checks, errors;
static long stat_requests, stat_grants, stat_error_grants, stat_snoops, stat_snoop_sectors;
static long stat_writebacks, stat_mem_writes, stat_mem_reads, stat_completed;
static int64_t worst_latency, total_latency;
static int64_t traced_line = -1;
static int quiet;

void bkh_ref_trace(int line) { traced_line = line; }

// errors are still counted while quiet
void bkh_ref_quiet(int on) { quiet = on; }

#define TRACE(line, ...)                                                   \
  do {                                                                     \
    if ((int64_t)((line) & LINE_MASK) == traced_line) {                    \
      printf("trace %lld: ", (long long)now);                             \
      printf(__VA_ARGS__);                                                 \
      printf("\n");                                                       \
    }                                                                      \
  } while (0)

static void fail(const char *format, ...) {
  va_list args;
  errors++;
  if (errors > 50 || quiet) return;
  printf("ref: error at cycle %lld: ", (long long)now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void check(int ok, const char *format, ...) {
  va_list args;
  checks++;
  if (ok) return;
  errors++;
  if (errors > 50 || quiet) return;
  printf("ref: error at cycle %lld: ", (long long)now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static sector_t *sector_of(uint32_t line, int sector) {
  sector_t *entry = &sectors[(line & LINE_MASK) * SECTORS + sector];
  entry->touched = 1;
  return entry;
}

static int state_of(const sector_t *entry, int agent) { return (entry->state >> (2 * agent)) & 3; }

static void set_state(sector_t *entry, int agent, int state) {
  entry->state = (entry->state & ~(3u << (2 * agent))) | ((uint32_t)state << (2 * agent));
}

static const char *state_name(int state) {
  static const char *names[] = {"I", "S", "E", "M"};
  return names[state & 3];
}

// single writer or many readers
static void check_holders(uint32_t line, int sector) {
  sector_t *entry = sector_of(line, sector);
  int writers = 0, readers = 0;
  for (int agent = 0; agent < agent_count; agent++) {
    int state = state_of(entry, agent);
    if (state == ST_E || state == ST_M) writers++;
    if (state == ST_S) readers++;
  }
  check(writers == 0 || (writers == 1 && readers == 0),
        "line %05x sector %d held by %d writers and %d readers (states %08x)", line, sector, writers,
        readers, entry->state);
}

// data pattern: each 32-bit word is the version mixed with its position
static uint32_t mix(uint32_t line, int sector, int word) {
  uint32_t x = (line & LINE_MASK) * 0x9e3779b1u ^ (uint32_t)(sector * 16 + word + 1) * 0x85ebca77u;
  x ^= x >> 15;
  x *= 0x2c1b3c6du;
  x ^= x >> 12;
  return x;
}

void bkh_ref_pattern(int line, int sector, int version, svBitVecVal *data) {
  for (int word = 0; word < 16; word++) data[word] = (uint32_t)version ^ mix(line, sector, word);
}

static int decode(uint32_t line, int sector, int first, int words, const svBitVecVal *data) {
  uint32_t version = data[0] ^ mix(line, sector, first);
  for (int word = 1; word < words; word++)
    if ((data[word] ^ mix(line, sector, first + word)) != version) return -1;
  return (int)version;
}

// version of a half sector, or -1 for data that no writer produced
int bkh_ref_decode_half(int line, int sector, int half, const svBitVecVal *data) {
  return decode(line, sector, half * 8, 8, data);
}

int bkh_ref_decode(int line, int sector, const svBitVecVal *data) { return decode(line, sector, 0, 16, data); }

void bkh_ref_setup(int agents, int snoops_max, long long completion_bound) {
  if (!sectors) sectors = calloc((size_t)WINDOW_LINES * SECTORS, sizeof(sector_t));
  if (!lines) lines = calloc(WINDOW_LINES, sizeof(line_t));
  if (!sectors || !lines) {
    fail("out of memory");
    return;
  }
  for (uint32_t line = 0; line < WINDOW_LINES; line++) lines[line].owner = -1;
  agent_count = agents;
  snoop_limit = snoops_max;
  bound = completion_bound;
  // no bound applies until the test releases backpressure
  released = INT64_MAX / 2;
}

void bkh_ref_time(long long cycle) { now = cycle; }

void bkh_ref_release(long long cycle) { released = cycle; }

void bkh_ref_set_bound(long long cycles) { bound = cycles; }

// A release ends the device bias once the home has taken it, and another agent may be granted
// the line before the acknowledge arrives, so the owner is read here and the acknowledge is checked
// against it. A release with a message error has no effect.
static void take_release(int agent, request_t *request, uint32_t line, int bad) {
  line_t *owner = &lines[line];
  request->owner_at_release = bad ? agent : owner->owner;
  if (bad || owner->owner != agent) return;
  owner->owner = -1;
  owner->releasing |= 1u << agent;
  for (int sector = 0; sector < SECTORS; sector++) sector_of(line, sector)->flip_owner = 0;
}

// requests as the home accepted them
int bkh_ref_request(int agent, int txn, int op, int line, int mask, int nodata, int bad) {
  long before = errors;
  if (op == OP_WRITEBACK) return 0;
  if (txn < 0 || txn >= REQ_IDS) {
    fail("agent %d request with txn %d", agent, txn);
    return 1;
  }
  request_t *request = &requests[agent][txn];
  TRACE((uint32_t)line, "agent %d request op %d txn %d mask %x nodata %d", agent, op, txn, mask, nodata);
  if (request->live) {
    check(request->line == ((uint32_t)line & LINE_MASK), "agent %d txn %d names line %05x while open on %05x",
          agent, txn, line, request->line);
    check(((request->remaining | request->unacked) & mask) == 0,
          "agent %d txn %d asks again for sectors %x while they are open", agent, txn,
          (request->remaining | request->unacked) & mask);
  } else {
    memset(request, 0, sizeof(*request));
  }
  request->live = 1;
  request->nodata = nodata;
  if (bad > request->bad) request->bad = bad;
  if (op == OP_RELEASE) take_release(agent, request, (uint32_t)line & LINE_MASK, bad);
  if (op == OP_UPGRADE && nodata) lines[(uint32_t)line & LINE_MASK].flipping |= 1u << agent;
  request->line = (uint32_t)line & LINE_MASK;
  request->remaining |= mask;
  request_messages++;
  for (int sector = 0; sector < SECTORS; sector++)
    if (mask >> sector & 1) {
      request->op[sector] = op;
      request->accepted[sector] = now;
      request->message[sector] = request_messages;
    }
  stat_requests++;
  return (int)(errors - before);
}

static void complete(int agent, int txn, request_t *request, int sector) {
  int64_t start = request->accepted[sector] > released ? request->accepted[sector] : released;
  int64_t latency = now - start;
  stat_completed++;
  total_latency += now - request->accepted[sector];
  if (latency > worst_latency) worst_latency = latency;
  check(latency <= bound, "agent %d txn %d line %05x sector %d completed after %lld cycles, bound %lld", agent,
        txn, request->line, sector, (long long)latency, (long long)bound);
}

static int error_grant_allowed(int agent, request_t *request, int sector) {
  line_t *owner = &lines[request->line];
  sector_t *entry = sector_of(request->line, sector);
  if (request->bad) return 1;
  if (owner->owner >= 0 && owner->owner != agent) return 1;
  if (owner->flipping & ~(1u << agent)) return 1;
  if (owner->releasing & ~(1u << agent)) return 1;
  if (owner->released_at >= request->accepted[sector] && owner->released_at > 0) return 1;
  // the filter keeps the requester after a read error, so a later snoop of it is allowed
  if (entry->read_err) {
    entry->read_err--;
    entry->may_hold |= 1u << agent;
    return 1;
  }
  return 0;
}

// a whole grant; version[] holds the data of each sector in datamask, decoded by the bench
int bkh_ref_grant(int agent, int txn, int granted, int excl, int datamask, int status, int version0,
                  int version1, int version2, int version3) {
  long before = errors;
  int version[SECTORS] = {version0, version1, version2, version3};
  if (txn < 0 || txn >= REQ_IDS || !requests[agent][txn].live) {
    fail("agent %d grant for txn %d, which has no request outstanding", agent, txn);
    return 1;
  }
  request_t *request = &requests[agent][txn];
  TRACE(request->line, "agent %d grant txn %d granted %x excl %x datamask %x status %d versions %d %d %d %d", agent,
        txn, granted, excl, datamask, status, version0, version1, version2, version3);
  stat_grants++;
  check(granted != 0 && (granted & ~request->remaining) == 0,
        "agent %d txn %d grant of sectors %x, outstanding %x", agent, txn, granted, request->remaining);
  // one grant answers the sectors of one request message
  for (int sector = 0, first = -1; sector < SECTORS; sector++) {
    if (!(granted >> sector & 1)) continue;
    if (first < 0) first = sector;
    check(request->message[sector] == request->message[first],
          "agent %d txn %d grant %x answers sectors %d (op %d) and %d (op %d) of two requests", agent, txn,
          granted, first, request->op[first], sector, request->op[sector]);
  }
  if (status) {
    stat_error_grants++;
    check(excl == 0 && datamask == 0, "agent %d txn %d error grant with excl %x datamask %x", agent, txn,
          excl, datamask);
    // the sectors of an error grant stay invalid at the agent, an S copy under an upgrade included
    for (int sector = 0; sector < SECTORS; sector++)
      if (granted >> sector & 1) {
        check(error_grant_allowed(agent, request, sector),
              "agent %d txn %d line %05x sector %d: error grant with no error, bad request or device owner",
              agent, txn, request->line, sector);
        set_state(sector_of(request->line, sector), agent, ST_I);
      }
  } else {
    // a no-data upgrade is served sector by sector, so a sector is the flipping agent's from its own grant
    for (int sector = 0; sector < SECTORS; sector++) {
      int flip_owner = sector_of(request->line, sector)->flip_owner - 1;
      if (granted >> sector & 1)
        check(!(flip_owner >= 0 && flip_owner != agent),
              "agent %d txn %d line %05x sector %d granted while in device bias on agent %d", agent, txn,
              request->line, sector, flip_owner);
    }
    check(request->bad != 1, "agent %d txn %d: a refused request granted with status OK", agent, txn);
    check((excl & ~granted) == 0 && (datamask & ~granted) == 0,
          "agent %d txn %d grant %x with excl %x datamask %x", agent, txn, granted, excl, datamask);
    // the requests of one txn are told apart by sector, so each sector follows its own request
    for (int sector = 0; sector < SECTORS; sector++) {
      if (!(granted >> sector & 1)) continue;
      int op = request->op[sector];
      check(op != OP_RELEASE, "agent %d txn %d: a release answered by a grant", agent, txn);
      if (op == OP_RD_OWN || op == OP_UPGRADE)
        check(excl >> sector & 1, "agent %d txn %d sector %d of op %d granted without excl", agent, txn, sector,
              op);
      if (op == OP_RD_SHARED || op == OP_RD_OWN)
        check(datamask >> sector & 1, "agent %d txn %d sector %d read granted without data", agent, txn, sector);
      if (op == OP_UPGRADE && request->nodata)
        check(!(datamask >> sector & 1), "agent %d txn %d sector %d no-data upgrade granted with data", agent, txn,
              sector);
    }

    for (int sector = 0; sector < SECTORS; sector++) {
      if (!(granted >> sector & 1)) continue;
      int op = request->op[sector];
      sector_t *entry = sector_of(request->line, sector);
      int had = state_of(entry, agent);
      entry->wb_late = 0;
      if (op == OP_UPGRADE && !request->nodata && had == ST_I)
        check(datamask >> sector & 1, "agent %d txn %d line %05x sector %d: upgrade of a lost copy without data",
              agent, txn, request->line, sector);
      // a copy still held in S was never snoop-invalidated, so the filter lists the requester
      if (op == OP_UPGRADE && !request->nodata && had == ST_S)
        check(!(datamask >> sector & 1), "agent %d txn %d line %05x sector %d: upgrade of a held copy granted with data",
              agent, txn, request->line, sector);
      if (op == OP_RD_OWN || (op == OP_UPGRADE && !request->nodata))
        for (int other = 0; other < agent_count; other++)
          check(other == agent || state_of(entry, other) == ST_I,
                "agent %d txn %d line %05x sector %d of op %d granted while agent %d keeps it in %s", agent, txn,
                request->line, sector, op, other, state_name(state_of(entry, other)));
      if (datamask >> sector & 1) {
        int good = version[sector] == (int)entry->latest ||
                   (entry->lost && version[sector] >= 0 && (uint32_t)version[sector] <= entry->latest);
        check(good, "agent %d txn %d line %05x sector %d: grant data version %d, expected %u (memory %u)", agent,
              txn, request->line, sector, version[sector], entry->latest, entry->mem);
      }
      if (request->nodata) {
        // the newest data must be in memory before a flip's grant
        check(entry->mem == entry->latest || entry->lost,
              "agent %d flip of line %05x sector %d granted with memory at version %u, newest %u", agent,
              request->line, sector, entry->mem, entry->latest);
        for (int other = 0; other < agent_count; other++)
          check(state_of(entry, other) == ST_I || other == agent,
                "agent %d flip of line %05x sector %d granted while agent %d holds it in %s", agent,
                request->line, sector, other, state_name(state_of(entry, other)));
        entry->unacked |= 1u << agent;
        entry->flip_owner = (uint8_t)(agent + 1);
        continue;
      }
      set_state(entry, agent, excl >> sector & 1 ? ST_E : ST_S);
      entry->may_hold |= 1u << agent;
      entry->unacked |= 1u << agent;
      check_holders(request->line, sector);
    }
    // the line is the flipping agent's from its first no-data grant
    if (request->nodata && lines[request->line].owner != agent) {
      lines[request->line].owner = agent;
      lines[request->line].owned_at = now;
    }
  }
  for (int sector = 0; sector < SECTORS; sector++)
    if (status && (granted >> sector & 1)) sector_of(request->line, sector)->unacked |= 1u << agent;
  for (int sector = 0; sector < SECTORS; sector++)
    if ((granted & request->remaining) >> sector & 1) complete(agent, txn, request, sector);
  if (request->nodata && (request->remaining & ~granted) == 0)
    lines[request->line].flipping &= ~(1u << agent);
  request->remaining &= ~granted;
  request->unacked |= granted;
  return (int)(errors - before);
}

int bkh_ref_comp_ack(int agent, int txn, int mask) {
  long before = errors;
  if (txn < 0 || txn >= REQ_IDS || !requests[agent][txn].live) {
    fail("agent %d acknowledge of txn %d, which has no request", agent, txn);
    return 1;
  }
  request_t *request = &requests[agent][txn];
  check((mask & ~request->unacked) == 0, "agent %d txn %d acknowledges %x, granted and unacknowledged %x",
        agent, txn, mask, request->unacked);
  for (int sector = 0; sector < SECTORS; sector++)
    if (mask >> sector & 1) sector_of(request->line, sector)->unacked &= ~(1u << agent);
  request->unacked &= ~mask;
  if (request->remaining == 0 && request->unacked == 0) request->live = 0;
  return (int)(errors - before);
}

// the agent writes a sector it holds in E or M, and it becomes M
int bkh_ref_write(int agent, int line, int sector) {
  sector_t *entry = sector_of((uint32_t)line, sector);
  int state = state_of(entry, agent);
  TRACE((uint32_t)line, "agent %d writes sector %d version %u", agent, sector, entry->latest + 1);
  check(state == ST_E || state == ST_M, "agent %d writes line %05x sector %d in %s", agent, line, sector,
        state_name(state));
  entry->latest++;
  set_state(entry, agent, ST_M);
  check_holders((uint32_t)line, sector);
  return (int)entry->latest;
}

int bkh_ref_drop(int agent, int line, int sector) {
  sector_t *entry = sector_of((uint32_t)line, sector);
  int state = state_of(entry, agent);
  TRACE((uint32_t)line, "agent %d drops sector %d", agent, sector);
  check(state == ST_S || state == ST_E, "agent %d drops line %05x sector %d in %s", agent, line, sector,
        state_name(state));
  set_state(entry, agent, ST_I);
  return 0;
}

// a write-back committed to the request channel
int bkh_ref_writeback(int agent, int txn, int line, int mask) {
  long before = errors;
  writeback_t *record = &writebacks[agent][txn & (WB_IDS - 1)];
  TRACE((uint32_t)line, "agent %d write-back id %d mask %x", agent, txn, mask);
  check(!record->live, "agent %d reuses write-back id %d", agent, txn);
  record->live = 1;
  record->line = (uint32_t)line & LINE_MASK;
  record->mask = mask;
  for (int sector = 0; sector < SECTORS; sector++) {
    if (!(mask >> sector & 1)) continue;
    sector_t *entry = sector_of(record->line, sector);
    check(state_of(entry, agent) == ST_M, "agent %d writes back line %05x sector %d in %s", agent, line,
          sector, state_name(state_of(entry, agent)));
    record->version[sector] = entry->latest;
    set_state(entry, agent, ST_I);
    entry->wb_flight |= 1u << agent;
  }
  stat_writebacks++;
  return (int)(errors - before);
}

// a write-back acknowledge, or the acknowledge of a release (txn 128 to 143)
int bkh_ref_wb_ack(int agent, int txn) {
  long before = errors;
  if (txn >= FLIP_TXN && txn < REQ_IDS) {
    request_t *request = &requests[agent][txn];
    if (!request->live || request->op[0] != OP_RELEASE) {
      fail("agent %d write-back acknowledge of txn %d with no release or write-back", agent, txn);
      return 1;
    }
    line_t *owner = &lines[request->line];
    check(request->owner_at_release == agent, "agent %d release of line %05x acknowledged, owner %d when taken",
          agent, request->line, request->owner_at_release);
    owner->releasing &= ~(1u << agent);
    owner->released_at = now;
    request->live = 0;
    complete(agent, txn, request, 0);
    return (int)(errors - before);
  }
  writeback_t *record = &writebacks[agent][txn & (WB_IDS - 1)];
  if (!record->live) {
    fail("agent %d write-back acknowledge of id %d, which is not in use", agent, txn);
    return 1;
  }
  for (int sector = 0; sector < SECTORS; sector++) {
    if (!(record->mask >> sector & 1)) continue;
    sector_t *entry = sector_of(record->line, sector);
    check(entry->mem >= record->version[sector] || entry->lost,
          "agent %d write-back of line %05x sector %d acknowledged before memory holds it (memory %u, data %u)",
          agent, record->line, sector, entry->mem, record->version[sector]);
    entry->wb_flight &= ~(1u << agent);
    entry->wb_late |= 1u << agent;
    entry->may_hold &= ~(1u << agent);
  }
  record->live = 0;
  return (int)(errors - before);
}


int bkh_ref_snoop(int agent, int op, int id, int line, int mask) {
  long before = errors;
  uint32_t window_line = (uint32_t)line & LINE_MASK;
  stat_snoops++;
  TRACE(window_line, "agent %d snoop op %d id %d mask %x", agent, op, id, mask);
  check(mask != 0, "agent %d snoop with an empty mask", agent);
  check(id >= 0 && id < SNOOP_IDS && !snoops[agent][id].live,
        "agent %d snoop id %d reused while outstanding (line %05x)", agent, id, line);
  check(snoops_out[agent] < snoop_limit, "agent %d has %d snoops outstanding, one more sent", agent,
        snoops_out[agent]);
  for (int sector = 0; sector < SECTORS; sector++) {
    if (!(mask >> sector & 1)) continue;
    sector_t *entry = sector_of(window_line, sector);
    uint16_t bit = 1u << agent;
    check(!entry->flip_owner, "snoop of agent %d to line %05x sector %d, in device bias on agent %d", agent,
          window_line, sector, entry->flip_owner - 1);
    stat_snoop_sectors++;
    check((entry->may_hold | entry->wb_flight | entry->wb_late) & bit,
          "snoop of agent %d to line %05x sector %d, which it never held since its last answer", agent,
          window_line, sector);
    check(!(entry->unacked & bit), "snoop of agent %d to line %05x sector %d before its completion acknowledge",
          agent, window_line, sector);
  }
  snoop_t *record = &snoops[agent][id & (SNOOP_IDS - 1)];
  record->live = 1;
  record->op = op;
  record->line = window_line;
  record->mask = mask;
  record->sent = now;
  snoops_out[agent]++;
  return (int)(errors - before);
}

// the answer an agent gave; version[] holds the data of datamask
int bkh_ref_snoop_resp(int agent, int id, int kept_s, int datamask, int wbpend, int error) {
  long before = errors;
  snoop_t *record = &snoops[agent][id & (SNOOP_IDS - 1)];
  if (!record->live) {
    fail("agent %d answers snoop id %d, which is not outstanding", agent, id);
    return 1;
  }
  check(!error, "agent %d answers snoop of line %05x with error", agent, record->line);
  TRACE(record->line, "agent %d snoop response id %d kept %x data %x wbpend %x", agent, id, kept_s, datamask, wbpend);
  for (int sector = 0; sector < SECTORS; sector++) {
    if (!(record->mask >> sector & 1)) continue;
    sector_t *entry = sector_of(record->line, sector);
    int state = state_of(entry, agent);
    uint16_t bit = 1u << agent;
    if (datamask >> sector & 1)
      check(state == ST_M, "agent %d sends snoop data of line %05x sector %d in %s", agent, record->line,
            sector, state_name(state));
    if (wbpend >> sector & 1)
      check(entry->wb_flight & bit, "agent %d reports wbpend for line %05x sector %d with no write-back",
            agent, record->line, sector);
    if (kept_s >> sector & 1) {
      check(record->op == 1 && state != ST_I, "agent %d keeps line %05x sector %d after snoop op %d in %s",
            agent, record->line, sector, record->op, state_name(state));
      set_state(entry, agent, ST_S);
    } else {
      set_state(entry, agent, ST_I);
      if (!(wbpend >> sector & 1)) {
        entry->may_hold &= ~bit;
        entry->wb_late &= ~bit;
      }
    }
  }
  record->live = 0;
  snoops_out[agent]--;
  return (int)(errors - before);
}

// memory
int bkh_ref_mem_write(int line, int sector, const svBitVecVal *data, int failed) {
  long before = errors;
  sector_t *entry = sector_of((uint32_t)line, sector);
  int version = decode((uint32_t)line, sector, 0, 16, data);
  stat_mem_writes++;
  TRACE((uint32_t)line, "memory write sector %d version %d failed %d", sector, version, failed);
  check(version >= 0, "memory write of line %05x sector %d with data no agent wrote", line, sector);
  if (version < 0) return (int)(errors - before);
  if (failed) {
    if ((uint32_t)version > entry->mem) entry->lost = 1;
    return (int)(errors - before);
  }
  check((uint32_t)version > entry->mem || entry->lost,
        "memory write of line %05x sector %d version %d, memory already at %u (written twice or out of order)",
        line, sector, version, entry->mem);
  check((uint32_t)version <= entry->latest, "memory write of line %05x sector %d version %d beyond newest %u",
        line, sector, version, entry->latest);
  entry->mem = (uint32_t)version;
  if (entry->mem == entry->latest) entry->lost = 0;
  return (int)(errors - before);
}

void bkh_ref_mem_read(int line, int sector, int failed) {
  stat_mem_reads++;
  if (failed) sector_of((uint32_t)line, sector)->read_err++;
}

// device-bias writes of the owner go straight to memory
int bkh_ref_dev_write(int agent, int line, int sector) {
  sector_t *entry = sector_of((uint32_t)line, sector);
  check(lines[line & LINE_MASK].owner == agent, "agent %d writes line %05x in device bias, owner %d", agent,
        line, lines[line & LINE_MASK].owner);
  entry->latest++;
  entry->mem = entry->latest;
  entry->lost = 0;
  return (int)entry->latest;
}





// end of test: nothing outstanding, and memory holds every sector that no agent holds dirty
int bkh_ref_final(void) {
  long before = errors;
  for (int agent = 0; agent < agent_count; agent++) {
    for (int txn = 0; txn < REQ_IDS; txn++)
      check(!requests[agent][txn].live, "agent %d txn %d line %05x still open (remaining %x, unacknowledged %x)",
            agent, txn, requests[agent][txn].line, requests[agent][txn].remaining, requests[agent][txn].unacked);
    for (int txn = 0; txn < WB_IDS; txn++)
      check(!writebacks[agent][txn].live, "agent %d write-back %d of line %05x never acknowledged", agent, txn,
            writebacks[agent][txn].line);
    check(snoops_out[agent] == 0, "agent %d has %d snoops unanswered", agent, snoops_out[agent]);
  }
  for (uint32_t index = 0; index < WINDOW_LINES * SECTORS; index++) {
    sector_t *entry = &sectors[index];
    if (!entry->touched) continue;
    int dirty = 0;
    for (int agent = 0; agent < agent_count; agent++) dirty |= state_of(entry, agent) == ST_M;
    if (!dirty && !entry->lost)
      check(entry->mem == entry->latest, "line %05x sector %d: memory holds version %u, newest %u",
            index / SECTORS, index % SECTORS, entry->mem, entry->latest);
  }
  return (int)(errors - before);
}

// reset of the home and the agents: memory keeps what it committed
void bkh_ref_reset(void) {
  for (uint32_t index = 0; index < WINDOW_LINES * SECTORS; index++) {
    sector_t *entry = &sectors[index];
    if (!entry->touched) continue;
    uint32_t mem = entry->mem;
    memset(entry, 0, sizeof(*entry));
    entry->latest = mem;
    entry->mem = mem;
    entry->touched = 1;
  }
  for (uint32_t line = 0; line < WINDOW_LINES; line++) {
    memset(&lines[line], 0, sizeof(line_t));
    lines[line].owner = -1;
  }
  memset(requests, 0, sizeof(requests));
  memset(writebacks, 0, sizeof(writebacks));
  memset(snoops, 0, sizeof(snoops));
  memset(snoops_out, 0, sizeof(snoops_out));
}

// counters for the figures, by name
long long bkh_ref_stat(const char *name) {
  if (!strcmp(name, "checks")) return checks;
  if (!strcmp(name, "errors")) return errors;
  if (!strcmp(name, "requests")) return stat_requests;
  if (!strcmp(name, "completed")) return stat_completed;
  if (!strcmp(name, "grants")) return stat_grants;
  if (!strcmp(name, "error_grants")) return stat_error_grants;
  if (!strcmp(name, "snoops")) return stat_snoops;
  if (!strcmp(name, "snoop_sectors")) return stat_snoop_sectors;
  if (!strcmp(name, "writebacks")) return stat_writebacks;
  if (!strcmp(name, "mem_writes")) return stat_mem_writes;
  if (!strcmp(name, "mem_reads")) return stat_mem_reads;
  if (!strcmp(name, "worst_latency")) return worst_latency;
  if (!strcmp(name, "total_latency")) return total_latency;
  if (!strcmp(name, "bound")) return bound;
  fail("no counter named %s", name);
  return -1;
}
