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

static const char *const counter_names[OBB_NUM_COUNTERS] = {
    "ADD",      "MODIFY",   "REDUCE",    "DELETE",      "CLEAR",    "PUBLISH",
    "CLEAR_ALL", "MALFORMED", "DUPLICATE", "FULL",       "NOT_FOUND", "REDUCE_OVER",
    "NO_LEVEL", "OVERFLOW", "EXHAUSTED", "RECOVERY_OVERFLOW", "EVENTS"};

static const char *const event_names[4] = {"update", "insert", "delete", "resync"};

// Checking totals survive resets
static unsigned error_count;
static unsigned check_count;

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
  obb_undo_t undo[UNDO_DEPTH];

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

  // Recovery
  post_t fifo[OBB_RECOVERY_DEPTH];
  unsigned fifo_head;
  unsigned fifo_level;
  int loose;
  int have_overflow;
  uint64_t overflow_message;
  uint64_t irq_hold_until;

  // The FIFO as the latest CLEAR_ALL's flush may still find it
  post_t flushed[OBB_RECOVERY_DEPTH];
  unsigned flushed_head;
  unsigned flushed_level;
  int flushed_unsure;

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

  m.fifo_head = 0;
  m.fifo_level = 0;
  m.loose = 0;
  m.have_overflow = 0;
  m.flushed_head = 0;
  m.flushed_level = 0;
  m.flushed_unsure = 0;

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

int obb_post_try(unsigned instr)
{
  if (m.fifo_level == OBB_RECOVERY_DEPTH) {
    m.counters[OBB_CNT_RECOVERY_OVERFLOW]++;
    m.have_overflow = 1;
    m.overflow_message = m.messages;
    return 0;
  }
  m.fifo[(m.fifo_head + m.fifo_level) % OBB_RECOVERY_DEPTH].instr = (uint16_t)instr;
  m.fifo[(m.fifo_head + m.fifo_level) % OBB_RECOVERY_DEPTH].message = m.messages;
  m.fifo_level++;
  return 1;
}

// Entries whose post may still be on its way
static unsigned posts_in_flight(uint64_t oldest)
{
  unsigned count = 0;

  for (unsigned index = 0; index < m.fifo_level; index++) {
    count += m.fifo[(m.fifo_head + index) % OBB_RECOVERY_DEPTH].message >= oldest;
  }
  return count;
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

  for (uint64_t message = m.messages; message > first; message--) {
    const obb_undo_t *undo = &m.undo[(message - 1) % UNDO_DEPTH];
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
    if (m.pending_meets_clear_all && count >= m.messages - m.clear_all_message) {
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

// The flush finds the FIFO with every post of the earlier messages in it.
// The snapshot is unsure when the prediction already was, or when an
// earlier CLEAR_ALL whose flush may still find entries is in flight.
static void clear_all(uint64_t cycle, obb_undo_t *undo)
{
  int earlier = clear_all_in_flight(m.done) && (m.flushed_unsure || m.flushed_level > 0);

  undo->old_store = m.store;
  m.store = obb_store_new(m.instruments, m.buckets);

  m.flushed_unsure = m.loose || earlier;
  m.flushed_head = 0;
  m.flushed_level = m.fifo_level;
  for (unsigned index = 0; index < m.fifo_level; index++) {
    m.flushed[index] = m.fifo[(m.fifo_head + index) % OBB_RECOVERY_DEPTH];
  }

  m.fifo_head = 0;
  m.fifo_level = 0;
  m.loose = 0;
  m.have_overflow = 0;
  m.have_clear_all = 1;
  m.clear_all_message = m.messages;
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
  undo = &m.undo[m.messages % UNDO_DEPTH];
  obb_undo_release(undo);

  events.count = 0;
  if (bad) {
    m.counters[OBB_CNT_MALFORMED]++;
  } else {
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
  if (index == OBB_CNT_RECOVERY_OVERFLOW && m.loose) {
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
  if (!sweep_possible && !m.loose) {
    unsigned lowest = m.fifo_level - posts_in_flight(oldest);
    if (level < lowest || level > m.fifo_level) {
      if (lowest == m.fifo_level) {
        tio_obb_model_fail(cycle, "STATUS.RECOVERY_LEVEL is %u, expected %u", level, m.fifo_level);
      } else {
        tio_obb_model_fail(cycle, "STATUS.RECOVERY_LEVEL is %u, expected %u to %u", level, lowest,
                           m.fifo_level);
      }
    }
  }
}

static void pop(uint64_t cycle)
{
  if (m.fifo_level > 0) {
    m.fifo_head = (m.fifo_head + 1) % OBB_RECOVERY_DEPTH;
    m.fifo_level--;
  }
  m.irq_hold_until = cycle + IRQ_LAG + 1;
}

// A pop that meets a post try in flight that found the FIFO full in the
// prediction leaves the prediction unsure, because the try may come after
// the pop in the block. The recovery checks then stop until the FIFO is
// emptied by CLEAR_ALL or reset.
static void pop_checked(uint64_t cycle, uint64_t oldest)
{
  if (!m.loose && m.have_overflow && m.overflow_message >= oldest) {
    m.loose = 1;
    printf("NOTE cycle %llu: model: a RECOVERY pop met a post try in flight that found the FIFO full, recovery checks are off until CLEAR_ALL or reset\n",
           (unsigned long long)cycle);
  }
  pop(cycle);
}

// While a CLEAR_ALL may be in flight, a read finds the FIFO either before
// its flush, as in the snapshot, or after it, holding only posts of later
// messages. A read of 0 fits both. A value that fits both leaves the
// prediction unsure.
static void check_recovery_flush(uint64_t cycle, uint64_t oldest, uint32_t seen)
{
  int before;
  int after;

  if (!(seen & VALID_BIT)) {
    return;
  }
  if (m.loose) {
    pop(cycle);
    return;
  }
  before = m.flushed_unsure ||
           (m.flushed_level > 0 && seen == (VALID_BIT | m.flushed[m.flushed_head].instr));
  after = m.fifo_level > 0 && seen == (VALID_BIT | m.fifo[m.fifo_head].instr);
  if (!before && !after) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x during a CLEAR_ALL, which is not the oldest entry before its flush (%s) nor after it (%s)",
                       seen, m.flushed_level > 0 ? "valid" : "empty",
                       m.fifo_level > 0 ? "valid" : "empty");
    return;
  }
  if (before && m.flushed_level > 0) {
    m.flushed_head = (m.flushed_head + 1) % OBB_RECOVERY_DEPTH;
    m.flushed_level--;
  }
  if (before && after) {
    m.loose = 1;
  }
  if (after) {
    pop_checked(cycle, oldest);
  } else {
    m.irq_hold_until = cycle + IRQ_LAG + 1;
  }
}

// A pop that meets a post in flight is told apart by the value read.
static void check_recovery(uint64_t cycle, uint32_t seen)
{
  uint64_t oldest = m.setup_oldest;
  int valid = (seen & VALID_BIT) != 0;
  const post_t *head = &m.fifo[m.fifo_head];
  uint32_t expected = VALID_BIT | head->instr;

  tio_obb_model_count_check();
  if (seen & ~RECOVERY_FIELDS) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, with bits outside VALID and INSTR", seen);
  }

  if (clear_all_in_flight(oldest)) {
    check_recovery_flush(cycle, oldest, seen);
    return;
  }
  if (m.loose) {
    if (valid) {
      pop(cycle);
    }
    return;
  }

  if (m.fifo_level == 0) {
    if (seen != 0) {
      tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0 (FIFO empty)", seen);
    }
    return;
  }
  if (head->message < oldest) {
    if (seen != expected) {
      tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0x%08x", seen, expected);
    }
  } else if (seen != expected && seen != 0) {
    tio_obb_model_fail(cycle, "read of RECOVERY returned 0x%08x, expected 0x%08x or 0 (post in flight)",
                       seen, expected);
  }
  if (valid) {
    pop_checked(cycle, oldest);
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
    check_window(cycle, addr, &m.book, index, rdata,
                 index == 0 && m.loose ? ~POSTED_BIT : 0xFFFFFFFFu,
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

  // The copy may miss the newest messages accepted before this cycle, but
  // not one that has already left the pipeline.
  first = m.messages;
  if (first > 0 && m.last_accept == cycle) {
    first--;
  }
  first = first > BUFFER_MISS ? first - BUFFER_MISS : 0;
  if (first < m.setup_oldest) {
    first = m.setup_oldest;
  }
  if (m.messages - first >= UNDO_DEPTH) {
    first = m.messages - (UNDO_DEPTH - 1);
  }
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
  if (cycle < m.irq_hold_until || m.loose || clear_all_in_flight(oldest)) {
    return;
  }
  may_high = m.irq_en && m.fifo_level > 0;
  may_low = !m.irq_en || m.fifo_level == posts_in_flight(oldest);
  tio_obb_model_count_check();
  if ((irq & 1u) && !may_high) {
    tio_obb_model_fail(cycle, "o_irq is high with IRQ_EN %u and the recovery FIFO empty", m.irq_en);
  } else if (!(irq & 1u) && !may_low) {
    tio_obb_model_fail(cycle, "o_irq is low with IRQ_EN set and %u instruments in the recovery FIFO",
                       m.fifo_level);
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

uint32_t tio_obb_model_recovery_level(void)
{
  return m.fifo_level;
}
