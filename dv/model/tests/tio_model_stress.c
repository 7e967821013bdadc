// Random stress of the reference model against an emulation of the specification

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../tio_model.h"

#define CORES 8
#define SLOTS 512
#define LEVELS 16
#define QUEUE 32
#define JOBQ 4096
#define OUT_DEPTH 4
#define MAPPED 80
#define INSTRUMENTS 90
#define CYCLES 60000

static uint64_t rng_state;
static uint64_t now;
static int fault;
static int fault_done;

static uint32_t rnd(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int chance(unsigned percent)
{
  return rnd() % 100 < percent;
}

// Emulated block state
typedef struct {
  int kind;  // 0 job, 1 enter, 2 leave
  unsigned slot;
  unsigned instr;
  unsigned kset;
  uint64_t seq;
  uint32_t mask;
  uint32_t bid[9];
  uint32_t ask[9];
  uint64_t apply_at;
} entry_t;

typedef struct {
  uint32_t mask;
  int resync;
  int conflated;
  int pending;
} rec_t;

typedef struct {
  unsigned instr;
  uint64_t seq;
  int32_t d[5];
} latest_t;

typedef struct {
  uint64_t ready_at;
  unsigned core;
  uint32_t w[4];
} out_t;

static struct {
  int fwd_valid[4096];
  unsigned fwd_slot[4096];
  unsigned fwd_kset[4096];
  int rev_valid[SLOTS];
  unsigned rev_instr[SLOTS];
  uint32_t book[SLOTS][2][LEVELS];

  int batch_open;
  unsigned touched[64];
  unsigned touched_count;
  int touched_flag[SLOTS];
  uint32_t mask[SLOTS];
  uint64_t prev_seq;

  int call_pending;
  uint32_t call;
  uint64_t busy_until;

  entry_t jobs[JOBQ];
  unsigned job_head;
  unsigned job_count;
  uint64_t last_apply;

  int32_t weights[8][5];
  uint32_t interest[CORES];
  unsigned j[CORES];
  unsigned prio[CORES];
  uint32_t threshold[CORES];
  uint32_t sub[SLOTS];
  uint32_t credit[CORES];
  uint32_t overflow;
  uint32_t drops[CORES];
  uint32_t conflations[CORES];

  rec_t rec[CORES][SLOTS];
  latest_t latest[SLOTS];
  int queue[CORES][QUEUE];
  unsigned queue_count[CORES];
  int staged[CORES];

  uint64_t wait[CORES];
  unsigned pointer[4];
  out_t out[OUT_DEPTH];
  unsigned out_count;
} b;

static int32_t sat(int64_t value)
{
  return value > INT32_MAX ? INT32_MAX : value < INT32_MIN ? INT32_MIN : (int32_t)value;
}

static void schedule(entry_t *entry)
{
  entry->apply_at = now + 8 + rnd() % 16;
  if (entry->apply_at < b.last_apply + 2) {
    entry->apply_at = b.last_apply + 2;
  }
  b.last_apply = entry->apply_at;
}

static void close_batch(uint64_t seq)
{
  for (unsigned i = 0; i < b.touched_count; i++) {
    unsigned slot = b.touched[i];
    entry_t *entry = &b.jobs[(b.job_head + b.job_count++) % JOBQ];
    memset(entry, 0, sizeof(*entry));
    entry->slot = slot;
    entry->instr = b.rev_instr[slot];
    entry->kset = b.fwd_kset[entry->instr];
    entry->seq = seq;
    entry->mask = b.mask[slot];
    for (unsigned level = 0; level < 9; level++) {
      entry->bid[level] = b.book[slot][0][level];
      entry->ask[level] = b.book[slot][1][level];
    }
    schedule(entry);
    b.touched_flag[slot] = 0;
    b.mask[slot] = 0;
  }
  b.touched_count = 0;
}

static void push_marker(int kind, unsigned slot)
{
  entry_t *entry = &b.jobs[(b.job_head + b.job_count++) % JOBQ];

  memset(entry, 0, sizeof(*entry));
  entry->kind = kind;
  entry->slot = slot;
  schedule(entry);
}

static void apply_call(void)
{
  unsigned instr = b.call & 0xFFF;
  unsigned slot = (b.call >> 16) & 0x1FF;
  unsigned kset = (b.call >> 28) & 7;

  b.call_pending = 0;
  b.busy_until = now + 4;
  if (!(b.call >> 31)) {
    if (b.fwd_valid[instr]) {
      b.fwd_valid[instr] = 0;
      b.rev_valid[b.fwd_slot[instr]] = 0;
      push_marker(2, b.fwd_slot[instr]);
    }
    return;
  }
  if (b.fwd_valid[instr] && b.fwd_slot[instr] == slot) {
    b.fwd_kset[instr] = kset;
    return;
  }
  if (b.rev_valid[slot]) {
    b.fwd_valid[b.rev_instr[slot]] = 0;
  }
  if (b.fwd_valid[instr]) {
    b.rev_valid[b.fwd_slot[instr]] = 0;
    push_marker(2, b.fwd_slot[instr]);
  }
  b.fwd_valid[instr] = 1;
  b.fwd_slot[instr] = slot;
  b.fwd_kset[instr] = kset;
  b.rev_valid[slot] = 1;
  b.rev_instr[slot] = instr;
  memset(b.book[slot], 0, sizeof(b.book[slot]));
  push_marker(1, slot);
}

static void emulate_event(unsigned instr, unsigned opcode, unsigned side, unsigned level,
                          uint32_t qty, uint64_t seq, int last)
{
  b.batch_open = 1;
  if (b.fwd_valid[instr]) {
    unsigned slot = b.fwd_slot[instr];
    uint32_t *row = b.book[slot][side];
    uint32_t changed = 0;
    if (!b.touched_flag[slot]) {
      if (b.touched_count == 64) {
        close_batch(b.prev_seq);
      }
      b.touched_flag[slot] = 1;
      b.touched[b.touched_count++] = slot;
    }
    if (opcode == 0 || opcode == 3) {
      row[level] = qty;
      changed = opcode == 0 ? 1u << level : 0xFFFF;
    } else if (opcode == 1) {
      memmove(&row[level + 1], &row[level], (LEVELS - 1 - level) * sizeof(row[0]));
      row[level] = qty;
      changed = (0xFFFFu << level) & 0xFFFF;
    } else {
      memmove(&row[level], &row[level + 1], (LEVELS - 1 - level) * sizeof(row[0]));
      row[LEVELS - 1] = qty;
      changed = (0xFFFFu << level) & 0xFFFF;
    }
    b.mask[slot] |= changed << (16 * side);
    b.prev_seq = seq;
  }
  if (last) {
    close_batch(seq);
    b.batch_open = 0;
    if (b.call_pending) {
      apply_call();
    }
  }
}

// Queue manager
static void discard(unsigned core, unsigned slot)
{
  unsigned kept = 0;

  if (b.staged[core] == (int)slot) {
    b.staged[core] = -1;
  }
  for (unsigned i = 0; i < b.queue_count[core]; i++) {
    if (b.queue[core][i] != (int)slot) {
      b.queue[core][kept++] = b.queue[core][i];
    }
  }
  b.queue_count[core] = kept;
}

static void apply_entry(const entry_t *entry)
{
  unsigned slot = entry->slot;

  if (entry->kind != 0) {
    for (unsigned core = 0; core < CORES; core++) {
      if (fault == 5 && (b.staged[core] == (int)slot || b.queue_count[core] > 0)) {
        continue;
      }
      discard(core, slot);
      memset(&b.rec[core][slot], 0, sizeof(rec_t));
      if (entry->kind == 1) {
        b.rec[core][slot].mask = 0xFFFFFFFFu;
        b.rec[core][slot].resync = 1;
      }
    }
    return;
  }

  b.latest[slot].instr = entry->instr;
  b.latest[slot].seq = entry->seq;
  for (unsigned j = 0; j < 5; j++) {
    int64_t bid = 0;
    int64_t ask = 0;
    for (unsigned tap = 0; tap < 5; tap++) {
      bid += (int64_t)b.weights[entry->kset][tap] * entry->bid[j + tap];
      ask += (int64_t)b.weights[entry->kset][tap] * entry->ask[j + tap];
    }
    b.latest[slot].d[j] = sat(bid - ask);
  }

  for (unsigned core = 0; core < CORES; core++) {
    rec_t *rec = &b.rec[core][slot];
    int32_t d = b.latest[slot].d[b.j[core]];
    uint64_t size = d < 0 ? (uint64_t)(-(int64_t)d) : (uint64_t)d;
    int hit = (entry->mask & b.interest[core]) != 0 ||
              (b.threshold[core] != 0 && size >= b.threshold[core]);
    rec->mask |= entry->mask;
    if (rec->pending) {
      rec->conflated = 1;
      b.conflations[core]++;
    } else if (((b.sub[slot] >> core) & 1) && (hit || rec->resync)) {
      if (b.queue_count[core] == (fault == 4 ? 8 : QUEUE)) {
        unsigned old = (unsigned)b.queue[core][0];
        memmove(&b.queue[core][0], &b.queue[core][1], (QUEUE - 1) * sizeof(int));
        b.queue_count[core]--;
        b.rec[core][old].mask = 0xFFFFFFFFu;
        b.rec[core][old].resync = 1;
        b.rec[core][old].conflated = 0;
        b.rec[core][old].pending = 0;
        b.drops[core]++;
      }
      rec->pending = 1;
      b.queue[core][b.queue_count[core]++] = (int)slot;
    }
  }
}

// Arbiter, as the specification states it
static unsigned effective(unsigned core)
{
  uint64_t level = b.prio[core] + b.wait[core] / 64;

  return level > 3 ? 3 : (unsigned)level;
}

static int arbitrate(unsigned request)
{
  int best = -1;

  for (unsigned core = 0; core < CORES; core++) {
    if ((request >> core) & 1 && (best < 0 || effective(core) > (unsigned)best)) {
      best = (int)effective(core);
    }
  }
  if (best < 0) {
    return -1;
  }
  for (unsigned step = 0; step < CORES; step++) {
    unsigned core = (b.pointer[best] + step) % CORES;
    if ((request >> core) & 1 && effective(core) == (unsigned)best) {
      return (int)core;
    }
  }
  return -1;
}

// Register bus driver
typedef struct {
  int write;
  uint32_t addr;
  uint32_t data;
} transfer_t;

static transfer_t script[64];
static unsigned script_count;
static int access_phase;

static void queue_transfer(int write, uint32_t addr, uint32_t data)
{
  if (script_count < 64) {
    script[script_count].write = write;
    script[script_count].addr = addr;
    script[script_count].data = data;
    script_count++;
  }
}

static int map_busy(void)
{
  return b.call_pending || now < b.busy_until;
}

static uint32_t emulate_read(uint32_t addr)
{
  if (addr == 0x0004) {
    return (uint32_t)map_busy() << 1;
  }
  if (addr == 0x0008) {
    return b.overflow;
  }
  if (addr >= 0x0200 && addr < 0x0300) {
    unsigned core = (addr - 0x0200) / 32;
    switch (addr & 0x1F) {
      case 0x04:
        return b.j[core] | b.prio[core] << 4;
      case 0x0C:
        return b.credit[core];
      case 0x10:
        return b.drops[core];
      case 0x14:
        return b.conflations[core];
      default:
        return 0;
    }
  }
  if (addr >= 0x0800 && addr < 0x1000) {
    return b.sub[(addr - 0x0800) / 4];
  }
  if (addr >= 0x1000 && addr < 0x1800) {
    unsigned slot = (addr - 0x1000) / 4;
    return b.rev_valid[slot] ? 0x80000000u | b.fwd_kset[b.rev_instr[slot]] << 16 | b.rev_instr[slot] : 0;
  }
  return 0;
}

static uint32_t staged_weights[3];
static uint32_t pending_credit[CORES];
static int pending_cfg[CORES];
static uint32_t pending_cfg_value[CORES];

static int emulate_write(uint32_t addr, uint32_t data)
{
  if (addr == 0x0020) {
    if (map_busy()) {
      return 1;
    }
    b.call = data & 0xF1FF0FFFu;
    b.call_pending = 1;
    if (!b.batch_open) {
      apply_call();
    }
    return 0;
  }
  if (addr >= 0x0040 && addr <= 0x0048) {
    staged_weights[(addr - 0x0040) / 4] = data;
    return 0;
  }
  if (addr == 0x004C) {
    unsigned kset = data & 7;
    b.weights[kset][0] = (int32_t)(staged_weights[0] << 20) >> 20;
    b.weights[kset][1] = (int32_t)(staged_weights[0] << 4) >> 20;
    b.weights[kset][2] = (int32_t)(staged_weights[1] << 20) >> 20;
    b.weights[kset][3] = (int32_t)(staged_weights[1] << 4) >> 20;
    b.weights[kset][4] = (int32_t)(staged_weights[2] << 20) >> 20;
    return 0;
  }
  if (addr >= 0x0200 && addr < 0x0300) {
    unsigned core = (addr - 0x0200) / 32;
    switch (addr & 0x1F) {
      case 0x00:
        b.interest[core] = data;
        return 0;
      case 0x04:
        pending_cfg[core] = 1;
        pending_cfg_value[core] = data;
        return 0;
      case 0x08:
        b.threshold[core] = data;
        return 0;
      case 0x0C:
        pending_credit[core] = data & 0xFFFF;
        return 0;
      default:
        return 1;
    }
  }
  if (addr >= 0x0800 && addr < 0x1000) {
    b.sub[(addr - 0x0800) / 4] = data & 0xFF;
    return 0;
  }
  return 1;
}

// One APB completion every other cycle from the script
static void bus_cycle(void)
{
  transfer_t transfer;
  uint32_t rdata = 0;
  int slverr;

  if (script_count == 0) {
    return;
  }
  if (!access_phase) {
    access_phase = 1;
    tio_model_apb_setup(now);
    return;
  }
  access_phase = 0;
  transfer = script[0];
  memmove(&script[0], &script[1], (script_count - 1) * sizeof(script[0]));
  script_count--;
  if (transfer.write) {
    slverr = emulate_write(transfer.addr, transfer.data);
  } else {
    slverr = 0;
    rdata = emulate_read(transfer.addr);
  }
  tio_model_apb(now, (uint32_t)transfer.write, transfer.addr, transfer.data, rdata, (uint32_t)slverr);
}

// Traffic
static uint64_t seq_number = 100;
static int event_waiting;
static unsigned gap;

static void stream_cycle(int quiet)
{
  unsigned instr;
  unsigned opcode;
  unsigned side;
  unsigned level;
  uint32_t qty;
  int last;
  uint32_t w0;

  // The ingress stalls while the job backlog is long
  if (quiet || b.job_count > 150) {
    return;
  }
  if (gap > 0) {
    gap--;
    return;
  }
  if (!event_waiting && chance(2)) {
    gap = rnd() % 40;
    return;
  }
  event_waiting = 0;

  // Mostly a few hot instruments, sometimes a sweep across many
  instr = chance(70) ? rnd() % 12 : rnd() % INSTRUMENTS;
  opcode = rnd() % 4;
  side = rnd() % 2;
  level = chance(60) ? rnd() % 9 : rnd() % LEVELS;
  qty = chance(3) ? 0xFFFFF : rnd() % 2000;
  last = chance(20);
  seq_number += 1 + rnd() % 3;
  w0 = opcode | side << 2 | level << 4 | qty << 8 | (rnd() & 0x8u);
  tio_model_event(now, (uint32_t)(seq_number >> 32) | (rnd() & 0xFFFF0000u), (uint32_t)seq_number,
                  instr | (rnd() & 0xFFFFF000u), w0, (uint32_t)last);
  emulate_event(instr, opcode, side, level, qty, seq_number, last);
}

static void random_config(void)
{
  unsigned core = rnd() % CORES;

  switch (rnd() % 10) {
    case 0:
      queue_transfer(1, 0x0200 + 32 * core, chance(50) ? 0xFFFFFFFFu : rnd() | rnd() << 16);
      break;
    case 1:
      queue_transfer(1, 0x0204 + 32 * core, rnd() % 5 | (rnd() % 4) << 4);
      break;
    case 2:
      queue_transfer(1, 0x0208 + 32 * core, chance(50) ? 0 : rnd() % 4000);
      break;
    case 3: {
      unsigned slot = rnd() % MAPPED;
      queue_transfer(1, 0x0800 + 4 * slot, rnd() & 0xFF);
      break;
    }
    case 4: {
      unsigned kset = rnd() % 8;
      queue_transfer(1, 0x0040, rnd() & 0x0FFF0FFFu);
      queue_transfer(1, 0x0044, rnd() & 0x0FFF0FFFu);
      queue_transfer(1, 0x0048, rnd() & 0xFFFu);
      queue_transfer(1, 0x004C, kset);
      break;
    }
    case 5:
      queue_transfer(0, 0x020C + 32 * core, 0);
      queue_transfer(0, 0x0210 + 32 * core, 0);
      queue_transfer(0, 0x0214 + 32 * core, 0);
      break;
    case 6:
      queue_transfer(0, 0x0008, 0);
      queue_transfer(0, 0x1000 + 4 * (rnd() % MAPPED), 0);
      queue_transfer(0, 0x0800 + 4 * (rnd() % MAPPED), 0);
      break;
    case 7:
      // A remap in traffic, only when the bus-side view says idle
      if (!map_busy()) {
        unsigned instr = rnd() % INSTRUMENTS;
        if (chance(30)) {
          queue_transfer(1, 0x0020, instr);
        } else {
          queue_transfer(1, 0x0020, 0x80000000u | (rnd() % 8) << 28 | (rnd() % MAPPED) << 16 | instr);
        }
        queue_transfer(0, 0x0004, 0);
      }
      break;
    default:
      // Core 7 stays starved so that its queue overflows
      if (core != 7) {
        queue_transfer(1, 0x020C + 32 * core, rnd() % 64);
      }
      break;
  }
}

// One clock edge of the emulated block, with the model calls in bench order
static void clock_edge(int quiet, unsigned ready_percent)
{
  unsigned staged = 0;
  unsigned credit = 0;
  unsigned request;
  unsigned room;
  int granted;

  stream_cycle(quiet);
  bus_cycle();

  // Delivery
  if (b.out_count > 0 && b.out[0].ready_at <= now && chance(ready_percent)) {
    out_t beat = b.out[0];
    memmove(&b.out[0], &b.out[1], (OUT_DEPTH - 1) * sizeof(out_t));
    b.out_count--;
    tio_model_beat(now, beat.core, beat.w[3], beat.w[2], beat.w[1], beat.w[0], 1);
  }

  // Arbitration on the state at the start of the cycle
  for (unsigned core = 0; core < CORES; core++) {
    staged |= (b.staged[core] >= 0) << core;
    credit |= (b.credit[core] != 0) << core;
  }
  request = staged & credit;
  room = b.out_count < OUT_DEPTH;
  granted = room ? arbitrate(request) : -1;
  if (fault == 3 && !fault_done && granted >= 0 && __builtin_popcount(request) > 1 && now > 20000) {
    granted = arbitrate(request & ~(1u << granted));
    fault_done = 1;
  }
  tio_model_arb(now, staged, credit, granted >= 0 ? 1u << granted : 0, room);
  if (granted >= 0) {
    b.pointer[effective((unsigned)granted)] = ((unsigned)granted + 1) % CORES;
  }

  for (unsigned core = 0; core < CORES; core++) {
    if ((request >> core) & 1 && (int)core != granted) {
      b.wait[core]++;
    } else {
      b.wait[core] = 0;
    }
  }
  if (granted >= 0) {
    unsigned core = (unsigned)granted;
    unsigned slot = (unsigned)b.staged[core];
    rec_t *rec = &b.rec[core][slot];
    latest_t *latest = &b.latest[slot];
    out_t *beat = &b.out[b.out_count++];

    b.credit[core]--;
    beat->ready_at = now + 2;
    beat->core = core;
    beat->w[0] = rec->mask;
    beat->w[1] = (uint32_t)latest->d[b.j[core]];
    beat->w[2] = (uint32_t)latest->seq;
    beat->w[3] = (uint32_t)(latest->seq >> 32) | latest->instr << 16 |
                 (uint32_t)rec->conflated << 28 | (uint32_t)rec->resync << 29;
    if (fault == 1 && !fault_done && now > 20000) {
      beat->w[0] ^= 0x8;
      fault_done = 1;
    }
    if (fault == 2 && !fault_done && now > 20000) {
      beat->w[1] += 1;
      fault_done = 1;
    }
    memset(rec, 0, sizeof(*rec));
    b.staged[core] = -1;
  }

  // Credit and CFG writes after the grant
  for (unsigned core = 0; core < CORES; core++) {
    if (pending_cfg[core]) {
      b.j[core] = pending_cfg_value[core] & 7;
      b.prio[core] = (pending_cfg_value[core] >> 4) & 3;
      pending_cfg[core] = 0;
    }
    if (pending_credit[core]) {
      uint32_t sum = b.credit[core] + pending_credit[core];
      if (sum > 65535) {
        sum = 65535;
        b.overflow |= 1u << core;
      }
      b.credit[core] = sum;
      pending_credit[core] = 0;
    }
  }

  // Jobs reach the records at least two cycles apart, some time after the close
  if (b.job_count > 0 && b.jobs[b.job_head].apply_at <= now) {
    apply_entry(&b.jobs[b.job_head]);
    b.job_head = (b.job_head + 1) % JOBQ;
    b.job_count--;
  }

  // Staging for the next cycle. A core granted in this cycle restages one
  // cycle later, which keeps it to one grant every two cycles.
  for (unsigned core = 0; core < CORES; core++) {
    if (b.staged[core] < 0 && b.queue_count[core] > 0 && (int)core != granted) {
      b.staged[core] = b.queue[core][0];
      memmove(&b.queue[core][0], &b.queue[core][1], (b.queue_count[core] - 1) * sizeof(int));
      b.queue_count[core]--;
    }
  }
  now++;
}

// Arguments are a seed and an optional fault: 1 flips a mask bit, 2 changes
// a D, 3 grants the wrong core, 4 drops from a queue of 8 records and 5 keeps
// queued records across remap markers. A faulty run must be caught.
int main(int argc, char **argv)
{
  unsigned seed = argc > 1 ? (unsigned)atoi(argv[1]) : 1;
  unsigned owed_wait = 0;
  unsigned errors;
  int pass;

  fault = argc > 2 ? atoi(argv[2]) : 0;
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed * 0x2545F4914F6CDD1Dull);
  memset(&b, 0, sizeof(b));
  for (unsigned core = 0; core < CORES; core++) {
    b.staged[core] = -1;
  }

  for (unsigned i = 0; i < 16; i++) {
    tio_model_reset(now);
    now++;
  }
  for (unsigned i = 0; i < 600; i++) {
    clock_edge(1, 100);
  }

  // Maps, kernels, subscriptions and credit before traffic
  for (unsigned instr = 0; instr < MAPPED; instr++) {
    queue_transfer(1, 0x0020, 0x80000000u | (instr % 8) << 28 | instr << 16 | instr);
    queue_transfer(0, 0x0004, 0);
    while (script_count > 0) {
      clock_edge(1, 100);
    }
    while (map_busy()) {
      clock_edge(1, 100);
    }
  }
  for (unsigned kset = 0; kset < 8; kset++) {
    queue_transfer(1, 0x0040, rnd() & 0x0FFF0FFFu);
    queue_transfer(1, 0x0044, rnd() & 0x0FFF0FFFu);
    queue_transfer(1, 0x0048, rnd() & 0xFFFu);
    queue_transfer(1, 0x004C, kset);
    while (script_count > 0) {
      clock_edge(1, 100);
    }
  }
  for (unsigned core = 0; core < CORES; core++) {
    queue_transfer(1, 0x0200 + 32 * core, core == 7 ? 0xFFFFFFFFu : rnd());
    queue_transfer(1, 0x0204 + 32 * core, rnd() % 5 | (rnd() % 4) << 4);
    queue_transfer(1, 0x0208 + 32 * core, chance(50) ? 0 : rnd() % 4000);
    queue_transfer(1, 0x020C + 32 * core, core == 7 ? 0 : 500);
    while (script_count > 0) {
      clock_edge(1, 100);
    }
  }
  for (unsigned slot = 0; slot < MAPPED; slot++) {
    queue_transfer(1, 0x0800 + 4 * slot, (rnd() & 0x7F) | 0x80);
    while (script_count > 0) {
      clock_edge(1, 100);
    }
  }

  // Traffic with configuration changes in flight
  for (unsigned cycle = 0; cycle < CYCLES; cycle++) {
    if (script_count == 0 && chance(3)) {
      random_config();
    }
    if (cycle == CYCLES / 2) {
      queue_transfer(1, 0x020C + 32 * 7, 3000);
    }
    clock_edge(0, 70);
  }

  // Drain
  while (script_count > 0 || b.batch_open) {
    if (b.batch_open) {
      tio_model_event(now, 0, (uint32_t)++seq_number, 4000, 0, 1);
      emulate_event(4000, 0, 0, 0, 0, seq_number, 1);
      clock_edge(1, 100);
      continue;
    }
    clock_edge(1, 100);
  }
  for (unsigned core = 0; core < CORES; core++) {
    queue_transfer(1, 0x020C + 32 * core, 2048);
  }
  while (script_count > 0) {
    clock_edge(1, 100);
  }
  while (owed_wait < 200000) {
    int busy = b.job_count > 0 || b.out_count > 0;
    for (unsigned core = 0; core < CORES; core++) {
      busy |= b.staged[core] >= 0 || b.queue_count[core] > 0;
    }
    if (!busy && tio_model_beats_owed() == 0) {
      break;
    }
    clock_edge(1, 100);
    owed_wait++;
  }
  for (unsigned core = 0; core < CORES; core++) {
    queue_transfer(0, 0x0210 + 32 * core, 0);
    queue_transfer(0, 0x0214 + 32 * core, 0);
  }
  while (script_count > 0) {
    clock_edge(1, 100);
  }
  tio_model_final(now, 1);

  errors = tio_model_errors();
  pass = fault ? errors > 0 : errors == 0;
  printf("seed %u fault %d: %u model errors, %u checks, drops %u/%u/%u/%u/%u/%u/%u/%u\n", seed, fault,
         errors, tio_model_checks(), b.drops[0], b.drops[1], b.drops[2], b.drops[3], b.drops[4],
         b.drops[5], b.drops[6], b.drops[7]);
  printf(pass ? "STRESS PASSED\n" : "STRESS FAILED\n");
  return pass ? 0 : 1;
}
