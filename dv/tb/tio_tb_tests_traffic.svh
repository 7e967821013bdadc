// Register accesses and map calls that meet traffic

  // INTEREST, CFG and THRESHOLD of every core rewritten while jobs run. The
  // model takes the matching rule with every value that a register held while
  // the job was in flight, which is from the cycle in which its batch closed
  // until a beat shows it or a later job of its slot applied, and at most
  // 1,024 cycles. Jobs of every other batch have one value only.
  class test_regs_traffic extends test_system;
    localparam int unsigned NUM_MAPPED = 40;
    localparam int unsigned NUM_EVENTS = 12_000;
    localparam int unsigned STAGED_CORE = 7;
    localparam int unsigned STAGED_SLOTS = 6;
    localparam int unsigned STAGED_ROUNDS = 16;
    localparam int unsigned J_STABLE = 64;

    bit              traffic_done;
    longint unsigned j_cycle[NUM_CORES][$];
    int unsigned     j_value[NUM_CORES][$];
    int unsigned     config_writes;
    int unsigned     staged_rounds;
    int unsigned     stable_checked;

    function new();
      super.new("regs_traffic", 1000, 2000, 400_000);
    endfunction

    function automatic logic [MASK_W-1:0] random_interest();
      case ($urandom_range(5, 0))
        0: return ALL_LEVELS;
        1: return 32'h0000_FFFF;
        2: return 32'hFFFF_0000;
        3: return 32'h0001_0001 << $urandom_range(15, 0);
        4: return '0;
        default: return $urandom & $urandom;
      endcase
    endfunction

    function automatic int unsigned random_threshold();
      if ($urandom_range(2, 0) == 0) begin
        return 0;
      end
      return (32'd1 << $urandom_range(31, 20)) | ($urandom & 32'h000F_FFFF);
    endfunction

    task automatic write_cfg(
      input int unsigned core,
      input int unsigned j,
      input int unsigned prio
    );
      e.apb.write_ok(core_reg(core, CORE_CFG), cfg_value(j, prio));
      core_j[core] = j;
      j_cycle[core].push_back(cycle_count);
      j_value[core].push_back(j);
    endtask

    // J in force at the cycle, or -1 when it was written within J_STABLE
    // cycles before it
    function automatic int stable_j(
      input int unsigned     core,
      input longint unsigned cycle
    );
      int value;

      value = -1;
      foreach (j_cycle[core][index]) begin
        if (j_cycle[core][index] > cycle) begin
          break;
        end
        if (j_cycle[core][index] + J_STABLE > cycle) begin
          return -1;
        end
        value = int'(j_value[core][index]);
      end
      return value;
    endfunction

    task automatic config_loop();
      int unsigned core;

      while (!traffic_done) begin
        e.cycles($urandom_range(16, 4));
        core = $urandom_range(NUM_CORES - 2, 0);
        case ($urandom_range(2, 0))
          0: e.apb.write_ok(core_reg(core, CORE_INTEREST), random_interest());
          1: write_cfg(core, $urandom_range(4, 0), $urandom_range(3, 0));
          default: e.apb.write_ok(core_reg(core, CORE_THRESHOLD), random_threshold());
        endcase
        config_writes++;
      end
    endtask

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(40, 8));
        e.apb.credit($urandom_range(5, 0), $urandom_range(12, 1));
      end
    endtask

    // Waits for the next beat of the core after mark
    task automatic wait_core_beat(
      input  int unsigned core,
      input  int unsigned mark,
      input  int unsigned timeout,
      output int          index
    );
      int unsigned waited;

      index  = -1;
      waited = 0;
      while (waited < timeout) begin
        for (int unsigned scan = mark; scan < beats.size(); scan++) begin
          if (beats[scan].dest == core) begin
            index = int'(scan);
            return;
          end
        end
        e.cycles(1);
        waited++;
      end
    endtask

    // Core 7 holds a staged record without credit while its J changes once
    // or twice, and then gets one credit. The beat must carry d_J of its job
    // with the last J written.
    task automatic staged_round(input int unsigned round);
      int unsigned     j;
      int unsigned     mark;
      int              index;
      longint unsigned key;

      e.cycles($urandom_range(300, 150));
      j = (core_j[STAGED_CORE] + 1 + $urandom_range(3, 0)) % NUM_OUTPUTS;
      write_cfg(STAGED_CORE, j, $urandom_range(3, 0));
      if (round % 2 == 1) begin
        e.cycles($urandom_range(20, 1));
        j = (j + 1 + $urandom_range(3, 0)) % NUM_OUTPUTS;
        write_cfg(STAGED_CORE, j, $urandom_range(3, 0));
      end

      // Round 0 and every fourth one give the credit at once
      if (round % 4 != 0) begin
        e.cycles($urandom_range(40, 1));
      end
      mark = beats.size();
      e.apb.credit(STAGED_CORE, 1);
      wait_core_beat(STAGED_CORE, mark, 400, index);
      if (index < 0) begin
        fail($sformatf("staged round %0d: no beat for core %0d after its credit", round,
                       STAGED_CORE));
        return;
      end
      key = job_key(beat_instr(beats[index]), beat_seq(beats[index]));
      if (!jobs.exists(key)) begin
        fail($sformatf("staged round %0d: beat for instrument %0d seq 0x%0h matches no job", round,
                       beat_instr(beats[index]), beat_seq(beats[index])));
      end else if (beat_d(index) != int'(jobs[key].d[j])) begin
        fail($sformatf("staged round %0d: D %0d, expected d_%0d = %0d (d_J before the change was one of %0d %0d %0d %0d %0d)",
                       round, beat_d(index), j, int'(jobs[key].d[j]), int'(jobs[key].d[0]),
                       int'(jobs[key].d[1]), int'(jobs[key].d[2]), int'(jobs[key].d[3]),
                       int'(jobs[key].d[4])));
      end
      staged_rounds++;
    endtask

    // D of every beat whose core kept its J for J_STABLE cycles before it
    function automatic void check_stable_d();
      longint unsigned key;
      int              j;

      for (int unsigned index = beat_mark; index < beats.size(); index++) begin
        j   = stable_j(beats[index].dest, beats[index].cycle);
        key = job_key(beat_instr(beats[index]), beat_seq(beats[index]));
        if (j < 0 || !jobs.exists(key)) begin
          continue;
        end
        stable_checked++;
        if (beat_d(index) != int'(jobs[key].d[j])) begin
          fail($sformatf("beat to core %0d for instrument %0d seq 0x%0h: D %0d, expected %0d (J %0d)",
                         beats[index].dest, beat_instr(beats[index]), beat_seq(beats[index]),
                         beat_d(index), int'(jobs[key].d[j]), j));
        end
      end
    endfunction

    virtual task body();
      int unsigned instr;

      tracker_reset();
      for (int unsigned kset = 0; kset < 4; kset++) begin
        random_kernel(kset);
      end
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        instr = 37 * index + 5;
        pool.push_back(instr);
        map_now(instr, index, index % 4);
      end
      pool.push_back(IDLE_INSTR);

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, core == STAGED_CORE ? ALL_LEVELS : random_interest(),
                       core % NUM_OUTPUTS, core == STAGED_CORE ? 0 : random_threshold(),
                       core % NUM_PRIOS);
        j_cycle[core].push_back(cycle_count);
        j_value[core].push_back(core % NUM_OUTPUTS);
        if (core != STAGED_CORE) begin
          e.apb.credit(core, core < 4 ? 400 : 16);
        end
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED; slot++) begin
        subscribe_slot(slot, slot < STAGED_SLOTS ? 8'hFF : 8'h7F);
      end

      feed_gap     = 0;
      batch_max    = 12;
      check_rate   = 1'b1;
      traffic_done = 1'b0;
      start_feeder();
      fork
        config_loop();
        credit_loop();
      join_none
      for (int unsigned round = 0; round < STAGED_ROUNDS; round++) begin
        staged_round(round);
      end
      while (pushed < NUM_EVENTS) begin
        e.cycles(100);
      end
      stop_feeder();
      traffic_done = 1'b1;
      e.drain();

      // J and interest changed under traffic, so D is checked here and by the
      // model, and the last-job rule only for the staged core
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (core != STAGED_CORE) begin
          core_interest[core] = '0;
        end
      end
      check_deliveries(1'b0, 1'b0);
      check_stable_d();
      if (staged_rounds != STAGED_ROUNDS) begin
        fail($sformatf("%0d of %0d staged rounds completed", staged_rounds, STAGED_ROUNDS));
      end
      if (stable_checked < 500) begin
        fail($sformatf("only %0d beats with a stable J", stable_checked));
      end
      $display("regs_traffic: %0d configuration writes under traffic, %0d staged rounds, %0d beats with a stable J",
               config_writes, staged_rounds, stable_checked);
    endtask
  endclass

  // A fresh write-back meets a remap engine write. The first event of a
  // freshly entered instrument C writes its map word back in the cycle after
  // its handshake, and the call map(B, s) writes B's word and, when the old
  // occupant A of s sits in another word, A's word a few cycles later. C's
  // first event is swept over the cycles after the call, with C in the word
  // that the engine writes or in another word of the same bank. Both write
  // states and their one-cycle retry are described in the ingress design
  // page (section Remap engine); that page is also where the bank and word
  // of an instrument come from.
  class test_remap_retry extends test_system;
    localparam int unsigned IDLE_OFFSETS = 15;
    localparam int unsigned OPEN_OFFSETS = 12;
    localparam int unsigned FILLER = 10;
    localparam int unsigned FIRST_WORD = 16;
    localparam int unsigned WORD_STEP = 6;

    int unsigned attempts;
    int unsigned offsets_seen[int];

    function new();
      super.new("remap_retry", 800, 1500, 300_000);
    endfunction

    // B's word is w, A's w+2, and C sits in the word that the engine writes
    // or in w+4. All three have the bank of w.
    function automatic void instruments(
      input  int unsigned attempt,
      input  bit          old_word,
      input  bit          share,
      output int unsigned b,
      output int unsigned a,
      output int unsigned c
    );
      int unsigned word;

      word = FIRST_WORD + WORD_STEP * attempt + ((attempt >> 1) & 1);
      b    = 4 * word;
      a    = 4 * (word + 2) + 2;
      if (!share) begin
        c = 4 * (word + 4) + 3;
      end else if (old_word) begin
        c = 4 * (word + 2) + 1;
      end else begin
        c = 4 * word + 1;
      end
    endfunction

    task automatic attempt_call(
      input bit          old_word,
      input bit          share,
      input bit          open_batch,
      input int unsigned offset
    );
      int unsigned           b;
      int unsigned           a;
      int unsigned           c;
      int unsigned           slot;
      logic [APB_DATA_W-1:0] call;
      longint unsigned       boundary;
      longint unsigned       start;
      longint unsigned       handshake;
      longint                filler_close;
      longint                c_index;

      instruments(attempts, old_word, share, b, a, c);
      slot = 2 * attempts;
      map_now(c, slot + 1, 0);
      if (old_word) begin
        map_now(a, slot, 1);
        void'(push_event(make_event(OP_UPDATE, SIDE_ASK, 3, 700 + attempts, a), 1'b1, 0));
        e.settle();
      end
      call = map_cmd(1'b1, b, slot, attempts % 2);

      if (!open_batch) begin
        // Just after an edge, so that the write completes two edges later
        // and C's event is accepted offset cycles after that
        e.cycles(1);
        #1;
        start    = cycle_count;
        boundary = e.seq;
        c_index  = longint'(pushed);
        void'(push_event(make_event(OP_UPDATE, SIDE_BID, 0, 1000 + attempts, c), 1'b1, offset));
        apply_call(call, boundary);
        e.apb.write_ok(REG_MAP_CMD, call);
        while (!accepted(c_index)) begin
          e.cycles(1);
        end
        handshake = closing_cycles[$];
        offsets_seen[int'(handshake) - int'(start + 1)] += 1;
      end else begin
        for (int unsigned index = 0; index < FILLER; index++) begin
          void'(push_event(random_event(IDLE_INSTR), index == FILLER - 1, 0));
        end
        filler_close = longint'(pushed) - 1;
        boundary     = e.seq;
        apply_call(call, boundary);
        c_index = longint'(pushed);
        void'(push_event(make_event(OP_UPDATE, SIDE_BID, 0, 1000 + attempts, c), 1'b1, offset));
        while (!accepted(filler_close - FILLER + 3)) begin
          e.cycles(1);
        end
        e.apb.write_ok(REG_MAP_CMD, call);
        if (accepted(filler_close)) begin
          fail($sformatf("attempt %0d: the call was written after its batch closed", attempts));
        end
      end
      e.apb.wait_map_idle();

      // B twice, C's second event, and A, which is unmapped now
      void'(push_event(make_event(OP_UPDATE, SIDE_BID, 1, 2000 + attempts, b), 1'b1, 0));
      void'(push_event(make_event(OP_UPDATE, SIDE_ASK, 2, 3000 + attempts, b), 1'b1, 0));
      void'(push_event(make_event(OP_UPDATE, SIDE_BID, 1, 4000 + attempts, c), 1'b1, 0));
      if (old_word) begin
        void'(push_event(make_event(OP_UPDATE, SIDE_BID, 0, 5000 + attempts, a), 1'b1, 0));
      end
      e.settle();
      attempts++;
    endtask

    virtual task body();
      tracker_reset();
      load_kernel(0, 1, 2, 3, 4, 5);
      load_kernel(1, -3, 5, -7, 11, 13);
      configure_core(0, ALL_LEVELS, 0, 0, 3);
      configure_core(1, ALL_LEVELS, 1, 0, 1);
      for (int unsigned slot = 0; slot < 2 * 2 * 2 * (IDLE_OFFSETS + OPEN_OFFSETS); slot++) begin
        subscribe_slot(slot, 8'b0000_0011);
      end
      e.apb.credit(0, 4000);
      e.apb.credit(1, 4000);

      for (int unsigned kind = 0; kind < 4; kind++) begin
        for (int unsigned offset = 0; offset < IDLE_OFFSETS; offset++) begin
          attempt_call(kind[1], kind[0], 1'b0, offset);
        end
        for (int unsigned offset = 0; offset < OPEN_OFFSETS; offset++) begin
          attempt_call(kind[1], kind[0], 1'b1, offset);
        end
      end

      e.drain();
      check_deliveries(1'b1, 1'b1);
      for (int unsigned slot = 0; slot < 2 * attempts; slot++) begin
        check_rmap(slot);
      end
      foreach (offsets_seen[offset]) begin
        $display("remap_retry: C accepted %0d cycles after the call write in %0d attempts", offset,
                 offsets_seen[offset]);
      end
      for (int offset = 0; offset < int'(IDLE_OFFSETS); offset++) begin
        if (!offsets_seen.exists(offset) || offsets_seen[offset] != 4) begin
          fail($sformatf("remap_retry: offset %0d was not reached by all four kinds", offset));
        end
      end
    endtask
  endclass

  // Map calls at an idle stream, under traffic and behind a drain backlog,
  // in random order, so that markers meet jobs at every rate
  class test_remap_mix extends test_system;
    localparam int unsigned NUM_MAPPED = 160;
    localparam int unsigned NUM_SPARE = 40;
    localparam int unsigned NUM_ROUNDS = 12;
    localparam int unsigned ROUND_EVENTS = 600;

    bit          traffic_done;
    int unsigned idle_calls;
    int unsigned traffic_calls;
    int unsigned backlog_calls;
    int unsigned backlog_rounds;

    function new();
      super.new("remap_mix", 2000, 4000, 1_000_000);
    endfunction

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(60, 10));
        e.apb.credit($urandom_range(5, 3), $urandom_range(24, 1));
      end
    endtask

    function automatic int unsigned mapped_instr();
      int unsigned instr;

      do begin
        instr = pool[$urandom_range(pool.size() - 1, 0)];
      end while (slot_of[instr] == NONE);
      return instr;
    endfunction

    // A random row of the remap table, with the instruments it touches
    function automatic logic [APB_DATA_W-1:0] random_call(output int unsigned instrs[$]);
      int unsigned instr;
      int unsigned slot;

      instr  = pool[$urandom_range(pool.size() - 1, 0)];
      slot   = $urandom_range(NUM_MAPPED + NUM_SPARE - 1, 0);
      instrs = '{instr, mapped_instr(), instr};
      if (instr_of[slot] != NONE) begin
        instrs.push_back(instr_of[slot]);
      end
      case ($urandom_range(4, 0))
        0: return map_cmd(1'b0, instr, 0, 0);
        1: begin
          if (slot_of[instr] != NONE) begin
            return map_cmd(1'b1, instr, slot_of[instr], $urandom_range(3, 0));
          end
          return map_cmd(1'b1, instr, slot, $urandom_range(3, 0));
        end
        default: return map_cmd(1'b1, instr, slot, $urandom_range(3, 0));
      endcase
    endfunction

    task automatic idle_call();
      logic [APB_DATA_W-1:0] call;
      int unsigned           instrs[$];

      call = random_call(instrs);
      if (batch_open) begin
        fail("remap_mix: a call meant for an idle stream finds a batch open");
      end
      issue_call(call);
    endtask

    // At an idle stream, so the call applies at once
    task automatic issue_call(input logic [APB_DATA_W-1:0] call);
      if (call[31]) begin
        e.apb.map(call[11:0], call[24:16], call[30:28]);
      end else begin
        e.apb.unmap(call[11:0]);
      end
      apply_call(call, e.seq);
    endtask

    task automatic idle_round();
      stop_feeder();
      repeat ($urandom_range(4, 1)) begin
        idle_call();
        idle_calls++;
      end
      start_feeder();
    endtask

    task automatic traffic_round();
      logic [APB_DATA_W-1:0] call;
      int unsigned           instrs[$];

      repeat ($urandom_range(3, 1)) begin
        wait_events($urandom_range(120, 20));
        call = random_call(instrs);
        call_in(call, spread_batch(instrs, 16), null);
        traffic_calls++;
      end
    endtask

    // Batches of 64 slots at full rate, then calls at once on the idle
    // stream while the drain still works through their jobs. Every other
    // round sends a batch over the called instruments right after the calls.
    task automatic backlog_round();
      int unsigned chosen[$];
      int unsigned instr;
      int unsigned parts;
      int unsigned calls;
      int unsigned instrs[$];
      int unsigned touched_instrs[$];
      logic [APB_DATA_W-1:0] call;

      stop_feeder();
      parts = $urandom_range(4, 2);
      for (int unsigned part = 0; part < parts; part++) begin
        chosen.delete();
        while (chosen.size() < BATCH_SLOTS) begin
          instr = mapped_instr();
          if (!(instr inside {chosen})) begin
            chosen.push_back(instr);
          end
        end
        foreach (chosen[index]) begin
          void'(push_event(random_event(chosen[index]), index == BATCH_SLOTS - 1, 0));
        end
      end
      e.events.wait_idle();

      calls = $urandom_range(6, 1);
      for (int unsigned index = 0; index < calls; index++) begin
        call = random_call(instrs);
        issue_call(call);
        touched_instrs.push_back(call[11:0]);
      end
      backlog_calls += calls;
      backlog_rounds++;

      if (backlog_rounds % 2 == 0) begin
        foreach (touched_instrs[index]) begin
          void'(push_event(random_event(touched_instrs[index]), index == touched_instrs.size() - 1,
                           0));
        end
      end
      start_feeder();
    endtask

    virtual task body();
      int unsigned instr;

      tracker_reset();
      for (int unsigned kset = 0; kset < 4; kset++) begin
        random_kernel(kset);
      end
      for (int unsigned index = 0; index < NUM_MAPPED + NUM_SPARE; index++) begin
        instr = (97 * index + 11) % (NUM_INSTR - 1);
        pool.push_back(instr);
        if (index < NUM_MAPPED) begin
          map_now(instr, index, index % 4);
        end
      end

      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, core inside {4, 5} ? MASK_W'($urandom) | 32'h0001_0001 : ALL_LEVELS,
                       core % NUM_OUTPUTS, core == 6 ? 32'h0100_0000 : 0, $urandom_range(3, 0));
        if (core < 3) begin
          e.apb.credit(core, 8000);
        end else if (core < 6) begin
          e.apb.credit(core, 32);
        end
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED + NUM_SPARE; slot++) begin
        subscribe_slot(slot, 8'hFF);
      end

      feed_gap             = -1;
      feed_junk            = 1'b1;
      batch_max            = 16;
      e.events.gap_percent = 10;
      e.events.gap_max     = 3;
      e.sink.ready_percent = $urandom_range(100, 70);
      traffic_done         = 1'b0;
      fork
        credit_loop();
      join_none
      start_feeder();
      for (int unsigned round = 0; round < NUM_ROUNDS; round++) begin
        wait_events(ROUND_EVENTS);
        case ($urandom_range(2, 0))
          0: idle_round();
          1: traffic_round();
          default: backlog_round();
        endcase
      end
      backlog_round();
      wait_events(ROUND_EVENTS);
      stop_feeder();
      traffic_done         = 1'b1;
      e.sink.ready_percent = 100;
      e.drain();

      check_deliveries(1'b1, 1'b0);
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        check_rmap(slot);
      end
      $display("remap_mix: %0d calls at an idle stream, %0d under traffic, %0d behind %0d backlogs",
               idle_calls, traffic_calls, backlog_calls, backlog_rounds);
    endtask
  endclass

  // Every counter read again and again while traffic drops, conflates,
  // splits and sends unmapped events. The model checks each value against
  // the events counted before the read's setup cycle, exactly for UNMAPPED
  // and SPLITS and within the bounds that the beats prove for DROPS and
  // CONFLATIONS. Cores 6 and 7 get no credit until the traffic has ended, so
  // their queues never lose a record to a grant and their counts follow from
  // the job order alone.
  class test_counters_traffic extends test_system;
    localparam int unsigned NUM_MAPPED = 150;
    localparam int unsigned NUM_UNMAPPED = 12;
    localparam int unsigned NUM_EVENTS = 12_000;
    localparam int unsigned SPLIT_EVERY = 1500;
    localparam int unsigned FIRST_STARVED = 6;
    localparam int unsigned QUEUE_PLACES = 32;

    bit              traffic_done;
    int unsigned     reads;
    int unsigned     bursts;
    int unsigned     split_batches;
    longint unsigned last_value[logic [APB_ADDR_W-1:0]];

    function new();
      super.new("counters_traffic", 1000, 3000, 600_000);
    endfunction

    function automatic logic [APB_ADDR_W-1:0] random_counter();
      int unsigned core;

      core = $urandom_range(NUM_CORES - 1, 0);
      case ($urandom_range(5, 0))
        0: return REG_UNMAPPED;
        1: return REG_SPLITS;
        2, 3: return core_reg(core, CORE_DROPS);
        default: return core_reg(core, CORE_CONFLATIONS);
      endcase
    endfunction

    // One wait state, and never below an earlier read of the same counter
    task automatic read_checked(
      input  logic [APB_ADDR_W-1:0] addr,
      output int unsigned           value
    );
      logic [APB_DATA_W-1:0] data;

      e.apb.read_ok(addr, data);
      value = data;
      if (e.apb.wait_states != 1) begin
        fail($sformatf("read of 0x%04h took %0d wait states, the counters take one", addr,
                       e.apb.wait_states));
      end
      if (last_value.exists(addr) && longint'(value) < last_value[addr]) begin
        fail($sformatf("counter 0x%04h went down from %0d to %0d", addr, last_value[addr], value));
      end
      last_value[addr] = value;
      reads++;
    endtask

    task automatic read_loop();
      logic [APB_ADDR_W-1:0] addr;
      int unsigned           value;

      while (!traffic_done) begin
        addr = random_counter();
        if ($urandom_range(2, 0) == 0) begin
          repeat ($urandom_range(4, 2)) begin
            read_checked(addr, value);
          end
          bursts++;
        end else begin
          read_checked(addr, value);
        end

        // At least two idle cycles, so that the credit writes get the bus
        e.cycles($urandom_range(8, 2));
      end
    endtask

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(50, 10));
        e.apb.credit($urandom_range(5, 4), $urandom_range(6, 1));
      end
    endtask

    // A batch over more than 64 slots, split once
    function automatic void split_batch();
      int unsigned chosen[$];
      int unsigned instr;

      while (chosen.size() < BATCH_SLOTS + $urandom_range(12, 1)) begin
        instr = pool[$urandom_range(NUM_MAPPED - 1, 0)];
        if (!(instr inside {chosen})) begin
          chosen.push_back(instr);
        end
      end
      foreach (chosen[index]) begin
        void'(push_event(random_event(chosen[index]), index == chosen.size() - 1, 0));
      end
      split_batches++;
    endfunction

    // Drops and conflations of a core that never had a grant. A record is
    // staged as soon as it is pending with nothing staged, because the queue
    // needs 32 more jobs before it can drop anything.
    function automatic void starved_counts(
      input  int unsigned core,
      output int unsigned drops,
      output int unsigned conflations
    );
      bit          pending[NUM_SLOTS];
      int unsigned queue[$];
      bit          staged;

      drops       = 0;
      conflations = 0;
      staged      = 1'b0;
      foreach (job_slots[index]) begin
        if (!sub_of[job_slots[index]][core]) begin
          continue;
        end
        if (pending[job_slots[index]]) begin
          conflations++;
          continue;
        end
        pending[job_slots[index]] = 1'b1;
        if (!staged) begin
          staged = 1'b1;
          continue;
        end
        if (queue.size() == QUEUE_PLACES) begin
          pending[queue.pop_front()] = 1'b0;
          drops++;
        end
        queue.push_back(job_slots[index]);
      end
    endfunction

    virtual task body();
      int unsigned instr;
      int unsigned value;
      int unsigned drops;
      int unsigned conflations;

      tracker_reset();
      load_kernel(0, 3, -1, 4, -1, 5);
      for (int unsigned index = 0; index < NUM_MAPPED + NUM_UNMAPPED; index++) begin
        instr = (53 * index + 17) % (NUM_INSTR - 1);
        pool.push_back(instr);
        if (index < NUM_MAPPED) begin
          map_now(instr, index, 0);
        end
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, ALL_LEVELS, core % NUM_OUTPUTS, 0, core % NUM_PRIOS);
        if (core < 4) begin
          e.apb.credit(core, 3000);
        end
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED; slot++) begin
        subscribe_slot(slot, 8'b1100_0001 | NUM_CORES'($urandom) & 8'b0011_1110);
      end

      // Reads at an idle block, back to back
      for (int unsigned index = 0; index < 4; index++) begin
        read_checked(REG_UNMAPPED, value);
        read_checked(core_reg(index, CORE_DROPS), value);
      end

      feed_gap             = 0;
      batch_max            = 10;
      e.sink.ready_percent = 90;
      traffic_done         = 1'b0;
      start_feeder();
      fork
        read_loop();
        credit_loop();
      join_none
      while (pushed < NUM_EVENTS) begin
        wait_events(SPLIT_EVERY);
        stop_feeder();
        split_batch();
        start_feeder();
      end
      stop_feeder();
      e.cycles(1000);
      traffic_done = 1'b1;
      e.cycles(20);

      // Exact counts once every job has been applied
      read_checked(REG_UNMAPPED, value);
      if (value != unmapped_events) begin
        fail($sformatf("UNMAPPED reads %0d at rest, the stream had %0d", value, unmapped_events));
      end
      read_checked(REG_SPLITS, value);
      if (value != splits || splits < split_batches) begin
        fail($sformatf("SPLITS reads %0d at rest, the stream had %0d", value, splits));
      end
      for (int unsigned core = FIRST_STARVED; core < NUM_CORES; core++) begin
        starved_counts(core, drops, conflations);
        read_checked(core_reg(core, CORE_DROPS), value);
        if (value != drops) begin
          fail($sformatf("DROPS of core %0d reads %0d, its job order gives %0d", core, value, drops));
        end
        read_checked(core_reg(core, CORE_CONFLATIONS), value);
        if (value != conflations) begin
          fail($sformatf("CONFLATIONS of core %0d reads %0d, its job order gives %0d", core, value,
                         conflations));
        end
        if (drops == 0 || conflations == 0) begin
          fail($sformatf("core %0d had %0d drops and %0d conflations, the test needs both", core,
                         drops, conflations));
        end
      end

      e.drain();
      check_deliveries(1'b1, 1'b1);
      $display("counters_traffic: %0d counter reads, %0d bursts, %0d split batches, %0d splits, %0d unmapped events",
               reads, bursts, split_batches, splits, unmapped_events);
    endtask
  endclass

  // Kernel sets read back while jobs run at full rate, first with the sets
  // fixed and then while they are rewritten. Each read must equal the set as
  // loaded by the last KCMD write that completed before it.
  class test_kset_traffic extends test_system;
    localparam int unsigned NUM_MAPPED = 64;
    localparam int unsigned NUM_EVENTS = 10_000;

    bit          traffic_done;
    bit          rewriting;
    int unsigned reads;
    int unsigned rewrites;

    function new();
      super.new("kset_traffic", 1000, 3000, 400_000);
    endfunction

    function automatic logic [APB_DATA_W-1:0] set_word(
      input int unsigned kset,
      input int unsigned word
    );
      case (word)
        0: return weight_pair(weights[kset][0], weights[kset][1]);
        1: return weight_pair(weights[kset][2], weights[kset][3]);
        default: return weight_pair(weights[kset][4], 0);
      endcase
    endfunction

    task automatic read_word(
      input int unsigned kset,
      input int unsigned word
    );
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W-1:0] expected;

      e.apb.read_ok(kset_reg(kset, 4 * word), data);
      expected = set_word(kset, word);
      if (data !== expected) begin
        fail($sformatf("set %0d word %0d reads 0x%08h, loaded 0x%08h", kset, word, data, expected));
      end
      if (e.apb.wait_states != 1) begin
        fail($sformatf("read of set %0d word %0d took %0d wait states, the sets take one", kset,
                       word, e.apb.wait_states));
      end
      reads++;
    endtask

    task automatic read_loop();
      int unsigned order[$];
      int unsigned word;

      while (!traffic_done) begin
        order = '{0, 1, 2, 3, 4, 5, 6, 7};
        order.shuffle();
        foreach (order[index]) begin
          for (word = 0; word < 3; word++) begin
            read_word(order[index], word);
          end
          if ($urandom_range(3, 0) == 0) begin
            word = $urandom_range(2, 0);
            repeat ($urandom_range(3, 2)) begin
              read_word(order[index], word);
            end
          end

          // Two idle cycles let a waiting writer take the bus
          e.cycles(2);
        end
      end
    endtask

    // A new set, read back at once
    task automatic rewrite_loop();
      int unsigned kset;

      while (!traffic_done) begin
        e.cycles($urandom_range(300, 100));
        if (!rewriting) begin
          continue;
        end
        kset = $urandom_range(NUM_KSETS - 1, 0);
        random_kernel(kset);
        for (int unsigned word = 0; word < 3; word++) begin
          read_word(kset, word);
        end
        rewrites++;
      end
    endtask

    virtual task body();
      int unsigned instr;

      tracker_reset();
      for (int unsigned kset = 0; kset < NUM_KSETS; kset++) begin
        random_kernel(kset);
      end
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        instr = (71 * index + 3) % (NUM_INSTR - 1);
        pool.push_back(instr);
        map_now(instr, index, index % NUM_KSETS);
      end
      for (int unsigned core = 0; core < 4; core++) begin
        configure_core(core, ALL_LEVELS, core, 0, core);
        e.apb.credit(core, 8000);
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED; slot++) begin
        subscribe_slot(slot, 8'b0000_1111);
      end

      feed_gap     = 0;
      batch_max    = 12;
      check_rate   = 1'b1;
      traffic_done = 1'b0;
      rewriting    = 1'b0;
      start_feeder();
      watch_tready = 1'b1;
      fork
        read_loop();
        rewrite_loop();
      join_none
      wait_events(NUM_EVENTS / 3);
      rewriting = 1'b1;
      while (pushed < NUM_EVENTS) begin
        e.cycles(100);
      end
      stop_feeder();
      watch_tready = 1'b0;
      traffic_done = 1'b1;
      e.cycles(10);

      // And once more at rest
      for (int unsigned kset = 0; kset < NUM_KSETS; kset++) begin
        for (int unsigned word = 0; word < 3; word++) begin
          read_word(kset, word);
        end
      end
      if (rewrites < 10) begin
        fail($sformatf("only %0d sets rewritten under traffic", rewrites));
      end
      e.drain();
      check_deliveries(1'b0, 1'b1);
      $display("kset_traffic: %0d set reads, %0d sets rewritten under traffic", reads, rewrites);
    endtask
  endclass
