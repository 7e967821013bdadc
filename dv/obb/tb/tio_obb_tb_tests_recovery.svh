// Recovery pops that meet post tries of a full FIFO, and CLEARs that meet the
// leave of their clear list entry

// Pops of a full FIFO while post tries are in flight, at offsets from 0 to
// 15 cycles after the marking messages and behind other traffic. The model
// keeps every order of pop and try that the ports allow and checks each read
// against them, so the test counts the pops that met a try and which order
// each round showed, and reads the posted bit of every marked instrument.
class test_recovery_race extends test_base;
  localparam int unsigned FIRST = 1200;
  localparam int unsigned ROUNDS = 48;
  localparam int unsigned COUNT = RECOVERY_DEPTH + 3 * ROUNDS;
  localparam int unsigned OTHER = 1500;
  localparam int unsigned MIN_MEETS = 20;
  localparam longint unsigned UNKNOWN = 64'hBAD0_0000;
  localparam longint unsigned OTHER_IDS = 64'h0A11_0000;

  int unsigned next_instr;

  function new();
    super.new("recovery_race", COUNT * PUBLISH_EVENTS, 2000, 600_000);
  endfunction

  // A DELETE of an unknown id marks a built instrument and tries to post it
  function automatic int unsigned mark_next();
    int unsigned instr;

    instr = next_instr;
    next_instr++;
    void'(e.delete_order(instr, UNKNOWN + instr, 1'b1, 0));
    return instr;
  endfunction

  task automatic fill();
    logic [APB_DATA_W-1:0] status;

    forever begin
      read_status(status);
      if (status[12:8] >= RECOVERY_DEPTH) begin
        break;
      end
      repeat (RECOVERY_DEPTH - status[12:8]) begin
        void'(mark_next());
      end
      e.settle();
    end
  endtask

  virtual task body();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] status;
    int unsigned           marked[$];
    int unsigned           overflow_before;
    int unsigned           overflow_after;
    int unsigned           counted;
    int unsigned           pushed;
    int unsigned           tries;
    int unsigned           pop_first;
    int unsigned           try_first;
    int unsigned           meets;
    book_t                 copy;

    enable_irq();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.publish(FIRST + index));
      if (index % 16 == 15) begin
        e.msgs.wait_below(8);
      end
    end
    void'(e.publish(OTHER));
    e.settle();
    snapshot();
    next_instr = FIRST;
    meets      = tio_obb_model_recovery_meets();
    pop_first  = 0;
    try_first  = 0;

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      fill();
      e.read_counter(CNT_RECOVERY_OVERFLOW, overflow_before);

      // Other traffic ahead of the tries moves them later
      for (int unsigned index = 0; index < round % 4; index++) begin
        void'(e.add(OTHER, side_e'(index % 2), OTHER_IDS + 4 * round + index,
                    index % 2 == 0 ? 100 - round : 200 + round, 1 + index, 1'b1, 0));
      end
      tries = 1 + round % 2;
      marked.delete();
      for (int unsigned index = 0; index < tries; index++) begin
        marked.push_back(mark_next());
      end
      e.cycles(round % 16);
      e.apb.read_ok(REG_RECOVERY, value);
      if (value[31] !== 1'b1) begin
        fail($sformatf("round %0d: RECOVERY reads 0x%08h from a full FIFO", round, value));
      end
      e.settle();

      // Every try either took the place that the pop freed or was counted
      e.read_counter(CNT_RECOVERY_OVERFLOW, overflow_after);
      read_status(status);
      counted = overflow_after - overflow_before;
      pushed  = int'(status[12:8]) - (RECOVERY_DEPTH - 1);
      if (counted + pushed != tries || pushed > 1) begin
        fail($sformatf("round %0d: %0d tries, %0d counted and %0d posted", round, tries, counted,
                       pushed));
      end
      if (pushed == 1) begin
        pop_first++;
      end else begin
        try_first++;
      end
      foreach (marked[index]) begin
        e.book(marked[index], SIDE_BID, copy);
      end
    end

    meets = tio_obb_model_recovery_meets() - meets;
    $display("recovery_race: %0d rounds, %0d pops met a post try of a full FIFO, pop first in %0d, try first in %0d",
             ROUNDS, meets, pop_first, try_first);
    if (meets < MIN_MEETS) begin
      fail($sformatf("only %0d pops met a post try of a full FIFO, at least %0d wanted", meets,
                     MIN_MEETS));
    end
    if (pop_first == 0 || try_first == 0) begin
      fail("the offsets did not reach both orders of pop and try");
    end
    if (next_instr > FIRST + COUNT) begin
      fail($sformatf("%0d instruments marked, only %0d built", next_instr - FIRST, COUNT));
    end

    // The rest of the FIFO, in order
    do begin
      e.apb.read_ok(REG_RECOVERY, value);
    end while (value[31] === 1'b1);
    expect_recovery_level(0, "drained");
  endtask
endclass

// CLEARs of a listed instrument at every offset across the cycle in which
// its entry leaves the clear list. A CLEAR_ALL empties the list and puts
// the sweep at pair 0, and an idle block steps the sweep once a slot, so an
// entry leaves one round (2 x BUCKETS cycles) after its CLEAR. Each batch
// clears a first instrument, which starts the sweep, and then 14 more 9
// cycles apart, so that their handshakes alternate between the two phases
// of the slot cadence. Each of the 14 gets an order and a second CLEAR one
// round after its first plus an offset, the same offset for each pair of
// phases. The order added between the two CLEARs must be gone whichever side
// of the leave the second CLEAR lands on, which the model checks through the
// order window.
class test_clear_leave extends test_base;
  localparam int unsigned FIRST = 1600;
  localparam int unsigned BATCHES = 3;
  localparam int unsigned TRIALS = 14;
  localparam int unsigned SPACING = 9;
  localparam int unsigned ROUND = 2 * TB_BUCKETS;
  localparam int EARLIEST = -7;
  localparam int unsigned ORDER_TILE = TB_BUCKETS / TILE_DEPTH - 1;

  function new();
    super.new("clear_leave", 0, 200, 200_000);
  endfunction

  // Sends one message with its handshake as close to the target cycle as the
  // driver allows, and returns the handshake cycle
  task automatic send_at(
    input  longint unsigned target,
    input  msg_t            msg,
    output longint unsigned accepted
  );
    longint unsigned count;

    while (cycle_count + 2 < target) begin
      e.cycles(1);
    end
    count = accept_count;
    void'(e.send(msg, 1'b1, 0));
    while (accept_count == count) begin
      e.cycles(1);
    end
    accepted = last_accept_cycle;
  endtask

  virtual task body();
    longint unsigned ids[$];
    longint unsigned first_clear[TRIALS];
    longint unsigned accepted;
    longint unsigned start;
    int unsigned     instr;
    int unsigned     phase;
    int              offset;
    bit              tried[int][2];
    int              lowest;
    int              highest;

    // Orders in the last tile, which the sweep reaches only at the end of a
    // round, so that their slots never hold up a sweep step
    tile_ids(ORDER_TILE, BATCHES * TRIALS, ids);
    snapshot();

    for (int unsigned batch = 0; batch < BATCHES; batch++) begin
      void'(e.clear_all(1'b1, 0));
      e.settle();
      e.wait_sweep();
      e.cycles(16);

      start = cycle_count + 8;
      send_at(start, e.make(MSG_CLEAR, FIRST, SIDE_BID, 0, 0, 0), accepted);
      for (int unsigned index = 0; index < TRIALS; index++) begin
        instr = FIRST + 1 + index;
        send_at(start + SPACING * (index + 1), e.make(MSG_CLEAR, instr, SIDE_BID, 0, 0, 0),
                accepted);
        first_clear[index] = accepted;
        void'(e.add(instr, SIDE_BID, ids[batch * TRIALS + index], 1000 + index, 1 + index, 1'b1,
                    0));
        e.msgs.wait_idle();
      end
      for (int unsigned index = 0; index < TRIALS; index++) begin
        instr  = FIRST + 1 + index;
        offset = EARLIEST + int'(batch * TRIALS / 2 + index / 2);
        send_at(longint'(first_clear[index] + ROUND) + offset,
                e.make(MSG_CLEAR, instr, SIDE_BID, 0, 0, 0), accepted);
        phase = int'((first_clear[index] - first_clear[0]) % 2);
        tried[int'(accepted - first_clear[index]) - int'(ROUND)][phase] = 1'b1;
      end
      e.settle();

      for (int unsigned index = 0; index < TRIALS; index++) begin
        check_order(ids[batch * TRIALS + index], 1'b0, 0,
                    $sformatf("batch %0d, order added between the CLEARs of %0d", batch,
                              FIRST + 1 + index));
      end
    end

    // Every offset of the window in both phases. The driver can land a
    // handshake a cycle after its target, so the ends are left out.
    lowest  = EARLIEST + 1;
    highest = EARLIEST + int'(BATCHES * TRIALS / 2) - 2;
    $display("clear_leave: second CLEARs %0d to %0d cycles after a round, in both phases",
             lowest, highest);
    for (int offset_wanted = lowest; offset_wanted <= highest; offset_wanted++) begin
      for (int unsigned phase_wanted = 0; phase_wanted < 2; phase_wanted++) begin
        if (!tried.exists(offset_wanted) || !tried[offset_wanted][phase_wanted]) begin
          fail($sformatf("no second CLEAR %0d cycles after a round in phase %0d", offset_wanted,
                         phase_wanted));
        end
      end
    end
    expect_counter(CNT_CLEAR, BATCHES * (2 * TRIALS + 1), "clear_leave");
    expect_counter(CNT_ADD, BATCHES * TRIALS, "clear_leave");
    expect_counter(CNT_DUPLICATE, 0, "clear_leave");
  endtask
endclass

// Post tries of the two slots of MODIFY and PUBLISH against a full recovery
// FIFO. Each step marks an instrument of its own that was not marked before,
// and no RECOVERY read comes between, so every try of the step is counted.
// A MODIFY tries twice when it marks in its first slot (id not found, or an
// overflow of its first level operation) and once when it marks only in its
// second (an overflow of its add step, or exhaustion). A PUBLISH tries twice
// when its bid side is exhausted and once when only its ask side is.
class test_recovery_slots extends test_base;
  localparam int unsigned FILL = 1800;
  localparam int unsigned MISSING = 1820;
  localparam int unsigned DEEP = 1821;
  localparam int unsigned SAME_PRICE = 1822;
  localparam int unsigned ADD_STEP = 1823;
  localparam int unsigned ASK_EXHAUSTED = 1824;
  localparam int unsigned BID_EXHAUSTED = 1825;
  localparam int unsigned BOTH_EXHAUSTED = 1826;
  localparam int unsigned UNDERFLOW = 1827;
  localparam longint unsigned BASE = 64'h5107_0000_0000;
  localparam int unsigned NEAR_MAX = QTY_MAX - 1;
  localparam int unsigned HALF = 32'h8000_0000;
  localparam int unsigned PUBLISHES = RECOVERY_DEPTH + 5 + 3;

  int unsigned tries;
  int unsigned exhausted;
  int unsigned overflows;
  int unsigned not_found;

  function new();
    super.new("recovery_slots", PUBLISHES * PUBLISH_EVENTS, 150, 300_000);
  endfunction

  function automatic longint unsigned order_id(
    input int unsigned instr,
    input side_e       side,
    input int unsigned index
  );
    return BASE + (longint'(instr) << 12) + (longint'(side) << 8) + index;
  endfunction

  function automatic int unsigned row_price(
    input side_e       side,
    input int unsigned index
  );
    return side == SIDE_BID ? 3000 - 2 * index : 1000 + 2 * index;
  endfunction

  // 32 levels and a deep order, then the worst levels deleted down to the
  // given count
  function automatic void deep_side(
    input int unsigned instr,
    input side_e       side,
    input int unsigned levels
  );
    for (int unsigned index = 0; index < NUM_ROW_LEVELS; index++) begin
      void'(e.add(instr, side, order_id(instr, side, index), row_price(side, index), 10 + index));
    end
    void'(e.add(instr, side, order_id(instr, side, 100), side == SIDE_BID ? 100 : 9000, 1));
    for (int unsigned index = NUM_ROW_LEVELS - 1; index >= levels; index--) begin
      void'(e.delete_order(instr, order_id(instr, side, index)));
    end
  endfunction

  // Three levels near the top, never exhausted
  function automatic void short_side(
    input int unsigned instr,
    input side_e       side
  );
    for (int unsigned index = 0; index < 3; index++) begin
      void'(e.add(instr, side, order_id(instr, side, index), row_price(side, index), 5 + index));
    end
  endfunction

  task automatic expect_state(
    input int unsigned instr,
    input side_e       side,
    input int unsigned n,
    input int unsigned deep,
    input bit          unbuilt,
    input bit          marked,
    input string       what
  );
    check_book(instr, side, n, deep, unbuilt, marked, 1'b0, what);
  endtask

  // Counts after one step, from the running totals of the expected deltas
  task automatic expect_step(
    input int unsigned step_tries,
    input int unsigned step_exhausted,
    input int unsigned step_overflows,
    input int unsigned step_not_found,
    input string       what
  );
    tries     += step_tries;
    exhausted += step_exhausted;
    overflows += step_overflows;
    not_found += step_not_found;
    e.settle();
    expect_counter(CNT_RECOVERY_OVERFLOW, tries, what);
    expect_counter(CNT_EXHAUSTED, exhausted, what);
    expect_counter(CNT_OVERFLOW, overflows, what);
    expect_counter(CNT_NOT_FOUND, not_found, what);
    expect_recovery_level(RECOVERY_DEPTH, what);
  endtask

  virtual task body();
    int unsigned filled[$];

    // Built instruments for the MODIFY steps
    e.build(MISSING);
    e.build(DEEP);
    e.build(SAME_PRICE);
    e.build(ADD_STEP);
    deep_side(DEEP, SIDE_BID, NUM_EVENT_LEVELS);
    void'(e.add(SAME_PRICE, SIDE_BID, order_id(SAME_PRICE, SIDE_BID, 0), 500, 1));
    void'(e.add(SAME_PRICE, SIDE_BID, order_id(SAME_PRICE, SIDE_BID, 1), 500, NEAR_MAX));
    void'(e.add(ADD_STEP, SIDE_BID, order_id(ADD_STEP, SIDE_BID, 0), 600, 1));
    void'(e.add(ADD_STEP, SIDE_BID, order_id(ADD_STEP, SIDE_BID, 1), 600, NEAR_MAX));
    void'(e.add(ADD_STEP, SIDE_BID, order_id(ADD_STEP, SIDE_BID, 2), 590, 5));

    // A level held at the limit while unbuilt, which counts OVERFLOW without
    // a marking, and then shrunk below its last order's quantity
    void'(e.add(UNDERFLOW, SIDE_BID, order_id(UNDERFLOW, SIDE_BID, 0), 800, HALF));
    void'(e.add(UNDERFLOW, SIDE_BID, order_id(UNDERFLOW, SIDE_BID, 1), 800, HALF));
    void'(e.publish(UNDERFLOW));
    void'(e.delete_order(UNDERFLOW, order_id(UNDERFLOW, SIDE_BID, 0)));

    // Snapshots for the PUBLISH steps, still unbuilt, so that their
    // exhaustion counts but marks nothing yet
    deep_side(ASK_EXHAUSTED, SIDE_ASK, NUM_EVENT_LEVELS - 1);
    short_side(ASK_EXHAUSTED, SIDE_BID);
    deep_side(BID_EXHAUSTED, SIDE_BID, NUM_EVENT_LEVELS - 1);
    short_side(BID_EXHAUSTED, SIDE_ASK);
    deep_side(BOTH_EXHAUSTED, SIDE_BID, NUM_EVENT_LEVELS - 1);
    deep_side(BOTH_EXHAUSTED, SIDE_ASK, NUM_EVENT_LEVELS - 1);
    e.settle();

    expect_state(DEEP, SIDE_BID, NUM_EVENT_LEVELS, 1, 1'b0, 1'b0, "row of 16 with a deep order");
    expect_state(SAME_PRICE, SIDE_BID, 1, 0, 1'b0, 1'b0, "level at the limit");
    expect_state(ADD_STEP, SIDE_BID, 2, 0, 1'b0, 1'b0, "level at the limit and one below");
    expect_state(UNDERFLOW, SIDE_BID, 1, 0, 1'b0, 1'b0, "level below its order");
    expect_state(ASK_EXHAUSTED, SIDE_ASK, NUM_EVENT_LEVELS - 1, 1, 1'b1, 1'b0, "unbuilt ask side");
    expect_state(BID_EXHAUSTED, SIDE_BID, NUM_EVENT_LEVELS - 1, 1, 1'b1, 1'b0, "unbuilt bid side");

    // Fill the FIFO
    for (int unsigned index = 0; index < RECOVERY_DEPTH; index++) begin
      void'(e.publish(FILL + index));
    end
    e.settle();
    for (int unsigned index = 0; index < RECOVERY_DEPTH; index++) begin
      void'(e.delete_order(FILL + index, order_id(FILL + index, SIDE_BID, 0)));
      filled.push_back(FILL + index);
    end
    e.settle();
    expect_recovery_level(RECOVERY_DEPTH, "FIFO filled");
    snapshot();
    tries     = 0;
    exhausted = 0;
    overflows = 0;
    not_found = 0;

    // MODIFY of an id that is not found: both slots
    void'(e.modify(MISSING, order_id(MISSING, SIDE_BID, 0), 700, 3));
    expect_step(2, 0, 0, 1, "MODIFY not found");
    expect_state(MISSING, SIDE_BID, 0, 0, 1'b0, 1'b1, "MODIFY not found");

    // MODIFY that moves the only order of level 3 below every level: the
    // remove step leaves 15 levels and the add step goes deep, so the side
    // is exhausted once both are done
    void'(e.modify(DEEP, order_id(DEEP, SIDE_BID, 3), 50, 5));
    expect_step(1, 1, 0, 0, "MODIFY exhausts its side");
    expect_state(DEEP, SIDE_BID, NUM_EVENT_LEVELS - 1, 2, 1'b0, 1'b1, "MODIFY exhausts its side");

    // MODIFY at the same price that takes the level past 2^32 - 1 in its
    // first level operation, and one whose remove step goes below zero
    void'(e.modify(SAME_PRICE, order_id(SAME_PRICE, SIDE_BID, 0), 500, 2));
    expect_step(2, 0, 1, 0, "MODIFY overflows its first step");
    expect_state(SAME_PRICE, SIDE_BID, 1, 0, 1'b0, 1'b1, "MODIFY overflows its first step");

    void'(e.modify(UNDERFLOW, order_id(UNDERFLOW, SIDE_BID, 1), 810, 4));
    expect_step(2, 0, 1, 0, "MODIFY underflows its first step");
    expect_state(UNDERFLOW, SIDE_BID, 1, 0, 1'b0, 1'b1, "MODIFY underflows its first step");

    // MODIFY whose add step lands on the level at the limit
    void'(e.modify(ADD_STEP, order_id(ADD_STEP, SIDE_BID, 2), 600, 1));
    expect_step(1, 0, 1, 0, "MODIFY overflows its add step");
    expect_state(ADD_STEP, SIDE_BID, 1, 0, 1'b0, 1'b1, "MODIFY overflows its add step");

    // PUBLISH with the ask side exhausted marks in its second slot, with the
    // bid side exhausted in its first
    void'(e.publish(ASK_EXHAUSTED));
    expect_step(1, 1, 0, 0, "PUBLISH, ask side exhausted");
    expect_state(ASK_EXHAUSTED, SIDE_ASK, NUM_EVENT_LEVELS - 1, 1, 1'b0, 1'b1,
                 "PUBLISH, ask side exhausted");

    void'(e.publish(BID_EXHAUSTED));
    expect_step(2, 1, 0, 0, "PUBLISH, bid side exhausted");
    expect_state(BID_EXHAUSTED, SIDE_BID, NUM_EVENT_LEVELS - 1, 1, 1'b0, 1'b1,
                 "PUBLISH, bid side exhausted");

    void'(e.publish(BOTH_EXHAUSTED));
    expect_step(2, 2, 0, 0, "PUBLISH, both sides exhausted");

    // Nothing else was counted, and the FIFO still holds the filling ones
    expect_counter(CNT_NO_LEVEL, 0, "recovery slots");
    expect_counter(CNT_DUPLICATE, 0, "recovery slots");
    expect_counter(CNT_FULL, 0, "recovery slots");
    expect_recovery(e, filled, "drain");
    expect_recovery_level(0, "drained");
  endtask
endclass
