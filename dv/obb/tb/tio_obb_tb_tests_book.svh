// Opcodes and level book cases

// One instrument built, one order on each side
class test_smoke extends test_base;
  localparam int unsigned INSTR = 1;

  function new();
    super.new("smoke", 35, 4, 40_000);
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;

    snapshot();
    mark = beats.size();
    seq  = e.publish(INSTR);
    e.settle();
    expect_events(mark, PUBLISH_EVENTS, "smoke publish");
    check_publish(mark, INSTR, seq, 0, 0, "smoke publish");

    mark = beats.size();
    seq  = e.add(INSTR, SIDE_BID, 64'h11, 1000, 10);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_BID, 0, 10, INSTR, seq, 1'b1, "smoke bid");
    mark = beats.size();
    seq  = e.add(INSTR, SIDE_ASK, 64'h12, 1010, 20);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_ASK, 0, 20, INSTR, seq, 1'b1, "smoke ask");
    mark = beats.size();
    seq  = e.delete_order(INSTR, 64'h11);
    e.settle();
    check_event(mark, EV_DELETE, SIDE_BID, 0, 0, INSTR, seq, 1'b1, "smoke delete");
    expect_events(mark, 1, "smoke delete");

    expect_counter(CNT_ADD, 2, "smoke");
    expect_counter(CNT_DELETE, 1, "smoke");
    expect_counter(CNT_PUBLISH, 1, "smoke");
    expect_counter(CNT_EVENTS, PUBLISH_EVENTS + 3, "smoke");
  endtask
endclass

// Every opcode, with the events that each makes
class test_opcodes extends test_base;
  localparam int unsigned INSTR = 10;

  function new();
    super.new("opcodes", 73, 20, 80_000);
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;
    longint unsigned sweep;

    snapshot();
    e.build(INSTR);

    mark = beats.size();
    seq  = e.add(INSTR, SIDE_BID, 1001, 100, 5);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_BID, 0, 5, INSTR, seq, 1'b1, "ADD bid");

    mark = beats.size();
    seq  = e.add(INSTR, SIDE_ASK, 1002, 110, 7);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_ASK, 0, 7, INSTR, seq, 1'b1, "ADD ask");

    mark = beats.size();
    seq  = e.modify(INSTR, 1001, 100, 8);
    e.settle();
    expect_events(mark, 1, "MODIFY same price");
    check_event(mark, EV_UPDATE, SIDE_BID, 0, 8, INSTR, seq, 1'b1, "MODIFY same price");

    mark = beats.size();
    seq  = e.modify(INSTR, 1001, 101, 9);
    e.settle();
    expect_events(mark, 2, "MODIFY new price");
    check_event(mark, EV_DELETE, SIDE_BID, 0, 0, INSTR, seq, 1'b0, "MODIFY remove");
    check_event(mark + 1, EV_INSERT, SIDE_BID, 0, 9, INSTR, seq, 1'b1, "MODIFY add");

    mark = beats.size();
    seq  = e.reduce(INSTR, 1001, 4);
    e.settle();
    check_event(mark, EV_UPDATE, SIDE_BID, 0, 5, INSTR, seq, 1'b1, "REDUCE part");

    mark = beats.size();
    seq  = e.delete_order(INSTR, 1002);
    e.settle();
    check_event(mark, EV_DELETE, SIDE_ASK, 0, 0, INSTR, seq, 1'b1, "DELETE");

    mark = beats.size();
    seq  = e.reduce(INSTR, 1001, 5);
    e.settle();
    check_event(mark, EV_DELETE, SIDE_BID, 0, 0, INSTR, seq, 1'b1, "REDUCE all");
    check_order(1001, 1'b0, 0, "REDUCE all");

    // CLEAR drops the orders and makes the instrument unbuilt
    void'(e.add(INSTR, SIDE_BID, 1003, 50, 3));
    e.settle();
    mark = beats.size();
    void'(e.clear(INSTR));
    e.settle();
    expect_events(mark, 0, "CLEAR");
    check_order(1003, 1'b0, 0, "CLEAR");
    check_book(INSTR, SIDE_BID, 0, 0, 1'b1, 1'b0, 1'b0, "CLEAR");

    mark = beats.size();
    void'(e.add(INSTR, SIDE_BID, 1004, 60, 2));
    e.settle();
    expect_events(mark, 0, "ADD while unbuilt");
    mark = beats.size();
    seq  = e.publish(INSTR);
    e.settle();
    expect_events(mark, PUBLISH_EVENTS, "PUBLISH");
    check_publish(mark, INSTR, seq, 2, 0, "PUBLISH");

    // CLEAR_ALL holds the input for the sweep and leaves every instrument unbuilt
    mark = beats.size();
    ready_low_max = 0;
    void'(e.clear_all());
    void'(e.add(INSTR, SIDE_BID, 1004, 70, 4));
    e.settle();
    e.wait_sweep();
    sweep = ready_low_max;
    if (sweep < SWEEP_CYCLES) begin
      fail($sformatf("o_s_tready low for %0d cycles after CLEAR_ALL, shorter than the sweep", sweep));
    end
    expect_events(mark, 0, "CLEAR_ALL");
    check_order(1004, 1'b1, INSTR, "ADD after CLEAR_ALL");
    check_book(INSTR, SIDE_BID, 1, 0, 1'b1, 1'b0, 1'b0, "CLEAR_ALL");

    expect_counter(CNT_ADD, 5, "opcodes");
    expect_counter(CNT_MODIFY, 2, "opcodes");
    expect_counter(CNT_REDUCE, 2, "opcodes");
    expect_counter(CNT_DELETE, 1, "opcodes");
    expect_counter(CNT_CLEAR, 1, "opcodes");
    expect_counter(CNT_PUBLISH, 2, "opcodes");
    expect_counter(CNT_CLEAR_ALL, 1, "opcodes");
    expect_counter(CNT_MALFORMED, 0, "opcodes");
    $display("opcodes: o_s_tready low for %0d cycles after CLEAR_ALL", sweep);
  endtask
endclass

// The level table on both sides: append, update, insert, remove, change
// and delete without an incoming level
class test_level_cases extends test_base;
  localparam int unsigned INSTR = 11;

  function new();
    super.new("level_cases", 50, 20, 80_000);
  endfunction

  // Price at a distance from 1000 towards the best of the side
  function automatic int unsigned better(
    input side_e       side,
    input int unsigned offset
  );
    return side == SIDE_BID ? 1000 + offset : 1000 - offset;
  endfunction

  virtual task body();
    longint unsigned seq;
    longint unsigned base;
    int unsigned     mark;
    side_e           side;

    snapshot();
    e.build(INSTR);
    for (int s = 0; s < 2; s++) begin
      side = side_e'(s);
      base = 64'h100 * (s + 1);

      mark = beats.size();
      seq  = e.add(INSTR, side, base + 1, better(side, 10), 10);
      e.settle();
      check_event(mark, EV_INSERT, side, 0, 10, INSTR, seq, 1'b1, "append to empty");

      mark = beats.size();
      seq  = e.add(INSTR, side, base + 2, better(side, 0), 20);
      e.settle();
      check_event(mark, EV_INSERT, side, 1, 20, INSTR, seq, 1'b1, "append");

      mark = beats.size();
      seq  = e.add(INSTR, side, base + 3, better(side, 10), 5);
      e.settle();
      check_event(mark, EV_UPDATE, side, 0, 15, INSTR, seq, 1'b1, "add to a level");

      mark = beats.size();
      seq  = e.add(INSTR, side, base + 4, better(side, 5), 3);
      e.settle();
      check_event(mark, EV_INSERT, side, 1, 3, INSTR, seq, 1'b1, "insert");

      mark = beats.size();
      seq  = e.delete_order(INSTR, base + 3);
      e.settle();
      check_event(mark, EV_UPDATE, side, 0, 10, INSTR, seq, 1'b1, "remove, count above zero");

      mark = beats.size();
      seq  = e.modify(INSTR, base + 1, better(side, 10), 12);
      e.settle();
      check_event(mark, EV_UPDATE, side, 0, 12, INSTR, seq, 1'b1, "change");

      mark = beats.size();
      seq  = e.delete_order(INSTR, base + 4);
      e.settle();
      check_event(mark, EV_DELETE, side, 1, 0, INSTR, seq, 1'b1, "delete, no incoming level");

      mark = beats.size();
      seq  = e.modify(INSTR, base + 2, better(side, 20), 4);
      e.settle();
      expect_events(mark, 2, "MODIFY to a new best");
      check_event(mark, EV_DELETE, side, 1, 0, INSTR, seq, 1'b0, "MODIFY remove");
      check_event(mark + 1, EV_INSERT, side, 0, 4, INSTR, seq, 1'b1, "MODIFY add");

      mark = beats.size();
      seq  = e.reduce(INSTR, base + 1, 2);
      e.settle();
      check_event(mark, EV_UPDATE, side, 1, 10, INSTR, seq, 1'b1, "REDUCE part");

      mark = beats.size();
      seq  = e.reduce(INSTR, base + 1, 10);
      e.settle();
      check_event(mark, EV_DELETE, side, 1, 0, INSTR, seq, 1'b1, "REDUCE all");

      check_book(INSTR, side, 1, 0, 1'b0, 1'b0, 1'b0, "level cases");
      mark = beats.size();
      seq  = e.delete_order(INSTR, base + 2);
      e.settle();
      check_event(mark, EV_DELETE, side, 0, 0, INSTR, seq, 1'b1, "last level");
    end
    check_book(INSTR, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "level cases end");
    expect_counter(CNT_NO_LEVEL, 0, "level cases");
    expect_counter(CNT_EXHAUSTED, 0, "level cases");
  endtask
endclass

// A full row: delete with an incoming level, level 31 falling out, deep
// adds, changes and removes, and exhaustion
class test_full_row extends test_base;
  localparam int unsigned INSTR = 12;
  localparam longint unsigned BASE = 5000;

  function new();
    super.new("full_row", 68, 40, 200_000);
  endfunction

  function automatic int unsigned price(input int unsigned index);
    return 2000 - 2 * index;
  endfunction

  function automatic int unsigned qty(input int unsigned index);
    return 100 + index;
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;
    longint unsigned tops[$];
    logic [APB_DATA_W-1:0] value;

    snapshot();
    e.build(INSTR);

    // 32 appends, with events for the first 16 only
    mark = beats.size();
    for (int unsigned index = 0; index < NUM_ROW_LEVELS; index++) begin
      seq = e.add(INSTR, SIDE_BID, BASE + index, price(index), qty(index));
      if (index < NUM_EVENT_LEVELS) begin
        e.settle();
        check_event(mark + index, EV_INSERT, SIDE_BID, index, qty(index), INSTR, seq, 1'b1,
                    $sformatf("append %0d", index));
      end
    end
    e.settle();
    expect_events(mark, NUM_EVENT_LEVELS, "appends");
    check_book(INSTR, SIDE_BID, 32, 0, 1'b0, 1'b0, 1'b0, "full row");

    // Level 3 goes and old level 16 becomes level 15
    mark = beats.size();
    seq  = e.delete_order(INSTR, BASE + 3);
    e.settle();
    check_event(mark, EV_DELETE, SIDE_BID, 3, qty(16), INSTR, seq, 1'b1, "incoming level");

    mark = beats.size();
    seq  = e.add(INSTR, SIDE_BID, BASE + 100, 2002, 50);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_BID, 0, 50, INSTR, seq, 1'b1, "insert into 31 levels");
    check_book(INSTR, SIDE_BID, 32, 0, 1'b0, 1'b0, 1'b0, "row full again");

    mark = beats.size();
    seq  = e.add(INSTR, SIDE_BID, BASE + 101, 2004, 60);
    e.settle();
    check_event(mark, EV_INSERT, SIDE_BID, 0, 60, INSTR, seq, 1'b1, "level 31 falls out");
    check_book(INSTR, SIDE_BID, 32, 1, 1'b0, 1'b0, 1'b0, "level 31 fell out");

    // Deep adds, first with the row full, then with deep orders below 32
    mark = beats.size();
    void'(e.add(INSTR, SIDE_BID, BASE + 102, 1000, 7));
    e.settle();
    expect_events(mark, 0, "deep add");
    check_book(INSTR, SIDE_BID, 32, 2, 1'b0, 1'b0, 1'b0, "deep add");

    void'(e.delete_order(INSTR, BASE + 30));
    void'(e.add(INSTR, SIDE_BID, BASE + 103, 1939, 8));
    e.settle();
    expect_events(mark, 0, "deep add below a row of 31");
    check_book(INSTR, SIDE_BID, 31, 3, 1'b0, 1'b0, 1'b0, "deep add below a row of 31");

    // Deep remove, deep changes, and a REDUCE over on a deep order
    void'(e.delete_order(INSTR, BASE + 102));
    void'(e.modify(INSTR, BASE + 103, 1939, 9));
    void'(e.reduce(INSTR, BASE + 31, 1));
    e.settle();
    check_book(INSTR, SIDE_BID, 31, 2, 1'b0, 1'b0, 1'b0, "deep remove and changes");
    void'(e.reduce(INSTR, BASE + 31, 1000));
    e.settle();
    expect_events(mark, 0, "deep orders");
    check_book(INSTR, SIDE_BID, 31, 1, 1'b0, 1'b0, 1'b0, "REDUCE over a deep order");
    expect_counter(CNT_REDUCE_OVER, 1, "REDUCE over a deep order");

    // Top levels go until the side is exhausted at 15 levels
    tops = '{BASE + 101, BASE + 100, BASE + 0, BASE + 1, BASE + 2};
    for (int unsigned index = 4; index < 15; index++) begin
      tops.push_back(BASE + index);
    end
    mark = beats.size();
    foreach (tops[index]) begin
      seq = e.delete_order(INSTR, tops[index]);
      e.settle();
      if (index < tops.size() - 1) begin
        check_event(mark + index, EV_DELETE, SIDE_BID, 0, index == 0 ? qty(15) : ev_qty(beats[mark + index]),
                    INSTR, seq, 1'b1, $sformatf("top delete %0d", index));
      end else begin
        check_event(mark + index, EV_RESYNC, SIDE_BID, 0, 0, INSTR, seq, 1'b1, "exhausted");
      end
    end
    check_book(INSTR, SIDE_BID, 15, 1, 1'b0, 1'b1, 1'b1, "exhausted");
    expect_counter(CNT_EXHAUSTED, 1, "exhausted");
    expect_recovery_level(1, "exhausted");
    e.apb.read_ok(REG_RECOVERY, value);
    if (value !== {1'b1, 19'd0, 12'(INSTR)}) begin
      fail($sformatf("RECOVERY reads 0x%08h", value));
    end

    // Every later event of the side leaves as resync until CLEAR
    mark = beats.size();
    seq  = e.add(INSTR, SIDE_ASK, BASE + 200, 3000, 5);
    e.settle();
    check_event(mark, EV_RESYNC, SIDE_ASK, 0, 5, INSTR, seq, 1'b1, "marked");
    expect_counter(CNT_EXHAUSTED, 1, "ADD on the other side");
    void'(e.clear(INSTR));
    e.settle();
    check_book(INSTR, SIDE_BID, 0, 0, 1'b1, 1'b0, 1'b0, "CLEAR");
    expect_counter(CNT_NO_LEVEL, 0, "full row");
  endtask
endclass

// Exhaustion judged after both operations of a MODIFY: avoided when the add
// step refills the sixteenth level, reached when the order goes deep
class test_modify_exhaustion extends test_base;
  localparam int unsigned INSTR = 13;
  localparam longint unsigned BASE = 6000;

  function new();
    super.new("modify_exhaustion", 50, 30, 200_000);
  endfunction

  function automatic int unsigned price(input int unsigned index);
    return 3000 - 2 * index;
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;
    logic [APB_DATA_W-1:0] value;

    snapshot();
    e.build(INSTR);
    for (int unsigned index = 0; index < NUM_ROW_LEVELS; index++) begin
      void'(e.add(INSTR, SIDE_BID, BASE + index, price(index), 10 + index));
    end
    void'(e.add(INSTR, SIDE_BID, BASE + 100, 100, 1));
    for (int unsigned index = NUM_ROW_LEVELS - 1; index >= NUM_EVENT_LEVELS; index--) begin
      void'(e.delete_order(INSTR, BASE + index));
    end
    e.settle();
    check_book(INSTR, SIDE_BID, 16, 1, 1'b0, 1'b0, 1'b0, "16 levels and a deep order");

    // Avoided: level 3 moves between levels 2 and 4
    mark = beats.size();
    seq  = e.modify(INSTR, BASE + 3, price(3) - 1, 77);
    e.settle();
    expect_events(mark, 2, "exhaustion avoided");
    check_event(mark, EV_DELETE, SIDE_BID, 3, 0, INSTR, seq, 1'b0, "exhaustion avoided, remove");
    check_event(mark + 1, EV_INSERT, SIDE_BID, 3, 77, INSTR, seq, 1'b1, "exhaustion avoided, add");
    check_book(INSTR, SIDE_BID, 16, 1, 1'b0, 1'b0, 1'b0, "exhaustion avoided");
    expect_counter(CNT_EXHAUSTED, 0, "exhaustion avoided");

    // Reached: the order goes deep, and the remove step's event turns
    mark = beats.size();
    seq  = e.modify(INSTR, BASE + 3, 50, 5);
    e.settle();
    expect_events(mark, 1, "exhaustion reached");
    check_event(mark, EV_RESYNC, SIDE_BID, 3, 0, INSTR, seq, 1'b1, "exhaustion reached");
    check_book(INSTR, SIDE_BID, 15, 2, 1'b0, 1'b1, 1'b1, "exhaustion reached");
    expect_counter(CNT_EXHAUSTED, 1, "exhaustion reached");
    e.apb.read_ok(REG_RECOVERY, value);
    if (value !== {1'b1, 19'd0, 12'(INSTR)}) begin
      fail($sformatf("RECOVERY reads 0x%08h", value));
    end

    // The same moves on the ask side of a fresh book, with the deep order
    // coming back into the row
    void'(e.clear(INSTR));
    e.build(INSTR);
    for (int unsigned index = 0; index < NUM_ROW_LEVELS; index++) begin
      void'(e.add(INSTR, SIDE_ASK, BASE + 300 + index, 1000 + 2 * index, 10 + index));
    end
    void'(e.add(INSTR, SIDE_ASK, BASE + 400, 9000, 1));
    for (int unsigned index = NUM_ROW_LEVELS - 1; index >= NUM_EVENT_LEVELS; index--) begin
      void'(e.delete_order(INSTR, BASE + 300 + index));
    end
    e.settle();
    mark = beats.size();
    seq  = e.modify(INSTR, BASE + 400, 1001, 6);
    e.settle();
    expect_events(mark, 1, "deep order into the row");
    check_event(mark, EV_INSERT, SIDE_ASK, 1, 6, INSTR, seq, 1'b1, "deep order into the row");
    check_book(INSTR, SIDE_ASK, 17, 0, 1'b0, 1'b0, 1'b0, "deep order into the row");
    expect_counter(CNT_EXHAUSTED, 1, "ask side");
  endtask
endclass
