// Test sequences, selected with +TEST=<name>
package tio_tb_test_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_pkg::*;
  import tio_tb_pkg::*;

  localparam logic [MASK_W-1:0] ALL_LEVELS = '1;
  localparam int unsigned QTY_MAX = (1 << QTY_W) - 1;
  localparam int unsigned LATENCY_TARGET = 16;

  // Levels that one event marks as changed
  function automatic logic [MASK_W-1:0] change_mask(
    input opcode_e     opcode,
    input side_e       side,
    input int unsigned level
  );
    logic [NUM_LEVELS-1:0] levels;

    case (opcode)
      OP_UPDATE: levels = NUM_LEVELS'(1) << level;
      OP_INSERT: levels = {NUM_LEVELS{1'b1}} << level;
      OP_DELETE: levels = {NUM_LEVELS{1'b1}} << level;
      default:   levels = {NUM_LEVELS{1'b1}};
    endcase
    return side == SIDE_ASK ? {levels, 16'h0000} : {16'h0000, levels};
  endfunction

  class test_base;
    string           name;
    int unsigned     min_beats;
    int unsigned     min_checks;
    longint unsigned limit;
    env              e;

    function new(
      input string           name,
      input int unsigned     min_beats,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      this.name       = name;
      this.min_beats  = min_beats;
      this.min_checks = min_checks;
      this.limit      = limit;
    endfunction

    virtual task body();
    endtask

    // Short forms
    function automatic longint unsigned send(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input int unsigned qty,
      input int unsigned instr,
      input bit          last,
      input int          gap = -1
    );
      return e.send(opcode, side, level, qty, instr, last, gap);
    endfunction

    // Every level of both sides, as one batch
    function automatic longint unsigned prefill(
      input int unsigned instr,
      input int unsigned base
    );
      longint unsigned seq;

      for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
        seq = send(OP_UPDATE, SIDE_BID, level, base + 10 * level, instr, 1'b0);
        seq = send(OP_UPDATE, SIDE_ASK, level, base + 500 + 10 * level, instr,
                   level == NUM_LEVELS - 1);
      end
      return seq;
    endfunction

    function automatic void expect_beats(
      input int unsigned mark,
      input int unsigned count,
      input string       what
    );
      if (beats.size() != mark + count) begin
        fail($sformatf("%s: %0d beats delivered, %0d expected", what, beats.size() - mark, count));
      end
    endfunction

    function automatic void check_beat(
      input int unsigned       index,
      input int unsigned       core,
      input int unsigned       instr,
      input longint unsigned   seq,
      input string             what
    );
      if (index >= beats.size()) begin
        fail($sformatf("%s: beat %0d missing", what, index));
        return;
      end
      if (int'(beats[index].dest) != core || beat_instr(beats[index]) != instr ||
          beat_seq(beats[index]) != seq) begin
        fail($sformatf("%s: beat to core %0d for instrument %0d seq 0x%0h, expected core %0d instrument %0d seq 0x%0h",
                       what, beats[index].dest, beat_instr(beats[index]), beat_seq(beats[index]),
                       core, instr, seq));
      end
    endfunction

    function automatic void check_mask(
      input int unsigned       index,
      input logic [MASK_W-1:0] mask,
      input bit                resync,
      input string             what
    );
      if (index >= beats.size()) begin
        return;
      end
      if (beat_mask(beats[index]) != mask || beat_resync(beats[index]) != resync) begin
        fail($sformatf("%s: mask 0x%08h resync %0b, expected 0x%08h resync %0b", what,
                       beat_mask(beats[index]), beat_resync(beats[index]), mask, resync));
      end
    endfunction

    task automatic read_counter(
      input  logic [APB_ADDR_W-1:0] addr,
      output int unsigned           value
    );
      logic [APB_DATA_W-1:0] data;

      e.apb.read_ok(addr, data);
      value = data;
    endtask
  endclass

  // One instrument, one core, one beat
  class test_smoke extends test_base;
    function new();
      super.new("smoke", 1, 2, 20_000);
    endfunction

    virtual task body();
      longint unsigned seq;
      int unsigned     mark;

      e.apb.kernel(0, 1, 2, 3, 4, 5);
      e.apb.map(100, 5, 0);
      e.apb.subscribe(0, 5, ALL_LEVELS, 0, 0, 0);
      e.apb.credit(0, 4);

      mark = beats.size();
      seq  = send(OP_UPDATE, SIDE_BID, 0, 1000, 100, 1'b1);
      e.settle();
      expect_beats(mark, 1, "smoke");
      check_beat(mark, 0, 100, seq, "smoke");
      check_mask(mark, ALL_LEVELS, 1'b1, "smoke first record");
    endtask
  endclass

  // Every opcode at the top, middle and bottom level of both sides
  class test_opcodes extends test_base;
    localparam int unsigned INSTR = 1234;

    function new();
      super.new("opcodes", 25, 50, 60_000);
    endfunction

    virtual task body();
      int unsigned     levels[3] = '{0, 7, 15};
      longint unsigned seq;
      int unsigned     mark;
      int unsigned     qty;
      opcode_e         opcode;
      side_e           side;

      e.apb.kernel(2, 100, -50, 25, -12, 6);
      e.apb.map(INSTR, 77, 2);
      e.apb.subscribe(0, 77, ALL_LEVELS, 0, 0, 3);
      e.apb.credit(0, 64);

      mark = beats.size();
      seq  = prefill(INSTR, 1000);
      e.settle();
      expect_beats(mark, 1, "opcodes prefill");
      check_beat(mark, 0, INSTR, seq, "opcodes prefill");

      for (int op = 0; op < 4; op++) begin
        foreach (levels[index]) begin
          for (int s = 0; s < 2; s++) begin
            opcode = opcode_e'(op);
            side   = side_e'(s);
            qty    = 3000 + 100 * op + 10 * levels[index] + s;
            mark   = beats.size();
            seq    = send(opcode, side, levels[index], qty, INSTR, 1'b1);
            e.settle();
            expect_beats(mark, 1, $sformatf("%s level %0d side %0d", opcode.name(), levels[index], s));
            check_beat(mark, 0, INSTR, seq, opcode.name());
            check_mask(mark, change_mask(opcode, side, levels[index]), 1'b0, opcode.name());
          end
        end
      end
    endtask
  endclass

  // An insert at the top followed by an update at the bottom of one batch
  class test_insert0_update15 extends test_base;
    localparam int unsigned INSTR = 2000;

    function new();
      super.new("insert0_update15", 25, 50, 80_000);
    endfunction

    virtual task body();
      int unsigned     gaps[3] = '{0, 1, 3};
      side_e           first_side;
      side_e           second_side;
      longint unsigned seq;
      int unsigned     mark;
      string           what;

      // J = 4 reads levels 4 to 8, where the bottom level shows after seven deletes
      e.apb.kernel(1, 1, -2, 3, -4, 5);
      e.apb.map(INSTR, 300, 1);
      e.apb.subscribe(0, 300, ALL_LEVELS, 4, 0, 0);
      e.apb.credit(0, 64);

      mark = beats.size();
      seq  = prefill(INSTR, 2000);
      e.settle();
      expect_beats(mark, 1, "insert0_update15 prefill");

      foreach (gaps[index]) begin
        for (int pair = 0; pair < 4; pair++) begin
          first_side  = side_e'(pair[0]);
          second_side = side_e'(pair[0] ^ pair[1]);
          what = $sformatf("gap %0d sides %0d,%0d", gaps[index], first_side, second_side);

          mark = beats.size();
          seq  = send(OP_INSERT, first_side, 0, 7000 + pair, INSTR, 1'b0, gaps[index]);
          seq  = send(OP_UPDATE, second_side, 15, 9000 + 10 * pair + index, INSTR, 1'b1,
                      gaps[index]);
          e.settle();
          expect_beats(mark, 1, what);
          check_beat(mark, 0, INSTR, seq, what);
          check_mask(mark, change_mask(OP_INSERT, first_side, 0) |
                     change_mask(OP_UPDATE, second_side, 15), 1'b0, what);

          mark = beats.size();
          for (int count = 0; count < 7; count++) begin
            seq = send(OP_DELETE, second_side, 0, 100 * count + pair, INSTR, count == 6,
                       gaps[index]);
          end
          e.settle();
          expect_beats(mark, 1, {what, " deletes"});
          check_beat(mark, 0, INSTR, seq, {what, " deletes"});
          check_mask(mark, change_mask(OP_DELETE, second_side, 0), 1'b0, {what, " deletes"});
        end
      end
    endtask
  endclass

  // Events on one slot in consecutive cycles
  class test_back_to_back extends test_base;
    localparam int unsigned INSTR = 3000;

    opcode_e     opcodes[$];
    side_e       sides[$];
    int unsigned levels[$];
    bit          lasts[$];

    function new();
      super.new("back_to_back", 12, 24, 100_000);
    endfunction

    function automatic void add(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input bit          last
    );
      opcodes.push_back(opcode);
      sides.push_back(side);
      levels.push_back(level);
      lasts.push_back(last);
    endfunction

    // Sends the group at full rate. Every changed level must show in one of
    // its beats, and the last beat carries the closing sequence number.
    task automatic run_group(input string what);
      logic [MASK_W-1:0] expected;
      logic [MASK_W-1:0] seen;
      longint unsigned   seq;
      int unsigned       mark;
      int unsigned       batches;

      expected = '0;
      batches  = 0;
      mark     = beats.size();
      foreach (opcodes[index]) begin
        seq = send(opcodes[index], sides[index], levels[index], 40 * index + levels[index] + 1,
                   INSTR, lasts[index], 0);
        expected |= change_mask(opcodes[index], sides[index], levels[index]);
        batches += lasts[index];
      end
      e.settle();

      if (beats.size() <= mark || beats.size() > mark + batches) begin
        fail($sformatf("%s: %0d beats for %0d batches", what, beats.size() - mark, batches));
      end else begin
        seen = '0;
        for (int unsigned index = mark; index < beats.size(); index++) begin
          seen |= beat_mask(beats[index]);
          if (index > mark && beat_seq(beats[index]) <= beat_seq(beats[index-1])) begin
            fail($sformatf("%s: sequence numbers do not increase", what));
          end
        end
        if ((seen & expected) != expected) begin
          fail($sformatf("%s: masks 0x%08h miss changed levels 0x%08h", what, seen, expected));
        end
        check_beat(beats.size() - 1, 0, INSTR, seq, what);
      end

      opcodes.delete();
      sides.delete();
      levels.delete();
      lasts.delete();
    endtask

    virtual task body();
      int unsigned mark;

      e.apb.kernel(3, 7, -3, 2, 1, -1);
      e.apb.map(INSTR, 128, 3);
      e.apb.subscribe(0, 128, ALL_LEVELS, 1, 0, 1);
      e.apb.credit(0, 512);

      mark = beats.size();
      void'(prefill(INSTR, 500));
      e.settle();
      expect_beats(mark, 1, "back_to_back prefill");

      // One stream slot per many events, so the port must stay ready
      watch_tready = 1'b1;

      add(OP_UPDATE, SIDE_BID, 3, 1'b0);
      add(OP_UPDATE, SIDE_BID, 3, 1'b0);
      add(OP_INSERT, SIDE_BID, 0, 1'b0);
      add(OP_DELETE, SIDE_BID, 2, 1'b1);
      run_group("same side, one batch");

      add(OP_UPDATE, SIDE_BID, 1, 1'b0);
      add(OP_UPDATE, SIDE_ASK, 1, 1'b0);
      add(OP_INSERT, SIDE_ASK, 0, 1'b0);
      add(OP_DELETE, SIDE_BID, 0, 1'b0);
      add(OP_INSERT, SIDE_BID, 5, 1'b1);
      run_group("both sides, one batch");

      add(OP_UPDATE, SIDE_BID, 2, 1'b1);
      add(OP_INSERT, SIDE_BID, 2, 1'b1);
      add(OP_DELETE, SIDE_BID, 2, 1'b1);
      add(OP_UPDATE, SIDE_BID, 8, 1'b1);
      run_group("same side, one batch each");

      add(OP_UPDATE, SIDE_ASK, 0, 1'b1);
      add(OP_INSERT, SIDE_BID, 4, 1'b1);
      add(OP_DELETE, SIDE_ASK, 3, 1'b1);
      add(OP_UPDATE, SIDE_BID, 8, 1'b1);
      run_group("both sides, one batch each");

      add(OP_INSERT, SIDE_BID, 0, 1'b0);
      add(OP_INSERT, SIDE_BID, 0, 1'b1);
      add(OP_DELETE, SIDE_BID, 0, 1'b1);
      add(OP_UPDATE, SIDE_BID, 8, 1'b0);
      add(OP_UPDATE, SIDE_ASK, 8, 1'b1);
      run_group("mixed boundaries");

      add(OP_RESYNC, SIDE_BID, 4, 1'b0);
      add(OP_UPDATE, SIDE_BID, 4, 1'b1);
      add(OP_RESYNC, SIDE_ASK, 0, 1'b1);
      add(OP_UPDATE, SIDE_ASK, 0, 1'b1);
      run_group("resync");

      for (int round = 0; round < 6; round++) begin
        for (int count = 0; count < 40; count++) begin
          add(opcode_e'($urandom_range(3, 0)), side_e'($urandom_range(1, 0)),
              $urandom_range(15, 0), count == 39 || $urandom_range(99, 0) < 30);
        end
        run_group($sformatf("random run %0d", round));
      end

      watch_tready = 1'b0;
    endtask
  endclass

  // Batches over many slots, in first-touch order, up to a split
  class test_multi_slot extends test_base;
    localparam int unsigned NUM_MAPPED = 70;

    int unsigned instrs[NUM_MAPPED];

    function new();
      super.new("multi_slot", 40, 80, 200_000);
    endfunction

    function automatic int unsigned slot_of(input int unsigned index);
      return (3 + 7 * index) % NUM_SLOTS;
    endfunction

    function automatic void shuffle(ref int unsigned order[$]);
      int unsigned other;
      int unsigned value;

      for (int index = order.size() - 1; index > 0; index--) begin
        other        = $urandom_range(index, 0);
        value        = order[index];
        order[index] = order[other];
        order[other] = value;
      end
    endfunction

    // Sends one event per index in order. Returns the sequence number of each event.
    function automatic void send_touches(
      input  int unsigned     touches[$],
      output longint unsigned seqs[$]
    );
      seqs.delete();
      foreach (touches[index]) begin
        seqs.push_back(send(OP_UPDATE, side_e'(index % 2), index % NUM_LEVELS, 10 + index,
                            instrs[touches[index]], index == touches.size() - 1));
      end
    endfunction

    // Delivered beats plus records dropped must equal the jobs
    task automatic check_jobs(
      input int unsigned mark,
      input int unsigned drops_before,
      input int unsigned jobs,
      input string       what
    );
      int unsigned drops;

      read_counter(core_reg(0, CORE_DROPS), drops);
      if (beats.size() - mark + drops - drops_before != jobs) begin
        fail($sformatf("%s: %0d beats and %0d drops for %0d jobs", what, beats.size() - mark,
                       drops - drops_before, jobs));
      end
    endtask

    virtual task body();
      int unsigned     touches[$];
      int unsigned     order[$];
      longint unsigned seqs[$];
      int unsigned     mark;
      int unsigned     drops;
      int unsigned     splits_before;
      int unsigned     splits;
      longint unsigned seq_first;
      longint unsigned seq_second;
      int unsigned     first_index;

      e.apb.kernel(0, 3, 1, -1, 2, -2);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        instrs[index] = (53 + 97 * index) % NUM_INSTR;
        e.apb.map(instrs[index], slot_of(index), 0);
        e.apb.subscribe(0, slot_of(index), ALL_LEVELS, 2, 0, 0);
      end

      // Twenty slots with repeats, held back by missing credit
      touches = '{5, 2, 9, 2, 0, 5, 14, 7, 11, 0, 3, 19, 8, 9, 1, 4, 6, 10, 12, 13, 15, 16,
                  17, 18, 14};
      order   = '{5, 2, 9, 0, 14, 7, 11, 3, 19, 8, 1, 4, 6, 10, 12, 13, 15, 16, 17, 18};
      mark    = beats.size();
      send_touches(touches, seqs);
      e.events.wait_idle();
      e.cycles(2 * env::SETTLE_CYCLES);
      expect_beats(mark, 0, "first touch without credit");
      e.apb.credit(0, order.size());
      e.settle();
      expect_beats(mark, order.size(), "first touch");
      foreach (order[index]) begin
        check_beat(mark + index, 0, instrs[order[index]], seqs[seqs.size()-1], "first touch");
        check_mask(mark + index, ALL_LEVELS, 1'b1, "first record after map");
      end

      // Three slots with credit
      touches = '{31, 30, 31, 32, 30};
      order   = '{31, 30, 32};
      e.apb.credit(0, 3);
      mark = beats.size();
      send_touches(touches, seqs);
      e.settle();
      expect_beats(mark, order.size(), "first touch with credit");
      foreach (order[index]) begin
        check_beat(mark + index, 0, instrs[order[index]], seqs[seqs.size()-1],
                   "first touch with credit");
      end

      // Sixty-four slots, a few touched twice
      e.apb.credit(0, 4096);
      order.delete();
      for (int unsigned index = 0; index < 64; index++) begin
        order.push_back(index);
      end
      shuffle(order);
      touches = order;
      for (int count = 0; count < 8; count++) begin
        touches.insert($urandom_range(touches.size(), 20), order[$urandom_range(19, 0)]);
      end
      read_counter(core_reg(0, CORE_DROPS), drops);
      read_counter(REG_SPLITS, splits_before);
      mark = beats.size();
      send_touches(touches, seqs);
      e.settle();
      check_jobs(mark, drops, 64, "64 slots");
      for (int unsigned index = mark; index < beats.size(); index++) begin
        check_beat(index, 0, beat_instr(beats[index]), seqs[seqs.size()-1], "64 slots");
      end
      read_counter(REG_SPLITS, splits);
      if (splits != splits_before) begin
        fail("64 slots: batch was split");
      end

      // Sixty-five slots: the 65th starts a new batch
      order.delete();
      for (int unsigned index = 0; index < 65; index++) begin
        order.push_back(index);
      end
      shuffle(order);
      touches.delete();
      for (int unsigned index = 0; index < 64; index++) begin
        touches.push_back(order[index]);
        if (index % 16 == 15) begin
          touches.push_back(order[index / 2]);
        end
      end
      first_index = touches.size();
      touches.push_back(order[64]);
      touches.push_back(order[64]);
      read_counter(core_reg(0, CORE_DROPS), drops);
      mark = beats.size();
      send_touches(touches, seqs);
      seq_first  = seqs[first_index-1];
      seq_second = seqs[seqs.size()-1];
      e.settle();
      check_jobs(mark, drops, 65, "65 slots");
      for (int unsigned index = mark; index < beats.size(); index++) begin
        check_beat(index, 0, beat_instr(beats[index]),
                   beat_instr(beats[index]) == instrs[order[64]] ? seq_second : seq_first,
                   "65 slots");
      end
      read_counter(REG_SPLITS, splits);
      if (splits != splits_before + 1) begin
        fail($sformatf("65 slots: SPLITS went from %0d to %0d", splits_before, splits));
      end

      // Sixty-six slots, where the second part touches a slot of the first again
      shuffle(order);
      touches = order;
      touches.push_back(order[3]);
      touches.push_back(65 + $urandom_range(NUM_MAPPED - 66, 0));
      send_touches(touches, seqs);
      e.settle();
      read_counter(REG_SPLITS, splits);
      if (splits != splits_before + 2) begin
        fail($sformatf("66 slots: SPLITS is %0d, expected %0d", splits, splits_before + 2));
      end

      // Sixty-four slots into a stalled stream overflow the queue. The next
      // batch then finds the dropped slots in resync.
      e.sink.ready_percent = 0;
      order.delete();
      for (int unsigned index = 0; index < 64; index++) begin
        order.push_back(index);
      end
      shuffle(order);
      read_counter(core_reg(0, CORE_DROPS), drops);
      mark = beats.size();
      send_touches(order, seqs);
      e.events.wait_idle();
      e.cycles(4 * env::SETTLE_CYCLES);
      e.sink.ready_percent = 100;
      e.settle();
      check_jobs(mark, drops, 64, "64 slots, stalled");
      $display("64 slots, stalled: %0d beats", beats.size() - mark);
      shuffle(order);
      send_touches(order, seqs);
      e.settle();

      if (beats.size() < 40) begin
        fail("multi_slot: too few beats");
      end
    endtask
  endclass

  // Kernel outputs against the direct form, including saturation
  class test_kernel_sets extends test_base;
    localparam int unsigned NUM_CASES = 10;
    localparam int unsigned FIRST_INSTR = 500;
    localparam int unsigned FIRST_SLOT = 40;

    int          weights[NUM_KSETS][NUM_TAPS];
    int unsigned case_kset[NUM_CASES];
    int unsigned bid[NUM_CASES][KERNEL_LEVELS];
    int unsigned ask[NUM_CASES][KERNEL_LEVELS];

    function new();
      super.new("kernel_sets", 60, 120, 150_000);
    endfunction

    function automatic void set_weights(
      input int unsigned kset,
      input int          w0,
      input int          w1,
      input int          w2,
      input int          w3,
      input int          w4
    );
      weights[kset] = '{w0, w1, w2, w3, w4};
    endfunction

    function automatic void set_book(
      input int unsigned index,
      input int unsigned kset,
      input int unsigned bid_qty,
      input int unsigned ask_qty
    );
      case_kset[index] = kset;
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        bid[index][level] = bid_qty;
        ask[index][level] = ask_qty;
      end
    endfunction

    function automatic void random_book(
      input int unsigned index,
      input int unsigned kset
    );
      case_kset[index] = kset;
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        bid[index][level] = $urandom_range(QTY_MAX, 0);
        ask[index][level] = $urandom_range(QTY_MAX, 0);
      end
    endfunction

    function automatic int expected_d(
      input int unsigned index,
      input int unsigned j
    );
      longint bid_sum;
      longint ask_sum;
      longint difference;

      bid_sum = 0;
      ask_sum = 0;
      for (int unsigned tap = 0; tap < NUM_TAPS; tap++) begin
        bid_sum += longint'(weights[case_kset[index]][tap]) * longint'(bid[index][j+tap]);
        ask_sum += longint'(weights[case_kset[index]][tap]) * longint'(ask[index][j+tap]);
      end
      difference = bid_sum - ask_sum;
      if (difference > 64'sh7FFF_FFFF) begin
        return 32'h7FFF_FFFF;
      end
      if (difference < -64'sh8000_0000) begin
        return 32'h8000_0000;
      end
      return int'(difference);
    endfunction

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      longint unsigned       seq;
      int unsigned           mark;
      int                    seen;
      int                    expected;
      string                 what;

      set_weights(0, 1, 2, 3, 4, 5);
      set_weights(1, 300, -200, 100, 0, 0);
      set_weights(2, 2047, 2047, 2047, 2047, 2047);
      set_weights(3, -2048, -2048, -2048, -2048, -2048);
      set_weights(4, 2047, 2047, 1, 0, 0);
      set_weights(5, -2048, -2048, 0, 0, 0);
      set_weights(6, 2047, -2048, 2047, -2048, 2047);
      set_weights(7, int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                  int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                  int'($urandom_range(4095, 0)) - 2048);

      set_book(0, 0, 0, 0);
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        bid[0][level] = level + 1;
        ask[0][level] = KERNEL_LEVELS - level;
      end
      random_book(1, 1);
      set_book(2, 2, QTY_MAX, 0);
      set_book(3, 2, 0, QTY_MAX);
      set_book(4, 3, QTY_MAX, 0);
      set_book(5, 3, 0, QTY_MAX);
      // d0 lands exactly on 2^31-1, d1 and d2 stay inside the range
      set_book(6, 4, 0, 0);
      bid[6][0] = QTY_MAX;
      bid[6][1] = 512;
      bid[6][2] = 2558;
      // d0 lands exactly on -2^31, d1 one lot past it
      set_book(7, 5, 0, 0);
      bid[7][0] = 524288;
      bid[7][1] = 524288;
      bid[7][2] = 524289;
      set_book(8, 6, QTY_MAX, 0);
      random_book(9, 7);

      for (int unsigned kset = 0; kset < NUM_KSETS; kset++) begin
        e.apb.kernel(kset, weights[kset][0], weights[kset][1], weights[kset][2], weights[kset][3],
                     weights[kset][4]);
      end
      for (int unsigned kset = 0; kset < NUM_KSETS; kset++) begin
        for (int unsigned offset = 0; offset < 12; offset += 4) begin
          e.apb.read_ok(kset_reg(kset, offset), value);
        end
      end
      e.apb.read_ok(REG_KCMD, value);

      for (int unsigned index = 0; index < NUM_CASES; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, case_kset[index]);
        e.apb.subscribe(0, FIRST_SLOT + index, ALL_LEVELS, 0, 0, 0);
      end
      e.apb.credit(0, 256);

      for (int unsigned index = 0; index < NUM_CASES; index++) begin
        mark = beats.size();
        for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
          seq = send(OP_UPDATE, SIDE_BID, level, bid[index][level], FIRST_INSTR + index, 1'b0);
          seq = send(OP_UPDATE, SIDE_ASK, level, ask[index][level], FIRST_INSTR + index,
                     level == KERNEL_LEVELS - 1);
        end
        e.settle();
        expect_beats(mark, 1, $sformatf("kernel case %0d book", index));

        for (int unsigned j = 0; j < NUM_OUTPUTS; j++) begin
          e.apb.write_ok(core_reg(0, CORE_CFG), cfg_value(j, 0));
          mark = beats.size();
          seq  = send(OP_UPDATE, SIDE_BID, 15, 0, FIRST_INSTR + index, 1'b1);
          e.settle();
          what = $sformatf("kernel case %0d J %0d", index, j);
          expect_beats(mark, 1, what);
          check_beat(mark, 0, FIRST_INSTR + index, seq, what);
          if (beats.size() > mark) begin
            seen     = int'(beats[mark].data[BEAT_D_LSB+:DIFF_W]);
            expected = expected_d(index, j);
            if (seen != expected) begin
              fail($sformatf("%s: d = %0d, direct form gives %0d", what, seen, expected));
            end
          end
        end
      end
    endtask
  endclass

  // Random traffic on a few dozen instruments with gaps and back-pressure
  class test_random_1core extends test_base;
    localparam int unsigned NUM_MAPPED = 36;
    localparam int unsigned NUM_EVENTS = 6000;

    bit traffic_done;

    function new();
      super.new("random_1core", 50, 100, 1_000_000);
    endfunction

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(200, 20));
        e.apb.credit(0, $urandom_range(12, 1));
      end
    endtask

    virtual task body();
      int unsigned       instrs[$];
      int unsigned       slots[$];
      int unsigned       unmapped[$];
      int unsigned       candidate;
      int unsigned       batch_left;
      int unsigned       level;
      int unsigned       qty;
      int unsigned       instr;
      int unsigned       value;
      logic [MASK_W-1:0] interest;
      bit                last;

      for (int unsigned kset = 0; kset < 4; kset++) begin
        e.apb.kernel(kset, int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                     int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                     int'($urandom_range(4095, 0)) - 2048);
      end

      // Distinct instruments and slots
      while (instrs.size() < NUM_MAPPED + 4) begin
        candidate = $urandom_range(NUM_INSTR - 1, 0);
        if (!(candidate inside {instrs})) begin
          instrs.push_back(candidate);
        end
      end
      repeat (4) begin
        unmapped.push_back(instrs.pop_back());
      end
      while (slots.size() < NUM_MAPPED) begin
        candidate = $urandom_range(NUM_SLOTS - 1, 0);
        if (!(candidate inside {slots})) begin
          slots.push_back(candidate);
        end
      end

      interest = MASK_W'($urandom) | (MASK_W'(1) << $urandom_range(MASK_W - 1, 0));
      foreach (instrs[index]) begin
        e.apb.map(instrs[index], slots[index], $urandom_range(3, 0));
        if (index % 6 != 5) begin
          e.apb.subscribe(0, slots[index], interest, 0, 0, 0);
        end
      end
      e.apb.write_ok(core_reg(0, CORE_CFG), cfg_value($urandom_range(4, 0), $urandom_range(3, 0)));
      e.apb.write_ok(core_reg(0, CORE_THRESHOLD),
                     $urandom_range(1, 0) != 0 ? 0 : $urandom_range(1 << 24, 1));
      e.apb.credit(0, 16);

      e.events.gap_max = 5;
      e.sink.ready_percent = $urandom_range(90, 40);
      batch_left = 0;
      for (int unsigned count = 0; count < NUM_EVENTS; count++) begin
        if (batch_left == 0) begin
          batch_left = $urandom_range(24, 1);
          e.events.gap_percent = $urandom_range(3, 0) == 0 ? 0 : 40;
        end
        batch_left--;
        last  = batch_left == 0 || count == NUM_EVENTS - 1;
        level = $urandom_range(1, 0) != 0 ? $urandom_range(3, 0) : $urandom_range(15, 0);
        case ($urandom_range(9, 0))
          0:       qty = 0;
          1:       qty = QTY_MAX;
          default: qty = $urandom_range(QTY_MAX, 0);
        endcase
        instr = $urandom_range(19, 0) == 0 ? unmapped[$urandom_range(3, 0)] :
                instrs[$urandom_range(NUM_MAPPED - 1, 0)];
        void'(e.send(opcode_e'($urandom_range(3, 0)), side_e'($urandom_range(1, 0)), level, qty,
                     instr, last, -1, 1'b1));
      end

      traffic_done = 1'b0;
      fork
        credit_loop();
      join_none
      e.events.wait_idle();
      traffic_done = 1'b1;
      e.cycles(400);

      read_counter(REG_UNMAPPED, value);
      read_counter(REG_SPLITS, value);
      read_counter(core_reg(0, CORE_DROPS), value);
      read_counter(core_reg(0, CORE_CONFLATIONS), value);
      read_counter(core_reg(0, CORE_CREDIT), value);
    endtask
  endclass

  // Closing handshake to delivery beat for an idle core, in both schedule phases
  class test_latency extends test_base;
    localparam int unsigned INSTR = 777;
    localparam int unsigned SAMPLES = 4;
    localparam int unsigned MAX_TRIES = 40;

    function new();
      super.new("latency", 2 * SAMPLES, 4 * SAMPLES, 60_000);
    endfunction

    virtual task body();
      int unsigned     samples[2];
      int unsigned     worst[2];
      int unsigned     best[2];
      longint unsigned closing;
      int unsigned     latency;
      longint unsigned seq;
      int unsigned     mark;
      int unsigned     closing_mark;
      int unsigned     phase;
      int unsigned     tries;

      e.apb.kernel(0, 5, 4, 3, 2, 1);
      e.apb.map(INSTR, 9, 0);
      e.apb.subscribe(0, 9, ALL_LEVELS, 0, 0, 3);
      e.apb.credit(0, 100);
      e.sink.ready_percent = 100;
      watch_tready = 1'b1;

      samples = '{0, 0};
      worst   = '{0, 0};
      best    = '{1000, 1000};
      tries   = 0;
      while ((samples[0] < SAMPLES || samples[1] < SAMPLES) && tries < MAX_TRIES) begin
        e.settle();
        e.cycles(8 + tries % 3);
        mark         = beats.size();
        closing_mark = closing_cycles.size();
        seq          = send(OP_UPDATE, SIDE_BID, tries % KERNEL_LEVELS, 100 + tries, INSTR, 1'b1, 0);
        e.settle();
        tries++;

        expect_beats(mark, 1, "latency");
        if (beats.size() != mark + 1 || closing_cycles.size() != closing_mark + 1) begin
          continue;
        end
        check_beat(mark, 0, INSTR, seq, "latency");
        closing = closing_cycles[closing_mark];
        latency = int'(beats[mark].cycle - closing);
        phase   = int'((closing - release_cycle) % 2);
        samples[phase]++;
        worst[phase] = latency > worst[phase] ? latency : worst[phase];
        best[phase]  = latency < best[phase] ? latency : best[phase];
        $display("latency %0d cycles, closing handshake in cycle %0d after reset (phase %0d)",
                 latency, closing - release_cycle, phase);
        if (latency > LATENCY_TARGET) begin
          fail($sformatf("latency %0d cycles is above the target of %0d", latency,
                         LATENCY_TARGET));
        end
      end
      watch_tready = 1'b0;

      $display("LATENCY max=%0d min=%0d", worst[0] > worst[1] ? worst[0] : worst[1],
               best[0] < best[1] ? best[0] : best[1]);
      for (int unsigned index = 0; index < 2; index++) begin
        $display("latency phase %0d: %0d samples, max %0d, min %0d", index, samples[index],
                 worst[index], best[index]);
        if (samples[index] < SAMPLES) begin
          fail($sformatf("latency: %0d samples in phase %0d", samples[index], index));
        end
      end
    endtask
  endclass

  // Events of unmapped instruments are dropped, but a closing one still closes
  class test_unmapped extends test_base;
    function new();
      super.new("unmapped", 6, 12, 60_000);
    endfunction

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      longint unsigned       seq;
      int unsigned           mark;

      e.apb.kernel(0, 1, 1, 1, 1, 1);
      e.apb.map(10, 1, 0);
      e.apb.map(20, 2, 0);
      e.apb.subscribe(0, 1, ALL_LEVELS, 0, 0, 0);
      e.apb.subscribe(0, 2, ALL_LEVELS, 0, 0, 0);
      e.apb.credit(0, 64);

      // Unmapped event inside a batch
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_BID, 0, 11, 10, 1'b0));
      void'(send(OP_UPDATE, SIDE_BID, 0, 12, 999, 1'b0));
      seq = send(OP_UPDATE, SIDE_ASK, 1, 13, 20, 1'b1);
      e.settle();
      expect_beats(mark, 2, "unmapped inside");
      check_beat(mark, 0, 10, seq, "unmapped inside");
      check_beat(mark + 1, 0, 20, seq, "unmapped inside");

      // Unmapped closing event
      mark = beats.size();
      void'(send(OP_INSERT, SIDE_BID, 2, 21, 10, 1'b0));
      seq = send(OP_UPDATE, SIDE_BID, 0, 22, 998, 1'b1);
      e.settle();
      expect_beats(mark, 1, "unmapped closing");
      check_beat(mark, 0, 10, seq, "unmapped closing");
      check_mask(mark, change_mask(OP_INSERT, SIDE_BID, 2), 1'b0, "unmapped closing");

      // A batch of unmapped events only, then one mapped event
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_BID, 0, 31, 997, 1'b0));
      void'(send(OP_UPDATE, SIDE_BID, 0, 32, 996, 1'b1));
      e.settle();
      expect_beats(mark, 0, "unmapped only");
      seq = send(OP_DELETE, SIDE_ASK, 5, 33, 20, 1'b1);
      e.settle();
      expect_beats(mark, 1, "after unmapped only");
      check_beat(mark, 0, 20, seq, "after unmapped only");
      check_mask(mark, change_mask(OP_DELETE, SIDE_ASK, 5), 1'b0, "after unmapped only");

      // A lone unmapped closing event
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_ASK, 3, 41, 995, 1'b1));
      seq = send(OP_UPDATE, SIDE_ASK, 3, 42, 10, 1'b1);
      e.settle();
      expect_beats(mark, 1, "lone unmapped closing");
      check_beat(mark, 0, 10, seq, "lone unmapped closing");
      check_mask(mark, change_mask(OP_UPDATE, SIDE_ASK, 3), 1'b0, "lone unmapped closing");

      // An unmapped instrument opens a batch
      e.apb.unmap(10);
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_BID, 4, 51, 10, 1'b0));
      seq = send(OP_UPDATE, SIDE_BID, 4, 52, 20, 1'b1);
      e.settle();
      expect_beats(mark, 1, "after unmap");
      check_beat(mark, 0, 20, seq, "after unmap");

      e.apb.read_ok(REG_UNMAPPED, value);
      if (value != 6) begin
        fail($sformatf("UNMAPPED reads %0d, expected 6", value));
      end
      e.apb.read_ok(rmap_reg(1), value);
      if (value[31] !== 1'b0) begin
        fail($sformatf("RMAP of slot 1 reads 0x%08h after unmap", value));
      end
      e.apb.read_ok(rmap_reg(2), value);
      if (value[31] !== 1'b1 || value[11:0] != 20) begin
        fail($sformatf("RMAP of slot 2 reads 0x%08h", value));
      end
    endtask
  endclass

  // PSLVERR cases, each without side effect
  class test_apb_errors extends test_base;
    int unsigned errors_seen;

    function new();
      super.new("apb_errors", 1, 2, 60_000);
    endfunction

    task automatic expect_error(
      input bit                    write,
      input logic [APB_ADDR_W-1:0] addr,
      input logic [APB_DATA_W-1:0] data,
      input logic [3:0]            strb,
      input string                 what
    );
      logic [APB_DATA_W-1:0] rdata;
      logic                  slverr;

      e.apb.transfer(write, addr, data, strb, rdata, slverr);
      if (slverr !== 1'b1) begin
        fail($sformatf("%s %s 0x%04h: no PSLVERR", what, write ? "write" : "read", addr));
      end
      errors_seen++;
    endtask

    task automatic expect_value(
      input logic [APB_ADDR_W-1:0] addr,
      input logic [APB_DATA_W-1:0] expected,
      input string                 what
    );
      logic [APB_DATA_W-1:0] value;

      e.apb.read_ok(addr, value);
      if (value !== expected) begin
        fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
      end
    endtask

    virtual task body();
      logic [APB_ADDR_W-1:0] undefined[$];
      logic [APB_ADDR_W-1:0] unaligned[$];
      logic [APB_ADDR_W-1:0] read_only[$];
      logic [APB_DATA_W-1:0] value;
      logic [APB_DATA_W-1:0] accepted_call;
      longint unsigned       seq;
      int unsigned           mark;

      // First access after reset, with the sweep running
      e.apb.read_ok(REG_STATUS, value);
      if (value[1:0] !== 2'b11) begin
        fail($sformatf("STATUS reads 0x%08h during the sweep", value));
      end
      expect_error(1'b1, REG_MAP_CMD, map_cmd(1'b1, 30, 3, 0), 4'hF, "map during sweep");
      expect_value(REG_ID, ID_VALUE, "ID");
      expect_value(REG_MAP_CMD, '0, "MAP_CMD after a refused call");

      undefined = '{16'h000C, 16'h0018, 16'h001C, 16'h0024, 16'h0050, 16'h00FC, 16'h010C,
                    16'h0180, 16'h0218, 16'h021C, 16'h0300, 16'h0400, 16'h1800, 16'h2000,
                    16'hFFFC};
      unaligned = '{16'h0001, 16'h0006, 16'h0022, 16'h0201, 16'h0803, 16'h1002};
      read_only = '{REG_ID, REG_STATUS, REG_UNMAPPED, REG_SPLITS, kset_reg(0, 0),
                    kset_reg(7, 8), core_reg(0, CORE_DROPS), core_reg(3, CORE_CONFLATIONS),
                    rmap_reg(0), rmap_reg(511)};

      // Known values to compare against afterwards
      e.apb.write_ok(core_reg(0, CORE_INTEREST), 32'h1234_5678);
      e.apb.write_ok(core_reg(0, CORE_CFG), cfg_value(2, 1));
      e.apb.write_ok(core_reg(0, CORE_THRESHOLD), 32'h0000_4000);
      e.apb.write_ok(REG_KW01, weight_pair(-5, 6));

      foreach (undefined[index]) begin
        expect_error(1'b0, undefined[index], '0, 4'h0, "undefined");
        expect_error(1'b1, undefined[index], 32'hFFFF_FFFF, 4'hF, "undefined");
      end
      foreach (unaligned[index]) begin
        expect_error(1'b0, unaligned[index], '0, 4'h0, "unaligned");
        expect_error(1'b1, unaligned[index], 32'h0000_0001, 4'hF, "unaligned");
      end
      foreach (read_only[index]) begin
        expect_error(1'b1, read_only[index], 32'hA5A5_A5A5, 4'hF, "read-only");
      end

      // Partial strobes
      expect_error(1'b1, core_reg(0, CORE_INTEREST), 32'hFFFF_FFFF, 4'h7, "strobe");
      expect_error(1'b1, core_reg(0, CORE_CFG), cfg_value(0, 3), 4'h1, "strobe");
      expect_error(1'b1, core_reg(0, CORE_THRESHOLD), 32'h0000_0001, 4'h0, "strobe");
      expect_error(1'b1, core_reg(0, CORE_CREDIT), 32'h0000_0005, 4'h3, "strobe");
      expect_error(1'b1, REG_KW01, weight_pair(100, 100), 4'h3, "strobe");
      expect_error(1'b1, REG_KCMD, 32'h0000_0001, 4'h8, "strobe");
      expect_error(1'b1, REG_ERROR, 32'h0000_00FF, 4'hE, "strobe");

      // J above 4
      for (int unsigned j = 5; j < 8; j++) begin
        expect_error(1'b1, core_reg(0, CORE_CFG), cfg_value(j, 0), 4'hF, "J above 4");
      end

      expect_value(core_reg(0, CORE_INTEREST), 32'h1234_5678, "INTEREST");
      expect_value(core_reg(0, CORE_CFG), cfg_value(2, 1), "CFG");
      expect_value(core_reg(0, CORE_THRESHOLD), 32'h0000_4000, "THRESHOLD");
      expect_value(core_reg(0, CORE_CREDIT), '0, "CREDIT");
      expect_value(REG_KW01, weight_pair(-5, 6), "KW01");
      expect_value(REG_KCMD, '0, "KCMD");
      expect_value(kset_reg(1, 0), '0, "KSET_W01 of set 1");
      expect_value(REG_UNMAPPED, '0, "UNMAPPED");

      // SUB strobes once the sweep has ended
      e.apb.wait_map_idle();
      expect_error(1'b1, sub_reg(9), 32'h0000_00FF, 4'h1, "strobe");
      expect_value(sub_reg(9), '0, "SUB of slot 9");
      expect_error(1'b1, REG_MAP_CMD, map_cmd(1'b1, 30, 3, 0), 4'hE, "strobe");
      e.cycles(20);
      expect_value(REG_STATUS, '0, "STATUS after a refused call");
      expect_value(rmap_reg(3), '0, "RMAP of slot 3 after refused calls");

      // A call waits for the open batch, and a second one is refused meanwhile
      e.apb.kernel(0, 1, 0, 0, 0, 0);
      e.apb.map(10, 1, 0);
      e.apb.subscribe(0, 1, ALL_LEVELS, 0, 0, 0);
      e.apb.credit(0, 8);
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_BID, 0, 5, 10, 1'b0));
      e.events.wait_idle();
      accepted_call = map_cmd(1'b1, 30, 3, 1);
      e.apb.write_ok(REG_MAP_CMD, accepted_call);
      e.cycles(20);
      e.apb.read_ok(REG_STATUS, value);
      if (value[1] !== 1'b1) begin
        fail("MAP_BUSY clear while a call waits for the open batch");
      end
      expect_error(1'b1, REG_MAP_CMD, map_cmd(1'b1, 40, 4, 0), 4'hF, "map while busy");
      expect_value(REG_MAP_CMD, accepted_call, "MAP_CMD after a refused call");
      seq = send(OP_UPDATE, SIDE_BID, 1, 6, 10, 1'b1);
      e.apb.wait_map_idle();
      expect_value(rmap_reg(3), 32'h8000_0000 | (1 << 16) | 30, "RMAP of the accepted call");
      expect_value(rmap_reg(4), '0, "RMAP of the refused call");
      e.settle();
      expect_beats(mark, 1, "batch around a map call");
      check_beat(mark, 0, 10, seq, "batch around a map call");

      // The refused call left instrument 40 unmapped
      void'(send(OP_UPDATE, SIDE_BID, 0, 7, 40, 1'b1));
      e.settle();
      expect_value(REG_UNMAPPED, 1, "UNMAPPED after an event of a refused call");
      expect_value(REG_ERROR, '0, "ERROR");
      $display("apb_errors: %0d refused transfers", errors_seen);
    endtask
  endclass

  // Reset in mid-traffic and in the middle of the sweep
  class test_reset_traffic extends test_base;
    localparam int unsigned NUM_MAPPED = 12;

    logic [APB_ADDR_W-1:0] reset_zero[$];

    function new();
      super.new("reset_traffic", 10, 20, 200_000);
    endfunction

    task automatic setup(input int unsigned first_instr);
      e.apb.kernel(0, 3, -1, 2, 0, 1);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(first_instr + index, 20 + index, 0);
        e.apb.subscribe(0, 20 + index, ALL_LEVELS, 0, 0, 0);
      end
    endtask

    function automatic void traffic(
      input int unsigned first_instr,
      input int unsigned count
    );
      for (int unsigned index = 0; index < count; index++) begin
        void'(send(opcode_e'($urandom_range(3, 0)), side_e'($urandom_range(1, 0)),
                   $urandom_range(15, 0), $urandom_range(QTY_MAX, 0),
                   first_instr + $urandom_range(NUM_MAPPED - 1, 0),
                   index == count - 1 || $urandom_range(3, 0) == 0));
      end
    endfunction

    // Registers read zero after a reset, and STATUS shows the sweep
    task automatic check_after_reset(input string what);
      logic [APB_DATA_W-1:0] value;

      e.apb.read_ok(REG_ID, value);
      if (value !== ID_VALUE) begin
        fail($sformatf("%s: ID reads 0x%08h", what, value));
      end
      e.apb.read_ok(REG_STATUS, value);
      if (value[1:0] !== 2'b11) begin
        fail($sformatf("%s: STATUS reads 0x%08h", what, value));
      end
      foreach (reset_zero[index]) begin
        e.apb.read_ok(reset_zero[index], value);
        if (value !== '0) begin
          fail($sformatf("%s: 0x%04h reads 0x%08h after reset", what, reset_zero[index], value));
        end
      end
    endtask

    virtual task body();
      int unsigned mark;
      int unsigned reset_beats;

      reset_zero = '{REG_ERROR, REG_UNMAPPED, REG_SPLITS, REG_MAP_CMD, REG_KW01, REG_KCMD,
                     kset_reg(0, 0), core_reg(0, CORE_INTEREST), core_reg(0, CORE_CFG),
                     core_reg(0, CORE_THRESHOLD), core_reg(0, CORE_CREDIT),
                     core_reg(0, CORE_DROPS), core_reg(0, CORE_CONFLATIONS)};

      // Records queued behind little credit when the reset comes
      setup(100);
      e.apb.credit(0, 6);
      e.events.gap_percent = 30;
      e.events.gap_max     = 3;
      e.sink.ready_percent = 70;
      traffic(100, 400);
      e.cycles(250);
      e.reset(8);
      mark = beats.size();
      check_after_reset("reset in traffic");

      // A reset in the middle of the sweep
      e.cycles(100);
      e.reset(3);
      check_after_reset("reset in the sweep");
      e.cycles(600);
      reset_beats = beats.size() - mark;
      if (reset_beats != 0) begin
        fail($sformatf("%0d beats after the resets, before any new event", reset_beats));
      end

      // The block works again with a new mapping
      setup(200);
      e.apb.credit(0, 4096);
      traffic(200, 400);
      e.settle();
      if (beats.size() - mark < min_beats) begin
        fail($sformatf("%0d beats after the resets", beats.size() - mark));
      end
    endtask
  endclass

  `include "tio_tb_tests_cores.svh"
  `include "tio_tb_tests_system.svh"
  `include "tio_tb_tests_regs.svh"
  `include "tio_tb_tests_traffic.svh"
  `include "tio_tb_tests_timing.svh"
  `include "tio_tb_tests_waits.svh"
  `include "tio_tb_tests_exact.svh"

  function automatic test_base create_test(input string name);
    test_smoke            smoke;
    test_opcodes          opcodes;
    test_insert0_update15 insert0_update15;
    test_back_to_back     back_to_back;
    test_multi_slot       multi_slot;
    test_kernel_sets      kernel_sets;
    test_random_1core     random_1core;
    test_latency          latency;
    test_unmapped         unmapped;
    test_apb_errors       apb_errors;
    test_reset_traffic    reset_traffic;

    case (name)
      "smoke": begin
        smoke = new();
        return smoke;
      end
      "opcodes": begin
        opcodes = new();
        return opcodes;
      end
      "insert0_update15": begin
        insert0_update15 = new();
        return insert0_update15;
      end
      "back_to_back": begin
        back_to_back = new();
        return back_to_back;
      end
      "multi_slot": begin
        multi_slot = new();
        return multi_slot;
      end
      "kernel_sets": begin
        kernel_sets = new();
        return kernel_sets;
      end
      "random_1core": begin
        random_1core = new();
        return random_1core;
      end
      "latency": begin
        latency = new();
        return latency;
      end
      "unmapped": begin
        unmapped = new();
        return unmapped;
      end
      "apb_errors": begin
        apb_errors = new();
        return apb_errors;
      end
      "reset_traffic": begin
        reset_traffic = new();
        return reset_traffic;
      end
      "regs_header": begin
        test_regs_header regs_header = new();
        return regs_header;
      end
      "remap_burst": begin
        test_remap_burst remap_burst = new();
        return remap_burst;
      end
      "cores_config": begin
        test_cores_config cores_config = new();
        return cores_config;
      end
      "conflation": begin
        test_conflation conflation = new();
        return conflation;
      end
      "drops": begin
        test_drops drops = new();
        return drops;
      end
      "resubscribe": begin
        test_resubscribe resubscribe = new();
        return resubscribe;
      end
      "grant_commit_same_slot": begin
        test_grant_commit_same_slot grant_commit_same_slot = new();
        return grant_commit_same_slot;
      end
      "arbitration": begin
        test_arbitration arbitration = new();
        return arbitration;
      end
      "cores_random": begin
        test_cores_random cores_random = new();
        return cores_random;
      end
      "output_buffer": begin
        test_output_buffer output_buffer = new();
        return output_buffer;
      end
      "sub_under_drops": begin
        test_sub_under_drops sub_under_drops = new();
        return sub_under_drops;
      end
      "remap_cases": begin
        test_remap_cases remap_cases = new();
        return remap_cases;
      end
      "remap_back_to_back": begin
        test_remap_back_to_back remap_back_to_back = new();
        return remap_back_to_back;
      end
      "remap_move": begin
        test_remap_move remap_move = new();
        return remap_move;
      end
      "remap_closing_touch": begin
        test_remap_closing_touch remap_closing_touch = new();
        return remap_closing_touch;
      end
      "map_idle": begin
        test_map_idle map_idle = new();
        return map_idle;
      end
      "remap_full_queue": begin
        test_remap_full_queue remap_full_queue = new();
        return remap_full_queue;
      end
      "throughput": begin
        test_throughput throughput = new();
        return throughput;
      end
      "overload": begin
        test_overload overload = new();
        return overload;
      end
      "reset_full": begin
        test_reset_full reset_full = new();
        return reset_full;
      end
      "reset_rings_full": begin
        test_reset_rings_full reset_rings_full = new();
        return reset_rings_full;
      end
      "kcmd_traffic": begin
        test_kcmd_traffic kcmd_traffic = new();
        return kcmd_traffic;
      end
      "random_system": begin
        test_random_system random_system = new();
        return random_system;
      end
      "regs_traffic": begin
        test_regs_traffic regs_traffic = new();
        return regs_traffic;
      end
      "remap_retry": begin
        test_remap_retry remap_retry = new();
        return remap_retry;
      end
      "remap_mix": begin
        test_remap_mix remap_mix = new();
        return remap_mix;
      end
      "counters_traffic": begin
        test_counters_traffic counters_traffic = new();
        return counters_traffic;
      end
      "kset_traffic": begin
        test_kset_traffic kset_traffic = new();
        return kset_traffic;
      end
      "map_ring_full": begin
        test_map_ring_full map_ring_full = new();
        return map_ring_full;
      end
      "reset_after_marker": begin
        test_reset_after_marker reset_after_marker = new();
        return reset_after_marker;
      end
      "head_stream": begin
        test_head_stream head_stream = new();
        return head_stream;
      end
      "marker_drops": begin
        test_marker_drops marker_drops = new();
        return marker_drops;
      end
      "core_rate": begin
        test_core_rate core_rate = new();
        return core_rate;
      end
      "cfg_at_grant": begin
        test_cfg_at_grant cfg_at_grant = new();
        return cfg_at_grant;
      end
      "split_seq": begin
        test_split_seq split_seq = new();
        return split_seq;
      end
      "split_write": begin
        test_split_write split_write = new();
        return split_write;
      end
      default: return null;
    endcase
  endfunction

endpackage
