// Order table and level book of the builder's reference model

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tio_obb_model.h"

#define NO_ORDER (-1)
#define HASH_MULTIPLIER 0x9E3779B97F4A7C15ull

static void *allocate(size_t count, size_t size)
{
  void *data = calloc(count ? count : 1, size);

  if (data == NULL) {
    fprintf(stderr, "ERROR model: out of memory\n");
    exit(2);
  }
  return data;
}

static unsigned log2_of(unsigned value)
{
  unsigned bits = 0;

  while ((1u << bits) < value) {
    bits++;
  }
  return bits;
}

// Store

obb_store_t *obb_store_new(unsigned instruments, unsigned buckets)
{
  obb_store_t *store = (obb_store_t *)allocate(1, sizeof(obb_store_t));

  store->instruments = instruments;
  store->buckets = buckets;
  store->bucket_bits = log2_of(buckets);
  store->capacity = OBB_BANKS * buckets * OBB_WAYS;
  store->hash_bits = log2_of(store->capacity) + 1;
  store->instr = (obb_instr_t *)allocate(instruments, sizeof(obb_instr_t));
  store->order = (obb_order_t *)allocate(store->capacity, sizeof(obb_order_t));
  store->hash = (int32_t *)allocate((size_t)1 << store->hash_bits, sizeof(int32_t));
  store->instr_orders = (int32_t *)allocate(instruments, sizeof(int32_t));
  for (unsigned bank = 0; bank < OBB_BANKS; bank++) {
    store->count[bank] = (uint16_t *)allocate(buckets, sizeof(uint16_t));
  }

  for (unsigned instr = 0; instr < instruments; instr++) {
    store->instr[instr].unbuilt = 1;
    store->instr_orders[instr] = NO_ORDER;
  }
  for (size_t slot = 0; slot < ((size_t)1 << store->hash_bits); slot++) {
    store->hash[slot] = NO_ORDER;
  }
  for (unsigned index = 0; index < store->capacity; index++) {
    store->order[index].next_hash = index + 1 < store->capacity ? (int32_t)(index + 1) : NO_ORDER;
  }
  store->free_list = 0;
  return store;
}

void obb_store_free(obb_store_t *store)
{
  if (store == NULL) {
    return;
  }
  free(store->instr);
  free(store->order);
  free(store->hash);
  free(store->instr_orders);
  for (unsigned bank = 0; bank < OBB_BANKS; bank++) {
    free(store->count[bank]);
  }
  free(store);
}

// Bucket of an id

static const uint32_t mix_keys[OBB_BANKS][OBB_MIX_ROUNDS] = {
    {0x243F6A88u, 0x85A308D3u, 0x13198A2Eu, 0x03707344u},
    {0xA4093822u, 0x299F31D0u, 0x082EFA98u, 0xEC4E6C89u}};

static uint32_t rotate_left(uint32_t value, unsigned amount)
{
  return (value << amount) | (value >> (32u - amount));
}

static uint32_t round_function(uint32_t half)
{
  return (rotate_left(half, 1) & rotate_left(half, 8)) ^ rotate_left(half, 2);
}

unsigned obb_bucket_of(unsigned bucket_bits, unsigned bank, uint64_t id)
{
  uint32_t left = (uint32_t)(id >> 32);
  uint32_t right = (uint32_t)id;
  uint64_t mixed;
  uint64_t mask = (1ull << bucket_bits) - 1u;
  unsigned bucket = 0;

  for (unsigned round = 0; round < OBB_MIX_ROUNDS; round++) {
    uint32_t next = left ^ round_function(right) ^ mix_keys[bank & 1u][round];
    left = right;
    right = next;
  }
  mixed = ((uint64_t)left << 32) | right;

  for (unsigned shift = 0; shift < 64u; shift += bucket_bits) {
    bucket ^= (unsigned)((mixed >> shift) & mask);
  }
  return bucket;
}

// Live orders by id

static size_t hash_slot(const obb_store_t *store, uint64_t id)
{
  return (size_t)((id * HASH_MULTIPLIER) >> (64u - store->hash_bits));
}

static int32_t find_index(const obb_store_t *store, uint64_t id)
{
  int32_t index = store->hash[hash_slot(store, id)];

  while (index != NO_ORDER && store->order[index].id != id) {
    index = store->order[index].next_hash;
  }
  return index;
}

const obb_order_t *obb_order_find(const obb_store_t *store, uint64_t id)
{
  int32_t index = find_index(store, id);

  return index == NO_ORDER ? NULL : &store->order[index];
}

static obb_order_t *insert_order(obb_store_t *store, const obb_msg_t *msg, unsigned bank,
                                 unsigned bucket)
{
  int32_t index = store->free_list;
  size_t slot = hash_slot(store, msg->id);
  obb_order_t *order;

  // The bucket counts keep the live count below the pool size.
  if (index == NO_ORDER) {
    fprintf(stderr, "ERROR model: order pool exhausted\n");
    exit(2);
  }
  order = &store->order[index];
  store->free_list = order->next_hash;

  order->id = msg->id;
  order->price = msg->price;
  order->qty = msg->qty;
  order->instr = (uint16_t)msg->instr;
  order->side = (uint8_t)msg->side;
  order->bank = (uint8_t)bank;
  order->bucket = (uint16_t)bucket;

  order->next_hash = store->hash[slot];
  store->hash[slot] = index;
  order->prev_instr = NO_ORDER;
  order->next_instr = store->instr_orders[msg->instr];
  if (order->next_instr != NO_ORDER) {
    store->order[order->next_instr].prev_instr = index;
  }
  store->instr_orders[msg->instr] = index;

  store->count[bank][bucket]++;
  store->live++;
  return order;
}

static void remove_order(obb_store_t *store, int32_t index)
{
  obb_order_t *order = &store->order[index];
  int32_t *link = &store->hash[hash_slot(store, order->id)];

  while (*link != index) {
    link = &store->order[*link].next_hash;
  }
  *link = order->next_hash;

  if (order->prev_instr != NO_ORDER) {
    store->order[order->prev_instr].next_instr = order->next_instr;
  } else {
    store->instr_orders[order->instr] = order->next_instr;
  }
  if (order->next_instr != NO_ORDER) {
    store->order[order->next_instr].prev_instr = order->prev_instr;
  }

  store->count[order->bank][order->bucket]--;
  store->live--;
  order->next_hash = store->free_list;
  store->free_list = index;
}

// Views for the windows

void obb_book_view(const obb_instr_t *instr, unsigned side, obb_book_view_t *view)
{
  const obb_side_t *book = &instr->side[side & 1u];

  memset(view, 0, sizeof(*view));
  view->word[0] = (uint32_t)book->n | ((book->deep & 0x1FFFFu) << 8) |
                  ((uint32_t)instr->unbuilt << 28) | ((uint32_t)instr->marked << 29) |
                  ((uint32_t)instr->posted << 30);
  for (unsigned k = 0; k < OBB_EVENT_LEVELS && k < book->n; k++) {
    view->word[1 + 3 * k] = book->level[k].price;
    view->word[2 + 3 * k] = book->level[k].qty;
    view->word[3 + 3 * k] = book->level[k].count & 0x1FFFFu;
  }
}

void obb_order_view(const obb_order_t *order, obb_order_view_t *view)
{
  memset(view, 0, sizeof(*view));
  if (order != NULL) {
    view->info = 0x80000000u | ((uint32_t)order->bank << 16) | ((uint32_t)order->side << 12) |
                 order->instr;
    view->price = order->price;
    view->qty = order->qty;
  }
}

// Undo records

static void undo_drop(obb_undo_t *undo, const obb_order_t *order)
{
  if (undo->dropped_count == undo->dropped_capacity) {
    unsigned next = undo->dropped_capacity ? 2 * undo->dropped_capacity : 64;
    obb_order_t *moved = (obb_order_t *)realloc(undo->dropped, next * sizeof(obb_order_t));
    if (moved == NULL) {
      fprintf(stderr, "ERROR model: out of memory\n");
      exit(2);
    }
    undo->dropped = moved;
    undo->dropped_capacity = next;
  }
  undo->dropped[undo->dropped_count++] = *order;
}

void obb_undo_release(obb_undo_t *undo)
{
  free(undo->dropped);
  obb_store_free(undo->old_store);
  memset(undo, 0, sizeof(*undo));
}

const obb_instr_t *obb_undo_instr(const obb_undo_t *undo, unsigned instr)
{
  if (undo->old_store != NULL) {
    return instr < undo->old_store->instruments ? &undo->old_store->instr[instr] : NULL;
  }
  if (undo->has_instr && undo->instr == instr) {
    return &undo->instr_before;
  }
  return NULL;
}

// Returns 1 when the message changed the order, with before set to the
// order as it was, or to NULL when it was not live.
int obb_undo_order(const obb_undo_t *undo, uint64_t id, const obb_order_t **before)
{
  if (undo->old_store != NULL) {
    *before = obb_order_find(undo->old_store, id);
    return 1;
  }
  if (undo->has_order && undo->order_id == id) {
    *before = undo->order_was_live ? &undo->order_before : NULL;
    return 1;
  }
  for (unsigned index = 0; index < undo->dropped_count; index++) {
    if (undo->dropped[index].id == id) {
      *before = &undo->dropped[index];
      return 1;
    }
  }
  return 0;
}

// One message, step by step

typedef struct {
  obb_store_t *store;
  obb_instr_t *instr;
  unsigned instr_index;
  obb_events_t *events;
  unsigned first_event;
} message_t;

static void mark(message_t *message)
{
  if (!message->instr->unbuilt) {
    message->instr->marked = 1;
  }
}

// A post is tried at the end of every slot of a marked instrument that is
// not posted. The posted bit depends on when pops meet the tries, so the
// recovery states keep it, and the book's own bit stays clear.
static void end_slot(message_t *message)
{
  if (message->instr->marked) {
    obb_post_slot(message->instr_index);
  }
}

static uint32_t event_qty(uint32_t qty)
{
  return qty > OBB_EVENT_QTY_MAX ? OBB_EVENT_QTY_MAX : qty;
}

static void emit(message_t *message, unsigned opcode, unsigned side, unsigned level, uint32_t qty)
{
  obb_event_t *event;

  if (message->instr->unbuilt || message->events->count >= OBB_MESSAGE_EVENTS) {
    return;
  }
  event = &message->events->event[message->events->count++];
  event->opcode = (uint8_t)(message->instr->marked ? (unsigned)OBB_EV_RESYNC : opcode);
  event->side = (uint8_t)side;
  event->level = (uint8_t)level;
  event->qty = event_qty(qty);
  event->instr = (uint16_t)message->instr_index;
}

static int better(unsigned side, uint32_t price, uint32_t than)
{
  return side == OBB_BID ? price > than : price < than;
}

static unsigned rank_of(const obb_side_t *book, unsigned side, uint32_t price)
{
  unsigned k = 0;

  while (k < book->n && better(side, book->level[k].price, price)) {
    k++;
  }
  return k;
}

static uint32_t saturate(message_t *message, int64_t value)
{
  if (value > (int64_t)OBB_QTY_MAX || value < 0) {
    obb_count(OBB_CNT_OVERFLOW);
    mark(message);
    return value < 0 ? 0u : OBB_QTY_MAX;
  }
  return (uint32_t)value;
}

static void level_add(message_t *message, unsigned side, uint32_t price, uint32_t qty)
{
  obb_side_t *book = &message->instr->side[side];
  unsigned k = rank_of(book, side, price);

  if (k < book->n && book->level[k].price == price) {
    obb_level_t *level = &book->level[k];
    level->qty = saturate(message, (int64_t)level->qty + qty);
    level->count++;
    if (k < OBB_EVENT_LEVELS) {
      emit(message, OBB_EV_UPDATE, side, k, level->qty);
    }
    return;
  }

  if (k < book->n || (k == book->n && book->n < OBB_ROW_LEVELS && book->deep == 0)) {
    if (book->n == OBB_ROW_LEVELS) {
      book->deep += book->level[OBB_ROW_LEVELS - 1].count;
    } else {
      book->n++;
    }
    memmove(&book->level[k + 1], &book->level[k], (book->n - 1 - k) * sizeof(obb_level_t));
    book->level[k].price = price;
    book->level[k].qty = qty;
    book->level[k].count = 1;
    if (k < OBB_EVENT_LEVELS) {
      emit(message, OBB_EV_INSERT, side, k, qty);
    }
    return;
  }

  book->deep++;
}

static void level_remove(message_t *message, unsigned side, uint32_t price, uint32_t qty)
{
  obb_side_t *book = &message->instr->side[side];
  unsigned k = rank_of(book, side, price);

  if (k < book->n && book->level[k].price == price) {
    obb_level_t *level = &book->level[k];
    level->qty = saturate(message, (int64_t)level->qty - qty);
    if (level->count > 1) {
      level->count--;
      if (k < OBB_EVENT_LEVELS) {
        emit(message, OBB_EV_UPDATE, side, k, level->qty);
      }
      return;
    }
    memmove(&book->level[k], &book->level[k + 1], (book->n - 1 - k) * sizeof(obb_level_t));
    book->n--;
    memset(&book->level[book->n], 0, sizeof(obb_level_t));
    if (k < OBB_EVENT_LEVELS) {
      emit(message, OBB_EV_DELETE, side, k,
           book->n > OBB_EVENT_LEVELS - 1 ? book->level[OBB_EVENT_LEVELS - 1].qty : 0u);
    }
    return;
  }

  if (k == book->n && book->deep > 0) {
    book->deep--;
    return;
  }

  obb_count(OBB_CNT_NO_LEVEL);
  mark(message);
}

static void level_change(message_t *message, unsigned side, uint32_t price, int64_t change)
{
  obb_side_t *book = &message->instr->side[side];
  unsigned k = rank_of(book, side, price);

  if (k < book->n && book->level[k].price == price) {
    obb_level_t *level = &book->level[k];
    level->qty = saturate(message, (int64_t)level->qty + change);
    if (k < OBB_EVENT_LEVELS) {
      emit(message, OBB_EV_UPDATE, side, k, level->qty);
    }
    return;
  }

  if (k == book->n && book->deep > 0) {
    return;
  }

  obb_count(OBB_CNT_NO_LEVEL);
  mark(message);
}

// Judged after the last level operation of a message, and on each side at a
// PUBLISH. A marking here turns every event of the message, not only the
// later ones.
static void judge_exhaustion(message_t *message, unsigned side)
{
  const obb_side_t *book = &message->instr->side[side];

  if (book->deep > 0 && book->n < OBB_EVENT_LEVELS) {
    obb_count(OBB_CNT_EXHAUSTED);
    mark(message);
    if (message->instr->marked) {
      for (unsigned index = message->first_event; index < message->events->count; index++) {
        message->events->event[index].opcode = OBB_EV_RESYNC;
      }
    }
  }
}

static obb_order_t *found_order(message_t *message, uint64_t id, obb_undo_t *undo)
{
  int32_t index = find_index(message->store, id);
  obb_order_t *order;

  if (index == NO_ORDER || message->store->order[index].instr != message->instr_index) {
    return NULL;
  }
  order = &message->store->order[index];
  undo->has_order = 1;
  undo->order_id = id;
  undo->order_was_live = 1;
  undo->order_before = *order;
  return order;
}

static void apply_add(message_t *message, const obb_msg_t *msg, obb_undo_t *undo)
{
  obb_store_t *store = message->store;
  unsigned bucket[OBB_BANKS];
  unsigned count[OBB_BANKS];
  unsigned bank;

  if (find_index(store, msg->id) != NO_ORDER) {
    obb_count(OBB_CNT_DUPLICATE);
    mark(message);
    end_slot(message);
    return;
  }

  for (unsigned each = 0; each < OBB_BANKS; each++) {
    bucket[each] = obb_bucket_of(store->bucket_bits, each, msg->id);
    count[each] = store->count[each][bucket[each]];
  }
  if (count[0] >= OBB_WAYS && count[1] >= OBB_WAYS) {
    obb_count(OBB_CNT_FULL);
    mark(message);
    end_slot(message);
    return;
  }
  bank = count[1] < count[0] ? 1u : 0u;

  undo->has_order = 1;
  undo->order_id = msg->id;
  undo->order_was_live = 0;
  insert_order(store, msg, bank, bucket[bank]);
  level_add(message, msg->side, msg->price, msg->qty);
  judge_exhaustion(message, msg->side);
  end_slot(message);
}

static void apply_modify(message_t *message, const obb_msg_t *msg, obb_undo_t *undo)
{
  obb_order_t *order = found_order(message, msg->id, undo);
  unsigned side;
  uint32_t old_qty;

  if (order == NULL) {
    obb_count(OBB_CNT_NOT_FOUND);
    mark(message);
    end_slot(message);
    end_slot(message);
    return;
  }
  side = order->side;
  old_qty = order->qty;

  if (order->price == msg->price) {
    level_change(message, side, msg->price, (int64_t)msg->qty - old_qty);
    order->qty = msg->qty;
    end_slot(message);
  } else {
    level_remove(message, side, order->price, old_qty);
    end_slot(message);
    order->price = msg->price;
    order->qty = msg->qty;
    level_add(message, side, msg->price, msg->qty);
  }
  judge_exhaustion(message, side);
  end_slot(message);
}

static void apply_take(message_t *message, const obb_msg_t *msg, obb_undo_t *undo)
{
  obb_order_t *order = found_order(message, msg->id, undo);
  unsigned side;

  if (order == NULL) {
    obb_count(OBB_CNT_NOT_FOUND);
    mark(message);
    end_slot(message);
    return;
  }
  side = order->side;

  if (msg->opcode == OBB_MSG_REDUCE && msg->qty < order->qty) {
    level_change(message, side, order->price, -(int64_t)msg->qty);
    order->qty -= msg->qty;
  } else {
    if (msg->opcode == OBB_MSG_REDUCE && msg->qty > order->qty) {
      obb_count(OBB_CNT_REDUCE_OVER);
    }
    level_remove(message, side, order->price, order->qty);
    remove_order(message->store, (int32_t)(order - message->store->order));
  }
  judge_exhaustion(message, side);
  end_slot(message);
}

static void apply_clear(message_t *message, obb_undo_t *undo)
{
  obb_store_t *store = message->store;
  obb_instr_t *instr = message->instr;

  while (store->instr_orders[message->instr_index] != NO_ORDER) {
    int32_t index = store->instr_orders[message->instr_index];
    undo_drop(undo, &store->order[index]);
    remove_order(store, index);
  }
  memset(instr, 0, sizeof(*instr));
  instr->unbuilt = 1;
  obb_post_clear(message->instr_index);
}

// Each PUBLISH slot judges its own side, so a post for an exhausted ask side
// is first tried in the second slot.
static void apply_publish(message_t *message)
{
  obb_instr_t *instr = message->instr;

  instr->unbuilt = 0;
  for (unsigned side = 0; side < 2; side++) {
    const obb_side_t *book = &instr->side[side];
    for (unsigned k = 0; k < OBB_EVENT_LEVELS; k++) {
      emit(message, OBB_EV_RESYNC, side, k, k < book->n ? book->level[k].qty : 0u);
    }
    judge_exhaustion(message, side);
    end_slot(message);
  }
}

// Applies one well-formed message other than CLEAR_ALL. The events come out
// as they leave the level book: dropped for an unbuilt instrument and turned
// into resync for a marked one.
void obb_apply(obb_store_t *store, const obb_msg_t *msg, obb_events_t *events, obb_undo_t *undo)
{
  message_t message;

  message.store = store;
  message.instr = &store->instr[msg->instr];
  message.instr_index = msg->instr;
  message.events = events;
  message.first_event = events->count;

  undo->has_instr = 1;
  undo->instr = msg->instr;
  undo->instr_before = *message.instr;

  switch (msg->opcode) {
  case OBB_MSG_ADD:
    apply_add(&message, msg, undo);
    break;
  case OBB_MSG_MODIFY:
    apply_modify(&message, msg, undo);
    break;
  case OBB_MSG_REDUCE:
  case OBB_MSG_DELETE:
    apply_take(&message, msg, undo);
    break;
  case OBB_MSG_CLEAR:
    apply_clear(&message, undo);
    break;
  case OBB_MSG_PUBLISH:
    apply_publish(&message);
    break;
  default:
    break;
  }
}
