// Arbiter and credit model, checked every cycle against the o_arb_* outputs

#include <stdio.h>
#include <string.h>

#include "tio_model.h"

#define AGE_STEP 64
#define CREDIT_HISTORY 4

typedef struct {
  unsigned prio[TIO_NUM_CORES];
  unsigned old_prio[TIO_NUM_CORES];
  uint64_t prio_cycle[TIO_NUM_CORES];
  uint64_t wait[TIO_NUM_CORES];
  unsigned pointer[TIO_NUM_PRIOS];

  uint32_t count[TIO_NUM_CORES];
  uint32_t history[TIO_NUM_CORES][CREDIT_HISTORY];
  uint32_t overflow;

  int write_valid[TIO_NUM_CORES];
  uint32_t write_amount[TIO_NUM_CORES];
  uint64_t write_cycle[TIO_NUM_CORES];
  int write_from_zero[TIO_NUM_CORES];

  int read_valid[TIO_NUM_CORES];
  uint32_t read_value[TIO_NUM_CORES];
  uint64_t read_cycle[TIO_NUM_CORES];
} arb_state_t;

static arb_state_t arb;

void tio_arb_reset(uint64_t cycle)
{
  memset(&arb, 0, sizeof(arb));
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    arb.prio_cycle[core] = cycle;
  }
}

void tio_arb_set_prio(uint64_t cycle, unsigned core, unsigned prio)
{
  if (arb.prio[core] == prio) {
    return;
  }
  arb.old_prio[core] = arb.prio[core];
  arb.prio[core] = prio;
  arb.prio_cycle[core] = cycle;
}

// Credits
static void apply_credit_write(unsigned core)
{
  uint32_t sum = arb.count[core] + arb.write_amount[core];

  if (sum > TIO_CREDIT_MAX) {
    sum = TIO_CREDIT_MAX;
    arb.overflow |= 1u << core;
  }
  arb.write_from_zero[core] = (arb.count[core] == 0 && sum != 0);
  arb.count[core] = sum;
  arb.write_valid[core] = 0;
}

void tio_arb_credit_write(uint64_t cycle, unsigned core, uint32_t amount)
{
  // A write left over from a cycle without an arbiter call applies first.
  if (arb.write_valid[core]) {
    apply_credit_write(core);
  }
  arb.write_valid[core] = 1;
  arb.write_amount[core] = amount & 0xFFFFu;
  arb.write_cycle[core] = cycle;
}

static void check_credit_read(uint64_t cycle, unsigned core)
{
  uint32_t seen = arb.read_value[core];

  tio_model_count_check();
  for (unsigned age = 0; age < CREDIT_HISTORY; age++) {
    if (arb.history[core][age] == seen) {
      arb.read_valid[core] = 0;
      return;
    }
  }
  tio_model_fail(cycle, "CREDIT of core %u read 0x%x, expected 0x%x (or a value of the last %d cycles)",
                 core, seen, arb.count[core], CREDIT_HISTORY - 1);
  arb.read_valid[core] = 0;
}

// The check waits for this cycle's arbiter call, because a grant in the
// read's own cycle may or may not be seen by the read.
void tio_arb_credit_read(uint64_t cycle, unsigned core, uint32_t value)
{
  if (arb.read_valid[core]) {
    check_credit_read(cycle, core);
  }
  arb.read_valid[core] = 1;
  arb.read_value[core] = value;
  arb.read_cycle[core] = cycle;
}

uint32_t tio_arb_error_bits(void)
{
  return arb.overflow;
}

void tio_arb_error_clear(uint32_t bits)
{
  arb.overflow &= ~bits;
}

// Selection
static unsigned effective_prio(const unsigned *prio, unsigned core)
{
  uint64_t level = prio[core] + arb.wait[core] / AGE_STEP;

  return level > TIO_NUM_PRIOS - 1 ? TIO_NUM_PRIOS - 1 : (unsigned)level;
}

static int pick(unsigned request, const unsigned *prio, unsigned *level)
{
  unsigned best = 0;
  int found = 0;

  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (request & (1u << core)) {
      unsigned effective = effective_prio(prio, core);
      if (!found || effective > best) {
        best = effective;
      }
      found = 1;
    }
  }
  if (!found) {
    return -1;
  }
  for (unsigned step = 0; step < TIO_NUM_CORES; step++) {
    unsigned core = (arb.pointer[best] + step) % TIO_NUM_CORES;
    if ((request & (1u << core)) && effective_prio(prio, core) == best) {
      *level = best;
      return (int)core;
    }
  }
  return -1;
}

static int one_hot_index(unsigned vector)
{
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (vector == (1u << core)) {
      return (int)core;
    }
  }
  return -1;
}

int tio_arb_cycle(uint64_t cycle, unsigned staged, unsigned credit,
                  unsigned grant, unsigned room)
{
  unsigned request;
  unsigned level = 0;
  int granted = -1;

  staged &= 0xFFu;
  credit &= 0xFFu;
  grant &= 0xFFu;
  room &= 1u;
  request = staged & credit;

  // Credit vector
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    unsigned expected = arb.count[core] != 0;
    unsigned seen = (credit >> core) & 1u;
    // A write that lifted the count from zero may show one cycle late.
    int late_write = arb.write_from_zero[core] && arb.write_cycle[core] + 1 == cycle && !seen;
    if (expected != seen && !late_write) {
      tio_model_fail(cycle, "o_arb_credit[%u] is %u, expected %u (count %u)",
                     core, seen, expected, arb.count[core]);
    }
  }

  // Grant
  if (grant != 0) {
    granted = one_hot_index(grant);
    if (granted < 0) {
      tio_model_fail(cycle, "o_arb_grant 0x%02x is not one-hot", grant);
    }
  }
  if (room && request != 0) {
    unsigned prio[TIO_NUM_CORES];
    int expected;

    // A PRIO write applies from the cycle after the one in which it completes.
    for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
      prio[core] = arb.prio_cycle[core] == cycle ? arb.old_prio[core] : arb.prio[core];
    }
    expected = pick(request, prio, &level);
    tio_model_count_check();
    if (granted != expected) {
      tio_model_fail(cycle, "grant 0x%02x, expected core %d (staged 0x%02x credit 0x%02x, wait %llu/%llu/%llu/%llu/%llu/%llu/%llu/%llu, pointers %u/%u/%u/%u)",
                     grant, expected, staged, credit,
                     (unsigned long long)arb.wait[0], (unsigned long long)arb.wait[1],
                     (unsigned long long)arb.wait[2], (unsigned long long)arb.wait[3],
                     (unsigned long long)arb.wait[4], (unsigned long long)arb.wait[5],
                     (unsigned long long)arb.wait[6], (unsigned long long)arb.wait[7],
                     arb.pointer[0], arb.pointer[1], arb.pointer[2], arb.pointer[3]);
      if (granted >= 0) {
        level = effective_prio(prio, (unsigned)granted);
      }
    }
  } else if (grant != 0) {
    tio_model_count_check();
    tio_model_fail(cycle, "grant 0x%02x without %s (staged 0x%02x credit 0x%02x)",
                   grant, room ? "a request" : "o_arb_room", staged, credit);
    if (granted >= 0) {
      level = effective_prio(arb.prio, (unsigned)granted);
    }
  }
  if (granted >= 0 && !(request & (1u << granted))) {
    tio_model_fail(cycle, "core %d granted without staged record and credit", granted);
  }

  // Advance with what was granted, so one fault is reported once.
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if ((request & (1u << core)) && (int)core != granted) {
      arb.wait[core]++;
    } else {
      arb.wait[core] = 0;
    }
  }
  if (granted >= 0) {
    arb.pointer[level] = ((unsigned)granted + 1) % TIO_NUM_CORES;
    if (arb.count[granted] == 0) {
      tio_model_fail(cycle, "core %d granted with a credit count of zero", granted);
    } else {
      arb.count[granted]--;
    }
  }

  // Credit writes of this cycle apply after the grant.
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (arb.write_valid[core]) {
      apply_credit_write(core);
    }
    memmove(&arb.history[core][1], &arb.history[core][0],
            sizeof(arb.history[core][0]) * (CREDIT_HISTORY - 1));
    arb.history[core][0] = arb.count[core];
    if (arb.read_valid[core]) {
      check_credit_read(cycle, core);
    }
  }
  return granted;
}

void tio_arb_final(uint64_t cycle)
{
  for (unsigned core = 0; core < TIO_NUM_CORES; core++) {
    if (arb.write_valid[core]) {
      apply_credit_write(core);
    }
    if (arb.read_valid[core]) {
      arb.history[core][0] = arb.count[core];
      check_credit_read(cycle, core);
    }
  }
}
