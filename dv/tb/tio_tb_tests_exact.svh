// Cycle-exact delivery, J at the grant and split batches

  // Shared steps of the tests that place stimulus in planned cycles. A cycle
  // number is the one the monitor gives the rising edge that samples it.
  class exact_test extends cores_test;
    function new(
      input string           name,
      input int unsigned     min_beats,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      super.new(name, min_beats, min_checks, limit);
    endfunction

    // Returns at the falling edge just before the rising edge of the cycle.
    // An event pushed there is accepted, and a sink setting made there is
    // sampled, one cycle later.
    task automatic reach(input longint unsigned cycle);
      @(negedge e.clock_vif.i_clk);
      if (cycle_count > cycle) begin
        fail($sformatf("%s: stimulus planned for cycle %0d, which has passed", name, cycle));
        return;
      end
      while (cycle_count < cycle) begin
        @(negedge e.clock_vif.i_clk);
      end
    endtask

    // A write without wait states that completes in the cycle
    task automatic write_at(
      input logic [APB_ADDR_W-1:0] addr,
      input logic [APB_DATA_W-1:0] data,
      input longint unsigned       cycle
    );
      reach(cycle - 2);
      @(posedge e.clock_vif.i_clk);
      e.apb.write_ok(addr, data);
    endtask

    // Lets the monitor log the edge that a task has just waited for
    task automatic logged();
      @(negedge e.clock_vif.i_clk);
    endtask

    function automatic longint unsigned last_write(input logic [APB_ADDR_W-1:0] addr);
      for (int index = write_log.size() - 1; index >= 0; index--) begin
        if (write_log[index].addr == addr) begin
          return write_log[index].cycle;
        end
      end
      return 0;
    endfunction

    function automatic longint unsigned accepted(input longint unsigned seq);
      for (int index = accept_log.size() - 1; index >= 0; index--) begin
        if (accept_log[index].seq == seq) begin
          return accept_log[index].cycle;
        end
      end
      fail($sformatf("%s: event seq 0x%0h was never accepted", name, seq));
      return 0;
    endfunction

    // J at the start of the cycle, from the CFG writes completed before it
    function automatic int unsigned j_at(
      input int unsigned     core,
      input longint unsigned cycle
    );
      int unsigned j;

      j = 0;
      foreach (write_log[index]) begin
        if (write_log[index].cycle >= cycle) begin
          break;
        end
        if (write_log[index].addr == core_reg(core, CORE_CFG)) begin
          j = write_log[index].data[J_W-1:0];
        end
      end
      return j;
    endfunction

    function automatic void grants_for(
      input  int unsigned core,
      input  int unsigned mark,
      output int unsigned found[$]
    );
      found.delete();
      for (int unsigned index = mark; index < grant_log.size(); index++) begin
        if (grant_log[index].core == core) begin
          found.push_back(index);
        end
      end
    endfunction
  endclass

  // Core 0 holds a staged record and 32 queued ones without credit, with the
  // stream idle and no other core subscribed. A CREDIT write of 32 that
  // completes in cycle C must give beats valid in exactly C + 3, C + 5, ...,
  // C + 65 and then none. Afterwards the queue is refilled and a large credit
  // arrives under a full-rate stream on the same slots, where the core must
  // still never get beats in two consecutive cycles.
  class test_core_rate extends exact_test;
    localparam int unsigned FIRST_INSTR = 2100;
    localparam int unsigned FIRST_SLOT = 200;
    localparam int unsigned NUM_RECORDS = RING_DEPTH + 1;
    localparam int unsigned CREDITS = 32;
    localparam int unsigned FIRST_BEAT = 3;
    localparam int unsigned SPACING = 2;
    localparam int unsigned QUIET = 200;
    localparam int unsigned STREAM_BATCHES = 400;
    localparam int unsigned STREAM_CREDITS = 1000;

    function new();
      super.new("core_rate", 300, 600, 100_000);
    endfunction

    virtual task body();
      longint unsigned seqs[NUM_RECORDS];
      longint unsigned credited;
      longint unsigned expected;
      longint unsigned last;
      int unsigned     found[$];
      int unsigned     mark;
      int unsigned     closest;

      e.apb.kernel(0, 5, -3, 2, -1, 1);
      for (int unsigned index = 0; index < NUM_RECORDS; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, NUM_CORES'(1));
      end
      configure(0, ALL_LEVELS, 0, 0, 0);

      // One record per slot, in slot order
      for (int unsigned index = 0; index < NUM_RECORDS; index++) begin
        seqs[index] = send(OP_UPDATE, SIDE_BID, index % NUM_LEVELS, 100 + index,
                           FIRST_INSTR + index, 1'b1, 1);
      end
      hold(2 * HOLD_CYCLES);
      if (beats.size() != 0) begin
        fail("a beat left before the core had credit");
      end

      mark = beats.size();
      give(0, CREDITS);
      logged();
      credited = last_write(core_reg(0, CORE_CREDIT));
      e.cycles(FIRST_BEAT + SPACING * CREDITS + QUIET);

      // Exact schedule, queue order, and nothing past the credit
      beats_for(0, mark, found);
      if (beats.size() - mark != CREDITS || found.size() != CREDITS) begin
        fail($sformatf("core_rate: %0d beats (%0d for core 0) after CREDIT %0d, expected %0d",
                       beats.size() - mark, found.size(), CREDITS, CREDITS));
      end
      foreach (found[k]) begin
        expected = credited + FIRST_BEAT + SPACING * k;
        if (beats[found[k]].cycle != expected) begin
          fail($sformatf("core_rate: beat %0d valid in cycle %0d, expected C + %0d = %0d",
                         k, beats[found[k]].cycle, expected - credited, expected));
        end
        check_record(found[k], 0, FIRST_INSTR + k, seqs[k], ALL_LEVELS, 1'b0, 1'b1,
                     $sformatf("core_rate beat %0d", k));
      end
      $display("core_rate: CREDIT write completed in cycle %0d, %0d beats from cycle %0d to %0d",
               credited, found.size(), found.size() != 0 ? beats[found[0]].cycle : 0,
               found.size() != 0 ? beats[found[found.size()-1]].cycle : 0);

      // Refill, then credit under a stream that keeps folding into the records
      for (int unsigned index = 0; index < CREDITS; index++) begin
        void'(send(OP_UPDATE, SIDE_ASK, index % NUM_LEVELS, 300 + index, FIRST_INSTR + index,
                   1'b1, 1));
      end
      hold(2 * HOLD_CYCLES);
      if (beats.size() != mark + CREDITS) begin
        fail("core_rate: a beat left while core 0 had no credit");
      end
      mark = beats.size();
      for (int unsigned batch = 0; batch < STREAM_BATCHES; batch++) begin
        void'(send(OP_UPDATE, SIDE_BID, batch % NUM_LEVELS, 500 + batch,
                   FIRST_INSTR + batch % NUM_RECORDS, 1'b0, 0));
        void'(send(OP_UPDATE, SIDE_ASK, batch % NUM_LEVELS, 700 + batch,
                   FIRST_INSTR + batch % NUM_RECORDS, 1'b1, 0));
      end
      give(0, STREAM_CREDITS);
      e.settle();

      beats_for(0, mark, found);
      closest = 0;
      foreach (found[index]) begin
        if (index > 0) begin
          last = beats[found[index-1]].cycle;
          if (beats[found[index]].cycle - last < SPACING) begin
            fail($sformatf("core_rate: core 0 beats in cycles %0d and %0d", last,
                           beats[found[index]].cycle));
          end
          if (closest == 0 || beats[found[index]].cycle - last < closest) begin
            closest = int'(beats[found[index]].cycle - last);
          end
        end
      end
      $display("core_rate: %0d beats under the stream, closest spacing %0d", found.size(), closest);
      if (found.size() < 2 * NUM_RECORDS) begin
        fail($sformatf("core_rate: only %0d beats under the stream", found.size()));
      end
      check_credit_balance("core_rate");
    endtask
  endclass

  // A CFG write that changes J completes in the grant cycle of a record of
  // core 0, or in the cycle before it. The beat must carry d_J of the J in
  // force at the start of the grant cycle, so the old J in the first case
  // and the new J in the second. The grant comes either from a job reaching
  // an idle core with credit, or from o_arb_room returning when i_m_tready
  // rises under a full output buffer. Each variant sweeps the write over a
  // range of cycles around the grant and must meet both cases.
  class test_cfg_at_grant extends exact_test;
    localparam int unsigned JOB_INSTR = 2300;
    localparam int unsigned JOB_SLOT = 230;
    localparam int unsigned ROOM_INSTR = 2301;
    localparam int unsigned ROOM_SLOT = 231;
    localparam int unsigned ROOM_RECORDS = OUT_FIFO_DEPTH + 1;
    localparam int unsigned PRIO = 3;
    localparam int unsigned LEAD = 10;
    localparam int JOB_FIRST = 0;
    localparam int JOB_LAST = 20;
    localparam int ROOM_FIRST = -4;
    localparam int ROOM_LAST = 10;

    int          weights[NUM_TAPS] = '{3, -1, 2, 0, 1};
    int unsigned bid[KERNEL_LEVELS] = '{1013, 2029, 3041, 4057, 5077, 6089, 7103, 8117, 9133};
    int unsigned ask[KERNEL_LEVELS] = '{11, 23, 37, 41, 53, 67, 71, 83, 97};
    int          d[NUM_OUTPUTS];
    int unsigned current_j;
    int unsigned same_cycle[2];
    int unsigned cycle_before[2];

    function new();
      super.new("cfg_at_grant", 90, 180, 150_000);
    endfunction

    function automatic void kernel_outputs();
      for (int unsigned j = 0; j < NUM_OUTPUTS; j++) begin
        d[j] = 0;
        for (int unsigned tap = 0; tap < NUM_TAPS; tap++) begin
          d[j] += weights[tap] * (int'(bid[j+tap]) - int'(ask[j+tap]));
        end
      end
      for (int unsigned j = 0; j < NUM_OUTPUTS; j++) begin
        for (int unsigned other = j + 1; other < NUM_OUTPUTS; other++) begin
          if (d[j] == d[other]) begin
            fail($sformatf("cfg_at_grant: d_%0d and d_%0d are both %0d", j, other, d[j]));
          end
        end
      end
    endfunction

    // Every level of the kernel's view, on both sides
    task automatic prefill(input int unsigned instr);
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        void'(send(OP_UPDATE, SIDE_BID, level, bid[level], instr, 1'b0));
        void'(send(OP_UPDATE, SIDE_ASK, level, ask[level], instr, level == KERNEL_LEVELS - 1));
      end
    endtask

    // Level 15 lies outside the kernel's view, so d_j stays put
    function automatic longint unsigned poke(
      input int unsigned instr,
      input int unsigned qty
    );
      return send(OP_UPDATE, SIDE_BID, NUM_LEVELS - 1, qty, instr, 1'b1, 0);
    endfunction

    // D of every core 0 beat since the marks against the J at its grant
    function automatic void check_beats(
      input int unsigned beat_mark,
      input int unsigned grant_mark,
      input string       what
    );
      int unsigned found[$];
      int unsigned granted[$];
      int unsigned j;

      beats_for(0, beat_mark, found);
      grants_for(0, grant_mark, granted);
      if (found.size() != granted.size()) begin
        fail($sformatf("%s: %0d beats for %0d grants", what, found.size(), granted.size()));
        return;
      end
      foreach (found[index]) begin
        j = j_at(0, grant_log[granted[index]].cycle);
        if (beat_d(beats[found[index]]) != d[j]) begin
          fail($sformatf("%s: %s granted in cycle %0d, expected D %0d (J=%0d)", what,
                         describe(beats[found[index]]), grant_log[granted[index]].cycle, d[j], j));
        end
      end
    endfunction

    // Counts the case that one write and one grant gave
    function automatic void classify(
      input int unsigned     variant,
      input longint unsigned written,
      input longint unsigned granted
    );
      same_cycle[variant]   += written == granted;
      cycle_before[variant] += written + 1 == granted;
    endfunction

    task automatic job_attempt(input int offset);
      longint unsigned closing;
      longint unsigned seq;
      longint unsigned written;
      int unsigned     beat_mark;
      int unsigned     grant_mark;
      int unsigned     granted[$];
      int unsigned     j;

      logged();
      beat_mark  = beats.size();
      grant_mark = grant_log.size();
      j          = (current_j + 2) % NUM_OUTPUTS;
      closing    = cycle_count + LEAD;
      fork
        begin
          reach(closing - 1);
          seq = poke(JOB_INSTR, 100 + offset);
        end
        write_at(core_reg(0, CORE_CFG), cfg_value(j, PRIO), closing + offset);
      join
      current_j = j;
      e.settle();

      written = last_write(core_reg(0, CORE_CFG));
      if (accepted(seq) != closing || written != closing + offset) begin
        fail($sformatf("cfg_at_grant: close in cycle %0d and write in %0d, planned %0d and %0d",
                       accepted(seq), written, closing, closing + offset));
      end
      grants_for(0, grant_mark, granted);
      if (granted.size() != 1) begin
        fail($sformatf("cfg_at_grant: %0d grants for one job", granted.size()));
        return;
      end
      classify(0, written, grant_log[granted[0]].cycle);
      check_beats(beat_mark, grant_mark,
                  $sformatf("job variant, write %0d cycles after the close", offset));
    endtask

    task automatic room_attempt(input int offset);
      longint unsigned rising;
      longint unsigned planned;
      longint unsigned written;
      int unsigned     beat_mark;
      int unsigned     grant_mark;
      int unsigned     granted[$];
      int unsigned     j;

      logged();
      beat_mark  = beats.size();
      grant_mark = grant_log.size();
      e.sink.ready_percent = 0;
      for (int unsigned index = 0; index < ROOM_RECORDS; index++) begin
        void'(poke(ROOM_INSTR + index, 200 + offset + index));
      end
      hold();
      grants_for(0, grant_mark, granted);
      if (granted.size() != OUT_FIFO_DEPTH) begin
        fail($sformatf("cfg_at_grant: %0d grants with i_m_tready low, expected %0d",
                       granted.size(), OUT_FIFO_DEPTH));
      end

      j       = (current_j + 2) % NUM_OUTPUTS;
      rising  = cycle_count + LEAD;
      planned = rising + longint'(offset);
      fork
        begin
          reach(rising - 1);
          e.sink.ready_percent = 100;
        end
        write_at(core_reg(0, CORE_CFG), cfg_value(j, PRIO), planned);
      join
      current_j = j;
      e.settle();

      written = last_write(core_reg(0, CORE_CFG));
      if (written != planned) begin
        fail($sformatf("cfg_at_grant: write in cycle %0d, planned %0d", written, planned));
      end
      grants_for(0, grant_mark, granted);
      if (granted.size() != ROOM_RECORDS) begin
        fail($sformatf("cfg_at_grant: %0d grants for %0d records", granted.size(), ROOM_RECORDS));
        return;
      end
      classify(1, written, grant_log[granted[ROOM_RECORDS-1]].cycle);
      check_beats(beat_mark, grant_mark,
                  $sformatf("room variant, write %0d cycles from the rise", offset));
    endtask

    virtual task body();
      string variant_name[2] = '{"job", "room"};

      kernel_outputs();
      e.apb.kernel(0, weights[0], weights[1], weights[2], weights[3], weights[4]);
      e.apb.map(JOB_INSTR, JOB_SLOT, 0);
      set_sub(JOB_SLOT, NUM_CORES'(1));
      for (int unsigned index = 0; index < ROOM_RECORDS; index++) begin
        e.apb.map(ROOM_INSTR + index, ROOM_SLOT + index, 0);
        set_sub(ROOM_SLOT + index, NUM_CORES'(1));
      end
      configure(0, ALL_LEVELS, 0, 0, PRIO);
      current_j = 0;
      give(0, 4000);

      prefill(JOB_INSTR);
      for (int unsigned index = 0; index < ROOM_RECORDS; index++) begin
        prefill(ROOM_INSTR + index);
      end
      e.settle();

      for (int offset = JOB_FIRST; offset <= JOB_LAST; offset++) begin
        job_attempt(offset);
      end
      for (int offset = ROOM_FIRST; offset <= ROOM_LAST; offset++) begin
        room_attempt(offset);
      end

      foreach (variant_name[variant]) begin
        $display("CFG_AT_GRANT %s: %0d writes in the grant cycle, %0d in the cycle before",
                 variant_name[variant], same_cycle[variant], cycle_before[variant]);
        if (same_cycle[variant] == 0 || cycle_before[variant] == 0) begin
          fail($sformatf("cfg_at_grant: the %s variant missed the grant cycle or the one before",
                         variant_name[variant]));
        end
      end
      check_credit_balance("cfg_at_grant");
    endtask
  endclass

  // Shared steps of the split tests. A plan lists the events of a batch, and
  // the test works out each job's seq from it by the split rule.
  class split_test extends exact_test;
    localparam int unsigned FIRST_INSTR = 2400;
    localparam int unsigned FIRST_SLOT = 260;
    localparam int unsigned UNMAPPED_INSTR = 3900;
    localparam int unsigned BATCH_SLOTS = 64;

    int unsigned     plan[$];
    longint unsigned sent[$];

    function new(
      input string           name,
      input int unsigned     min_beats,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      super.new(name, min_beats, min_checks, limit);
    endfunction

    function automatic int unsigned core_of(input int unsigned index);
      return index % NUM_CORES;
    endfunction

    task automatic setup_slots(input int unsigned count);
      e.apb.kernel(0, 4, -2, 1, 1, -1);
      for (int unsigned index = 0; index < count; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
      end
    endtask

    // Plan entries are slot indices, or UNMAPPED_INSTR for an unmapped event
    function automatic void add_touch(input int unsigned index);
      plan.push_back(index);
      plan.push_back(index);
    endfunction

    function automatic longint unsigned send_plan(input int gap);
      sent.delete();
      foreach (plan[index]) begin
        sent.push_back(send(OP_UPDATE, side_e'(index % 2), index % NUM_LEVELS, 10 + index,
                            plan[index] == UNMAPPED_INSTR ? UNMAPPED_INSTR
                                                          : FIRST_INSTR + plan[index],
                            index == plan.size() - 1, gap));
      end
      return sent[sent.size()-1];
    endfunction

    // The job seq of every slot of the plan, by the split rule
    function automatic void expected_jobs(
      output longint unsigned job_seq[int unsigned],
      output int unsigned     splits
    );
      int unsigned     touched[$];
      bit              seen[int unsigned];
      longint unsigned last_mapped;

      job_seq.delete();
      splits      = 0;
      last_mapped = 0;
      foreach (plan[index]) begin
        if (plan[index] != UNMAPPED_INSTR) begin
          if (!seen.exists(plan[index])) begin
            if (touched.size() == BATCH_SLOTS) begin
              foreach (touched[slot]) begin
                job_seq[touched[slot]] = last_mapped;
              end
              touched.delete();
              seen.delete();
              splits++;
            end
            seen[plan[index]] = 1'b1;
            touched.push_back(plan[index]);
          end
          last_mapped = sent[index];
        end
      end
      foreach (touched[slot]) begin
        job_seq[touched[slot]] = sent[sent.size()-1];
      end
    endfunction

    // Each planned job gives exactly one beat at its core with its seq
    function automatic void check_jobs(
      input int unsigned     mark,
      input longint unsigned job_seq[int unsigned],
      input string           what
    );
      bit          delivered[int unsigned];
      int unsigned index;

      for (int unsigned scan = mark; scan < beats.size(); scan++) begin
        index = beat_instr(beats[scan]) - FIRST_INSTR;
        if (beat_instr(beats[scan]) < FIRST_INSTR || !job_seq.exists(index)) begin
          fail($sformatf("%s: unplanned beat, %s", what, describe(beats[scan])));
        end else if (delivered.exists(index) || int'(beats[scan].dest) != core_of(index) ||
                     beat_seq(beats[scan]) != job_seq[index]) begin
          fail($sformatf("%s: %s, expected one beat for core %0d with seq 0x%0h", what,
                         describe(beats[scan]), core_of(index), job_seq[index]));
        end
        delivered[index] = 1'b1;
      end
      foreach (job_seq[slot]) begin
        if (!delivered.exists(slot)) begin
          fail($sformatf("%s: no beat for slot %0d (seq 0x%0h)", what, FIRST_SLOT + slot,
                         job_seq[slot]));
        end
      end
    endfunction
  endclass

  // Batches over more than 64 slots with unmapped events in front of the
  // event that touches the 65th slot. Slot i is subscribed by core i mod 8
  // alone, so no queue comes near full, and each part's jobs must reach
  // their cores with the seq of the last mapped event before the split.
  class test_split_seq extends split_test;
    localparam int unsigned NUM_MAPPED = 2 * BATCH_SLOTS + 1;
    localparam int unsigned RETOUCHED = 5;

    function new();
      super.new("split_seq", 350, 700, 200_000);
    endfunction

    task automatic run_plan(
      input int unsigned unmapped_count,
      input string       what
    );
      longint unsigned job_seq[int unsigned];
      int unsigned     splits;
      int unsigned     splits_before;
      int unsigned     splits_after;
      int unsigned     unmapped_before;
      int unsigned     unmapped_after;
      int unsigned     mark;

      read_counter(REG_SPLITS, splits_before);
      read_counter(REG_UNMAPPED, unmapped_before);
      mark = beats.size();
      void'(send_plan(-1));
      expected_jobs(job_seq, splits);
      e.settle();
      check_jobs(mark, job_seq, what);
      read_counter(REG_SPLITS, splits_after);
      read_counter(REG_UNMAPPED, unmapped_after);
      if (splits_after - splits_before != splits ||
          unmapped_after - unmapped_before != unmapped_count) begin
        fail($sformatf("%s: SPLITS went up by %0d and UNMAPPED by %0d, expected %0d and %0d", what,
                       splits_after - splits_before, unmapped_after - unmapped_before, splits,
                       unmapped_count));
      end
      $display("split_seq %s: %0d jobs, %0d splits", what, job_seq.size(), splits);
      plan.delete();
    endtask

    virtual task body();
      setup_slots(NUM_MAPPED);
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure(core, ALL_LEVELS, 0, 0, 0);
        give(core, 1000);
      end
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        set_sub(FIRST_SLOT + index, NUM_CORES'(1) << core_of(index));
      end

      // First records after the maps, in batches well below the split
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        plan.push_back(index);
        if (index % 32 == 31 || index == NUM_MAPPED - 1) begin
          void'(send_plan(-1));
          plan.delete();
        end
      end
      e.settle();

      // One unmapped event right before the 65th slot
      for (int unsigned index = 0; index < BATCH_SLOTS; index++) begin
        add_touch(index);
      end
      plan.push_back(UNMAPPED_INSTR);
      add_touch(BATCH_SLOTS);
      run_plan(1, "unmapped before the 65th slot");

      // The last mapped event touches an early slot again, three unmapped
      // events follow, and the 65th slot closes the batch
      for (int unsigned index = 0; index < BATCH_SLOTS; index++) begin
        add_touch(index);
      end
      plan.push_back(RETOUCHED);
      repeat (3) plan.push_back(UNMAPPED_INSTR);
      plan.push_back(BATCH_SLOTS);
      run_plan(3, "closing 65th slot after an early slot");

      // Two splits, each behind unmapped events, and an unmapped closing event
      for (int unsigned index = 0; index < BATCH_SLOTS; index++) begin
        add_touch(index);
      end
      plan.push_back(UNMAPPED_INSTR);
      for (int unsigned index = BATCH_SLOTS; index < 2 * BATCH_SLOTS; index++) begin
        add_touch(index);
      end
      repeat (2) plan.push_back(UNMAPPED_INSTR);
      add_touch(2 * BATCH_SLOTS);
      plan.push_back(UNMAPPED_INSTR);
      run_plan(4, "two splits");
      check_credit_balance("split_seq");
    endtask
  endclass

  // An INTEREST write of core 3 completes in the handshake cycle of the event
  // that touches the 65th slot. The split-off batch counts from that
  // handshake, so its jobs are matched after the write and must see the new
  // mask: records on every subscribed slot when the mask goes from zero to
  // all ones, none the other way.
  class test_split_write extends split_test;
    localparam int unsigned NUM_MAPPED = BATCH_SLOTS + 1;
    localparam int unsigned CORE = 3;
    localparam int unsigned CORE_SLOTS = 16;
    localparam int unsigned LEAD = 10;

    function new();
      super.new("split_write", 30, 60, 100_000);
    endfunction

    function automatic bit subscribed(input int unsigned index);
      return index < CORE_SLOTS || index == BATCH_SLOTS;
    endfunction

    task automatic round(
      input logic [MASK_W-1:0] old_mask,
      input logic [MASK_W-1:0] new_mask
    );
      longint unsigned job_seq[int unsigned];
      longint unsigned first;
      longint unsigned touched;
      longint unsigned written;
      int unsigned     splits;
      int unsigned     split_event;
      int unsigned     found[$];
      int unsigned     expected;
      int unsigned     mark;
      int unsigned     slot;
      string           what;

      what = $sformatf("INTEREST 0x%08h to 0x%08h", old_mask, new_mask);
      e.apb.write_ok(core_reg(CORE, CORE_INTEREST), old_mask);
      e.settle();

      for (int unsigned index = 0; index < BATCH_SLOTS; index++) begin
        add_touch(index);
      end
      split_event = plan.size();
      add_touch(BATCH_SLOTS);

      logged();
      mark  = beats.size();
      first = cycle_count + LEAD;
      fork
        begin
          reach(first - 1);
          void'(send_plan(0));
        end
        write_at(core_reg(CORE, CORE_INTEREST), new_mask, first + split_event);
      join
      e.settle();

      touched = accepted(sent[split_event]);
      written = last_write(core_reg(CORE, CORE_INTEREST));
      if (written != touched) begin
        fail($sformatf("%s: write completed in cycle %0d, the 65th slot was touched in cycle %0d",
                       what, written, touched));
      end
      expected_jobs(job_seq, splits);
      beats_for(CORE, mark, found);
      expected = new_mask != '0 ? CORE_SLOTS + 1 : 0;
      if (found.size() != expected || beats.size() - mark != expected) begin
        fail($sformatf("%s: %0d beats (%0d for core %0d), expected %0d", what, beats.size() - mark,
                       found.size(), CORE, expected));
      end
      foreach (found[index]) begin
        slot = beat_instr(beats[found[index]]) - FIRST_INSTR;
        if (!subscribed(slot) || beat_seq(beats[found[index]]) != job_seq[slot]) begin
          fail($sformatf("%s: %s", what, describe(beats[found[index]])));
        end
      end
      $display("split_write %s: write and 65th slot in cycle %0d, %0d beats", what, written,
               found.size());
      plan.delete();
    endtask

    virtual task body();
      setup_slots(NUM_MAPPED);
      configure(CORE, ALL_LEVELS, 0, 0, 0);
      give(CORE, 1000);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        if (subscribed(index)) begin
          set_sub(FIRST_SLOT + index, NUM_CORES'(1) << CORE);
          plan.push_back(index);
        end
      end

      // First records after the maps, so that no slot carries resync
      void'(send_plan(-1));
      plan.delete();
      e.settle();

      round('0, ALL_LEVELS);
      round(ALL_LEVELS, '0);
      check_credit_balance("split_write");
    endtask
  endclass
