// Back-to-back messages, snapshots, CLEAR_ALL, windows, backpressure,
// reset and registers

// Messages on one order, one bucket, one row and one instrument in
// consecutive slots
class test_back_to_back extends test_base;
  localparam int unsigned INSTR = 100;
  localparam int unsigned PAIR = 101;
  localparam longint unsigned ORDER = 64'hB2B0;

  function new();
    super.new("back_to_back", 600, 500, 400_000);
  endfunction

  function automatic bit closes();
    return $urandom_range(2, 0) == 0;
  endfunction

  virtual task body();
    longint unsigned ids[$];
    int unsigned     prices[$];
    feed             mix;

    snapshot();
    void'(e.publish(INSTR));
    void'(e.publish(PAIR));
    e.settle();

    // One order: every opcode, the id taken again after its removal
    void'(e.add(INSTR, SIDE_BID, ORDER, 1000, 10, closes(), 0));
    void'(e.modify(INSTR, ORDER, 1000, 20, closes(), 0));
    void'(e.modify(INSTR, ORDER, 1001, 5, closes(), 0));
    void'(e.modify(INSTR, ORDER, 999, 7, closes(), 0));
    void'(e.reduce(INSTR, ORDER, 2, closes(), 0));
    void'(e.reduce(INSTR, ORDER, 5, closes(), 0));
    void'(e.add(INSTR, SIDE_ASK, ORDER, 1000, 3, closes(), 0));
    void'(e.delete_order(INSTR, ORDER, closes(), 0));
    void'(e.add(INSTR, SIDE_BID, ORDER, 998, 1, closes(), 0));
    void'(e.modify(INSTR, ORDER, 997, 1, closes(), 0));
    void'(e.modify(INSTR, ORDER, 997, 4, closes(), 0));
    void'(e.delete_order(INSTR, ORDER, 1'b1, 0));
    e.settle();

    // One bucket pair: sixteen ids, added, moved and removed back to back
    colliding_ids(2 * NUM_WAYS, ids);
    foreach (ids[index]) begin
      void'(e.add(PAIR, side_e'(index % 2), ids[index], 500 + index % 3, 1 + index, closes(), 0));
    end
    foreach (ids[index]) begin
      void'(e.modify(PAIR, ids[index], 500 + (index + 1) % 3, 2 + index, closes(), 0));
    end
    for (int unsigned index = 0; index < ids.size(); index += 2) begin
      void'(e.delete_order(PAIR, ids[index], closes(), 0));
      void'(e.add(PAIR, SIDE_ASK, ids[index], 600, 1, closes(), 0));
    end
    foreach (ids[index]) begin
      void'(e.delete_order(PAIR, ids[index], index == ids.size() - 1, 0));
    end
    e.settle();

    // One row: 32 prices in random order, then moves inside the row
    for (int unsigned index = 0; index < NUM_ROW_LEVELS + 4; index++) begin
      prices.push_back(2000 + 3 * index);
    end
    prices.shuffle();
    foreach (prices[index]) begin
      void'(e.add(INSTR, SIDE_ASK, ORDER + 16 + index, prices[index], 1 + index, closes(), 0));
    end
    for (int unsigned round = 0; round < 3; round++) begin
      foreach (prices[index]) begin
        void'(e.modify(INSTR, ORDER + 16 + index, prices[$urandom_range(prices.size() - 1, 0)] + round % 2,
                       $urandom_range(50, 1), closes(), 0));
      end
    end
    foreach (prices[index]) begin
      void'(e.delete_order(INSTR, ORDER + 16 + index, index == prices.size() - 1, 0));
    end
    e.settle();

    // One instrument, both sides and few prices
    mix               = new(e, INSTR, 1);
    mix.price_spread  = 3;
    mix.per_instr_cap = 12;
    mix.error_percent = 0;
    mix.snapshot_permille = 0;
    mix.run(3000);
    e.settle();
    expect_counter(CNT_NOT_FOUND, 0, "back to back");
    expect_counter(CNT_DUPLICATE, 0, "back to back");
    expect_counter(CNT_NO_LEVEL, 0, "back to back");
  endtask
endclass

// Snapshots and PUBLISH bursts among traffic on other instruments
class test_publish_clear_traffic extends test_base;
  localparam int unsigned FIRST = 110;
  localparam int unsigned COUNT = 8;

  function new();
    super.new("publish_clear_traffic", 2000, 1000, 600_000);
  endfunction

  virtual task body();
    feed traffic;

    traffic                   = new(e, FIRST, COUNT);
    traffic.snapshot_permille = 0;
    traffic.error_percent     = 0;
    traffic.build_all();
    for (int unsigned round = 0; round < 20; round++) begin
      traffic.run(200);
      if (round % 2 == 0) begin
        traffic.snapshot(FIRST + COUNT + round % 4);
      end else begin
        for (int unsigned index = 0; index < 4; index++) begin
          traffic.publish(FIRST + index);
        end
      end
      traffic.snapshot(FIRST + $urandom_range(COUNT - 1, 0));
    end
    traffic.flush();
    e.settle();
  endtask
endclass

// PUBLISH in packets of several messages: two PUBLISHes, a PUBLISH after
// and before an ADD, and a PUBLISH closed by a malformed message. A step
// that stalls is reported, and a reset lets the next one run.
class test_publish_packets extends test_base;
  localparam int unsigned FIRST = 170;
  localparam int unsigned STALL_LIMIT = 2000;

  function new();
    super.new("publish_packets", 190, 100, 200_000);
  endfunction

  task automatic finish_step(
    input int unsigned mark,
    input int unsigned count,
    input string       what
  );
    int unsigned owed;

    e.settle_within(STALL_LIMIT, owed);
    if (owed != 0) begin
      fail($sformatf("%s: %0d events and messages outstanding after %0d cycles, %0d of %0d events seen",
                     what, owed, STALL_LIMIT, beats.size() - mark, count));
      e.reset(4);
      e.wait_sweep();
      return;
    end
    expect_events(mark, count, what);
  endtask

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;

    e.wait_sweep();
    mark = beats.size();
    void'(e.publish(FIRST, 1'b0));
    seq = e.publish(FIRST + 1, 1'b1);
    finish_step(mark, 2 * PUBLISH_EVENTS, "two PUBLISHes in one packet");
    if (beats.size() == mark + 2 * PUBLISH_EVENTS) begin
      check_event(mark + PUBLISH_EVENTS - 1, EV_RESYNC, SIDE_ASK, 15, 0, FIRST, seq - 1, 1'b0,
                  "first PUBLISH of a packet");
      check_publish(mark + PUBLISH_EVENTS, FIRST + 1, seq, 0, 0, "second PUBLISH of a packet");
    end

    mark = beats.size();
    void'(e.add(FIRST + 2, SIDE_BID, 64'h7001, 100, 4, 1'b0));
    void'(e.publish(FIRST + 2, 1'b0));
    seq = e.add(FIRST + 2, SIDE_ASK, 64'h7002, 120, 6, 1'b1);
    finish_step(mark, PUBLISH_EVENTS + 1, "ADD, PUBLISH and ADD in one packet");
    if (beats.size() == mark + PUBLISH_EVENTS + 1) begin
      check_event(mark + PUBLISH_EVENTS, EV_INSERT, SIDE_ASK, 0, 6, FIRST + 2, seq, 1'b1,
                  "ADD after a PUBLISH");
    end

    mark = beats.size();
    void'(e.publish(FIRST + 3, 1'b0));
    seq = e.send(e.make(4'd9, FIRST + 3, SIDE_BID, 0, 0, 0), 1'b1);
    finish_step(mark, PUBLISH_EVENTS, "PUBLISH closed by a malformed message");
    if (beats.size() == mark + PUBLISH_EVENTS) begin
      check_event(mark + PUBLISH_EVENTS - 1, EV_RESYNC, SIDE_ASK, 15, 0, FIRST + 3, seq, 1'b1,
                  "PUBLISH closed by a malformed message");
    end

    mark = beats.size();
    for (int unsigned index = 0; index < 4; index++) begin
      void'(e.publish(FIRST + 4 + index, index == 3));
    end
    finish_step(mark, 4 * PUBLISH_EVENTS, "four PUBLISHes in one packet");
  endtask
endclass

// CLEAR_ALL among traffic, with and without TLAST
class test_clear_all extends test_base;
  localparam int unsigned FIRST = 120;
  localparam int unsigned COUNT = 8;

  function new();
    super.new("clear_all", 1000, 1000, 600_000);
  endfunction

  virtual task body();
    feed                   traffic;
    longint unsigned       seq;
    int unsigned           mark;
    logic [APB_DATA_W-1:0] value;
    int unsigned           late;

    enable_irq();
    traffic = new(e, FIRST, COUNT);
    for (int unsigned round = 0; round < 2; round++) begin
      traffic.build_all();
      traffic.snapshot_permille = 2;
      traffic.run(1500);
      traffic.snapshot_permille = 0;

      // The rest of the packet and more traffic wait behind CLEAR_ALL
      ready_low_max = 0;
      seq = e.clear_all(round == 1, 0);
      traffic.forget();
      mark = beats.size();
      traffic.run(300);
      e.settle();
      e.wait_sweep();
      if (ready_low_max < SWEEP_CYCLES) begin
        fail($sformatf("o_s_tready low for %0d cycles after CLEAR_ALL, shorter than the sweep",
                       ready_low_max));
      end

      // Every instrument is unbuilt after it
      late = 0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (ev_seq(beats[index]) > seq[SEQ_W-1:0] && !beats[index].last) begin
          late++;
        end
      end
      if (late != 0) begin
        fail($sformatf("%0d events of messages after CLEAR_ALL", late));
      end
      e.apb.read_ok(REG_CTRL, value);
      if (value !== 32'h1) begin
        fail($sformatf("CTRL reads 0x%08h after CLEAR_ALL", value));
      end
      expect_recovery_level(0, "CLEAR_ALL");
    end
  endtask
endclass

// Window reads among full-rate traffic
class test_windows_traffic extends test_base;
  localparam int unsigned FIRST = 130;
  localparam int unsigned COUNT = 16;
  localparam int unsigned READS = 150;

  function new();
    super.new("windows_traffic", 2000, 3000, 800_000);
  endfunction

  virtual task body();
    feed             traffic;
    bit              done;
    longint unsigned worst;
    longint unsigned took;
    book_t           copy;
    order_t          info;
    longint unsigned order_id;
    int unsigned     instr;

    traffic = new(e, FIRST, COUNT);
    traffic.build_all();
    traffic.run(2000);
    worst = 0;
    done  = 1'b0;
    fork
      begin
        traffic.run(12_000);
        done = 1'b1;
      end
      begin
        for (int unsigned index = 0; index < READS && !done; index++) begin
          instr = FIRST + $urandom_range(COUNT - 1, 0);
          e.select_book(instr, side_e'($urandom_range(1, 0)));
          e.cycles(1);
          took = apb_done_cycle - apb_setup_cycle;
          worst = took > worst ? took : worst;
          e.read_book(copy);
          if (!traffic.pick_order(instr, order_id) || $urandom_range(3, 0) == 0) begin
            order_id = {$urandom, $urandom};
          end
          e.lookup(order_id);
          e.cycles(1);
          took = apb_done_cycle - apb_setup_cycle;
          worst = took > worst ? took : worst;
          e.read_order(info);
        end
      end
    join
    e.settle();
    $display("windows_traffic: window writes completed within %0d cycles of their setup", worst);
    if (worst > WINDOW_TARGET) begin
      fail($sformatf("a window write took %0d cycles, more than %0d", worst, WINDOW_TARGET));
    end
  endtask
endclass

// Output backpressure, random or in long stalls
class test_backpressure extends test_base;
  localparam int unsigned FIRST = 150;
  localparam int unsigned COUNT = 8;

  int unsigned ready_percent;
  int unsigned stall_period;
  int unsigned stall_length;

  function new(
    input string       name,
    input int unsigned ready_percent,
    input int unsigned stall_period,
    input int unsigned stall_length
  );
    super.new(name, 3000, 3000, 1_500_000);
    this.ready_percent = ready_percent;
    this.stall_period  = stall_period;
    this.stall_length  = stall_length;
  endfunction

  virtual task body();
    feed traffic;

    traffic = new(e, FIRST, COUNT);
    traffic.snapshot_permille = 5;
    traffic.build_all();
    e.sink.ready_percent = ready_percent;
    e.sink.stall_period  = stall_period;
    e.sink.stall_length  = stall_length;
    input_hold_max       = 0;
    traffic.run(15_000);
    e.msgs.wait_idle();
    $display("%s: input held at most %0d cycles", name, input_hold_max);
    e.sink.ready_percent = 100;
    e.sink.stall_period  = 0;
    e.settle();
  endtask
endclass

// Reset in mid-traffic with a message and a register read in the first
// cycle after it, then a reset during a window write and one in the sweep.
// Instruments built before the reset send nothing until PUBLISH.
class test_reset_traffic extends test_base;
  localparam int unsigned FIRST = 160;
  localparam int unsigned COUNT = 8;

  function new();
    super.new("reset_traffic", 500, 200, 400_000);
  endfunction

  // Reset with a message placed on the port and a STATUS read started, both
  // in the first cycle out of reset
  task automatic reset_with_access(
    input int unsigned count,
    input msg_t        msg
  );
    logic [APB_DATA_W-1:0] status;

    e.msgs.flush();
    e.apb.abort = 1'b1;
    e.ctl_vif.rst_n <= 1'b0;
    e.cycles(count - 1);
    // The driver takes the message at the edge that ends reset
    @(negedge e.clock_vif.i_clk);
    e.seq += 1;
    msg.seq = e.seq;
    e.msgs.push(message_data(msg, 1'b1), 1'b1, 0);
    @(posedge e.clock_vif.i_clk);
    e.apb.abort = 1'b0;
    e.ctl_vif.rst_n <= 1'b1;
    e.apb.read_ok(REG_STATUS, status);
    if (status[0] !== 1'b1) begin
      fail($sformatf("STATUS reads 0x%08h in the first cycles after reset", status));
    end
  endtask

  virtual task body();
    feed                   traffic;
    int unsigned           mark;
    int unsigned           values[NUM_COUNTERS];
    logic [APB_DATA_W-1:0] value;
    logic                  slverr;
    bit                    completed;

    traffic = new(e, FIRST, COUNT);
    traffic.snapshot_permille = 0;
    traffic.build_all();
    e.sink.ready_percent = 70;
    fork
      traffic.run(3000);
    join_none
    e.cycles(1500);

    // Reset alone, with traffic in flight
    traffic.stop = 1'b1;
    reset_with_access(5, e.make(MSG_ADD, FIRST, SIDE_BID, 64'hFEED, 100, 1));
    e.cycles(2);
    traffic.forget();
    mark = beats.size();
    e.read_counters(values);
    foreach (values[index]) begin
      if (values[index] != 0) begin
        fail($sformatf("counter %0d reads %0d after reset", index, values[index]));
      end
    end
    traffic.run(1000);
    e.settle();
    if (beats.size() != mark) begin
      fail($sformatf("%0d events before any PUBLISH after reset", beats.size() - mark));
    end
    check_order(64'hFEED, 1'b1, FIRST, "message in the first cycle");

    // Reset during a window write, which then ends without PREADY
    e.sink.ready_percent = 100;
    completed = 1'b0;
    fork
      traffic.run(400);
    join_none
    e.cycles(100);
    fork
      e.apb.transfer(1'b1, REG_BOOK_SEL, 32'(FIRST), value, slverr, completed);
    join_none
    e.cycles(3);
    traffic.stop = 1'b1;
    e.reset(3);
    if (completed) begin
      fail("window write completed across a reset");
    end
    e.cycles(2);
    traffic.forget();

    // Reset again in the middle of the sweep
    e.cycles(SWEEP_CYCLES / 2);
    e.reset(2);
    e.apb.read_ok(REG_BOOK_INFO, value);
    if (value !== '0) begin
      fail($sformatf("BOOK_INFO reads 0x%08h after reset", value));
    end
    mark = beats.size();
    traffic.run(500);
    e.settle();
    if (beats.size() != mark) begin
      fail($sformatf("%0d events before any PUBLISH after the second reset", beats.size() - mark));
    end
    traffic.build_all();
    traffic.run(2000);
    e.settle();
    if (beats.size() - mark < 200) begin
      fail($sformatf("only %0d events after PUBLISH", beats.size() - mark));
    end
  endtask
endclass

// Register map: reset values, read-only and unlisted addresses, CTRL, and
// a window write that waits for the sweep
class test_registers extends test_base;
  function new();
    super.new("registers", 0, 80, 60_000);
  endfunction

  task automatic expect_error(
    input bit                    write,
    input logic [APB_ADDR_W-1:0] addr
  );
    logic [APB_DATA_W-1:0] data;
    logic                  slverr;

    if (write) begin
      e.apb.write(addr, $urandom, slverr);
    end else begin
      e.apb.read(addr, data, slverr);
    end
    if (slverr !== 1'b1 || (!write && data !== '0)) begin
      fail($sformatf("%s of 0x%04h: PSLVERR=%b data 0x%08h", write ? "write" : "read", addr,
                     slverr, data));
    end
  endtask

  virtual task body();
    logic [APB_DATA_W-1:0] value;
    logic [APB_ADDR_W-1:0] unlisted[$];
    logic [APB_ADDR_W-1:0] read_only[$];
    longint unsigned       start;

    e.apb.read_ok(REG_STATUS, value);
    if (value[0] !== 1'b1) begin
      fail($sformatf("STATUS reads 0x%08h in the first cycle after reset", value));
    end

    // A window write during the sweep completes after it
    start = cycle_count;
    e.select_book(5, SIDE_ASK);
    e.cycles(1);
    if (apb_done_cycle < release_cycle + SWEEP_CYCLES) begin
      fail($sformatf("BOOK_SEL write completed %0d cycles after reset, within the sweep",
                     apb_done_cycle - release_cycle));
    end
    e.apb.read_ok(REG_STATUS, value);
    if (value !== '0) begin
      fail($sformatf("STATUS reads 0x%08h after the sweep", value));
    end

    e.apb.read_ok(REG_ID, value);
    if (value !== ID_VALUE) begin
      fail($sformatf("ID reads 0x%08h", value));
    end
    e.apb.write_ok(REG_CTRL, 32'hFFFF_FFFF);
    e.apb.read_ok(REG_CTRL, value);
    if (value !== 32'h1) begin
      fail($sformatf("CTRL reads 0x%08h", value));
    end
    e.apb.write_ok(REG_CTRL, 32'h0);
    e.apb.write_ok(REG_ORDER_ID_LO, 32'hDEAD_BEEF);
    e.apb.read_ok(REG_ORDER_ID_LO, value);
    e.apb.read_ok(REG_BOOK_SEL, value);
    e.apb.read_ok(REG_RECOVERY, value);
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      e.apb.read_ok(counter_reg(index), value);
    end
    e.apb.read_ok(REG_BOOK_INFO, value);
    for (int unsigned level = 0; level < NUM_EVENT_LEVELS; level++) begin
      for (int unsigned word = 0; word < 3; word++) begin
        e.apb.read_ok(book_level_reg(level, word), value);
      end
    end
    e.apb.read_ok(REG_ORDER_INFO, value);
    e.apb.read_ok(REG_ORDER_PRICE, value);
    e.apb.read_ok(REG_ORDER_QTY, value);

    unlisted = '{16'h0002, 16'h0010, 16'h003C, counter_reg(NUM_COUNTERS), 16'h00FC, 16'h0108,
                 16'h013C, 16'h014C, book_level_reg(NUM_EVENT_LEVELS, 0), 16'h020C, 16'h021C,
                 16'h02FC, REG_ORDER_QTY + 4, REG_ORDER_QTY + 8, REG_ORDER_QTY + 12,
                 REG_ORDER_QTY + 16, 16'h03FC, 16'h0400, 16'h1200, 16'h8104, 16'hFFFC};
    foreach (unlisted[index]) begin
      expect_error(1'b0, unlisted[index]);
      expect_error(1'b1, unlisted[index]);
    end
    read_only = '{REG_ID, REG_STATUS, REG_RECOVERY, counter_reg(0), counter_reg(NUM_COUNTERS - 1),
                  REG_BOOK_INFO, book_level_reg(0, 0), book_level_reg(15, 2), REG_ORDER_INFO,
                  REG_ORDER_PRICE, REG_ORDER_QTY};
    foreach (read_only[index]) begin
      expect_error(1'b1, read_only[index]);
    end
    e.apb.read_ok(REG_ID, value);
    if (value !== ID_VALUE) begin
      fail($sformatf("ID reads 0x%08h after a write", value));
    end
    e.apb.read_ok(REG_CTRL, value);
    $display("registers: %0d cycles", cycle_count - start);
  endtask
endclass
