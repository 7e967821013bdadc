// Tests with all eight strategy cores, included in tio_tb_test_pkg

  // Shared steps of the eight-core tests
  class cores_test extends test_base;
    // Cycles to wait for a batch to reach the queues when its records are
    // held back by missing credit, so that the model still owes beats
    localparam int unsigned HOLD_CYCLES = 2 * env::SETTLE_CYCLES;

    int unsigned credit_given[NUM_CORES];
    bit          credit_saturated[NUM_CORES];

    function new(
      input string           name,
      input int unsigned     min_beats,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      super.new(name, min_beats, min_checks, limit);
    endfunction

    // Beat fields
    static function automatic int beat_d(input beat_t beat);
      return int'(beat.data[BEAT_D_LSB+:DIFF_W]);
    endfunction

    static function automatic bit beat_conflated(input beat_t beat);
      return beat.data[BEAT_CONFLATED_BIT];
    endfunction

    static function automatic string describe(input beat_t beat);
      return $sformatf("core %0d instr %0d seq 0x%0h mask 0x%08h D %0d C%0b R%0b (cycle %0d)",
                       beat.dest, beat_instr(beat), beat_seq(beat), beat_mask(beat), beat_d(beat),
                       beat_conflated(beat), beat_resync(beat), beat.cycle);
    endfunction

    // Register steps
    task automatic configure(
      input int unsigned       core,
      input logic [MASK_W-1:0] interest,
      input int unsigned       j,
      input int unsigned       threshold,
      input int unsigned       prio
    );
      e.apb.write_ok(core_reg(core, CORE_INTEREST), interest);
      e.apb.write_ok(core_reg(core, CORE_CFG), cfg_value(j, prio));
      e.apb.write_ok(core_reg(core, CORE_THRESHOLD), threshold);
    endtask

    task automatic set_sub(
      input int unsigned          slot,
      input logic [NUM_CORES-1:0] cores
    );
      e.apb.write_ok(sub_reg(slot), APB_DATA_W'(cores));
    endtask

    task automatic give(
      input int unsigned core,
      input int unsigned count
    );
      e.apb.credit(core, count);
      credit_given[core] += count;
    endtask

    task automatic expect_reg(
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

    // Waits for the stream and the pipeline without waiting for owed beats
    task automatic hold(input int unsigned count = HOLD_CYCLES);
      e.events.wait_idle();
      e.cycles(count);
    endtask

    function automatic int unsigned beats_of(
      input int unsigned core,
      input int unsigned mark
    );
      int unsigned count;

      count = 0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        count += int'(beats[index].dest) == core;
      end
      return count;
    endfunction

    // Indices of one core's beats from mark on
    function automatic void beats_for(
      input  int unsigned core,
      input  int unsigned mark,
      output int unsigned found[$]
    );
      found.delete();
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (int'(beats[index].dest) == core) begin
          found.push_back(index);
        end
      end
    endfunction

    // Every credit written is spent on a beat or still counted. The caller
    // must have let the block settle.
    task automatic check_credit_balance(input string what);
      logic [APB_DATA_W-1:0] value;
      int unsigned           expected;

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (credit_saturated[core]) begin
          continue;
        end
        e.apb.read_ok(core_reg(core, CORE_CREDIT), value);
        expected = credit_given[core] - beats_of(core, 0);
        if (value != expected) begin
          fail($sformatf("%s: CREDIT of core %0d reads %0d, but %0d were written and %0d beats delivered",
                         what, core, value, credit_given[core], beats_of(core, 0)));
        end
      end
    endtask

    task automatic check_record(
      input int unsigned       index,
      input int unsigned       core,
      input int unsigned       instr,
      input longint unsigned   seq,
      input logic [MASK_W-1:0] mask,
      input bit                conflated,
      input bit                resync,
      input string             what
    );
      if (index >= beats.size()) begin
        fail($sformatf("%s: beat %0d missing", what, index));
        return;
      end
      if (int'(beats[index].dest) != core || beat_instr(beats[index]) != instr ||
          beat_seq(beats[index]) != seq || beat_mask(beats[index]) != mask ||
          beat_conflated(beats[index]) != conflated || beat_resync(beats[index]) != resync) begin
        fail($sformatf("%s: %s, expected core %0d instr %0d seq 0x%0h mask 0x%08h C%0b R%0b",
                       what, describe(beats[index]), core, instr, seq, mask, conflated, resync));
      end
    endtask
  endclass

  // Interest, J, threshold and priority differ on every core
  class test_cores_config extends cores_test;
    localparam int unsigned INSTR = 900;
    localparam int unsigned SLOT = 33;
    localparam int unsigned GATED_INSTR = 901;
    localparam int unsigned GATED_SLOT = 34;
    localparam logic [NUM_CORES-1:0] GATED_CORES = 8'h0F;

    typedef struct {
      opcode_e     opcode;
      side_e       side;
      int unsigned level;
      int unsigned qty;
    } change_t;

    logic [MASK_W-1:0] interest[NUM_CORES] = '{
      32'h0000_0001, 32'h0000_0000, 32'h000F_0000, 32'h0000_0000,
      32'h0000_0010, 32'h0000_FF00, 32'h8000_0000, 32'hFFFF_FFFF
    };
    int unsigned       j_select[NUM_CORES] = '{0, 1, 2, 3, 4, 0, 0, 2};
    int unsigned       threshold[NUM_CORES] = '{0, 100, 0, 1, 5000, 1000, 0, 0};
    int unsigned       prio[NUM_CORES] = '{0, 1, 2, 3, 3, 0, 1, 2};

    // Books of both slots, kept by the test from the opcode rules, and the
    // levels changed since each core's last record of the slot
    int unsigned       book[2][NUM_SIDES][NUM_LEVELS];
    logic [MASK_W-1:0] pending_mask[2][NUM_CORES];
    change_t           changes[$];

    function new();
      super.new("cores_config", 50, 120, 200_000);
    endfunction

    function automatic void add(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input int unsigned qty
    );
      change_t change;

      change.opcode = opcode;
      change.side   = side;
      change.level  = level;
      change.qty    = qty;
      changes.push_back(change);
    endfunction

    function automatic void apply(
      input int unsigned which,
      input change_t     change
    );
      int unsigned side;

      side = change.side;
      case (change.opcode)
        OP_INSERT: begin
          for (int level = NUM_LEVELS - 1; level > int'(change.level); level--) begin
            book[which][side][level] = book[which][side][level-1];
          end
          book[which][side][change.level] = change.qty;
        end
        OP_DELETE: begin
          for (int unsigned level = change.level; level < NUM_LEVELS - 1; level++) begin
            book[which][side][level] = book[which][side][level+1];
          end
          book[which][side][NUM_LEVELS-1] = change.qty;
        end
        default: book[which][side][change.level] = change.qty;
      endcase
    endfunction

    // The kernel set is w0 = 1 and nothing else, so d_j is bid_j - ask_j
    function automatic int d_of(
      input int unsigned which,
      input int unsigned j
    );
      return int'(book[which][SIDE_BID][j]) - int'(book[which][SIDE_ASK][j]);
    endfunction

    function automatic logic [NUM_CORES-1:0] hits(
      input int unsigned       which,
      input logic [MASK_W-1:0] mask
    );
      logic [NUM_CORES-1:0] result;
      int                   d;

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        d = d_of(which, j_select[core]);
        result[core] = (mask & interest[core]) != 0 ||
                       (threshold[core] != 0 && (d < 0 ? -d : d) >= int'(threshold[core]));
      end
      return result;
    endfunction

    // Sends the queued changes as one batch and checks that exactly the
    // expected cores get one beat each, with every level changed since their
    // last record. want is the set the case was written for, as a check on
    // the stimulus itself.
    task automatic run_case(
      input string                what,
      input int unsigned          which,
      input bit                   first,
      input logic [NUM_CORES-1:0] want
    );
      logic [NUM_CORES-1:0] subscribed;
      logic [NUM_CORES-1:0] expected;
      logic [NUM_CORES-1:0] seen;
      logic [MASK_W-1:0]    mask;
      longint unsigned      seq;
      int unsigned          instr;
      int unsigned          mark;
      int unsigned          core;

      instr      = which == 0 ? INSTR : GATED_INSTR;
      subscribed = which == 0 ? 8'hFF : GATED_CORES;
      mask       = '0;
      mark       = beats.size();
      foreach (changes[index]) begin
        seq = send(changes[index].opcode, changes[index].side, changes[index].level,
                   changes[index].qty, instr, index == changes.size() - 1);
        apply(which, changes[index]);
        mask |= change_mask(changes[index].opcode, changes[index].side, changes[index].level);
      end
      changes.delete();

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        pending_mask[which][core] |= mask;
      end
      expected = first ? subscribed : hits(which, mask) & subscribed;
      if (expected != want) begin
        fail($sformatf("%s: the stimulus gives cores 0x%02h, the case is for 0x%02h", what,
                       expected, want));
      end
      e.settle();

      seen = '0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        core = beats[index].dest;
        if (!expected[core] || seen[core]) begin
          fail($sformatf("%s: unexpected beat %s", what, describe(beats[index])));
          continue;
        end
        seen[core] = 1'b1;
        check_record(index, core, instr, seq, first ? ALL_LEVELS : pending_mask[which][core], 1'b0,
                     first, what);
        pending_mask[which][core] = '0;
        if (beat_d(beats[index]) != d_of(which, j_select[core])) begin
          fail($sformatf("%s: core %0d got D = %0d, expected d_%0d = %0d", what, core,
                         beat_d(beats[index]), j_select[core], d_of(which, j_select[core])));
        end
      end
      if (seen != expected) begin
        fail($sformatf("%s: beats for cores 0x%02h, expected 0x%02h", what, seen, expected));
      end
      $display("cores_config: %s, mask 0x%08h, beats for cores 0x%02h", what, mask, seen);
    endtask

    virtual task body();
      e.apb.kernel(0, 1, 0, 0, 0, 0);
      e.apb.map(INSTR, SLOT, 0);
      e.apb.map(GATED_INSTR, GATED_SLOT, 0);
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure(core, interest[core], j_select[core], threshold[core], prio[core]);
        give(core, 64);
      end
      set_sub(SLOT, 8'hFF);
      set_sub(GATED_SLOT, GATED_CORES);

      // First records after the map carry resync for every subscribed core
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        add(OP_UPDATE, SIDE_BID, level, 1000);
        add(OP_UPDATE, SIDE_ASK, level, 1000);
      end
      run_case("first records", 0, 1'b1, 8'hFF);

      // Core 1, d_1 at its threshold of 100 and one below, both signs
      add(OP_UPDATE, SIDE_BID, 1, 1100);
      run_case("d_1 = 100, threshold hit without interest hit", 0, 1'b0, 8'h82);
      add(OP_UPDATE, SIDE_BID, 1, 1099);
      run_case("d_1 = 99, one below the threshold", 0, 1'b0, 8'h80);
      add(OP_UPDATE, SIDE_ASK, 1, 1199);
      run_case("d_1 = -100, negative at the threshold", 0, 1'b0, 8'h86);
      add(OP_UPDATE, SIDE_ASK, 1, 1198);
      run_case("d_1 = -99, negative one below", 0, 1'b0, 8'h84);

      // Core 5, bid levels 8 to 15 and |d_0| of 1000
      add(OP_UPDATE, SIDE_BID, 9, 5);
      run_case("interest hit without threshold hit", 0, 1'b0, 8'hA0);
      add(OP_UPDATE, SIDE_BID, 0, 2000);
      run_case("d_0 = 1000 at the threshold of core 5, zero threshold of core 6", 0, 1'b0,
               8'hA1);
      add(OP_UPDATE, SIDE_ASK, 0, 1001);
      run_case("d_0 = 999, one below", 0, 1'b0, 8'h84);

      // Threshold 0 stays disabled for a large d_2
      add(OP_UPDATE, SIDE_BID, 2, QTY_MAX);
      run_case("d_2 large with threshold 0", 0, 1'b0, 8'h80);

      // Core 3 hits on any nonzero d_3, core 4 on |d_4| of 5000
      add(OP_UPDATE, SIDE_ASK, 3, 1001);
      run_case("d_3 = -1", 0, 1'b0, 8'h8C);
      add(OP_UPDATE, SIDE_ASK, 4, 6000);
      run_case("d_4 = -5000", 0, 1'b0, 8'h98);
      add(OP_UPDATE, SIDE_ASK, 4, 5999);
      run_case("d_4 = -4999", 0, 1'b0, 8'h88);
      add(OP_UPDATE, SIDE_BID, 4, 6000);
      run_case("d_4 = 1 with an interest hit on core 4", 0, 1'b0, 8'h98);
      add(OP_UPDATE, SIDE_BID, 4, 11000);
      run_case("d_4 = 5001 with an interest hit on core 4", 0, 1'b0, 8'h98);

      // Shifts and several events in one batch
      add(OP_UPDATE, SIDE_ASK, 3, 1000);
      add(OP_INSERT, SIDE_ASK, 14, 77);
      run_case("insert at ask level 14", 0, 1'b0, 8'hD4);
      add(OP_DELETE, SIDE_BID, 0, 3);
      run_case("delete at bid level 0", 0, 1'b0, 8'hBB);
      add(OP_UPDATE, SIDE_BID, 3, 12);
      add(OP_UPDATE, SIDE_ASK, 7, 12);
      add(OP_UPDATE, SIDE_BID, 3, 1000);
      run_case("two levels, d_3 back to zero", 0, 1'b0, 8'h82);

      // The second slot is subscribed by cores 0 to 3 only
      add(OP_UPDATE, SIDE_BID, 0, 10);
      run_case("first records of the gated slot", 1, 1'b1, 8'h0F);
      add(OP_RESYNC, SIDE_BID, 0, 20);
      add(OP_RESYNC, SIDE_ASK, 0, 30);
      add(OP_UPDATE, SIDE_BID, 1, 500);
      add(OP_UPDATE, SIDE_BID, 3, 7);
      run_case("every level of the gated slot", 1, 1'b0, 8'h0F);

      check_credit_balance("cores_config");
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        expect_reg(core_reg(core, CORE_DROPS), 0, "DROPS");
        expect_reg(core_reg(core, CORE_CONFLATIONS), 0, "CONFLATIONS");
      end
    endtask
  endclass

  // Jobs folded into a staged record and into one waiting in the queue
  class test_conflation extends cores_test;
    localparam int unsigned CORE = 2;
    localparam int unsigned FIRST_INSTR = 3000;
    localparam int unsigned FIRST_SLOT = 60;
    localparam int unsigned NUM_MAPPED = 4;
    localparam logic [MASK_W-1:0] INTEREST = 32'h0001_0001;

    function new();
      super.new("conflation", 9, 40, 100_000);
    endfunction

    virtual task body();
      longint unsigned seq[6];
      int unsigned     mark;

      // Bid level 0 and ask level 0 only, so most changes below are misses
      e.apb.kernel(0, 1, 0, 0, 0, 0);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, 8'(1 << CORE));
      end
      configure(CORE, INTEREST, 0, 0, 0);

      // First records, which spend the only credits
      give(CORE, NUM_MAPPED);
      mark = beats.size();
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        void'(send(OP_UPDATE, SIDE_BID, 0, 100, FIRST_INSTR + index, index == NUM_MAPPED - 1));
      end
      e.settle();
      expect_beats(mark, NUM_MAPPED, "first records");

      // A staged record held without credit takes two later batches, one of
      // them a miss
      mark   = beats.size();
      seq[0] = send(OP_UPDATE, SIDE_BID, 0, 5, FIRST_INSTR, 1'b1);
      hold();
      seq[1] = send(OP_UPDATE, SIDE_ASK, 5, 7, FIRST_INSTR, 1'b1);
      hold();
      seq[2] = send(OP_INSERT, SIDE_BID, 14, 9, FIRST_INSTR, 1'b1);
      hold();
      expect_beats(mark, 0, "staged record without credit");
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 2, "CONFLATIONS after two folded jobs");
      give(CORE, 1);
      e.settle();
      expect_beats(mark, 1, "staged record");
      check_record(mark, CORE, FIRST_INSTR, seq[2], 32'h0020_C001, 1'b1, 1'b0, "staged record");

      // A miss while nothing is pending only adds its level to the next record
      mark   = beats.size();
      seq[0] = send(OP_UPDATE, SIDE_ASK, 3, 1, FIRST_INSTR, 1'b1);
      hold();
      seq[1] = send(OP_UPDATE, SIDE_ASK, 0, 2, FIRST_INSTR, 1'b1);
      hold();
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 2, "CONFLATIONS after a miss");
      give(CORE, 1);
      e.settle();
      expect_beats(mark, 1, "miss then hit");
      check_record(mark, CORE, FIRST_INSTR, seq[1], 32'h0009_0000, 1'b0, 1'b0, "miss then hit");

      // Three records, the second waits in the queue behind the staged one
      // when a job folds into it, then the staged one takes a job too
      mark = beats.size();
      void'(send(OP_UPDATE, SIDE_BID, 0, 11, FIRST_INSTR + 1, 1'b0));
      void'(send(OP_UPDATE, SIDE_BID, 0, 12, FIRST_INSTR + 2, 1'b0));
      seq[0] = send(OP_UPDATE, SIDE_BID, 0, 13, FIRST_INSTR + 3, 1'b1);
      hold();
      void'(send(OP_UPDATE, SIDE_BID, 7, 14, FIRST_INSTR + 2, 1'b0));
      seq[1] = send(OP_UPDATE, SIDE_ASK, 0, 15, FIRST_INSTR + 2, 1'b1);
      hold();
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 3, "CONFLATIONS after a job on a queued record");
      seq[2] = send(OP_UPDATE, SIDE_BID, 1, 16, FIRST_INSTR + 1, 1'b1);
      hold();
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 4, "CONFLATIONS after a job on the staged record");
      expect_beats(mark, 0, "queued records without credit");
      give(CORE, 3);
      e.settle();
      expect_beats(mark, 3, "queued records");
      check_record(mark, CORE, FIRST_INSTR + 1, seq[2], 32'h0000_0003, 1'b1, 1'b0,
                   "staged record, folded");
      check_record(mark + 1, CORE, FIRST_INSTR + 2, seq[1], 32'h0001_0081, 1'b1, 1'b0,
                   "queued record, folded in place");
      check_record(mark + 2, CORE, FIRST_INSTR + 3, seq[0], 32'h0000_0001, 1'b0, 1'b0,
                   "queued record");

      check_credit_balance("conflation");
      expect_reg(core_reg(CORE, CORE_DROPS), 0, "DROPS");
    endtask
  endclass

  // Drop-oldest in a queue that no credit empties
  class test_drops extends cores_test;
    localparam int unsigned CORE = 0;
    localparam int unsigned OTHER = 1;
    localparam int unsigned FIRST_INSTR = 3500;
    localparam int unsigned FIRST_SLOT = 300;
    localparam int unsigned NUM_MAPPED = 45;
    // One staged record and a full queue
    localparam int unsigned HELD = RING_DEPTH + 1;
    localparam int unsigned FIRST_DROPS = NUM_MAPPED - HELD;
    // Jobs leave the coalescer at one per two cycles
    localparam int unsigned BATCH_CYCLES = 2 * NUM_MAPPED + HOLD_CYCLES;

    logic [MASK_W-1:0] masks[NUM_MAPPED];

    function new();
      super.new("drops", 200, 400, 200_000);
    endfunction

    // One event per slot of the list, in order, as one batch
    function automatic longint unsigned touch(
      input int unsigned indices[$],
      input int unsigned shift
    );
      longint unsigned seq;
      int unsigned     level;

      foreach (indices[position]) begin
        level = (indices[position] + shift) % NUM_LEVELS;
        masks[indices[position]] = change_mask(OP_UPDATE, SIDE_BID, level);
        seq = send(OP_UPDATE, SIDE_BID, level, 40 + position, FIRST_INSTR + indices[position],
                   position == indices.size() - 1, 0);
      end
      return seq;
    endfunction

    virtual task body();
      int unsigned       all[$];
      int unsigned       list[$];
      int unsigned       expected[$];
      int unsigned       found[$];
      longint unsigned   seq_first;
      longint unsigned   seq_second;
      int unsigned       mark;
      int unsigned       other_mark;
      int unsigned       index;

      e.apb.kernel(0, 2, -1, 0, 0, 1);
      for (index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, 8'((1 << CORE) | (1 << OTHER)));
        all.push_back(index);
      end
      configure(CORE, ALL_LEVELS, 0, 0, 0);
      configure(OTHER, ALL_LEVELS, 1, 0, 3);
      give(OTHER, 4096);

      // First records of every slot, which spend every credit of the core
      give(CORE, NUM_MAPPED);
      void'(touch(all, 0));
      e.settle();
      if (beats_of(CORE, 0) != NUM_MAPPED) begin
        fail($sformatf("first records: %0d beats", beats_of(CORE, 0)));
      end

      // 45 records for one staged place and 32 in the queue: each of the
      // last 12 jobs drops the oldest queued record and queues its own
      mark       = beats.size();
      seq_first  = touch(all, 1);
      hold(BATCH_CYCLES);
      expect_beats(mark, NUM_MAPPED, "control core while the other starves");
      expect_reg(core_reg(CORE, CORE_DROPS), FIRST_DROPS, "DROPS after one batch");
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 0, "CONFLATIONS after one batch");
      mark = beats.size();
      give(CORE, HELD);
      e.settle();
      beats_for(CORE, mark, found);
      expected = '{0};
      for (index = FIRST_DROPS + 1; index < NUM_MAPPED; index++) begin
        expected.push_back(index);
      end
      if (found.size() != expected.size()) begin
        fail($sformatf("after the drops: %0d beats, expected %0d", found.size(), expected.size()));
      end
      foreach (found[position]) begin
        if (position < expected.size()) begin
          check_record(found[position], CORE, FIRST_INSTR + expected[position], seq_first,
                       masks[expected[position]], 1'b0, 1'b0, "record kept through the drops");
        end
      end

      // The dropped slots come back with resync on their next job
      list.delete();
      for (index = 1; index <= FIRST_DROPS; index++) begin
        list.push_back(index);
      end
      mark       = beats.size();
      seq_second = touch(list, 2);
      hold(BATCH_CYCLES);
      give(CORE, FIRST_DROPS);
      e.settle();
      beats_for(CORE, mark, found);
      if (found.size() != FIRST_DROPS) begin
        fail($sformatf("dropped slots: %0d beats, expected %0d", found.size(), FIRST_DROPS));
      end
      foreach (found[position]) begin
        check_record(found[position], CORE, FIRST_INSTR + list[position], seq_second, ALL_LEVELS,
                     1'b0, 1'b1, "dropped slot");
      end
      expect_reg(core_reg(CORE, CORE_DROPS), FIRST_DROPS, "DROPS after the resync records");

      // Overflow again, then five pending slots fold a job and five dropped
      // ones queue again, each pushing out the oldest queued record
      mark      = beats.size();
      seq_first = touch(all, 3);
      hold(BATCH_CYCLES);
      list = '{40, 41, 42, 43, 44, 1, 2, 3, 4, 5};
      other_mark = beats.size();
      seq_second = touch(list, 4);
      for (index = 40; index < NUM_MAPPED; index++) begin
        masks[index] |= change_mask(OP_UPDATE, SIDE_BID, (index + 3) % NUM_LEVELS);
      end
      hold(BATCH_CYCLES);
      expect_beats(other_mark, list.size(), "control core, second batch");
      expect_reg(core_reg(CORE, CORE_DROPS), 2 * FIRST_DROPS + 5, "DROPS after two overflows");
      expect_reg(core_reg(CORE, CORE_CONFLATIONS), 5, "CONFLATIONS after the second batch");
      give(CORE, HELD);
      e.settle();
      beats_for(CORE, mark, found);
      if (found.size() != HELD) begin
        fail($sformatf("second overflow: %0d beats, expected %0d", found.size(), HELD));
      end
      for (int unsigned position = 0; position < found.size() && position < HELD; position++) begin
        if (position == 0) begin
          check_record(found[position], CORE, FIRST_INSTR, seq_first, masks[0], 1'b0, 1'b0,
                       "staged record");
        end else if (position < HELD - 10) begin
          index = FIRST_DROPS + 5 + position;
          check_record(found[position], CORE, FIRST_INSTR + index, seq_first, masks[index], 1'b0,
                       1'b0, "record kept");
        end else if (position < HELD - 5) begin
          index = FIRST_DROPS + 5 + position;
          check_record(found[position], CORE, FIRST_INSTR + index, seq_second, masks[index], 1'b1,
                       1'b0, "record folded");
        end else begin
          index = position - (HELD - 5) + 1;
          check_record(found[position], CORE, FIRST_INSTR + index, seq_second, ALL_LEVELS, 1'b0,
                       1'b1, "dropped slot queued again");
        end
      end
      check_credit_balance("drops");
    endtask
  endclass

  // Levels changed while a core is unsubscribed reach its next record
  class test_resubscribe extends cores_test;
    localparam int unsigned CORE = 3;
    localparam int unsigned CONTROL = 0;
    localparam int unsigned INSTR = 3700;
    localparam int unsigned SLOT = 470;
    localparam logic [NUM_CORES-1:0] BOTH = 8'((1 << CORE) | (1 << CONTROL));
    localparam logic [NUM_CORES-1:0] CONTROL_ONLY = 8'(1 << CONTROL);

    function new();
      super.new("resubscribe", 10, 30, 100_000);
    endfunction

    // One update as a batch, with the beats it gives to each core
    task automatic step(
      input  side_e           side,
      input  int unsigned     level,
      input  int unsigned     control_beats,
      input  int unsigned     core_beats,
      input  string           what,
      output longint unsigned seq,
      output int unsigned     mark
    );
      mark = beats.size();
      seq  = send(OP_UPDATE, side, level, 100 + level, INSTR, 1'b1);
      if (core_beats == 0) begin
        hold();
      end else begin
        e.settle();
      end
      if (beats_of(CONTROL, mark) != control_beats || beats_of(CORE, mark) != core_beats) begin
        fail($sformatf("%s: %0d beats for core %0d and %0d for core %0d, expected %0d and %0d",
                       what, beats_of(CONTROL, mark), CONTROL, beats_of(CORE, mark), CORE,
                       control_beats, core_beats));
      end
    endtask

    function automatic int unsigned core_beat(input int unsigned mark);
      int unsigned found[$];

      beats_for(CORE, mark, found);
      return found.size() == 0 ? beats.size() : found[0];
    endfunction

    virtual task body();
      longint unsigned seq;
      int unsigned     mark;
      int unsigned     index;

      e.apb.kernel(0, 1, 0, 0, 0, 0);
      e.apb.map(INSTR, SLOT, 0);
      configure(CORE, ALL_LEVELS, 0, 0, 3);
      configure(CONTROL, ALL_LEVELS, 0, 0, 0);
      set_sub(SLOT, BOTH);
      give(CONTROL, 64);
      give(CORE, 3);

      step(SIDE_BID, 2, 1, 1, "first record", seq, mark);
      step(SIDE_BID, 3, 1, 1, "record before the unsubscribe", seq, mark);
      check_record(core_beat(mark), CORE, INSTR, seq, 32'h0000_0008, 1'b0, 1'b0,
                   "record before the unsubscribe");

      // Bid level 5 changes while the core is unsubscribed, bid level 0 after
      set_sub(SLOT, CONTROL_ONLY);
      step(SIDE_BID, 5, 1, 0, "unsubscribed", seq, mark);
      set_sub(SLOT, BOTH);
      step(SIDE_BID, 0, 1, 1, "subscribed again", seq, mark);
      index = core_beat(mark);
      if (index < beats.size()) begin
        $display("resubscribe: record after the new subscription: %s", describe(beats[index]));
      end
      if (index < beats.size() && beat_resync(beats[index])) begin
        check_record(index, CORE, INSTR, seq, ALL_LEVELS, 1'b0, 1'b1, "subscribed again");
      end else begin
        check_record(index, CORE, INSTR, seq, 32'h0000_0021, 1'b0, 1'b0, "subscribed again");
      end

      // A pending record stays pending through an unsubscribe and folds the
      // next job in
      step(SIDE_BID, 9, 1, 0, "pending without credit", seq, mark);
      set_sub(SLOT, CONTROL_ONLY);
      step(SIDE_ASK, 1, 1, 0, "pending and unsubscribed", seq, mark);
      give(CORE, 1);
      e.settle();
      expect_beats(mark, 2, "pending record after the credit");
      check_record(core_beat(mark), CORE, INSTR, seq, 32'h0002_0200, 1'b1, 1'b0,
                   "pending and unsubscribed");

      // Unsubscribed and clear, the record only collects levels
      give(CORE, 1);
      step(SIDE_BID, 4, 1, 0, "unsubscribed and clear", seq, mark);
      set_sub(SLOT, BOTH);
      step(SIDE_BID, 6, 1, 1, "subscribed once more", seq, mark);
      check_record(core_beat(mark), CORE, INSTR, seq, 32'h0000_0050, 1'b0, 1'b0,
                   "subscribed once more");
      check_credit_balance("resubscribe");
    endtask
  endclass

  // A job that commits on a slot in the cycle that the slot's staged record
  // is granted. The credit write is swept across the job's arrival.
  class test_grant_commit_same_slot extends cores_test;
    localparam int unsigned CORE = 0;
    localparam int unsigned INSTR = 3800;
    localparam int unsigned SLOT = 480;
    localparam int unsigned MAX_DELAY = 28;
    localparam logic [MASK_W-1:0] FIRST_MASK = 32'h0000_0002;
    localparam logic [MASK_W-1:0] SECOND_MASK = 32'h0000_0004;

    typedef struct {
      int unsigned phase;
      int          credit_offset;
      int          beat_offset;
      bit          split;
    } outcome_t;

    outcome_t outcomes[$];

    function new();
      super.new("grant_commit_same_slot", 80, 200, 400_000);
    endfunction

    task automatic attempt(
      input int unsigned shift,
      input int unsigned delay
    );
      longint unsigned first_seq;
      longint unsigned second_seq;
      longint unsigned closing;
      longint unsigned credit_cycle;
      outcome_t        outcome;
      int unsigned     closing_mark;
      int unsigned     mark;
      string           what;

      what = $sformatf("shift %0d delay %0d", shift, delay);
      first_seq = send(OP_UPDATE, SIDE_BID, 1, 10 + delay, INSTR, 1'b1, 0);
      hold();
      e.cycles(shift);

      // The second batch and the credit write start in the same cycle
      mark         = beats.size();
      closing_mark = closing_cycles.size();
      second_seq   = send(OP_UPDATE, SIDE_BID, 2, 20 + delay, INSTR, 1'b1, 0);
      e.cycles(delay);
      give(CORE, 1);
      credit_cycle = cycle_count;
      hold();

      if (closing_cycles.size() != closing_mark + 1 || beats.size() == mark) begin
        fail($sformatf("%s: %0d closing handshakes, %0d beats", what,
                       closing_cycles.size() - closing_mark, beats.size() - mark));
        return;
      end
      closing               = closing_cycles[closing_mark];
      outcome.phase         = int'((closing - release_cycle) % 2);
      outcome.credit_offset = int'(credit_cycle - closing);
      outcome.beat_offset   = int'(beats[mark].cycle - closing);
      outcome.split         = beat_seq(beats[mark]) == first_seq;

      // Either the grant came first and the second job starts a record of
      // its own, or the job folded into the staged record
      expect_beats(mark, 1, what);
      if (outcome.split) begin
        check_record(mark, CORE, INSTR, first_seq, FIRST_MASK, 1'b0, 1'b0, {what, ", first"});
        give(CORE, 1);
        e.settle();
        expect_beats(mark, 2, what);
        check_record(mark + 1, CORE, INSTR, second_seq, SECOND_MASK, 1'b0, 1'b0,
                     {what, ", second"});
      end else begin
        check_record(mark, CORE, INSTR, second_seq, FIRST_MASK | SECOND_MASK, 1'b1, 1'b0,
                     {what, ", folded"});
      end
      outcomes.push_back(outcome);
    endtask

    virtual task body();
      int unsigned splits[2];
      int unsigned folds[2];
      int          last_split[2];
      int          first_fold[2];
      bit          adjacent;

      e.apb.kernel(0, 1, 0, 0, 0, 0);
      e.apb.map(INSTR, SLOT, 0);
      configure(CORE, ALL_LEVELS, 0, 0, 3);
      set_sub(SLOT, 8'(1 << CORE));
      give(CORE, 1);
      void'(send(OP_UPDATE, SIDE_BID, 0, 1, INSTR, 1'b1));
      e.settle();

      for (int unsigned shift = 0; shift < 2; shift++) begin
        for (int unsigned delay = 0; delay <= MAX_DELAY; delay++) begin
          attempt(shift, delay);
        end
      end

      // A split whose beat is one cycle ahead of a fold in the same phase
      // was granted in the cycle in which the second job committed
      splits     = '{0, 0};
      folds      = '{0, 0};
      last_split = '{-1, -1};
      first_fold = '{1000, 1000};
      foreach (outcomes[index]) begin
        $display("grant_commit_same_slot: phase %0d credit +%0d beat +%0d %s",
                 outcomes[index].phase, outcomes[index].credit_offset,
                 outcomes[index].beat_offset, outcomes[index].split ? "split" : "folded");
        if (outcomes[index].split) begin
          splits[outcomes[index].phase]++;
          if (outcomes[index].beat_offset > last_split[outcomes[index].phase]) begin
            last_split[outcomes[index].phase] = outcomes[index].beat_offset;
          end
        end else begin
          folds[outcomes[index].phase]++;
          if (outcomes[index].beat_offset < first_fold[outcomes[index].phase]) begin
            first_fold[outcomes[index].phase] = outcomes[index].beat_offset;
          end
        end
      end
      adjacent = 1'b0;
      for (int unsigned phase = 0; phase < 2; phase++) begin
        $display("grant_commit_same_slot: phase %0d, %0d split and %0d folded, last split beat +%0d, first folded beat +%0d",
                 phase, splits[phase], folds[phase], last_split[phase], first_fold[phase]);
        if (splits[phase] == 0 || folds[phase] == 0) begin
          fail($sformatf("the credit sweep did not cross the job's commit in phase %0d", phase));
        end
        if (last_split[phase] >= first_fold[phase]) begin
          $display("grant_commit_same_slot: phase %0d, the job did not commit at a fixed offset",
                   phase);
        end
        if (last_split[phase] + 1 == first_fold[phase]) begin
          adjacent = 1'b1;
          $display("GRANT_COMMIT_SAME_CYCLE reached in phase %0d: the grant of the beat at +%0d took the record in the cycle in which the second job committed",
                   phase, last_split[phase]);
        end
      end
      if (!adjacent) begin
        $display("GRANT_COMMIT_SAME_CYCLE not shown: no split and folded beats one cycle apart");
      end
      check_credit_balance("grant_commit_same_slot");
    endtask
  endclass

  // Round robin, priorities with aging, and credit saturation
  class test_arbitration extends cores_test;
    localparam int unsigned FIRST_INSTR = 1500;
    localparam int unsigned FIRST_SLOT = 100;
    localparam int unsigned NUM_MAPPED = 40;
    localparam int unsigned BATCH_CYCLES = 2 * NUM_MAPPED + HOLD_CYCLES;
    localparam int unsigned ROUND_CREDITS = 16;
    localparam int unsigned ROTATION_BEATS = 64;
    // Grant, output buffer and the credit write's own cycle
    localparam int unsigned AGE_SLACK = 16;
    localparam int unsigned TOP_CREDITS = 600;
    localparam int unsigned LOW_CREDITS = 40;

    int unsigned     prio[NUM_CORES] = '{0, 1, 2, 3, 3, 3, 3, 3};
    longint unsigned credit_cycle[NUM_CORES];
    int unsigned     round;

    function new();
      super.new("arbitration", 400, 800, 400_000);
    endfunction

    // One event on every slot, as one batch
    function automatic void touch_all();
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        void'(send(OP_UPDATE, side_e'(round % 2), (index + round) % NUM_LEVELS, 1 + index + round,
                   FIRST_INSTR + index, index == NUM_MAPPED - 1, 0));
      end
      round++;
    endfunction

    function automatic int first_beat(
      input int unsigned core,
      input int unsigned mark
    );
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (int'(beats[index].dest) == core) begin
          return index;
        end
      end
      return -1;
    endfunction

    // The first beat of a waiting core comes after whole 64-cycle periods
    // while cores of priority 3 are still being served
    task automatic check_aging(
      input int unsigned core,
      input int unsigned mark
    );
      int          index;
      int unsigned periods;
      longint      waited;
      bit          busy_after;

      periods = 3 - prio[core];
      index   = first_beat(core, mark);
      if (index < 0) begin
        fail($sformatf("aging: no beat for core %0d", core));
        return;
      end
      waited = longint'(beats[index].cycle) - longint'(credit_cycle[core]);
      $display("arbitration: core %0d of priority %0d waited %0d cycles for its first beat",
               core, prio[core], waited);
      if (waited < periods * AGE_STEP || waited > periods * AGE_STEP + AGE_SLACK) begin
        fail($sformatf("aging: core %0d of priority %0d got its first beat %0d cycles after its credit, expected %0d to %0d",
                       core, prio[core], waited, periods * AGE_STEP,
                       periods * AGE_STEP + AGE_SLACK));
      end
      busy_after = 1'b0;
      for (int unsigned next = index + 1; next < beats.size() && next <= index + 8; next++) begin
        busy_after |= prio[beats[next].dest] == 3;
      end
      if (!busy_after) begin
        fail($sformatf("aging: no core of priority 3 was served right after core %0d", core));
      end
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      int                    start;
      int unsigned           mark;

      e.apb.kernel(0, 1, 2, 3, 4, 5);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, 8'hFF);
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure(core, ALL_LEVELS, core % NUM_OUTPUTS, 0, 2);
      end

      // Round robin at one priority, every core with a full queue
      touch_all();
      hold(BATCH_CYCLES);
      mark = beats.size();
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        give(core, ROUND_CREDITS);
      end
      e.cycles(2 * NUM_CORES * ROUND_CREDITS + HOLD_CYCLES);
      expect_beats(mark, NUM_CORES * ROUND_CREDITS, "round robin");
      start = first_beat(NUM_CORES - 1, mark);
      if (start < 0 || start + ROTATION_BEATS >= beats.size()) begin
        fail("round robin: too few beats after every core had credit");
      end else begin
        for (int unsigned index = start + 1; index <= start + ROTATION_BEATS; index++) begin
          if (beats[index].dest != 3'(beats[index-1].dest + 1)) begin
            fail($sformatf("round robin: beat %0d for core %0d follows one for core %0d",
                           index - mark, beats[index].dest, beats[index-1].dest));
          end
        end
      end

      // All four priorities, with batches arriving throughout so that the
      // cores of priority 3 request in every cycle
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        e.apb.write_ok(core_reg(core, CORE_CFG), cfg_value(core % NUM_OUTPUTS, prio[core]));
      end
      touch_all();
      hold(BATCH_CYCLES);
      repeat (12) begin
        touch_all();
      end
      mark = beats.size();
      for (int core = NUM_CORES - 1; core >= 0; core--) begin
        give(core, prio[core] == 3 ? TOP_CREDITS : LOW_CREDITS);
        credit_cycle[core] = cycle_count;
      end
      hold(BATCH_CYCLES);
      for (int unsigned core = 0; core < 3; core++) begin
        check_aging(core, mark);
      end

      // Credit saturation and the sticky error bits
      give(2, 16'hFFFF);
      give(2, 16'hFFFF);
      credit_saturated[2] = 1'b1;
      e.apb.read_ok(REG_ERROR, value);
      if (value !== 32'h0000_0004) begin
        fail($sformatf("ERROR reads 0x%08h after core 2 saturated", value));
      end
      e.apb.read_ok(core_reg(2, CORE_CREDIT), value);
      if (value > 16'hFFFF || value < 16'hFFFF - 64) begin
        fail($sformatf("CREDIT of core 2 reads %0d after saturating", value));
      end
      give(5, 16'h8000);
      give(5, 16'h8000);
      credit_saturated[5] = 1'b1;
      expect_reg(REG_ERROR, 32'h0000_0024, "ERROR after core 5 saturated");
      e.apb.write_ok(REG_ERROR, 32'h0000_00DB);
      expect_reg(REG_ERROR, 32'h0000_0024, "ERROR after clearing other bits");
      e.apb.write_ok(REG_ERROR, 32'h0000_0004);
      expect_reg(REG_ERROR, 32'h0000_0020, "ERROR after clearing bit 2");
      e.apb.write_ok(REG_ERROR, 32'hFFFF_FFFF);
      expect_reg(REG_ERROR, 32'h0000_0000, "ERROR after clearing every bit");
      give(0, 1);
      expect_reg(REG_ERROR, 32'h0000_0000, "ERROR after a credit without overflow");

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (!credit_saturated[core]) begin
          give(core, 2 * (RING_DEPTH + 1));
        end
      end
      e.settle();
      check_credit_balance("arbitration");
    endtask
  endclass

  // Random traffic for eight cores with random subscriptions and credits
  class test_cores_random extends cores_test;
    localparam int unsigned NUM_MAPPED = 48;
    localparam int unsigned NUM_UNMAPPED = 4;
    localparam int unsigned NUM_EVENTS = 8000;
    localparam int unsigned NUM_STARVED = 2;
    localparam int unsigned FINAL_CREDITS = 1024;

    logic [NUM_CORES-1:0] starved;
    bit                   traffic_done;
    bit                   starve_over;

    function new();
      super.new("cores_random", 1000, 2000, 2_000_000);
    endfunction

    static function automatic int random_weight();
      return int'($urandom_range(4095, 0)) - 2048;
    endfunction

    // Credits for a random core at random times. The starved cores get none
    // until two thirds of the events have entered.
    task automatic credit_loop();
      int unsigned core;

      while (!traffic_done) begin
        e.cycles($urandom_range(60, 5));
        if (!starve_over && e.events.items.size() < NUM_EVENTS / 3) begin
          starve_over = 1'b1;
          $display("cores_random: credit for the starved cores from cycle %0d", cycle_count);
        end
        core = $urandom_range(NUM_CORES - 1, 0);
        if (starved[core] && !starve_over) begin
          continue;
        end
        give(core, $urandom_range(12, 1));
      end
    endtask

    task automatic sink_loop();
      while (!traffic_done) begin
        e.sink.ready_percent = $urandom_range(3, 0) == 0 ? 100 : $urandom_range(95, 30);
        e.cycles($urandom_range(1500, 100));
      end
      e.sink.ready_percent = 100;
    endtask

    virtual task body();
      int unsigned          instrs[$];
      int unsigned          slots[$];
      int unsigned          unmapped[$];
      int unsigned          candidate;
      int unsigned          batch_left;
      int unsigned          level;
      int unsigned          qty;
      int unsigned          instr;
      int unsigned          value;
      int unsigned          resync_beats[NUM_CORES];
      bit                   seen[NUM_CORES][int unsigned];
      logic [NUM_CORES-1:0] sub;
      logic [MASK_W-1:0]    interest;
      bit                   last;

      for (int unsigned kset = 0; kset < 4; kset++) begin
        e.apb.kernel(kset, random_weight(), random_weight(), random_weight(), random_weight(),
                     random_weight());
      end

      while (instrs.size() < NUM_MAPPED + NUM_UNMAPPED) begin
        candidate = $urandom_range(NUM_INSTR - 1, 0);
        if (!(candidate inside {instrs})) begin
          instrs.push_back(candidate);
        end
      end
      repeat (NUM_UNMAPPED) begin
        unmapped.push_back(instrs.pop_back());
      end
      while (slots.size() < NUM_MAPPED) begin
        candidate = $urandom_range(NUM_SLOTS - 1, 0);
        if (!(candidate inside {slots})) begin
          slots.push_back(candidate);
        end
      end

      // Two starved cores take every level of every slot, so that their
      // queues overflow. The others draw sparse or dense interest.
      starved = '0;
      while ($countones(starved) < NUM_STARVED) begin
        starved[$urandom_range(NUM_CORES - 1, 0)] = 1'b1;
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (starved[core]) begin
          interest = ALL_LEVELS;
        end else if ($urandom_range(1, 0) == 0) begin
          interest = MASK_W'(1) << $urandom_range(MASK_W - 1, 0);
        end else begin
          interest = MASK_W'($urandom);
        end
        configure(core, interest, $urandom_range(NUM_OUTPUTS - 1, 0),
                  $urandom_range(1, 0) == 0 ? 0 : $urandom_range(1 << 22, 1),
                  $urandom_range(NUM_PRIOS - 1, 0));
      end
      foreach (instrs[index]) begin
        e.apb.map(instrs[index], slots[index], $urandom_range(3, 0));
        sub = NUM_CORES'($urandom) | starved;
        set_sub(slots[index], sub);
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (!starved[core]) begin
          give(core, 16);
        end
      end
      $display("cores_random: starved cores 0x%02h", starved);

      e.events.gap_max = 4;
      batch_left = 0;
      for (int unsigned count = 0; count < NUM_EVENTS; count++) begin
        if (batch_left == 0) begin
          batch_left = $urandom_range(24, 1);
          e.events.gap_percent = $urandom_range(3, 0) == 0 ? 0 : 30;
        end
        batch_left--;
        last  = batch_left == 0 || count == NUM_EVENTS - 1;
        level = $urandom_range(1, 0) != 0 ? $urandom_range(3, 0) : $urandom_range(15, 0);
        case ($urandom_range(9, 0))
          0:       qty = 0;
          1:       qty = QTY_MAX;
          default: qty = $urandom_range(QTY_MAX, 0);
        endcase
        instr = $urandom_range(19, 0) == 0 ? unmapped[$urandom_range(NUM_UNMAPPED - 1, 0)] :
                instrs[$urandom_range(NUM_MAPPED - 1, 0)];
        void'(e.send(opcode_e'($urandom_range(3, 0)), side_e'($urandom_range(1, 0)), level, qty,
                     instr, last, -1, 1'b1));
      end

      traffic_done = 1'b0;
      starve_over  = 1'b0;
      fork
        credit_loop();
        sink_loop();
      join_none
      e.events.wait_idle();
      traffic_done = 1'b1;
      e.cycles(200);

      // Drain, then account for every credit and look for drop records
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        give(core, FINAL_CREDITS);
      end
      e.settle();
      check_credit_balance("cores_random");
      resync_beats = '{default: 0};
      foreach (beats[index]) begin
        if (beat_resync(beats[index]) && seen[beats[index].dest].exists(beat_instr(beats[index]))) begin
          resync_beats[beats[index].dest]++;
        end
        seen[beats[index].dest][beat_instr(beats[index])] = 1'b1;
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        read_counter(core_reg(core, CORE_DROPS), value);
        $display("cores_random: core %0d, %0d beats, %0d drops, %0d resync records after the first",
                 core, beats_of(core, 0), value, resync_beats[core]);
        if (starved[core] && (value == 0 || resync_beats[core] == 0)) begin
          fail($sformatf("starved core %0d: %0d drops and %0d resync records", core, value,
                         resync_beats[core]));
        end
        read_counter(core_reg(core, CORE_CONFLATIONS), value);
      end
      read_counter(REG_UNMAPPED, value);
      read_counter(REG_SPLITS, value);
    endtask
  endclass

  // Beats and credits through the output buffer under random back-pressure
  class test_output_buffer extends cores_test;
    localparam int unsigned FIRST_INSTR = 2000;
    localparam int unsigned FIRST_SLOT = 200;
    localparam int unsigned NUM_MAPPED = 48;
    localparam int unsigned NUM_BUSY = 4;
    localparam int unsigned NUM_EVENTS = 6000;
    localparam int unsigned START_CREDITS = 4000;
    localparam int unsigned MIN_CORE_BEATS = 50;

    int unsigned prio[NUM_BUSY] = '{3, 3, 1, 0};
    bit          traffic_done;

    function new();
      super.new("output_buffer", 1000, 2000, 1_000_000);
    endfunction

    // Stretches of random, alternating, long low and short low i_m_tready
    task automatic ready_pattern();
      while (!traffic_done) begin
        case ($urandom_range(4, 0))
          0: begin
            e.sink.ready_percent = $urandom_range(90, 10);
            e.cycles($urandom_range(200, 20));
          end
          1: begin
            repeat ($urandom_range(60, 10)) begin
              e.sink.ready_percent = 0;
              e.cycles(1);
              e.sink.ready_percent = 100;
              e.cycles(1);
            end
          end
          2: begin
            e.sink.ready_percent = 0;
            e.cycles($urandom_range(40, 1));
            e.sink.ready_percent = 100;
            e.cycles($urandom_range(5, 1));
          end
          3: begin
            e.sink.ready_percent = 100;
            e.cycles($urandom_range(100, 10));
          end
          default: begin
            e.sink.ready_percent = 0;
            e.cycles($urandom_range(8, 1));
          end
        endcase
      end
      e.sink.ready_percent = 100;
    endtask

    virtual task body();
      int unsigned count;

      e.apb.kernel(0, 3, -2, 1, 0, 0);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, NUM_CORES'((1 << NUM_BUSY) - 1));
      end
      for (int unsigned core = 0; core < NUM_BUSY; core++) begin
        configure(core, ALL_LEVELS, core, 0, prio[core]);
        give(core, START_CREDITS);
      end

      // One new slot per event at full rate, so jobs come as fast as the
      // coalescer drains them and every busy core keeps a record staged
      for (int unsigned index = 0; index < NUM_EVENTS; index++) begin
        void'(send(OP_UPDATE, side_e'(index % 2), index % NUM_LEVELS, index % 1000,
                   FIRST_INSTR + index % NUM_MAPPED, index % 8 == 7, 0));
      end
      traffic_done = 1'b0;
      fork
        ready_pattern();
      join_none
      e.events.wait_idle();
      e.cycles(400);
      traffic_done = 1'b1;
      e.cycles(2);

      // Beats owed to cores whose credits ran out come with the drain
      for (int unsigned core = 0; core < NUM_BUSY; core++) begin
        count = beats_of(core, 0);
        $display("output_buffer: core %0d of priority %0d, %0d beats", core, prio[core], count);
        if (count < MIN_CORE_BEATS) begin
          fail($sformatf("core %0d got only %0d beats", core, count));
        end
      end
      for (int unsigned core = 0; core < NUM_BUSY; core++) begin
        give(core, 2 * (RING_DEPTH + 1));
      end
      e.settle();
      check_credit_balance("output_buffer");
      for (int unsigned core = NUM_BUSY; core < NUM_CORES; core++) begin
        if (beats_of(core, 0) != 0) begin
          fail($sformatf("core %0d is not subscribed but got %0d beats", core, beats_of(core, 0)));
        end
      end
    endtask
  endclass

  // Subscription changes and credit returns while a starved core drops
  class test_sub_under_drops extends cores_test;
    localparam int unsigned FIRST_INSTR = 3600;
    localparam int unsigned FIRST_SLOT = 400;
    localparam int unsigned NUM_MAPPED = 64;
    localparam int unsigned STARVED = 7;
    localparam int unsigned NUM_SERVED = 4;
    localparam int unsigned SLOTS_PER_BATCH = 4;
    localparam int unsigned ROTATIONS = 24;
    localparam int unsigned NUM_WINDOWS = 4;
    // Every APB access must complete within this many cycles of its setup
    // phase
    localparam int unsigned APB_BOUND = 64;

    logic [NUM_CORES-1:0] sub[NUM_MAPPED];
    int unsigned          worst;
    int unsigned          accesses;
    bit                   traffic_done;

    function new();
      super.new("sub_under_drops", 300, 1000, 1_000_000);
    endfunction

    task automatic timed_read(
      input  logic [APB_ADDR_W-1:0] addr,
      output logic [APB_DATA_W-1:0] value
    );
      longint unsigned start;

      start = cycle_count;
      e.apb.read_ok(addr, value);
      account(start, addr);
    endtask

    task automatic timed_write(
      input logic [APB_ADDR_W-1:0] addr,
      input logic [APB_DATA_W-1:0] value
    );
      longint unsigned start;

      start = cycle_count;
      e.apb.write_ok(addr, value);
      account(start, addr);
    endtask

    function automatic void account(
      input longint unsigned       start,
      input logic [APB_ADDR_W-1:0] addr
    );
      int unsigned taken;

      taken = int'(cycle_count - start);
      accesses++;
      if (taken > worst) begin
        worst = taken;
      end
      if (taken > APB_BOUND) begin
        fail($sformatf("access to 0x%04h took %0d cycles, more than %0d", addr, taken,
                       APB_BOUND));
      end
    endfunction

    // Subscribes and unsubscribes the starved core, returns credits to the
    // served cores and reads counters, one access after the other
    task automatic register_loop();
      logic [APB_DATA_W-1:0] value;
      int unsigned           index;
      int unsigned           core;
      int unsigned           amount;

      while (!traffic_done) begin
        case ($urandom_range(9, 0))
          0, 1, 2, 3, 4, 5: begin
            index = $urandom_range(NUM_MAPPED - 1, 0);
            timed_read(sub_reg(FIRST_SLOT + index), value);
            value[STARVED] = !value[STARVED];
            sub[index]     = value[NUM_CORES-1:0];
            timed_write(sub_reg(FIRST_SLOT + index), value);
          end
          6, 7, 8: begin
            core   = $urandom_range(NUM_SERVED - 1, 0);
            amount = $urandom_range(3, 1);
            timed_write(core_reg(core, CORE_CREDIT), amount);
            credit_given[core] += amount;
          end
          default: begin
            timed_read(core_reg(STARVED, CORE_DROPS), value);
            timed_read(rmap_reg(FIRST_SLOT + $urandom_range(NUM_MAPPED - 1, 0)), value);
          end
        endcase
      end
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      longint unsigned       start;
      longint unsigned       finish;
      longint unsigned       window;
      int unsigned           served[NUM_WINDOWS];
      int unsigned           first;
      int unsigned           mark;

      e.apb.kernel(0, 1, 2, 3, 4, 5);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        sub[index] = NUM_CORES'((1 << STARVED) | (1 << (index % NUM_SERVED)));
        set_sub(FIRST_SLOT + index, sub[index]);
      end
      configure(STARVED, ALL_LEVELS, 0, 0, 0);
      for (int unsigned core = 0; core < NUM_SERVED; core++) begin
        configure(core, ALL_LEVELS, core, 0, core);
        give(core, 8);
      end

      // Two events per slot and four slots per batch at full rate, rotating
      // over every slot, which the rate target allows
      for (int unsigned rotation = 0; rotation < ROTATIONS; rotation++) begin
        for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
          void'(send(OP_UPDATE, SIDE_BID, $urandom_range(15, 0), $urandom_range(QTY_MAX, 0),
                     FIRST_INSTR + index, 1'b0, 0));
          void'(send(OP_UPDATE, SIDE_ASK, $urandom_range(15, 0), $urandom_range(QTY_MAX, 0),
                     FIRST_INSTR + index, index % SLOTS_PER_BATCH == SLOTS_PER_BATCH - 1, 0));
        end
      end
      mark         = beats.size();
      start        = cycle_count;
      watch_tready = 1'b1;
      traffic_done = 1'b0;
      fork
        register_loop();
      join_none
      e.events.wait_idle();
      traffic_done = 1'b1;
      watch_tready = 1'b0;
      finish       = cycle_count;
      e.cycles(2 * APB_BOUND);
      $display("sub_under_drops: %0d accesses in %0d cycles of traffic, the slowest took %0d cycles",
               accesses, finish - start, worst);

      // Credits kept flowing in every quarter of the traffic
      served = '{default: 0};
      window = (finish - start) / NUM_WINDOWS;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (beats[index].dest < NUM_SERVED && beats[index].cycle >= start &&
            beats[index].cycle < start + NUM_WINDOWS * window) begin
          served[(beats[index].cycle - start) / window]++;
        end
      end
      foreach (served[index]) begin
        $display("sub_under_drops: %0d beats for the served cores in quarter %0d", served[index],
                 index);
        if (served[index] == 0) begin
          fail($sformatf("no beat for a served core in quarter %0d of the traffic", index));
        end
      end
      first = beats_of(STARVED, mark);
      if (first != 0) begin
        fail($sformatf("the starved core got %0d beats without credit", first));
      end
      e.apb.read_ok(core_reg(STARVED, CORE_DROPS), value);
      if (value == 0) begin
        fail("the starved core dropped nothing");
      end

      // The starved core's records drain, and every credit is accounted for
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        give(core, 2 * (RING_DEPTH + 1));
      end
      e.settle();
      check_credit_balance("sub_under_drops");
    endtask
  endclass
