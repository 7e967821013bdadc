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
