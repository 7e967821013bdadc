// Self-test of the builder's reference model with hand-worked cases

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../tio_obb_model.h"

#define SIZE 256u
#define SETTLE 20000u

enum { UPDATE, INSERT, DELETE, RESYNC };
enum { BID, ASK };
enum { ADD = 1, MODIFY, REDUCE, DEL, CLEAR, PUBLISH, CLEAR_ALL };

#define STATUS 0x004u
#define CTRL 0x008u
#define RECOVERY 0x00Cu
#define COUNTER(i) (0x040u + 4u * (i))
#define BOOK_SEL 0x100u
#define BOOK_INFO 0x104u
#define BOOK_PRICE(k) (0x140u + 16u * (k))
#define BOOK_QTY(k) (0x144u + 16u * (k))
#define BOOK_COUNT(k) (0x148u + 16u * (k))
#define ORDER_LO 0x300u
#define ORDER_HI 0x304u
#define ORDER_INFO 0x308u
#define ORDER_PRICE 0x30Cu
#define ORDER_QTY 0x310u
#define VALID 0x80000000u
#define UNBUILT (1u << 28)
#define MARKED (1u << 29)
#define POSTED (1u << 30)

static uint64_t now;
static uint64_t reset_cycle;
static uint64_t next_seq = 1000;
static unsigned failures;
static unsigned cases;
static const char *case_name;
static unsigned case_errors;

// Case bookkeeping

static void begin(const char *name)
{
  case_name = name;
  case_errors = tio_obb_model_errors();
  cases++;
}

static void expect_clean(void)
{
  if (tio_obb_model_errors() != case_errors) {
    printf("FAIL %s: the model reported %u errors on correct traffic\n", case_name,
           tio_obb_model_errors() - case_errors);
    failures++;
  }
}

static void expect_caught(void)
{
  if (tio_obb_model_errors() == case_errors) {
    printf("FAIL %s: the model missed the fault\n", case_name);
    failures++;
  }
}

static void expect_value(const char *what, uint64_t seen, uint64_t expected)
{
  if (seen != expected) {
    printf("FAIL %s: %s is 0x%llx, expected 0x%llx\n", case_name, what, (unsigned long long)seen,
           (unsigned long long)expected);
    failures++;
  }
}

// Ports

static void reset_block(unsigned instruments, unsigned buckets)
{
  for (unsigned cycle = 0; cycle < 3; cycle++) {
    tio_obb_model_reset(now, instruments, buckets);
    reset_cycle = now++;
  }
  now += (instruments > buckets ? instruments : buckets) + 20u;
}

static void put(uint32_t *words, unsigned lsb, unsigned width, uint64_t value)
{
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((value >> bit) & 1u) {
      words[position / 32] |= 1u << (position % 32);
    }
  }
}

static uint64_t send(unsigned opcode, unsigned side, unsigned instr, uint64_t id, uint32_t price,
                     uint32_t qty, unsigned last)
{
  uint32_t words[8];
  uint64_t seq = next_seq++;

  memset(words, 0, sizeof(words));
  put(words, 0, 4, opcode);
  put(words, 4, 1, side);
  put(words, 16, 16, instr);
  put(words, 32, 48, seq);
  put(words, 80, 64, id);
  put(words, 144, 32, price);
  put(words, 176, 32, qty);
  tio_obb_model_message(now, words[7], words[6], words[5], words[4], words[3], words[2], words[1],
                        words[0], last);
  now += 2;
  return seq;
}

static uint64_t add(unsigned instr, unsigned side, uint64_t id, uint32_t price, uint32_t qty,
                    unsigned last)
{
  return send(ADD, side, instr, id, price, qty, last);
}

static uint64_t modify(unsigned instr, uint64_t id, uint32_t price, uint32_t qty, unsigned last)
{
  return send(MODIFY, 0, instr, id, price, qty, last);
}

static uint64_t reduce(unsigned instr, uint64_t id, uint32_t qty, unsigned last)
{
  return send(REDUCE, 0, instr, id, 0, qty, last);
}

static uint64_t delete_order(unsigned instr, uint64_t id, unsigned last)
{
  return send(DEL, 0, instr, id, 0, 0, last);
}

static void event(unsigned opcode, unsigned side, unsigned level, uint32_t qty, unsigned instr,
                  uint64_t seq, unsigned last)
{
  uint32_t w0 = opcode | (side << 2) | (level << 4) | (qty << 8);

  tio_obb_model_beat(now++, (uint32_t)(seq >> 32) & 0xFFFFu, (uint32_t)seq, instr, w0, last);
}

// Sends the 32 events of a PUBLISH
static void publish_events(unsigned instr, uint64_t seq, const uint32_t *bid, const uint32_t *ask,
                           unsigned last)
{
  for (unsigned k = 0; k < 16; k++) {
    event(RESYNC, BID, k, bid ? bid[k] : 0u, instr, seq, 0);
  }
  for (unsigned k = 0; k < 16; k++) {
    event(RESYNC, ASK, k, ask ? ask[k] : 0u, instr, seq, last && k == 15);
  }
}

// Clears and publishes an empty instrument
static void build(unsigned instr)
{
  uint64_t seq;

  send(CLEAR, 0, instr, 0, 0, 0, 0);
  seq = send(PUBLISH, 0, instr, 0, 0, 0, 1);
  publish_events(instr, seq, NULL, NULL, 1);
}

static void read_reg(uint32_t addr, uint32_t rdata, uint32_t slverr)
{
  tio_obb_model_apb_setup(now, 0, addr, 0);
  now += 2;
  tio_obb_model_apb(now++, 0, addr, 0, rdata, slverr);
}

static void write_reg(uint32_t addr, uint32_t wdata, uint32_t slverr, unsigned cycles)
{
  tio_obb_model_apb_setup(now, 1, addr, wdata);
  now += cycles;
  tio_obb_model_apb(now++, 1, addr, wdata, 0, slverr);
}

static void select_book(unsigned instr, unsigned side)
{
  write_reg(BOOK_SEL, instr | (side << 16), 0, 6);
}

static void select_order(uint64_t id)
{
  write_reg(ORDER_LO, (uint32_t)id, 0, 2);
  write_reg(ORDER_HI, (uint32_t)(id >> 32), 0, 5);
}

static void settle(void)
{
  now += SETTLE;
}

// Positive cases

static void case_bucket_example(void)
{
  begin("bucket example");
  reset_block(4096, 4096);
  expect_value("bank 0 bucket of 0x123456", tio_obb_model_bucket(0, 0x123456u), 0x67A);
  expect_value("bank 1 bucket of 0x123456", tio_obb_model_bucket(1, 0x123456u), 0x4BE);
  reset_block(SIZE, SIZE);
  expect_value("bank 0 bucket, 8 bits", tio_obb_model_bucket(0, 0x123456u), 0xA1);
  expect_value("bank 1 bucket, 8 bits", tio_obb_model_bucket(1, 0x123456u), 0xCD);
  expect_clean();
}

static void case_unbuilt_after_reset(void)
{
  begin("unbuilt after reset");
  reset_block(SIZE, SIZE);
  add(5, BID, 1, 100, 10, 1);
  expect_value("events owed", tio_obb_model_events_owed(), 0);
  settle();
  select_book(5, BID);
  read_reg(BOOK_INFO, UNBUILT | 1u, 0);
  read_reg(BOOK_PRICE(0), 100, 0);
  read_reg(BOOK_QTY(0), 10, 0);
  read_reg(BOOK_COUNT(0), 1, 0);
  read_reg(BOOK_PRICE(1), 0, 0);
  select_order(1);
  read_reg(ORDER_INFO, VALID | 5u, 0);
  read_reg(ORDER_PRICE, 100, 0);
  read_reg(ORDER_QTY, 10, 0);
  read_reg(COUNTER(0), 1, 0);
  read_reg(COUNTER(16), 0, 0);
  read_reg(STATUS, 0, 0);
  read_reg(0x000, 0x4F424201u, 0);
  expect_clean();
}

// Continues from the unbuilt case: instrument 5 holds one bid of 10 at 100.
static void case_publish_and_levels(void)
{
  uint32_t bid[16];
  uint64_t seq;
  uint64_t first;
  uint64_t second;
  uint64_t third;

  begin("PUBLISH events");
  memset(bid, 0, sizeof(bid));
  bid[0] = 10;
  seq = send(PUBLISH, 0, 5, 0, 0, 0, 1);
  publish_events(5, seq, bid, NULL, 1);
  settle();
  select_book(5, BID);
  read_reg(BOOK_INFO, 1u, 0);
  read_reg(COUNTER(16), 32, 0);
  expect_clean();

  begin("insert, update and hold until the packet closes");
  first = add(5, BID, 2, 101, 5, 0);
  second = add(5, BID, 3, 100, 7, 0);
  expect_value("events owed after two messages", tio_obb_model_events_owed(), 1);
  third = add(5, ASK, 4, 105, 3, 1);
  expect_value("events owed after the close", tio_obb_model_events_owed(), 3);
  event(INSERT, BID, 0, 5, 5, first, 0);
  event(UPDATE, BID, 1, 17, 5, second, 0);
  event(INSERT, ASK, 0, 3, 5, third, 1);
  expect_clean();

  begin("close by a message without an event");
  add(5, BID, 5, 99, 4, 0);
  seq = send(0xF, 0, 5, 0, 0, 0, 1);
  event(INSERT, BID, 2, 4, 5, seq, 1);
  settle();
  read_reg(COUNTER(7), 1, 0);
  expect_clean();

  begin("packet without events");
  add(6, BID, 6, 10, 1, 0);
  add(6, BID, 7, 11, 1, 1);
  expect_value("events owed", tio_obb_model_events_owed(), 0);
  expect_clean();

  begin("REDUCE, DELETE and REDUCE over");
  seq = reduce(5, 3, 2, 1);
  event(UPDATE, BID, 1, 15, 5, seq, 1);
  seq = delete_order(5, 2, 1);
  event(DELETE, BID, 0, 0, 5, seq, 1);
  seq = reduce(5, 5, 9, 1);
  event(DELETE, BID, 1, 0, 5, seq, 1);
  settle();
  read_reg(COUNTER(11), 1, 0);
  read_reg(COUNTER(13), 0, 0);
  select_book(5, BID);
  read_reg(BOOK_INFO, 1u, 0);
  read_reg(BOOK_QTY(0), 15, 0);
  read_reg(BOOK_COUNT(0), 2, 0);
  expect_clean();

  begin("MODIFY at the same and at a new price");
  seq = modify(5, 1, 100, 20, 1);
  event(UPDATE, BID, 0, 25, 5, seq, 1);
  seq = modify(5, 3, 102, 6, 1);
  event(UPDATE, BID, 0, 20, 5, seq, 0);
  event(INSERT, BID, 0, 6, 5, seq, 1);
  select_order(3);
  read_reg(ORDER_INFO, VALID | 5u, 0);
  read_reg(ORDER_PRICE, 102, 0);
  read_reg(ORDER_QTY, 6, 0);
  expect_clean();

  begin("not found marks and posts");
  delete_order(5, 999, 1);
  seq = add(5, BID, 10, 98, 1, 1);
  event(RESYNC, BID, 2, 1, 5, seq, 1);
  settle();
  read_reg(COUNTER(10), 1, 0);
  read_reg(STATUS, 1u << 8, 0);
  select_book(5, ASK);
  read_reg(BOOK_INFO, MARKED | POSTED | 1u, 0);
  read_reg(BOOK_PRICE(0), 105, 0);
  read_reg(RECOVERY, VALID | 5u, 0);
  read_reg(RECOVERY, 0, 0);
  read_reg(STATUS, 0, 0);
  expect_clean();

  begin("CLEAR and PUBLISH rebuild");
  send(CLEAR, 0, 5, 0, 0, 0, 0);
  seq = send(PUBLISH, 0, 5, 0, 0, 0, 1);
  publish_events(5, seq, NULL, NULL, 1);
  seq = add(5, ASK, 11, 90, 2, 1);
  event(INSERT, ASK, 0, 2, 5, seq, 1);
  select_order(1);
  read_reg(ORDER_INFO, 0, 0);
  read_reg(ORDER_QTY, 0, 0);
  select_book(5, BID);
  read_reg(BOOK_INFO, 0, 0);
  expect_clean();
}

static void case_duplicate_and_full(void)
{
  uint64_t ids[17];
  unsigned found = 0;
  uint64_t seq;
  unsigned bucket0;
  unsigned bucket1;

  begin("duplicate under another instrument");
  reset_block(SIZE, SIZE);
  build(7);
  build(8);
  seq = add(7, BID, 20, 50, 1, 1);
  event(INSERT, BID, 0, 1, 7, seq, 1);
  add(8, ASK, 20, 60, 1, 1);
  seq = add(8, ASK, 21, 60, 1, 1);
  event(RESYNC, ASK, 0, 1, 8, seq, 1);
  settle();
  read_reg(COUNTER(8), 1, 0);
  read_reg(RECOVERY, VALID | 8u, 0);
  expect_clean();

  // Ids that share both buckets of the first one
  begin("both buckets full");
  ids[found++] = 0x5000;
  bucket0 = tio_obb_model_bucket(0, ids[0]);
  bucket1 = tio_obb_model_bucket(1, ids[0]);
  for (uint64_t id = 0x5001; found < 17 && id < 0x5000 + (1u << 24); id++) {
    if (tio_obb_model_bucket(0, id) == bucket0 && tio_obb_model_bucket(1, id) == bucket1) {
      ids[found++] = id;
    }
  }
  expect_value("ids found", found, 17);
  for (unsigned index = 0; index < 17 && index < found; index++) {
    add(9, BID, ids[index], 500 + index, 1, 1);
  }
  expect_value("bank 0 count", tio_obb_model_bucket_count(0, bucket0), 8);
  expect_value("bank 1 count", tio_obb_model_bucket_count(1, bucket1), 8);
  expect_value("live orders", tio_obb_model_live_orders(), 18);
  settle();
  read_reg(COUNTER(9), 1, 0);
  read_reg(COUNTER(0), 20, 0);
  select_order(ids[1]);
  read_reg(ORDER_INFO, VALID | (1u << 16) | 9u, 0);
  select_order(ids[16]);
  read_reg(ORDER_INFO, 0, 0);
  select_book(9, BID);
  read_reg(BOOK_INFO, UNBUILT | 16u, 0);
  read_reg(STATUS, 0, 0);
  send(CLEAR, 0, 9, 0, 0, 0, 1);
  expect_value("live orders after CLEAR", tio_obb_model_live_orders(), 2);
  expect_clean();
}

static uint64_t level_id(unsigned instr, uint32_t price)
{
  return ((uint64_t)instr << 32) | price;
}

static void case_deep_and_exhaustion(void)
{
  uint32_t bid[16];
  uint64_t seq;

  begin("level 31 falls out");
  reset_block(SIZE, SIZE);
  send(CLEAR, 0, 12, 0, 0, 0, 0);
  for (uint32_t price = 200; price >= 169; price--) {
    add(12, BID, level_id(12, price), price, 1, 0);
  }
  add(12, BID, level_id(12, 168), 168, 1, 0);
  seq = send(PUBLISH, 0, 12, 0, 0, 0, 1);
  for (unsigned k = 0; k < 16; k++) {
    bid[k] = 1;
  }
  publish_events(12, seq, bid, NULL, 1);
  seq = add(12, BID, level_id(12, 201), 201, 5, 1);
  event(INSERT, BID, 0, 5, 12, seq, 1);
  settle();
  select_book(12, BID);
  read_reg(BOOK_INFO, 32u | (2u << 8), 0);
  read_reg(BOOK_PRICE(0), 201, 0);
  read_reg(BOOK_PRICE(15), 186, 0);
  expect_clean();

  begin("deep removes make no event");
  delete_order(12, level_id(12, 168), 1);
  delete_order(12, level_id(12, 169), 1);
  add(12, BID, level_id(12, 100), 100, 1, 1);
  expect_value("events owed", tio_obb_model_events_owed(), 0);
  settle();
  select_book(12, BID);
  read_reg(BOOK_INFO, 32u | (1u << 8), 0);
  read_reg(COUNTER(12), 0, 0);
  expect_clean();

  begin("exhaustion");
  for (uint32_t price = 170; price <= 185; price++) {
    delete_order(12, level_id(12, price), 1);
  }
  expect_value("events owed", tio_obb_model_events_owed(), 0);
  seq = delete_order(12, level_id(12, 186), 1);
  event(RESYNC, BID, 15, 0, 12, seq, 1);
  settle();
  read_reg(COUNTER(14), 1, 0);
  read_reg(RECOVERY, VALID | 12u, 0);
  select_book(12, BID);
  read_reg(BOOK_INFO, MARKED | POSTED | 15u | (1u << 8), 0);
  expect_clean();

  begin("MODIFY across a level with deep orders");
  send(CLEAR, 0, 13, 0, 0, 0, 0);
  for (uint32_t price = 100; price >= 97; price--) {
    add(13, BID, level_id(13, price), price, 1, 0);
  }
  for (uint32_t price = 95; price >= 68; price--) {
    add(13, BID, level_id(13, price), price, 1, 0);
  }
  add(13, BID, level_id(13, 60), 60, 1, 0);
  for (uint32_t price = 68; price <= 83; price++) {
    delete_order(13, level_id(13, price), 0);
  }
  seq = send(PUBLISH, 0, 13, 0, 0, 0, 1);
  publish_events(13, seq, bid, NULL, 1);
  seq = modify(13, level_id(13, 97), 96, 1, 1);
  event(DELETE, BID, 3, 0, 13, seq, 0);
  event(INSERT, BID, 3, 1, 13, seq, 1);
  settle();
  read_reg(COUNTER(14), 1, 0);
  select_book(13, BID);
  read_reg(BOOK_INFO, 16u | (1u << 8), 0);
  read_reg(BOOK_PRICE(3), 96, 0);
  expect_clean();

  begin("overflow marks its own event");
  build(14);
  seq = add(14, ASK, 3000, 10, 3000000000u, 1);
  event(INSERT, ASK, 0, 0xFFFFF, 14, seq, 1);
  seq = add(14, ASK, 3001, 10, 3000000000u, 1);
  event(RESYNC, ASK, 0, 0xFFFFF, 14, seq, 1);
  settle();
  read_reg(COUNTER(13), 1, 0);
  select_book(14, ASK);
  read_reg(BOOK_QTY(0), 0xFFFFFFFFu, 0);
  read_reg(BOOK_INFO, MARKED | POSTED | 1u, 0);
  expect_clean();
}

static void case_recovery_overflow(void)
{
  uint64_t seq;

  begin("recovery overflow and later post");
  reset_block(SIZE, SIZE);
  write_reg(CTRL, 1, 0, 2);
  for (unsigned instr = 30; instr < 47; instr++) {
    build(instr);
  }
  settle();
  tio_obb_model_irq(now++, 0);
  for (unsigned instr = 30; instr < 47; instr++) {
    delete_order(instr, 77, 1);
  }
  expect_value("predicted level", tio_obb_model_recovery_level(), 16);
  settle();
  tio_obb_model_irq(now++, 1);
  read_reg(STATUS, 16u << 8, 0);
  read_reg(COUNTER(15), 1, 0);
  select_book(46, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  read_reg(RECOVERY, VALID | 30u, 0);
  settle();
  seq = add(46, BID, 500, 10, 1, 1);
  event(RESYNC, BID, 0, 1, 46, seq, 1);
  settle();
  read_reg(STATUS, 16u << 8, 0);
  for (unsigned instr = 31; instr < 47; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, 0, 0);
  settle();
  tio_obb_model_irq(now++, 0);
  read_reg(COUNTER(15), 1, 0);
  read_reg(CTRL, 1, 0);
  expect_clean();

  begin("recovery checks stay on after an overflow");
  read_reg(STATUS, 3u << 8, 0);
  expect_caught();

  begin("CLEAR_ALL");
  delete_order(30, 78, 1);
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  expect_value("predicted level", tio_obb_model_recovery_level(), 0);
  expect_value("live orders", tio_obb_model_live_orders(), 0);
  add(30, BID, 501, 10, 1, 1);
  settle();
  tio_obb_model_irq(now++, 0);
  read_reg(COUNTER(6), 1, 0);
  read_reg(COUNTER(10), 18, 0);
  read_reg(RECOVERY, 0, 0);
  select_book(46, BID);
  read_reg(BOOK_INFO, UNBUILT, 0);
  select_book(30, BID);
  read_reg(BOOK_INFO, UNBUILT | 1u, 0);
  expect_clean();
}

static void case_registers(void)
{
  begin("register errors");
  reset_block(SIZE, SIZE);
  read_reg(0x010, 0, 1);
  read_reg(0x14C, 0, 1);
  read_reg(0x21C, 0, 1);
  read_reg(0x240, 0, 1);
  read_reg(0x314, 0, 1);
  read_reg(BOOK_QTY(13), 0, 0);
  read_reg(BOOK_COUNT(13), 0, 0);
  read_reg(BOOK_PRICE(14), 0, 0);
  write_reg(0x000, 5, 1, 2);
  write_reg(COUNTER(3), 5, 1, 2);
  write_reg(BOOK_SEL, 300, 1, 2);
  read_reg(BOOK_SEL, 0, 0);
  write_reg(BOOK_SEL, 0xFFFF0000u | 7u, 0, 4);
  read_reg(BOOK_SEL, 0x10007u, 0);
  read_reg(BOOK_INFO, UNBUILT, 0);
  read_reg(CTRL, 0, 0);
  write_reg(CTRL, 0xFFFFFFFFu, 0, 2);
  read_reg(CTRL, 1, 0);
  write_reg(ORDER_LO, 0x12345678u, 0, 2);
  read_reg(ORDER_LO, 0x12345678u, 0);
  read_reg(ORDER_INFO, 0, 0);
  expect_clean();

  begin("STATUS.INIT during the sweep");
  for (unsigned cycle = 0; cycle < 2; cycle++) {
    tio_obb_model_reset(now, SIZE, SIZE);
    reset_cycle = now++;
  }
  now += 10;
  read_reg(STATUS, 1, 0);
  now += SIZE;
  read_reg(STATUS, 0, 0);
  expect_clean();

  begin("window copy around the setup cycle");
  reset_block(SIZE, SIZE);
  add(20, BID, 1, 50, 5, 1);
  now -= 2;
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 20);
  now += 10;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 20, 0, 0);
  read_reg(BOOK_INFO, UNBUILT, 0);
  read_reg(BOOK_PRICE(0), 0, 0);
  select_book(20, BID);
  read_reg(BOOK_INFO, UNBUILT | 1u, 0);
  expect_clean();

  // A malformed message without TLAST never enters the input buffer, so the
  // two messages before it may still wait there.
  begin("window copy missing two ADDs before a dropped message");
  reset_block(SIZE, SIZE);
  add(20, BID, 1, 50, 5, 0);
  add(20, BID, 2, 51, 5, 0);
  send(9, 0, 20, 3, 52, 5, 0);
  write_reg(BOOK_SEL, 20, 0, 10);
  read_reg(BOOK_INFO, UNBUILT, 0);
  read_reg(BOOK_PRICE(0), 0, 0);
  expect_clean();

  begin("window copy missing three ADDs before a dropped message");
  reset_block(SIZE, SIZE);
  add(20, BID, 1, 50, 5, 0);
  add(20, BID, 2, 51, 5, 0);
  add(20, BID, 3, 52, 5, 0);
  send(9, 0, 20, 4, 53, 5, 0);
  write_reg(BOOK_SEL, 20, 0, 10);
  read_reg(BOOK_INFO, UNBUILT, 0);
  expect_caught();

  begin("window copy missing two ADDs before a malformed message with TLAST");
  reset_block(SIZE, SIZE);
  add(20, BID, 1, 50, 5, 0);
  add(20, BID, 2, 51, 5, 0);
  send(9, 0, 20, 3, 52, 5, 1);
  write_reg(BOOK_SEL, 20, 0, 10);
  read_reg(BOOK_INFO, UNBUILT, 0);
  expect_caught();
}

static void case_in_flight(void)
{
  begin("reads while messages are in flight");
  reset_block(SIZE, SIZE);
  build(21);
  settle();
  write_reg(CTRL, 1, 0, 2);
  now += 8;
  add(22, BID, 1, 50, 5, 1);
  read_reg(COUNTER(0), 0, 0);
  read_reg(COUNTER(0), 1, 0);
  delete_order(21, 99, 1);
  tio_obb_model_irq(now++, 0);
  read_reg(STATUS, 0, 0);
  read_reg(RECOVERY, 0, 0);
  tio_obb_model_irq(now++, 1);
  read_reg(STATUS, 1u << 8, 0);
  read_reg(RECOVERY, VALID | 21u, 0);
  read_reg(RECOVERY, 0, 0);
  settle();
  tio_obb_model_irq(now++, 0);
  read_reg(COUNTER(0), 1, 0);
  read_reg(COUNTER(10), 1, 0);
  expect_clean();

  begin("count below the oldest message in flight");
  add(22, BID, 2, 50, 5, 1);
  read_reg(COUNTER(0), 0, 0);
  expect_caught();
}

// PUBLISH judges exhaustion

static uint32_t side_price(unsigned side, unsigned k)
{
  return side == BID ? 500u - k : 600u + k;
}

// 32 levels of one lot and a deep order, then the best 17 levels deleted,
// which leaves 15 levels and D = 1 (one EXHAUSTED at the last delete)
static void exhaust_side(unsigned instr, unsigned side, unsigned deleted)
{
  for (unsigned k = 0; k <= 32; k++) {
    add(instr, side, level_id(instr, side_price(side, k)), side_price(side, k), 1, 0);
  }
  for (unsigned k = 0; k < deleted; k++) {
    delete_order(instr, level_id(instr, side_price(side, k)), 0);
  }
}

static void snapshot(unsigned instr, unsigned bid_deleted, unsigned ask_deleted)
{
  send(CLEAR, 0, instr, 0, 0, 0, 0);
  if (bid_deleted) {
    exhaust_side(instr, BID, bid_deleted);
  }
  if (ask_deleted) {
    exhaust_side(instr, ASK, ask_deleted);
  }
}

static void case_publish_exhaustion(void)
{
  uint32_t fifteen[16];
  uint32_t sixteen[16];
  uint32_t one_ask[16];
  uint64_t seq;

  for (unsigned k = 0; k < 16; k++) {
    fifteen[k] = k < 15 ? 1u : 0u;
    sixteen[k] = 1;
    one_ask[k] = k == 0 ? 2u : 0u;
  }

  begin("PUBLISH of an exhausted bid side");
  reset_block(SIZE, SIZE);
  snapshot(40, 17, 0);
  settle();
  read_reg(COUNTER(14), 1, 0);
  select_book(40, BID);
  read_reg(BOOK_INFO, UNBUILT | 15u | (1u << 8), 0);
  seq = send(PUBLISH, 0, 40, 0, 0, 0, 1);
  publish_events(40, seq, fifteen, NULL, 1);
  seq = add(40, ASK, 7000, 700, 3, 1);
  event(RESYNC, ASK, 0, 3, 40, seq, 1);
  settle();
  read_reg(COUNTER(14), 2, 0);
  read_reg(COUNTER(15), 0, 0);
  read_reg(STATUS, 1u << 8, 0);
  select_book(40, BID);
  read_reg(BOOK_INFO, MARKED | POSTED | 15u | (1u << 8), 0);
  read_reg(RECOVERY, VALID | 40u, 0);
  expect_clean();

  begin("PUBLISH of sides that are not exhausted");
  snapshot(41, 16, 0);
  add(41, ASK, 7001, 700, 2, 0);
  seq = send(PUBLISH, 0, 41, 0, 0, 0, 1);
  publish_events(41, seq, sixteen, one_ask, 1);
  seq = add(41, BID, 7002, 501, 4, 1);
  event(INSERT, BID, 0, 4, 41, seq, 1);
  settle();
  read_reg(COUNTER(14), 2, 0);
  select_book(41, BID);
  read_reg(BOOK_INFO, 17u | (1u << 8), 0);
  expect_clean();

  begin("PUBLISH of two exhausted sides");
  snapshot(42, 17, 17);
  seq = send(PUBLISH, 0, 42, 0, 0, 0, 1);
  publish_events(42, seq, fifteen, fifteen, 1);
  settle();
  read_reg(COUNTER(14), 6, 0);
  read_reg(STATUS, 1u << 8, 0);
  select_book(42, ASK);
  read_reg(BOOK_INFO, MARKED | POSTED | 15u | (1u << 8), 0);
  read_reg(RECOVERY, VALID | 42u, 0);
  read_reg(RECOVERY, 0, 0);
  expect_clean();

  begin("EXHAUSTED of a PUBLISH missing");
  read_reg(COUNTER(14), 5, 0);
  expect_caught();

  begin("event after an exhausted PUBLISH not turned");
  seq = add(42, BID, 7003, 501, 4, 1);
  event(INSERT, BID, 0, 4, 42, seq, 1);
  expect_caught();

  // The ask side marks in the second slot and the bid side in the first,
  // which also makes the second slot's try.
  begin("PUBLISH exhaustion with the recovery FIFO full");
  reset_block(SIZE, SIZE);
  for (unsigned instr = 50; instr < 66; instr++) {
    build(instr);
    delete_order(instr, 77, 1);
  }
  snapshot(43, 0, 17);
  seq = send(PUBLISH, 0, 43, 0, 0, 0, 1);
  publish_events(43, seq, NULL, fifteen, 1);
  snapshot(44, 17, 0);
  seq = send(PUBLISH, 0, 44, 0, 0, 0, 1);
  publish_events(44, seq, fifteen, NULL, 1);
  settle();
  read_reg(COUNTER(15), 3, 0);
  read_reg(COUNTER(14), 4, 0);
  read_reg(STATUS, 16u << 8, 0);
  select_book(43, ASK);
  read_reg(BOOK_INFO, MARKED | 15u | (1u << 8), 0);
  read_reg(RECOVERY, VALID | 50u, 0);
  settle();
  seq = add(43, BID, 7004, 400, 1, 1);
  event(RESYNC, BID, 0, 1, 43, seq, 1);
  settle();
  read_reg(STATUS, 16u << 8, 0);
  select_book(43, ASK);
  read_reg(BOOK_INFO, MARKED | POSTED | 15u | (1u << 8), 0);
  read_reg(COUNTER(15), 3, 0);
  expect_clean();
}

// Timing bounds of the current specification

static void case_bounds(void)
{
  uint64_t start;

  begin("CLEAR held by a full clear list");
  reset_block(SIZE, SIZE);
  for (unsigned instr = 0; instr <= 16; instr++) {
    send(CLEAR, 0, instr, 0, 0, 0, 1);
  }
  now += 2u * SIZE + 64u + 17u * 80u + 100u;
  read_reg(COUNTER(4), 17, 0);
  expect_clean();

  begin("held CLEAR not done within its bound");
  read_reg(COUNTER(4), 16, 0);
  expect_caught();

  begin("RECOVERY reads around a CLEAR_ALL's flush");
  reset_block(SIZE, SIZE);
  build(70);
  build(71);
  delete_order(70, 1, 1);
  delete_order(71, 1, 1);
  settle();
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  read_reg(RECOVERY, VALID | 70u, 0);
  read_reg(RECOVERY, VALID | 71u, 0);
  read_reg(RECOVERY, 0, 0);
  expect_clean();

  begin("entry during a CLEAR_ALL that the FIFO never held");
  read_reg(RECOVERY, VALID | 72u, 0);
  expect_caught();

  begin("entry popped twice during a CLEAR_ALL");
  settle();
  build(70);
  delete_order(70, 1, 1);
  settle();
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  read_reg(RECOVERY, VALID | 70u, 0);
  read_reg(RECOVERY, VALID | 70u, 0);
  expect_caught();

  begin("pop that meets a post try of a full FIFO");
  reset_block(SIZE, SIZE);
  for (unsigned instr = 90; instr < 107; instr++) {
    build(instr);
  }
  for (unsigned instr = 90; instr < 106; instr++) {
    delete_order(instr, 1, 1);
  }
  settle();
  delete_order(106, 1, 1);
  read_reg(RECOVERY, VALID | 90u, 0);
  settle();
  read_reg(COUNTER(15), 1, 0);
  read_reg(COUNTER(10), 17, 0);
  expect_clean();

  begin("window write that completes before a CLEAR_ALL's sweep");
  reset_block(SIZE, SIZE);
  add(80, BID, 1, 50, 5, 1);
  settle();
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 80);
  now += 2;
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  now += 4;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 80, 0, 0);
  read_reg(BOOK_INFO, UNBUILT | 1u, 0);
  read_reg(BOOK_PRICE(0), 50, 0);
  expect_clean();

  begin("window write that completes after a CLEAR_ALL's sweep");
  settle();
  add(80, BID, 1, 50, 5, 1);
  settle();
  start = now;
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 80);
  now += 2;
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  now = start + SIZE + 40u;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 80, 0, 0);
  read_reg(BOOK_INFO, UNBUILT, 0);
  read_reg(BOOK_PRICE(0), 0, 0);
  expect_clean();

  begin("copy after a CLEAR_ALL from a write done before its sweep");
  settle();
  add(80, BID, 1, 50, 5, 1);
  settle();
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 80);
  now += 2;
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  now += 4;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 80, 0, 0);
  read_reg(BOOK_INFO, UNBUILT, 0);
  expect_caught();

  begin("window write set up after a CLEAR_ALL and done before its sweep");
  settle();
  add(80, BID, 1, 50, 5, 1);
  settle();
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 80);
  now += 4;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 80, 0, 0);
  read_reg(BOOK_INFO, UNBUILT | 1u, 0);
  expect_clean();

  begin("copy after a CLEAR_ALL from a write set up after it and done before its sweep");
  settle();
  add(80, BID, 1, 50, 5, 1);
  settle();
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  tio_obb_model_apb_setup(now, 1, BOOK_SEL, 80);
  now += 4;
  tio_obb_model_apb(now++, 1, BOOK_SEL, 80, 0, 0);
  read_reg(BOOK_INFO, UNBUILT, 0);
  expect_caught();
}

// Pops that meet post tries of a full FIFO. The ports do not show which came
// first, so the model must take both orders and keep checking.

// Builds instruments first to first + 16 and posts the first 16
static void fill_fifo(unsigned first)
{
  reset_block(SIZE, SIZE);
  write_reg(CTRL, 1, 0, 2);
  for (unsigned instr = first; instr <= first + 16u; instr++) {
    build(instr);
  }
  for (unsigned instr = first; instr < first + 16u; instr++) {
    delete_order(instr, 1, 1);
  }
  settle();
}

// Marks the seventeenth instrument and pops while its try is in flight
static void meet(unsigned first)
{
  fill_fifo(first);
  delete_order(first + 16u, 1, 1);
  read_reg(RECOVERY, VALID | first, 0);
  settle();
}

static void case_recovery_meets(void)
{
  unsigned meets = tio_obb_model_recovery_meets();

  begin("pop before a try of a full FIFO");
  meet(90);
  expect_value("pops that met a full try", tio_obb_model_recovery_meets() - meets, 1);
  tio_obb_model_irq(now++, 1);
  read_reg(COUNTER(15), 0, 0);
  read_reg(STATUS, 16u << 8, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED | POSTED, 0);
  for (unsigned instr = 91; instr <= 106; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, 0, 0);
  expect_clean();

  begin("try of a full FIFO before a pop");
  meet(90);
  read_reg(STATUS, 15u << 8, 0);
  read_reg(COUNTER(15), 1, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  delete_order(106, 2, 1);
  settle();
  read_reg(COUNTER(15), 1, 0);
  for (unsigned instr = 91; instr <= 106; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, 0, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED | POSTED, 0);
  expect_clean();

  begin("order told by the entries alone");
  meet(90);
  for (unsigned instr = 91; instr <= 105; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, 0, 0);
  read_reg(COUNTER(15), 1, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  expect_clean();

  begin("two pops and two tries of a full FIFO");
  fill_fifo(90);
  build(107);
  delete_order(106, 1, 1);
  delete_order(107, 1, 1);
  read_reg(RECOVERY, VALID | 90u, 0);
  read_reg(RECOVERY, VALID | 91u, 0);
  settle();
  read_reg(COUNTER(15), 1, 0);
  for (unsigned instr = 92; instr <= 105; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, VALID | 107u, 0);
  read_reg(RECOVERY, 0, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  select_book(107, BID);
  read_reg(BOOK_INFO, MARKED | POSTED, 0);
  expect_clean();

  begin("twenty meets in a row");
  meets = tio_obb_model_recovery_meets();
  fill_fifo(90);
  for (unsigned round = 0; round < 20; round++) {
    unsigned instr = 110u + round;
    build(instr);
    delete_order(instr, 1, 1);
    read_reg(RECOVERY, VALID | (round < 16 ? 90u + round : 110u + round - 16u), 0);
    settle();
    read_reg(STATUS, 16u << 8, 0);
  }
  read_reg(COUNTER(15), 0, 0);
  expect_value("pops that met a full try", tio_obb_model_recovery_meets() - meets, 20);
  expect_clean();

  begin("CLEAR_ALL after a meet");
  meet(90);
  send(CLEAR_ALL, 0, 0, 0, 0, 0, 1);
  settle();
  read_reg(STATUS, 0, 0);
  read_reg(RECOVERY, 0, 0);
  tio_obb_model_irq(now++, 0);
  expect_clean();

  // Faults after a meet
  begin("RECOVERY_OVERFLOW of two after a meet");
  meet(90);
  read_reg(COUNTER(15), 2, 0);
  expect_caught();

  begin("RECOVERY_LEVEL of 14 after a meet");
  meet(90);
  read_reg(STATUS, 14u << 8, 0);
  expect_caught();

  begin("level of the pop-first order with the count of the other");
  meet(90);
  read_reg(COUNTER(15), 1, 0);
  read_reg(STATUS, 16u << 8, 0);
  expect_caught();

  begin("posted bit clear after the pop came first");
  meet(90);
  read_reg(COUNTER(15), 0, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  expect_caught();

  begin("posted bit set after the try came first");
  meet(90);
  read_reg(COUNTER(15), 1, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED | POSTED, 0);
  expect_caught();

  begin("entry out of order after a meet");
  meet(90);
  read_reg(RECOVERY, VALID | 106u, 0);
  expect_caught();

  begin("entry that the try before the pop never pushed");
  meet(90);
  read_reg(COUNTER(15), 1, 0);
  for (unsigned instr = 91; instr <= 106; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  expect_caught();

  begin("FIFO that empties early after a meet");
  meet(90);
  read_reg(COUNTER(15), 0, 0);
  for (unsigned instr = 91; instr <= 105; instr++) {
    read_reg(RECOVERY, VALID | instr, 0);
  }
  read_reg(RECOVERY, 0, 0);
  expect_caught();

  begin("o_irq low after a meet");
  meet(90);
  tio_obb_model_irq(now++, 0);
  expect_caught();

  begin("second try posted while the first overflowed");
  fill_fifo(90);
  build(107);
  delete_order(106, 1, 1);
  delete_order(107, 1, 1);
  read_reg(RECOVERY, VALID | 90u, 0);
  settle();
  read_reg(COUNTER(15), 1, 0);
  select_book(107, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  select_book(106, BID);
  read_reg(BOOK_INFO, MARKED, 0);
  expect_caught();

  begin("meet count after a reset");
  meet(90);
  read_reg(STATUS, 16u << 8, 0);
  tio_obb_model_irq(now++, 1);
  expect_clean();
}

// Faults the model must report

static void case_faults(void)
{
  uint64_t seq;

  begin("wrong event opcode");
  reset_block(SIZE, SIZE);
  build(3);
  seq = add(3, BID, 1, 10, 1, 1);
  event(UPDATE, BID, 0, 1, 3, seq, 1);
  expect_caught();

  begin("wrong event quantity");
  seq = add(3, BID, 2, 10, 1, 1);
  event(UPDATE, BID, 0, 3, 3, seq, 1);
  expect_caught();

  begin("missing TLAST");
  seq = add(3, BID, 3, 11, 1, 1);
  event(INSERT, BID, 0, 1, 3, seq, 0);
  expect_caught();

  begin("event that is not owed");
  event(INSERT, BID, 0, 1, 3, seq, 1);
  expect_caught();

  begin("event of an open packet");
  seq = add(3, BID, 4, 12, 1, 0);
  event(INSERT, BID, 0, 1, 3, seq, 0);
  expect_caught();

  begin("own SEQ instead of the closing one");
  reset_block(SIZE, SIZE);
  build(3);
  seq = add(3, BID, 5, 12, 1, 0);
  add(3, BID, 6, 13, 1, 0);
  send(0xF, 0, 3, 0, 0, 0, 1);
  event(INSERT, BID, 0, 1, 3, seq, 0);
  event(INSERT, BID, 0, 1, 3, seq + 1, 1);
  expect_caught();

  begin("missing event");
  seq = add(3, BID, 7, 14, 1, 1);
  add(3, BID, 8, 15, 1, 1);
  event(INSERT, BID, 0, 1, 3, seq + 1, 1);
  expect_caught();

  begin("event of an unbuilt instrument");
  seq = add(4, BID, 9, 14, 1, 1);
  event(INSERT, BID, 0, 1, 4, seq, 1);
  expect_caught();

  begin("wrong counter");
  settle();
  read_reg(COUNTER(0), 3, 0);
  expect_caught();

  begin("wrong book quantity");
  select_book(3, BID);
  read_reg(BOOK_QTY(0), 2, 0);
  expect_caught();

  begin("wrong order bank");
  select_order(9);
  read_reg(ORDER_INFO, VALID | (1u << 16) | 4u, 0);
  expect_caught();

  begin("missing PSLVERR");
  read_reg(0x020, 0, 0);
  expect_caught();

  begin("PSLVERR on a good access");
  read_reg(CTRL, 0, 1);
  expect_caught();

  begin("slow register access");
  tio_obb_model_apb_setup(now, 0, CTRL, 0);
  now += 6;
  tio_obb_model_apb(now++, 0, CTRL, 0, 0, 0);
  expect_caught();

  begin("o_irq without a request");
  write_reg(CTRL, 1, 0, 2);
  now += 10;
  tio_obb_model_irq(now++, 1);
  expect_caught();

  begin("o_irq missing");
  delete_order(3, 999, 1);
  settle();
  tio_obb_model_irq(now++, 0);
  expect_caught();

  begin("wrong recovery entry");
  read_reg(RECOVERY, VALID | 4u, 0);
  expect_caught();

  begin("wrong recovery level");
  delete_order(3, 998, 1);
  settle();
  read_reg(STATUS, 1u << 8, 0);
  expect_caught();

  begin("message during the sweep");
  for (unsigned cycle = 0; cycle < 2; cycle++) {
    tio_obb_model_reset(now, SIZE, SIZE);
    reset_cycle = now++;
  }
  now += 5;
  add(3, BID, 1, 10, 1, 1);
  expect_caught();

  begin("STATUS.INIT low during the sweep");
  read_reg(STATUS, 0, 0);
  expect_caught();

  begin("events never sent");
  reset_block(SIZE, SIZE);
  build(3);
  add(3, BID, 1, 10, 1, 1);
  settle();
  tio_obb_model_final(now, 1);
  expect_caught();
}

// Random traffic on unbuilt instruments, checked through the windows and
// counters against books summed from a plain list of orders. Prices stay
// within 30 ticks a side, so no order is ever deep.
#define RANDOM_INSTRUMENTS 4u
#define RANDOM_ORDERS 700u
#define RANDOM_STEPS 30000u
#define PRICE_SPAN 30u

typedef struct {
  uint64_t id;
  unsigned instr;
  unsigned side;
  uint32_t price;
  uint32_t qty;
  unsigned bank;
  unsigned bucket;
  int live;
} plain_order_t;

static plain_order_t plain[RANDOM_ORDERS];
static unsigned plain_count;
static unsigned plain_buckets[2][SIZE];
static uint32_t plain_counters[17];
static uint64_t random_state = 0x2545F4914F6CDD1Dull;

static uint32_t random_below(uint32_t limit)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return (uint32_t)(random_state % limit);
}

static plain_order_t *plain_find(uint64_t id)
{
  for (unsigned index = 0; index < plain_count; index++) {
    if (plain[index].live && plain[index].id == id) {
      return &plain[index];
    }
  }
  return NULL;
}

static void plain_drop(plain_order_t *order)
{
  order->live = 0;
  plain_buckets[order->bank][order->bucket]--;
}

static uint32_t base_price(unsigned side)
{
  return side == BID ? 1000u : 1100u;
}

static void check_plain_book(unsigned instr, unsigned side)
{
  uint32_t qty[PRICE_SPAN];
  uint32_t count[PRICE_SPAN];
  unsigned levels = 0;
  unsigned k = 0;

  memset(qty, 0, sizeof(qty));
  memset(count, 0, sizeof(count));
  for (unsigned index = 0; index < plain_count; index++) {
    const plain_order_t *order = &plain[index];
    if (order->live && order->instr == instr && order->side == side) {
      unsigned offset = order->price - base_price(side);
      levels += count[offset] == 0;
      qty[offset] += order->qty;
      count[offset]++;
    }
  }

  select_book(instr, side);
  read_reg(BOOK_INFO, UNBUILT | levels, 0);
  for (unsigned step = 0; step < PRICE_SPAN && k < 16; step++) {
    unsigned offset = side == BID ? PRICE_SPAN - 1 - step : step;
    if (count[offset] == 0) {
      continue;
    }
    read_reg(BOOK_PRICE(k), base_price(side) + offset, 0);
    read_reg(BOOK_QTY(k), qty[offset], 0);
    read_reg(BOOK_COUNT(k), count[offset], 0);
    k++;
  }
  for (; k < 16; k++) {
    read_reg(BOOK_PRICE(k), 0, 0);
    read_reg(BOOK_QTY(k), 0, 0);
  }
}

static void check_plain_order(uint64_t id)
{
  const plain_order_t *order = plain_find(id);

  select_order(id);
  if (order == NULL) {
    read_reg(ORDER_INFO, 0, 0);
    read_reg(ORDER_PRICE, 0, 0);
    return;
  }
  read_reg(ORDER_INFO, VALID | (order->bank << 16) | (order->side << 12) | order->instr, 0);
  read_reg(ORDER_PRICE, order->price, 0);
  read_reg(ORDER_QTY, order->qty, 0);
}

static void random_message(void)
{
  unsigned choice = random_below(100);
  unsigned instr = random_below(RANDOM_INSTRUMENTS);
  plain_order_t *order = plain_count ? &plain[random_below(plain_count)] : NULL;
  uint64_t id;

  if (choice < 40 && plain_count < RANDOM_ORDERS) {
    unsigned side = random_below(2);
    uint32_t price = base_price(side) + random_below(PRICE_SPAN);
    uint32_t qty = 1 + random_below(1000);
    id = choice < 3 && order ? order->id : 0x100000u + plain_count;
    add(instr, side, id, price, qty, random_below(2));
    plain_counters[0]++;
    if (plain_find(id)) {
      plain_counters[8]++;
      return;
    }
    unsigned bucket0 = tio_obb_model_bucket(0, id);
    unsigned bucket1 = tio_obb_model_bucket(1, id);
    unsigned bank = plain_buckets[1][bucket1] < plain_buckets[0][bucket0] ? 1u : 0u;
    plain_order_t *added = &plain[plain_count++];
    added->id = id;
    added->instr = instr;
    added->side = side;
    added->price = price;
    added->qty = qty;
    added->bank = bank;
    added->bucket = bank ? bucket1 : bucket0;
    added->live = 1;
    plain_buckets[bank][added->bucket]++;
    return;
  }
  if (choice < 42) {
    send(ADD, 0, instr, 0x900000u, 5, 0, random_below(2));
    plain_counters[7]++;
    return;
  }
  if (choice < 43) {
    send(CLEAR, 0, instr, 0, 0, 0, 1);
    plain_counters[4]++;
    for (unsigned index = 0; index < plain_count; index++) {
      if (plain[index].live && plain[index].instr == instr) {
        plain_drop(&plain[index]);
      }
    }
    return;
  }
  if (order == NULL) {
    return;
  }

  // Mostly live orders under their own instrument, sometimes not. An id
  // can come back after its order died, so it is looked up again.
  id = order->id;
  if (!order->live && plain_find(id)) {
    order = plain_find(id);
  }
  if (order->live && random_below(10) != 0) {
    instr = order->instr;
  }
  if (!(order->live && order->instr == instr)) {
    order = NULL;
  }
  if (choice < 63) {
    uint32_t price = random_below(3) == 0 && order ? order->price
                                                     : base_price(order ? order->side : 0) +
                                                           random_below(PRICE_SPAN);
    uint32_t qty = 1 + random_below(1000);
    modify(instr, id, price, qty, random_below(2));
    plain_counters[1]++;
    if (order) {
      order->price = price;
      order->qty = qty;
    }
  } else if (choice < 85) {
    uint32_t qty = 1 + random_below(order ? order->qty + 5 : 50);
    reduce(instr, id, qty, random_below(2));
    plain_counters[2]++;
    if (order && qty >= order->qty) {
      plain_counters[11] += qty > order->qty;
      plain_drop(order);
    } else if (order) {
      order->qty -= qty;
    }
  } else {
    delete_order(instr, id, random_below(2));
    plain_counters[3]++;
    if (order) {
      plain_drop(order);
    }
  }
  if (order == NULL) {
    plain_counters[10]++;
  }
}

static void case_random_books(void)
{
  begin("random traffic against plain books");
  reset_block(SIZE, SIZE);
  for (unsigned step = 1; step <= RANDOM_STEPS; step++) {
    random_message();
    if (step % 500 == 0) {
      // A window written right after a message may hold the newest state.
      check_plain_book(random_below(RANDOM_INSTRUMENTS), random_below(2));
      settle();
      for (unsigned instr = 0; instr < RANDOM_INSTRUMENTS; instr++) {
        check_plain_book(instr, BID);
        check_plain_book(instr, ASK);
      }
      for (unsigned count = 0; count < 8 && plain_count; count++) {
        check_plain_order(plain[random_below(plain_count)].id);
      }
      for (unsigned counter = 0; counter < 13; counter++) {
        read_reg(COUNTER(counter), plain_counters[counter], 0);
      }
      read_reg(COUNTER(16), 0, 0);
    }
  }
  expect_value("events owed", tio_obb_model_events_owed(), 0);
  expect_clean();
}

int main(void)
{
  case_bucket_example();
  case_unbuilt_after_reset();
  case_publish_and_levels();
  case_duplicate_and_full();
  case_deep_and_exhaustion();
  case_recovery_overflow();
  case_registers();
  case_random_books();
  case_in_flight();
  case_publish_exhaustion();
  case_bounds();
  case_recovery_meets();
  case_faults();

  printf("%u cases, %u failures, %u model checks\n", cases, failures, tio_obb_model_checks());
  if (failures > 0) {
    printf("FAIL\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
