package tio_pkg;

  // Sizes
  localparam int unsigned NUM_INSTR = 4096;
  localparam int unsigned INSTR_W = 12;
  localparam int unsigned NUM_SLOTS = 512;
  localparam int unsigned SLOT_W = 9;
  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned NUM_LEVELS = 16;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned QTY_W = 20;
  localparam int unsigned SEQ_W = 48;
  localparam int unsigned MASK_W = 32;
  localparam int unsigned NUM_CORES = 8;
  localparam int unsigned CORE_W = 3;

  // Map
  localparam int unsigned NUM_KSETS = 8;
  localparam int unsigned KSET_W = 3;
  // Forward map entry: valid, fresh, slot, kernel set
  localparam int unsigned MAP_ENTRY_W = 2 + SLOT_W + KSET_W;
  localparam int unsigned MAP_ENTRIES_PER_WORD = 4;
  localparam int unsigned MAP_WORD_W = MAP_ENTRIES_PER_WORD * MAP_ENTRY_W;
  localparam int unsigned MAP_WORDS = NUM_INSTR / MAP_ENTRIES_PER_WORD;

  // Depth kernel
  localparam int unsigned NUM_TAPS = 5;
  localparam int unsigned NUM_OUTPUTS = 5;
  localparam int unsigned KERNEL_LEVELS = NUM_TAPS + NUM_OUTPUTS - 1;
  localparam int unsigned WEIGHT_W = 12;
  localparam int unsigned NUM_PRESUMS = 14;
  localparam int unsigned PRESUM_W = 14;
  localparam int unsigned PREADD_W = 24;
  localparam int unsigned DIFF_W = 32;
  localparam int unsigned J_W = 3;
  localparam int unsigned KERNEL_LATENCY = 6;

  // Queues and egress
  localparam int unsigned DIRTY_DEPTH = 64;
  localparam int unsigned OPRING_DEPTH = 160;
  localparam int unsigned DESC_DEPTH = 160;
  localparam int unsigned OPRING_PTR_W = 8;
  localparam int unsigned RING_DEPTH = 32;
  localparam int unsigned NUM_PRIOS = 4;
  localparam int unsigned PRIO_W = 2;
  localparam int unsigned AGE_STEP = 64;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned OUT_FIFO_DEPTH = 4;

  // Ingress stops accepting while the operand ring or descriptor queue has this
  // many free entries or fewer, which covers every event already in flight
  // between the stream port and the coalescer plus one for a batch split.
  localparam int unsigned INGRESS_HEADROOM = 8;

  // Remap markers that the queue manager's bank holds, and the drain's
  // credits for them
  localparam int unsigned MARK_BANK_DEPTH = 2;

  // A marker that has waited MARK_GAP_WAIT cycles in the bank asks the drain
  // for a gap of MARK_GAP_CYCLES cycles in the job stream. The gap reaches the
  // queue manager MARK_GAP_DELAY cycles after the request: one cycle for the
  // drain's input register and the job's path through the kernel and matcher.
  localparam int unsigned MARK_GAP_WAIT = 16;
  localparam int unsigned MARK_GAP_CYCLES = 3;
  localparam int unsigned MARK_GAP_DELAY = KERNEL_LATENCY + 2;

  // Event counters of the register unit, by index
  localparam int unsigned NUM_COUNTERS = 2 + 2 * NUM_CORES;
  localparam int unsigned COUNTER_UNMAPPED = 0;
  localparam int unsigned COUNTER_SPLITS = 1;
  localparam int unsigned COUNTER_DROPS = 2;
  localparam int unsigned COUNTER_CONFLATIONS = COUNTER_DROPS + NUM_CORES;

  // Streams and bus
  localparam int unsigned TDATA_W = 128;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Reset sweep over every 512-row memory
  localparam int unsigned INIT_ROWS = 512;
  localparam int unsigned INIT_ADDR_W = 9;

  typedef logic [INSTR_W-1:0] instr_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [KSET_W-1:0] kset_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [MASK_W-1:0] mask_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [J_W-1:0] jsel_t;
  typedef logic [PRIO_W-1:0] prio_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DIFF_W-1:0] threshold_t;
  typedef logic [NUM_CORES-1:0] cores_t;

  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_INSERT = 2'd1,
    OP_DELETE = 2'd2,
    OP_RESYNC = 2'd3
  } opcode_e;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  // Ingress event, TDATA bit positions
  localparam int unsigned EV_OPCODE_LSB = 0;
  localparam int unsigned EV_SIDE_BIT = 2;
  localparam int unsigned EV_LEVEL_LSB = 4;
  localparam int unsigned EV_QTY_LSB = 8;
  localparam int unsigned EV_INSTR_LSB = 32;
  localparam int unsigned EV_SEQ_LSB = 64;

  // Delivery beat, TDATA bit positions
  localparam int unsigned BEAT_MASK_LSB = 0;
  localparam int unsigned BEAT_D_LSB = 32;
  localparam int unsigned BEAT_SEQ_LSB = 64;
  localparam int unsigned BEAT_INSTR_LSB = 112;
  localparam int unsigned BEAT_CONFLATED_BIT = 124;
  localparam int unsigned BEAT_RESYNC_BIT = 125;

  typedef logic [KERNEL_LEVELS-1:0][QTY_W-1:0] side_levels_t;
  typedef logic [NUM_TAPS-1:0][WEIGHT_W-1:0] weights_t;
  typedef logic [NUM_OUTPUTS-1:0][DIFF_W-1:0] diffs_t;

  typedef struct packed {
    logic map;
    instr_t instr;
    slot_t slot;
    kset_t kset;
  } map_call_t;

  // Remap markers, applied in stream order ahead of the event they ride on
  typedef struct packed {
    logic enter_valid;
    slot_t enter_slot;
    logic leave_valid;
    slot_t leave_slot;
  } marker_t;

  // Mapped event from the ingress. A beat with mapped clear carries no book
  // change: it only closes a batch (last), carries markers, or both.
  typedef struct packed {
    logic mapped;
    logic last;
    logic fresh;
    opcode_e opcode;
    side_e side;
    level_t level;
    qty_t qty;
    instr_t instr;
    slot_t slot;
    kset_t kset;
    seq_t seq;
    marker_t marker;
  } event_t;

  // Event after the shadow: post-event levels 0..8 of both sides and the
  // slot's batch masks after the event (bid in bits 15:0, ask in bits 31:16)
  typedef struct packed {
    event_t ev;
    side_levels_t bid;
    side_levels_t ask;
    mask_t mask;
  } upd_t;

  // Slot job header, presented KERNEL_LATENCY cycles after the job's levels
  typedef struct packed {
    slot_t slot;
    instr_t instr;
    seq_t seq;
    mask_t mask;
  } job_hdr_t;

  // Matched job for the queue manager
  typedef struct packed {
    job_hdr_t hdr;
    diffs_t diffs;
  } job_t;

  // Delivery record, as granted
  typedef struct packed {
    core_t core;
    instr_t instr;
    seq_t seq;
    mask_t mask;
    diff_t d;
    logic conflated;
    logic resync;
  } record_t;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_UNMAPPED = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_SPLITS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_CMD = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_KW01 = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_KW23 = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_KW4 = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_KCMD = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] KSET_BASE = 16'h0100;
  localparam int unsigned KSET_STRIDE = 16;
  localparam logic [APB_ADDR_W-1:0] CORE_BASE = 16'h0200;
  localparam int unsigned CORE_STRIDE = 32;
  localparam logic [APB_ADDR_W-1:0] CORE_INTEREST = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] CORE_CFG = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] CORE_THRESHOLD = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] CORE_CREDIT = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] CORE_DROPS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] CORE_CONFLATIONS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] SUB_BASE = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] RMAP_BASE = 16'h1000;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5449_4f01;

endpackage
