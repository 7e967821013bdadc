// Self-test of the reference model with hand-worked cases

#include <stdint.h>
#include <stdio.h>

#include "../tio_model.h"

#define NUM_CORES 8
#define JOB_WAIT 40

enum { UPDATE, INSERT, DELETE, RESYNC };
enum { BID, ASK };

#define ALL 0xFFFFFFFFu
#define STATUS 0x0004u
#define ERROR_REG 0x0008u
#define UNMAPPED 0x0010u
#define SPLITS 0x0014u
#define MAP_CMD 0x0020u
#define KW01 0x0040u
#define KW23 0x0044u
#define KW4 0x0048u
#define KCMD 0x004Cu
#define CORE(c, offset) (0x0200u + 32u * (c) + (offset))
#define INTEREST 0x00u
#define CFG 0x04u
#define THRESHOLD 0x08u
#define CREDIT 0x0Cu
#define DROPS 0x10u
#define CONFLATIONS 0x14u
#define SUB(s) (0x0800u + 4u * (s))
#define RMAP(s) (0x1000u + 4u * (s))

static uint64_t now;
static uint32_t credits[NUM_CORES];
static uint32_t credit_add[NUM_CORES];
static uint32_t subs[512];
static uint64_t seq = 1000;
static unsigned failures;
static unsigned cases;

// Bench side of one cycle
static void tick_with(unsigned staged, unsigned grant, unsigned room)
{
  unsigned credit = 0;

  for (unsigned core = 0; core < NUM_CORES; core++) {
    credit |= (credits[core] != 0) << core;
  }
  tio_model_arb(now, staged, credit, grant, room);
  for (unsigned core = 0; core < NUM_CORES; core++) {
    uint32_t count = credits[core] - ((grant >> core) & 1u) + credit_add[core];
    credits[core] = count > 65535 ? 65535 : count;
    credit_add[core] = 0;
  }
  now++;
}

static void tick(void)
{
  tick_with(0, 0, 1);
}

static void idle(unsigned cycles)
{
  for (unsigned i = 0; i < cycles; i++) {
    tick();
  }
}

static void start(void)
{
  for (unsigned i = 0; i < 3; i++) {
    tio_model_reset(now);
    now++;
  }
  for (unsigned core = 0; core < NUM_CORES; core++) {
    credits[core] = 0;
    credit_add[core] = 0;
  }
  for (unsigned slot = 0; slot < 512; slot++) {
    subs[slot] = 0;
  }
  idle(530);
}

// Register bus, one transfer every two cycles
static void write_reg(uint32_t address, uint32_t data, uint32_t slverr)
{
  tio_model_apb_setup(now);
  tick();
  tio_model_apb(now, 1, address, data, 0, slverr);
  if (!slverr && address >= 0x0200 && address < 0x0300 && (address & 0x1Fu) == CREDIT) {
    credit_add[(address - 0x0200) / 32] = data & 0xFFFFu;
  }
  tick();
}

static void read_reg(uint32_t address, uint32_t data, uint32_t slverr)
{
  tio_model_apb_setup(now);
  tick();
  tio_model_apb(now, 0, address, 0, data, slverr);
  tick();
}

static void map_instr(unsigned instr, unsigned slot, unsigned kset)
{
  write_reg(MAP_CMD, 0x80000000u | (kset << 28) | (slot << 16) | instr, 0);
  read_reg(STATUS, 0, 0);
}

static void unmap_instr(unsigned instr)
{
  write_reg(MAP_CMD, instr, 0);
  read_reg(STATUS, 0, 0);
}

static void kernel(unsigned kset, int w0, int w1, int w2, int w3, int w4)
{
  write_reg(KW01, ((uint32_t)w0 & 0xFFFu) | ((uint32_t)w1 & 0xFFFu) << 16, 0);
  write_reg(KW23, ((uint32_t)w2 & 0xFFFu) | ((uint32_t)w3 & 0xFFFu) << 16, 0);
  write_reg(KW4, (uint32_t)w4 & 0xFFFu, 0);
  write_reg(KCMD, kset, 0);
}

static void subscribe(unsigned core, unsigned slot, uint32_t levels, unsigned j, uint32_t threshold,
                      unsigned prio)
{
  write_reg(CORE(core, INTEREST), levels, 0);
  write_reg(CORE(core, CFG), j | prio << 4, 0);
  write_reg(CORE(core, THRESHOLD), threshold, 0);
  read_reg(SUB(slot), subs[slot], 0);
  subs[slot] |= 1u << core;
  write_reg(SUB(slot), subs[slot], 0);
}

// Stream
static void event_now(unsigned instr, unsigned opcode, unsigned side, unsigned level, uint32_t qty,
                      uint64_t number, int last)
{
  uint32_t w0 = opcode | side << 2 | level << 4 | qty << 8;

  tio_model_event(now, (uint32_t)(number >> 32) & 0xFFFFu, (uint32_t)number, instr, w0,
                  (uint32_t)last);
}

static uint64_t event(unsigned instr, unsigned opcode, unsigned side, unsigned level, uint32_t qty,
                      int last)
{
  uint64_t number = ++seq;

  event_now(instr, opcode, side, level, qty, number, last);
  tick();
  return number;
}

// Grant a core and deliver its beat two cycles later
static void beat_now(unsigned core, uint32_t mask, int32_t d, uint64_t number, unsigned instr,
                     unsigned conflated, unsigned resync)
{
  uint32_t w3 = (uint32_t)(number >> 32) & 0xFFFFu;

  w3 |= instr << 16 | conflated << 28 | resync << 29;
  tio_model_beat(now, core, w3, (uint32_t)number, (uint32_t)d, mask, 1);
}

static void deliver(unsigned core, uint32_t mask, int32_t d, uint64_t number, unsigned instr,
                    unsigned conflated, unsigned resync)
{
  tick_with(1u << core, 1u << core, 1);
  tick();
  beat_now(core, mask, d, number, instr, conflated, resync);
  tick();
}

// Results
static unsigned mark;

static void begin(const char *name, unsigned expected)
{
  cases++;
  printf("-- %s%s\n", name, expected ? " (model errors expected)" : "");
  mark = tio_model_errors();
}

static void expect(const char *name, unsigned expected)
{
  unsigned seen = tio_model_errors() - mark;

  if (seen != expected) {
    printf("FAIL %s: %u model errors, expected %u\n", name, seen, expected);
    failures++;
  } else {
    printf("ok   %s\n", name);
  }
}

// Cases
static void registers(void)
{
  start();
  begin("registers", 0);
  read_reg(0x0000, 0x54494F01u, 0);
  read_reg(0x000C, 0, 1);
  read_reg(0x0002, 0, 1);
  read_reg(0x011C, 0, 1);
  write_reg(0x0000, 1, 1);
  write_reg(RMAP(3), 1, 1);
  write_reg(CORE(2, DROPS), 1, 1);
  write_reg(CORE(0, CFG), 5, 1);
  read_reg(CORE(0, CFG), 0, 0);
  write_reg(CORE(0, CFG), 0x34, 0);
  read_reg(CORE(0, CFG), 0x34, 0);
  write_reg(KW01, ALL, 0);
  read_reg(KW01, 0x0FFF0FFFu, 0);
  kernel(2, 1, -1, 0, 0, 0);
  read_reg(0x0120, 0x0FFF0001u, 0);
  read_reg(KCMD, 2, 0);
  read_reg(0x0124, 0, 0);
  tio_model_apb(now, 1 | 0x10, CORE(1, INTEREST), 7, 0, 1);
  tick();
  read_reg(CORE(1, INTEREST), 0, 0);
  write_reg(SUB(511), 0x1FF, 0);
  read_reg(SUB(511), 0xFF, 0);
  read_reg(RMAP(9), 0, 0);
  read_reg(MAP_CMD, 0, 0);
  read_reg(STATUS, 0, 0);
  expect("register reads, PSLVERR rules and field masks", 0);

  begin("wrong register results", 3);
  read_reg(0x0000, 0x54494F02u, 0);
  read_reg(0x000C, 0, 0);
  write_reg(CORE(3, CFG), 7, 0);
  expect("wrong ID, missing PSLVERR on a hole and on J=7", 3);
}

static void reset_sweep(void)
{
  begin("reset sweep", 0);
  for (unsigned i = 0; i < 3; i++) {
    tio_model_reset(now);
    now++;
  }
  idle(8);
  read_reg(STATUS, 3, 0);
  write_reg(MAP_CMD, 0x80000001u, 1);
  idle(600);
  read_reg(STATUS, 0, 0);
  read_reg(0x0000, 0x54494F01u, 0);
  expect("STATUS during and after the sweep, MAP_CMD refused while busy", 0);

  begin("sweep violations", 3);
  for (unsigned i = 0; i < 3; i++) {
    tio_model_reset(now);
    now++;
  }
  idle(8);
  read_reg(STATUS, 0, 0);
  read_reg(SUB(0), 0, 0);
  idle(600);
  expect("STATUS clear and SUB read inside the sweep", 3);
}

// Each opcode's row change, probed through a one-tap kernel and J
static void opcodes(void)
{
  uint64_t number;
  uint64_t second;

  start();
  begin("opcodes", 0);
  kernel(1, 1, 0, 0, 0, 0);
  map_instr(7, 3, 1);
  subscribe(0, 3, ALL, 0, 0, 3);
  write_reg(CORE(0, CREDIT), 100, 0);

  // First record of a new mapping carries resync
  number = event(7, UPDATE, BID, 2, 100, 1);
  idle(10);
  deliver(0, ALL, 0, number, 7, 0, 1);

  // bid 0 50 100 0 ... after the insert at level 1
  number = event(7, INSERT, BID, 1, 50, 1);
  write_reg(CORE(0, CFG), 3 | 3 << 4, 0);
  deliver(0, 0x0000FFFEu, 100, number, 7, 0, 0);

  number = event(7, DELETE, ASK, 14, 7, 1);
  deliver(0, 0xC0000000u, 100, number, 7, 0, 0);

  // bid 50 0 100 0 ... after the delete at level 0
  number = event(7, DELETE, BID, 0, 9, 1);
  write_reg(CORE(0, CFG), 2 | 3 << 4, 0);
  deliver(0, 0x0000FFFFu, 100, number, 7, 0, 0);

  number = event(7, RESYNC, ASK, 0, 30, 1);
  write_reg(CORE(0, CFG), 0 | 3 << 4, 0);
  deliver(0, 0xFFFF0000u, 20, number, 7, 0, 0);

  event(7, UPDATE, BID, 5, 1, 0);
  number = event(7, UPDATE, ASK, 5, 2, 1);
  deliver(0, 0x00200020u, 20, number, 7, 0, 0);

  // Insert and delete at level 15 change only level 15
  event(7, INSERT, BID, 15, 3, 0);
  number = event(7, DELETE, ASK, 15, 4, 1);
  deliver(0, 0x80008000u, 20, number, 7, 0, 0);

  // Two events of one batch fold into one mask
  event(7, UPDATE, BID, 0, 60, 0);
  second = event(7, UPDATE, BID, 1, 61, 1);
  deliver(0, 0x00000003u, 30, second, 7, 0, 0);
  expect("update, insert, delete and resync rows and masks", 0);

  begin("wrong beats", 5);
  number = event(7, UPDATE, BID, 4, 1, 1);
  deliver(0, 0x00000010u | 1u, 30, number, 7, 0, 0);
  number = event(7, UPDATE, BID, 4, 2, 1);
  deliver(0, 0x00000010u, 31, number, 7, 0, 0);
  number = event(7, UPDATE, BID, 4, 3, 1);
  deliver(0, 0x00000010u, 30, number + 1, 7, 0, 0);
  tick_with(1, 1, 1);
  tick();
  beat_now(1, 0x10, 30, number, 7, 0, 0);
  tick();
  expect("wrong mask, D, seq and dest (core 1 also has no such record)", 5);
}

// Weights (3, -2, 5, -7, 1), worked by hand:
// bid 100 7 250 0 31 999 12 5 64, ask 3 80 0 41 6 2 700 9 1
// y1(bid) = 21 - 500 + 0 - 217 + 999 = 303, y1(ask) = 240 - 0 + 205 - 42 + 2 = 405
// y4(bid) = 93 - 1998 + 60 - 35 + 64 = -1816, y4(ask) = 18 - 4 + 3500 - 63 + 1 = 3452
static void kernel_by_hand(void)
{
  static const uint32_t bid[9] = {100, 7, 250, 0, 31, 999, 12, 5, 64};
  static const uint32_t ask[9] = {3, 80, 0, 41, 6, 2, 700, 9, 1};
  uint64_t number = 0;

  start();
  begin("kernel", 0);
  kernel(2, 3, -2, 5, -7, 1);
  read_reg(0x0120, 0x0FFE0003u, 0);
  read_reg(0x0124, 0x0FF90005u, 0);
  read_reg(0x0128, 0x00000001u, 0);
  map_instr(300, 40, 2);
  subscribe(4, 40, ALL, 1, 0, 2);
  write_reg(CORE(4, CREDIT), 10, 0);
  number = event(300, UPDATE, ASK, 12, 1, 1);
  deliver(4, ALL, 0, number, 300, 0, 1);

  for (unsigned level = 0; level < 9; level++) {
    event(300, UPDATE, BID, level, bid[level], 0);
    number = event(300, UPDATE, ASK, level, ask[level], level == 8);
  }
  deliver(4, 0x01FF01FFu, -102, number, 300, 0, 0);

  // J changes while the record is pending, and the grant uses the new J
  number = event(300, UPDATE, ASK, 12, 1, 1);
  write_reg(CORE(4, CFG), 4 | 2 << 4, 0);
  idle(4);
  deliver(4, 0x10000000u, -5268, number, 300, 0, 0);
  expect("five-tap kernel at J=1 and J=4", 0);
}

static void saturation(void)
{
  uint64_t number;

  start();
  begin("saturation", 0);
  kernel(3, 2047, 2047, 2047, 2047, 2047);
  kernel(4, -2048, -2048, -2048, -2048, -2048);
  map_instr(1, 0, 3);
  map_instr(2, 1, 4);
  subscribe(0, 0, ALL, 0, 0, 3);
  subscribe(0, 1, ALL, 0, 0, 3);
  write_reg(CORE(0, CREDIT), 20, 0);

  for (unsigned level = 0; level < 9; level++) {
    event(1, UPDATE, BID, level, 0xFFFFF, 0);
    event(2, UPDATE, BID, level, 0xFFFFF, 0);
  }
  number = event(1, UPDATE, BID, 15, 0, 1);
  deliver(0, ALL, 2147483647, number, 1, 0, 1);
  deliver(0, ALL, INT32_MIN, number, 2, 0, 1);

  // Same books on the ask side flip the signs
  for (unsigned level = 0; level < 9; level++) {
    event(1, RESYNC, BID, level, 0, 0);
    event(1, UPDATE, ASK, level, 0xFFFFF, 0);
  }
  number = event(1, UPDATE, BID, 15, 0, 1);
  deliver(0, 0x01FFFFFFu, INT32_MIN, number, 1, 0, 0);

  // 9 levels of 1000 with weights 2047: y = 5 * 2047 * 1000, no saturation
  for (unsigned level = 0; level < 9; level++) {
    event(1, UPDATE, ASK, level, 0, 0);
    event(1, UPDATE, BID, level, 1000, 0);
  }
  number = event(1, UPDATE, BID, 15, 0, 1);
  deliver(0, 0x01FF81FFu, 10235000, number, 1, 0, 0);
  expect("sat32 at both ends and an exact large value", 0);
}

static void conflation_and_threshold(void)
{
  uint64_t first;
  uint64_t second;

  start();
  begin("conflation", 0);
  kernel(0, 1, 0, 0, 0, 0);
  map_instr(9, 2, 0);
  subscribe(1, 2, 0x0000000Fu, 0, 0, 1);
  write_reg(CORE(1, CREDIT), 1, 0);
  first = event(9, UPDATE, BID, 0, 5, 1);
  deliver(1, ALL, 5, first, 9, 0, 1);

  // No credit: two batches fold into one record
  first = event(9, UPDATE, BID, 1, 6, 1);
  second = event(9, UPDATE, ASK, 3, 7, 1);
  idle(20);
  write_reg(CORE(1, CREDIT), 1, 0);
  deliver(1, 0x00080002u, 5, second, 9, 1, 0);
  read_reg(CORE(1, CONFLATIONS), 1, 0);
  read_reg(CORE(1, DROPS), 0, 0);
  expect("two jobs folded while pending, CONFLATIONS exact", 0);

  // Level 8 alone is outside INTEREST, the threshold then decides
  begin("interest and threshold", 0);
  write_reg(CORE(1, CREDIT), 10, 0);
  event(9, UPDATE, BID, 8, 1, 1);
  idle(20);
  write_reg(CORE(1, THRESHOLD), 4, 0);
  idle(JOB_WAIT);
  first = event(9, UPDATE, BID, 9, 1, 1);
  deliver(1, 0x00000300u, 5, first, 9, 0, 0);
  write_reg(CORE(1, THRESHOLD), 6, 0);
  idle(JOB_WAIT);
  event(9, UPDATE, BID, 10, 1, 1);
  idle(20);
  tio_model_final(now, 1);
  expect("no record below threshold and none owed", 0);

  begin("conflation errors", 2);
  first = event(9, UPDATE, BID, 0, 50, 1);
  deliver(1, 0x00000401u, 50, first, 9, 1, 0);
  write_reg(CORE(1, THRESHOLD), 1000, 0);
  second = event(9, UPDATE, BID, 11, 1, 1);
  idle(10);
  deliver(1, 0x00000800u, 50, second, 9, 0, 0);
  expect("CONFLATED set on a fresh record, and a beat never eligible", 2);
}

static void remap(void)
{
  uint64_t number;
  uint64_t inside;

  start();
  begin("remap", 0);
  kernel(0, 1, 0, 0, 0, 0);
  map_instr(7, 3, 0);
  subscribe(0, 3, ALL, 0, 0, 3);
  subscribe(0, 5, ALL, 0, 0, 3);
  write_reg(CORE(0, CREDIT), 100, 0);
  number = event(7, UPDATE, BID, 0, 11, 1);
  deliver(0, ALL, 11, number, 7, 0, 1);
  read_reg(RMAP(3), 0x80000007u, 0);

  // Call accepted while a batch is open waits for its closing event
  inside = event(7, UPDATE, BID, 1, 12, 0);
  tick();
  tio_model_apb(now, 1, MAP_CMD, 0x80000000u | 5u << 16 | 7, 0, 0);
  tick();
  read_reg(STATUS, 2, 0);
  read_reg(RMAP(3), 0x80000007u, 0);
  number = event(7, UPDATE, BID, 2, 13, 1);
  inside = event(7, UPDATE, ASK, 0, 1, 1);
  read_reg(STATUS, 0, 0);
  read_reg(RMAP(5), 0x80000007u, 0);
  read_reg(RMAP(3), 0x00000007u, 0);
  read_reg(MAP_CMD, 0x80050007u, 0);

  // The old slot's record may still be granted before its marker applies
  deliver(0, 0x00000006u, 11, number, 7, 0, 0);
  deliver(0, ALL, -1, inside, 7, 0, 1);

  // Another instrument takes slot 5 and unmaps 7
  map_instr(8, 5, 0);
  event(7, UPDATE, BID, 0, 1, 0);
  number = event(8, UPDATE, BID, 0, 4, 1);
  deliver(0, ALL, 4, number, 8, 0, 1);
  read_reg(UNMAPPED, 1, 0);
  unmap_instr(8);
  event(8, UPDATE, BID, 0, 1, 1);
  idle(2);
  read_reg(UNMAPPED, 2, 0);
  read_reg(RMAP(5), 0x00000008u, 0);
  expect("boundary rule, markers, resync and RMAP", 0);

  begin("stale record after the marker applied", 2);
  map_instr(20, 6, 0);
  subscribe(0, 6, ALL, 0, 0, 3);
  subscribe(0, 7, ALL, 0, 0, 3);
  number = event(20, UPDATE, BID, 0, 1, 1);
  deliver(0, ALL, 1, number, 20, 0, 1);
  number = event(20, UPDATE, BID, 0, 2, 1);
  map_instr(20, 7, 0);
  inside = event(20, UPDATE, BID, 0, 3, 1);
  deliver(0, ALL, 3, inside, 20, 0, 1);
  deliver(0, 0x00000001u, 2, number, 20, 0, 0);
  expect("record of the left slot after a later job, and its seq out of order", 2);
}

// 40 subscribed slots and no credit overflow the 32-record queue
static void drops(void)
{
  uint64_t number = 0;
  uint64_t last;

  start();
  begin("drops", 0);
  kernel(0, 0, 0, 0, 0, 0);
  for (unsigned slot = 0; slot < 40; slot++) {
    map_instr(100 + slot, slot, 0);
    write_reg(SUB(slot), 1, 0);
  }
  write_reg(CORE(0, INTEREST), ALL, 0);
  write_reg(CORE(0, CREDIT), 40, 0);
  for (unsigned half = 0; half < 2; half++) {
    for (unsigned slot = 20 * half; slot < 20 * half + 20; slot++) {
      number = event(100 + slot, UPDATE, BID, 0, 1, slot == 20 * half + 19);
    }
    for (unsigned slot = 20 * half; slot < 20 * half + 20; slot++) {
      deliver(0, ALL, 0, number, 100 + slot, 0, 1);
    }
  }

  for (unsigned slot = 0; slot < 40; slot++) {
    number = event(100 + slot, UPDATE, BID, 1, 1, slot == 39);
  }
  idle(JOB_WAIT);
  read_reg(CORE(0, DROPS), 7, 0);
  write_reg(CORE(0, CREDIT), 40, 0);
  deliver(0, 0x2, 0, number, 100, 0, 0);
  for (unsigned slot = 8; slot < 40; slot++) {
    deliver(0, 0x2, 0, number, 100 + slot, 0, 0);
  }
  last = event(101, UPDATE, BID, 2, 1, 1);
  deliver(0, ALL, 0, last, 101, 0, 1);
  read_reg(CORE(0, DROPS), 7, 0);
  idle(JOB_WAIT);
  tio_model_final(now, 1);
  expect("resync after a drop accepted, dropped records not owed", 0);

  begin("drop bound", 1);
  read_reg(CORE(0, DROPS), 9, 0);
  expect("DROPS above the number of possible drops", 1);
}

// Two records unmapped in the middle of a full queue keep their places, so
// the 33rd new record drops the oldest one
static void discarded_places(void)
{
  uint64_t first = 0;
  uint64_t second = 0;

  start();
  begin("discarded places", 0);
  kernel(0, 0, 0, 0, 0, 0);
  for (unsigned slot = 0; slot < 34; slot++) {
    map_instr(200 + slot, slot, 0);
    write_reg(SUB(slot), 1, 0);
  }
  write_reg(CORE(0, INTEREST), ALL, 0);

  // Slot 0 staged and 1 to 30 queued, then 10 and 20 discarded
  for (unsigned slot = 0; slot < 31; slot++) {
    first = event(200 + slot, UPDATE, BID, 0, 1, slot == 30);
  }
  idle(JOB_WAIT);
  unmap_instr(210);
  unmap_instr(220);

  // 31 and 32 take the last two places and 33 drops slot 1
  for (unsigned slot = 31; slot < 34; slot++) {
    second = event(200 + slot, UPDATE, BID, 0, 1, slot == 33);
  }
  idle(JOB_WAIT);
  read_reg(CORE(0, DROPS), 1, 0);
  write_reg(CORE(0, CREDIT), 40, 0);
  for (unsigned slot = 0; slot < 31; slot++) {
    if (slot != 1 && slot != 10 && slot != 20) {
      deliver(0, ALL, 0, first, 200 + slot, 0, 1);
    }
  }
  for (unsigned slot = 31; slot < 34; slot++) {
    deliver(0, ALL, 0, second, 200 + slot, 0, 1);
  }
  read_reg(CORE(0, DROPS), 1, 0);
  idle(JOB_WAIT);
  tio_model_final(now, 1);
  expect("drop past two discarded places, neither delivered", 0);

  begin("discarded places bound", 1);
  read_reg(CORE(0, DROPS), 3, 0);
  expect("DROPS above the records and places that the queue can hold", 1);
}

// An unmapped event accepted in cycle t counts in t + 2, so a read set up in
// t + 2 leaves it out and one set up in t + 3 has it.
static void counter_timing(void)
{
  start();
  begin("counter reads", 0);
  event(5, UPDATE, BID, 0, 1, 1);
  read_reg(UNMAPPED, 0, 0);
  read_reg(UNMAPPED, 1, 0);
  event(5, UPDATE, BID, 0, 1, 1);
  tick();
  read_reg(UNMAPPED, 1, 0);
  read_reg(UNMAPPED, 2, 0);
  expect("UNMAPPED counts up to the setup cycle", 0);

  begin("counter reads off by one", 2);
  event(5, UPDATE, BID, 0, 1, 1);
  tick();
  read_reg(UNMAPPED, 3, 0);
  event(5, UPDATE, BID, 0, 1, 1);
  tick();
  tick();
  read_reg(UNMAPPED, 3, 0);
  expect("UNMAPPED one cycle early and one cycle late", 2);
}

// Slots 0 to 64 mapped, core 2 on slots 0 and 64 with credit, and a first
// batch on both delivered with resync
static void split_start(const char *name)
{
  uint64_t number;

  start();
  begin(name, 0);
  kernel(0, 1, 0, 0, 0, 0);
  for (unsigned slot = 0; slot < 65; slot++) {
    map_instr(1000 + slot, slot, 0);
  }
  subscribe(2, 0, ALL, 0, 0, 0);
  subscribe(2, 64, ALL, 0, 0, 0);
  write_reg(CORE(2, CREDIT), 10, 0);
  event(1000, UPDATE, BID, 0, 1, 0);
  number = event(1064, UPDATE, BID, 0, 2, 1);
  deliver(2, ALL, 1, number, 1000, 0, 1);
  deliver(2, ALL, 2, number, 1064, 0, 1);
}

static void split(void)
{
  uint64_t before_split = 0;
  uint64_t number;

  split_start("split");

  for (unsigned slot = 0; slot < 65; slot++) {
    if (slot == 63) {
      before_split = seq + 1;
    }
    number = event(1000 + slot, UPDATE, ASK, 1, 3, slot == 64);
  }
  idle(3);
  read_reg(SPLITS, 1, 0);
  deliver(2, 0x00020000u, 1, before_split, 1000, 0, 0);
  deliver(2, 0x00020000u, 2, number, 1064, 0, 0);
  expect("65th slot splits the batch with the earlier seq", 0);
}

// Sixty-four slots, an unmapped event, then the 65th slot. The split-off
// batch keeps the seq of the last mapped event, and a beat with the
// unmapped event's seq is refused.
static void split_after_unmapped(void)
{
  uint64_t last_mapped = 0;
  uint64_t unmapped;
  uint64_t number;

  split_start("split after an unmapped event");

  for (unsigned slot = 0; slot < 64; slot++) {
    last_mapped = event(1000 + slot, UPDATE, ASK, 1, 3, 0);
  }
  event(2000, UPDATE, BID, 0, 9, 0);
  number = event(1064, UPDATE, ASK, 1, 3, 1);
  idle(3);
  read_reg(UNMAPPED, 1, 0);
  read_reg(SPLITS, 1, 0);
  deliver(2, 0x00020000u, 1, last_mapped, 1000, 0, 0);
  deliver(2, 0x00020000u, 2, number, 1064, 0, 0);
  expect("split-off batch carries the last mapped seq", 0);

  begin("split seq taken from the unmapped event", 1);
  for (unsigned slot = 0; slot < 64; slot++) {
    event(1000 + slot, UPDATE, ASK, 1, 3, 0);
  }
  unmapped = event(2000, UPDATE, BID, 0, 9, 0);
  event(1064, UPDATE, ASK, 1, 3, 1);
  idle(3);
  deliver(2, 0x00020000u, 1, unmapped, 1000, 0, 0);
  expect("beat with the unmapped event's seq", 1);
}

static void kcmd_in_flight(void)
{
  uint64_t number;

  start();
  begin("kernel write in flight", 0);
  kernel(5, 1, 0, 0, 0, 0);
  map_instr(50, 9, 5);
  subscribe(3, 9, ALL, 0, 0, 0);
  write_reg(CORE(3, CREDIT), 10, 0);
  number = event(50, UPDATE, BID, 0, 10, 1);
  deliver(3, ALL, 10, number, 50, 0, 1);

  // New weights land just after the close: old or new, both sides alike
  event(50, UPDATE, ASK, 0, 4, 0);
  number = event(50, UPDATE, BID, 1, 7, 1);
  kernel(5, 2, 1, 0, 0, 0);
  deliver(3, 0x00010002u, 6, number, 50, 0, 0);
  number = event(50, UPDATE, ASK, 1, 1, 1);
  kernel(5, 1, 0, 0, 0, 0);
  deliver(3, 0x00020000u, 18, number, 50, 0, 0);
  expect("old and new weights both accepted", 0);

  begin("mixed weights", 1);
  number = event(50, UPDATE, ASK, 1, 2, 1);
  kernel(5, 2, 1, 0, 0, 0);
  deliver(3, 0x00020000u, 23, number, 50, 0, 0);
  expect("bid with new and ask with old weights", 1);
}

static void arbiter(void)
{
  start();
  begin("arbiter", 0);
  write_reg(CORE(1, CFG), 3 << 4, 0);
  write_reg(CORE(2, CFG), 1 << 4, 0);
  write_reg(CORE(5, CFG), 1 << 4, 0);
  write_reg(CORE(1, CREDIT), 300, 0);
  write_reg(CORE(2, CREDIT), 300, 0);
  write_reg(CORE(5, CREDIT), 300, 0);
  tick_with(0x26, 0x02, 1);
  tick_with(0x26, 0x00, 0);
  tick_with(0x26, 0x02, 1);
  tick_with(0x24, 0x04, 1);
  tick_with(0x24, 0x20, 1);
  tick_with(0x24, 0x04, 1);
  read_reg(CORE(1, CREDIT), 298, 0);
  read_reg(CORE(2, CREDIT), 298, 0);
  expect("priority, round robin and credit counts", 0);

  // Core 0 at priority 0 ages to 3 after 192 cycles of waiting
  begin("aging", 0);
  write_reg(CORE(0, CREDIT), 10, 0);
  for (unsigned cycle = 0; cycle < 192; cycle++) {
    tick_with(0x03, 0x02, 1);
  }
  tick_with(0x03, 0x01, 1);
  tick_with(0x03, 0x02, 1);
  expect("core 0 granted after 192 cycles", 0);

  begin("credit overflow", 0);
  write_reg(CORE(6, CREDIT), 0xFFFF, 0);
  write_reg(CORE(6, CREDIT), 2, 0);
  read_reg(CORE(6, CREDIT), 0xFFFF, 0);
  read_reg(ERROR_REG, 0x40, 0);
  write_reg(ERROR_REG, 0x40, 0);
  read_reg(ERROR_REG, 0, 0);
  expect("saturation at 65535 and sticky CREDIT_OVF", 0);

  begin("arbiter errors", 3);
  tick_with(0x24, 0x04, 1);
  tick_with(0x24, 0x00, 1);
  tick_with(0x01, 0x01, 0);
  expect("wrong pick, no grant with a request, grant without room", 3);
}

static void owed(void)
{
  uint64_t number;

  start();
  begin("owed record", 1);
  map_instr(77, 77, 0);
  subscribe(7, 77, ALL, 0, 0, 0);
  number = event(77, UPDATE, BID, 0, 1, 1);
  (void)number;
  idle(40);
  if (tio_model_beats_owed() != 1) {
    printf("FAIL beats owed is %u, expected 1\n", tio_model_beats_owed());
    failures++;
  }
  tio_model_final(now, 1);
  expect("drained test with an undelivered record", 1);
}

int main(void)
{
  registers();
  reset_sweep();
  opcodes();
  kernel_by_hand();
  saturation();
  conflation_and_threshold();
  remap();
  drops();
  discarded_places();
  counter_timing();
  split();
  split_after_unmapped();
  kcmd_in_flight();
  arbiter();
  owed();
  printf("%u cases, %u failed, %u model checks\n", cases, failures, tio_model_checks());
  printf(failures ? "SELFTEST FAILED\n" : "SELFTEST PASSED\n");
  return failures ? 1 : 0;
}
