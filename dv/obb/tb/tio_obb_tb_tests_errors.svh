// Error rules, malformed messages, recovery and the clear list

// Pops the recovery FIFO and compares it with the instruments expected, in order
task automatic expect_recovery(
  input env          e,
  input int unsigned expected[$],
  input string       what
);
  logic [APB_DATA_W-1:0] value;

  foreach (expected[index]) begin
    e.apb.read_ok(REG_RECOVERY, value);
    if (value !== {1'b1, 19'd0, 12'(expected[index])}) begin
      fail($sformatf("%s: RECOVERY pop %0d reads 0x%08h, expected instrument %0d", what, index,
                     value, expected[index]));
    end
  end
  e.apb.read_ok(REG_RECOVERY, value);
  if (value !== '0) begin
    fail($sformatf("%s: RECOVERY reads 0x%08h after the last entry", what, value));
  end
endtask

// Ids with the same bucket in both banks. The mix of bank 0 is inverted
// from an x with the wanted fold, and the bank 1 bucket is searched. The
// model's bucket helper must agree on every id.
function automatic void colliding_ids(
  input  int unsigned     count,
  output longint unsigned ids[$]
);
  logic [63:0]     x;
  longint unsigned candidate;
  int unsigned     target[2];

  ids.delete();
  candidate = {$urandom, $urandom};
  target[0] = spec_bucket(0, candidate, TB_BUCKETS);
  target[1] = spec_bucket(1, candidate, TB_BUCKETS);
  ids.push_back(candidate);
  while (ids.size() < count) begin
    x         = {$urandom, $urandom};
    x[TB_BUCKET_W-1:0] = '0;
    x[TB_BUCKET_W-1:0] = TB_BUCKET_W'(target[0] ^ fold(x, TB_BUCKETS));
    candidate = spec_unmix(0, x);
    if (spec_bucket(1, candidate, TB_BUCKETS) == target[1]) begin
      ids.push_back(candidate);
    end
  end
  foreach (ids[index]) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (spec_bucket(bank, ids[index], TB_BUCKETS) != target[bank] ||
          tio_obb_model_bucket(bank, ids[index]) != target[bank]) begin
        fail($sformatf("id 0x%016h: bank %0d bucket 0x%03h by the mix, 0x%03h by the model's helper, 0x%03h wanted",
                       ids[index], bank, spec_bucket(bank, ids[index], TB_BUCKETS),
                       tio_obb_model_bucket(bank, ids[index]), target[bank]));
      end
    end
  end
endfunction

// DUPLICATE, FULL and NOT_FOUND, under the message's instrument and another
class test_errors_order extends test_base;
  localparam int unsigned DUP_A = 20;
  localparam int unsigned DUP_B = 21;
  localparam int unsigned FULL_INSTR = 22;
  localparam int unsigned MISS = 23;
  localparam int unsigned OTHER = 24;
  localparam int unsigned SHARED = 2 * NUM_WAYS;

  function new();
    super.new("errors_order", 160, 40, 200_000);
  endfunction


  virtual task body();
    longint unsigned ids[$];
    longint unsigned seq;
    int unsigned     mark;
    order_t          info;
    int unsigned     bucket0;
    int unsigned     bucket1;

    // The example of the hash mix
    if (spec_mix(0, 64'h0012_3456) != 64'h6E3C_7B2B_F3A4_BE4A ||
        spec_mix(1, 64'h0012_3456) != 64'hDE20_5851_4C1D_EF84 ||
        spec_unmix(1, 64'hDE20_5851_4C1D_EF84) != 64'h0012_3456) begin
      fail("the testbench's hash mix misses the example of the specification");
    end
    if (tio_obb_model_bucket(0, 64'h0012_3456) != 32'h67A ||
        tio_obb_model_bucket(1, 64'h0012_3456) != 32'h4BE) begin
      fail($sformatf("the model's buckets of id 0x123456 are 0x%03h and 0x%03h, not 0x67A and 0x4BE",
                     tio_obb_model_bucket(0, 64'h0012_3456), tio_obb_model_bucket(1, 64'h0012_3456)));
    end

    snapshot();
    for (int unsigned instr = DUP_A; instr <= OTHER; instr++) begin
      void'(e.publish(instr));
    end
    e.settle();

    // Duplicate under the same instrument, then under another
    void'(e.add(DUP_A, SIDE_BID, 64'h2001, 500, 10));
    e.settle();
    mark = beats.size();
    void'(e.add(DUP_A, SIDE_ASK, 64'h2001, 600, 10));
    e.settle();
    expect_events(mark, 0, "duplicate");
    check_book(DUP_A, SIDE_BID, 1, 0, 1'b0, 1'b1, 1'b1, "duplicate");
    mark = beats.size();
    seq  = e.add(DUP_A, SIDE_BID, 64'h2002, 499, 3);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_BID, 1, 3, DUP_A, seq, 1'b1, "event after a duplicate");
    void'(e.add(DUP_B, SIDE_BID, 64'h2001, 500, 10));
    e.settle();
    check_book(DUP_B, SIDE_BID, 0, 0, 1'b0, 1'b1, 1'b1, "duplicate under another instrument");
    check_order(64'h2001, 1'b1, DUP_A, "duplicate under another instrument");
    expect_counter(CNT_DUPLICATE, 2, "duplicates");

    // Both buckets full: the ids alternate between the banks, bank 0 first
    colliding_ids(SHARED + 1, ids);
    bucket0 = tio_obb_model_bucket(0, ids[0]);
    bucket1 = tio_obb_model_bucket(1, ids[0]);
    for (int unsigned index = 0; index < SHARED; index++) begin
      void'(e.add(FULL_INSTR, SIDE_BID, ids[index], 1000 + index, 1 + index));
    end
    e.settle();
    if (tio_obb_model_bucket_count(0, bucket0) != NUM_WAYS ||
        tio_obb_model_bucket_count(1, bucket1) != NUM_WAYS) begin
      fail("the crafted ids do not fill both buckets");
    end
    for (int unsigned index = 0; index < 4; index++) begin
      e.order(ids[index], info);
      if (!info.found || info.bank != index % 2) begin
        fail($sformatf("order %0d of a shared bucket pair in bank %0d, found=%0d", index, info.bank,
                       info.found));
      end
    end
    mark = beats.size();
    void'(e.add(FULL_INSTR, SIDE_BID, ids[SHARED], 2000, 1));
    e.settle();
    expect_events(mark, 0, "FULL");
    check_order(ids[SHARED], 1'b0, 0, "FULL");
    expect_counter(CNT_FULL, 1, "FULL");
    check_book(FULL_INSTR, SIDE_BID, SHARED, 0, 1'b0, 1'b1, 1'b1, "FULL");

    // A freed way in bank 1 takes the id that failed
    void'(e.delete_order(FULL_INSTR, ids[1]));
    void'(e.add(FULL_INSTR, SIDE_BID, ids[SHARED], 2000, 1));
    e.settle();
    e.order(ids[SHARED], info);
    if (!info.found || info.bank != 1) begin
      fail($sformatf("id after a freed way: found=%0d bank %0d", info.found, info.bank));
    end

    // Not found, and found only under another instrument
    mark = beats.size();
    void'(e.modify(MISS, 64'h9999, 100, 1));
    void'(e.reduce(MISS, 64'h9999, 1));
    void'(e.delete_order(MISS, 64'h9999));
    void'(e.delete_order(OTHER, 64'h2001));
    void'(e.modify(OTHER, 64'h2001, 100, 1));
    void'(e.reduce(OTHER, 64'h2001, 1));
    e.settle();
    expect_events(mark, 0, "not found");
    expect_counter(CNT_NOT_FOUND, 6, "not found");
    check_book(MISS, SIDE_BID, 0, 0, 1'b0, 1'b1, 1'b1, "not found");
    check_book(OTHER, SIDE_ASK, 0, 0, 1'b0, 1'b1, 1'b1, "found under another instrument");
    check_order(64'h2001, 1'b1, DUP_A, "found under another instrument");
    e.order(64'h2001, info);
    if (info.price != 500 || info.qty != 10 || info.side != SIDE_BID) begin
      fail($sformatf("order 0x2001 changed to price %0d qty %0d side %0d", info.price, info.qty,
                     info.side));
    end

    expect_recovery_level(5, "errors");
    expect_recovery(e, '{DUP_A, DUP_B, FULL_INSTR, MISS, OTHER}, "errors");
    expect_counter(CNT_REDUCE_OVER, 0, "order errors");
    expect_counter(CNT_RECOVERY_OVERFLOW, 0, "order errors");
  endtask
endclass

// OVERFLOW both ways, REDUCE over
class test_errors_level extends test_base;
  localparam int unsigned UP = 30;
  localparam int unsigned CHANGE = 31;
  localparam int unsigned OVER = 32;

  function new();
    super.new("errors_level", 100, 30, 100_000);
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;
    book_t           copy;

    snapshot();
    for (int unsigned instr = UP; instr <= OVER; instr++) begin
      void'(e.publish(instr));
    end
    e.settle();

    // Above 2^32 - 1, then below zero
    mark = beats.size();
    seq  = e.add(UP, SIDE_BID, 64'h3001, 500, QTY_MAX);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_BID, 0, EVENT_QTY_MAX, UP, seq, 1'b1, "largest order");
    mark = beats.size();
    seq  = e.add(UP, SIDE_BID, 64'h3002, 500, 10);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_BID, 0, EVENT_QTY_MAX, UP, seq, 1'b1, "overflow");
    expect_counter(CNT_OVERFLOW, 1, "overflow");
    e.book(UP, SIDE_BID, copy);
    if (copy.qty[0] != QTY_MAX || copy.count[0] != 2 || !copy.marked) begin
      fail($sformatf("level after overflow: qty 0x%08h count %0d marked %0d", copy.qty[0],
                     copy.count[0], copy.marked));
    end
    mark = beats.size();
    seq  = e.delete_order(UP, 64'h3001);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_BID, 0, 0, UP, seq, 1'b1, "largest order removed");
    mark = beats.size();
    seq  = e.delete_order(UP, 64'h3002);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_BID, 0, 0, UP, seq, 1'b1, "below zero");
    expect_counter(CNT_OVERFLOW, 2, "below zero");
    check_book(UP, SIDE_BID, 0, 0, 1'b0, 1'b1, 1'b1, "below zero");

    // A change that passes the limit, from a level exactly at it
    void'(e.add(CHANGE, SIDE_ASK, 64'h3101, 700, QTY_MAX - 1));
    void'(e.add(CHANGE, SIDE_ASK, 64'h3102, 700, 1));
    e.settle();
    expect_counter(CNT_OVERFLOW, 2, "level at the limit");
    mark = beats.size();
    seq  = e.modify(CHANGE, 64'h3102, 700, 3);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_ASK, 0, EVENT_QTY_MAX, CHANGE, seq, 1'b1, "change overflow");
    expect_counter(CNT_OVERFLOW, 3, "change overflow");

    // REDUCE over removes the order and does not mark
    void'(e.add(OVER, SIDE_BID, 64'h3201, 900, 10));
    e.settle();
    mark = beats.size();
    seq  = e.reduce(OVER, 64'h3201, 15);
    e.settle();
    check_event(mark, EV_DELETE, SIDE_BID, 0, 0, OVER, seq, 1'b1, "REDUCE over");
    check_order(64'h3201, 1'b0, 0, "REDUCE over");
    check_book(OVER, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "REDUCE over");
    expect_counter(CNT_REDUCE_OVER, 1, "REDUCE over");

    expect_counter(CNT_NO_LEVEL, 0, "level errors");
    expect_recovery_level(2, "level errors");
    expect_recovery(e, '{UP, CHANGE}, "level errors");
  endtask
endclass

// Malformed messages of each kind, inside a packet, closing one, and alone
class test_malformed extends test_base;
  localparam int unsigned INSTR = 40;
  localparam int unsigned KINDS = 8;

  function new();
    super.new("malformed", 64, 60, 200_000);
  endfunction

  function automatic msg_t bad(
    input int unsigned     kind,
    input longint unsigned order_id
  );
    case (kind)
      0: return e.make(4'd0, INSTR, SIDE_BID, order_id, 1000, 5);
      1: return e.make(4'd8, INSTR, SIDE_BID, order_id, 1000, 5);
      2: return e.make(4'd15, INSTR, SIDE_BID, order_id, 1000, 5);
      3: return e.make(MSG_ADD, TB_INSTRUMENTS, SIDE_BID, order_id + 64'h100, 1000, 5);
      4: return e.make(MSG_PUBLISH, 65535, SIDE_BID, order_id, 1000, 5);
      5: return e.make(MSG_ADD, INSTR, SIDE_BID, order_id + 64'h100, 1000, 0);
      6: return e.make(MSG_MODIFY, INSTR, SIDE_BID, order_id, 1000, 0);
      default: return e.make(MSG_REDUCE, INSTR, SIDE_BID, order_id, 1000, 0);
    endcase
  endfunction

  virtual task body();
    longint unsigned first;
    longint unsigned closing;
    longint unsigned order_id;
    int unsigned     mark;

    snapshot();
    e.build(INSTR);
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      order_id = 64'h4000 + 2 * kind;

      // Inside a packet, without TLAST
      mark    = beats.size();
      first   = e.add(INSTR, SIDE_BID, order_id, 1000, 5, 1'b0);
      void'(e.send(bad(kind, order_id), 1'b0));
      closing = e.delete_order(INSTR, order_id);
      e.settle();
      expect_events(mark, 2, $sformatf("kind %0d inside a packet", kind));
      check_event(mark, EV_INSERT, SIDE_BID, 0, 5, INSTR, first, 1'b0,
                  $sformatf("kind %0d inside a packet", kind));
      check_event(mark + 1, EV_DELETE, SIDE_BID, 0, 0, INSTR, closing, 1'b1,
                  $sformatf("kind %0d inside a packet", kind));

      // Closing a packet, whose last event takes its SEQ
      mark    = beats.size();
      void'(e.add(INSTR, SIDE_BID, order_id + 1, 1000, 6, 1'b0));
      closing = e.send(bad(kind, order_id + 1), 1'b1);
      e.settle();
      expect_events(mark, 1, $sformatf("kind %0d closing a packet", kind));
      check_event(mark, EV_INSERT, SIDE_BID, 0, 6, INSTR, closing, 1'b1,
                  $sformatf("kind %0d closing a packet", kind));
      void'(e.delete_order(INSTR, order_id + 1));
      e.settle();

      // Alone, as a packet of its own
      mark = beats.size();
      void'(e.send(bad(kind, order_id), 1'b1));
      e.settle();
      expect_events(mark, 0, $sformatf("kind %0d alone", kind));
    end
    expect_counter(CNT_MALFORMED, 3 * KINDS, "malformed");
    expect_counter(CNT_ADD, 2 * KINDS, "malformed");
    expect_counter(CNT_DELETE, 2 * KINDS, "malformed");
    expect_counter(CNT_MODIFY, 0, "malformed");
    expect_counter(CNT_REDUCE, 0, "malformed");
    expect_counter(CNT_PUBLISH, 1, "malformed");
    expect_counter(CNT_NOT_FOUND, 0, "malformed");
    check_book(INSTR, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "malformed");
  endtask
endclass

// Errors of an unbuilt instrument are counted, but neither mark nor post it
class test_unbuilt_errors extends test_base;
  localparam int unsigned INSTR = 50;

  function new();
    super.new("unbuilt_errors", 32, 20, 60_000);
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;

    snapshot();
    mark = beats.size();
    void'(e.add(INSTR, SIDE_BID, 64'h5001, 5, 7));
    void'(e.add(INSTR, SIDE_ASK, 64'h5001, 9, 7));
    void'(e.delete_order(INSTR, 64'h5999));
    void'(e.add(INSTR, SIDE_BID, 64'h5002, 10, QTY_MAX));
    void'(e.add(INSTR, SIDE_BID, 64'h5003, 10, 5));
    e.settle();
    expect_events(mark, 0, "unbuilt");
    expect_counter(CNT_DUPLICATE, 1, "unbuilt");
    expect_counter(CNT_NOT_FOUND, 1, "unbuilt");
    expect_counter(CNT_OVERFLOW, 1, "unbuilt");
    check_book(INSTR, SIDE_BID, 2, 0, 1'b1, 1'b0, 1'b0, "unbuilt");
    expect_recovery_level(0, "unbuilt");

    // PUBLISH sends the book as it stands, unmarked
    mark = beats.size();
    seq  = e.publish(INSTR);
    e.settle();
    expect_events(mark, PUBLISH_EVENTS, "publish");
    for (int unsigned index = 0; index < PUBLISH_EVENTS; index++) begin
      check_event(mark + index, EV_RESYNC, side_e'(index / NUM_EVENT_LEVELS), index % NUM_EVENT_LEVELS,
                  index == 0 ? EVENT_QTY_MAX : (index == 1 ? 7 : 0), INSTR, seq,
                  index == PUBLISH_EVENTS - 1, $sformatf("publish event %0d", index));
    end
    check_book(INSTR, SIDE_BID, 2, 0, 1'b0, 1'b0, 1'b0, "built");

    // Once built, an error marks and posts
    void'(e.add(INSTR, SIDE_ASK, 64'h5001, 9, 7));
    e.settle();
    check_book(INSTR, SIDE_BID, 2, 0, 1'b0, 1'b1, 1'b1, "error after PUBLISH");
    expect_recovery(e, '{INSTR}, "error after PUBLISH");
  endtask
endclass

// Recovery FIFO full: the seventeenth instrument stays unposted and is
// posted at its first operation once the FIFO has room
class test_recovery_overflow extends test_base;
  localparam int unsigned FIRST = 60;
  localparam int unsigned COUNT = RECOVERY_DEPTH + 1;

  function new();
    super.new("recovery_overflow", 548, 60, 200_000);
  endfunction

  virtual task body();
    int unsigned expected[$];
    int unsigned last_instr;

    last_instr = FIRST + COUNT - 1;
    enable_irq();
    snapshot();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.publish(FIRST + index));
    end
    e.settle();
    irq_cycles = 0;

    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.delete_order(FIRST + index, 64'h6000_0000 + index));
    end
    e.settle();
    expect_recovery_level(RECOVERY_DEPTH, "FIFO full");
    expect_counter(CNT_RECOVERY_OVERFLOW, 1, "FIFO full");
    check_book(last_instr, SIDE_BID, 0, 0, 1'b0, 1'b1, 1'b0, "stranded");

    // Every slot of the stranded instrument tries again, two for a MODIFY
    void'(e.add(last_instr, SIDE_BID, 64'h6100, 100, 1));
    void'(e.modify(last_instr, 64'h6100, 101, 2));
    e.settle();
    expect_counter(CNT_RECOVERY_OVERFLOW, 4, "tries while full");
    if (irq_cycles == 0) begin
      fail("o_irq never high with IRQ_EN set and the FIFO full");
    end

    for (int unsigned index = 0; index < RECOVERY_DEPTH; index++) begin
      expected.push_back(FIRST + index);
    end
    expect_recovery(e, expected, "drain");
    expect_recovery_level(0, "drained");
    check_book(last_instr, SIDE_BID, 1, 0, 1'b0, 1'b1, 1'b0, "still stranded");

    void'(e.delete_order(last_instr, 64'h6100));
    e.settle();
    check_book(last_instr, SIDE_BID, 0, 0, 1'b0, 1'b1, 1'b1, "posted");
    expect_counter(CNT_RECOVERY_OVERFLOW, 4, "posted");
    expect_recovery(e, '{last_instr}, "posted");

    // CLEAR takes the marks off
    void'(e.clear(last_instr));
    e.settle();
    check_book(last_instr, SIDE_BID, 0, 0, 1'b1, 1'b0, 1'b0, "CLEAR");
  endtask
endclass

// The clear list: CLEARs of one instrument again and again with its ids
// added back between them, and a CLEAR that waits for a full list
class test_clear_list extends test_base;
  localparam int unsigned AGAIN = 80;
  localparam int unsigned OTHER = 81;
  localparam int unsigned FIRST = 82;
  localparam int unsigned ORDERS = 4;

  function new();
    super.new("clear_list", 40, 60, 3_000_000);
  endfunction

  virtual task body();
    order_t          info;
    longint unsigned hold;
    longint unsigned start;

    snapshot();
    e.build(AGAIN);

    // Four rounds of the same ids, each round ended by a CLEAR; the fourth
    // CLEAR meets three older epochs of the instrument on the list
    input_hold_max = 0;
    start          = cycle_count;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned index = 0; index < ORDERS; index++) begin
        void'(e.add(AGAIN, SIDE_BID, 64'h8000 + index, 100 + round, 10 * (round + 1) + index, 1'b1, 0));
      end
      void'(e.clear(AGAIN, 1'b1, 0));
      if (round == 0) begin
        // A dropped id is free under another instrument at once
        void'(e.add(OTHER, SIDE_ASK, 64'h8000, 300, 1, 1'b1, 0));
        void'(e.delete_order(OTHER, 64'h8000, 1'b1, 0));
      end
    end
    for (int unsigned index = 0; index < ORDERS; index++) begin
      void'(e.add(AGAIN, SIDE_BID, 64'h8000 + index, 200, 50 + index, 1'b1, 0));
    end
    e.settle();
    hold = input_hold_max;
    $display("clear_list: repeated CLEARs took %0d cycles, input held at most %0d cycles",
             cycle_count - start, hold);
    if (hold > CLEAR_HOLD_TARGET) begin
      fail($sformatf("input held %0d cycles by a CLEAR, more than %0d", hold, CLEAR_HOLD_TARGET));
    end
    expect_counter(CNT_DUPLICATE, 0, "repeated CLEAR");
    expect_counter(CNT_CLEAR, 4, "repeated CLEAR");
    for (int unsigned index = 0; index < ORDERS; index++) begin
      e.order(64'h8000 + index, info);
      if (!info.found || info.instr != AGAIN || info.price != 200 || info.qty != 50 + index) begin
        fail($sformatf("order %0d after repeated CLEARs: found=%0d instr %0d price %0d qty %0d",
                       index, info.found, info.instr, info.price, info.qty));
      end
    end
    check_book(AGAIN, SIDE_BID, 1, 0, 1'b1, 1'b0, 1'b0, "repeated CLEAR");

    // Seventeen instruments cleared at once
    for (int unsigned instr = FIRST; instr < FIRST + CLEAR_LIST_DEPTH + 1; instr++) begin
      void'(e.publish(instr));
      for (int unsigned index = 0; index < ORDERS; index++) begin
        void'(e.add(instr, side_e'(index % 2), 64'h9000 + 16 * instr + index, 500 + index, 5));
      end
    end
    e.settle();
    input_hold_max = 0;
    start          = cycle_count;
    for (int unsigned instr = FIRST; instr < FIRST + CLEAR_LIST_DEPTH + 1; instr++) begin
      void'(e.clear(instr, 1'b1, 0));
    end
    for (int unsigned instr = FIRST; instr < FIRST + CLEAR_LIST_DEPTH + 1; instr++) begin
      void'(e.add(instr, SIDE_BID, 64'h9000 + 16 * instr, 600, 7, 1'b1, 0));
    end
    e.settle();
    hold = input_hold_max;
    $display("clear_list: 17 CLEARs took %0d cycles, input held at most %0d cycles",
             cycle_count - start, hold);
    if (hold > CLEAR_HOLD_TARGET) begin
      fail($sformatf("input held %0d cycles by a CLEAR, more than %0d", hold, CLEAR_HOLD_TARGET));
    end
    expect_counter(CNT_DUPLICATE, 0, "full list");
    for (int unsigned instr = FIRST; instr < FIRST + CLEAR_LIST_DEPTH + 1; instr++) begin
      check_order(64'h9000 + 16 * instr, 1'b1, instr, "added after CLEAR");
      check_order(64'h9000 + 16 * instr + 1, 1'b0, 0, "dropped by CLEAR");
    end
    check_book(FIRST + CLEAR_LIST_DEPTH, SIDE_BID, 1, 0, 1'b1, 1'b0, 1'b0, "last CLEAR");
    check_book(FIRST + CLEAR_LIST_DEPTH, SIDE_ASK, 0, 0, 1'b1, 1'b0, 1'b0, "last CLEAR");
  endtask
endclass
