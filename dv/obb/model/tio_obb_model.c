// Transaction model of the order-book builder, called from the testbench
// through DPI-C

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tio_obb_model.h"

#define PRINT_LIMIT 20
#define DEFAULT_SIZE 4096u
#define HISTORY 4096u
#define UNDO_DEPTH 8u
#define BEAT_HISTORY 64u
#define LOOKAHEAD 4u

// The input buffer holds at most two messages, which a window copy may miss.
// A malformed message without i_s_tlast is dropped at the port and takes no
// entry, so it is not one of the two.
#define BUFFER_MISS 2u

// Bounds on how long a message can stay in flight while the output is
// ready. They only widen the ranges that counters, recovery reads and o_irq
// are checked against, so they are generous.
#define ENTRY_CYCLES 8u
#define SLOT_CYCLES 3u
#define TAIL_CYCLES 40u
#define PUBLISH_CYCLES 64u
#define CLEAR_EXTRA 64u
#define CLEAR_HOLD_EXTRA 64u
#define SWEEP_ROUND_PER_BUCKET 64u
#define CLEAR_ALL_EXTRA 96u
#define CLEAR_HISTORY 64u
#define CLEAR_LIST_DEPTH 16u
#define CLEAR_EPOCHS 3u

// Access times, setup cycle to completion
#define APB_FASTEST 1u
#define APB_SLOWEST 3u
#define WINDOW_SLOWEST 64u

// Recovery states kept at once, and post operations in flight
#define RECOVERY_WORLDS 1024u
#define POST_OPS 4096u

#define IRQ_LAG 3u
#define INIT_SLACK 4u
#define EVENT_COUNT_LAG 3u

#define VALID_BIT 0x80000000u
#define STATUS_FIELDS 0x00001F01u
#define BOOK_SEL_FIELDS 0x00010FFFu
#define RECOVERY_FIELDS 0x80000FFFu
#define POSTED_BIT 0x40000000u
#define ORDER_WORDS 3u

enum reg_kind {
  REG_NONE,
  REG_ID,
  REG_STATUS,
  REG_CTRL,
  REG_RECOVERY,
  REG_COUNTER,
  REG_BOOK_SEL,
  REG_BOOK_WORD,
  REG_ORDER_LO,
  REG_ORDER_HI,
  REG_ORDER_WORD
};

enum window_kind { WINDOW_NONE, WINDOW_BOOK, WINDOW_ORDER };

typedef struct {
  obb_event_t event;
  uint64_t seq;
  uint64_t release;
  uint8_t last;
} expect_t;

typedef struct {
  expect_t *item;
  size_t head;
  size_t count;
  size_t capacity;
} queue_t;

// States that a window copy may hold, oldest first
typedef struct {
  uint32_t *words;
  unsigned width;
  unsigned count;
  unsigned capacity;
} candidates_t;

typedef struct {
  uint16_t instr;
  uint64_t message;
} post_t;

enum post_kind { POST_TRY, POST_CLEAR, POST_FLUSH };

typedef struct {
  uint8_t kind;
  uint16_t instr;
  uint64_t message;
} post_op_t;

// One recovery state: the FIFO from its head, the posted bits and the
// RECOVERY_OVERFLOW count, after the first applied post operations. Each
// state also holds the posted values that the book window may show if the
// block is in that state (bit 0 for clear, bit 1 for set).
typedef struct {
  uint64_t applied;
  uint32_t overflow;
  unsigned level;
  post_t fifo[OBB_RECOVERY_DEPTH];
  uint8_t posted[OBB_MAX_INSTRUMENTS / 8];
  uint8_t book_posted;
} world_t;

static const char *const counter_names[OBB_NUM_COUNTERS] = {
    "ADD",      "MODIFY",   "REDUCE",    "DELETE",      "CLEAR",    "PUBLISH",
    "CLEAR_ALL", "MALFORMED", "DUPLICATE", "FULL",       "NOT_FOUND", "REDUCE_OVER",
    "NO_LEVEL", "OVERFLOW", "EXHAUSTED", "RECOVERY_OVERFLOW", "EVENTS"};

static const char *const event_names[4] = {"update", "insert", "delete", "resync"};

// Checking totals survive resets
static unsigned error_count;
static unsigned check_count;
static unsigned pops_meeting_full;

static struct {
  int ready;
  int reset_seen;
  unsigned instruments;
  unsigned buckets;
  unsigned init_depth;
  uint64_t reset_cycle;
  uint64_t last_cycle;
  obb_store_t *store;

  // Messages
  uint64_t messages;
  uint64_t last_accept;
  uint32_t counters[OBB_NUM_COUNTERS];
  uint32_t counters_before[HISTORY][OBB_NUM_COUNTERS];
  uint64_t cost_before[HISTORY];
  uint64_t total_cost;
  uint8_t buffered[HISTORY];

  // Undo records of the well-formed messages only, since a malformed one
  // changes nothing. Any number of malformed messages can then sit among
  // the messages that a window copy may miss.
  obb_undo_t undo[UNDO_DEPTH];
  uint64_t undos;
  uint64_t undos_before[HISTORY];
  uint64_t clear_all_undo;

  // Progress: every message below done has left the pipeline, and all of
  // them have by serial_end + TAIL_CYCLES unless events are owed.
  uint64_t done;
  uint64_t serial_end;
  int have_clear_all;
  uint64_t clear_all_message;
  uint64_t clear_all_cycle;
  unsigned clears;
  uint64_t clear_cycle[CLEAR_HISTORY];
  uint16_t clear_instr[CLEAR_HISTORY];

  // Events
  queue_t queue;
  int have_held;
  expect_t held;
  uint64_t beats;
  uint64_t beat_cycle[BEAT_HISTORY];
  int events_read_pending;
  uint64_t events_read_cycle;
  uint32_t events_read_value;
  uint32_t events_read_lower;

  // Recovery: post operations in message order, and the states that the
  // block may be in
  post_op_t ops[POST_OPS];
  uint64_t ops_base;
  uint64_t ops_end;
  uint64_t settled;
  int ops_full_reported;
  world_t world_store[2][RECOVERY_WORLDS];
  world_t *worlds;
  world_t *next;
  uint32_t next_hash[RECOVERY_WORLDS];
  unsigned world_count;
  unsigned next_count;
  unsigned worlds_peak;
  int worlds_overrun;
  uint64_t irq_hold_until;

  // Registers
  uint32_t irq_en;
  uint32_t book_sel;
  uint32_t order_lo;
  uint32_t order_hi;

  // APB access in progress
  int setup_valid;
  uint64_t setup_cycle;
  uint32_t setup_write;
  uint32_t setup_addr;
  uint32_t setup_wdata;
  uint64_t setup_oldest;
  uint64_t setup_first;

  // Windows
  enum window_kind pending_kind;
  unsigned pending_instr;
  unsigned pending_side;
  uint64_t pending_id;
  candidates_t pending;
  int pending_meets_clear_all;
  uint64_t pending_clear_all_cycle;
  candidates_t pending_before_clear_all;
  candidates_t book;
  candidates_t order;
} m;

// Reporting
void tio_obb_model_fail(uint64_t cycle, const char *format, ...)
{
  va_list args;

  error_count++;
  if (error_count > PRINT_LIMIT) {
    if (error_count == PRINT_LIMIT + 1) {
      printf("ERROR model: more than %d errors, the rest are counted only\n", PRINT_LIMIT);
    }
    return;
  }
  printf("ERROR cycle %llu: ", (unsigned long long)cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

void tio_obb_model_count_check(void)
{
  check_count++;
}

static void *grow(void *data, unsigned *capacity, size_t size)
{
  unsigned next = *capacity ? *capacity * 2 : 16;
  void *moved = realloc(data, (size_t)next * size);

  if (moved == NULL) {
    fprintf(stderr, "ERROR model: out of memory\n");
    exit(2);
  }
  *capacity = next;
  return moved;
}

// Candidate states of a window

static void candidates_clear(candidates_t *list, unsigned width)
{
  list->width = width;
  list->count = 0;
}

static void candidates_add(candidates_t *list, const uint32_t *words)
{
  if (list->count > 0 &&
      memcmp(&list->words[(list->count - 1) * list->width], words, list->width * sizeof(uint32_t)) ==
          0) {
    return;
  }
  while (list->count * list->width + list->width > list->capacity) {
    list->words = (uint32_t *)grow(list->words, &list->capacity, sizeof(uint32_t));
  }
  memcpy(&list->words[list->count * list->width], words, list->width * sizeof(uint32_t));
  list->count++;
}

static void candidates_copy(candidates_t *to, const candidates_t *from)
{
  candidates_clear(to, from->width);
  for (unsigned index = 0; index < from->count; index++) {
    candidates_add(to, &from->words[index * from->width]);
  }
}

static void candidates_zero(candidates_t *list, unsigned width)
{
  uint32_t zero[OBB_BOOK_WORDS];

  memset(zero, 0, sizeof(zero));
  candidates_clear(list, width);
  candidates_add(list, zero);
}

// Messages in flight

static void recovery_init(void);
static void recovery_settle(uint64_t cycle, uint64_t oldest);

static unsigned ring(uint64_t message)
{
  return (unsigned)(message % HISTORY);
}

static int quiet(uint64_t cycle)
{
  return m.queue.count == 0 && cycle >= m.serial_end + TAIL_CYCLES;
}

// Index of the oldest message that may not have finished every slot
static uint64_t oldest_in_flight(uint64_t cycle)
{
  if (quiet(cycle)) {
    m.done = m.messages;
  }
  recovery_settle(cycle, m.done);
  return m.done;
}

static int clear_all_in_flight(uint64_t oldest)
{
  return m.have_clear_all && m.clear_all_message >= oldest;
}

// A CLEAR can only be held while the clear list is full or its instrument
// already has three epochs on it. An entry leaves at most one round after
// its latest CLEAR, and that CLEAR may itself have waited behind others, so
// the CLEARs of the last two rounds count.
static int clear_may_wait(uint64_t cycle, unsigned instr)
{
  uint64_t round = SWEEP_ROUND_PER_BUCKET * (uint64_t)m.buckets;
  uint64_t window = 2u * round + 1024u;
  uint8_t seen[OBB_MAX_INSTRUMENTS];
  unsigned distinct = 0;
  unsigned same = 0;
  unsigned kept = m.clears < CLEAR_HISTORY ? m.clears : CLEAR_HISTORY;
  unsigned recent = 0;

  memset(seen, 0, sizeof(seen));
  for (unsigned index = 0; index < kept; index++) {
    unsigned slot = (m.clears - 1 - index) % CLEAR_HISTORY;
    if (m.clear_cycle[slot] + window < cycle) {
      break;
    }
    recent++;
    same += m.clear_instr[slot] == instr;
    if (!seen[m.clear_instr[slot]]) {
      seen[m.clear_instr[slot]] = 1;
      distinct++;
    }
  }
  return recent == CLEAR_HISTORY || same >= CLEAR_EPOCHS ||
         (distinct >= CLEAR_LIST_DEPTH && !seen[instr]);
}

static uint64_t message_cost(uint64_t cycle, const obb_msg_t *msg, int malformed)
{
  uint64_t cost;

  if (malformed) {
    return msg->last ? SLOT_CYCLES : 0u;
  }
  switch (msg->opcode) {
  case OBB_MSG_MODIFY:
    return 2u * SLOT_CYCLES;
  case OBB_MSG_PUBLISH:
    return 2u * SLOT_CYCLES + PUBLISH_CYCLES;
  case OBB_MSG_CLEAR:
    cost = SLOT_CYCLES + CLEAR_EXTRA;
    if (clear_may_wait(cycle, msg->instr)) {
      cost += 2u * (uint64_t)m.buckets + CLEAR_HOLD_EXTRA;
    }
    m.clear_cycle[m.clears % CLEAR_HISTORY] = cycle;
    m.clear_instr[m.clears % CLEAR_HISTORY] = (uint16_t)msg->instr;
    m.clears++;
    return cost;
  case OBB_MSG_CLEAR_ALL:
    return SLOT_CYCLES + m.init_depth + CLEAR_ALL_EXTRA;
  default:
    return SLOT_CYCLES;
  }
}

// Set-up and reset

static void undo_release_all(void)
{
  for (unsigned index = 0; index < UNDO_DEPTH; index++) {
    obb_undo_release(&m.undo[index]);
  }
}

static int valid_size(unsigned value)
{
  return value >= OBB_MIN_SIZE && value <= OBB_MAX_INSTRUMENTS && (value & (value - 1)) == 0;
}

static void model_init(unsigned instruments, unsigned buckets)
{
  undo_release_all();
  obb_store_free(m.store);

  m.instruments = instruments;
  m.buckets = buckets;
  m.init_depth = instruments > buckets ? instruments : buckets;
  m.store = obb_store_new(instruments, buckets);

  m.messages = 0;
  m.undos = 0;
  m.last_accept = 0;
  memset(m.counters, 0, sizeof(m.counters));
  m.total_cost = 0;
  m.done = 0;
  m.serial_end = 0;
  m.have_clear_all = 0;
  m.clear_all_cycle = 0;
  m.clears = 0;

  m.queue.head = 0;
  m.queue.count = 0;
  m.have_held = 0;
  m.beats = 0;
  m.events_read_pending = 0;

  m.worlds = m.world_store[0];
  m.next = m.world_store[1];
  m.ops_full_reported = 0;
  recovery_init();

  m.irq_en = 0;
  m.book_sel = 0;
  m.order_lo = 0;
  m.order_hi = 0;
  m.setup_valid = 0;
  m.pending_kind = WINDOW_NONE;
  m.pending_meets_clear_all = 0;
  candidates_zero(&m.book, OBB_BOOK_WORDS);
  candidates_zero(&m.order, ORDER_WORDS);
  m.ready = 1;
}

static void ensure_ready(void)
{
  if (!m.ready) {
    model_init(DEFAULT_SIZE, DEFAULT_SIZE);
  }
}

static void resolve_events_read(uint64_t cycle, int final);

// Common start of every entry point that reports something at the ports
static void enter(uint64_t cycle, const char *what)
{
  ensure_ready();
  if (!m.reset_seen) {
    m.reset_seen = 1;
    tio_obb_model_fail(cycle, "%s before any reset", what);
  }
  resolve_events_read(cycle, 0);
  m.last_cycle = cycle;
}

void tio_obb_model_reset(uint64_t cycle, uint32_t instruments, uint32_t buckets)
{
  ensure_ready();
  if (!valid_size(instruments) || !valid_size(buckets)) {
    tio_obb_model_fail(cycle, "sizes %u instruments and %u buckets are not powers of two from %u to %u",
                       instruments, buckets, OBB_MIN_SIZE, OBB_MAX_INSTRUMENTS);
    instruments = valid_size(instruments) ? instruments : DEFAULT_SIZE;
    buckets = valid_size(buckets) ? buckets : DEFAULT_SIZE;
  }

  // A run of reset cycles starts the model once.
  if (!m.reset_seen || cycle != m.reset_cycle + 1 || instruments != m.instruments ||
      buckets != m.buckets) {
    model_init(instruments, buckets);
  }
  m.reset_seen = 1;
  m.reset_cycle = cycle;
  m.last_cycle = cycle;
  m.irq_hold_until = cycle + 1;
}

// Book callbacks

void obb_count(unsigned counter)
{
  m.counters[counter]++;
}

// Recovery FIFO
//
// The block makes each post try some cycles after the handshake of its
// message, and the ports do not show which cycle. A RECOVERY pop can
// therefore come before or after any try of a message still in flight, and
// a try that found the FIFO full finds room when a pop came first. We keep
// every recovery state that some order of the tries and pops allows, each
// with the number of tries it has made, and every read keeps the states
// that give the value read.

static uint32_t world_hash(const world_t *world)
{
  uint32_t hash = 2166136261u;
  const uint8_t *bytes = world->posted;

  hash = (hash ^ world->level ^ ((uint32_t)world->book_posted << 8)) * 16777619u;
  hash = (hash ^ world->overflow) * 16777619u;
  hash = (hash ^ (uint32_t)world->applied) * 16777619u;
  for (unsigned index = 0; index < world->level; index++) {
    hash = (hash ^ world->fifo[index].instr) * 16777619u;
  }
  for (unsigned index = 0; index < sizeof(world->posted); index += 8) {
    uint64_t word;
    memcpy(&word, &bytes[index], sizeof(word));
    if (word != 0) {
      hash = (hash ^ (uint32_t)word ^ (uint32_t)(word >> 32) ^ index) * 16777619u;
    }
  }
  return hash;
}

static int world_equal(const world_t *left, const world_t *right)
{
  if (left->applied != right->applied || left->level != right->level ||
      left->overflow != right->overflow || left->book_posted != right->book_posted) {
    return 0;
  }
  for (unsigned index = 0; index < left->level; index++) {
    if (left->fifo[index].instr != right->fifo[index].instr ||
        left->fifo[index].message != right->fifo[index].message) {
      return 0;
    }
  }
  return memcmp(left->posted, right->posted, sizeof(left->posted)) == 0;
}

static int is_posted(const world_t *world, unsigned instr)
{
  return (world->posted[instr / 8] >> (instr % 8)) & 1u;
}

static void set_posted(world_t *world, unsigned instr, int value)
{
  if (value) {
    world->posted[instr / 8] |= (uint8_t)(1u << (instr % 8));
  } else {
    world->posted[instr / 8] &= (uint8_t)~(1u << (instr % 8));
  }
}

static const post_op_t *op_at(uint64_t index)
{
  return &m.ops[index % POST_OPS];
}

// Returns 1 for a try that found the FIFO full
static int world_step(world_t *world)
{
  const post_op_t *op = op_at(world->applied);
  int full = 0;

  world->applied++;
  switch (op->kind) {
  case POST_TRY:
    if (is_posted(world, op->instr)) {
      break;
    }
    if (world->level == OBB_RECOVERY_DEPTH) {
      world->overflow++;
      full = 1;
      break;
    }
    world->fifo[world->level].instr = op->instr;
    world->fifo[world->level].message = op->message;
    world->level++;
    set_posted(world, op->instr, 1);
    break;
  case POST_CLEAR:
    set_posted(world, op->instr, 0);
    break;
  default:
    world->level = 0;
    memset(world->posted, 0, sizeof(world->posted));
    break;
  }
  return full;
}

// A try of a posted instrument and a CLEAR of an unposted one change
// nothing whenever they come, so a state can step over them at once.
static void world_skip(world_t *world)
{
  while (world->applied < m.ops_end) {
    const post_op_t *op = op_at(world->applied);
    if ((op->kind == POST_TRY && is_posted(world, op->instr)) ||
        (op->kind == POST_CLEAR && !is_posted(world, op->instr))) {
      world->applied++;
    } else {
      break;
    }
  }
}

// Steps of the messages that have left the pipeline
static void world_certain(world_t *world, uint64_t oldest)
{
  while (world->applied < m.ops_end && op_at(world->applied)->message < oldest) {
    (void)world_step(world);
  }
  world_skip(world);
}

static void worlds_begin(void)
{
  m.next_count = 0;
}

static void worlds_offer(const world_t *world)
{
  uint32_t hash = world_hash(world);

  for (unsigned index = 0; index < m.next_count; index++) {
    if (m.next_hash[index] == hash && world_equal(&m.next[index], world)) {
      return;
    }
  }
  if (m.next_count == RECOVERY_WORLDS) {
    m.worlds_overrun = 1;
    return;
  }
  m.next[m.next_count] = *world;
  m.next_hash[m.next_count] = hash;
  m.next_count++;
}

static void ops_trim(void)
{
  uint64_t lowest = m.ops_end;

  for (unsigned index = 0; index < m.world_count; index++) {
    if (m.worlds[index].applied < lowest) {
      lowest = m.worlds[index].applied;
    }
  }
  m.ops_base = lowest;
}

// Keeps the offered states when there are any, and returns their number
static unsigned worlds_commit(uint64_t cycle)
{
  world_t *swap;
  unsigned kept = m.next_count;

  if (m.worlds_overrun) {
    m.worlds_overrun = 0;
    tio_obb_model_fail(cycle, "more than %u orders of recovery pops and post tries in flight remain possible",
                       RECOVERY_WORLDS);
  }
  if (kept == 0) {
    return 0;
  }
  swap = m.worlds;
  m.worlds = m.next;
  m.next = swap;
  m.world_count = kept;
  if (kept > m.worlds_peak) {
    m.worlds_peak = kept;
  }
  ops_trim();
  return kept;
}

static void recovery_settle(uint64_t cycle, uint64_t oldest)
{
  world_t world;

  // A book window copy is tied to the states of its write, so they wait.
  if (oldest <= m.settled || (m.setup_valid && m.pending_kind == WINDOW_BOOK)) {
    return;
  }
  m.settled = oldest;
  worlds_begin();
  for (unsigned index = 0; index < m.world_count; index++) {
    world = m.worlds[index];
    world_certain(&world, oldest);
    worlds_offer(&world);
  }
  (void)worlds_commit(cycle);
}

static void recovery_init(void)
{
  memset(&m.worlds[0], 0, sizeof(world_t));
  m.worlds[0].book_posted = 1u;
  m.world_count = 1;
  m.worlds_peak = 1;
  m.worlds_overrun = 0;
  m.ops_base = 0;
  m.ops_end = 0;
  m.settled = 0;
}

static void post_op(unsigned kind, unsigned instr)
{
  post_op_t *op;

  if (m.ops_end - m.ops_base == POST_OPS) {
    // Every state steps over the oldest operation, which only narrows what
    // is accepted.
    for (unsigned index = 0; index < m.world_count; index++) {
      if (m.worlds[index].applied == m.ops_base) {
        (void)world_step(&m.worlds[index]);
      }
    }
    if (!m.ops_full_reported) {
      m.ops_full_reported = 1;
      tio_obb_model_fail(m.last_cycle, "more than %u post tries in flight", POST_OPS);
    }
    ops_trim();
  }
  op = &m.ops[m.ops_end % POST_OPS];
  op->kind = (uint8_t)kind;
  op->instr = (uint16_t)instr;
  op->message = m.messages;
  m.ops_end++;
  for (unsigned index = 0; index < m.world_count; index++) {
    world_skip(&m.worlds[index]);
  }
}

// Book callbacks: a slot of a marked instrument, and a CLEAR
void obb_post_slot(unsigned instr)
{
  post_op(POST_TRY, instr);
}

void obb_post_clear(unsigned instr)
{
  post_op(POST_CLEAR, instr);
}

// Range of a field over every state and every number of steps in flight
typedef struct {
  uint32_t lowest;
  uint32_t highest;
} span_t;

static void span_add(span_t *span, int *any, uint32_t value)
{
  if (!*any || value < span->lowest) {
    span->lowest = value;
  }
  if (!*any || value > span->highest) {
    span->highest = value;
  }
  *any = 1;
}

enum { FIELD_LEVEL, FIELD_OVERFLOW };

static uint32_t world_field(const world_t *world, unsigned field)
{
  return field == FIELD_LEVEL ? world->level : world->overflow;
}

// Keeps the states that give the value read. Returns 0 and changes nothing
// when none does.
static int recovery_narrow(uint64_t cycle, uint64_t oldest, unsigned field, uint32_t seen,
                           span_t *span)
{
  world_t world;
  int any = 0;

  worlds_begin();
  for (unsigned index = 0; index < m.world_count; index++) {
    world = m.worlds[index];
    world_certain(&world, oldest);
    for (;;) {
      span_add(span, &any, world_field(&world, field));
      if (world_field(&world, field) == seen) {
        worlds_offer(&world);
      }
      if (world.applied == m.ops_end) {
        break;
      }
      (void)world_step(&world);
      world_skip(&world);
    }
  }
  return worlds_commit(cycle) > 0;
}

// A pop. The read returns the head of the state it meets, or 0 when that
// state is empty.
static void recovery_pop(uint64_t cycle, uint64_t oldest, uint32_t seen)
{
  world_t world;
  int meets = 0;
  int valid = (seen & VALID_BIT) != 0;
  uint32_t heads[4];
  unsigned head_count = 0;
  int empty = 0;

  worlds_begin();
  for (unsigned index = 0; index < m.world_count; index++) {
    world = m.worlds[index];
    world_certain(&world, oldest);
    for (;;) {
      if (world.level == 0) {
        empty = 1;
        if (!valid) {
          worlds_offer(&world);
        }
      } else {
        uint32_t head = VALID_BIT | world.fifo[0].instr;
        if (head_count < 4 && (head_count == 0 || heads[head_count - 1] != head)) {
          heads[head_count++] = head;
        }
        if (seen == head) {
          world_t popped = world;
          memmove(&popped.fifo[0], &popped.fifo[1], (popped.level - 1) * sizeof(post_t));
          popped.level--;
          memset(&popped.fifo[popped.level], 0, sizeof(post_t));
          worlds_offer(&popped);
        }
      }
      if (world.applied == m.ops_end) {
        break;
      }
      meets |= world_step(&world);
      world_skip(&world);
    }
  }
  if (meets) {
    pops_meeting_full++;
  }
  if (worlds_commit(cycle) > 0) {
    return;
  }

  // The block popped some entry, so the checks go on from the states with
  // their heads popped.
  if (valid) {
    worlds_begin();
    for (unsigned index = 0; index < m.world_count; index++) {
      world = m.worlds[index];
      world_certain(&world, oldest);
      if (world.level > 0) {
        memmove(&world.fifo[0], &world.fifo[1], (world.level - 1) * sizeof(post_t));
        world.level--;
        memset(&world.fifo[world.level], 0, sizeof(post_t));
      }
      worlds_offer(&world);
    }
    (void)worlds_commit(cycle);
  }
  if (head_count == 0) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0 (FIFO empty)", seen);
  } else if (empty) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0x%08x or 0 (post in flight)",
                       seen, heads[0]);
  } else if (head_count == 1) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0x%08x", seen, heads[0]);
  } else {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected one of %u heads, first 0x%08x",
                       seen, head_count, heads[0]);
  }
}

// Whether o_irq may be low and may be high. The FIFO can be empty or not in
// any state, at any number of steps in flight.
static void recovery_may(uint64_t oldest, int *may_empty, int *may_full)
{
  world_t world;

  *may_empty = 0;
  *may_full = 0;
  for (unsigned index = 0; index < m.world_count && !(*may_empty && *may_full); index++) {
    if (m.worlds[index].applied == m.ops_end) {
      *may_empty |= m.worlds[index].level == 0;
      *may_full |= m.worlds[index].level > 0;
      continue;
    }
    world = m.worlds[index];
    world_certain(&world, oldest);
    for (;;) {
      *may_empty |= world.level == 0;
      *may_full |= world.level > 0;
      if (world.applied == m.ops_end || (*may_empty && *may_full)) {
        break;
      }
      (void)world_step(&world);
      world_skip(&world);
    }
  }
}

// Gives each state the posted values that a book copy of instr may show.
// The copy comes after every message before first, and after the step at
// which the state stands, because no state moves during the write.
static void recovery_book_copy(unsigned instr, uint64_t first)
{
  world_t world;

  for (unsigned index = 0; index < m.world_count; index++) {
    unsigned values = 0;
    world = m.worlds[index];
    world_certain(&world, first);
    for (;;) {
      values |= 1u << is_posted(&world, instr);
      if (world.applied == m.ops_end) {
        break;
      }
      (void)world_step(&world);
    }
    m.worlds[index].book_posted = (uint8_t)values;
  }
}

// Keeps the states whose book copy may show the posted bit read
static int recovery_book_read(uint64_t cycle, unsigned posted)
{
  worlds_begin();
  for (unsigned index = 0; index < m.world_count; index++) {
    if ((m.worlds[index].book_posted >> posted) & 1u) {
      worlds_offer(&m.worlds[index]);
    }
  }
  return worlds_commit(cycle) > 0;
}

// Expected events

static void queue_push(const expect_t *item)
{
  queue_t *queue = &m.queue;

  if (queue->count == queue->capacity) {
    size_t next = queue->capacity ? 2 * queue->capacity : 256;
    expect_t *moved = (expect_t *)malloc(next * sizeof(expect_t));
    if (moved == NULL) {
      fprintf(stderr, "ERROR model: out of memory\n");
      exit(2);
    }
    for (size_t index = 0; index < queue->count; index++) {
      moved[index] = queue->item[(queue->head + index) % queue->capacity];
    }
    free(queue->item);
    queue->item = moved;
    queue->head = 0;
    queue->capacity = next;
  }
  queue->item[(queue->head + queue->count) % queue->capacity] = *item;
  queue->count++;
}

static expect_t *queue_at(size_t index)
{
  return &m.queue.item[(m.queue.head + index) % m.queue.capacity];
}

static void queue_drop(size_t count)
{
  m.queue.head = (m.queue.head + count) % m.queue.capacity;
  m.queue.count -= count;
}

// The newest event of an open packet waits for the next event or the end
// of the packet, which also gives it TLAST and the closing SEQ.
static void packet_events(const obb_msg_t *msg, const obb_events_t *events)
{
  for (unsigned index = 0; index < events->count; index++) {
    if (m.have_held) {
      m.held.release = m.messages;
      queue_push(&m.held);
    }
    m.held.event = events->event[index];
    m.held.seq = msg->seq;
    m.held.last = 0;
    m.have_held = 1;
  }
  if (msg->last && m.have_held) {
    m.held.last = 1;
    m.held.seq = msg->seq;
    m.held.release = m.messages;
    queue_push(&m.held);
    m.have_held = 0;
  }
}

static void pack_event(const obb_event_t *event, uint64_t seq, uint32_t *words)
{
  words[0] = (uint32_t)(event->opcode & 3u) | ((uint32_t)(event->side & 1u) << 2) |
             ((uint32_t)(event->level & 15u) << 4) | ((event->qty & OBB_EVENT_QTY_MAX) << 8);
  words[1] = event->instr & 0xFFFu;
  words[2] = (uint32_t)seq;
  words[3] = (uint32_t)(seq >> 32) & 0xFFFFu;
}

static void format_event(char *text, size_t size, const uint32_t *words, unsigned last)
{
  snprintf(text, size, "%s side %u level %u qty %u instr %u seq %llu%s (0x%08x_%08x_%08x_%08x)",
           event_names[words[0] & 3u], (words[0] >> 2) & 1u, (words[0] >> 4) & 15u,
           (words[0] >> 8) & OBB_EVENT_QTY_MAX, words[1] & 0xFFFu,
           (unsigned long long)(((uint64_t)(words[3] & 0xFFFFu) << 32) | words[2]),
           last ? " TLAST" : "", words[3], words[2], words[1], words[0]);
}

// Window views of the current state

static void book_words(const obb_instr_t *instr, unsigned side, uint32_t *words)
{
  obb_book_view_t view;

  obb_book_view(instr, side, &view);
  memcpy(words, view.word, sizeof(view.word));
}

static void order_words(const obb_order_t *order, uint32_t *words)
{
  obb_order_view_t view;

  obb_order_view(order, &view);
  words[0] = view.info;
  words[1] = view.price;
  words[2] = view.qty;
}

static void pending_add_current(void)
{
  uint32_t words[OBB_BOOK_WORDS];

  if (m.pending_kind == WINDOW_BOOK) {
    book_words(&m.store->instr[m.pending_instr], m.pending_side, words);
  } else {
    order_words(obb_order_find(m.store, m.pending_id), words);
  }
  candidates_add(&m.pending, words);
}

// Fills the pending candidates with the target's state after each message
// from first on, by walking the undo records back from the current state.
static void pending_start(uint64_t first)
{
  uint32_t states[UNDO_DEPTH + 1][OBB_BOOK_WORDS];
  obb_instr_t instr;
  obb_order_t order;
  int live = 0;
  unsigned count = 0;
  const obb_order_t *found;
  uint64_t oldest_undo = first < m.messages ? m.undos_before[ring(first)] : m.undos;

  candidates_clear(&m.pending, m.pending_kind == WINDOW_BOOK ? OBB_BOOK_WORDS : ORDER_WORDS);
  if (m.pending_kind == WINDOW_BOOK) {
    instr = m.store->instr[m.pending_instr];
    book_words(&instr, m.pending_side, states[count++]);
  } else {
    found = obb_order_find(m.store, m.pending_id);
    live = found != NULL;
    if (live) {
      order = *found;
    }
    order_words(live ? &order : NULL, states[count++]);
  }

  for (uint64_t serial = m.undos; serial > oldest_undo; serial--) {
    const obb_undo_t *undo = &m.undo[(serial - 1) % UNDO_DEPTH];
    if (m.pending_kind == WINDOW_BOOK) {
      const obb_instr_t *before = obb_undo_instr(undo, m.pending_instr);
      if (before != NULL) {
        instr = *before;
      }
      book_words(&instr, m.pending_side, states[count++]);
    } else {
      if (obb_undo_order(undo, m.pending_id, &found)) {
        live = found != NULL;
        if (live) {
          order = *found;
        }
      }
      order_words(live ? &order : NULL, states[count++]);
    }
  }

  // States before a CLEAR_ALL in range are kept apart as well, for a write
  // that completes too early to have waited for its sweep.
  m.pending_meets_clear_all = m.have_clear_all && m.clear_all_message >= first;
  m.pending_clear_all_cycle = m.clear_all_cycle;
  candidates_clear(&m.pending_before_clear_all, m.pending.width);
  while (count > 0) {
    count--;
    candidates_add(&m.pending, states[count]);
    if (m.pending_meets_clear_all && count >= m.undos - m.clear_all_undo) {
      candidates_add(&m.pending_before_clear_all, states[count]);
    }
  }
}

static void pending_meet_clear_all(uint64_t cycle)
{
  candidates_copy(&m.pending_before_clear_all, &m.pending);
  m.pending_meets_clear_all = 1;
  m.pending_clear_all_cycle = cycle;
}

// A window write that meets a CLEAR_ALL's sweep completes after it, which
// ends no sooner than the sweep depth after the CLEAR_ALL. A write that
// completes sooner was served before the CLEAR_ALL took effect.
static const candidates_t *pending_copies(uint64_t cycle)
{
  if (m.pending_meets_clear_all && cycle < m.pending_clear_all_cycle + m.init_depth) {
    return &m.pending_before_clear_all;
  }
  return &m.pending;
}

// Messages

static uint64_t bits_of(const uint32_t *words, unsigned lsb, unsigned width)
{
  uint64_t value = 0;

  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    value |= (uint64_t)((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

static int malformed(const obb_msg_t *msg)
{
  if (msg->opcode < OBB_MSG_ADD || msg->opcode > OBB_MSG_CLEAR_ALL) {
    return 1;
  }
  if (msg->opcode != OBB_MSG_CLEAR_ALL && msg->instr >= m.instruments) {
    return 1;
  }
  return (msg->opcode == OBB_MSG_ADD || msg->opcode == OBB_MSG_MODIFY ||
          msg->opcode == OBB_MSG_REDUCE) &&
         msg->qty == 0;
}

// The flush empties the FIFO and the posted bits after every earlier post
// try, and is ordered with pops like a try.
static void clear_all(uint64_t cycle, obb_undo_t *undo)
{
  undo->old_store = m.store;
  m.store = obb_store_new(m.instruments, m.buckets);
  post_op(POST_FLUSH, 0);
  m.have_clear_all = 1;
  m.clear_all_message = m.messages;
  m.clear_all_undo = m.undos - 1;
  m.clear_all_cycle = cycle;
}

void tio_obb_model_message(uint64_t cycle, uint32_t w7, uint32_t w6, uint32_t w5, uint32_t w4,
                           uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0, uint32_t last)
{
  uint32_t words[8];
  obb_msg_t msg;
  obb_events_t events;
  obb_undo_t *undo;
  int bad;
  uint64_t start;
  uint64_t cost;

  enter(cycle, "message");
  tio_obb_model_count_check();
  if (cycle <= m.reset_cycle + m.init_depth) {
    tio_obb_model_fail(cycle, "message accepted %llu cycles after reset, during the memory sweep of %u cycles",
                       (unsigned long long)(cycle - m.reset_cycle), m.init_depth);
  }

  words[0] = w0;
  words[1] = w1;
  words[2] = w2;
  words[3] = w3;
  words[4] = w4;
  words[5] = w5;
  words[6] = w6;
  words[7] = w7;
  msg.opcode = (unsigned)bits_of(words, 0, 4);
  msg.side = (unsigned)bits_of(words, 4, 1);
  msg.instr = (unsigned)bits_of(words, 16, 16);
  msg.seq = bits_of(words, 32, 48);
  msg.id = bits_of(words, 80, 64);
  msg.price = (uint32_t)bits_of(words, 144, 32);
  msg.qty = (uint32_t)bits_of(words, 176, 32);
  msg.last = last & 1u;
  bad = malformed(&msg);

  // History for counter ranges and window copies
  (void)oldest_in_flight(cycle);
  memcpy(m.counters_before[ring(m.messages)], m.counters, sizeof(m.counters));
  m.cost_before[ring(m.messages)] = m.total_cost;
  m.buffered[ring(m.messages)] = !bad || msg.last;
  m.undos_before[ring(m.messages)] = m.undos;

  events.count = 0;
  if (bad) {
    m.counters[OBB_CNT_MALFORMED]++;
  } else {
    undo = &m.undo[m.undos % UNDO_DEPTH];
    obb_undo_release(undo);
    m.undos++;
    m.counters[msg.opcode - 1]++;
    if (msg.opcode == OBB_MSG_CLEAR_ALL) {
      if (m.pending_kind != WINDOW_NONE) {
        pending_meet_clear_all(cycle);
      }
      clear_all(cycle, undo);
    } else {
      obb_apply(m.store, &msg, &events, undo);
    }
  }
  packet_events(&msg, &events);

  cost = message_cost(cycle, &msg, bad);
  start = m.serial_end > cycle + ENTRY_CYCLES ? m.serial_end : cycle + ENTRY_CYCLES;
  m.serial_end = start + cost;
  m.total_cost += cost;
  m.last_accept = cycle;
  m.messages++;

  if (m.pending_kind != WINDOW_NONE) {
    pending_add_current();
  }
}

// Events on the output

// An event shows that every message before the one that released it has
// left the pipeline, and the rest need at most their own costs from now.
// Both bounds hold, so the tighter one is kept.
static void note_progress(uint64_t cycle, uint64_t release)
{
  uint64_t remaining = m.total_cost;

  if (release > m.done) {
    m.done = release;
  }
  if (m.messages - release < HISTORY) {
    remaining = m.total_cost - m.cost_before[ring(release)];
  }
  if (cycle + remaining < m.serial_end) {
    m.serial_end = cycle + remaining;
  }
}

void tio_obb_model_beat(uint64_t cycle, uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0,
                        uint32_t last)
{
  uint32_t seen[4];
  uint32_t expected[4];
  char seen_text[160];
  char expected_text[160];
  size_t match = 0;
  int found = 0;

  enter(cycle, "event");
  tio_obb_model_count_check();
  seen[0] = w0;
  seen[1] = w1;
  seen[2] = w2;
  seen[3] = w3;
  last &= 1u;
  format_event(seen_text, sizeof(seen_text), seen, last);

  m.beat_cycle[m.beats % BEAT_HISTORY] = cycle;
  m.beats++;

  if (m.queue.count == 0) {
    if (m.have_held) {
      pack_event(&m.held.event, m.held.seq, expected);
      format_event(expected_text, sizeof(expected_text), expected, 0);
      tio_obb_model_fail(cycle, "event %s left while its packet was still open (held: %s)", seen_text,
                         expected_text);
      m.have_held = 0;
    } else {
      tio_obb_model_fail(cycle, "event %s, but none is owed", seen_text);
    }
    return;
  }

  for (size_t index = 0; index < m.queue.count && index <= LOOKAHEAD; index++) {
    const expect_t *item = queue_at(index);
    pack_event(&item->event, item->seq, expected);
    if (memcmp(expected, seen, sizeof(seen)) == 0 && item->last == last) {
      match = index;
      found = 1;
      break;
    }
  }

  if (found && match > 0) {
    const expect_t *item = queue_at(0);
    pack_event(&item->event, item->seq, expected);
    format_event(expected_text, sizeof(expected_text), expected, item->last);
    tio_obb_model_fail(cycle, "%zu owed events missing before %s, the first is %s", match, seen_text,
                       expected_text);
  } else if (!found) {
    const expect_t *item = queue_at(0);
    pack_event(&item->event, item->seq, expected);
    format_event(expected_text, sizeof(expected_text), expected, item->last);
    tio_obb_model_fail(cycle, "event %s, expected %s", seen_text, expected_text);
  }

  note_progress(cycle, queue_at(match)->release);
  queue_drop(match + 1);
}

// Registers

static enum reg_kind decode(uint32_t addr, unsigned *index)
{
  *index = 0;
  if (addr & 3u) {
    return REG_NONE;
  }
  switch (addr) {
  case OBB_REG_ID:
    return REG_ID;
  case OBB_REG_STATUS:
    return REG_STATUS;
  case OBB_REG_CTRL:
    return REG_CTRL;
  case OBB_REG_RECOVERY:
    return REG_RECOVERY;
  case OBB_REG_BOOK_SEL:
    return REG_BOOK_SEL;
  case OBB_REG_BOOK_INFO:
    return REG_BOOK_WORD;
  case OBB_REG_ORDER_ID_LO:
    return REG_ORDER_LO;
  case OBB_REG_ORDER_ID_HI:
    return REG_ORDER_HI;
  case OBB_REG_ORDER_INFO:
  case OBB_REG_ORDER_PRICE:
  case OBB_REG_ORDER_QTY:
    *index = (addr - OBB_REG_ORDER_INFO) / 4u;
    return REG_ORDER_WORD;
  default:
    break;
  }
  if (addr >= OBB_REG_COUNT_BASE && addr < OBB_REG_COUNT_BASE + 4u * OBB_NUM_COUNTERS) {
    *index = (addr - OBB_REG_COUNT_BASE) / 4u;
    return REG_COUNTER;
  }
  if (addr >= OBB_REG_BOOK_LEVEL_BASE &&
      addr < OBB_REG_BOOK_LEVEL_BASE + OBB_BOOK_LEVEL_STRIDE * OBB_EVENT_LEVELS) {
    unsigned offset = addr - OBB_REG_BOOK_LEVEL_BASE;
    unsigned level = offset / OBB_BOOK_LEVEL_STRIDE;
    unsigned word = (offset % OBB_BOOK_LEVEL_STRIDE) / 4u;
    if (word < 3u) {
      *index = 1u + 3u * level + word;
      return REG_BOOK_WORD;
    }
  }
  return REG_NONE;
}

static int writable(enum reg_kind kind)
{
  return kind == REG_CTRL || kind == REG_BOOK_SEL || kind == REG_ORDER_LO || kind == REG_ORDER_HI;
}

static int window_write(uint32_t write, uint32_t addr)
{
  return write && (addr == OBB_REG_BOOK_SEL || addr == OBB_REG_ORDER_ID_HI);
}

static void expect_read(uint64_t cycle, uint32_t addr, const char *name, uint32_t seen,
                        uint32_t expected)
{
  tio_obb_model_count_check();
  if (seen != expected) {
    tio_obb_model_fail(cycle, "read of %s (0x%03x) returned 0x%08x, expected 0x%08x", name, addr, seen,
                       expected);
  }
}

static void check_window(uint64_t cycle, uint32_t addr, candidates_t *list, unsigned word,
                         uint32_t seen, uint32_t mask, const char *name)
{
  unsigned kept = 0;

  tio_obb_model_count_check();
  for (unsigned index = 0; index < list->count; index++) {
    const uint32_t *words = &list->words[index * list->width];
    if (((words[word] ^ seen) & mask) == 0) {
      if (kept != index) {
        memmove(&list->words[kept * list->width], words, list->width * sizeof(uint32_t));
      }
      kept++;
    }
  }
  if (kept > 0) {
    list->count = kept;
    return;
  }
  if (list->count == 1) {
    tio_obb_model_fail(cycle, "read of %s (0x%03x) returned 0x%08x, expected 0x%08x", name, addr, seen,
                       list->words[word]);
  } else {
    tio_obb_model_fail(cycle, "read of %s (0x%03x) returned 0x%08x, which no copy the window may hold has (%u copies, oldest 0x%08x, newest 0x%08x)",
                       name, addr, seen, list->count, list->words[word],
                       list->words[(list->count - 1) * list->width + word]);
  }
}

static uint64_t beats_before(uint64_t cycle, int *known)
{
  uint64_t count = 0;
  uint64_t kept = m.beats < BEAT_HISTORY ? m.beats : BEAT_HISTORY;

  for (uint64_t index = 0; index < kept; index++) {
    count += m.beat_cycle[(m.beats - 1 - index) % BEAT_HISTORY] >= cycle;
  }
  *known = count < kept || m.beats <= BEAT_HISTORY;
  return m.beats - count;
}

static void resolve_events_read(uint64_t cycle, int final)
{
  uint32_t upper;
  int known;

  if (!m.events_read_pending || (!final && cycle <= m.events_read_cycle)) {
    return;
  }
  m.events_read_pending = 0;
  upper = (uint32_t)beats_before(m.events_read_cycle + 1, &known);
  if (!known) {
    upper = (uint32_t)m.beats;
  }
  tio_obb_model_count_check();
  if ((uint32_t)(m.events_read_value - m.events_read_lower) > (uint32_t)(upper - m.events_read_lower)) {
    tio_obb_model_fail(m.events_read_cycle, "read of counter EVENTS returned %u, expected %u to %u",
                       m.events_read_value, m.events_read_lower, upper);
  }
}

static void check_counter(uint64_t cycle, uint32_t addr, unsigned index, uint32_t seen)
{
  uint64_t oldest = m.setup_oldest;
  uint32_t lower;
  uint32_t upper = m.counters[index];

  if (index == OBB_CNT_EVENTS) {
    int known;
    uint64_t setup = m.setup_cycle > EVENT_COUNT_LAG ? m.setup_cycle - EVENT_COUNT_LAG : 0;
    uint32_t before = (uint32_t)beats_before(setup, &known);
    m.events_read_lower = known ? before : 0u;
    m.events_read_pending = 1;
    m.events_read_cycle = cycle;
    m.events_read_value = seen;
    return;
  }
  if (index == OBB_CNT_RECOVERY_OVERFLOW) {
    span_t span = {0, 0};
    tio_obb_model_count_check();
    if (!recovery_narrow(cycle, oldest, FIELD_OVERFLOW, seen, &span)) {
      tio_obb_model_fail(cycle, "read of counter %s (0x%03x) returned %u, expected %u to %u",
                         counter_names[index], addr, seen, span.lowest, span.highest);
    }
    return;
  }
  if (oldest > m.messages) {
    oldest = m.messages;
  }
  if (m.messages - oldest >= HISTORY) {
    return;
  }
  lower = oldest == m.messages ? upper : m.counters_before[ring(oldest)][index];
  tio_obb_model_count_check();
  if ((uint32_t)(seen - lower) > (uint32_t)(upper - lower)) {
    if (lower == upper) {
      tio_obb_model_fail(cycle, "read of counter %s (0x%03x) returned %u, expected %u",
                         counter_names[index], addr, seen, upper);
    } else {
      tio_obb_model_fail(cycle, "read of counter %s (0x%03x) returned %u, expected %u to %u",
                         counter_names[index], addr, seen, lower, upper);
    }
  }
}

static void check_status(uint64_t cycle, uint32_t seen)
{
  uint64_t oldest = m.setup_oldest;
  uint64_t sweep_first = m.reset_cycle + 1;
  uint64_t sweep_last = m.reset_cycle + m.init_depth;
  int sweep_possible = clear_all_in_flight(oldest);
  unsigned level = (seen >> 8) & 0x1Fu;
  span_t span;

  tio_obb_model_count_check();
  if (seen & ~STATUS_FIELDS) {
    tio_obb_model_fail(cycle, "read of STATUS returned 0x%08x, with bits outside INIT and RECOVERY_LEVEL",
                       seen);
  }
  if (!sweep_possible) {
    if (m.setup_cycle >= sweep_first + INIT_SLACK && cycle + INIT_SLACK <= sweep_last &&
        !(seen & 1u)) {
      tio_obb_model_fail(cycle, "STATUS.INIT is 0 during the memory sweep after reset");
    }
    if (m.setup_cycle > sweep_last + INIT_SLACK && (seen & 1u)) {
      tio_obb_model_fail(cycle, "STATUS.INIT is 1 with no memory sweep running");
    }
  }
  span.lowest = span.highest = 0;
  if (!recovery_narrow(cycle, oldest, FIELD_LEVEL, level, &span)) {
    if (span.lowest == span.highest) {
      tio_obb_model_fail(cycle, "STATUS.RECOVERY_LEVEL is %u, expected %u", level, span.lowest);
    } else {
      tio_obb_model_fail(cycle, "STATUS.RECOVERY_LEVEL is %u, expected %u to %u", level, span.lowest,
                         span.highest);
    }
  }
}

static void check_recovery(uint64_t cycle, uint32_t seen)
{
  tio_obb_model_count_check();
  if (seen & ~RECOVERY_FIELDS) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, with bits outside VALID and INSTR", seen);
  }
  recovery_pop(cycle, m.setup_oldest, seen);
  if (seen & VALID_BIT) {
    m.irq_hold_until = cycle + IRQ_LAG + 1;
  }
}

static void apb_read(uint64_t cycle, enum reg_kind kind, unsigned index, uint32_t addr,
                     uint32_t rdata)
{
  switch (kind) {
  case REG_ID:
    expect_read(cycle, addr, "ID", rdata, OBB_ID_VALUE);
    break;
  case REG_STATUS:
    check_status(cycle, rdata);
    break;
  case REG_CTRL:
    expect_read(cycle, addr, "CTRL", rdata, m.irq_en);
    break;
  case REG_RECOVERY:
    check_recovery(cycle, rdata);
    break;
  case REG_COUNTER:
    check_counter(cycle, addr, index, rdata);
    break;
  case REG_BOOK_SEL:
    expect_read(cycle, addr, "BOOK_SEL", rdata, m.book_sel);
    break;
  case REG_BOOK_WORD:
    if (index == 0) {
      unsigned posted = (rdata & POSTED_BIT) != 0;
      tio_obb_model_count_check();
      if (!recovery_book_read(cycle, posted)) {
        tio_obb_model_fail(cycle, "read of BOOK_INFO (0x%03x) returned 0x%08x, expected the posted bit %u",
                           addr, rdata, posted ^ 1u);
      }
    }
    check_window(cycle, addr, &m.book, index, rdata,
                 index == 0 ? ~POSTED_BIT : 0xFFFFFFFFu,
                 index == 0 ? "BOOK_INFO" : (index - 1) % 3 == 0 ? "BOOK_PRICE"
                                        : (index - 1) % 3 == 1 ? "BOOK_QTY"
                                                               : "BOOK_COUNT");
    break;
  case REG_ORDER_LO:
    expect_read(cycle, addr, "ORDER_ID_LO", rdata, m.order_lo);
    break;
  case REG_ORDER_HI:
    expect_read(cycle, addr, "ORDER_ID_HI", rdata, m.order_hi);
    break;
  case REG_ORDER_WORD:
    check_window(cycle, addr, &m.order, index, rdata, 0xFFFFFFFFu,
                 index == 0 ? "ORDER_INFO" : index == 1 ? "ORDER_PRICE" : "ORDER_QTY");
    break;
  default:
    break;
  }
}

static void apb_write(uint64_t cycle, enum reg_kind kind, uint32_t wdata)
{
  switch (kind) {
  case REG_CTRL:
    m.irq_en = wdata & 1u;
    m.irq_hold_until = cycle + IRQ_LAG + 1;
    break;
  case REG_BOOK_SEL:
    m.book_sel = wdata & BOOK_SEL_FIELDS;
    candidates_copy(&m.book, pending_copies(cycle));
    recovery_book_copy(wdata & 0xFFFu, m.setup_first);
    break;
  case REG_ORDER_LO:
    m.order_lo = wdata;
    break;
  case REG_ORDER_HI:
    m.order_hi = wdata;
    candidates_copy(&m.order, pending_copies(cycle));
    break;
  default:
    break;
  }
}

void tio_obb_model_apb_setup(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata)
{
  uint64_t first;

  enter(cycle, "APB setup");
  if (m.setup_valid) {
    tio_obb_model_fail(cycle, "APB %s of 0x%03x set up in cycle %llu never completed",
                       m.setup_write ? "write" : "read", m.setup_addr,
                       (unsigned long long)m.setup_cycle);
  }
  m.setup_valid = 1;
  m.setup_cycle = cycle;
  m.setup_write = write & 1u;
  m.setup_addr = addr & 0xFFFFu;
  m.setup_wdata = wdata;
  m.setup_oldest = oldest_in_flight(cycle);
  m.pending_kind = WINDOW_NONE;
  m.pending_meets_clear_all = 0;

  if (!m.setup_write) {
    return;
  }
  if (m.setup_addr == OBB_REG_BOOK_SEL && (wdata & 0xFFFu) < m.instruments) {
    m.pending_kind = WINDOW_BOOK;
    m.pending_instr = wdata & 0xFFFu;
    m.pending_side = (wdata >> 16) & 1u;
  } else if (m.setup_addr == OBB_REG_ORDER_ID_HI) {
    m.pending_kind = WINDOW_ORDER;
    m.pending_id = ((uint64_t)wdata << 32) | m.order_lo;
  } else {
    return;
  }

  // The copy may miss the newest messages accepted before this cycle that
  // took an input buffer entry, and the dropped ones among them, but not
  // one that has already left the pipeline.
  first = m.messages;
  if (first > 0 && m.last_accept == cycle) {
    first--;
  }
  for (unsigned missed = 0; first > 0 && missed < BUFFER_MISS && m.messages - first < HISTORY - 1;) {
    first--;
    missed += m.buffered[ring(first)];
  }
  if (first < m.setup_oldest) {
    first = m.setup_oldest;
  }
  while (first < m.messages && m.undos - m.undos_before[ring(first)] >= UNDO_DEPTH) {
    first++;
  }
  m.setup_first = first;
  pending_start(first);
}

void tio_obb_model_apb(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                       uint32_t slverr)
{
  enum reg_kind kind;
  unsigned index;
  uint32_t expected_error;
  uint64_t took;

  enter(cycle, "APB access");
  write &= 1u;
  addr &= 0xFFFFu;
  slverr &= 1u;
  if (!m.setup_valid || m.setup_write != write || m.setup_addr != addr ||
      (write && m.setup_wdata != wdata)) {
    tio_obb_model_fail(cycle, "APB %s of 0x%03x completed without a matching setup phase",
                       write ? "write" : "read", addr);
    if (!m.setup_valid) {
      m.setup_cycle = cycle > 0 ? cycle - 1 : 0;
      m.setup_oldest = oldest_in_flight(cycle);
    }
  }
  m.setup_valid = 0;

  // Access time
  took = cycle - m.setup_cycle;
  kind = decode(addr, &index);
  expected_error = kind == REG_NONE || (write && !writable(kind)) ||
                   (write && kind == REG_BOOK_SEL && (wdata & 0xFFFu) >= m.instruments);
  tio_obb_model_count_check();
  if (window_write(write, addr)) {
    int sweep = m.setup_cycle <= m.reset_cycle + m.init_depth + INIT_SLACK ||
                clear_all_in_flight(m.setup_oldest);
    if (took < APB_FASTEST || (!sweep && took > WINDOW_SLOWEST)) {
      tio_obb_model_fail(cycle, "window write to 0x%03x took %llu cycles from its setup phase",
                         addr, (unsigned long long)took);
    }
    if (!expected_error && cycle < m.reset_cycle + m.init_depth) {
      tio_obb_model_fail(cycle, "window write to 0x%03x completed during the memory sweep", addr);
    }
  } else if (took < APB_FASTEST || took > APB_SLOWEST) {
    tio_obb_model_fail(cycle, "%s of 0x%03x took %llu cycles from its setup phase, expected %u to %u",
                       write ? "write" : "read", addr, (unsigned long long)took, APB_FASTEST,
                       APB_SLOWEST);
  }

  tio_obb_model_count_check();
  if (slverr != expected_error) {
    tio_obb_model_fail(cycle, "%s of 0x%03x gave PSLVERR %u, expected %u", write ? "write" : "read",
                       addr, slverr, expected_error);
  }

  if (expected_error) {
    if (!write) {
      expect_read(cycle, addr, "an address with PSLVERR", rdata, 0);
    }
  } else if (write) {
    apb_write(cycle, kind, wdata);
  } else {
    apb_read(cycle, kind, index, addr, rdata);
  }
  m.pending_kind = WINDOW_NONE;
}

// Interrupt

void tio_obb_model_irq(uint64_t cycle, uint32_t irq)
{
  uint64_t oldest;
  int may_low;
  int may_high;

  enter(cycle, "o_irq");
  resolve_events_read(cycle + 1, 0);
  oldest = oldest_in_flight(cycle);
  if (cycle < m.irq_hold_until) {
    return;
  }
  if (m.irq_en) {
    recovery_may(oldest, &may_low, &may_high);
  } else {
    may_low = 1;
    may_high = 0;
  }
  tio_obb_model_count_check();
  if ((irq & 1u) && !may_high) {
    tio_obb_model_fail(cycle, "o_irq is high with IRQ_EN %u and the recovery FIFO empty", m.irq_en);
  } else if (!(irq & 1u) && !may_low) {
    tio_obb_model_fail(cycle, "o_irq is low with IRQ_EN set and the recovery FIFO not empty");
  }
}

// End of test

void tio_obb_model_final(uint64_t cycle, uint32_t drained)
{
  ensure_ready();
  resolve_events_read(cycle, 1);
  if ((drained & 1u) && m.queue.count > 0) {
    uint32_t expected[4];
    char text[160];
    const expect_t *item = queue_at(0);
    pack_event(&item->event, item->seq, expected);
    format_event(text, sizeof(text), expected, item->last);
    tio_obb_model_fail(cycle, "%zu events never left, the first is %s", m.queue.count, text);
  }
  printf("MODEL: %u checks, %u errors, %llu messages and %llu events since reset, %zu events owed, %u live orders%s\n",
         check_count, error_count, (unsigned long long)m.messages, (unsigned long long)m.beats,
         m.queue.count, m.store->live, m.have_held ? ", one event held in an open packet" : "");
  printf("MODEL: %u recovery pops met a post try of a full FIFO, at most %u recovery states at once\n",
         pops_meeting_full, m.worlds_peak);
  if (m.messages > 0 || m.beats > 0) {
    printf("MODEL: last message in cycle %llu, last event in cycle %llu\n",
           (unsigned long long)m.last_accept,
           (unsigned long long)(m.beats ? m.beat_cycle[(m.beats - 1) % BEAT_HISTORY] : 0u));
  }
  fflush(stdout);
}

uint32_t tio_obb_model_errors(void)
{
  return error_count;
}

uint32_t tio_obb_model_checks(void)
{
  return check_count;
}

uint32_t tio_obb_model_events_owed(void)
{
  return (uint32_t)m.queue.count;
}

// Stimulus helpers

uint32_t tio_obb_model_live_orders(void)
{
  ensure_ready();
  return m.store->live;
}

uint32_t tio_obb_model_bucket(uint32_t bank, uint64_t order_id)
{
  ensure_ready();
  return obb_bucket_of(m.store->bucket_bits, bank & 1u, order_id);
}

uint32_t tio_obb_model_bucket_count(uint32_t bank, uint32_t bucket)
{
  ensure_ready();
  return bucket < m.buckets ? m.store->count[bank & 1u][bucket] : 0u;
}

// The fullest FIFO that some state reaches once every post has landed
uint32_t tio_obb_model_recovery_level(void)
{
  world_t world;
  uint32_t level = 0;

  ensure_ready();
  for (unsigned index = 0; index < m.world_count; index++) {
    world = m.worlds[index];
    while (world.applied < m.ops_end) {
      (void)world_step(&world);
    }
    level = world.level > level ? world.level : level;
  }
  return level;
}

uint32_t tio_obb_model_recovery_meets(void)
{
  return pops_meeting_full;
}

uint32_t tio_obb_model_recovery_states(void)
{
  ensure_ready();
  return m.worlds_peak;
}
