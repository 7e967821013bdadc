// Directed cases from the design review: CLEAR holds and rates, clear list
// rounds, window copies against slots, and publish packets under stalls

// A CLEAR held behind three epochs of its instrument while software polls
// one order. The poll's maintenance slots read the banks, so the sweep
// cannot step in them when the polled buckets share its tile, and the round
// that the CLEAR waits for grows unless the polls are held back.
class test_review_clear_hold_polls extends test_base;
  localparam int unsigned AGAIN = 240;
  localparam int unsigned POLLED = 241;
  localparam longint unsigned POLL_ID = 64'h0000_5EED_0000_0001;
  localparam int unsigned ORDERS = 2;

  function new();
    super.new("review_clear_hold_polls", 20, 200, 200_000);
  endfunction

  virtual task body();
    longint unsigned hold;
    longint unsigned start;
    int unsigned     polls;
    bit              stop;

    snapshot();
    e.build(AGAIN);
    e.build(POLLED);
    void'(e.add(POLLED, SIDE_ASK, POLL_ID, 700, 9));
    e.settle();

    // Three CLEARs put three stale epochs of the instrument on the list, and
    // the fourth waits for the round of the third, with messages behind it.
    // The order is polled all the while.
    e.apb.write_ok(REG_ORDER_ID_LO, POLL_ID[31:0]);
    polls = 0;
    stop  = 1'b0;
    input_hold_max = 0;
    start = cycle_count;
    fork
      begin
        while (!stop) begin
          e.apb.write_ok(REG_ORDER_ID_HI, POLL_ID[63:32]);
          polls++;
        end
      end
      begin
        for (int unsigned round = 0; round < 3; round++) begin
          for (int unsigned index = 0; index < ORDERS; index++) begin
            void'(e.add(AGAIN, SIDE_BID, 64'hA000 + index, 100 + round, 5 + index, 1'b1, 0));
          end
          void'(e.clear(AGAIN, 1'b1, 0));
        end
        void'(e.clear(AGAIN, 1'b1, 0));
        for (int unsigned index = 0; index < ORDERS + 1; index++) begin
          void'(e.add(AGAIN, SIDE_ASK, 64'hA100 + index, 300, 1 + index, 1'b1, 0));
        end
        e.settle();
        stop = 1'b1;
      end
    join
    hold = input_hold_max;
    $display("review_clear_hold_polls: %0d polls, input held at most %0d cycles in %0d",
             polls, hold, cycle_count - start);
    if (hold > CLEAR_HOLD_TARGET) begin
      fail($sformatf("input held %0d cycles by a CLEAR under order polls, more than %0d", hold,
                     CLEAR_HOLD_TARGET));
    end

    expect_counter(CNT_CLEAR, 4, "held CLEAR");
    expect_counter(CNT_DUPLICATE, 0, "held CLEAR");
    check_order(POLL_ID, 1'b1, POLLED, "polled order");
    for (int unsigned index = 0; index < ORDERS; index++) begin
      check_order(64'hA000 + index, 1'b0, 0, "dropped by the CLEARs");
      check_order(64'hA100 + index, 1'b1, AGAIN, "added after the held CLEAR");
    end
    check_book(AGAIN, SIDE_ASK, 1, 0, 1'b1, 1'b0, 1'b0, "held CLEAR");
  endtask
endclass

// CLEARs of different instruments back to back, against ADDs back to back.
// No stall of the specification applies to either while the list has room.
class test_review_clear_burst extends test_base;
  localparam int unsigned FIRST = 250;
  localparam int unsigned COUNT = 12;
  localparam longint unsigned BASE = 64'hC1EA_0000;

  function new();
    super.new("review_clear_burst", 0, 20, 100_000);
  endfunction

  function automatic longint unsigned span(input int unsigned mark);
    return accepted[mark+COUNT-1].cycle - accepted[mark].cycle;
  endfunction

  virtual task body();
    int unsigned     mark;
    longint unsigned add_span;
    longint unsigned clear_span;
    longint unsigned bound;

    snapshot();
    e.wait_sweep();
    bound = 2 * (COUNT - 1) + 2;

    // ADDs of new ids, one slot each
    mark = accepted.size();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.add(FIRST, SIDE_BID, BASE + index, 100 + index, 1, 1'b1, 0));
    end
    e.settle();
    add_span = span(mark);

    // CLEARs of twelve instruments, so the list never fills
    mark = accepted.size();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.clear(FIRST + 1 + index, 1'b1, 0));
    end
    e.settle();
    clear_span = span(mark);

    $display("review_clear_burst: %0d ADDs accepted in %0d cycles, %0d CLEARs in %0d cycles",
             COUNT, add_span, COUNT, clear_span);
    if (add_span > bound) begin
      fail($sformatf("%0d ADDs took %0d cycles to enter, more than %0d", COUNT, add_span, bound));
    end
    if (clear_span > bound) begin
      fail($sformatf("%0d CLEARs with room on the list took %0d cycles to enter, more than %0d",
                     COUNT, clear_span, bound));
    end
    expect_counter(CNT_CLEAR, COUNT, "CLEAR burst");
    expect_counter(CNT_ADD, COUNT, "CLEAR burst");
  endtask
endclass

// Second CLEARs of eight instruments land one slot apart around the end of
// each list entry's first round, so that one restarts an entry in the slot
// of its last sweep step and its neighbours meet the entry just before and
// just after it leaves. The orders of both epochs must stay dropped, also
// after every entry has left the list.
class test_review_clear_round_edge extends test_base;
  localparam int unsigned FIRST = 270;
  localparam int unsigned COUNT = 8;
  localparam int unsigned OTHER = 290;
  localparam int unsigned ROUND_CYCLES = 2 * TB_BUCKETS;
  localparam int unsigned EARLY_SLOTS = 4;
  localparam longint unsigned OLD_BASE = 64'h0BAD_0000;
  localparam longint unsigned MID_BASE = 64'h0BAD_1000;
  localparam longint unsigned NEW_BASE = 64'h0BAD_2000;

  function new();
    super.new("review_clear_round_edge", 20, 400, 200_000);
  endfunction

  virtual task body();
    int unsigned     first_mark;
    int unsigned     second_mark;
    longint unsigned target;
    longint signed   offset;

    snapshot();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.publish(FIRST + index));
    end
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.add(FIRST + index, SIDE_BID, OLD_BASE + index, 500, 3));
      void'(e.add(FIRST + index, SIDE_ASK, OLD_BASE + 16 + index, 510, 4));
    end
    e.settle();

    // First CLEARs, four cycles apart, which is the rate of CLEARs
    first_mark = accepted.size();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.clear(FIRST + index, 1'b1, index == 0 ? 0 : 3));
    end
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.add(FIRST + index, SIDE_BID, MID_BASE + index, 520, 2, 1'b1, 0));
    end
    e.settle();

    // Second CLEARs six cycles apart, from four slots before the first
    // entry's round ends
    target = accepted[first_mark].cycle + ROUND_CYCLES - 2 * EARLY_SLOTS - 1;
    while (cycle_count < target) begin
      e.cycles(1);
    end
    second_mark = accepted.size();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.clear(FIRST + index, 1'b1, index == 0 ? 0 : 5));
    end
    e.settle();
    for (int unsigned index = 0; index < COUNT; index++) begin
      offset = longint'(accepted[second_mark+index].cycle) -
          longint'(accepted[first_mark+index].cycle) - longint'(ROUND_CYCLES);
      $display("review_clear_round_edge: instrument %0d second CLEAR %0d cycles from its round end",
               FIRST + index, offset);
    end

    for (int unsigned index = 0; index < COUNT; index++) begin
      check_order(OLD_BASE + index, 1'b0, 0, "first epoch after the second CLEAR");
      check_order(MID_BASE + index, 1'b0, 0, "second epoch after the second CLEAR");
    end

    // Once every entry has left, no dropped order may come back
    e.cycles(ROUND_CYCLES + 200);
    for (int unsigned index = 0; index < COUNT; index++) begin
      check_order(OLD_BASE + index, 1'b0, 0, "first epoch after the list emptied");
      check_order(MID_BASE + index, 1'b0, 0, "second epoch after the list emptied");
      void'(e.add(OTHER, SIDE_ASK, OLD_BASE + 16 + index, 900 + index, 1, 1'b1, 0));
      void'(e.add(OTHER, SIDE_BID, MID_BASE + index, 800 - index, 1, 1'b1, 0));
      void'(e.add(FIRST + index, SIDE_BID, NEW_BASE + index, 530, 6, 1'b1, 0));
    end
    e.settle();
    expect_counter(CNT_DUPLICATE, 0, "ids of dropped orders");
    expect_counter(CNT_CLEAR, 2 * COUNT, "round edge");
    for (int unsigned index = 0; index < COUNT; index++) begin
      check_order(MID_BASE + index, 1'b1, OTHER, "id taken again under another instrument");
      check_order(NEW_BASE + index, 1'b1, FIRST + index, "order after both CLEARs");
      check_book(FIRST + index, SIDE_BID, 1, 0, 1'b1, 1'b0, 1'b0, "after both CLEARs");
      check_book(FIRST + index, SIDE_ASK, 0, 0, 1'b1, 1'b0, 1'b0, "after both CLEARs");
    end
  endtask
endclass

// Window writes set up zero to five cycles after a message on the same side,
// for every message kind, in half of the cases behind two more messages on
// the row. The model
// checks each copy against the states that the window rules allow.
class test_review_window_edges extends test_base;
  localparam int unsigned INSTR = 300;
  localparam int unsigned KINDS = 8;
  localparam int unsigned OFFSETS = 6;
  localparam longint unsigned BASE = 64'h0ED6_0000;

  longint unsigned next_id;

  function new();
    super.new("review_window_edges", 150, 1500, 200_000);
  endfunction

  function automatic longint unsigned fresh();
    next_id++;
    return next_id;
  endfunction

  // The window of the message's side, or of its order
  task automatic look(
    input bit              book_window,
    input side_e           side,
    input longint unsigned order_id
  );
    book_t  copy;
    order_t info;

    if (book_window) begin
      e.book(INSTR, side, copy);
    end else begin
      e.order(order_id, info);
    end
  endtask

  virtual task body();
    longint unsigned order_id;
    side_e           side;
    bit              book_window;

    next_id = BASE;
    snapshot();
    e.build(INSTR);
    for (int unsigned index = 0; index < 6; index++) begin
      void'(e.add(INSTR, SIDE_BID, fresh(), 1000 - index, 10 + index));
      void'(e.add(INSTR, SIDE_ASK, fresh(), 1010 + index, 20 + index));
    end
    e.settle();

    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
        for (int unsigned run = 0; run < 2; run++) begin
          book_window = run[0];
          side        = side_e'(offset % 2);

          // The order the message works on, on a level of its own
          order_id = fresh();
          void'(e.add(INSTR, side, order_id, side == SIDE_BID ? 990 : 1020, 7));
          e.settle();

          // Three messages on the row first in every second case
          if ((kind + offset) % 2 == 1) begin
            void'(e.add(INSTR, side, fresh(), side == SIDE_BID ? 990 : 1020, 1, 1'b0, 0));
            void'(e.add(INSTR, side, fresh(), side == SIDE_BID ? 999 : 1011, 2, 1'b0, 0));
          end
          case (kind)
            0: void'(e.add(INSTR, side, fresh(), side == SIDE_BID ? 989 : 1021, 5, 1'b1, 0));
            1: void'(e.add(INSTR, side, fresh(), side == SIDE_BID ? 990 : 1020, 5, 1'b1, 0));
            2: void'(e.modify(INSTR, order_id, side == SIDE_BID ? 990 : 1020, 9, 1'b1, 0));
            3: void'(e.modify(INSTR, order_id, side == SIDE_BID ? 1003 : 1007, 9, 1'b1, 0));
            4: void'(e.reduce(INSTR, order_id, 3, 1'b1, 0));
            5: void'(e.delete_order(INSTR, order_id, 1'b1, 0));
            6: void'(e.clear(INSTR, 1'b1, 0));
            default: void'(e.publish(INSTR, 1'b1, 0));
          endcase
          e.cycles(offset);
          look(book_window, side, order_id);
          e.settle();

          // Put the book back after a CLEAR
          if (kind == 6) begin
            e.build(INSTR);
            for (int unsigned index = 0; index < 6; index++) begin
              void'(e.add(INSTR, SIDE_BID, fresh(), 1000 - index, 10 + index));
              void'(e.add(INSTR, SIDE_ASK, fresh(), 1010 + index, 20 + index));
            end
            e.settle();
          end
        end
      end
    end
    expect_counter(CNT_NOT_FOUND, 0, "window edges");
    expect_counter(CNT_DUPLICATE, 0, "window edges");
  endtask
endclass

// PUBLISH packets, an exhaustion that turns a held event, and CLEAR and
// PUBLISH snapshots, all with the output stalling. Every step must drain
// once the output runs again.
class test_review_publish_stall extends test_base;
  localparam int unsigned FIRST = 310;
  localparam int unsigned DEEP = 320;
  localparam longint unsigned BASE = 64'h0F0F_0000;
  localparam int unsigned STALL_LIMIT = 4000;

  function new();
    super.new("review_publish_stall", 400, 300, 300_000);
  endfunction

  task automatic finish_step(input string what);
    int unsigned owed;

    e.sink.ready_percent = 100;
    e.settle_within(STALL_LIMIT, owed);
    if (owed != 0) begin
      fail($sformatf("%s: %0d events and messages outstanding after %0d cycles", what, owed,
                     STALL_LIMIT));
    end
  endtask

  function automatic int unsigned price(input int unsigned index);
    return 3000 - 2 * index;
  endfunction

  virtual task body();
    snapshot();
    e.wait_sweep();

    for (int unsigned ready = 10; ready <= 70; ready += 30) begin
      // Two and four PUBLISHes in one packet, and one closed by a
      // malformed message
      e.sink.ready_percent = ready;
      void'(e.publish(FIRST, 1'b0, 0));
      void'(e.publish(FIRST + 1, 1'b1, 0));
      for (int unsigned index = 0; index < 4; index++) begin
        void'(e.publish(FIRST + 2 + index, index == 3, 0));
      end
      void'(e.publish(FIRST + 6, 1'b0, 0));
      void'(e.send(e.make(4'd12, FIRST + 6, SIDE_BID, 0, 0, 0), 1'b1, 0));
      finish_step($sformatf("PUBLISH packets at %0d %% ready", ready));

      // Snapshots of one instrument back to back in one open packet
      e.sink.ready_percent = ready;
      for (int unsigned round = 0; round < 3; round++) begin
        void'(e.clear(FIRST + 10 + round + ready / 10, 1'b0, 0));
        for (int unsigned index = 0; index < 20; index++) begin
          void'(e.add(FIRST + 10 + round + ready / 10, side_e'(index % 2),
                      BASE + 64 * round + index + 1000 * ready,
                      side_e'(index % 2) == SIDE_BID ? 500 - index : 600 + index, 1 + index,
                      1'b0, 0));
        end
        void'(e.publish(FIRST + 10 + round + ready / 10, round == 2, 0));
      end
      finish_step($sformatf("snapshots at %0d %% ready", ready));
    end

    // Exhaustion by a MODIFY whose order goes deep, with the output held
    e.build(DEEP);
    for (int unsigned index = 0; index < NUM_ROW_LEVELS; index++) begin
      void'(e.add(DEEP, SIDE_BID, BASE + 5000 + index, price(index), 10 + index));
    end
    void'(e.add(DEEP, SIDE_BID, BASE + 5100, 100, 1));
    for (int unsigned index = NUM_ROW_LEVELS - 1; index >= NUM_EVENT_LEVELS; index--) begin
      void'(e.delete_order(DEEP, BASE + 5000 + index));
    end
    e.settle();
    check_book(DEEP, SIDE_BID, 16, 1, 1'b0, 1'b0, 1'b0, "16 levels and a deep order");
    e.sink.ready_percent = 0;
    void'(e.add(DEEP, SIDE_ASK, BASE + 5200, 4000, 3, 1'b0, 0));
    void'(e.modify(DEEP, BASE + 5000 + 3, 50, 5, 1'b0, 0));
    void'(e.add(DEEP, SIDE_ASK, BASE + 5201, 4001, 3, 1'b1, 0));
    e.cycles(100);
    finish_step("exhaustion under a held output");
    check_book(DEEP, SIDE_BID, 15, 2, 1'b0, 1'b1, 1'b1, "exhaustion under a held output");
    expect_counter(CNT_EXHAUSTED, 1, "exhaustion under a held output");
  endtask
endclass

// One bucket pair filled by an instrument that is then cleared: the ways of
// the old epoch count as free at once, in the slots right after the CLEAR
// and before the sweep has been past the pair
class test_review_full_after_clear extends test_base;
  localparam int unsigned OWNER = 330;
  localparam int unsigned TAKER = 331;

  function new();
    super.new("review_full_after_clear", 30, 200, 100_000);
  endfunction

  virtual task body();
    longint unsigned ids[$];
    order_t          info;

    snapshot();
    e.build(OWNER);
    e.build(TAKER);
    colliding_ids(2 * NUM_WAYS + 1, ids);

    // Sixteen orders fill the pair, and the next ADD finds it full
    for (int unsigned index = 0; index < 2 * NUM_WAYS; index++) begin
      void'(e.add(OWNER, side_e'(index % 2), ids[index], 400 + index % 4, 1 + index, 1'b1, 0));
    end
    void'(e.add(TAKER, SIDE_BID, ids[2*NUM_WAYS], 200, 1, 1'b1, 0));

    // The CLEAR frees all sixteen ways for the ADDs in the next slots
    void'(e.clear(OWNER, 1'b1, 0));
    void'(e.add(TAKER, SIDE_BID, ids[2*NUM_WAYS], 200, 1, 1'b1, 0));
    for (int unsigned index = 0; index < 2 * NUM_WAYS - 1; index++) begin
      void'(e.add(TAKER, side_e'(index % 2), ids[index], 210 + index % 3, 2 + index, 1'b1, 0));
    end
    void'(e.add(TAKER, SIDE_ASK, ids[2*NUM_WAYS-1], 220, 3, 1'b1, 0));
    e.settle();
    expect_counter(CNT_FULL, 2, "pair full before and after the CLEAR");
    expect_counter(CNT_DUPLICATE, 0, "pair full before and after the CLEAR");
    check_order(ids[2*NUM_WAYS], 1'b1, TAKER, "first ADD after the CLEAR");
    check_order(ids[0], 1'b1, TAKER, "id of a cleared order");
    check_order(ids[2*NUM_WAYS-1], 1'b0, 0, "ADD into the full pair");
    e.order(ids[2*NUM_WAYS], info);
    if (info.bank != 0) begin
      fail($sformatf("first ADD after the CLEAR went to bank %0d, both buckets held no live order",
                     info.bank));
    end
    check_book(OWNER, SIDE_BID, 0, 0, 1'b1, 1'b0, 1'b0, "cleared owner");
    check_book(TAKER, SIDE_BID, 4, 0, 1'b0, 1'b1, 1'b1, "taker marked by its FULL");

    // The pair empties and fills again under the owner
    for (int unsigned index = 0; index <= 2 * NUM_WAYS; index++) begin
      if (index != 2 * NUM_WAYS - 1) begin
        void'(e.delete_order(TAKER, ids[index], 1'b1, 0));
      end
    end
    e.build(OWNER);
    for (int unsigned index = 0; index < 2 * NUM_WAYS; index++) begin
      void'(e.add(OWNER, SIDE_ASK, ids[index], 600 + index, 1, 1'b1, 0));
    end
    e.settle();
    expect_counter(CNT_NOT_FOUND, 0, "pair emptied");
    expect_counter(CNT_FULL, 2, "pair filled again");
  endtask
endclass

// Window writes set up just after a CLEAR_ALL, which complete either before
// its sweep with the old state or after it with the empty one
class test_review_clear_all_windows extends test_base;
  localparam int unsigned INSTR = 340;
  localparam longint unsigned ORDER = 64'h0CA1_1000;

  function new();
    super.new("review_clear_all_windows", 10, 100, 100_000);
  endfunction

  virtual task body();
    book_t  copy;
    order_t info;

    snapshot();
    for (int unsigned round = 0; round < 2; round++) begin
      e.build(INSTR);
      void'(e.add(INSTR, SIDE_BID, ORDER + round, 100, 5, 1'b0, 0));
      void'(e.add(INSTR, SIDE_BID, ORDER + 8 + round, 101, 6, 1'b1, 0));
      e.settle();
      void'(e.add(INSTR, SIDE_BID, ORDER + 16 + round, 99, 7, 1'b0, 0));
      void'(e.clear_all(round == 0, 0));
      void'(e.add(INSTR, SIDE_ASK, ORDER + 24 + round, 300, 8, 1'b1, 0));
      e.cycles(1 + 2 * round);
      if (round == 0) begin
        e.book(INSTR, SIDE_BID, copy);
      end else begin
        e.order(ORDER + round, info);
      end
      e.settle();
      e.wait_sweep();
      check_order(ORDER + round, 1'b0, 0, "order before the CLEAR_ALL");
      check_order(ORDER + 24 + round, 1'b1, INSTR, "order after the CLEAR_ALL");
      check_book(INSTR, SIDE_BID, 0, 0, 1'b1, 1'b0, 1'b0, "after the CLEAR_ALL");
    end
    expect_counter(CNT_CLEAR_ALL, 2, "CLEAR_ALL windows");
  endtask
endclass

// The sweep steps on a bucket in the slot right after an ADD that writes a
// new order into that bucket, over a dead way of a cleared instrument. After
// reset the sweep starts at bucket 0 with the first list entry, and an ADD in
// the sweep's tile stops it for its own slot, so ADDs into buckets 0, 1, 2
// and so on, each followed by a close slot, meet the sweep in every pair.
class test_review_sweep_meets_add extends test_base;
  localparam int unsigned CLEARED = 350;
  localparam int unsigned ADDER = 351;
  localparam int unsigned STEPS = 24;

  function new();
    super.new("review_sweep_meets_add", 40, 300, 100_000);
  endfunction

  function automatic longint unsigned id_in_bucket(input int unsigned bucket);
    logic [63:0]     x;
    longint unsigned order_id;

    x = {$urandom, $urandom};
    x[TB_BUCKET_W-1:0] = '0;
    x[TB_BUCKET_W-1:0] = TB_BUCKET_W'(bucket ^ fold(x, TB_BUCKETS));
    order_id = spec_unmix(0, x);
    if (tio_obb_model_bucket(0, order_id) != bucket) begin
      fail($sformatf("id 0x%016h is in bank 0 bucket %0d, not %0d", order_id,
                     tio_obb_model_bucket(0, order_id), bucket));
    end
    return order_id;
  endfunction

  virtual task body();
    longint unsigned dead[STEPS];
    longint unsigned fresh[STEPS];
    order_t          info;

    snapshot();
    e.build(CLEARED);
    e.build(ADDER);
    for (int unsigned bucket = 0; bucket < STEPS; bucket++) begin
      dead[bucket]  = id_in_bucket(bucket);
      fresh[bucket] = id_in_bucket(bucket);
      void'(e.add(CLEARED, SIDE_BID, dead[bucket], 700 + bucket, 1, 1'b1, 0));
    end
    e.settle();

    // The first CLEAR since reset starts the sweep at bucket 0
    void'(e.clear(CLEARED, 1'b0, 0));
    for (int unsigned bucket = 0; bucket < STEPS; bucket++) begin
      void'(e.add(ADDER, side_e'(bucket % 2), fresh[bucket], 800 + bucket, 2 + bucket, 1'b0, 0));
      void'(e.send(e.make(4'd11, ADDER, SIDE_BID, 0, 0, 0), 1'b1, 0));
    end
    e.settle();
    expect_counter(CNT_MALFORMED, STEPS, "close slots");
    expect_counter(CNT_FULL, 0, "ADDs over dead ways");

    for (int unsigned bucket = 0; bucket < STEPS; bucket++) begin
      e.order(fresh[bucket], info);
      if (!info.found || info.instr != ADDER || info.bank != 0) begin
        fail($sformatf("order in bucket %0d: found=%0d instr %0d bank %0d, expected in bank 0",
                       bucket, info.found, info.instr, info.bank));
      end
    end
    for (int unsigned bucket = 0; bucket < STEPS; bucket++) begin
      void'(e.delete_order(ADDER, fresh[bucket], 1'b1, 0));
    end
    e.settle();
    expect_counter(CNT_NOT_FOUND, 0, "orders written as the sweep passed");
    check_book(ADDER, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "every order removed");
  endtask
endclass
