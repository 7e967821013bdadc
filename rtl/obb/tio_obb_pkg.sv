// Types, sizes and register map of the order-book builder
package tio_obb_pkg;

  // Default sizes. The top level takes the instrument and bucket counts as
  // parameters, so that a layout can run at reduced memory sizes with the
  // same logic widths.
  localparam int unsigned NUM_INSTR = 4096;
  localparam int unsigned INSTR_W = 12;
  localparam int unsigned NUM_BUCKETS = 4096;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_WAYS = 8;
  localparam int unsigned TILE_DEPTH = 256;

  // Message fields
  localparam int unsigned ORDER_ID_W = 64;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned SEQ_W = 48;
  localparam int unsigned MSG_INSTR_W = 16;
  localparam int unsigned OPCODE_W = 4;

  // Order table
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned CLEAR_LIST_DEPTH = 16;

  // Hash mix: four Feistel rounds on the id's 32-bit halves, with round
  // keys of each bank
  localparam int unsigned MIX_ROUNDS = 4;
  localparam logic [MIX_ROUNDS-1:0][31:0] MIX_KEYS_BANK0 = {
    32'h0370_7344, 32'h1319_8A2E, 32'h85A3_08D3, 32'h243F_6A88
  };
  localparam logic [MIX_ROUNDS-1:0][31:0] MIX_KEYS_BANK1 = {
    32'hEC4E_6C89, 32'h082E_FA98, 32'h299F_31D0, 32'hA409_3822
  };

  // Level book
  localparam int unsigned NUM_ROW_LEVELS = 32;
  localparam int unsigned NUM_EVENT_LEVELS = 16;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned COUNT_W = 17;
  localparam int unsigned DEEP_W = 17;
  localparam int unsigned N_W = 6;
  localparam int unsigned EVENT_QTY_W = 20;
  localparam int unsigned DELTA_W = QTY_W + 1;

  // Streams, bus and pipeline
  localparam int unsigned S_TDATA_W = 256;
  localparam int unsigned M_TDATA_W = 128;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned RECOVERY_DEPTH = 16;
  localparam int unsigned EGRESS_CREDITS = 12;
  localparam int unsigned MAINT_INTERVAL = 16;

  // Fixed offsets of the slot pipeline, in cycles after the slot leaves the
  // ingress
  localparam int unsigned OP_OFFSET = 3;
  localparam int unsigned RESULT_OFFSET = 6;

  typedef logic [INSTR_W-1:0] instr_t;
  typedef logic [ORDER_ID_W-1:0] order_id_t;
  typedef logic [NUM_BANKS-1:0][ORDER_ID_W-1:0] order_mix_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DEEP_W-1:0] deep_t;
  typedef logic [N_W-1:0] nlevels_t;
  typedef logic [EVENT_QTY_W-1:0] event_qty_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // Message opcodes, TDATA bits 3:0
  typedef enum logic [OPCODE_W-1:0] {
    MSG_ADD       = 4'd1,
    MSG_MODIFY    = 4'd2,
    MSG_REDUCE    = 4'd3,
    MSG_DELETE    = 4'd4,
    MSG_CLEAR     = 4'd5,
    MSG_PUBLISH   = 4'd6,
    MSG_CLEAR_ALL = 4'd7
  } msg_opcode_e;

  // Message, TDATA bit positions
  localparam int unsigned MSG_OPCODE_LSB = 0;
  localparam int unsigned MSG_SIDE_BIT = 4;
  localparam int unsigned MSG_INSTR_LSB = 16;
  localparam int unsigned MSG_SEQ_LSB = 32;
  localparam int unsigned MSG_ORDER_ID_LSB = 80;
  localparam int unsigned MSG_PRICE_LSB = 144;
  localparam int unsigned MSG_QTY_LSB = 176;

  // Level event, TDATA bit positions (the trigger's input format)
  localparam int unsigned EV_OPCODE_LSB = 0;
  localparam int unsigned EV_SIDE_BIT = 2;
  localparam int unsigned EV_LEVEL_LSB = 4;
  localparam int unsigned EV_QTY_LSB = 8;
  localparam int unsigned EV_INSTR_LSB = 32;
  localparam int unsigned EV_SEQ_LSB = 64;

  typedef enum logic [1:0] {
    EV_UPDATE = 2'd0,
    EV_INSERT = 2'd1,
    EV_DELETE = 2'd2,
    EV_RESYNC = 2'd3
  } event_opcode_e;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  // Slots from the ingress. A MODIFY takes a MODIFY slot and a MOVE slot, a
  // PUBLISH two PUBLISH slots (bid, then ask). CLOSE is a message slot with no
  // work: it carries a CLEAR_ALL, or a malformed message that closes a packet.
  typedef enum logic [3:0] {
    SLOT_MAINT   = 4'd0,
    SLOT_ADD     = 4'd1,
    SLOT_MODIFY  = 4'd2,
    SLOT_MOVE    = 4'd3,
    SLOT_REDUCE  = 4'd4,
    SLOT_DELETE  = 4'd5,
    SLOT_CLEAR   = 4'd6,
    SLOT_PUBLISH = 4'd7,
    SLOT_CLOSE   = 4'd8
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    logic       last;
    logic       op_last;
    side_e      side;
    instr_t     instr;
    seq_t       seq;
    order_id_t  order_id;
    order_mix_t order_mix;
    price_t     price;
    qty_t       qty;
    logic       book;
    logic       order;
  } slot_t;

  // Level operations from the order table, one for every slot
  typedef enum logic [2:0] {
    OP_MAINT   = 3'd0,
    OP_NONE    = 3'd1,
    OP_LEVEL   = 3'd2,
    OP_MARK    = 3'd3,
    OP_CLEAR   = 3'd4,
    OP_PUBLISH = 3'd5,
    OP_CLOSE   = 3'd6
  } op_kind_e;

  typedef struct packed {
    op_kind_e         kind;
    logic             last;
    logic             op_last;
    side_e            side;
    instr_t           instr;
    seq_t             seq;
    price_t           price;
    delta_t           qty_delta;
    logic signed [1:0] count_delta;
    logic             book;
  } op_t;

  // Level event as it leaves on the stream, without SEQ
  typedef struct packed {
    event_opcode_e opcode;
    side_e         side;
    level_t        level;
    event_qty_t    qty;
    instr_t        instr;
  } event_t;

  typedef logic [NUM_EVENT_LEVELS-1:0][EVENT_QTY_W-1:0] publish_qty_t;

  // Results from the level book, one for every message slot. A publish
  // result carries one side's sixteen quantities for the serializer.
  typedef struct packed {
    logic         last;
    logic         op_last;
    seq_t         seq;
    logic         event_valid;
    event_t       event_data;
    logic         turn;
    logic         publish;
    publish_qty_t publish_qty;
  } result_t;

  // Order id mix of one bank, four Feistel rounds on the id's halves. The
  // ingress runs it when it registers a slot, and the slot carries both banks'
  // results, so that the order table's first cycle starts from registers.
  function automatic logic [31:0] mix_round(input logic [31:0] value);
    return ({value[30:0], value[31]} & {value[23:0], value[31:24]}) ^ {value[29:0], value[31:30]};
  endfunction

  function automatic order_id_t mix_order_id(input int unsigned bank, input order_id_t id);
    logic [31:0] left;
    logic [31:0] right;
    logic [31:0] next_right;
    left  = id[63:32];
    right = id[31:0];
    for (int round = 0; round < MIX_ROUNDS; round++) begin
      next_right = left ^ mix_round(right) ^
          ((bank == 0) ? MIX_KEYS_BANK0[round] : MIX_KEYS_BANK1[round]);
      left = right;
      right = next_right;
    end
    return {left, right};
  endfunction

  function automatic order_mix_t mix_order_id_banks(input order_id_t id);
    order_mix_t mixed;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      mixed[bank] = mix_order_id(bank, id);
    end
    return mixed;
  endfunction

  // Order read window
  typedef struct packed {
    logic   found;
    logic   bank;
    side_e  side;
    instr_t instr;
    price_t price;
    qty_t   qty;
  } order_info_t;

  // Event counters, by index
  localparam int unsigned NUM_MSG_COUNTERS = 8;
  localparam int unsigned NUM_ORDER_COUNTERS = 4;
  localparam int unsigned NUM_LEVEL_COUNTERS = 3;  // NO_LEVEL to EXHAUSTED
  localparam int unsigned NUM_COUNTERS = 17;
  localparam int unsigned CNT_ADD = 0;
  localparam int unsigned CNT_MODIFY = 1;
  localparam int unsigned CNT_REDUCE = 2;
  localparam int unsigned CNT_DELETE = 3;
  localparam int unsigned CNT_CLEAR = 4;
  localparam int unsigned CNT_PUBLISH = 5;
  localparam int unsigned CNT_CLEAR_ALL = 6;
  localparam int unsigned CNT_MALFORMED = 7;
  localparam int unsigned CNT_DUPLICATE = 8;
  localparam int unsigned CNT_FULL = 9;
  localparam int unsigned CNT_NOT_FOUND = 10;
  localparam int unsigned CNT_REDUCE_OVER = 11;
  localparam int unsigned CNT_NO_LEVEL = 12;
  localparam int unsigned CNT_OVERFLOW = 13;
  localparam int unsigned CNT_EXHAUSTED = 14;
  localparam int unsigned CNT_RECOVERY_OVERFLOW = 15;
  localparam int unsigned CNT_EVENTS = 16;

  // Book window words, by index
  localparam int unsigned BOOK_WORDS = 1 + 3 * NUM_EVENT_LEVELS;
  localparam int unsigned BOOK_WORD_W = 6;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_RECOVERY = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_BASE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_BOOK_SEL = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_BOOK_INFO = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_BOOK_LEVEL_BASE = 16'h0140;
  localparam int unsigned BOOK_LEVEL_STRIDE = 16;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_ID_LO = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_ID_HI = 16'h0304;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_INFO = 16'h0308;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_PRICE = 16'h030C;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_QTY = 16'h0310;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4F42_4201;

endpackage
