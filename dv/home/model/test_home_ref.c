#include <stdio.h>

#include "svdpi.h"

enum { OP_RD_SHARED = 0, OP_UPGRADE = 2, OP_RELEASE = 4 };

#define LINE 0x1014
#define FLIP_TXN (128 + (LINE & 15))

extern void bkh_ref_setup(int agents, int snoops_max, long long completion_bound);
extern void bkh_ref_reset(void);
extern void bkh_ref_time(long long cycle);
extern void bkh_ref_quiet(int on);
extern int bkh_ref_request(int agent, int txn, int op, int line, int mask, int nodata, int bad);
extern int bkh_ref_grant(int agent, int txn, int granted, int excl, int datamask, int status, int version0,
                         int version1, int version2, int version3);
extern int bkh_ref_comp_ack(int agent, int txn, int mask);
extern int bkh_ref_wb_ack(int agent, int txn);
extern int bkh_ref_snoop(int agent, int op, int id, int line, int mask);
extern int bkh_ref_dev_write(int agent, int line, int sector);
extern long long bkh_ref_stat(const char *name);

static long long cycle;
static int failures;

static void step(void) { bkh_ref_time(++cycle); }

static void flip(int agent) {
  step();
  bkh_ref_request(agent, FLIP_TXN, OP_UPGRADE, LINE, 0xf, 1, 0);
  step();
  bkh_ref_grant(agent, FLIP_TXN, 0xf, 0xf, 0, 0, 0, 0, 0, 0);
  step();
  bkh_ref_comp_ack(agent, FLIP_TXN, 0xf);
}

static void release(int agent) {
  step();
  bkh_ref_request(agent, FLIP_TXN, OP_RELEASE, LINE, 0xf, 0, 0);
}

static void release_ack(int agent) {
  step();
  bkh_ref_wb_ack(agent, FLIP_TXN);
}

static void read_shared(int agent, int txn, int sector, int status) {
  step();
  bkh_ref_request(agent, txn, OP_RD_SHARED, LINE, 1 << sector, 0, 0);
  step();
  bkh_ref_grant(agent, txn, 1 << sector, 0, status ? 0 : 1 << sector, status, 0, 0, 0, 0);
  step();
  bkh_ref_comp_ack(agent, txn, 1 << sector);
}

static long long start(void) {
  bkh_ref_reset();
  cycle += 100;
  return bkh_ref_stat("errors");
}

static void expect(const char *name, long long before, int refused) {
  long long found = bkh_ref_stat("errors") - before;
  if ((found != 0) == refused) return;
  printf("home model self-test: %s: %lld errors, expected %s\n", name, found, refused ? "some" : "none");
  failures++;
}

int bkh_ref_selftest(void) {
  long long before;
  bkh_ref_setup(8, 8, 1000000);
  bkh_ref_quiet(1);

  // legal sequences
  before = start();
  flip(0);
  release(0);
  flip(1);
  release_ack(0);
  step();
  bkh_ref_dev_write(1, LINE, 2);
  read_shared(2, 5, 0, 1);
  release(1);
  release_ack(1);
  read_shared(2, 5, 0, 0);
  expect("grant after a taken release, acknowledge later", before, 0);

  before = start();
  flip(0);
  release(0);
  read_shared(3, 6, 1, 1);
  release_ack(0);
  expect("error grant before the release acknowledge", before, 0);

  // faults that must be reported
  before = start();
  release(4);
  release_ack(4);
  expect("release of a line never owned", before, 1);

  before = start();
  flip(0);
  flip(1);
  expect("flip granted before the owner's release", before, 1);

  before = start();
  flip(0);
  read_shared(2, 7, 0, 0);
  expect("read granted before the owner's release", before, 1);

  before = start();
  flip(0);
  step();
  bkh_ref_snoop(0, 0, 1, LINE, 1);
  expect("snoop before the owner's release", before, 1);

  before = start();
  flip(0);
  release(0);
  release_ack(0);
  read_shared(2, 8, 0, 1);
  expect("error grant after the release acknowledge", before, 1);

  before = start();
  flip(0);
  release(0);
  release_ack(0);
  release_ack(0);
  expect("release acknowledged twice", before, 1);

  before = start();
  flip(0);
  release(0);
  step();
  bkh_ref_dev_write(0, LINE, 0);
  expect("device write after the release", before, 1);

  bkh_ref_quiet(0);
  bkh_ref_reset();
  return failures;
}
