// Reference model of the order-book builder, shared declarations

#ifndef TIO_OBB_MODEL_H
#define TIO_OBB_MODEL_H

#include <stdint.h>

// The testbench builds may compile this code as C++.
#ifdef __cplusplus
extern "C" {
#endif

// Sizes
#define OBB_MAX_INSTRUMENTS 4096u
#define OBB_MIN_SIZE 256u
#define OBB_MAX_BUCKETS 4096u
#define OBB_BANKS 2u
#define OBB_WAYS 8u
#define OBB_ROW_LEVELS 32u
#define OBB_EVENT_LEVELS 16u
#define OBB_RECOVERY_DEPTH 16u
#define OBB_MIX_ROUNDS 4u
#define OBB_QTY_MAX 0xFFFFFFFFu
#define OBB_EVENT_QTY_MAX 0xFFFFFu
#define OBB_BOOK_WORDS (1u + 3u * OBB_EVENT_LEVELS)
#define OBB_PUBLISH_EVENTS (2u * OBB_EVENT_LEVELS)
#define OBB_MESSAGE_EVENTS OBB_PUBLISH_EVENTS

// Message opcodes
enum {
  OBB_MSG_ADD = 1,
  OBB_MSG_MODIFY = 2,
  OBB_MSG_REDUCE = 3,
  OBB_MSG_DELETE = 4,
  OBB_MSG_CLEAR = 5,
  OBB_MSG_PUBLISH = 6,
  OBB_MSG_CLEAR_ALL = 7
};

// Event opcodes
enum { OBB_EV_UPDATE = 0, OBB_EV_INSERT = 1, OBB_EV_DELETE = 2, OBB_EV_RESYNC = 3 };

enum { OBB_BID = 0, OBB_ASK = 1 };

// Counters, by index
enum {
  OBB_CNT_ADD = 0,
  OBB_CNT_MODIFY = 1,
  OBB_CNT_REDUCE = 2,
  OBB_CNT_DELETE = 3,
  OBB_CNT_CLEAR = 4,
  OBB_CNT_PUBLISH = 5,
  OBB_CNT_CLEAR_ALL = 6,
  OBB_CNT_MALFORMED = 7,
  OBB_CNT_DUPLICATE = 8,
  OBB_CNT_FULL = 9,
  OBB_CNT_NOT_FOUND = 10,
  OBB_CNT_REDUCE_OVER = 11,
  OBB_CNT_NO_LEVEL = 12,
  OBB_CNT_OVERFLOW = 13,
  OBB_CNT_EXHAUSTED = 14,
  OBB_CNT_RECOVERY_OVERFLOW = 15,
  OBB_CNT_EVENTS = 16,
  OBB_NUM_COUNTERS = 17
};

// Register map, byte addresses
#define OBB_REG_ID 0x000u
#define OBB_REG_STATUS 0x004u
#define OBB_REG_CTRL 0x008u
#define OBB_REG_RECOVERY 0x00Cu
#define OBB_REG_COUNT_BASE 0x040u
#define OBB_REG_BOOK_SEL 0x100u
#define OBB_REG_BOOK_INFO 0x104u
#define OBB_REG_BOOK_LEVEL_BASE 0x140u
#define OBB_BOOK_LEVEL_STRIDE 16u
#define OBB_REG_ORDER_ID_LO 0x300u
#define OBB_REG_ORDER_ID_HI 0x304u
#define OBB_REG_ORDER_INFO 0x308u
#define OBB_REG_ORDER_PRICE 0x30Cu
#define OBB_REG_ORDER_QTY 0x310u
#define OBB_ID_VALUE 0x4F424201u

// Book state
typedef struct {
  uint32_t price;
  uint32_t qty;
  uint32_t count;
} obb_level_t;

typedef struct {
  obb_level_t level[OBB_ROW_LEVELS];
  unsigned n;
  uint32_t deep;
} obb_side_t;

typedef struct {
  obb_side_t side[2];
  uint8_t unbuilt;
  uint8_t marked;
  uint8_t posted;
} obb_instr_t;

typedef struct {
  uint64_t id;
  uint32_t price;
  uint32_t qty;
  uint16_t instr;
  uint8_t side;
  uint8_t bank;
  uint16_t bucket;
  int32_t next_hash;
  int32_t prev_instr;
  int32_t next_instr;
} obb_order_t;

typedef struct {
  unsigned instruments;
  unsigned buckets;
  unsigned bucket_bits;
  unsigned capacity;
  unsigned hash_bits;
  unsigned live;
  int32_t free_list;
  obb_instr_t *instr;
  obb_order_t *order;
  int32_t *hash;
  int32_t *instr_orders;
  uint16_t *count[OBB_BANKS];
} obb_store_t;

typedef struct {
  unsigned opcode;
  unsigned side;
  unsigned instr;
  unsigned last;
  uint64_t seq;
  uint64_t id;
  uint32_t price;
  uint32_t qty;
} obb_msg_t;

typedef struct {
  uint8_t opcode;
  uint8_t side;
  uint8_t level;
  uint32_t qty;
  uint16_t instr;
} obb_event_t;

typedef struct {
  unsigned count;
  obb_event_t event[OBB_MESSAGE_EVENTS];
} obb_events_t;

// What a message changed, so that the state before it can be rebuilt for
// a window copy that may miss it
typedef struct {
  int has_instr;
  unsigned instr;
  obb_instr_t instr_before;
  int has_order;
  uint64_t order_id;
  int order_was_live;
  obb_order_t order_before;
  obb_order_t *dropped;
  unsigned dropped_count;
  unsigned dropped_capacity;
  obb_store_t *old_store;
} obb_undo_t;

// Window words, in the order of the register map: 0 BOOK_INFO, then price,
// quantity and count of each level
typedef struct {
  uint32_t word[OBB_BOOK_WORDS];
} obb_book_view_t;

typedef struct {
  uint32_t info;
  uint32_t price;
  uint32_t qty;
} obb_order_view_t;

// Reporting
void tio_obb_model_fail(uint64_t cycle, const char *format, ...)
    __attribute__((format(printf, 2, 3)));
void tio_obb_model_count_check(void);

// Called by the book for every counted event, every slot of a marked
// instrument and every CLEAR
void obb_count(unsigned counter);
void obb_post_slot(unsigned instr);
void obb_post_clear(unsigned instr);

// Order table and level book
obb_store_t *obb_store_new(unsigned instruments, unsigned buckets);
void obb_store_free(obb_store_t *store);
unsigned obb_bucket_of(unsigned bucket_bits, unsigned bank, uint64_t id);
const obb_order_t *obb_order_find(const obb_store_t *store, uint64_t id);
void obb_apply(obb_store_t *store, const obb_msg_t *msg, obb_events_t *events,
               obb_undo_t *undo);
void obb_undo_release(obb_undo_t *undo);
void obb_book_view(const obb_instr_t *instr, unsigned side, obb_book_view_t *view);
void obb_order_view(const obb_order_t *order, obb_order_view_t *view);
const obb_instr_t *obb_undo_instr(const obb_undo_t *undo, unsigned instr);
int obb_undo_order(const obb_undo_t *undo, uint64_t id, const obb_order_t **before);

// DPI-C entry points
void tio_obb_model_reset(uint64_t cycle, uint32_t instruments, uint32_t buckets);
void tio_obb_model_message(uint64_t cycle, uint32_t w7, uint32_t w6, uint32_t w5, uint32_t w4,
                           uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0, uint32_t last);
void tio_obb_model_apb_setup(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata);
void tio_obb_model_apb(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata,
                       uint32_t rdata, uint32_t slverr);
void tio_obb_model_beat(uint64_t cycle, uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0,
                        uint32_t last);
void tio_obb_model_irq(uint64_t cycle, uint32_t irq);
void tio_obb_model_final(uint64_t cycle, uint32_t drained);
uint32_t tio_obb_model_errors(void);
uint32_t tio_obb_model_checks(void);
uint32_t tio_obb_model_events_owed(void);

// Stimulus helpers
uint32_t tio_obb_model_live_orders(void);
uint32_t tio_obb_model_bucket(uint32_t bank, uint64_t order_id);
uint32_t tio_obb_model_bucket_count(uint32_t bank, uint32_t bucket);
uint32_t tio_obb_model_recovery_level(void);
uint32_t tio_obb_model_recovery_meets(void);
uint32_t tio_obb_model_recovery_states(void);

#ifdef __cplusplus
}
#endif

#endif
