// A sweep held up by traffic, and recovery reads that meet posts and flushes

// Ids whose buckets in both banks lie in one tile
function automatic void tile_ids(
  input  int unsigned     tile,
  input  int unsigned     count,
  output longint unsigned ids[$]
);
  logic [63:0]     x;
  longint unsigned candidate;
  int unsigned     target;
  bit              seen[longint unsigned];

  ids.delete();
  while (ids.size() < count) begin
    target             = tile * TILE_DEPTH + $urandom_range(TILE_DEPTH - 1, 0);
    x                  = {$urandom, $urandom};
    x[TB_BUCKET_W-1:0] = '0;
    x[TB_BUCKET_W-1:0] = TB_BUCKET_W'(target ^ fold(x, TB_BUCKETS));
    candidate          = spec_unmix(0, x);
    if (spec_bucket(1, candidate, TB_BUCKETS) / TILE_DEPTH == tile && !seen.exists(candidate)) begin
      seen[candidate] = 1'b1;
      ids.push_back(candidate);
    end
  end
  foreach (ids[index]) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (tio_obb_model_bucket(bank, ids[index]) / TILE_DEPTH != tile) begin
        fail($sformatf("id 0x%016h: bank %0d bucket 0x%03h is not in tile %0d", ids[index], bank,
                       tio_obb_model_bucket(bank, ids[index]), tile));
      end
    end
  end
endfunction

// Every message reads a bucket in the tile where the sweep stands, so the
// sweep only steps in the maintenance slots that its request forces. The
// stream must still run at one slot every two cycles but for those slots.
class test_sweep_blocked extends test_base;
  localparam int unsigned INSTR = 440;
  localparam int unsigned CLEARED = 441;
  localparam int unsigned TILE = 5;
  localparam int unsigned IDS = 64;
  localparam int unsigned ROUNDS = 100;
  localparam longint unsigned CLEARED_IDS = 64'hC1EA_0000;

  function new();
    super.new("sweep_blocked", 10_000, 10_000, 600_000);
  endfunction

  // Bids on even ids and asks on odd ones, two orders a level
  function automatic int unsigned price(input int unsigned index);
    return index % 2 == 0 ? 5000 - index / 4 : 5000 + index / 4;
  endfunction

  virtual task body();
    longint unsigned ids[$];
    longint unsigned cycles;
    longint unsigned slots;
    longint unsigned bound;

    snapshot();
    e.build(INSTR);

    // A CLEAR starts the sweep, and two more of the listed instrument follow
    // back to back
    for (int unsigned index = 0; index < 4; index++) begin
      void'(e.add(CLEARED, SIDE_BID, CLEARED_IDS + index, 100 + index, 1));
    end
    void'(e.clear(CLEARED));
    e.settle();
    void'(e.clear(CLEARED, 1'b1, 0));
    void'(e.clear(CLEARED, 1'b1, 0));
    e.settle();

    // Full-rate stream on one tile, long enough for the sweep to reach it
    // and cross it
    tile_ids(TILE, IDS, ids);
    accept_count = 0;
    slot_count   = 0;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      foreach (ids[index]) begin
        void'(e.add(INSTR, side_e'(index % 2), ids[index], price(index), 1 + round + index, 1'b1, 0));
      end
      foreach (ids[index]) begin
        void'(e.delete_order(INSTR, ids[index], 1'b1, 0));
      end
      e.msgs.wait_below(64);
    end
    e.msgs.wait_idle();
    e.settle();

    cycles = last_accept_cycle - first_accept_cycle;
    slots  = slot_count;
    bound  = (2 * MAINT_INTERVAL * slots + MAINT_INTERVAL - 2) / (MAINT_INTERVAL - 1) + 2 * MAINT_INTERVAL;
    $display("sweep_blocked: %0d slots on tile %0d in %0d cycles, bound %0d cycles", slots, TILE,
             cycles, bound);
    if (accept_count != 2 * IDS * ROUNDS) begin
      fail($sformatf("%0d messages taken, %0d sent", accept_count, 2 * IDS * ROUNDS));
    end
    if (cycles > bound) begin
      fail($sformatf("%0d cycles for %0d slots, more than the %0d that maintenance slots allow",
                     cycles, slots, bound));
    end

    for (int unsigned index = 0; index < 4; index++) begin
      check_order(CLEARED_IDS + index, 1'b0, 0, "cleared before the stream");
    end
    check_order(ids[0], 1'b0, 0, "deleted in the stream");
    check_book(INSTR, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "stream");
    expect_counter(CNT_ADD, 4 + IDS * ROUNDS, "stream");
    expect_counter(CNT_CLEAR, 3, "stream");
    expect_counter(CNT_DUPLICATE, 0, "stream");
    expect_counter(CNT_FULL, 0, "stream");
    expect_counter(CNT_NOT_FOUND, 0, "stream");
  endtask
endclass

// RECOVERY reads at every offset from a post: into an empty FIFO, into a
// FIFO of one, into a full FIFO, and around the flush of a CLEAR_ALL. The
// model checks every value read and the counters.
class test_recovery_meets extends test_base;
  localparam int unsigned FIRST = 450;
  localparam int unsigned COUNT = 160;
  localparam int unsigned OFFSETS = 24;
  localparam longint unsigned UNKNOWN = 64'hDEAD_BEEF_0000;

  int unsigned next_instr;

  function new();
    super.new("recovery_meets", 4000, 400, 1_500_000);
  endfunction

  // A DELETE of an unknown id marks a built instrument and tries to post it
  function automatic int unsigned mark_next();
    int unsigned instr;

    instr = next_instr;
    next_instr++;
    void'(e.delete_order(instr, UNKNOWN + instr, 1'b1, 0));
    return instr;
  endfunction

  task automatic drain_fifo();
    logic [APB_DATA_W-1:0] value;

    do begin
      e.apb.read_ok(REG_RECOVERY, value);
    end while (value[31] === 1'b1);
  endtask

  // Marks an instrument, then reads RECOVERY after the given cycles
  task automatic read_after_mark(input int unsigned offset);
    logic [APB_DATA_W-1:0] value;

    void'(mark_next());
    e.cycles(offset);
    e.apb.read_ok(REG_RECOVERY, value);
    e.settle();
  endtask

  virtual task body();
    logic [APB_DATA_W-1:0] value;
    int unsigned           instr;
    int unsigned           overflows;
    int unsigned           counted_before;
    int unsigned           counted_after;

    snapshot();
    for (int unsigned index = 0; index < COUNT; index++) begin
      void'(e.publish(FIRST + index));
      if (index % 16 == 15) begin
        e.msgs.wait_below(8);
      end
    end
    e.settle();
    next_instr = FIRST;

    // Empty FIFO, and a FIFO of one
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      drain_fifo();
      read_after_mark(offset);
    end
    drain_fifo();
    void'(mark_next());
    e.settle();
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      read_after_mark(offset);
      expect_recovery_level(1, $sformatf("FIFO of one, offset %0d", offset));
    end

    // Full FIFO. The model keeps both orders of pop and try open, and the
    // test checks on top that each try was either posted or counted, never
    // both.
    overflows = 0;
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      do begin
        read_status(value);
        if (value[12:8] < RECOVERY_DEPTH) begin
          void'(mark_next());
          e.settle();
        end
      end while (value[12:8] < RECOVERY_DEPTH);
      e.read_counter(CNT_RECOVERY_OVERFLOW, counted_before);

      void'(mark_next());
      e.cycles(offset);
      e.apb.read_ok(REG_RECOVERY, value);
      e.settle();
      if (value[31] !== 1'b1) begin
        fail($sformatf("full FIFO, offset %0d: RECOVERY reads 0x%08h", offset, value));
      end
      e.read_counter(CNT_RECOVERY_OVERFLOW, counted_after);
      read_status(value);
      if (counted_after - counted_before + int'(value[12:8]) != RECOVERY_DEPTH) begin
        fail($sformatf("full FIFO, offset %0d: %0d tries found it full and %0d entries remain",
                       offset, counted_after - counted_before, value[12:8]));
      end
      overflows += counted_after - counted_before;
    end
    if (next_instr > FIRST + COUNT) begin
      fail($sformatf("%0d instruments marked, only %0d built", next_instr - FIRST, COUNT));
    end
    $display("recovery_meets: %0d of %0d tries found the FIFO full", overflows, OFFSETS);
    if (overflows == 0 || overflows == OFFSETS) begin
      fail("the offsets did not reach both sides of the pop");
    end

    // CLEAR_ALL flushes the FIFO, whatever a read in its flush cycle returns
    drain_fifo();
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      instr = next_instr;
      void'(e.publish(instr));
      e.settle();
      void'(mark_next());
      e.settle();
      void'(e.clear_all(1'b1, 0));
      e.cycles(offset);
      e.apb.read_ok(REG_RECOVERY, value);
      if (value !== '0 && value !== {1'b1, 19'd0, 12'(instr)}) begin
        fail($sformatf("CLEAR_ALL, offset %0d: RECOVERY reads 0x%08h", offset, value));
      end
      e.settle();
      e.wait_sweep();
      expect_recovery_level(0, $sformatf("CLEAR_ALL, offset %0d", offset));
    end
    expect_counter(CNT_CLEAR_ALL, OFFSETS, "recovery_meets");
  endtask
endclass
