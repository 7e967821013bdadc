// Random feeds and the measurements of rate, latency, capacity and the
// input hold in a recovery burst

// Pops every posted instrument and takes a new snapshot of each, as the
// feed handler does on an interrupt
task automatic recover(
  input env  e,
  input feed traffic
);
  logic [APB_DATA_W-1:0] value;

  forever begin
    e.apb.read_ok(REG_RECOVERY, value);
    if (value[31] !== 1'b1) begin
      break;
    end
    traffic.snapshot(int'(value[11:0]));
  end
endtask

// A realistic feed with hot and cold instruments, errors and recovery
class test_random_feed extends test_base;
  localparam int unsigned FIRST = 200;
  localparam int unsigned COUNT = 64;
  localparam int unsigned ROUNDS = 40;

  function new();
    super.new("random_feed", 5000, 5000, 3_000_000);
  endfunction

  virtual task body();
    feed traffic;

    enable_irq();
    traffic                   = new(e, FIRST, COUNT);
    traffic.error_percent     = 3;
    traffic.snapshot_permille = 3;
    traffic.build_all();
    e.msgs.gap_percent   = 20;
    e.msgs.gap_max       = 3;
    e.sink.ready_percent = 85;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      traffic.run(500);
      recover(e, traffic);
    end
    traffic.flush();
    e.settle();
    $display("random_feed: %0d live orders in the model, %0d in the feed", tio_obb_model_live_orders(),
             traffic.live_count());
  endtask
endclass

// 100,000 messages at full rate with the output ready and a CLEAR every
// 512 slots: one slot every two cycles but for maintenance slots
class test_throughput extends test_base;
  localparam int unsigned FIRST = 1000;
  localparam int unsigned COUNT = 1024;
  localparam int unsigned MESSAGES = 100_000;
  localparam int unsigned CLEAR_PERIOD = 512;

  function new();
    super.new("throughput", 50_000, 50_000, 1_500_000);
  endfunction

  virtual task body();
    feed             traffic;
    longint unsigned cycles;
    longint unsigned slots;
    longint unsigned bound;
    real             rate;

    traffic                   = new(e, FIRST, COUNT);
    traffic.hot_count         = 32;
    traffic.error_percent     = 0;
    traffic.snapshot_permille = 0;
    traffic.build_all();
    keep_log = 1'b0;
    snapshot();

    traffic.clear_period   = CLEAR_PERIOD;
    traffic.slots_at_clear = traffic.slots;
    accept_count           = 0;
    slot_count             = 0;
    traffic.run(MESSAGES);
    e.msgs.wait_idle();
    e.settle();

    cycles = last_accept_cycle - first_accept_cycle;
    slots  = slot_count;
    bound  = (2 * MAINT_INTERVAL * slots + MAINT_INTERVAL - 2) / (MAINT_INTERVAL - 1) + 2 * MAINT_INTERVAL;
    rate   = real'(cycles) / real'(slots);
    $display("THROUGHPUT %0d messages, %0d slots in %0d cycles, %0.4f cycles a slot, bound %0d cycles",
             accept_count, slots, cycles, rate, bound);
    if (accept_count != MESSAGES) begin
      fail($sformatf("%0d messages taken, %0d sent", accept_count, MESSAGES));
    end
    if (cycles > bound) begin
      fail($sformatf("%0d cycles for %0d slots, more than the %0d that maintenance slots allow",
                     cycles, slots, bound));
    end
    expect_counter(CNT_CLEAR, traffic.clears, "throughput CLEARs");
  endtask
endclass

// Handshake of a closing ADD at a new best price to its event with TLAST,
// on an idle block, in both phases of the slot cadence
class test_latency extends test_base;
  localparam int unsigned INSTR = 300;
  localparam int unsigned SAMPLES = 24;
  localparam int unsigned PER_PHASE = 6;

  function new();
    super.new("latency", 40, 40, 100_000);
  endfunction

  virtual task body();
    longint unsigned seq;
    int unsigned     mark;
    int unsigned     latency;
    int unsigned     worst;
    int unsigned     best;
    int unsigned     phase;
    int unsigned     samples[2];

    e.build(INSTR);
    void'(e.add(INSTR, SIDE_BID, 64'hA000, 1000, 1));
    e.settle();
    worst   = 0;
    best    = 1000;
    samples = '{0, 0};
    for (int unsigned index = 0; index < SAMPLES; index++) begin
      e.cycles(20 + index % 5);
      mark = beats.size();
      seq  = e.add(INSTR, SIDE_BID, 64'hA001 + index, 1001 + index, 5, 1'b1, 0);
      e.settle();
      expect_events(mark, 1, "latency");
      if (beats.size() != mark + 1) begin
        continue;
      end
      check_event(mark, EV_INSERT, SIDE_BID, 0, 5, INSTR, seq, 1'b1, "latency");
      latency = int'(beats[mark].cycle - last_accept_cycle);
      phase   = int'((last_accept_cycle - release_cycle) % 2);
      samples[phase]++;
      worst = latency > worst ? latency : worst;
      best  = latency < best ? latency : best;
      if (latency > LATENCY_TARGET) begin
        fail($sformatf("latency %0d cycles, more than %0d", latency, LATENCY_TARGET));
      end
    end
    $display("LATENCY max=%0d min=%0d cycles, samples %0d and %0d in the two phases", worst, best,
             samples[0], samples[1]);
    if (samples[0] < PER_PHASE || samples[1] < PER_PHASE) begin
      fail("too few latency samples in one phase");
    end
  endtask
endclass

// 32,768 live orders held through 1,000,000 messages of churn, of random or
// of sequential ids, with no FULL
class test_capacity extends test_base;
  localparam int unsigned FIRST = 400;
  localparam int unsigned COUNT = 256;
  localparam int unsigned LIVE = 32_768;
  localparam int unsigned MESSAGES = 1_000_000;

  bit sequential;

  function new(
    input string name,
    input bit    sequential
  );
    super.new(name, 100_000, 100_000, 5_000_000);
    this.sequential = sequential;
  endfunction

  virtual task body();
    feed             traffic;
    longint unsigned order_id;
    int unsigned     instr;
    int unsigned     peak;
    int unsigned     full;

    traffic                   = new(e, FIRST, COUNT);
    traffic.hot_count         = 0;
    traffic.error_percent     = 0;
    traffic.snapshot_permille = 0;
    traffic.per_instr_cap     = LIVE;
    traffic.sequential_ids    = sequential;
    traffic.next_id           = 0;
    traffic.build_all();
    keep_log = 1'b0;
    snapshot();

    // Fill
    while (traffic.live_count() < LIVE) begin
      traffic.add(traffic.pick_instr());
      if (traffic.messages % 64 == 0) begin
        e.msgs.wait_below(32);
      end
    end
    traffic.flush();
    e.settle();
    peak = tio_obb_model_live_orders();
    if (peak != LIVE) begin
      fail($sformatf("%0d live orders after the fill, %0d sent", peak, LIVE));
    end

    // Churn: a removal for every add, with moves between them
    for (int unsigned index = 0; index < MESSAGES; index++) begin
      instr = traffic.pick_instr();
      if (traffic.live_count() < LIVE || !traffic.pick_order(instr, order_id)) begin
        traffic.add(instr);
      end else begin
        case ($urandom_range(4, 0))
          0: traffic.modify(order_id);
          1: traffic.reduce(order_id);
          default: traffic.delete_order(order_id);
        endcase
      end
      if (index % 64 == 63) begin
        e.msgs.wait_below(32);
      end
      if (index % 200_000 == 199_999) begin
        $display("%s: %0d messages, %0d live orders", name, index + 1, traffic.live_count());
      end
    end
    traffic.flush();
    e.settle();
    e.read_counter(CNT_FULL, full);
    $display("CAPACITY %s: %0d live orders in the model, %0d FULL through %0d messages", name,
             tio_obb_model_live_orders(), full - counts[CNT_FULL], MESSAGES);
    expect_counter(CNT_FULL, 0, "capacity");
    expect_counter(CNT_DUPLICATE, 0, "capacity");
    expect_counter(CNT_NOT_FOUND, 0, "capacity");
    if (tio_obb_model_live_orders() != traffic.live_count()) begin
      fail($sformatf("%0d live orders in the model, %0d sent", tio_obb_model_live_orders(),
                     traffic.live_count()));
    end
  endtask
endclass

// 48 instruments marked at once and recovered by snapshots among other
// traffic. The input is held by CLEARs on a full clear list, which must
// stay within 32 x BUCKETS cycles each.
class test_recovery_burst extends test_base;
  localparam int unsigned FIRST = 700;
  localparam int unsigned COUNT = 48;
  localparam int unsigned BACKGROUND = 760;

  function new();
    super.new("recovery_burst", 3000, 2000, 3_000_000);
  endfunction

  virtual task body();
    feed                   marked;
    feed                   other;
    logic [APB_DATA_W-1:0] status;
    longint unsigned       start;
    int unsigned           rounds;
    book_t                 copy;

    enable_irq();
    marked                   = new(e, FIRST, COUNT);
    marked.error_percent     = 0;
    marked.snapshot_permille = 0;
    marked.hot_count         = 0;
    other                    = new(e, BACKGROUND, 16);
    other.snapshot_permille  = 0;
    other.error_percent      = 0;
    marked.build_all();
    other.build_all();
    marked.run(COUNT * 10);
    e.settle();

    input_hold_max = 0;
    start          = cycle_count;
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.delete_order(FIRST + index, 64'hDEAD_0000 + index, 1'b1, 0));
    end

    // Recover while the stranded instruments are touched again, until the
    // FIFO stays empty
    rounds = 0;
    do begin
      recover(e, marked);
      marked.flush();
      other.run(200);
      for (int unsigned index = 0; index < COUNT; index++) begin
        marked.add(FIRST + index);
      end
      marked.flush();
      e.settle();
      read_status(status);
      rounds++;
    end while (status[12:8] != 0 && rounds < 20);
    $display("RECOVERY_BURST %0d instruments recovered in %0d cycles and %0d rounds, input held at most %0d cycles (bound %0d)",
             COUNT, cycle_count - start, rounds, input_hold_max, CLEAR_HOLD_TARGET);
    if (status[12:8] != 0) begin
      fail("recovery FIFO still not empty");
    end
    if (input_hold_max > CLEAR_HOLD_TARGET) begin
      fail($sformatf("input held %0d cycles, more than %0d", input_hold_max, CLEAR_HOLD_TARGET));
    end
    for (int unsigned index = 0; index < COUNT; index++) begin
      e.book(FIRST + index, SIDE_BID, copy);
      if (copy.marked || copy.unbuilt) begin
        fail($sformatf("instrument %0d still marked=%0d unbuilt=%0d", FIRST + index, copy.marked,
                       copy.unbuilt));
      end
    end
  endtask
endclass
