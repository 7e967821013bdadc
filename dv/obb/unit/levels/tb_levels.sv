// Unit testbench of the level book against a behavioural reference book

module tb_levels;
  timeunit 1ps; timeprecision 1ps;

  import tio_obb_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned INSTRUMENTS = NUM_INSTR;
  localparam int unsigned INIT_DEPTH = 2 * NUM_INSTR;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);
  localparam int unsigned RESULT_DELAY = RESULT_OFFSET - OP_OFFSET;
  localparam int unsigned DEFAULT_MESSAGES = 30000;
  localparam int unsigned BOOK_WORD_COUNT = 1 << BOOK_WORD_W;
  localparam int unsigned SIDES = 2;
  localparam longint unsigned QTY_MAX = 64'hFFFF_FFFF;
  localparam longint unsigned EVENT_QTY_MAX = (64'd1 << EVENT_QTY_W) - 1;
  localparam int unsigned ROW_LEVELS = NUM_ROW_LEVELS;
  localparam int unsigned VISIBLE_LEVELS = NUM_EVENT_LEVELS;
  localparam int unsigned PHASE_MESSAGES = 1500;
  localparam int unsigned SWEEP_EVERY = 12000;
  localparam int unsigned RESET_LENGTH = 3;

  // Instruments of the directed cases, and the busy ones of random traffic
  localparam int unsigned TABLE_INSTR = 100;
  localparam int unsigned FULL_INSTR = 101;
  localparam int unsigned AVOID_INSTR = 102;
  localparam int unsigned REACH_INSTR = 103;
  localparam int unsigned UNBUILT_INSTR = 104;
  localparam int unsigned PUBLISH_INSTR = 105;
  localparam int unsigned LIMITS_INSTR = 109;
  localparam int unsigned RECOVERY_FIRST = 110;
  localparam int unsigned RECOVERY_COUNT = 20;
  localparam int unsigned NUM_BUSY = 5;
  localparam int unsigned BUSY_INSTR[NUM_BUSY] = '{0, 1023, 1024, 2049, 4095};
  localparam int unsigned NUM_CLEAN = 3;

  typedef enum int {
    STIM_ADD,
    STIM_MODIFY,
    STIM_REDUCE,
    STIM_DELETE,
    STIM_FAIL,
    STIM_MODIFY_FAIL,
    STIM_CLEAR,
    STIM_PUBLISH,
    STIM_CLOSE,
    STIM_RAW,
    STIM_BOOK,
    STIM_MAINT,
    STIM_IDLE,
    STIM_ROOM
  } stim_kind_e;

  typedef enum int {
    ROOM_RANDOM,
    ROOM_LOW,
    ROOM_HIGH
  } room_mode_e;

  typedef enum int {
    PHASE_FILL,
    PHASE_MIXED,
    PHASE_DRAIN
  } phase_e;

  // One message or testbench action
  typedef struct {
    stim_kind_e      kind;
    int              id;
    int              instr;
    side_e           side;
    int unsigned     price;
    longint unsigned qty;
    longint          delta;
    int              count_delta;
    int              value;
  } stim_t;

  typedef struct {
    int              instr;
    side_e           side;
    int unsigned     price;
    longint unsigned qty;
  } order_t;

  typedef struct {
    op_t             op;
    longint unsigned cycle;
  } flight_t;

  typedef struct {
    int unsigned     price;
    longint unsigned qty;
    int unsigned     count;
  } ref_level_t;

  typedef struct {
    bit                            res_valid;
    result_t                       res;
    bit                            post_try;
    instr_t                        post_instr;
    logic [NUM_LEVEL_COUNTERS-1:0] count;
    bit                            book_done;
  } expect_t;

  // Cases that a pass needs, with their minimum counts
  typedef enum int {
    COV_ADD_UPDATE,
    COV_INSERT,
    COV_INSERT_FULL,
    COV_APPEND,
    COV_DEEP_ADD,
    COV_REMOVE_UPDATE,
    COV_DELETE,
    COV_DELETE_REFILL,
    COV_DEEP_REMOVE,
    COV_CHANGE,
    COV_DEEP_CHANGE,
    COV_NO_LEVEL,
    COV_OVERFLOW_HIGH,
    COV_OVERFLOW_LOW,
    COV_HIDDEN,
    COV_EVENT_SATURATED,
    COV_EXHAUSTED,
    COV_EXHAUST_AVOIDED,
    COV_EXHAUST_TURN,
    COV_EXHAUST_NO_TURN,
    COV_PUBLISH_EXHAUSTED,
    COV_RESYNC,
    COV_UNBUILT_DROP,
    COV_MARK_OP,
    COV_CLEAR,
    COV_PUBLISH,
    COV_BOOK_COPY,
    COV_BOOK_FULL,
    COV_POST,
    COV_RECOVERY_OVERFLOW,
    COV_SAME_ROW,
    COV_SAME_HEADER,
    COV_MODIFY_SAME_ROW,
    COV_FORWARD_READ,
    COV_PRICE_LIMIT,
    COV_SWEEP,
    COV_RESET,
    COV_BOOK_READ,
    NUM_COV
  } cov_e;

  localparam int unsigned COV_MIN[NUM_COV] = '{
      200,  // add to a level
      100,  // insert
      20,  // insert into a full row
      50,  // append
      50,  // deep add
      100,  // remove, count stays
      100,  // delete
      30,  // delete with a level moving up into level 15
      20,  // deep remove
      100,  // change
      2,  // change with deep orders only
      10,  // no level
      5,  // held at the top
      5,  // held at zero
      100,  // change below level 15
      50,  // event quantity saturated
      10,  // exhausted
      1,  // exhaustion avoided within one MODIFY
      5,  // exhaustion reached within one MODIFY
      1,  // exhaustion reached within one MODIFY whose first slot left no event
      4,  // PUBLISH slots of an exhausted side
      100,  // events turned into resync
      50,  // events of unbuilt instruments dropped
      20,  // OP_MARK
      5,  // CLEAR
      20,  // PUBLISH slots
      50,  // book copies
      5,  // book copies of a full side
      20,  // posts
      10,  // post tries without room
      500,  // consecutive operations on one row
      500,  // consecutive operations on one header
      100,  // both operations of a MODIFY on one row
      20,  // a publish or book copy of the row written by the operation before
      8,  // level operations at price 0 or 2^32 - 1
      2,  // memory sweeps
      1,  // resets in traffic
      5000  // book window reads
  };

  // DUT ports
  logic                                     clk;
  logic                                     rst_n;
  logic                                     op_valid;
  op_t                                      op;
  logic                                     init_valid;
  logic            [       INIT_ADDR_W-1:0] init_addr;
  logic                                     res_valid;
  result_t                                  res;
  logic                                     book_done;
  logic            [       BOOK_WORD_W-1:0] book_word;
  logic            [        APB_DATA_W-1:0] book_rdata;
  logic                                     post_try;
  instr_t                                   post_instr;
  logic                                     post_room;
  logic            [NUM_LEVEL_COUNTERS-1:0] count;

  // Reference book
  ref_level_t                               ref_rows            [    INSTRUMENTS] [SIDES] [$];
  int unsigned                              ref_deep            [    INSTRUMENTS] [SIDES];
  bit                                       ref_unbuilt         [    INSTRUMENTS];
  bit                                       ref_marked          [    INSTRUMENTS];
  bit                                       ref_posted          [    INSTRUMENTS];
  bit                                       ref_message_level;
  bit                                       ref_first_exhausted;
  bit                                       ref_first_event;
  bit                                       ref_first_level;
  logic            [        APB_DATA_W-1:0] ref_copy            [BOOK_WORD_COUNT];

  // Stimulus state
  stim_t                                    directed            [              $];
  op_t                                      op_queue            [              $];
  flight_t                                  flights             [              $];
  order_t                                   orders              [int];
  int                                       live_ids            [              $];
  int                                       next_id;
  int unsigned                              idle_slots;
  bit                                       sweep_wait;
  int unsigned                              sweep_left;
  int unsigned                              reset_left;
  room_mode_e                               room_mode;
  int unsigned                              room_phase_left;
  bit                                       room_phase_high;
  phase_e                                   phase;
  int unsigned                              phase_left;
  bit                                       slot_phase;
  bit                                       last_op_valid;
  op_t                                      last_op;
  longint unsigned                          last_op_cycle;
  int unsigned                              messages;
  int unsigned                              messages_sent;
  int unsigned                              next_sweep;
  bit                                       reset_done;
  bit                                       finished;
  int unsigned                              seed;
  longint unsigned                          cycle;

  // Results
  int unsigned                              errors;
  int unsigned                              ops_checked;
  int unsigned                              events_checked;
  int unsigned                              cov                 [        NUM_COV];

  tio_obb_levels #(
      .INSTRUMENTS(INSTRUMENTS),
      .INIT_DEPTH (INIT_DEPTH)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_op_valid  (op_valid),
      .i_op        (op),
      .i_init_valid(init_valid),
      .i_init_addr (init_addr),
      .o_res_valid (res_valid),
      .o_res       (res),
      .o_book_done (book_done),
      .i_book_word (book_word),
      .o_book_rdata(book_rdata),
      .o_post_try  (post_try),
      .o_post_instr(post_instr),
      .i_post_room (post_room),
      .o_count     (count)
  );

  initial begin
    clk = 1'b0;
    forever #CLK_HALF_PERIOD clk = ~clk;
  end

  function automatic void error(input string text);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic int unsigned urange(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic longint unsigned qty_sat(input longint signed value, inout bit held);
    if (value > longint'(QTY_MAX)) begin
      held = 1'b1;
      return QTY_MAX;
    end
    if (value < 0) begin
      held = 1'b1;
      return 0;
    end
    return longint'(value);
  endfunction

  function automatic event_qty_t to_event_qty(input longint unsigned qty);
    if (qty > EVENT_QTY_MAX) begin
      cov[COV_EVENT_SATURATED]++;
      return event_qty_t'(EVENT_QTY_MAX);
    end
    return event_qty_t'(qty);
  endfunction

  // Price of the i-th best level of a side around a base price
  function automatic int unsigned side_price(input side_e side, input int unsigned base,
                                             input int unsigned i);
    return (side == SIDE_BID) ? base - i : base + i;
  endfunction

  // ---------------------------------------------------------------------
  // Reference book

  function automatic bit ref_better(input side_e side, input int unsigned stored,
                                    input int unsigned price);
    return (side == SIDE_BID) ? stored > price : stored < price;
  endfunction

  function automatic bit ref_exhausted(input int instr, input side_e side);
    return ref_deep[instr][side] > 0 && ref_rows[instr][side].size() < VISIBLE_LEVELS;
  endfunction

  function automatic void ref_clear_instr(input int instr);
    for (int side = 0; side < SIDES; side++) begin
      ref_rows[instr][side].delete();
      ref_deep[instr][side] = 0;
    end
    ref_unbuilt[instr] = 1'b1;
    ref_marked[instr]  = 1'b0;
    ref_posted[instr]  = 1'b0;
  endfunction

  function automatic void ref_reset_all();
    for (int instr = 0; instr < INSTRUMENTS; instr++) begin
      ref_clear_instr(instr);
    end
  endfunction

  function automatic void ref_snapshot(input int instr, input side_e side);
    int size;
    size = ref_rows[instr][side].size();
    foreach (ref_copy[w]) begin
      ref_copy[w] = '0;
    end
    ref_copy[0] = APB_DATA_W'(size) | (APB_DATA_W'(ref_deep[instr][side]) << 8)
        | (APB_DATA_W'(ref_unbuilt[instr]) << 28) | (APB_DATA_W'(ref_marked[instr]) << 29)
        | (APB_DATA_W'(ref_posted[instr]) << 30);
    for (int k = 0; k < VISIBLE_LEVELS && k < size; k++) begin
      ref_copy[1+3*k] = ref_rows[instr][side][k].price;
      ref_copy[2+3*k] = APB_DATA_W'(ref_rows[instr][side][k].qty);
      ref_copy[3+3*k] = ref_rows[instr][side][k].count;
    end
    cov[COV_BOOK_COPY]++;
    if (size == ROW_LEVELS) begin
      cov[COV_BOOK_FULL]++;
    end
  endfunction

  // One level operation, as the level table of the specification gives it
  function automatic void ref_level_op(input op_t level_op, output bit made_event,
                                       output event_opcode_e opcode, output int unsigned rank,
                                       output longint unsigned event_qty, output bit no_level,
                                       output bit held);
    int              instr;
    side_e           side;
    int              size;
    bit              exists;
    longint signed   delta;
    longint unsigned qty;
    ref_level_t      level;

    instr = int'(level_op.instr);
    side  = level_op.side;
    size  = ref_rows[instr][side].size();
    if (level_op.price == '0 || level_op.price == '1) begin
      cov[COV_PRICE_LIMIT]++;
    end
    delta = longint'(level_op.qty_delta);
    made_event = 1'b0;
    opcode = EV_UPDATE;
    event_qty = 0;
    no_level = 1'b0;
    held = 1'b0;

    rank = 0;
    for (int i = 0; i < size; i++) begin
      if (ref_better(side, ref_rows[instr][side][i].price, level_op.price)) begin
        rank++;
      end
    end
    exists = rank < size && ref_rows[instr][side][rank].price == level_op.price;

    if (level_op.count_delta == 2'sd1) begin
      if (exists) begin
        qty = qty_sat(longint'(ref_rows[instr][side][rank].qty) + delta, held);
        ref_rows[instr][side][rank].qty = qty;
        ref_rows[instr][side][rank].count++;
        made_event = 1'b1;
        opcode = EV_UPDATE;
        event_qty = qty;
        cov[COV_ADD_UPDATE]++;
      end else if (rank < size) begin
        level = '{price: level_op.price, qty: longint'(delta), count: 1};
        ref_rows[instr][side].insert(rank, level);
        if (ref_rows[instr][side].size() > ROW_LEVELS) begin
          ref_deep[instr][side] += ref_rows[instr][side][ROW_LEVELS].count;
          ref_rows[instr][side].delete(ROW_LEVELS);
          cov[COV_INSERT_FULL]++;
        end else begin
          cov[COV_INSERT]++;
        end
        made_event = 1'b1;
        opcode = EV_INSERT;
        event_qty = longint'(delta);
      end else if (size < ROW_LEVELS && ref_deep[instr][side] == 0) begin
        level = '{price: level_op.price, qty: longint'(delta), count: 1};
        ref_rows[instr][side].push_back(level);
        made_event = 1'b1;
        opcode = EV_INSERT;
        event_qty = longint'(delta);
        cov[COV_APPEND]++;
      end else begin
        ref_deep[instr][side]++;
        cov[COV_DEEP_ADD]++;
      end
    end else if (level_op.count_delta == -2'sd1) begin
      if (exists) begin
        qty = qty_sat(longint'(ref_rows[instr][side][rank].qty) + delta, held);
        ref_rows[instr][side][rank].qty = qty;
        ref_rows[instr][side][rank].count--;
        made_event = 1'b1;
        if (ref_rows[instr][side][rank].count == 0) begin
          ref_rows[instr][side].delete(rank);
          opcode = EV_DELETE;
          if (ref_rows[instr][side].size() > VISIBLE_LEVELS - 1) begin
            event_qty = ref_rows[instr][side][VISIBLE_LEVELS-1].qty;
            if (rank < VISIBLE_LEVELS) begin
              cov[COV_DELETE_REFILL]++;
            end
          end
          cov[COV_DELETE]++;
        end else begin
          opcode = EV_UPDATE;
          event_qty = qty;
          cov[COV_REMOVE_UPDATE]++;
        end
      end else if (rank == size && ref_deep[instr][side] > 0) begin
        ref_deep[instr][side]--;
        cov[COV_DEEP_REMOVE]++;
      end else begin
        no_level = 1'b1;
      end
    end else begin
      if (exists) begin
        qty = qty_sat(longint'(ref_rows[instr][side][rank].qty) + delta, held);
        ref_rows[instr][side][rank].qty = qty;
        made_event = 1'b1;
        opcode = EV_UPDATE;
        event_qty = qty;
        cov[COV_CHANGE]++;
      end else if (rank == size && ref_deep[instr][side] > 0) begin
        cov[COV_DEEP_CHANGE]++;
      end else begin
        no_level = 1'b1;
      end
    end

    if (no_level) begin
      cov[COV_NO_LEVEL]++;
    end
    if (held) begin
      if (delta > 0) begin
        cov[COV_OVERFLOW_HIGH]++;
      end else begin
        cov[COV_OVERFLOW_LOW]++;
      end
    end
    if (made_event && rank >= VISIBLE_LEVELS) begin
      made_event = 1'b0;
      cov[COV_HIDDEN]++;
    end
  endfunction

  // Everything that one operation makes at the outputs, RESULT_DELAY cycles
  // after it, and its effect on the reference book
  function automatic void ref_process(input op_t ref_op, input bit room, output expect_t e);
    int              instr;
    side_e           side;
    bit              made_event;
    event_opcode_e   opcode;
    int unsigned     rank;
    longint unsigned event_qty;
    bit              no_level;
    bit              held;
    bit              exhausted;
    bit              mark;
    bit              post_kind;
    bit              turn;

    instr = int'(ref_op.instr);
    side = ref_op.side;
    e = '{default: '0};
    e.res_valid = ref_op.kind != OP_MAINT;
    e.res.last = ref_op.last;
    e.res.op_last = ref_op.op_last;
    e.res.seq = ref_op.seq;
    made_event = 1'b0;
    no_level = 1'b0;
    held = 1'b0;
    exhausted = 1'b0;
    turn = 1'b0;
    mark = 1'b0;
    opcode = EV_UPDATE;
    rank = 0;
    event_qty = 0;

    case (ref_op.kind)
      OP_MAINT: begin
        if (ref_op.book) begin
          ref_snapshot(instr, side);
          e.book_done = 1'b1;
        end
      end
      OP_CLEAR: begin
        ref_clear_instr(instr);
        cov[COV_CLEAR]++;
      end
      OP_PUBLISH: begin
        ref_unbuilt[instr] = 1'b0;
        if (ref_exhausted(instr, side)) begin
          exhausted = 1'b1;
          mark = 1'b1;
          cov[COV_PUBLISH_EXHAUSTED]++;
        end
        e.res.publish = 1'b1;
        e.res.event_data.instr = ref_op.instr;
        e.res.event_data.side = side;
        for (int k = 0; k < VISIBLE_LEVELS && k < ref_rows[instr][side].size(); k++) begin
          e.res.publish_qty[k] = to_event_qty(ref_rows[instr][side][k].qty);
        end
        cov[COV_PUBLISH]++;
      end
      OP_MARK: begin
        mark = 1'b1;
        cov[COV_MARK_OP]++;
      end
      OP_LEVEL: begin
        ref_level_op(ref_op, made_event, opcode, rank, event_qty, no_level, held);
        mark = no_level || held;
      end
      default: begin
      end
    endcase

    // Exhaustion, once per message that made a level operation
    if (ref_op.kind != OP_MAINT) begin
      if (ref_op.kind == OP_LEVEL && !ref_op.op_last) begin
        ref_first_exhausted = ref_exhausted(instr, side);
        ref_first_event = made_event && !ref_unbuilt[instr];
        ref_first_level = 1'b1;
      end
      if (ref_op.kind == OP_LEVEL) begin
        ref_message_level = 1'b1;
      end
      if (ref_op.op_last) begin
        if (ref_message_level && ref_exhausted(instr, side)) begin
          exhausted = 1'b1;
          mark = 1'b1;
          cov[COV_EXHAUSTED]++;
          turn = ref_first_event;
          if (ref_first_event) begin
            cov[COV_EXHAUST_TURN]++;
          end else if (ref_first_level) begin
            cov[COV_EXHAUST_NO_TURN]++;
          end
        end else if (ref_message_level && ref_first_exhausted) begin
          cov[COV_EXHAUST_AVOIDED]++;
        end
        ref_message_level = 1'b0;
        ref_first_exhausted = 1'b0;
        ref_first_event = 1'b0;
        ref_first_level = 1'b0;
      end
    end

    if (mark && !ref_unbuilt[instr]) begin
      ref_marked[instr] = 1'b1;
    end

    if (made_event) begin
      if (ref_unbuilt[instr]) begin
        cov[COV_UNBUILT_DROP]++;
      end else begin
        e.res.event_valid = 1'b1;
        e.res.event_data.opcode = ref_marked[instr] ? EV_RESYNC : opcode;
        e.res.event_data.side = side;
        e.res.event_data.level = level_t'(rank);
        e.res.event_data.qty = to_event_qty(event_qty);
        e.res.event_data.instr = ref_op.instr;
        if (ref_marked[instr]) begin
          cov[COV_RESYNC]++;
        end
      end
    end
    e.res.turn = turn;

    // Recovery post
    post_kind  = ref_op.kind inside {OP_NONE, OP_LEVEL, OP_MARK, OP_PUBLISH};
    if (post_kind && ref_marked[instr] && !ref_posted[instr]) begin
      e.post_try   = 1'b1;
      e.post_instr = ref_op.instr;
      if (room) begin
        ref_posted[instr] = 1'b1;
        cov[COV_POST]++;
      end else begin
        cov[COV_RECOVERY_OVERFLOW]++;
      end
    end

    e.count[CNT_NO_LEVEL-CNT_NO_LEVEL]  = no_level;
    e.count[CNT_OVERFLOW-CNT_NO_LEVEL]  = held;
    e.count[CNT_EXHAUSTED-CNT_NO_LEVEL] = exhausted;
  endfunction

  function automatic string show_result(input result_t r);
    return $sformatf(
        "last %0d op_last %0d seq %0h event %0d op %0d side %0d level %0d qty %0h instr %0d turn %0d publish %0d",
        r.last,
        r.op_last,
        r.seq,
        r.event_valid,
        r.event_data.opcode,
        r.event_data.side,
        r.event_data.level,
        r.event_data.qty,
        r.event_data.instr,
        r.turn,
        r.publish
    );
  endfunction

  function automatic void compare(input expect_t e, input op_t source);
    bit differs;
    if (res_valid !== e.res_valid) begin
      error($sformatf(
            "o_res_valid %b, expected %b (op kind %0d instr %0d)",
            res_valid,
            e.res_valid,
            source.kind,
            source.instr
            ));
    end else if (e.res_valid) begin
      differs = res.last !== e.res.last || res.op_last !== e.res.op_last
          || res.seq !== e.res.seq || res.event_valid !== e.res.event_valid
          || res.turn !== e.res.turn || res.publish !== e.res.publish;
      if (e.res.event_valid && res.event_data !== e.res.event_data) begin
        differs = 1'b1;
      end
      if (e.res.publish && (res.publish_qty !== e.res.publish_qty
          || res.event_data.instr !== e.res.event_data.instr
          || res.event_data.side !== e.res.event_data.side)) begin
        differs = 1'b1;
      end
      if (differs) begin
        error($sformatf(
              "result of op kind %0d instr %0d side %0d price %0d delta %0d/%0d\n  got      %s\n  expected %s",
              source.kind,
              source.instr,
              source.side,
              source.price,
              source.qty_delta,
              source.count_delta,
              show_result(
                  res
              ),
              show_result(
                  e.res
              )
              ));
      end
      if (e.res.event_valid) begin
        events_checked++;
      end
    end
    if (post_try !== e.post_try || (e.post_try && post_instr !== e.post_instr)) begin
      error($sformatf(
            "post try %b instr %0d, expected %b instr %0d",
            post_try,
            post_instr,
            e.post_try,
            e.post_instr
            ));
    end
    if (count !== e.count) begin
      error($sformatf(
            "counter lines %b, expected %b (op kind %0d instr %0d)",
            count,
            e.count,
            source.kind,
            source.instr
            ));
    end
    if (book_done !== e.book_done) begin
      error($sformatf("o_book_done %b, expected %b", book_done, e.book_done));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus

  function automatic stim_t blank_stim(input stim_kind_e kind);
    stim_t s;
    s = '{
        kind: kind,
        id: -1,
        instr: 0,
        side: SIDE_BID,
        price: 0,
        qty: 0,
        delta: 0,
        count_delta: 0,
        value: 0
    };
    return s;
  endfunction

  function automatic int d_add(input int instr, input side_e side, input int unsigned price,
                               input longint unsigned qty);
    stim_t s;
    s = blank_stim(STIM_ADD);
    s.id = next_id++;
    s.instr = instr;
    s.side = side;
    s.price = price;
    s.qty = qty;
    directed.push_back(s);
    return s.id;
  endfunction

  function automatic void d_order(input stim_kind_e kind, input int id, input int unsigned price,
                                  input longint unsigned qty);
    stim_t s;
    s = blank_stim(kind);
    s.id = id;
    s.price = price;
    s.qty = qty;
    directed.push_back(s);
  endfunction

  function automatic void d_instr(input stim_kind_e kind, input int instr, input side_e side,
                                  input int value);
    stim_t s;
    s = blank_stim(kind);
    s.instr = instr;
    s.side = side;
    s.value = value;
    directed.push_back(s);
  endfunction

  function automatic void d_raw(input int instr, input side_e side, input int unsigned price,
                                input longint delta, input int count_delta);
    stim_t s;
    s = blank_stim(STIM_RAW);
    s.instr = instr;
    s.side = side;
    s.price = price;
    s.delta = delta;
    s.count_delta = count_delta;
    directed.push_back(s);
  endfunction

  function automatic op_t blank_op(input op_kind_e kind, input int instr, input side_e side);
    op_t o;
    o = '0;
    o.kind = kind;
    o.instr = instr_t'(instr);
    o.side = side;
    o.op_last = 1'b1;
    return o;
  endfunction

  function automatic op_t level_op(input int instr, input side_e side, input int unsigned price,
                                   input longint delta, input int count_delta);
    op_t o;
    o = blank_op(OP_LEVEL, instr, side);
    o.price = price;
    o.qty_delta = delta_t'(delta);
    o.count_delta = 2'(count_delta);
    return o;
  endfunction

  function automatic void remove_order(input int id);
    int instr;
    instr = orders[id].instr;
    orders.delete(id);
    foreach (live_ids[i]) begin
      if (live_ids[i] == id) begin
        live_ids[i] = live_ids[live_ids.size()-1];
        void'(live_ids.pop_back());
        break;
      end
    end
  endfunction

  // Turns a message into its slots' operations, as the order table would
  function automatic void expand(input stim_t s);
    op_t             ops   [$];
    op_t             o;
    order_t          order;
    seq_t            seq;
    logic            last;
    bit              found;
    longint unsigned q;

    seq   = {16'($urandom), 32'($urandom)};
    last  = urange(0, 3) == 0;
    found = s.id >= 0 && orders.exists(s.id);
    if (found) begin
      order = orders[s.id];
    end

    case (s.kind)
      STIM_ADD: begin
        orders[s.id] = '{instr: s.instr, side: s.side, price: s.price, qty: s.qty};
        live_ids.push_back(s.id);
        ops.push_back(level_op(s.instr, s.side, s.price, longint'(s.qty), 1));
      end
      STIM_MODIFY: begin
        if (!found) begin
          o = blank_op(OP_MARK, s.instr, s.side);
          o.op_last = 1'b0;
          ops.push_back(o);
          ops.push_back(blank_op((urange(0, 1) == 0) ? OP_MARK : OP_NONE, s.instr, s.side));
        end else if (s.price == order.price) begin
          o = level_op(order.instr, order.side, order.price, longint'(s.qty) - longint'(order.qty),
                       0);
          o.op_last = 1'b0;
          ops.push_back(o);
          ops.push_back(blank_op(OP_NONE, order.instr, order.side));
          orders[s.id].qty = s.qty;
        end else begin
          o = level_op(order.instr, order.side, order.price, -longint'(order.qty), -1);
          o.op_last = 1'b0;
          ops.push_back(o);
          ops.push_back(level_op(order.instr, order.side, s.price, longint'(s.qty), 1));
          orders[s.id].price = s.price;
          orders[s.id].qty   = s.qty;
        end
      end
      STIM_REDUCE: begin
        if (!found) begin
          ops.push_back(blank_op(OP_MARK, s.instr, s.side));
        end else if (s.qty < order.qty) begin
          ops.push_back(level_op(order.instr, order.side, order.price, -longint'(s.qty), 0));
          orders[s.id].qty = order.qty - s.qty;
        end else begin
          ops.push_back(level_op(order.instr, order.side, order.price, -longint'(order.qty), -1));
          remove_order(s.id);
        end
      end
      STIM_DELETE: begin
        if (!found) begin
          ops.push_back(blank_op(OP_MARK, s.instr, s.side));
        end else begin
          ops.push_back(level_op(order.instr, order.side, order.price, -longint'(order.qty), -1));
          remove_order(s.id);
        end
      end
      STIM_FAIL: begin
        ops.push_back(blank_op(OP_MARK, s.instr, s.side));
      end
      STIM_MODIFY_FAIL: begin
        o = blank_op(OP_MARK, s.instr, s.side);
        o.op_last = 1'b0;
        ops.push_back(o);
        ops.push_back(blank_op((urange(0, 1) == 0) ? OP_MARK : OP_NONE, s.instr, s.side));
      end
      STIM_CLEAR: begin
        ops.push_back(blank_op(OP_CLEAR, s.instr, s.side));
        for (int i = live_ids.size() - 1; i >= 0; i--) begin
          if (orders[live_ids[i]].instr == s.instr) begin
            orders.delete(live_ids[i]);
            live_ids.delete(i);
          end
        end
      end
      STIM_PUBLISH: begin
        o = blank_op(OP_PUBLISH, s.instr, SIDE_BID);
        o.op_last = 1'b0;
        ops.push_back(o);
        ops.push_back(blank_op(OP_PUBLISH, s.instr, SIDE_ASK));
      end
      STIM_CLOSE: begin
        o = blank_op(OP_CLOSE, urange(0, (1 << INSTR_W) - 1), side_e'(urange(0, 1)));
        ops.push_back(o);
      end
      STIM_RAW: begin
        ops.push_back(level_op(s.instr, s.side, s.price, s.delta, s.count_delta));
      end
      STIM_BOOK, STIM_MAINT: begin
        // Fields that a maintenance slot does not use are random
        o = blank_op(OP_MAINT, s.instr, s.side);
        o.book = s.kind == STIM_BOOK;
        o.op_last = 1'(urange(0, 1));
        o.last = 1'(urange(0, 1));
        o.price = $urandom;
        o.qty_delta = delta_t'($urandom);
        o.count_delta = 2'(urange(0, 3));
        ops.push_back(o);
      end
      default: begin
      end
    endcase

    foreach (ops[i]) begin
      if (ops[i].kind != OP_MAINT) begin
        ops[i].seq  = seq;
        ops[i].last = ops[i].op_last && last;
      end
      op_queue.push_back(ops[i]);
    end
  endfunction

  // After a sweep every book is empty, and the busy instruments are built again
  function automatic void forget_orders();
    orders.delete();
    live_ids.delete();
    for (int i = 0; i < NUM_BUSY; i++) begin
      d_instr(STIM_PUBLISH, BUSY_INSTR[i], SIDE_BID, 0);
    end
  endfunction

  function automatic int pick_instr();
    if (urange(0, 99) < 85) begin
      return BUSY_INSTR[urange(0, NUM_BUSY-1)];
    end
    return urange(0, INSTRUMENTS - 1);
  endfunction

  // The first busy instruments see no errors but exhaustion, so that most of
  // their events leave with their own opcode
  function automatic bit clean_instr(input int instr);
    for (int i = 1; i <= NUM_CLEAN; i++) begin
      if (instr == BUSY_INSTR[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned pick_qty(input bit clean);
    int unsigned roll;
    roll = urange(0, 99);
    if (roll < 70) begin
      return urange(1, 500);
    end else if (roll < 85 || clean) begin
      return urange(1, 1 << 21);
    end else if (roll < 96) begin
      return longint'(urange(32'h8000_0000, 32'hFFFF_FFFE));
    end
    return QTY_MAX;
  endfunction

  function automatic int unsigned pick_price(input int instr, input side_e side);
    int unsigned base;
    int unsigned roll;
    roll = urange(0, 999);
    if (roll < 4) begin
      return (side == SIDE_BID) ? urange(0, 1) : 32'hFFFF_FFFF - urange(0, 1);
    end
    base = 32'd1_000_000 + 32'(instr) * 1000;
    if (roll < 60) begin
      return side_price(side, base, urange(1, 400));
    end
    return side_price(side, base, urange(1, 46));
  endfunction

  // One random message, weighted by the phase
  function automatic void random_message();
    stim_t       s;
    int unsigned roll;
    int unsigned add_weight;
    int unsigned delete_weight;
    int          id;

    if (phase_left == 0) begin
      phase = phase_e'(urange(0, 2));
      phase_left = urange(PHASE_MESSAGES / 2, PHASE_MESSAGES);
    end
    phase_left--;

    case (phase)
      PHASE_FILL: begin
        add_weight = 520;
        delete_weight = 60;
      end
      PHASE_DRAIN: begin
        add_weight = 120;
        delete_weight = 460;
      end
      default: begin
        add_weight = 330;
        delete_weight = 180;
      end
    endcase

    roll = urange(0, 999);
    id   = (live_ids.size() > 0) ? live_ids[urange(0, live_ids.size()-1)] : -1;
    if (id < 0 && roll < add_weight + delete_weight + 250) begin
      roll = 0;
    end
    s = blank_stim(STIM_ADD);
    s.instr = pick_instr();
    s.side = side_e'(urange(0, 1));

    if (roll < add_weight) begin
      s.kind = STIM_ADD;
      s.id = next_id++;
      s.price = pick_price(s.instr, s.side);
      s.qty = pick_qty(clean_instr(s.instr));
    end else if (roll < add_weight + delete_weight) begin
      s.kind = (urange(0, 3) == 0) ? STIM_REDUCE : STIM_DELETE;
      s.id   = id;
      s.qty  = (s.kind == STIM_REDUCE) ? orders[id].qty + 1 - urange(0, 1) : 0;
    end else if (roll < add_weight + delete_weight + 150) begin
      s.kind = STIM_MODIFY;
      s.id = id;
      s.instr = orders[id].instr;
      s.side = orders[id].side;
      s.price = (urange(0, 2) == 0) ? orders[id].price : pick_price(s.instr, s.side);
      s.qty = pick_qty(clean_instr(s.instr));
    end else if (roll < add_weight + delete_weight + 250) begin
      s.kind = STIM_REDUCE;
      s.id   = id;
      s.qty  = (orders[id].qty > 1) ? urange(1, 32'(orders[id].qty - 1)) : 1;
    end else if (roll < 850) begin
      s.kind = (urange(0, 4) == 0) ? STIM_BOOK : STIM_RAW;
      if (s.kind == STIM_RAW) begin
        s.price = pick_price(s.instr, s.side);
        s.count_delta = urange(0, 2) - 1;
        s.delta = (s.count_delta == 1) ? longint'(pick_qty(1'b0)) :
            ((urange(0, 1) == 0) ? -longint'(pick_qty(1'b0)) : longint'(pick_qty(1'b0)));
      end
    end else if (roll < 900) begin
      s.kind = (urange(0, 2) == 0) ? STIM_MAINT : STIM_BOOK;
    end else if (roll < 925) begin
      s.kind = STIM_FAIL;
    end else if (roll < 935) begin
      s.kind = STIM_MODIFY_FAIL;
    end else if (roll < 955) begin
      s.kind = STIM_PUBLISH;
    end else if (roll < 960) begin
      s.kind = STIM_CLEAR;
    end else if (roll < 975) begin
      s.kind = STIM_CLOSE;
    end else begin
      s.kind  = STIM_IDLE;
      s.value = urange(1, 4);
    end
    if (clean_instr(s.instr) && s.kind inside {STIM_RAW, STIM_FAIL, STIM_MODIFY_FAIL}) begin
      s.kind = STIM_PUBLISH;
    end
    take_stim(s);
  endfunction

  function automatic void take_stim(input stim_t s);
    case (s.kind)
      STIM_IDLE: idle_slots = s.value;
      STIM_ROOM: room_mode = room_mode_e'(s.value);
      default: begin
        expand(s);
        if (!(s.kind inside {STIM_BOOK, STIM_MAINT})) begin
          messages_sent++;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Directed cases

  // Every case of the level table on both sides of one instrument
  function automatic void directed_table();
    int          id     [$];
    int unsigned base;
    int          first;
    int          second;

    d_instr(STIM_PUBLISH, TABLE_INSTR, SIDE_BID, 0);
    for (int side_index = 0; side_index < SIDES; side_index++) begin
      side_e side;
      side = side_e'(side_index);
      base = 5000;
      id.delete();
      id.push_back(d_add(TABLE_INSTR, side, side_price(side, base, 10), 5));  // append
      id.push_back(d_add(TABLE_INSTR, side, side_price(side, base, 5), 7));  // insert at 0
      id.push_back(d_add(TABLE_INSTR, side, side_price(side, base, 10), 9));  // add to level
      d_order(STIM_MODIFY, id[2], side_price(side, base, 10), 4);  // change, then OP_NONE
      d_order(STIM_REDUCE, id[0], 0, 2);  // change by -2
      d_order(STIM_REDUCE, id[0], 0, 3);  // remove, count stays
      d_order(STIM_DELETE, id[1], 0, 0);  // delete level 0
      d_raw(TABLE_INSTR, side, side_price(side, base, 7), -1, -1);  // no level, k < N
      d_raw(TABLE_INSTR, side, side_price(side, base, 20), 5, 0);  // no level, k = N, D = 0

      // Held at the top, then at zero
      first  = d_add(TABLE_INSTR, side, side_price(side, base, 3), QTY_MAX);
      second = d_add(TABLE_INSTR, side, side_price(side, base, 3), QTY_MAX - 15);
      d_order(STIM_REDUCE, first, 0, 100);
      d_order(STIM_DELETE, first, 0, 0);
      d_order(STIM_DELETE, second, 0, 0);
      id.push_back(d_add(TABLE_INSTR, side, side_price(side, base, 4), 10));
      d_raw(TABLE_INSTR, side, side_price(side, base, 4), -20, 0);
      d_instr(STIM_BOOK, TABLE_INSTR, side, 0);
    end

    // A full row, level 31 falling out with three orders, deep orders
    d_instr(STIM_PUBLISH, FULL_INSTR, SIDE_BID, 0);
    for (int side_index = 0; side_index < SIDES; side_index++) begin
      side_e side;
      side = side_e'(side_index);
      base = 9000;
      id.delete();
      for (int i = 0; i < ROW_LEVELS; i++) begin
        id.push_back(d_add(FULL_INSTR, side, side_price(side, base, 2 * i), 100 + i));
      end
      void'(d_add(FULL_INSTR, side, side_price(side, base, 62), 1));
      first = d_add(FULL_INSTR, side, side_price(side, base, 62), 2);
      d_instr(STIM_BOOK, FULL_INSTR, side, 0);
      void'(d_add(FULL_INSTR, side, side_price(side, base, 1), 50));  // level 31 falls out
      void'(d_add(FULL_INSTR, side, side_price(side, base, 70), 5));  // deep add
      d_order(STIM_DELETE, first, 0, 0);  // deep remove
      d_raw(FULL_INSTR, side, side_price(side, base, 80), 5, 0);  // change, deep only
      d_raw(FULL_INSTR, side, side_price(side, base, 80), -5, -1);  // deep remove
      d_order(STIM_DELETE, id[3], 0, 0);  // level 16 moves up into 15
      void'(d_add(FULL_INSTR, side, side_price(side, base, 60), 1));  // add below level 15
      void'(d_add(FULL_INSTR, side, side_price(side, base, 61), 1));  // deep, N < 32, D > 0
      void'(d_add(FULL_INSTR, side, side_price(side, base, 59), 1));  // insert below level 15
      d_order(STIM_MODIFY, id[5], side_price(side, base, 9), 33);  // both slots on one row
      d_instr(STIM_BOOK, FULL_INSTR, side, 0);
    end
  endfunction

  // The specification's example: a side with 16 levels and deep orders, whose
  // only order at level 3 moves one tick. Exhaustion is avoided when the new
  // price makes a level again, and reached when the order goes deep.
  function automatic void directed_exhaustion(input int instr, input side_e side, input bit reach);
    int          id   [$];
    int unsigned base;
    int          deep;

    base = 100;
    d_instr(STIM_PUBLISH, instr, SIDE_BID, 0);
    for (int i = 0; i <= ROW_LEVELS; i++) begin
      if (i != 4) begin
        id.push_back(d_add(instr, side, side_price(side, base, i), 10 + i));
      end
    end
    deep = d_add(instr, side, side_price(side, base, 40), 3);
    for (int i = ROW_LEVELS - 1; i >= VISIBLE_LEVELS; i--) begin
      d_order(STIM_DELETE, id[i], 0, 0);
    end
    d_instr(STIM_BOOK, instr, side, 0);
    if (reach) begin
      d_order(STIM_MODIFY, id[3], side_price(side, base, 50), 44);
      d_order(STIM_MODIFY, deep, side_price(side, base, 45), 6);  // deep to deep, no turn
    end else begin
      d_order(STIM_MODIFY, id[3], side_price(side, base, 4), 44);
      d_order(STIM_DELETE, id[0], 0, 0);  // exhausted by one delete
    end
    d_instr(STIM_BOOK, instr, side, 0);
  endfunction

  // A snapshot that leaves a side with deep orders and fewer than 16 levels.
  // Its PUBLISH counts and marks once for each such side, and the first
  // instrument's post tries find no room.
  function automatic void directed_publish_exhaustion(input int instr, input bit bid_short,
                                                      input bit ask_short, input bit no_room);
    int id[$];

    for (int side_index = 0; side_index < SIDES; side_index++) begin
      side_e side;
      side = side_e'(side_index);
      id.delete();
      if ((side == SIDE_BID) ? bid_short : ask_short) begin
        for (int i = 0; i <= ROW_LEVELS; i++) begin
          id.push_back(d_add(instr, side, side_price(side, 500, i), 20 + i));
        end
        for (int i = 0; i <= ROW_LEVELS - VISIBLE_LEVELS; i++) begin
          d_order(STIM_DELETE, id[i], 0, 0);
        end
      end else begin
        for (int i = 0; i < 3; i++) begin
          void'(d_add(instr, side, side_price(side, 500, i), 20 + i));
        end
      end
    end
    if (no_room) begin
      d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_LOW);
    end
    d_instr(STIM_PUBLISH, instr, SIDE_BID, 0);
    d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_HIGH);
    d_instr(STIM_BOOK, instr, SIDE_BID, 0);
    void'(d_add(instr, SIDE_ASK, side_price(SIDE_ASK, 500, 3), 9));
    d_instr(STIM_BOOK, instr, SIDE_ASK, 0);
    d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_RANDOM);
  endfunction

  // Levels at both ends of the price range on both sides
  function automatic void directed_price_limits(input int instr);
    int id[$];

    d_instr(STIM_PUBLISH, instr, SIDE_BID, 0);
    for (int side_index = 0; side_index < SIDES; side_index++) begin
      side_e side;
      side = side_e'(side_index);
      id.delete();
      id.push_back(d_add(instr, side, 5, 1));
      id.push_back(d_add(instr, side, 0, 2));
      id.push_back(d_add(instr, side, 0, 3));
      id.push_back(d_add(instr, side, 32'hFFFF_FFFF, 4));
      id.push_back(d_add(instr, side, 32'hFFFF_FFFE, 5));
      d_raw(instr, side, 0, 7, 0);
      d_instr(STIM_BOOK, instr, side, 0);
      d_order(STIM_DELETE, id[1], 0, 0);
      d_order(STIM_DELETE, id[3], 0, 0);
      d_order(STIM_DELETE, id[2], 0, 0);
      d_instr(STIM_BOOK, instr, side, 0);
    end
  endfunction

  // Errors of an unbuilt instrument are counted but neither mark nor post it
  function automatic void directed_unbuilt();
    int first;
    first = d_add(UNBUILT_INSTR, SIDE_ASK, 700, QTY_MAX);
    void'(d_add(UNBUILT_INSTR, SIDE_ASK, 700, 9));
    void'(d_add(UNBUILT_INSTR, SIDE_ASK, 701, 9));
    d_raw(UNBUILT_INSTR, SIDE_ASK, 650, -3, -1);
    d_instr(STIM_FAIL, UNBUILT_INSTR, SIDE_ASK, 0);
    d_instr(STIM_BOOK, UNBUILT_INSTR, SIDE_ASK, 0);
    d_instr(STIM_PUBLISH, UNBUILT_INSTR, SIDE_BID, 0);
    d_order(STIM_DELETE, first, 0, 0);
    d_instr(STIM_BOOK, UNBUILT_INSTR, SIDE_ASK, 0);
    d_instr(STIM_CLEAR, UNBUILT_INSTR, SIDE_ASK, 0);
    d_instr(STIM_BOOK, UNBUILT_INSTR, SIDE_BID, 0);
  endfunction

  // Posts that find no room, then the instruments' next slots post them
  function automatic void directed_recovery();
    d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_LOW);
    for (int i = 0; i < RECOVERY_COUNT; i++) begin
      d_instr(STIM_PUBLISH, RECOVERY_FIRST + i, SIDE_BID, 0);
      d_instr(STIM_FAIL, RECOVERY_FIRST + i, SIDE_BID, 0);
    end
    d_instr(STIM_BOOK, RECOVERY_FIRST, SIDE_BID, 0);
    d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_HIGH);
    for (int i = 0; i < RECOVERY_COUNT; i++) begin
      void'(d_add(RECOVERY_FIRST + i, SIDE_ASK, 300, 1));
    end
    d_instr(STIM_BOOK, RECOVERY_FIRST, SIDE_BID, 0);
    d_instr(STIM_ROOM, 0, SIDE_BID, ROOM_RANDOM);
  endfunction

  function automatic void directed_cases();
    directed_table();
    directed_exhaustion(AVOID_INSTR, SIDE_BID, 1'b0);
    directed_exhaustion(REACH_INSTR, SIDE_ASK, 1'b1);
    directed_unbuilt();
    directed_publish_exhaustion(PUBLISH_INSTR, 1'b1, 1'b1, 1'b1);
    directed_publish_exhaustion(PUBLISH_INSTR + 1, 1'b1, 1'b0, 1'b0);
    directed_publish_exhaustion(PUBLISH_INSTR + 2, 1'b0, 1'b1, 1'b0);
    directed_publish_exhaustion(PUBLISH_INSTR + 3, 1'b0, 1'b0, 1'b0);
    directed_price_limits(LIMITS_INSTR);
    directed_recovery();
    for (int i = 0; i < NUM_BUSY; i++) begin
      d_instr(STIM_PUBLISH, BUSY_INSTR[i], SIDE_BID, 0);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Cycle loop

  function automatic bit next_room();
    case (room_mode)
      ROOM_LOW:  return 1'b0;
      ROOM_HIGH: return 1'b1;
      default: begin
        if (room_phase_left == 0) begin
          room_phase_high = urange(0, 9) < 7;
          room_phase_left = urange(20, 400);
        end
        room_phase_left--;
        return room_phase_high ? urange(0, 19) != 0 : urange(0, 9) == 0;
      end
    endcase
  endfunction

  // Stimulus for the next cycle, chosen at the edge that ends this one
  function automatic void drive_next();
    bit  next_rst_n;
    bit  next_init;
    bit  next_op_valid;
    op_t next_op;

    next_rst_n = 1'b1;
    next_init = 1'b0;
    next_op_valid = 1'b0;
    next_op = '0;
    slot_phase = !slot_phase;

    if (reset_left > 0) begin
      reset_left--;
      next_rst_n = 1'b0;
      if (reset_left == 0) begin
        sweep_left = INIT_DEPTH;
      end
    end else if (sweep_left > 0) begin
      next_init = 1'b1;
      init_addr <= INIT_ADDR_W'(INIT_DEPTH - sweep_left);
      sweep_left--;
      if (sweep_left == 0) begin
        cov[COV_SWEEP]++;
      end
    end else if (sweep_wait) begin
      if (flights.size() == 0 && !op_valid) begin
        sweep_wait = 1'b0;
        sweep_left = INIT_DEPTH;
        ref_reset_all();
        forget_orders();
      end
    end else if (slot_phase) begin
      if (op_queue.size() == 0 && idle_slots > 0) begin
        idle_slots--;
      end else begin
        while (op_queue.size() == 0 && idle_slots == 0 && !sweep_wait && reset_left == 0
               && !finished) begin
          if (directed.size() > 0) begin
            take_stim(directed.pop_front());
          end else if (messages_sent >= next_sweep) begin
            next_sweep += SWEEP_EVERY;
            sweep_wait = 1'b1;
          end else if (!reset_done && messages_sent >= messages / 2) begin
            reset_done = 1'b1;
            reset_left = RESET_LENGTH;
            forget_orders();
            cov[COV_RESET]++;
          end else if (messages_sent >= messages) begin
            finished = 1'b1;
          end else begin
            random_message();
          end
        end
        if (op_queue.size() > 0 && reset_left == 0) begin
          next_op_valid = 1'b1;
          next_op = op_queue.pop_front();
        end
      end
    end

    if (reset_left > 0 && next_rst_n) begin
      // A reset taken in this cycle starts at the next edge
      reset_left--;
      next_rst_n = 1'b0;
    end

    if (next_op_valid) begin
      if (last_op_valid && last_op_cycle + 2 == cycle + 1 && last_op.kind == OP_LEVEL
          && last_op.instr == next_op.instr && last_op.side == next_op.side
          && (next_op.kind == OP_PUBLISH || (next_op.kind == OP_MAINT && next_op.book))) begin
        cov[COV_FORWARD_READ]++;
      end
      if (last_op_valid && last_op_cycle + 2 == cycle + 1 && last_op.kind != OP_MAINT && next_op.kind != OP_MAINT
          && last_op.instr == next_op.instr && next_op.kind inside {OP_LEVEL, OP_NONE, OP_MARK,
          OP_PUBLISH}) begin
        cov[COV_SAME_HEADER]++;
        if (last_op.kind == OP_LEVEL && next_op.kind == OP_LEVEL && last_op.side == next_op.side)
            begin
          cov[COV_SAME_ROW]++;
          if (!last_op.op_last) begin
            cov[COV_MODIFY_SAME_ROW]++;
          end
        end
      end
      last_op_valid = 1'b1;
      last_op = next_op;
      last_op_cycle = cycle + 1;
      flights.push_back('{op: next_op, cycle: cycle + 1});
    end

    rst_n      <= next_rst_n;
    init_valid <= next_init;
    op_valid   <= next_op_valid;
    op         <= next_op;
    post_room  <= next_room();
    book_word  <= BOOK_WORD_W'(urange(0, BOOK_WORD_COUNT - 1));
  endfunction

  // Checks with the values of the cycle that this edge ends
  always @(posedge clk) begin
    expect_t e;
    flight_t flight;

    cycle++;
    if (!rst_n) begin
      flights.delete();
      ref_message_level = 1'b0;
      ref_first_exhausted = 1'b0;
      ref_first_event = 1'b0;
      ref_first_level = 1'b0;
      last_op_valid = 1'b0;
      foreach (ref_copy[w]) begin
        ref_copy[w] = '0;
      end
      ref_reset_all();
    end else begin
      if (flights.size() > 0 && flights[0].cycle + RESULT_DELAY == cycle) begin
        flight = flights.pop_front();
        ref_process(flight.op, post_room, e);
        compare(e, flight.op);
        ops_checked++;
      end else begin
        e = '{default: '0};
        compare(e, '0);
      end
      if (book_rdata !== ref_copy[book_word]) begin
        error($sformatf(
              "book word %0d read %08h, expected %08h", book_word, book_rdata, ref_copy[book_word]
              ));
      end else begin
        cov[COV_BOOK_READ]++;
      end
    end

    drive_next();
  end

  initial begin
    cov_e cov_case;

    errors = 0;
    ops_checked = 0;
    events_checked = 0;
    cycle = 0;
    next_id = 0;
    idle_slots = 0;
    sweep_wait = 1'b0;
    sweep_left = 0;
    reset_left = RESET_LENGTH;
    room_mode = ROOM_RANDOM;
    room_phase_left = 0;
    room_phase_high = 1'b1;
    phase = PHASE_FILL;
    phase_left = 0;
    slot_phase = 1'b0;
    last_op_valid = 1'b0;
    messages_sent = 0;
    reset_done = 1'b0;
    finished = 1'b0;
    ref_message_level = 1'b0;
    ref_first_exhausted = 1'b0;
    ref_first_event = 1'b0;
    ref_first_level = 1'b0;
    foreach (cov[i]) begin
      cov[i] = 0;
    end
    foreach (ref_copy[w]) begin
      ref_copy[w] = '0;
    end
    ref_reset_all();

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("messages=%d", messages)) begin
      messages = DEFAULT_MESSAGES;
    end
    void'($urandom(seed));
    next_sweep = SWEEP_EVERY;

    rst_n = 1'b0;
    op_valid = 1'b0;
    op = '0;
    init_valid = 1'b0;
    init_addr = '0;
    post_room = 1'b1;
    book_word = '0;

    directed_cases();

    wait (finished && flights.size() == 0 && op_queue.size() == 0);
    repeat (4) @(posedge clk);
    @(negedge clk);

    foreach (cov[i]) begin
      cov_case = cov_e'(i);
      if (cov[i] < COV_MIN[i]) begin
        error($sformatf(
              "case %s seen %0d times, at least %0d needed", cov_case.name(), cov[i], COV_MIN[i]));
      end
    end

    $display("cycles %0d, messages %0d, operations checked %0d, events checked %0d", cycle,
             messages_sent, ops_checked, events_checked);
    foreach (cov[i]) begin
      cov_case = cov_e'(i);
      $display("  %s %0d", cov_case.name(), cov[i]);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
