// Transaction model of Tioga-OBT, called from the testbench through DPI-C

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tio_model.h"

#define NUM_INSTR 4096
#define NUM_SLOTS 512
#define NUM_LEVELS 16
#define NUM_KSETS 8
#define NUM_TAPS 5
#define NUM_OUTPUTS 5
#define KERNEL_LEVELS 9
#define BATCH_SLOTS 64
#define QUEUE_DEPTH 32
#define MASK_ALL 0xFFFFFFFFu
#define ID_VALUE 0x54494F01u

// Timing allowances, in cycles
#define SWEEP_CYCLES 512
#define SWEEP_EARLY 2
#define SWEEP_LATE 5
#define MAP_SETTLE 64
#define TALLY_DEPTH 256
#define JOB_FLIGHT 1024

#define HIST_DEPTH 8
#define MAX_VALUES (HIST_DEPTH + 1)
#define GRANT_FIFO_DEPTH 1024
#define PRINT_LIMIT 200
#define NONE UINT64_MAX

// Register fields
#define MAP_CMD_FIELDS 0xF1FF0FFFu
#define KW_PAIR_FIELDS 0x0FFF0FFFu
#define KW_ONE_FIELDS 0x00000FFFu
#define CFG_FIELDS 0x00000037u
#define RMAP_FIELDS 0x00070FFFu
#define RMAP_VALID 0x80000000u

enum item_kind { ITEM_JOB, ITEM_ENTER, ITEM_LEAVE };

enum reg_kind {
  REG_NONE,
  REG_ID,
  REG_STATUS,
  REG_ERROR,
  REG_UNMAPPED,
  REG_SPLITS,
  REG_MAP_CMD,
  REG_KW01,
  REG_KW23,
  REG_KW4,
  REG_KCMD,
  REG_KSET_W01,
  REG_KSET_W23,
  REG_KSET_W4,
  REG_INTEREST,
  REG_CFG,
  REG_THRESHOLD,
  REG_CREDIT,
  REG_DROPS,
  REG_CONFLATIONS,
  REG_SUB,
  REG_RMAP
};

// A register value with the cycles at which its recent values were written
typedef struct {
  unsigned count;
  unsigned newest;
  uint64_t cycle[HIST_DEPTH];
  uint64_t value[HIST_DEPTH];
} history_t;

// A job or a remap marker, in job order
typedef struct {
  uint8_t kind;
  uint8_t kset;
  uint16_t slot;
  uint16_t instr;
  uint32_t mask;
  uint32_t position;
  uint64_t seq;
  uint64_t open_cycle;
  uint64_t close_cycle;
  uint64_t applied_by;
  uint8_t crowded;
  uint32_t bid[KERNEL_LEVELS];
  uint32_t ask[KERNEL_LEVELS];
} item_t;

typedef struct {
  uint32_t *index;
  size_t count;
  size_t capacity;
} index_list_t;

// What the model knows of one core's record of one slot. Positions index
// the slot's item list; start is the first item not yet delivered.
typedef struct {
  uint32_t start;
  uint8_t resync;
  uint8_t maybe_pending;
  uint8_t maybe_dropped;
  int64_t first_must;
  uint32_t pending_since;
} record_t;

typedef struct {
  uint8_t valid;
  uint16_t slot;
  uint8_t kset;
} forward_t;

typedef struct {
  uint64_t cycle;
  unsigned core;
} grant_t;

// A count with the cycles of its recent steps, added no earlier than the
// cycle they carry
typedef struct {
  uint32_t value;
  unsigned count;
  unsigned newest;
  uint64_t cycle[TALLY_DEPTH];
  uint64_t added[TALLY_DEPTH];
  uint32_t amount[TALLY_DEPTH];
} tally_t;

typedef struct {
  int ok;
  int drop;
  unsigned conflations;
  char reason[512];
} verdict_t;

typedef struct {
  int may;
  int must;
  int may_sub;
} eligibility_t;

// Checking totals survive resets
static unsigned error_count;
static unsigned check_count;

static struct {
  uint64_t reset_cycle;
  uint64_t setup_cycle;
  int sweep_seen_done;

  // Registers
  uint32_t map_cmd;
  uint32_t kw01;
  uint32_t kw23;
  uint32_t kw4;
  uint32_t kcmd;
  history_t weights[NUM_KSETS];
  history_t interest[TIO_NUM_CORES];
  history_t cfg[TIO_NUM_CORES];
  history_t threshold[TIO_NUM_CORES];
  history_t sub[NUM_SLOTS];
  tally_t unmapped;
  tally_t splits;

  // Map calls
  int call_pending;
  uint32_t call;
  int settling;
  int have_job;
  uint64_t last_job_cycle;
  uint64_t last_cycle;
  uint64_t last_config_cycle;
  uint64_t settle_until;
  unsigned apply_id;
  forward_t forward[NUM_INSTR];
  uint32_t rmap[NUM_SLOTS];
  uint32_t rmap_before[NUM_SLOTS];
  unsigned rmap_apply_id[NUM_SLOTS];
  uint8_t rmap_stale_ok[NUM_SLOTS];
  uint64_t instr_slots[NUM_INSTR][NUM_SLOTS / 64];

  // Books and the open batch
  uint32_t book[NUM_SLOTS][2][NUM_LEVELS];
  int batch_open;
  uint64_t batch_open_cycle;
  uint64_t last_event_seq;
  unsigned touched_count;
  uint16_t touched[BATCH_SLOTS];
  uint8_t touched_flag[NUM_SLOTS];
  uint32_t batch_mask[NUM_SLOTS];

  // Jobs and records
  item_t *items;
  size_t item_count;
  size_t item_capacity;
  index_list_t slot_items[NUM_SLOTS];
  record_t records[TIO_NUM_CORES][NUM_SLOTS];
  unsigned maybe_pending_count[TIO_NUM_CORES];
  index_list_t drop_marks[TIO_NUM_CORES];
  int64_t frontier;
  size_t applied_upto;

  // Queue places left by discarded records, the newest QUEUE_DEPTH per core
  uint32_t dead_places[TIO_NUM_CORES][QUEUE_DEPTH];
  unsigned dead_head[TIO_NUM_CORES];
  unsigned dead_count[TIO_NUM_CORES];

  // Counter bounds
  tally_t drops_low[TIO_NUM_CORES];
  tally_t drops_high[TIO_NUM_CORES];
  tally_t conflations_low[TIO_NUM_CORES];
  tally_t conflations_high[TIO_NUM_CORES];
  uint8_t bounds_loose[TIO_NUM_CORES];

  // Delivery
  uint64_t last_seq[TIO_NUM_CORES][NUM_INSTR];
  uint8_t have_seq[TIO_NUM_CORES][NUM_INSTR];
  grant_t grants[GRANT_FIFO_DEPTH];
  unsigned grant_head;
  unsigned grant_count;
  int arb_seen;
} m;

static int initialized;

// Reporting
void tio_model_fail(uint64_t cycle, const char *format, ...)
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

void tio_model_count_check(void)
{
  check_count++;
}

static void *grow(void *data, size_t *capacity, size_t size)
{
  size_t next = *capacity ? *capacity * 2 : 64;
  void *moved = realloc(data, next * size);

  if (moved == NULL) {
    fprintf(stderr, "ERROR model: out of memory\n");
    exit(2);
  }
  *capacity = next;
  return moved;
}

static void list_push(index_list_t *list, uint32_t value)
{
  if (list->count == list->capacity) {
    list->index = (uint32_t *)grow(list->index, &list->capacity, sizeof(list->index[0]));
  }
  list->index[list->count++] = value;
}

// Register histories
static void history_init(history_t *history, uint64_t cycle, uint64_t value)
{
  memset(history, 0, sizeof(*history));
  history->count = 1;
  history->cycle[0] = cycle;
  history->value[0] = value;
}

static uint64_t history_now(const history_t *history)
{
  return history->value[history->newest];
}

static void history_set(history_t *history, uint64_t cycle, uint64_t value)
{
  if (history_now(history) == value) {
    return;
  }
  history->newest = (history->newest + 1) % HIST_DEPTH;
  if (history->count < HIST_DEPTH) {
    history->count++;
  }
  history->cycle[history->newest] = cycle;
  history->value[history->newest] = value;
}

// Values in force at some cycle of [first, last]. A write in cycle t counts
// from cycle t on. Returns 0 when the history no longer reaches back to
// first, in which case the caller must treat the value as unknown.
static int history_window(const history_t *history, uint64_t first, uint64_t last,
                          uint64_t *values, unsigned *count)
{
  unsigned entry = history->newest;

  *count = 0;
  for (unsigned step = 0; step < history->count; step++) {
    if (history->cycle[entry] <= last) {
      values[(*count)++] = history->value[entry];
      if (history->cycle[entry] <= first) {
        return 1;
      }
    }
    entry = (entry + HIST_DEPTH - 1) % HIST_DEPTH;
  }
  return history->count < HIST_DEPTH;
}

// Counters
static void tally_add(tally_t *tally, uint64_t cycle, uint64_t now, uint32_t amount)
{
  if (amount == 0) {
    return;
  }
  tally->newest = (tally->newest + 1) % TALLY_DEPTH;
  if (tally->count < TALLY_DEPTH) {
    tally->count++;
  }
  tally->cycle[tally->newest] = cycle;
  tally->added[tally->newest] = now;
  tally->amount[tally->newest] = amount;
  tally->value += amount;
}

// The count of steps carrying a cycle before limit. Steps that left the ring
// were added before its oldest entry, so they count as long as that entry
// was added before limit; otherwise known is cleared.
static uint32_t tally_before(const tally_t *tally, uint64_t limit, int *known)
{
  unsigned oldest = (tally->newest + TALLY_DEPTH + 1 - tally->count) % TALLY_DEPTH;
  uint32_t value = tally->value;

  for (unsigned step = 0; step < tally->count; step++) {
    unsigned entry = (oldest + step) % TALLY_DEPTH;
    if (tally->cycle[entry] >= limit) {
      value -= tally->amount[entry];
    }
  }
  if (tally->count == TALLY_DEPTH && tally->added[oldest] >= limit) {
    *known = 0;
  }
  return value;
}

// Kernel
static int32_t sign12(uint64_t bits)
{
  int32_t value = (int32_t)(bits & 0xFFFu);

  return value >= 0x800 ? value - 0x1000 : value;
}

static uint64_t pack_weights(uint32_t w01, uint32_t w23, uint32_t w4)
{
  return (uint64_t)(w01 & 0xFFFu) | ((uint64_t)((w01 >> 16) & 0xFFFu) << 12) |
         ((uint64_t)(w23 & 0xFFFu) << 24) | ((uint64_t)((w23 >> 16) & 0xFFFu) << 36) |
         ((uint64_t)(w4 & 0xFFFu) << 48);
}

static int32_t weight(uint64_t packed, unsigned tap)
{
  return sign12(packed >> (12 * tap));
}

static int32_t sat32(int64_t value)
{
  if (value > INT32_MAX) {
    return INT32_MAX;
  }
  if (value < INT32_MIN) {
    return INT32_MIN;
  }
  return (int32_t)value;
}

static int32_t kernel_output(const item_t *job, uint64_t packed, unsigned j)
{
  int64_t bid = 0;
  int64_t ask = 0;

  for (unsigned tap = 0; tap < NUM_TAPS; tap++) {
    bid += (int64_t)weight(packed, tap) * job->bid[j + tap];
    ask += (int64_t)weight(packed, tap) * job->ask[j + tap];
  }
  return sat32(bid - ask);
}

static uint64_t magnitude(int32_t value)
{
  return value < 0 ? (uint64_t)(-(int64_t)value) : (uint64_t)value;
}

// Windows of a job. Weights may change from the first event of the batch on,
// configuration after the closing handshake, and both until the job is known
// to be applied or JOB_FLIGHT has passed.
static uint64_t job_end(const item_t *job, uint64_t limit)
{
  uint64_t end = job->close_cycle + JOB_FLIGHT;

  if (job->applied_by < end) {
    end = job->applied_by;
  }
  return limit < end ? limit : end;
}

static uint64_t before(uint64_t cycle)
{
  return cycle ? cycle - 1 : 0;
}

// Whether a job can or must make core's record pending, given the record's
// resync flag. Unknown register values count as either.
static eligibility_t classify(const item_t *job, unsigned core, int resync, uint64_t limit)
{
  eligibility_t result;
  uint64_t first = job->close_cycle;
  uint64_t last = job_end(job, limit);
  uint64_t subs[MAX_VALUES];
  uint64_t interests[MAX_VALUES];
  uint64_t thresholds[MAX_VALUES];
  uint64_t cfgs[MAX_VALUES];
  uint64_t weights[MAX_VALUES];
  unsigned sub_count;
  unsigned interest_count;
  unsigned threshold_count;
  unsigned cfg_count;
  unsigned weight_count;
  int sub_known;
  int interest_known;
  int threshold_known;
  int may_sub = 0;
  int must_sub = 1;
  int may_hit = 0;
  int must_interest = 1;
  int must_threshold = 1;

  if (last < first) {
    last = first;
  }
  sub_known = history_window(&m.sub[job->slot], first, last, subs, &sub_count);
  interest_known = history_window(&m.interest[core], first, last, interests, &interest_count);
  threshold_known = history_window(&m.threshold[core], first, last, thresholds, &threshold_count);
  threshold_known &= history_window(&m.cfg[core], first, last, cfgs, &cfg_count);
  threshold_known &= history_window(&m.weights[job->kset], before(job->open_cycle), last,
                                    weights, &weight_count);

  for (unsigned i = 0; i < sub_count; i++) {
    int bit = (int)((subs[i] >> core) & 1u);
    may_sub |= bit;
    must_sub &= bit;
  }
  if (!sub_known) {
    may_sub = 1;
    must_sub = 0;
  }

  for (unsigned i = 0; i < interest_count; i++) {
    int hit = (interests[i] & job->mask) != 0;
    may_hit |= hit;
    must_interest &= hit;
  }
  if (!interest_known) {
    may_hit = 1;
    must_interest = 0;
  }

  for (unsigned t = 0; t < threshold_count; t++) {
    for (unsigned c = 0; c < cfg_count; c++) {
      unsigned j = (unsigned)(cfgs[c] & 7u);
      for (unsigned w = 0; w < weight_count; w++) {
        int hit = thresholds[t] != 0 && j < NUM_OUTPUTS &&
                  magnitude(kernel_output(job, weights[w], j)) >= thresholds[t];
        may_hit |= hit;
        must_threshold &= hit;
      }
    }
  }
  if (!threshold_known) {
    may_hit = 1;
    must_threshold = 0;
  }

  result.may_sub = may_sub;
  result.may = may_sub && (resync || may_hit);
  result.must = must_sub && (resync || must_interest || must_threshold);
  return result;
}

// Record summaries, kept so that owed beats and the drop bound are cheap
static const item_t *slot_item(unsigned slot, size_t position)
{
  return &m.items[m.slot_items[slot].index[position]];
}

static void set_maybe_pending(unsigned core, record_t *record, int value)
{
  if (record->maybe_pending && !value) {
    m.maybe_pending_count[core]--;
  } else if (!record->maybe_pending && value) {
    m.maybe_pending_count[core]++;
  }
  record->maybe_pending = (uint8_t)value;
}

static void flag_possible_drop(unsigned core)
{
  for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
    record_t *record = &m.records[core][slot];
    if (record->maybe_pending) {
      record->resync = 1;
      record->maybe_dropped = 1;
      record->first_must = -1;
    }
  }
}

// A marker that discards a record leaves its queue place, which counts
// towards the depth until it reaches the head. Only records that may have
// been pending before the marker can be ahead of it, so the place is kept
// until none of them may still be pending. More than QUEUE_DEPTH places
// need not be kept, as that many make every new record a possible drop.
static void add_dead_place(unsigned core, uint32_t marker)
{
  unsigned tail = (m.dead_head[core] + m.dead_count[core]) % QUEUE_DEPTH;

  m.dead_places[core][tail] = marker;
  if (m.dead_count[core] == QUEUE_DEPTH) {
    m.dead_head[core] = (m.dead_head[core] + 1) % QUEUE_DEPTH;
  } else {
    m.dead_count[core]++;
  }
}

static unsigned queue_places(unsigned core)
{
  uint32_t oldest = UINT32_MAX;

  if (m.dead_count[core] == 0 || m.maybe_pending_count[core] + m.dead_count[core] < QUEUE_DEPTH) {
    return m.maybe_pending_count[core] + m.dead_count[core];
  }
  for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
    const record_t *record = &m.records[core][slot];
    if (record->maybe_pending && record->pending_since < oldest) {
      oldest = record->pending_since;
    }
  }
  while (m.dead_count[core] > 0 && m.dead_places[core][m.dead_head[core]] < oldest) {
    m.dead_head[core] = (m.dead_head[core] + 1) % QUEUE_DEPTH;
    m.dead_count[core]--;
  }
  return m.maybe_pending_count[core] + m.dead_count[core];
}

static void mark_possible_drop(unsigned core, uint32_t global)
{
  list_push(&m.drop_marks[core], global);
  tally_add(&m.drops_high[core], m.items[global].close_cycle, m.last_cycle, 1);
  flag_possible_drop(core);
}

static void summary_marker(unsigned core, record_t *record, const item_t *marker)
{
  set_maybe_pending(core, record, 0);
  record->resync = marker->kind == ITEM_ENTER;
  record->maybe_dropped = 0;
  record->first_must = -1;
}

static void summary_job(unsigned core, record_t *record, const item_t *job, uint64_t limit,
                        int live)
{
  eligibility_t eligibility = classify(job, core, record->resync, limit);

  if (record->maybe_pending) {
    if (live) {
      tally_add(&m.conflations_high[core], job->close_cycle, m.last_cycle, 1);
    }

    // A record that may have been dropped may also be queued again here,
    // which can drop another one.
    if (live && record->maybe_dropped && eligibility.may_sub &&
        queue_places(core) >= QUEUE_DEPTH) {
      mark_possible_drop(core, (uint32_t)(job - m.items));
    }
  } else if (eligibility.may) {
    if (live && queue_places(core) >= QUEUE_DEPTH) {
      mark_possible_drop(core, (uint32_t)(job - m.items));
    }
    record->pending_since = (uint32_t)(job - m.items);
    set_maybe_pending(core, record, 1);
  }
  if (eligibility.must && record->first_must < 0) {
    record->first_must = job->position;
  }
}

static size_t first_mark_after(unsigned core, uint64_t global)
{
  const index_list_t *marks = &m.drop_marks[core];
  size_t low = 0;
  size_t high = marks->count;

  while (low < high) {
    size_t middle = (low + high) / 2;
    if (marks->index[middle] <= global) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  return low;
}

// A possible drop found after the job that caused it, kept in index order
static void mark_late_drop(unsigned core, uint32_t global)
{
  index_list_t *marks = &m.drop_marks[core];
  size_t at = first_mark_after(core, global);

  if (at > 0 && marks->index[at - 1] == global) {
    return;
  }
  list_push(marks, global);
  memmove(&marks->index[at + 1], &marks->index[at], (marks->count - 1 - at) * sizeof(marks->index[0]));
  marks->index[at] = global;
  tally_add(&m.drops_high[core], m.items[global].close_cycle, m.last_cycle, 1);
  flag_possible_drop(core);
}

// Rebuild a summary from the record's start, with windows as known at limit
static void refresh_record(unsigned core, unsigned slot, uint64_t limit)
{
  record_t *record = &m.records[core][slot];
  const index_list_t *list = &m.slot_items[slot];
  const index_list_t *marks = &m.drop_marks[core];
  size_t mark = 0;

  set_maybe_pending(core, record, 0);
  record->resync = 0;
  record->maybe_dropped = 0;
  record->first_must = -1;
  if (record->start < list->count && list->index[record->start] > 0) {
    mark = first_mark_after(core, list->index[record->start] - 1u);
  }
  for (size_t position = record->start; position < list->count; position++) {
    const item_t *item = slot_item(slot, position);
    uint32_t global = list->index[position];

    while (mark < marks->count && marks->index[mark] < global) {
      if (record->maybe_pending) {
        record->resync = 1;
        record->maybe_dropped = 1;
        record->first_must = -1;
      }
      mark++;
    }
    if (item->kind == ITEM_JOB) {
      summary_job(core, record, item, limit, 0);
    } else {
      summary_marker(core, record, item);
    }
  }

  // A drop after the slot's last item can still take the record. The mark
  // of that item's own drop cannot.
  while (mark < marks->count && record->start < list->count &&
         marks->index[mark] <= list->index[list->count - 1]) {
    mark++;
  }
  if (mark < marks->count && record->maybe_pending) {
    record->resync = 1;
    record->maybe_dropped = 1;
    record->first_must = -1;
  }
}

// Items
static item_t *new_item(unsigned kind, unsigned slot, uint64_t cycle)
{
  item_t *item;

  if (m.item_count == m.item_capacity) {
    m.items = (item_t *)grow(m.items, &m.item_capacity, sizeof(m.items[0]));
  }
  item = &m.items[m.item_count];
  memset(item, 0, sizeof(*item));
  item->kind = (uint8_t)kind;
  item->slot = (uint16_t)slot;
  item->close_cycle = cycle;
  item->open_cycle = cycle;
  item->applied_by = NONE;
  item->position = (uint32_t)m.slot_items[slot].count;
  list_push(&m.slot_items[slot], (uint32_t)m.item_count);
  m.item_count++;
  return item;
}

static void add_marker(unsigned kind, unsigned slot, uint64_t cycle)
{
  item_t *marker = new_item(kind, slot, cycle);

  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (m.records[core][slot].maybe_pending) {
      add_dead_place(core, (uint32_t)(marker - m.items));
    }
    summary_marker(core, &m.records[core][slot], marker);
  }
}

static void add_job(unsigned slot, uint64_t seq, uint64_t cycle)
{
  item_t *job = new_item(ITEM_JOB, slot, cycle);

  job->instr = (uint16_t)(m.rmap[slot] & 0xFFFu);
  job->kset = (uint8_t)((m.rmap[slot] >> 16) & 7u);
  job->mask = m.batch_mask[slot];
  job->seq = seq;
  job->open_cycle = m.batch_open_cycle;
  m.have_job = 1;
  m.last_job_cycle = cycle;
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (queue_places(core) >= QUEUE_DEPTH) {
      job->crowded |= (uint8_t)(1u << core);
    }
  }
  for (unsigned level = 0; level < KERNEL_LEVELS; level++) {
    job->bid[level] = m.book[slot][0][level];
    job->ask[level] = m.book[slot][1][level];
  }
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    summary_job(core, &m.records[core][slot], job, cycle, 1);
  }
}

// Batches
static void close_batch(uint64_t seq, uint64_t cycle)
{
  for (unsigned i = 0; i < m.touched_count; i++) {
    unsigned slot = m.touched[i];
    add_job(slot, seq, cycle);
    m.touched_flag[slot] = 0;
    m.batch_mask[slot] = 0;
  }
  m.touched_count = 0;
}

static void rmap_set(unsigned slot, uint32_t value, int stale_ok)
{
  m.rmap_before[slot] = m.rmap[slot];
  m.rmap[slot] = value;
  m.rmap_apply_id[slot] = m.apply_id;
  m.rmap_stale_ok[slot] = (uint8_t)stale_ok;
}

static void free_slot(unsigned slot, uint64_t cycle)
{
  rmap_set(slot, m.rmap[slot] & RMAP_FIELDS, 1);
  add_marker(ITEM_LEAVE, slot, cycle);
}

static void apply_call(uint64_t cycle)
{
  uint32_t call = m.call;
  unsigned instr = call & 0xFFFu;
  unsigned slot = (call >> 16) & 0x1FFu;
  unsigned kset = (call >> 28) & 7u;
  forward_t *entry = &m.forward[instr];

  m.call_pending = 0;
  m.apply_id++;
  m.settling = 1;
  m.settle_until = cycle + MAP_SETTLE;

  if (!(call & 0x80000000u)) {
    if (entry->valid) {
      entry->valid = 0;
      free_slot(entry->slot, cycle);
    }
    return;
  }
  if (entry->valid && entry->slot == slot) {
    entry->kset = (uint8_t)kset;
    rmap_set(slot, RMAP_VALID | ((uint32_t)kset << 16) | instr, 0);
    return;
  }
  if (m.rmap[slot] & RMAP_VALID) {
    m.forward[m.rmap[slot] & 0xFFFu].valid = 0;
  }
  if (entry->valid) {
    free_slot(entry->slot, cycle);
  }
  entry->valid = 1;
  entry->slot = (uint16_t)slot;
  entry->kset = (uint8_t)kset;
  m.instr_slots[instr][slot / 64] |= 1ull << (slot % 64);
  rmap_set(slot, RMAP_VALID | ((uint32_t)kset << 16) | instr, 0);
  memset(m.book[slot], 0, sizeof(m.book[slot]));
  add_marker(ITEM_ENTER, slot, cycle);
}

static void apply_event(unsigned slot, unsigned opcode, unsigned side, unsigned level, uint32_t qty)
{
  uint32_t *row = m.book[slot][side];
  uint32_t changed;

  switch (opcode) {
    case 0:
      row[level] = qty;
      changed = 1u << level;
      break;
    case 1:
      for (unsigned i = NUM_LEVELS - 1; i > level; i--) {
        row[i] = row[i - 1];
      }
      row[level] = qty;
      changed = (0xFFFFu << level) & 0xFFFFu;
      break;
    case 2:
      for (unsigned i = level; i < NUM_LEVELS - 1; i++) {
        row[i] = row[i + 1];
      }
      row[NUM_LEVELS - 1] = qty;
      changed = (0xFFFFu << level) & 0xFFFFu;
      break;
    default:
      row[level] = qty;
      changed = 0xFFFFu;
      break;
  }
  m.batch_mask[slot] |= changed << (16 * side);
}

// Sweep and map state
static uint64_t sweep_certain_end(void)
{
  return m.reset_cycle + 1 + SWEEP_CYCLES - SWEEP_EARLY;
}

static int sweep_certain(uint64_t cycle)
{
  return !m.sweep_seen_done && cycle > m.reset_cycle + 2 && cycle <= sweep_certain_end();
}

static int sweep_possible(uint64_t cycle)
{
  return !m.sweep_seen_done && cycle <= m.reset_cycle + 1 + SWEEP_CYCLES + SWEEP_LATE;
}

static void update_settling(uint64_t cycle)
{
  if (m.settling && cycle > m.settle_until) {
    m.settling = 0;
  }
}

// 1 set for sure, 0 clear for sure, -1 either
static int map_busy_expected(uint64_t cycle)
{
  update_settling(cycle);
  if (m.call_pending || sweep_certain(cycle)) {
    return 1;
  }
  if (m.settling || sweep_possible(cycle)) {
    return -1;
  }
  return 0;
}

// Power-on state
static void model_init(uint64_t cycle)
{
  free(m.items);
  for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
    free(m.slot_items[slot].index);
  }
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    free(m.drop_marks[core].index);
  }
  memset(&m, 0, sizeof(m));
  m.reset_cycle = cycle;
  for (unsigned kset = 0; kset < NUM_KSETS; kset++) {
    history_init(&m.weights[kset], 0, 0);
  }
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    history_init(&m.interest[core], 0, 0);
    history_init(&m.cfg[core], 0, 0);
    history_init(&m.threshold[core], 0, 0);
  }
  for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
    history_init(&m.sub[slot], 0, 0);
  }
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
      m.records[core][slot].first_must = -1;
    }
  }
  m.frontier = -1;
  tio_arb_reset(cycle);
  initialized = 1;
}

static void ensure_init(void)
{
  if (!initialized) {
    model_init(0);
  }
}

void tio_model_reset(uint64_t cycle)
{
  model_init(cycle);
}

// Level events
void tio_model_event(uint64_t cycle, uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0,
                     uint32_t last)
{
  unsigned opcode = w0 & 3u;
  unsigned side = (w0 >> 2) & 1u;
  unsigned level = (w0 >> 4) & 0xFu;
  uint32_t qty = (w0 >> 8) & 0xFFFFFu;
  unsigned instr = w1 & 0xFFFu;
  uint64_t seq = ((uint64_t)(w3 & 0xFFFFu) << 32) | w2;
  const forward_t *entry;

  ensure_init();
  m.last_cycle = cycle;
  if (sweep_certain(cycle) || cycle <= m.reset_cycle) {
    tio_model_fail(cycle, "event accepted during reset or the reset sweep (reset ended in cycle %llu)",
                   (unsigned long long)m.reset_cycle);
  }
  if (!m.batch_open) {
    m.batch_open = 1;
    m.batch_open_cycle = cycle;
  }
  if (m.settling) {
    m.settle_until = cycle + MAP_SETTLE;
  }

  entry = &m.forward[instr];
  if (!entry->valid) {
    tally_add(&m.unmapped, cycle, cycle, 1);
  } else {
    unsigned slot = entry->slot;
    if (!m.touched_flag[slot]) {
      if (m.touched_count == BATCH_SLOTS) {
        close_batch(m.last_event_seq, cycle);
        tally_add(&m.splits, cycle, cycle, 1);
        m.batch_open_cycle = cycle;
      }
      m.touched_flag[slot] = 1;
      m.touched[m.touched_count++] = (uint16_t)slot;
    }
    apply_event(slot, opcode, side, level, qty);

    // A split-off batch takes the seq of the last mapped event before the
    // 65th slot, so an unmapped event in between must not move it
    m.last_event_seq = seq;
  }

  if (last & 1u) {
    close_batch(seq, cycle);
    m.batch_open = 0;
    if (m.call_pending) {
      apply_call(cycle);
    }
  }
}

// Register bus
static enum reg_kind decode(uint32_t address, unsigned *index)
{
  *index = 0;
  if (address & 3u) {
    return REG_NONE;
  }
  switch (address) {
    case 0x0000:
      return REG_ID;
    case 0x0004:
      return REG_STATUS;
    case 0x0008:
      return REG_ERROR;
    case 0x0010:
      return REG_UNMAPPED;
    case 0x0014:
      return REG_SPLITS;
    case 0x0020:
      return REG_MAP_CMD;
    case 0x0040:
      return REG_KW01;
    case 0x0044:
      return REG_KW23;
    case 0x0048:
      return REG_KW4;
    case 0x004C:
      return REG_KCMD;
    default:
      break;
  }
  if (address >= 0x0100 && address < 0x0100 + 16 * NUM_KSETS) {
    *index = (address - 0x0100) / 16;
    switch (address & 0xFu) {
      case 0x0:
        return REG_KSET_W01;
      case 0x4:
        return REG_KSET_W23;
      case 0x8:
        return REG_KSET_W4;
      default:
        return REG_NONE;
    }
  }
  if (address >= 0x0200 && address < 0x0200 + 32 * TIO_NUM_CORES) {
    *index = (address - 0x0200) / 32;
    switch (address & 0x1Fu) {
      case 0x00:
        return REG_INTEREST;
      case 0x04:
        return REG_CFG;
      case 0x08:
        return REG_THRESHOLD;
      case 0x0C:
        return REG_CREDIT;
      case 0x10:
        return REG_DROPS;
      case 0x14:
        return REG_CONFLATIONS;
      default:
        return REG_NONE;
    }
  }
  if (address >= 0x0800 && address < 0x0800 + 4 * NUM_SLOTS) {
    *index = (address - 0x0800) / 4;
    return REG_SUB;
  }
  if (address >= 0x1000 && address < 0x1000 + 4 * NUM_SLOTS) {
    *index = (address - 0x1000) / 4;
    return REG_RMAP;
  }
  return REG_NONE;
}

static int read_only(enum reg_kind kind)
{
  switch (kind) {
    case REG_ID:
    case REG_STATUS:
    case REG_UNMAPPED:
    case REG_SPLITS:
    case REG_KSET_W01:
    case REG_KSET_W23:
    case REG_KSET_W4:
    case REG_DROPS:
    case REG_CONFLATIONS:
    case REG_RMAP:
      return 1;
    default:
      return 0;
  }
}

static void expect_read(uint64_t cycle, uint32_t address, uint32_t seen, uint32_t expected)
{
  tio_model_count_check();
  if (seen != expected) {
    tio_model_fail(cycle, "read of 0x%04x returned 0x%08x, expected 0x%08x", address, seen, expected);
  }
}

static void expect_range(uint64_t cycle, uint32_t address, const char *name, uint32_t seen,
                         uint32_t low, uint32_t high)
{
  tio_model_count_check();
  if (seen < low || seen > high) {
    tio_model_fail(cycle, "%s (0x%04x) read %u, expected %u to %u", name, address, seen, low, high);
  }
}

// A write that changes what jobs in flight may see leaves the core's
// counter upper bounds unknown.
static void loosen_bounds(uint64_t cycle, unsigned cores)
{
  int in_flight = m.batch_open;

  if (m.have_job && m.last_job_cycle + JOB_FLIGHT >= cycle) {
    in_flight = 1;
  }
  if (!in_flight) {
    return;
  }
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (cores & (1u << core)) {
      m.bounds_loose[core] = 1;
    }
  }
}

static uint32_t weights_field(uint64_t packed, enum reg_kind kind)
{
  switch (kind) {
    case REG_KSET_W01:
      return (uint32_t)(packed & 0xFFFu) | (uint32_t)((packed >> 12) & 0xFFFu) << 16;
    case REG_KSET_W23:
      return (uint32_t)((packed >> 24) & 0xFFFu) | (uint32_t)((packed >> 36) & 0xFFFu) << 16;
    default:
      return (uint32_t)((packed >> 48) & 0xFFFu);
  }
}

static void check_status(uint64_t cycle, uint32_t rdata)
{
  unsigned init = rdata & 1u;
  unsigned busy = (rdata >> 1) & 1u;
  int busy_expected = map_busy_expected(cycle);
  int init_expected = sweep_certain(cycle) ? 1 : sweep_possible(cycle) ? -1 : 0;

  tio_model_count_check();
  if (rdata & ~3u) {
    tio_model_fail(cycle, "STATUS read 0x%08x has bits set above MAP_BUSY", rdata);
  }
  if (init_expected >= 0 && (int)init != init_expected) {
    tio_model_fail(cycle, "STATUS.INIT read %u, expected %d (reset ended in cycle %llu)", init,
                   init_expected, (unsigned long long)m.reset_cycle);
  }
  if (init && !busy) {
    tio_model_fail(cycle, "STATUS.INIT set without MAP_BUSY");
  }
  if (busy_expected >= 0 && (int)busy != busy_expected) {
    tio_model_fail(cycle, "STATUS.MAP_BUSY read %u, expected %d", busy, busy_expected);
  }
  if (!init && init_expected < 0) {
    m.sweep_seen_done = 1;
  }
  if (!busy && !m.call_pending) {
    m.settling = 0;
  }
}

static void check_rmap(uint64_t cycle, uint32_t address, unsigned slot, uint32_t rdata)
{
  int ambiguous = (m.settling || m.call_pending) && m.rmap_apply_id[slot] == m.apply_id &&
                  m.apply_id != 0;
  uint32_t now = m.rmap[slot];
  int ok = rdata == now || (m.rmap_stale_ok[slot] && rdata == 0);

  if (ambiguous && !ok) {
    uint32_t old = m.rmap_before[slot];
    ok = rdata == old;
  }
  tio_model_count_check();
  if (!ok) {
    tio_model_fail(cycle, "RMAP of slot %u (0x%04x) read 0x%08x, expected 0x%08x%s", slot, address,
                   rdata, now, m.rmap_stale_ok[slot] ? " or 0" : "");
  }
}

// A counter read returns the events counted before its setup cycle S. An
// unmapped event accepted in cycle t counts in t + 2 and a split in t + 3. A
// drop or conflation that a beat proves counts no later than its grant, and
// one caused by a job counts after the job's closing handshake.
static void check_counter(uint64_t cycle, enum reg_kind kind, unsigned index, uint32_t address,
                          uint32_t rdata)
{
  uint64_t start = m.setup_cycle > m.reset_cycle ? m.setup_cycle : m.reset_cycle + 1;
  int known = 1;
  uint32_t low;
  uint32_t high;
  const char *name;

  switch (kind) {
    case REG_UNMAPPED:
      name = "UNMAPPED";
      low = tally_before(&m.unmapped, start - 2, &known);
      high = low;
      break;
    case REG_SPLITS:
      name = "SPLITS";
      low = tally_before(&m.splits, start - 3, &known);
      high = low;
      break;
    case REG_DROPS:
      name = "DROPS";
      low = tally_before(&m.drops_low[index], start, &known);
      high = m.bounds_loose[index] ? UINT32_MAX
                                   : tally_before(&m.drops_high[index], start - 1, &known);
      break;
    default:
      name = "CONFLATIONS";
      low = tally_before(&m.conflations_low[index], start, &known);
      high = m.bounds_loose[index] ? UINT32_MAX
                                   : tally_before(&m.conflations_high[index], start - 1, &known);
      break;
  }
  if (!known) {
    tio_model_count_check();
    tio_model_fail(cycle, "%s (0x%04x) read started in cycle %llu, too long ago to know the count",
                   name, address, (unsigned long long)start);
    return;
  }
  expect_range(cycle, address, name, rdata, low, high);
}

static void apb_read(uint64_t cycle, enum reg_kind kind, unsigned index, uint32_t address,
                     uint32_t rdata)
{
  switch (kind) {
    case REG_ID:
      expect_read(cycle, address, rdata, ID_VALUE);
      break;
    case REG_STATUS:
      check_status(cycle, rdata);
      break;
    case REG_ERROR:
      expect_read(cycle, address, rdata, tio_arb_error_bits());
      break;
    case REG_UNMAPPED:
    case REG_SPLITS:
    case REG_DROPS:
    case REG_CONFLATIONS:
      check_counter(cycle, kind, index, address, rdata);
      break;
    case REG_MAP_CMD:
      expect_read(cycle, address, rdata, m.map_cmd);
      break;
    case REG_KW01:
      expect_read(cycle, address, rdata, m.kw01);
      break;
    case REG_KW23:
      expect_read(cycle, address, rdata, m.kw23);
      break;
    case REG_KW4:
      expect_read(cycle, address, rdata, m.kw4);
      break;
    case REG_KCMD:
      expect_read(cycle, address, rdata, m.kcmd);
      break;
    case REG_KSET_W01:
    case REG_KSET_W23:
    case REG_KSET_W4:
      expect_read(cycle, address, rdata, weights_field(history_now(&m.weights[index]), kind));
      break;
    case REG_INTEREST:
      expect_read(cycle, address, rdata, (uint32_t)history_now(&m.interest[index]));
      break;
    case REG_CFG:
      expect_read(cycle, address, rdata, (uint32_t)history_now(&m.cfg[index]));
      break;
    case REG_THRESHOLD:
      expect_read(cycle, address, rdata, (uint32_t)history_now(&m.threshold[index]));
      break;
    case REG_CREDIT:
      tio_arb_credit_read(cycle, index, rdata);
      break;
    case REG_SUB:
      expect_read(cycle, address, rdata, (uint32_t)history_now(&m.sub[index]));
      break;
    case REG_RMAP:
      check_rmap(cycle, address, index, rdata);
      break;
    default:
      break;
  }
}

static void apb_write(uint64_t cycle, enum reg_kind kind, unsigned index, uint32_t wdata)
{
  switch (kind) {
    case REG_ERROR:
      tio_arb_error_clear(wdata & 0xFFu);
      break;
    case REG_MAP_CMD:
      m.map_cmd = wdata & MAP_CMD_FIELDS;
      m.call = m.map_cmd;
      m.call_pending = 1;
      m.settling = 0;
      if (!m.batch_open) {
        apply_call(cycle);
      }
      break;
    case REG_KW01:
      m.kw01 = wdata & KW_PAIR_FIELDS;
      break;
    case REG_KW23:
      m.kw23 = wdata & KW_PAIR_FIELDS;
      break;
    case REG_KW4:
      m.kw4 = wdata & KW_ONE_FIELDS;
      break;
    case REG_KCMD:
      m.last_config_cycle = cycle;
      m.kcmd = wdata & 7u;
      history_set(&m.weights[m.kcmd], cycle, pack_weights(m.kw01, m.kw23, m.kw4));
      loosen_bounds(cycle, 0xFFu);
      break;
    case REG_INTEREST:
      m.last_config_cycle = cycle;
      history_set(&m.interest[index], cycle, wdata);
      loosen_bounds(cycle, 1u << index);
      break;
    case REG_CFG:
      m.last_config_cycle = cycle;
      history_set(&m.cfg[index], cycle, wdata & CFG_FIELDS);
      tio_arb_set_prio(cycle, index, (wdata >> 4) & 3u);
      loosen_bounds(cycle, 1u << index);
      break;
    case REG_THRESHOLD:
      m.last_config_cycle = cycle;
      history_set(&m.threshold[index], cycle, wdata);
      loosen_bounds(cycle, 1u << index);
      break;
    case REG_CREDIT:
      tio_arb_credit_write(cycle, index, wdata & 0xFFFFu);
      break;
    case REG_SUB: {
      uint32_t old = (uint32_t)history_now(&m.sub[index]);
      m.last_config_cycle = cycle;
      history_set(&m.sub[index], cycle, wdata & 0xFFu);
      loosen_bounds(cycle, (old ^ wdata) & 0xFFu);
      break;
    }
    default:
      break;
  }
}

void tio_model_apb_setup(uint64_t cycle)
{
  ensure_init();
  m.setup_cycle = cycle;
}

void tio_model_apb(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                   uint32_t slverr)
{
  uint32_t address = addr & 0xFFFFu;
  int is_write = write & 1u;
  int bad_strobe = (write >> 4) & 1u;
  unsigned index;
  enum reg_kind kind = decode(address, &index);
  int expected;
  const char *why = "";

  ensure_init();
  m.last_cycle = cycle;
  slverr &= 1u;
  if (cycle <= m.reset_cycle) {
    tio_model_fail(cycle, "APB transfer completed during reset");
    return;
  }
  // PSLVERR
  expected = 0;
  if (kind == REG_NONE) {
    expected = 1;
    why = "undefined or unaligned address";
  } else if (is_write && read_only(kind)) {
    expected = 1;
    why = "write to a read-only register";
  } else if (is_write && bad_strobe) {
    expected = 1;
    why = "write with partial PSTRB";
  } else if (is_write && kind == REG_CFG && (wdata & 7u) > 4) {
    expected = 1;
    why = "CFG.J above 4";
  } else if (is_write && kind == REG_MAP_CMD) {
    int busy = map_busy_expected(cycle);
    if (busy == 1) {
      expected = 1;
      why = "MAP_CMD write while MAP_BUSY";
    } else if (busy < 0) {
      expected = (int)slverr;
    }
    if (!slverr) {
      m.sweep_seen_done |= !sweep_certain(cycle);
    }
  }
  tio_model_count_check();
  if ((int)slverr != expected) {
    tio_model_fail(cycle, "%s of 0x%04x (wdata 0x%08x): PSLVERR %u, expected %d%s%s",
                   is_write ? "write" : "read", address, wdata, slverr, expected,
                   expected ? ", " : "", why);
  }
  if (expected) {
    return;
  }

  // A refused access never reaches the memory, so only legal ones must wait.
  if ((kind == REG_SUB || kind == REG_RMAP) && sweep_certain(cycle)) {
    tio_model_fail(cycle, "SUB or RMAP access at 0x%04x completed during the reset sweep", address);
  }
  if (is_write) {
    apb_write(cycle, kind, index, wdata);
  } else {
    apb_read(cycle, kind, index, address, rdata);
  }
}

// Beats
static size_t slot_start(unsigned core, unsigned slot)
{
  return m.records[core][slot].start;
}

typedef struct {
  unsigned core;
  uint32_t mask;
  int32_t d;
  uint64_t seq;
  unsigned instr;
  unsigned conflated;
  unsigned resync;
  uint64_t grant_cycle;
} beat_t;

static int d_possible(const item_t *job, unsigned core, int32_t d, uint64_t grant_cycle,
                      char *text, size_t size)
{
  uint64_t cfgs[MAX_VALUES];
  uint64_t weights[MAX_VALUES];
  unsigned cfg_count;
  unsigned weight_count;
  size_t used = 0;

  // J as it stood in the grant cycle, so a write completing in that cycle is
  // not seen yet
  history_window(&m.cfg[core], before(grant_cycle), before(grant_cycle), cfgs, &cfg_count);
  history_window(&m.weights[job->kset], before(job->open_cycle), job_end(job, grant_cycle),
                 weights, &weight_count);
  text[0] = 0;
  for (unsigned c = 0; c < cfg_count; c++) {
    unsigned j = (unsigned)(cfgs[c] & 7u);
    for (unsigned w = 0; w < weight_count; w++) {
      int32_t value = j < NUM_OUTPUTS ? kernel_output(job, weights[w], j) : 0;
      if (value == d) {
        return 1;
      }
      if (used + 24 < size) {
        used += (size_t)snprintf(text + used, size - used, "%s%d (J=%u)", used ? " or " : "",
                                 value, j);
      }
    }
  }
  return 0;
}

// Judge a beat as the grant of core's record of slot taken right after the
// job at position cut.
static verdict_t judge(const beat_t *beat, unsigned slot, size_t cut)
{
  verdict_t verdict;
  const index_list_t *list = &m.slot_items[slot];
  const item_t *job = slot_item(slot, cut);
  unsigned core = beat->core;
  size_t base = slot_start(core, slot);
  int resync_start = 0;
  uint32_t mask = 0;
  int have_candidate = 0;
  int must_seen = 0;
  int cut_candidate = 0;
  int64_t last_candidate_before = -1;
  uint64_t first_candidate_global = 0;
  uint64_t last_may_sub_global = 0;
  int have_may_sub = 0;
  int normal_ok;
  int drop_ok = 0;
  char d_text[256];
  size_t used = 0;

  memset(&verdict, 0, sizeof(verdict));

  // Jobs and markers already applied before an earlier grant must be in it.
  if (cut + 1 < list->count && (int64_t)list->index[cut + 1] <= m.frontier) {
    const item_t *next = slot_item(slot, cut + 1);
    if (next->kind == ITEM_JOB) {
      used += (size_t)snprintf(verdict.reason + used, sizeof(verdict.reason) - used,
                               "misses the later job of slot %u (seq %llu) that an earlier beat shows applied; ",
                               slot, (unsigned long long)next->seq);
    } else {
      used += (size_t)snprintf(verdict.reason + used, sizeof(verdict.reason) - used,
                               "was discarded by the remap marker of slot %u that an earlier beat shows applied; ",
                               slot);
    }
  }

  for (size_t position = base; position < cut; position++) {
    const item_t *item = slot_item(slot, position);
    if (item->kind != ITEM_JOB) {
      base = position + 1;
      resync_start = item->kind == ITEM_ENTER;
    }
  }

  for (size_t position = base; position <= cut; position++) {
    const item_t *item = slot_item(slot, position);
    eligibility_t eligibility = classify(item, core, resync_start, beat->grant_cycle);
    uint64_t global = list->index[position];

    mask |= item->mask;
    if (eligibility.may_sub) {
      have_may_sub = 1;
      last_may_sub_global = global;
    }
    if (must_seen || !eligibility.may) {
      continue;
    }
    if (!have_candidate) {
      first_candidate_global = global;
    }
    have_candidate = 1;
    if (position == cut) {
      cut_candidate = 1;
    } else {
      last_candidate_before = (int64_t)position;
    }
    must_seen = eligibility.must;
  }

  if (!have_candidate) {
    used += (size_t)snprintf(verdict.reason + used, sizeof(verdict.reason) - used,
                             "the record was never eligible to be pending; ");
  }

  // Delivered as the record stood, with no drop
  normal_ok = have_candidate;
  normal_ok &= beat->resync == (unsigned)resync_start;
  normal_ok &= beat->mask == (resync_start ? MASK_ALL : mask);
  normal_ok &= beat->conflated ? last_candidate_before >= 0 : cut_candidate;

  // Or dropped from a full queue and pending again after the drop
  if (!normal_ok && have_candidate && beat->resync && beat->mask == MASK_ALL && have_may_sub) {
    size_t mark = first_mark_after(core, first_candidate_global);
    drop_ok = mark < m.drop_marks[core].count &&
              m.drop_marks[core].index[mark] < last_may_sub_global;
  }

  if (have_candidate && !normal_ok && !drop_ok) {
    used += (size_t)snprintf(verdict.reason + used, sizeof(verdict.reason) - used,
                             "expected MASK 0x%08x RESYNC %d CONFLATED %s%s; ",
                             resync_start ? MASK_ALL : mask, resync_start,
                             last_candidate_before >= 0 && cut_candidate ? "0 or 1"
                             : last_candidate_before >= 0                ? "1"
                                                                         : "0",
                             beat->resync && !resync_start ? " (no drop was possible)" : "");
  }

  if (!d_possible(job, core, beat->d, beat->grant_cycle, d_text, sizeof(d_text))) {
    used += (size_t)snprintf(verdict.reason + used, sizeof(verdict.reason) - used,
                             "D is %d, expected %s; ", beat->d, d_text);
  }

  verdict.ok = used == 0;
  verdict.drop = !normal_ok && drop_ok;
  if (normal_ok && !resync_start && beat->conflated) {
    unsigned jobs = 0;
    for (size_t position = (size_t)last_candidate_before + 1; position <= cut; position++) {
      jobs += slot_item(slot, position)->kind == ITEM_JOB;
    }
    verdict.conflations = jobs;
  } else {
    verdict.conflations = beat->conflated;
  }
  return verdict;
}

static void deliver(const beat_t *beat, unsigned slot, size_t cut, const verdict_t *verdict)
{
  unsigned core = beat->core;
  record_t *record = &m.records[core][slot];
  uint32_t global = m.slot_items[slot].index[cut];

  if ((int64_t)global > m.frontier) {
    m.frontier = global;
  }
  while (m.applied_upto <= global) {
    if (m.items[m.applied_upto].applied_by == NONE) {
      m.items[m.applied_upto].applied_by = beat->grant_cycle;
    }
    m.applied_upto++;
  }
  tally_add(&m.conflations_low[core], beat->grant_cycle, m.last_cycle, verdict->conflations);
  tally_add(&m.drops_low[core], beat->grant_cycle, m.last_cycle, (uint32_t)verdict->drop);
  record->start = (uint32_t)(cut + 1);
  refresh_record(core, slot, beat->grant_cycle);

  // A job after the cut was taken for a conflation when its batch closed,
  // but it found the record granted and queued it afresh, which can drop
  // the oldest record of a full queue.
  for (size_t position = cut + 1; position < m.slot_items[slot].count; position++) {
    const item_t *item = slot_item(slot, position);
    if (item->kind != ITEM_JOB) {
      break;
    }
    if (classify(item, core, 0, beat->grant_cycle).may) {
      if (item->crowded & (1u << core)) {
        mark_late_drop(core, m.slot_items[slot].index[position]);
      }
      break;
    }
  }
}

static void check_beat_order(uint64_t cycle, const beat_t *beat)
{
  unsigned core = beat->core;

  if (m.have_seq[core][beat->instr] && beat->seq <= m.last_seq[core][beat->instr]) {
    tio_model_fail(cycle, "core %u instr %u: seq %llu delivered after seq %llu", core, beat->instr,
                   (unsigned long long)beat->seq,
                   (unsigned long long)m.last_seq[core][beat->instr]);
  }
  m.have_seq[core][beat->instr] = 1;
  m.last_seq[core][beat->instr] = beat->seq;
}

void tio_model_beat(uint64_t cycle, uint32_t dest, uint32_t w3, uint32_t w2, uint32_t w1,
                    uint32_t w0, uint32_t last)
{
  beat_t beat;
  int found = 0;
  unsigned first_slot = 0;
  size_t first_cut = 0;
  int have_first = 0;
  verdict_t first_verdict;

  ensure_init();
  m.last_cycle = cycle;
  tio_model_count_check();

  beat.core = dest & 7u;
  beat.mask = w0;
  beat.d = (int32_t)w1;
  beat.seq = ((uint64_t)(w3 & 0xFFFFu) << 32) | w2;
  beat.instr = (w3 >> 16) & 0xFFFu;
  beat.conflated = (w3 >> 28) & 1u;
  beat.resync = (w3 >> 29) & 1u;
  beat.grant_cycle = cycle;

  if (sweep_certain(cycle) || cycle <= m.reset_cycle) {
    tio_model_fail(cycle, "beat delivered during reset or the reset sweep");
  }
  if (!(last & 1u)) {
    tio_model_fail(cycle, "beat for core %u without o_m_tlast", beat.core);
  }
  if (w3 & 0xC0000000u) {
    tio_model_fail(cycle, "beat for core %u has bits 127:126 set (0x%08x)", beat.core, w3);
  }

  // Each beat answers the oldest grant not yet delivered.
  if (m.grant_count > 0) {
    grant_t grant = m.grants[m.grant_head];
    m.grant_head = (m.grant_head + 1) % GRANT_FIFO_DEPTH;
    m.grant_count--;
    beat.grant_cycle = grant.cycle;
    if (grant.core != beat.core) {
      tio_model_fail(cycle, "beat for core %u, but the oldest undelivered grant (cycle %llu) was to core %u",
                     beat.core, (unsigned long long)grant.cycle, grant.core);
    }
  } else if (m.arb_seen) {
    tio_model_fail(cycle, "beat for core %u without a grant", beat.core);
  }

  for (unsigned slot = 0; slot < NUM_SLOTS && !found; slot++) {
    const index_list_t *list = &m.slot_items[slot];
    if (!(m.instr_slots[beat.instr][slot / 64] & (1ull << (slot % 64)))) {
      continue;
    }
    for (size_t position = slot_start(beat.core, slot); position < list->count; position++) {
      const item_t *item = slot_item(slot, position);
      verdict_t verdict;
      if (item->kind != ITEM_JOB || item->instr != beat.instr || item->seq != beat.seq) {
        continue;
      }
      verdict = judge(&beat, slot, position);
      if (verdict.ok) {
        check_beat_order(cycle, &beat);
        deliver(&beat, slot, position, &verdict);
        found = 1;
        break;
      }
      if (!have_first) {
        have_first = 1;
        first_slot = slot;
        first_cut = position;
        first_verdict = verdict;
      }
    }
  }
  if (found) {
    return;
  }
  if (!have_first) {
    tio_model_fail(cycle, "beat for core %u instr %u seq %llu (mask 0x%08x) matches no undelivered job of that core",
                   beat.core, beat.instr, (unsigned long long)beat.seq, beat.mask);
    return;
  }
  tio_model_fail(cycle, "beat for core %u instr %u seq %llu (mask 0x%08x D %d C%u R%u): %s", beat.core,
                 beat.instr, (unsigned long long)beat.seq, beat.mask, beat.d, beat.conflated,
                 beat.resync, first_verdict.reason);
  check_beat_order(cycle, &beat);
  deliver(&beat, first_slot, first_cut, &first_verdict);
}

// Arbiter observation
void tio_model_arb(uint64_t cycle, uint32_t staged, uint32_t credit, uint32_t grant, uint32_t room)
{
  int granted;

  ensure_init();
  m.last_cycle = cycle;
  m.arb_seen = 1;
  granted = tio_arb_cycle(cycle, staged, credit, grant, room);
  if (granted < 0) {
    return;
  }
  if (m.grant_count == GRANT_FIFO_DEPTH) {
    tio_model_fail(cycle, "more than %d grants without a beat", GRANT_FIFO_DEPTH);
    return;
  }
  m.grants[(m.grant_head + m.grant_count) % GRANT_FIFO_DEPTH].cycle = cycle;
  m.grants[(m.grant_head + m.grant_count) % GRANT_FIFO_DEPTH].core = (unsigned)granted;
  m.grant_count++;
}

// End of test
// A record judged owed when its job closed is judged again if a later
// write may have changed what the job saw, so that a drain loop cannot wait
// for a beat the block is allowed to skip.
static unsigned records_owed(void)
{
  unsigned owed = 0;

  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
      record_t *record = &m.records[core][slot];
      if (record->first_must >= 0 &&
          slot_item(slot, (size_t)record->first_must)->close_cycle <= m.last_config_cycle + 1) {
        refresh_record(core, slot, m.last_cycle);
      }
      owed += record->first_must >= 0;
    }
  }
  return owed;
}

void tio_model_final(uint64_t cycle, uint32_t drained)
{
  unsigned records = 0;

  ensure_init();
  m.last_cycle = cycle;
  tio_arb_final(cycle);
  if (drained & 1u) {
    if (m.grant_count != 0) {
      tio_model_fail(cycle, "%u grants were never delivered", m.grant_count);
    }
    for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
      for (unsigned slot = 0; slot < NUM_SLOTS; slot++) {
        record_t *record = &m.records[core][slot];
        if (record->first_must < 0) {
          continue;
        }
        refresh_record(core, slot, cycle);
        tio_model_count_check();
        if (record->first_must >= 0) {
          const item_t *job = slot_item(slot, (size_t)record->first_must);
          tio_model_fail(cycle, "core %u never received the record of slot %u (instr %u) pending since seq %llu",
                         core, slot, job->instr, (unsigned long long)job->seq);
        }
        records++;
      }
    }
  }
  printf("MODEL: %u checks, %u errors, %zu jobs and markers, %u owed records rechecked\n",
         check_count, error_count, m.item_count, records);
  fflush(stdout);
}

unsigned tio_model_errors(void)
{
  return error_count;
}

unsigned tio_model_checks(void)
{
  return check_count;
}

unsigned tio_model_beats_owed(void)
{
  ensure_init();
  return records_owed() + m.grant_count;
}

// Records of a core that may be pending, the staged one included. Records
// that a possible drop may have removed still count.
unsigned tio_model_pending(uint32_t core)
{
  ensure_init();
  return core < TIO_NUM_CORES ? m.maybe_pending_count[core] : 0u;
}
