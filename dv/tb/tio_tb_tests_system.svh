// Remapping, reset, throughput and overload tests

  typedef struct {
    opcode_e     opcode;
    side_e       side;
    int unsigned level;
    int unsigned qty;
    int unsigned instr;
  } system_event_t;

  typedef enum int unsigned {
    CHANGE_ENTER,
    CHANGE_KSET,
    CHANGE_LEAVE
  } system_change_e;

  // What a map call did to one instrument, with the seq of the last event
  // ahead of its boundary
  typedef struct {
    system_change_e  kind;
    int unsigned     instr;
    int unsigned     slot;
    longint unsigned boundary;
  } system_change_t;

  typedef struct {
    int unsigned                        slot;
    logic [NUM_OUTPUTS-1:0][DIFF_W-1:0] d;
  } system_job_t;

  // A batch to send, with the map calls that apply at its close
  class system_plan;
    system_event_t         events[$];
    logic [APB_DATA_W-1:0] calls[$];
    int                    gap;
    longint                first_index;
    longint                close_index;
    int                    close_number;
    longint unsigned       close_seq;
    system_plan            follower;

    function new(input int gap = 0);
      this.gap     = gap;
      first_index  = -1;
      close_index  = -1;
      close_number = -1;
    endfunction

    function automatic void add(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input int unsigned qty,
      input int unsigned instr
    );
      system_event_t item;

      item.opcode = opcode;
      item.side   = side;
      item.level  = level;
      item.qty    = qty;
      item.instr  = instr;
      events.push_back(item);
    endfunction
  endclass

  // Common part: a feeder that keeps the stream at full rate, map calls timed
  // into a chosen batch, and a tracker of maps, books and jobs from which
  // every delivered beat is checked
  class test_system extends test_base;
    localparam int unsigned RATE_WINDOW = 256;
    localparam int unsigned RATE_TOUCHES = RATE_WINDOW / 2;
    localparam int unsigned FEED_AHEAD = 48;
    localparam int unsigned CALL_LEAD = 2;
    localparam int unsigned BATCH_SLOTS = 64;
    localparam int unsigned SWEEP_CYCLES = 512;
    localparam int unsigned IDLE_INSTR = NUM_INSTR - 1;
    localparam int unsigned PRINT_LIMIT = 20;
    localparam int NONE = -1;

    // Maps and books
    int              slot_of[NUM_INSTR];
    int              instr_of[NUM_SLOTS];
    int unsigned     kset_of[NUM_SLOTS];
    int unsigned     book[NUM_SLOTS][NUM_SIDES][NUM_LEVELS];
    bit              touched_flag[NUM_SLOTS];
    int unsigned     touched[$];
    bit              batch_open;
    longint unsigned last_mapped_seq;

    // Jobs and map changes
    system_job_t     jobs[longint unsigned];
    longint unsigned last_job_seq[NUM_INSTR];
    int unsigned     slot_jobs[NUM_SLOTS];
    int unsigned     job_slots[$];
    int unsigned     job_count;
    longint unsigned unmapped_events;
    int unsigned     splits;
    system_change_t  changes[$];
    int unsigned     instr_changes[NUM_INSTR][$];

    // Configuration
    int                   weights[NUM_KSETS][NUM_TAPS];
    int unsigned          core_j[NUM_CORES];
    logic [MASK_W-1:0]    core_interest[NUM_CORES];
    logic [NUM_CORES-1:0] sub_of[NUM_SLOTS];

    // Slot touches in the last RATE_WINDOW events
    bit              rate_ring[RATE_WINDOW];
    int unsigned     rate_count;
    int unsigned     rate_peak;
    bit              check_rate;
    bit              rate_failed;

    // Feed
    longint unsigned pushed;
    longint unsigned event_base;
    int unsigned     closes_pushed;
    int unsigned     close_base;
    int unsigned     beat_mark;
    system_plan      plans[$];
    bit              feeding;
    bit              feeder_running;
    int              feed_gap;
    bit              feed_junk;
    int unsigned     pool[$];
    int unsigned     batch_max;

    // Stream port
    bit              measuring;
    longint unsigned run_events;
    longint unsigned stall_cycles;
    longint unsigned first_accept;
    longint unsigned last_accept;

    function new(
      input string           name,
      input int unsigned     min_beats,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      super.new(name, min_beats, min_checks, limit);
      batch_max = 8;
    endfunction

    // Tracker
    function automatic void tracker_reset();
      foreach (slot_of[instr]) begin
        slot_of[instr]      = NONE;
        last_job_seq[instr] = 0;
        instr_changes[instr].delete();
      end
      foreach (instr_of[slot]) begin
        instr_of[slot]     = NONE;
        kset_of[slot]      = 0;
        touched_flag[slot] = 1'b0;
        sub_of[slot]       = '0;
        slot_jobs[slot]    = 0;
        clear_book(slot);
      end
      foreach (weights[kset, tap]) begin
        weights[kset][tap] = 0;
      end
      foreach (core_j[core]) begin
        core_j[core]        = 0;
        core_interest[core] = '0;
      end
      foreach (rate_ring[place]) begin
        rate_ring[place] = 1'b0;
      end
      touched.delete();
      job_slots.delete();
      jobs.delete();
      changes.delete();
      plans.delete();
      batch_open      = 1'b0;
      last_mapped_seq = 0;
      job_count       = 0;
      unmapped_events = 0;
      splits          = 0;
      rate_count      = 0;
      rate_peak       = 0;
      pushed          = 0;
      closes_pushed   = 0;
      event_base      = event_count;
      close_base      = closing_cycles.size();
      beat_mark       = beats.size();
    endfunction

    function automatic void clear_book(input int unsigned slot);
      foreach (book[slot][side, level]) begin
        book[slot][side][level] = 0;
      end
    endfunction

    function automatic longint unsigned job_key(
      input int unsigned     instr,
      input longint unsigned seq
    );
      return (longint'(instr) << SEQ_W) | (seq & ((64'd1 << SEQ_W) - 1));
    endfunction

    function automatic logic [NUM_OUTPUTS-1:0][DIFF_W-1:0] job_diffs(input int unsigned slot);
      logic [NUM_OUTPUTS-1:0][DIFF_W-1:0] result;
      longint                             bid_sum;
      longint                             ask_sum;
      longint                             difference;
      int unsigned                        kset;

      kset = kset_of[slot];
      for (int unsigned j = 0; j < NUM_OUTPUTS; j++) begin
        bid_sum = 0;
        ask_sum = 0;
        for (int unsigned tap = 0; tap < NUM_TAPS; tap++) begin
          bid_sum += longint'(weights[kset][tap]) * longint'(book[slot][SIDE_BID][j+tap]);
          ask_sum += longint'(weights[kset][tap]) * longint'(book[slot][SIDE_ASK][j+tap]);
        end
        difference = bid_sum - ask_sum;
        if (difference > 64'sh7FFF_FFFF) begin
          result[j] = 32'h7FFF_FFFF;
        end else if (difference < -64'sh8000_0000) begin
          result[j] = 32'h8000_0000;
        end else begin
          result[j] = difference[DIFF_W-1:0];
        end
      end
      return result;
    endfunction

    function automatic void book_change(
      input int unsigned   slot,
      input system_event_t item
    );
      int unsigned side;

      side = item.side;
      case (item.opcode)
        OP_INSERT: begin
          for (int level = NUM_LEVELS - 1; level > int'(item.level); level--) begin
            book[slot][side][level] = book[slot][side][level-1];
          end
          book[slot][side][item.level] = item.qty;
        end
        OP_DELETE: begin
          for (int level = int'(item.level); level < NUM_LEVELS - 1; level++) begin
            book[slot][side][level] = book[slot][side][level+1];
          end
          book[slot][side][NUM_LEVELS-1] = item.qty;
        end
        default: book[slot][side][item.level] = item.qty;
      endcase
    endfunction

    function automatic void close_jobs(input longint unsigned seq);
      system_job_t job;
      int unsigned instr;

      foreach (touched[index]) begin
        instr                       = instr_of[touched[index]];
        job.slot                    = touched[index];
        job.d                       = job_diffs(touched[index]);
        jobs[job_key(instr, seq)]   = job;
        last_job_seq[instr]         = seq;
        slot_jobs[touched[index]]  += 1;
        job_slots.push_back(touched[index]);
        job_count                  += 1;
        touched_flag[touched[index]] = 1'b0;
      end
      touched.delete();
    endfunction

    function automatic void count_touch(input bit touch);
      int unsigned place;

      place            = int'(pushed % RATE_WINDOW);
      rate_count       = rate_count - rate_ring[place] + touch;
      rate_ring[place] = touch;
      if (rate_count > rate_peak) begin
        rate_peak = rate_count;
      end
      if (check_rate && rate_count > RATE_TOUCHES && !rate_failed) begin
        rate_failed = 1'b1;
        fail($sformatf("stimulus touches %0d slots in %0d events, above the rate bound", rate_count,
                       RATE_WINDOW));
      end
    endfunction

    function automatic bit touch_allowed();
      return rate_count - rate_ring[int'(pushed % RATE_WINDOW)] + 1 <= RATE_TOUCHES;
    endfunction

    function automatic void track_event(
      input system_event_t   item,
      input longint unsigned seq,
      input bit              last
    );
      int slot;
      bit touch;

      touch      = 1'b0;
      batch_open = 1'b1;
      slot       = slot_of[item.instr];
      if (slot == NONE) begin
        unmapped_events++;
      end else begin
        if (!touched_flag[slot]) begin
          // The 65th slot starts a batch of its own
          if (touched.size() == BATCH_SLOTS) begin
            close_jobs(last_mapped_seq);
            splits++;
          end
          touched_flag[slot] = 1'b1;
          touched.push_back(slot);
          touch = 1'b1;
        end
        book_change(slot, item);
        last_mapped_seq = seq;
      end
      count_touch(touch);
      if (last) begin
        close_jobs(seq);
        batch_open = 1'b0;
      end
    endfunction

    function automatic void add_change(
      input system_change_e  kind,
      input int unsigned     instr,
      input int unsigned     slot,
      input longint unsigned boundary
    );
      system_change_t change;

      change.kind     = kind;
      change.instr    = instr;
      change.slot     = slot;
      change.boundary = boundary;
      instr_changes[instr].push_back(changes.size());
      changes.push_back(change);
    endfunction

    // The remap table of the interface specification
    function automatic void apply_call(
      input logic [APB_DATA_W-1:0] call,
      input longint unsigned       boundary
    );
      int unsigned instr;
      int unsigned slot;
      int unsigned kset;
      int          old_slot;
      int          old_instr;

      instr = call[11:0];
      slot  = call[24:16];
      kset  = call[30:28];
      if (!call[31]) begin
        old_slot = slot_of[instr];
        if (old_slot != NONE) begin
          instr_of[old_slot] = NONE;
          slot_of[instr]     = NONE;
          add_change(CHANGE_LEAVE, instr, old_slot, boundary);
        end
        return;
      end
      if (slot_of[instr] == int'(slot)) begin
        kset_of[slot] = kset;
        add_change(CHANGE_KSET, instr, slot, boundary);
        return;
      end
      old_instr = instr_of[slot];
      if (old_instr != NONE) begin
        slot_of[old_instr] = NONE;
        add_change(CHANGE_LEAVE, old_instr, slot, boundary);
      end
      old_slot = slot_of[instr];
      if (old_slot != NONE) begin
        instr_of[old_slot] = NONE;
        add_change(CHANGE_LEAVE, instr, old_slot, boundary);
      end
      slot_of[instr] = slot;
      instr_of[slot] = instr;
      kset_of[slot]  = kset;
      clear_book(slot);
      add_change(CHANGE_ENTER, instr, slot, boundary);
    endfunction

    // Stream
    function automatic system_event_t make_event(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input int unsigned qty,
      input int unsigned instr
    );
      system_event_t item;

      item.opcode = opcode;
      item.side   = side;
      item.level  = level;
      item.qty    = qty;
      item.instr  = instr;
      return item;
    endfunction

    function automatic system_event_t random_event(input int unsigned instr);
      system_event_t item;

      item.opcode = opcode_e'($urandom_range(3, 0));
      item.side   = side_e'($urandom_range(1, 0));
      item.level  = $urandom_range(1, 0) != 0 ? $urandom_range(3, 0) : $urandom_range(15, 0);
      item.qty    = $urandom_range(QTY_MAX, 0);
      item.instr  = instr;
      return item;
    endfunction

    function automatic longint unsigned push_event(
      input system_event_t item,
      input bit            last,
      input int            gap
    );
      longint unsigned seq;

      seq = e.send(item.opcode, item.side, item.level, item.qty, item.instr, last, gap, feed_junk);
      track_event(item, seq, last);
      pushed++;
      closes_pushed += last;
      return seq;
    endfunction

    function automatic void push_plan(input system_plan plan);
      longint unsigned seq;

      plan.first_index = longint'(pushed);
      foreach (plan.events[index]) begin
        seq = push_event(plan.events[index], index == plan.events.size() - 1, plan.gap);
      end
      plan.close_index  = longint'(pushed) - 1;
      plan.close_number = int'(closes_pushed) - 1;
      plan.close_seq    = seq;
      foreach (plan.calls[index]) begin
        apply_call(plan.calls[index], seq);
      end
      if (plan.follower != null) begin
        push_plan(plan.follower);
      end
    endfunction

    // An event on a new slot past the bound becomes a repeat or an
    // unmapped event
    function automatic int unsigned govern(input int unsigned instr);
      int slot;

      slot = slot_of[instr];
      if (slot == NONE || touched_flag[slot] || touch_allowed()) begin
        return instr;
      end
      if (touched.size() != 0) begin
        return instr_of[touched[$urandom_range(touched.size() - 1, 0)]];
      end
      return IDLE_INSTR;
    endfunction

    function automatic void push_idle_batch(input int unsigned length);
      for (int unsigned index = 0; index < length; index++) begin
        void'(push_event(random_event(IDLE_INSTR), index == length - 1, feed_gap));
      end
    endfunction

    virtual function void background();
      int unsigned length;

      length = $urandom_range(batch_max, 1);
      for (int unsigned index = 0; index < length; index++) begin
        void'(push_event(random_event(govern(pool[$urandom_range(pool.size() - 1, 0)])),
                         index == length - 1, feed_gap));
      end
    endfunction

    // Slots a plan can touch
    function automatic int unsigned plan_touches(input system_plan plan);
      int unsigned count;

      count = 0;
      foreach (plan.events[index]) begin
        if (plan.events[index].instr != IDLE_INSTR) begin
          count++;
        end
      end
      if (count > BATCH_SLOTS) begin
        count = BATCH_SLOTS;
      end
      return plan.follower != null ? count + plan_touches(plan.follower) : count;
    endfunction

    task automatic feeder();
      while (feeding) begin
        while (feeding && e.events.items.size() < FEED_AHEAD) begin
          if (plans.size() != 0) begin
            // Room under the bound for the planned batch first
            while (rate_count + plan_touches(plans[0]) > RATE_TOUCHES) begin
              push_idle_batch($urandom_range(4, 1));
            end
            push_plan(plans.pop_front());
          end else begin
            background();
          end
        end
        e.cycles(1);
      end
      feeder_running = 1'b0;
    endtask

    task automatic start_feeder();
      feeding        = 1'b1;
      feeder_running = 1'b1;
      fork
        feeder();
      join_none
    endtask

    task automatic stop_feeder();
      while (plans.size() != 0) begin
        e.cycles(1);
      end
      feeding = 1'b0;
      while (feeder_running) begin
        e.cycles(1);
      end
      e.events.wait_idle();

      // The bound counts cycles, so events sent after idle cycles would be
      // judged too strictly
      check_rate = 1'b0;
    endtask

    function automatic bit accepted(input longint index);
      return longint'(event_count) > longint'(event_base) + index;
    endfunction

    task automatic wait_events(input longint unsigned count);
      longint unsigned target;

      target = event_count + count;
      while (event_count < target) begin
        e.cycles(1);
      end
    endtask

    // Writes a map call while the plan's batch is open, so that it applies
    // exactly at the plan's closing event. The next plan follows at once.
    task automatic call_in(
      input logic [APB_DATA_W-1:0] call,
      input system_plan            plan,
      input system_plan            next
    );
      e.apb.wait_map_idle();
      plan.calls.push_back(call);
      plan.follower = next;
      plans.push_back(plan);
      if (!feeder_running) begin
        while (plans.size() != 0) begin
          push_plan(plans.pop_front());
        end
      end
      while (plan.first_index < 0) begin
        e.cycles(1);
      end
      while (!accepted(plan.first_index + CALL_LEAD)) begin
        e.cycles(1);
      end
      if (accepted(plan.close_index)) begin
        fail($sformatf("map call 0x%08h: its batch closed before the write", call));
      end
      e.apb.write_ok(REG_MAP_CMD, call);
      if (accepted(plan.close_index)) begin
        fail($sformatf("map call 0x%08h written after its batch closed", call));
      end
    endtask

    // Setup calls with the stream idle
    task automatic map_now(
      input int unsigned instr,
      input int unsigned slot,
      input int unsigned kset
    );
      if (batch_open) begin
        fail("map call in setup while a batch is open");
      end
      e.apb.map(instr, slot, kset);
      apply_call(map_cmd(1'b1, instr, slot, kset), e.seq);
    endtask

    task automatic load_kernel(
      input int unsigned kset,
      input int          w0,
      input int          w1,
      input int          w2,
      input int          w3,
      input int          w4
    );
      e.apb.kernel(kset, w0, w1, w2, w3, w4);
      weights[kset] = '{w0, w1, w2, w3, w4};
    endtask

    task automatic random_kernel(input int unsigned kset);
      load_kernel(kset, int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                  int'($urandom_range(4095, 0)) - 2048, int'($urandom_range(4095, 0)) - 2048,
                  int'($urandom_range(4095, 0)) - 2048);
    endtask

    task automatic configure_core(
      input int unsigned       core,
      input logic [MASK_W-1:0] interest,
      input int unsigned       j,
      input int unsigned       threshold,
      input int unsigned       prio
    );
      e.apb.write_ok(core_reg(core, CORE_INTEREST), interest);
      e.apb.write_ok(core_reg(core, CORE_CFG), cfg_value(j, prio));
      e.apb.write_ok(core_reg(core, CORE_THRESHOLD), threshold);
      core_j[core]        = j;
      core_interest[core] = interest;
    endtask

    task automatic subscribe_slot(
      input int unsigned          slot,
      input logic [NUM_CORES-1:0] cores
    );
      sub_of[slot] |= cores;
      e.apb.write_ok(sub_reg(slot), APB_DATA_W'(sub_of[slot]));
    endtask

    // Stream port activity, counted while measuring is set
    task automatic port_monitor();
      forever begin
        @(posedge e.events.vif.i_clk);
        if (measuring && e.events.vif.tvalid === 1'b1) begin
          if (e.events.vif.tready === 1'b1) begin
            if (run_events == 0) begin
              first_accept = cycle_count;
            end
            last_accept = cycle_count;
            run_events++;
          end else begin
            stall_cycles++;
          end
        end
      end
    endtask

    // Waits for a record of the instrument from after the boundary at every
    // core named
    task automatic wait_records(
      input int unsigned          instr,
      input longint unsigned      boundary,
      input logic [NUM_CORES-1:0] cores,
      input int unsigned          timeout,
      input string                what
    );
      logic [NUM_CORES-1:0] seen;
      int unsigned          scan;
      int unsigned          waited;

      seen   = '0;
      scan   = beat_mark;
      waited = 0;
      forever begin
        for (; scan < beats.size(); scan++) begin
          if (beat_instr(beats[scan]) == instr && beat_seq(beats[scan]) > boundary) begin
            seen[beats[scan].dest] = 1'b1;
          end
        end
        if ((seen & cores) == cores) begin
          return;
        end
        if (waited >= timeout) begin
          fail($sformatf("%s: no record of instrument %0d after seq 0x%0h at cores %b within %0d cycles",
                         what, instr, boundary, cores & ~seen, timeout));
          return;
        end
        e.cycles(1);
        waited++;
      end
    endtask

    // Cycle of the n-th closing handshake since the tracker reset
    task automatic closing_cycle(
      input  int              number,
      output longint unsigned cycle
    );
      while (closing_cycles.size() <= close_base + number) begin
        e.cycles(1);
      end
      cycle = closing_cycles[close_base + number];
    endtask

    function automatic int beat_d(input int unsigned index);
      return int'(beats[index].data[BEAT_D_LSB+:DIFF_W]);
    endfunction

    function automatic longint unsigned last_enter(
      input int unsigned instr,
      input int unsigned before_index
    );
      longint unsigned boundary;

      boundary = 0;
      foreach (instr_changes[instr][position]) begin
        if (instr_changes[instr][position] < before_index &&
            changes[instr_changes[instr][position]].kind == CHANGE_ENTER) begin
          boundary = changes[instr_changes[instr][position]].boundary;
        end
      end
      return boundary;
    endfunction

    // Checks every beat since the tracker reset against the tracker:
    // a job with the beat's instrument and seq exists and gives its D, seq
    // increases per core and instrument, the first record after an enter
    // carries resync with all ones and after a kernel-set change does not,
    // every subscribed core gets a record after the last enter, and the
    // last job of every mapped instrument reaches cores that match every job.
    task automatic check_deliveries(
      input bit check_d,
      input bit exact_accounting
    );
      int unsigned          drops[NUM_CORES];
      int unsigned          conflations[NUM_CORES];
      int unsigned          core_beats[NUM_CORES];
      longint unsigned      last_seq[longint unsigned];
      bit                   seen[];
      int unsigned          errors;
      int unsigned          core;
      int unsigned          instr;
      longint unsigned      seq;
      longint unsigned      pair;
      longint unsigned      key;
      longint unsigned      previous;
      bit                   have_previous;
      bit                   entered;
      int unsigned          change_index;
      int unsigned          value;
      int unsigned          expected_jobs;
      logic [MASK_W-1:0]    mask;
      bit                   resync;

      for (int unsigned index = 0; index < NUM_CORES; index++) begin
        read_counter(core_reg(index, CORE_DROPS), drops[index]);
        read_counter(core_reg(index, CORE_CONFLATIONS), conflations[index]);
        core_beats[index] = 0;
      end
      seen   = new[changes.size() * NUM_CORES];
      errors = 0;

      for (int unsigned index = beat_mark; index < beats.size(); index++) begin
        core   = beats[index].dest;
        instr  = beat_instr(beats[index]);
        seq    = beat_seq(beats[index]);
        mask   = beat_mask(beats[index]);
        resync = beat_resync(beats[index]);
        pair   = longint'(core) * NUM_INSTR + instr;
        key    = job_key(instr, seq);
        core_beats[core]++;

        have_previous = last_seq.exists(pair);
        previous      = have_previous ? last_seq[pair] : 0;
        if (have_previous && seq <= previous && errors++ < PRINT_LIMIT) begin
          fail($sformatf("core %0d instrument %0d: seq 0x%0h delivered after 0x%0h", core, instr, seq,
                         previous));
        end
        last_seq[pair] = seq;

        if (!jobs.exists(key)) begin
          if (errors++ < PRINT_LIMIT) begin
            fail($sformatf("beat to core %0d for instrument %0d seq 0x%0h matches no job of the stream",
                           core, instr, seq));
          end
        end else if (check_d && beat_d(index) != int'(jobs[key].d[core_j[core]])) begin
          if (errors++ < PRINT_LIMIT) begin
            fail($sformatf("beat to core %0d for instrument %0d seq 0x%0h: d = %0d, expected %0d (J %0d)",
                           core, instr, seq, beat_d(index), int'(jobs[key].d[core_j[core]]),
                           core_j[core]));
          end
        end

        // First record after each change of the instrument
        entered = 1'b0;
        foreach (instr_changes[instr][position]) begin
          change_index = instr_changes[instr][position];
          if (changes[change_index].boundary < seq && !seen[change_index * NUM_CORES + core]) begin
            seen[change_index * NUM_CORES + core] = 1'b1;
            entered |= changes[change_index].kind == CHANGE_ENTER;
          end
        end
        if (entered && (!resync || mask != ALL_LEVELS) && errors++ < PRINT_LIMIT) begin
          fail($sformatf("first record of instrument %0d for core %0d after it entered a slot: mask 0x%08h resync %0b",
                         instr, core, mask, resync));
        end
      end

      // A kernel-set change leaves the record as it is
      foreach (changes[change_index]) begin
        if (changes[change_index].kind != CHANGE_KSET) begin
          continue;
        end
        check_kset_change(change_index, drops);
      end

      // Every subscribed core receives the first record after the last enter
      foreach (changes[change_index]) begin
        instr = changes[change_index].instr;
        if (changes[change_index].kind != CHANGE_ENTER ||
            instr_of[changes[change_index].slot] != int'(instr) ||
            last_enter(instr, changes.size()) != changes[change_index].boundary ||
            last_job_seq[instr] <= changes[change_index].boundary) begin
          continue;
        end
        for (core = 0; core < NUM_CORES; core++) begin
          if (sub_of[changes[change_index].slot][core] && drops[core] == 0 &&
              !seen[change_index * NUM_CORES + core] && errors++ < PRINT_LIMIT) begin
            fail($sformatf("core %0d received no record of instrument %0d after it entered slot %0d",
                           core, instr, changes[change_index].slot));
          end
        end
      end

      // The last job of every mapped instrument reaches cores whose interest
      // every job hits
      foreach (instr_of[slot]) begin
        if (instr_of[slot] == NONE) begin
          continue;
        end
        instr = instr_of[slot];
        if (last_job_seq[instr] <= last_enter(instr, changes.size())) begin
          continue;
        end
        for (core = 0; core < NUM_CORES; core++) begin
          pair = longint'(core) * NUM_INSTR + instr;
          if (!sub_of[slot][core] || core_interest[core] != ALL_LEVELS || drops[core] != 0) begin
            continue;
          end
          if ((!last_seq.exists(pair) || last_seq[pair] != last_job_seq[instr]) &&
              errors++ < PRINT_LIMIT) begin
            fail($sformatf("core %0d: last record of instrument %0d has seq 0x%0h, its last job 0x%0h",
                           core, instr, last_seq.exists(pair) ? last_seq[pair] : 0,
                           last_job_seq[instr]));
          end
        end
      end

      // Every job of a matching core is a record, a conflation or a drop
      if (exact_accounting) begin
        for (core = 0; core < NUM_CORES; core++) begin
          if (core_interest[core] != ALL_LEVELS) begin
            continue;
          end
          expected_jobs = 0;
          foreach (sub_of[slot]) begin
            if (sub_of[slot][core]) begin
              expected_jobs += slot_jobs[slot];
            end
          end
          if (core_beats[core] + drops[core] + conflations[core] != expected_jobs) begin
            fail($sformatf("core %0d: %0d beats, %0d drops and %0d conflations for %0d jobs", core,
                           core_beats[core], drops[core], conflations[core], expected_jobs));
          end
        end
      end

      read_counter(REG_UNMAPPED, value);
      if (value != unmapped_events) begin
        fail($sformatf("UNMAPPED reads %0d, the stream had %0d unmapped events", value,
                       unmapped_events));
      end
      read_counter(REG_SPLITS, value);
      if (value != splits) begin
        fail($sformatf("SPLITS reads %0d, the stream had %0d splits", value, splits));
      end
      $display("%s: %0d beats checked, %0d jobs, %0d unmapped events, %0d map changes", name,
               beats.size() - beat_mark, job_count, unmapped_events, changes.size());
    endtask

    // After a kernel-set change of a mapped instrument, the first record of a
    // core whose earlier record already followed the last enter has no resync
    task automatic check_kset_change(
      input int unsigned change_index,
      input int unsigned drops[NUM_CORES]
    );
      system_change_t  change;
      longint unsigned enter_boundary;
      longint unsigned previous;
      bit              have_previous;
      int unsigned     instr;

      change         = changes[change_index];
      instr          = change.instr;
      enter_boundary = last_enter(instr, change_index);
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        have_previous = 1'b0;
        previous      = 0;
        if (drops[core] != 0) begin
          continue;
        end
        for (int unsigned index = beat_mark; index < beats.size(); index++) begin
          if (beats[index].dest != core || beat_instr(beats[index]) != instr) begin
            continue;
          end
          if (beat_seq(beats[index]) <= change.boundary) begin
            have_previous = 1'b1;
            previous      = beat_seq(beats[index]);
            continue;
          end
          if (have_previous && previous > enter_boundary &&
              last_enter(instr, changes.size()) <= change.boundary && beat_resync(beats[index])) begin
            fail($sformatf("core %0d: record of instrument %0d after a kernel-set change carries resync",
                           core, instr));
          end
          break;
        end
      end
    endtask

    // RMAP of each slot as the tracker has it
    task automatic check_rmap(input int unsigned slot);
      logic [APB_DATA_W-1:0] value;

      e.apb.read_ok(rmap_reg(slot), value);
      if (instr_of[slot] == NONE) begin
        if (value[31] !== 1'b0) begin
          fail($sformatf("RMAP of free slot %0d reads 0x%08h", slot, value));
        end
      end else if (value[31] !== 1'b1 || value[11:0] != instr_of[slot] ||
                   value[18:16] != kset_of[slot]) begin
        fail($sformatf("RMAP of slot %0d reads 0x%08h, expected instrument %0d set %0d", slot, value,
                       instr_of[slot], kset_of[slot]));
      end
    endtask

    // A batch over the given instruments, each at least once
    function automatic system_plan spread_batch(
      input int unsigned instrs[$],
      input int unsigned length
    );
      system_plan  plan;
      int unsigned instr;

      plan = new(feed_gap);
      for (int unsigned index = 0; index < length; index++) begin
        instr = index < instrs.size() ? instrs[index] : instrs[$urandom_range(instrs.size() - 1, 0)];
        plan.events.push_back(random_event(instr));
      end
      return plan;
    endfunction

    function automatic int unsigned count_beats(
      input int unsigned     core,
      input int unsigned     instr,
      input longint unsigned seq
    );
      int unsigned count;

      count = 0;
      for (int unsigned index = beat_mark; index < beats.size(); index++) begin
        if (beats[index].dest == core && beat_instr(beats[index]) == instr &&
            beat_seq(beats[index]) == seq) begin
          count++;
        end
      end
      return count;
    endfunction
  endclass

  // Every row of the remap table under full-rate traffic
  class test_remap_cases extends test_system;
    localparam int unsigned A = 1001;
    localparam int unsigned B = 1002;
    localparam int unsigned X = 1003;
    localparam int unsigned C = 1004;
    localparam int unsigned Y = 1005;
    localparam int unsigned D = 1006;
    localparam int unsigned GAP_EVENTS = 300;

    function new();
      super.new("remap_cases", 200, 400, 400_000);
    endfunction

    // Call in a 20-event batch over the named instruments, then a short batch
    // that opens with the first of them
    task automatic remap(
      input logic [APB_DATA_W-1:0] call,
      input int unsigned           instrs[$],
      input string                 what
    );
      system_plan      plan;
      system_plan      next;
      longint unsigned boundary;
      int unsigned     entered;

      plan = spread_batch(instrs, 20);
      next = spread_batch('{instrs[0]}, 3);
      call_in(call, plan, next);
      boundary = plan.close_seq;
      entered  = call[11:0];
      if (call[31] && slot_of[entered] != NONE) begin
        wait_records(entered, boundary, sub_of[slot_of[entered]], 2000, what);
      end
      wait_events(GAP_EVENTS);
    endtask

    virtual task body();
      tracker_reset();
      load_kernel(0, 3, -1, 2, 5, -4);
      load_kernel(1, -7, 11, 0, 2, 1);
      load_kernel(2, 100, 50, -25, 12, -6);
      load_kernel(3, 2047, -2048, 1000, -1000, 1);
      map_now(A, 41, 0);
      map_now(X, 42, 1);
      map_now(C, 43, 2);
      map_now(D, 44, 0);
      for (int unsigned index = 0; index < 8; index++) begin
        map_now(2000 + index, 100 + index, index % 4);
      end
      pool = '{A, B, X, C, Y, D, A, X, C, D, 2000, 2001, 2002, 2003, 2004, 2005, 2006, 2007};

      // Core 3 matches bid level 0 only, so that its first records come from
      // resync alone
      configure_core(0, ALL_LEVELS, 0, 0, 3);
      configure_core(1, ALL_LEVELS, 3, 0, 1);
      configure_core(2, ALL_LEVELS, 4, 0, 0);
      configure_core(3, 32'h0000_0001, 2, 0, 2);
      for (int unsigned slot = 41; slot <= 45; slot++) begin
        subscribe_slot(slot, 8'b0000_0111);
      end
      for (int unsigned slot = 100; slot < 108; slot++) begin
        subscribe_slot(slot, 8'b0000_0111);
      end
      subscribe_slot(41, 8'b0000_1000);
      subscribe_slot(42, 8'b0000_1000);
      subscribe_slot(45, 8'b0000_1000);
      for (int unsigned core = 0; core < 4; core++) begin
        e.apb.credit(core, 20000);
      end

      watch_tready = 1'b1;
      check_rate   = 1'b1;
      start_feeder();
      wait_events(GAP_EVENTS);

      // Slot 41 held A
      remap(map_cmd(1'b1, B, 41, 1), '{B, A, 2000, B, A}, "B into A's slot");
      // X moves from 42 to the free slot 45
      remap(map_cmd(1'b1, X, 45, 2), '{X, 2001, X}, "X moves to 45");
      // The freed slot 42 takes Y
      remap(map_cmd(1'b1, Y, 42, 3), '{Y, X, 2002}, "Y into freed slot 42");
      // C keeps its slot and changes set
      remap(map_cmd(1'b1, C, 43, 1), '{C, 2003, C}, "C changes set");
      remap(map_cmd(1'b0, D, 0, 0), '{D, 2004, D}, "unmap D");
      remap(map_cmd(1'b0, D, 0, 0), '{D, 2005}, "unmap D again");
      // X moves from 45 onto 41, which B holds
      remap(map_cmd(1'b1, X, 41, 0), '{X, B, 2006}, "X onto B's slot");
      remap(map_cmd(1'b1, D, 44, 2), '{D, 2007}, "D back into 44");

      stop_feeder();
      watch_tready = 1'b0;
      e.drain();
      check_deliveries(1'b1, 1'b0);
      for (int unsigned slot = 41; slot <= 45; slot++) begin
        check_rmap(slot);
      end
      if (slot_of[B] != NONE || slot_of[A] != NONE || instr_of[45] != NONE) begin
        fail("remap_cases: the tracker ended in an unexpected map");
      end
    endtask
  endclass

  // The old instrument closes a batch on slot 41 and the new one follows on
  // slot 41 in the next cycle
  class test_remap_back_to_back extends test_system;
    localparam int unsigned SLOT = 41;
    localparam int unsigned ROUNDS = 8;
    localparam int unsigned FIRST_INSTR = 1500;

    function new();
      super.new("remap_back_to_back", 30, 60, 300_000);
    endfunction

    virtual function void background();
      int unsigned length;

      length = $urandom_range(6, 1);
      for (int unsigned index = 0; index < length; index++) begin
        void'(push_event(random_event(govern(2100 + $urandom_range(7, 0))), index == length - 1,
                         0));
      end
    endfunction

    virtual task body();
      system_plan      prefill;
      system_plan      plan;
      system_plan      next;
      system_plan      more;
      int unsigned     old_instr;
      int unsigned     new_instr;
      longint unsigned closing;
      longint unsigned following;
      int unsigned     old_records;
      int unsigned     old_expected;
      system_event_t   item;

      tracker_reset();
      load_kernel(0, 5, -3, 7, 1, -2);
      load_kernel(1, -11, 13, 2, -6, 9);
      load_kernel(2, 900, -700, 500, -300, 100);
      load_kernel(3, 1, 1, 1, 1, 1);
      map_now(FIRST_INSTR, SLOT, 0);
      for (int unsigned index = 0; index < 8; index++) begin
        map_now(2100 + index, 200 + index, index % 4);
      end
      configure_core(0, ALL_LEVELS, 0, 0, 3);
      configure_core(1, ALL_LEVELS, 2, 0, 3);
      configure_core(2, ALL_LEVELS, 4, 0, 1);
      subscribe_slot(SLOT, 8'b0000_0011);
      for (int unsigned index = 0; index < 8; index++) begin
        subscribe_slot(200 + index, 8'b0000_0100);
      end
      e.apb.credit(0, 10000);
      e.apb.credit(1, 10000);
      e.apb.credit(2, 10000);

      watch_tready = 1'b1;
      check_rate   = 1'b1;
      start_feeder();
      old_records  = 0;
      old_expected = 0;
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        old_instr = FIRST_INSTR + round;
        new_instr = FIRST_INSTR + round + 1;

        // A full book for the old instrument
        prefill = new(0);
        for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
          prefill.add(OP_UPDATE, SIDE_BID, level, 1000 * (round + 1) + 37 * level, old_instr);
          prefill.add(OP_UPDATE, SIDE_ASK, level, 800 * (round + 1) + 53 * level, old_instr);
        end
        plans.push_back(prefill);

        // Even rounds: the batch holds only the old instrument, so its job
        // is the last before the marker. Odd rounds: six more slots follow
        // its first touch. Both close on the old instrument.
        plan = new(0);
        plan.add(OP_UPDATE, side_e'(round % 2), round % 9, 4000 + round, old_instr);
        for (int unsigned index = 0; index < 12; index++) begin
          if (round % 2 == 1 && index < 6) begin
            plan.add(OP_UPDATE, SIDE_ASK, index, 50 + index, 2100 + index);
          end else begin
            plan.add(opcode_e'(index % 3), side_e'(index % 2), index % 9, 3000 + 11 * index,
                     old_instr);
          end
        end
        plan.add(opcode_e'(round % 4), side_e'(round % 2), round % 9, 7000 + round, old_instr);

        // The new instrument on the same side and level, in the next cycle
        next = new(0);
        item.opcode = opcode_e'((round + 1) % 4);
        item.side   = side_e'(round % 2);
        item.level  = round % 9;
        item.qty    = 600 + round;
        item.instr  = new_instr;
        next.events.push_back(item);
        more = new(0);
        more.add(OP_UPDATE, side_e'(1 - round % 2), 1, 900 + round, new_instr);
        more.add(OP_INSERT, side_e'(round % 2), 0, 321 + round, new_instr);

        call_in(map_cmd(1'b1, new_instr, SLOT, (round + 1) % 4), plan, next);
        plans.push_back(more);
        while (more.close_index < 0) begin
          e.cycles(1);
        end
        while (!accepted(more.close_index)) begin
          e.cycles(1);
        end
        closing_cycle(plan.close_number, closing);
        closing_cycle(next.close_number, following);
        if (following != closing + 1) begin
          fail($sformatf("round %0d: the new instrument's event came %0d cycles after the closing event",
                         round, following - closing));
        end
        wait_records(new_instr, plan.close_seq, 8'b0000_0011, 2000, "new instrument");
        e.cycles(100);
        old_records  += count_beats(0, old_instr, plan.close_seq);
        old_expected += round % 2;
        $display("round %0d: closing event in cycle %0d, new instrument in cycle %0d, old records %0d",
                 round, closing, following, count_beats(0, old_instr, plan.close_seq) +
                 count_beats(1, old_instr, plan.close_seq));
      end

      stop_feeder();
      watch_tready = 1'b0;
      e.drain();
      check_deliveries(1'b1, 1'b0);

      // The odd rounds give the old instrument's closing job six jobs ahead
      // of the marker, so an idle core of priority 3 must have taken it
      if (old_records == 0) begin
        fail("no record of an old instrument's closing batch was delivered, so its d_J went unchecked");
      end
      $display("remap_back_to_back: %0d closing records of old instruments at core 0 (%0d rounds with six jobs after)",
               old_records, old_expected);
    endtask
  endclass

  // An instrument moves out of slot 41, which then takes another one
  class test_remap_move extends test_system;
    localparam int unsigned X = 1100;
    localparam int unsigned W = 1101;

    function new();
      super.new("remap_move", 100, 200, 300_000);
    endfunction

    virtual task body();
      system_plan      plan;
      system_plan      next;
      longint unsigned moved;
      longint unsigned remapped;
      int unsigned     count;

      tracker_reset();
      load_kernel(0, 4, 3, 2, 1, 1);
      load_kernel(1, -5, 8, -2, 0, 3);
      load_kernel(2, 17, -9, 4, 4, -1);
      map_now(X, 41, 0);
      for (int unsigned index = 0; index < 6; index++) begin
        map_now(2200 + index, 300 + index, index % 3);
      end
      pool = '{X, X, W, W, 2200, 2201, 2202, 2203, 2204, 2205};
      for (int unsigned core = 0; core < 3; core++) begin
        configure_core(core, ALL_LEVELS, core + 1, 0, 3 - core);
        e.apb.credit(core, 20000);
      end
      subscribe_slot(41, 8'b0000_0111);
      subscribe_slot(42, 8'b0000_0111);
      for (int unsigned index = 0; index < 6; index++) begin
        subscribe_slot(300 + index, 8'b0000_0101);
      end

      watch_tready = 1'b1;
      check_rate   = 1'b1;
      start_feeder();
      wait_events(400);

      plan = spread_batch('{X, 2200, X, W}, 16);
      next = spread_batch('{X, W}, 4);
      call_in(map_cmd(1'b1, X, 42, 1), plan, next);
      moved = plan.close_seq;
      wait_records(X, moved, 8'b0000_0111, 2000, "X after its move");
      wait_events(400);

      plan = spread_batch('{W, X, 2201, W}, 16);
      next = spread_batch('{X, W}, 4);
      call_in(map_cmd(1'b1, W, 41, 2), plan, next);
      remapped = plan.close_seq;
      wait_records(W, remapped, 8'b0000_0111, 2000, "W in the old slot");
      wait_records(X, remapped, 8'b0000_0111, 2000, "X after the old slot was remapped");
      wait_events(800);

      stop_feeder();
      watch_tready = 1'b0;
      e.drain();
      check_deliveries(1'b1, 1'b0);
      check_rmap(41);
      check_rmap(42);
      for (int unsigned core = 0; core < 3; core++) begin
        count = 0;
        for (int unsigned index = beat_mark; index < beats.size(); index++) begin
          count += beats[index].dest == core && beat_instr(beats[index]) == X &&
                   beat_seq(beats[index]) > remapped;
        end
        if (count == 0) begin
          fail($sformatf("core %0d: no record of X after slot 41 was remapped", core));
        end
      end
    endtask
  endclass

  // An instrument moves while the batch closing at the boundary touches it
  class test_remap_closing_touch extends test_system;
    localparam int unsigned X = 1200;
    localparam int unsigned ROUNDS = 12;

    function new();
      super.new("remap_closing_touch", 60, 120, 300_000);
    endfunction

    virtual task body();
      system_plan  plan;
      system_plan  next;
      int unsigned slots[3] = '{41, 42, 43};
      int unsigned target;

      tracker_reset();
      load_kernel(0, 2, -1, 3, -2, 1);
      load_kernel(1, 9, 7, 5, 3, 1);
      map_now(X, slots[0], 0);
      for (int unsigned index = 0; index < 6; index++) begin
        map_now(2300 + index, 310 + index, 1);
      end
      pool = '{X, 2300, 2301, 2302, 2303, 2304, 2305, 777};
      for (int unsigned core = 0; core < 4; core++) begin
        configure_core(core, ALL_LEVELS, core, 0, core % 4);
        e.apb.credit(core, 20000);
      end
      foreach (slots[index]) begin
        subscribe_slot(slots[index], 8'b0000_1111);
      end
      for (int unsigned index = 0; index < 6; index++) begin
        subscribe_slot(310 + index, 8'b0000_0011);
      end

      watch_tready = 1'b1;
      check_rate   = 1'b1;
      start_feeder();
      wait_events(200);
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        target = slots[(round + 1) % 3];
        plan   = new(0);
        next   = new(0);
        case (round % 4)
          // X closes the batch and opens the next one
          0: begin
            plan = spread_batch('{2300, X, 2301}, 12);
            plan.events.push_back(random_event(X));
            next.events.push_back(random_event(X));
          end
          // X only at the start, the next batch without it
          1: begin
            plan = spread_batch('{X, 2302, 2303}, 12);
            next = spread_batch('{2304}, 3);
          end
          // X closes the batch, alone in the next one
          2: begin
            plan = spread_batch('{X, X, 2305}, 10);
            plan.events.push_back(random_event(X));
            next.events.push_back(random_event(X));
            next.events.push_back(random_event(X));
          end
          // X touched, an unmapped event closes
          default: begin
            plan = spread_batch('{X, 2300, X}, 10);
            plan.events.push_back(random_event(777));
            next = spread_batch('{2301, X}, 3);
          end
        endcase
        call_in(map_cmd(1'b1, X, target, round % 2), plan, next);
        wait_records(X, plan.close_seq, 8'b0000_1111, 2000, $sformatf("round %0d", round));
        wait_events(150);
      end

      stop_feeder();
      watch_tready = 1'b0;
      e.drain();
      check_deliveries(1'b1, 1'b0);
    endtask
  endclass

  // Sixty-four maps loaded back to back before any traffic
  class test_map_idle extends test_system;
    localparam int unsigned NUM_MAPPED = 64;

    function new();
      super.new("map_idle", 64, 100, 100_000);
    endfunction

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      logic [APB_DATA_W-1:0] first_call;
      logic [APB_DATA_W-1:0] second_call;
      logic                  slverr;
      longint unsigned       seq;
      int unsigned           mark;
      int unsigned           count;

      tracker_reset();
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        map_now(10 + 61 * index, 5 + 7 * index, index % 2);
      end
      load_kernel(0, 1, 2, 3, 4, 5);
      load_kernel(1, -3, 0, 3, 0, -3);
      configure_core(0, ALL_LEVELS, 1, 0, 0);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        subscribe_slot(5 + 7 * index, 8'b0000_0001);
      end
      e.apb.credit(0, 200);

      // The first batch touches every mapped instrument
      mark = beats.size();
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        void'(push_event(random_event(10 + 61 * index), 1'b0, 0));
      end
      for (int unsigned index = 0; index < 8; index++) begin
        seq = push_event(random_event(10 + 61 * (7 * index)), index == 7, 0);
      end
      e.settle();
      expect_beats(mark, NUM_MAPPED, "first batch after 64 maps");
      count = 0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        count += beat_seq(beats[index]) == seq && beat_resync(beats[index]);
      end
      if (count != NUM_MAPPED) begin
        fail($sformatf("first batch: %0d first records with resync and the batch's seq", count));
      end
      read_counter(REG_UNMAPPED, count);
      if (count != 0) begin
        fail($sformatf("UNMAPPED reads %0d after the first batch", count));
      end

      // A call waits for the open batch, and a second one is refused
      void'(push_event(random_event(10), 1'b0, 0));
      e.events.wait_idle();
      first_call  = map_cmd(1'b1, 3000, 400, 1);
      second_call = map_cmd(1'b1, 3001, 401, 0);
      e.apb.write_ok(REG_MAP_CMD, first_call);
      e.apb.read_ok(REG_STATUS, value);
      if (value[1] !== 1'b1) begin
        fail("MAP_BUSY clear while a call waits for the open batch");
      end
      e.apb.write(REG_MAP_CMD, second_call, slverr);
      if (slverr !== 1'b1) begin
        fail("a map call written while one is pending got no PSLVERR");
      end
      e.apb.read_ok(REG_MAP_CMD, value);
      if (value != first_call) begin
        fail($sformatf("MAP_CMD reads 0x%08h after a refused call", value));
      end
      void'(push_event(random_event(3000), 1'b0, 0));
      void'(push_event(random_event(3001), 1'b1, 0));
      apply_call(first_call, e.seq);
      e.apb.wait_map_idle();
      check_rmap(400);
      check_rmap(401);

      // Two calls back to back on an idle stream: the second is either
      // refused with no effect or applied
      first_call  = map_cmd(1'b1, 3002, 402, 0);
      second_call = map_cmd(1'b1, 3003, 403, 1);
      e.settle();
      e.apb.write_ok(REG_MAP_CMD, first_call);
      apply_call(first_call, e.seq);
      e.apb.write(REG_MAP_CMD, second_call, slverr);
      if (slverr === 1'b0) begin
        apply_call(second_call, e.seq);
      end
      e.apb.read_ok(REG_MAP_CMD, value);
      if (value != (slverr ? first_call : second_call)) begin
        fail($sformatf("MAP_CMD reads 0x%08h after back-to-back calls (PSLVERR %0b)", value, slverr));
      end
      e.apb.wait_map_idle();
      $display("map_idle: a second call right after the first got PSLVERR %0b", slverr);
      subscribe_slot(400, 8'b0000_0001);
      subscribe_slot(402, 8'b0000_0001);
      subscribe_slot(403, 8'b0000_0001);
      void'(push_event(random_event(3000), 1'b0, 0));
      void'(push_event(random_event(3002), 1'b0, 0));
      void'(push_event(random_event(3003), 1'b1, 0));
      check_rmap(402);
      check_rmap(403);

      e.drain();
      check_deliveries(1'b1, 1'b1);
    endtask
  endclass

  // Remaps that meet a full queue of a core without credit
  class test_remap_full_queue extends test_system;
    localparam int unsigned SLOT = 41;
    localparam int unsigned CORE = 3;
    localparam int unsigned FILLER = 1500;
    localparam int unsigned APPLY_CYCLES = 200;

    function new();
      super.new("remap_full_queue", 60, 120, 200_000);
    endfunction

    function automatic int unsigned other_instr(input int unsigned slot);
      return 1400 + slot - 200;
    endfunction

    // One batch over the given slots of core 3, in order
    function automatic longint unsigned touch_slots(
      input int unsigned first,
      input int unsigned count
    );
      longint unsigned seq;

      for (int unsigned index = 0; index < count; index++) begin
        seq = push_event(random_event(other_instr(first + index)), index == count - 1, 0);
      end
      return seq;
    endfunction

    task automatic check_drops(
      input int unsigned expected,
      input string       what
    );
      int unsigned value;

      read_counter(core_reg(CORE, CORE_DROPS), value);
      if (value != expected) begin
        fail($sformatf("%s: DROPS of core %0d reads %0d, expected %0d", what, CORE, value, expected));
      end
    endtask

    // Beats to core 3 since mark: how many, and the new instrument's with resync
    task automatic check_core_beats(
      input int unsigned     mark,
      input int unsigned     expected,
      input int unsigned     instr,
      input longint unsigned boundary,
      input string           what
    );
      int unsigned count;
      int unsigned found;

      count = 0;
      found = 0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (beats[index].dest != CORE) begin
          continue;
        end
        count++;
        if (beat_instr(beats[index]) == instr && beat_seq(beats[index]) > boundary) begin
          found++;
          if (!beat_resync(beats[index]) || beat_mask(beats[index]) != ALL_LEVELS) begin
            fail($sformatf("%s: record of instrument %0d has mask 0x%08h resync %0b", what, instr,
                           beat_mask(beats[index]), beat_resync(beats[index])));
          end
        end
      end
      if (count != expected || found != 1) begin
        fail($sformatf("%s: %0d beats to core %0d (expected %0d), %0d of them for instrument %0d",
                       what, count, CORE, expected, found, instr));
      end
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      system_plan            plan;
      system_plan            next;
      system_plan            more;
      longint unsigned       closing;
      longint unsigned       following;
      int unsigned           mark;
      int unsigned           b_first;
      int unsigned           b_second;

      b_first  = 1302;
      b_second = 1303;
      tracker_reset();
      load_kernel(0, 1, 2, -3, 4, -5);
      load_kernel(1, 6, -7, 8, -9, 10);
      load_kernel(2, -11, 12, 13, -14, 15);
      map_now(1301, SLOT, 0);
      map_now(FILLER, 300, 0);
      for (int unsigned slot = 200; slot < 274; slot++) begin
        map_now(other_instr(slot), slot, slot % 3);
        subscribe_slot(slot, 8'b0000_1000);
      end
      configure_core(CORE, ALL_LEVELS, 1, 0, 2);
      configure_core(5, ALL_LEVELS, 3, 0, 0);
      configure_core(0, ALL_LEVELS, 0, 0, 0);
      subscribe_slot(SLOT, 8'b0010_1000);
      subscribe_slot(300, 8'b0000_0001);
      e.apb.credit(5, 1000);
      e.apb.credit(0, 1000);

      // Staged slot 200 and a full queue of slots 201 to 232
      void'(touch_slots(200, 33));
      e.events.wait_idle();
      e.cycles(APPLY_CYCLES);
      check_drops(0, "full queue");

      // The call applies at the filler batch's close and B's one-event batch
      // follows in the next cycle, pushing into the full queue
      mark = beats.size();
      plan = new(0);
      for (int unsigned index = 0; index < 16; index++) begin
        plan.events.push_back(random_event(FILLER));
      end
      next = new(0);
      next.events.push_back(random_event(b_first));
      call_in(map_cmd(1'b1, b_first, SLOT, 1), plan, next);
      e.events.wait_idle();
      closing_cycle(plan.close_number, closing);
      closing_cycle(next.close_number, following);
      if (following != closing + 1) begin
        fail($sformatf("B's batch came %0d cycles after the closing event", following - closing));
      end
      e.cycles(APPLY_CYCLES);
      check_drops(1, "push into a full queue");
      e.apb.credit(CORE, 33);
      e.settle();
      e.cycles(APPLY_CYCLES);
      check_core_beats(mark, 33, b_first, plan.close_seq, "full queue at the remap");

      // The queue holds slot 41 and 30 other slots behind the staged slot 233
      mark = beats.size();
      plan = new(0);
      for (int unsigned index = 0; index < 32; index++) begin
        if (index == 1) begin
          plan.events.push_back(random_event(b_first));
        end else begin
          plan.events.push_back(random_event(other_instr(233 + (index == 0 ? 0 : index - 1))));
        end
      end
      push_plan(plan);
      e.events.wait_idle();
      e.cycles(APPLY_CYCLES);
      check_drops(1, "queue with slot 41");

      // B's first job, then ten more slots, of which nine push out the
      // oldest queued records
      plan = new(0);
      for (int unsigned index = 0; index < 16; index++) begin
        plan.events.push_back(random_event(FILLER));
      end
      next = new(0);
      next.events.push_back(random_event(b_second));
      call_in(map_cmd(1'b1, b_second, SLOT, 2), plan, next);
      e.events.wait_idle();
      e.cycles(APPLY_CYCLES);
      void'(touch_slots(264, 10));
      e.events.wait_idle();
      e.cycles(APPLY_CYCLES);
      check_drops(10, "pushes after the remap");
      e.apb.credit(CORE, 64);
      e.settle();
      e.cycles(APPLY_CYCLES);
      check_core_beats(mark, 33, b_second, plan.close_seq, "queue holding the remapped slot");

      e.drain();
      check_deliveries(1'b1, 1'b0);
      e.apb.read_ok(core_reg(CORE, CORE_CREDIT), value);
    endtask
  endclass

  // One event per cycle for 100,000 events within the rate bound
  class test_throughput extends test_system;
    localparam int unsigned NUM_EVENTS = 100_000;
    localparam int unsigned NUM_HOT = 240;
    localparam int unsigned WIDE_EVERY = 25_000;
    localparam int unsigned ALTERNATE_EVERY = 20_000;

    int unsigned hot[$];
    int unsigned cold[$];
    int unsigned free_slots[$];
    longint unsigned next_wide;
    longint unsigned next_alternate;
    int unsigned wide_runs;
    int unsigned alternate_runs;
    bit traffic_done;

    function new();
      super.new("throughput", 10_000, 20_000, 2_000_000);
    endfunction

    // 64 slots early in a batch that closes late, then two batches of 64
    // slots at once. Events without touches before and after keep every
    // window within the bound.
    function automatic void wide_pattern();
      int unsigned chosen[$];
      int unsigned candidate;

      while (rate_count != 0) begin
        push_idle_batch($urandom_range(8, 1));
      end
      for (int unsigned part = 0; part < 3; part++) begin
        chosen.delete();
        while (chosen.size() < BATCH_SLOTS) begin
          candidate = hot[$urandom_range(hot.size() - 1, 0)];
          if (slot_of[candidate] != NONE && !(candidate inside {chosen})) begin
            chosen.push_back(candidate);
          end
        end
        foreach (chosen[index]) begin
          void'(push_event(random_event(chosen[index]), part != 0 && index == BATCH_SLOTS - 1, 0));
        end
        if (part == 0) begin
          for (int unsigned index = 0; index < 192; index++) begin
            void'(push_event(random_event(chosen[$urandom_range(BATCH_SLOTS - 1, 0)]), index == 191,
                             0));
          end
        end
      end
      while (rate_count != 0) begin
        push_idle_batch($urandom_range(8, 1));
      end
      wide_runs++;
    endfunction

    // One-event batches, mapped and unmapped in turn, at the bound
    function automatic void alternate_pattern();
      int unsigned instr;

      for (int unsigned index = 0; index < 400; index++) begin
        instr = index % 2 == 0 ? hot[$urandom_range(hot.size() - 1, 0)] :
                cold[$urandom_range(cold.size() - 1, 0)];
        void'(push_event(random_event(govern(instr)), 1'b1, 0));
      end
      alternate_runs++;
    endfunction

    virtual function void background();
      int unsigned length;
      int unsigned distinct;
      int unsigned chosen[$];
      int unsigned instr;

      if (pushed >= next_wide) begin
        wide_pattern();
        next_wide += WIDE_EVERY;
        return;
      end
      if (pushed >= next_alternate) begin
        alternate_pattern();
        next_alternate += ALTERNATE_EVERY;
        return;
      end

      // Unmapped events only
      if ($urandom_range(99, 0) < 6) begin
        length = $urandom_range(6, 1);
        for (int unsigned index = 0; index < length; index++) begin
          void'(push_event(random_event(cold[$urandom_range(cold.size() - 1, 0)]),
                           index == length - 1, 0));
        end
        return;
      end

      length   = $urandom_range(1, 0) != 0 ? $urandom_range(8, 1) : $urandom_range(40, 9);
      distinct = $urandom_range(length / 3 + 1, 1);
      for (int unsigned index = 0; index < distinct; index++) begin
        chosen.push_back(hot[$urandom_range(hot.size() - 1, 0)]);
      end
      for (int unsigned index = 0; index < length; index++) begin
        if ($urandom_range(99, 0) < 8 || (index == length - 1 && $urandom_range(9, 0) == 0)) begin
          instr = cold[$urandom_range(cold.size() - 1, 0)];
        end else begin
          instr = govern(chosen[$urandom_range(chosen.size() - 1, 0)]);
        end
        void'(push_event(random_event(instr), index == length - 1, 0));
      end
    endfunction

    task automatic credit_loop();
      int unsigned core;

      core = 0;
      while (!traffic_done) begin
        e.cycles(24);
        e.apb.credit(core, 48);
        core = (core + 1) % NUM_CORES;
      end
    endtask

    task automatic remap_under_traffic(
      input logic [APB_DATA_W-1:0] call,
      input int unsigned           instrs[$]
    );
      system_plan plan;

      plan = spread_batch(instrs, 24);
      call_in(call, plan, null);
      $display("throughput: call 0x%08h applied at seq 0x%0h", call, plan.close_seq);
    endtask

    virtual task body();
      int unsigned slot;
      int unsigned used[int unsigned];
      int unsigned replaced;
      int unsigned moved;
      int unsigned dropped;
      int unsigned value;

      tracker_reset();
      for (int unsigned kset = 0; kset < NUM_KSETS; kset++) begin
        random_kernel(kset);
      end
      for (int unsigned index = 0; index < NUM_HOT; index++) begin
        slot = (7 * index + 3) % NUM_SLOTS;
        used[slot] = 1;
        hot.push_back(17 * index + 5);
        map_now(17 * index + 5, slot, index % NUM_KSETS);
      end
      // Never mapped, and apart from the hot numbers 17 n + 5
      for (int unsigned index = 0; index < 16; index++) begin
        cold.push_back(3001 + 17 * index);
      end
      for (slot = 0; slot < NUM_SLOTS && free_slots.size() < 4; slot++) begin
        if (!used.exists(slot)) begin
          free_slots.push_back(slot);
        end
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, core < 4 ? ALL_LEVELS : MASK_W'($urandom) | 32'h0001_0001, core % 5,
                       core == 6 ? 1 << 20 : 0, core % 4);
        e.apb.credit(core, 256);
      end
      foreach (hot[index]) begin
        slot = slot_of[hot[index]];
        subscribe_slot(slot, NUM_CORES'(1 << (index % NUM_CORES)) |
                       ($urandom_range(9, 0) < 4 ? NUM_CORES'(1 << $urandom_range(7, 0)) : '0));
      end
      foreach (free_slots[index]) begin
        subscribe_slot(free_slots[index], 8'b0000_1111);
      end

      next_wide      = 12_000;
      next_alternate = 5_000;
      watch_tready   = 1'b1;
      check_rate     = 1'b1;
      measuring      = 1'b1;
      traffic_done   = 1'b0;
      fork
        port_monitor();
        credit_loop();
      join_none
      start_feeder();

      // Remaps while the stream runs
      replaced = hot[5];
      moved    = hot[9];
      dropped  = hot[12];
      wait_events(15_000);
      remap_under_traffic(map_cmd(1'b1, 3500, slot_of[replaced], 3), '{replaced, 3500, hot[1]});
      hot.push_back(3500);
      wait_events(20_000);
      remap_under_traffic(map_cmd(1'b1, moved, free_slots[0], 1), '{moved, hot[2], moved});
      wait_events(20_000);
      remap_under_traffic(map_cmd(1'b0, dropped, 0, 0), '{dropped, hot[3]});
      wait_events(20_000);
      remap_under_traffic(map_cmd(1'b1, dropped, free_slots[1], 2), '{dropped, hot[4]});

      while (pushed < NUM_EVENTS) begin
        e.cycles(100);
      end
      stop_feeder();
      e.cycles(2);
      measuring    = 1'b0;
      watch_tready = 1'b0;
      traffic_done = 1'b1;

      $display("THROUGHPUT events=%0d cycles=%0d stalls=%0d", run_events,
               last_accept - first_accept + 1, stall_cycles);
      $display("throughput: %0d wide patterns, %0d alternating runs, most slots in a window %0d of %0d",
               wide_runs, alternate_runs, rate_peak, RATE_TOUCHES);
      if (run_events < NUM_EVENTS || stall_cycles != 0 ||
          last_accept - first_accept + 1 != run_events) begin
        fail($sformatf("throughput: %0d events in %0d cycles with %0d stalls", run_events,
                       last_accept - first_accept + 1, stall_cycles));
      end
      if (wide_runs == 0 || alternate_runs == 0) begin
        fail("throughput: a stream pattern never ran");
      end

      e.drain();
      check_deliveries(1'b1, 1'b0);
      read_counter(REG_ERROR, value);
    endtask
  endclass

  // Every event on a new slot in one-event batches, past the bound
  class test_overload extends test_system;
    localparam int unsigned NUM_MAPPED = 300;
    localparam int unsigned NUM_EVENTS = 4000;

    function new();
      super.new("overload", 1000, 2000, 400_000);
    endfunction

    virtual task body();
      tracker_reset();
      load_kernel(0, 7, -5, 3, -2, 1);
      load_kernel(1, -1, 4, -9, 16, -25);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        map_now(400 + index, index, index % 2);
      end
      configure_core(0, ALL_LEVELS, 0, 0, 3);
      configure_core(1, ALL_LEVELS, 2, 0, 0);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        subscribe_slot(index, index % 3 == 0 ? 8'b0000_0011 : 8'b0000_0001);
      end
      e.apb.credit(0, 8000);
      e.apb.credit(1, 8000);

      measuring = 1'b1;
      fork
        port_monitor();
      join_none
      for (int unsigned index = 0; index < NUM_EVENTS; index++) begin
        void'(push_event(random_event(400 + index % NUM_MAPPED), 1'b1, 0));
      end
      e.events.wait_idle();
      e.cycles(2);
      measuring = 1'b0;
      $display("overload: %0d events in %0d cycles, %0d stall cycles", run_events,
               last_accept - first_accept + 1, stall_cycles);
      if (stall_cycles == 0) begin
        fail("overload: o_s_tready never fell with one new slot per event");
      end
      if (run_events != NUM_EVENTS) begin
        fail($sformatf("overload: %0d of %0d events accepted", run_events, NUM_EVENTS));
      end

      e.drain();
      if (job_count != NUM_EVENTS) begin
        fail($sformatf("overload: %0d jobs for %0d one-event batches", job_count, NUM_EVENTS));
      end
      check_deliveries(1'b1, 1'b1);
    endtask
  endclass

  // Reset with every queue full in the middle of a batch
  class test_reset_full extends test_system;
    localparam int unsigned NUM_MAPPED = 70;
    localparam int unsigned NUM_SHARED = 40;
    localparam int unsigned FIRST_INSTR = 600;

    function new(input string name = "reset_full");
      super.new(name, 100, 200, 200_000);
    endfunction

    task automatic setup();
      load_kernel(0, 3, -2, 5, -7, 11);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        map_now(FIRST_INSTR + index, index, 0);
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, ALL_LEVELS, core % 5, 0, core % 4);
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED; slot++) begin
        subscribe_slot(slot, slot < NUM_SHARED ? 8'hFF : 8'h01);
      end
    endtask

    function automatic void touch_range(
      input int unsigned first,
      input int unsigned count
    );
      for (int unsigned index = 0; index < count; index++) begin
        void'(push_event(random_event(FIRST_INSTR + first + index), index == count - 1, 0));
      end
    endfunction

    // Forty slots for every core without credit: staged, 32 queued, 7 dropped
    task automatic fill_queues();
      int unsigned count;

      touch_range(0, NUM_SHARED);
      for (int unsigned index = 0; index < 10; index++) begin
        void'(push_event(random_event(FIRST_INSTR + 3 * index), 1'b0, 0));
      end
      void'(push_event(random_event(IDLE_INSTR), 1'b1, 0));
      touch_range(0, 66);
      e.events.wait_idle();
      e.cycles(400);
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        read_counter(core_reg(core, CORE_DROPS), count);
        if (count < NUM_SHARED - RING_DEPTH - 1) begin
          fail($sformatf("core %0d: DROPS reads %0d with a full queue", core, count));
        end
      end
    endtask

    // Reset with the stream open, and an event that waits on the port from
    // inside the reset through the sweep. Returns the beat count at release.
    task automatic reset_and_sweep(output int unsigned mark);
      logic [APB_ADDR_W-1:0] zero_regs[$];
      logic [APB_DATA_W-1:0] value;
      logic                  slverr;
      system_event_t         held;
      longint unsigned       accept_cycle;

      e.events.flush();
      e.ctl_vif.rst_n <= 1'b0;
      e.cycles(2);

      tracker_reset();
      held = random_event(FIRST_INSTR + 5);
      void'(push_event(held, 1'b1, 0));
      e.cycles(6);
      e.ctl_vif.rst_n <= 1'b1;
      mark = beats.size();

      // First cycle out of reset
      e.apb.read_ok(REG_STATUS, value);
      if (value[1:0] !== 2'b11) begin
        fail($sformatf("STATUS reads 0x%08h in the first cycle after reset", value));
      end
      e.apb.read_ok(REG_ID, value);
      if (value !== ID_VALUE) begin
        fail($sformatf("ID reads 0x%08h after reset", value));
      end
      zero_regs = '{REG_ERROR, REG_UNMAPPED, REG_SPLITS, REG_MAP_CMD, REG_KW01, REG_KW23, REG_KW4,
                    REG_KCMD, kset_reg(0, 0), kset_reg(0, 4), kset_reg(0, 8)};
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        zero_regs.push_back(core_reg(core, CORE_INTEREST));
        zero_regs.push_back(core_reg(core, CORE_CFG));
        zero_regs.push_back(core_reg(core, CORE_THRESHOLD));
        zero_regs.push_back(core_reg(core, CORE_CREDIT));
        zero_regs.push_back(core_reg(core, CORE_DROPS));
        zero_regs.push_back(core_reg(core, CORE_CONFLATIONS));
      end
      foreach (zero_regs[index]) begin
        e.apb.read_ok(zero_regs[index], value);
        if (value !== '0) begin
          fail($sformatf("0x%04h reads 0x%08h after reset", zero_regs[index], value));
        end
      end
      e.apb.write(REG_MAP_CMD, map_cmd(1'b1, FIRST_INSTR, 0, 0), slverr);
      if (slverr !== 1'b1) begin
        fail("a map call during the sweep got no PSLVERR");
      end
      e.apb.read_ok(REG_STATUS, value);
      if (value[0] !== 1'b1) begin
        fail($sformatf("STATUS reads 0x%08h during the sweep", value));
      end

      // SUB and RMAP wait for the sweep and read as after reset
      e.apb.read_ok(sub_reg(0), value);
      if (value !== '0) begin
        fail($sformatf("SUB of slot 0 reads 0x%08h after reset", value));
      end
      e.apb.read_ok(rmap_reg(0), value);
      if (value[31] !== 1'b0) begin
        fail($sformatf("RMAP of slot 0 reads 0x%08h after reset", value));
      end
      while (!accepted(0)) begin
        e.cycles(1);
      end
      accept_cycle = cycle_count;
      if (accept_cycle < release_cycle + SWEEP_CYCLES - 2) begin
        fail($sformatf("the waiting event was accepted %0d cycles after reset",
                       accept_cycle - release_cycle));
      end
      e.apb.read_ok(REG_MAP_CMD, value);
      if (value !== '0) begin
        fail($sformatf("MAP_CMD reads 0x%08h after a refused call", value));
      end
    endtask

    // Nothing from before the reset, even with maps, subscriptions and credit back
    task automatic fresh_traffic(
      input int unsigned     mark,
      input longint unsigned last_before
    );
      setup();
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        e.apb.credit(core, 100);
      end
      e.cycles(300);
      if (beats.size() != mark) begin
        fail($sformatf("%0d beats after the reset before any new event", beats.size() - mark));
      end

      touch_range(0, NUM_SHARED);
      touch_range(20, 50);
      e.drain();
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (beat_seq(beats[index]) <= last_before) begin
          fail($sformatf("beat to core %0d for instrument %0d seq 0x%0h is from before the reset",
                         beats[index].dest, beat_instr(beats[index]), beat_seq(beats[index])));
        end
      end
      check_deliveries(1'b1, 1'b1);
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      longint unsigned       last_before;
      int unsigned           mark;

      tracker_reset();
      setup();
      fill_queues();

      // Credit overflow on core 7 and a little credit for core 6. Core 7
      // starts taking grants at once, so the second write is large too.
      e.apb.credit(7, 16'hFFFF);
      e.apb.credit(7, 16'hFFFF);
      e.apb.read_ok(REG_ERROR, value);
      if (value != 32'h0000_0080) begin
        fail($sformatf("ERROR reads 0x%08h after core 7's credit overflowed", value));
      end
      e.apb.credit(6, 5);

      // Reset in the middle of a long batch, with records leaving
      for (int unsigned index = 0; index < 300; index++) begin
        void'(push_event(random_event(FIRST_INSTR + $urandom_range(NUM_MAPPED - 1, 0)),
                         index == 299, 0));
      end
      last_before = e.seq;
      wait_events(80);
      reset_and_sweep(mark);
      fresh_traffic(mark, last_before);
    endtask
  endclass

  // Reset in an open batch while all eight queues are full. No core ever
  // gets credit before the reset, so no queue drains.
  class test_reset_rings_full extends test_reset_full;
    localparam int unsigned OPEN_EVENTS = 200;
    localparam int unsigned OPEN_ACCEPTED = 60;

    function new();
      super.new("reset_rings_full");
    endfunction

    virtual task body();
      longint unsigned last_before;
      int unsigned     mark;
      int unsigned     pending;
      int unsigned     count;

      tracker_reset();
      setup();
      fill_queues();

      // Long batch on the shared slots, which makes no job while it is open
      for (int unsigned index = 0; index < OPEN_EVENTS; index++) begin
        void'(push_event(random_event(FIRST_INSTR + $urandom_range(NUM_SHARED - 1, 0)),
                         index == OPEN_EVENTS - 1, 0));
      end
      last_before = e.seq;
      wait_events(OPEN_ACCEPTED);

      // Every queue must still be full when the reset comes
      if (beats.size() != 0) begin
        fail($sformatf("%0d beats before the reset without credit", beats.size()));
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        pending = tio_model_pending(core);
        if (pending < RING_DEPTH + 1) begin
          fail($sformatf("core %0d holds %0d records at the reset, a full queue holds %0d", core,
                         pending, RING_DEPTH + 1));
        end
      end
      reset_and_sweep(mark);

      // Counters start from zero once the sweep is over
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        read_counter(core_reg(core, CORE_DROPS), count);
        if (count != 0) begin
          fail($sformatf("core %0d: DROPS reads %0d after the sweep", core, count));
        end
        read_counter(core_reg(core, CORE_CONFLATIONS), count);
        if (count != 0) begin
          fail($sformatf("core %0d: CONFLATIONS reads %0d after the sweep", core, count));
        end
      end

      fresh_traffic(mark, last_before);
    endtask
  endclass

  // Kernel-set writes while events flow, and saturation both ways
  class test_kcmd_traffic extends test_system;
    localparam int unsigned HIGH_BID = 1700;
    localparam int unsigned HIGH_ASK = 1701;
    localparam int unsigned EXTREME_SET = 6;
    localparam int unsigned MIXED_SET = 2;
    localparam int unsigned NUM_WRITES = 40;

    bit traffic_done;
    int unsigned writes;

    function new();
      super.new("kcmd_traffic", 200, 400, 400_000);
    endfunction

    // The extreme books change only below the kernel's nine levels
    virtual function void background();
      int unsigned   length;
      system_event_t item;

      length = $urandom_range(6, 1);
      for (int unsigned index = 0; index < length; index++) begin
        item = random_event(govern(pool[$urandom_range(pool.size() - 1, 0)]));
        if (item.instr == HIGH_BID || item.instr == HIGH_ASK) begin
          item.level = $urandom_range(NUM_LEVELS - 1, KERNEL_LEVELS);
        end
        void'(push_event(item, index == length - 1, 0));
      end
    endfunction

    task automatic set_extreme(input bit positive);
      if (positive) begin
        load_kernel(EXTREME_SET, 2047, 2047, 2047, 2047, 2047);
      end else begin
        load_kernel(EXTREME_SET, -2048, -2048, -2048, -2048, -2048);
      end
    endtask

    task automatic kernel_loop();
      bit positive;
      bit first_weights;

      positive      = 1'b0;
      first_weights = 1'b0;
      while (!traffic_done && writes < NUM_WRITES) begin
        e.cycles($urandom_range(150, 30));
        // Staged weights alone change no set
        if ($urandom_range(3, 0) == 0) begin
          e.apb.write_ok(REG_KW01, weight_pair(int'($urandom_range(4095, 0)) - 2048, 5));
          e.cycles($urandom_range(20, 1));
        end
        if (writes % 2 == 0) begin
          set_extreme(positive);
          positive = !positive;
        end else if (first_weights) begin
          load_kernel(MIXED_SET, 3, -7, 11, -13, 17);
          first_weights = 1'b0;
        end else begin
          load_kernel(MIXED_SET, -19, 23, -29, 31, -37);
          first_weights = 1'b1;
        end
        writes++;
      end
    endtask

    // Sends one event on an extreme book with the set at one sign and checks
    // every core's beat
    task automatic check_saturation(
      input int unsigned instr,
      input bit          positive
    );
      int unsigned     mark;
      longint unsigned seq;
      int              expected;
      system_event_t   item;

      set_extreme(positive);
      mark = beats.size();
      item = random_event(instr);
      item.level = NUM_LEVELS - 1;
      seq = push_event(item, 1'b1, 0);
      e.settle();
      expect_beats(mark, 5, $sformatf("saturation of instrument %0d", instr));
      expected = (instr == HIGH_BID) == positive ? 32'h7FFF_FFFF : 32'h8000_0000;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        if (beat_seq(beats[index]) != seq || beat_d(index) != expected) begin
          fail($sformatf("instrument %0d, weights %s: core %0d got d = %0d seq 0x%0h, expected %0d",
                         instr, positive ? "+2047" : "-2048", beats[index].dest, beat_d(index),
                         beat_seq(beats[index]), expected));
        end
      end
    endtask

    virtual task body();
      int unsigned count[2][2];
      int          value;
      int unsigned side;

      tracker_reset();
      load_kernel(0, 1, 2, 3, 4, 5);
      load_kernel(MIXED_SET, 3, -7, 11, -13, 17);
      set_extreme(1'b1);
      map_now(HIGH_BID, 60, EXTREME_SET);
      map_now(HIGH_ASK, 61, EXTREME_SET);
      for (int unsigned index = 0; index < 6; index++) begin
        map_now(1710 + index, 62 + index, MIXED_SET);
      end
      for (int unsigned index = 0; index < 4; index++) begin
        map_now(1720 + index, 70 + index, 0);
      end
      for (int unsigned core = 0; core < 5; core++) begin
        configure_core(core, ALL_LEVELS, core, 0, core % 4);
        e.apb.credit(core, 20000);
      end
      for (int unsigned slot = 60; slot < 74; slot++) begin
        if (slot < 68 || slot >= 70) begin
          subscribe_slot(slot, 8'b0001_1111);
        end
      end

      // Maximum lots on one side and none on the other
      for (int unsigned level = 0; level < KERNEL_LEVELS; level++) begin
        void'(push_event(make_event(OP_UPDATE, SIDE_BID, level, QTY_MAX, HIGH_BID), 1'b0, 0));
        void'(push_event(make_event(OP_UPDATE, SIDE_ASK, level, QTY_MAX, HIGH_ASK),
                         level == KERNEL_LEVELS - 1, 0));
      end
      e.settle();
      check_saturation(HIGH_BID, 1'b1);
      check_saturation(HIGH_ASK, 1'b1);

      pool = '{HIGH_BID, HIGH_ASK, 1710, 1711, 1712, 1713, 1714, 1715, 1720, 1721, 1722, 1723};
      watch_tready = 1'b1;
      check_rate   = 1'b1;
      traffic_done = 1'b0;
      start_feeder();
      kernel_loop();
      wait_events(500);
      traffic_done = 1'b1;
      stop_feeder();
      watch_tready = 1'b0;
      e.settle();

      // Every beat of an extreme book is saturated, with both signs seen
      count = '{'{0, 0}, '{0, 0}};
      for (int unsigned index = beat_mark; index < beats.size(); index++) begin
        if (beat_instr(beats[index]) != HIGH_BID && beat_instr(beats[index]) != HIGH_ASK) begin
          continue;
        end
        side  = beat_instr(beats[index]) == HIGH_ASK;
        value = beat_d(index);
        if (value == 32'h7FFF_FFFF) begin
          count[side][0]++;
        end else if (value == 32'h8000_0000) begin
          count[side][1]++;
        end else begin
          fail($sformatf("instrument %0d core %0d seq 0x%0h: d = %0d is not saturated",
                         beat_instr(beats[index]), beats[index].dest, beat_seq(beats[index]), value));
        end
      end
      $display("kcmd_traffic: %0d set loads, high bid +%0d/-%0d, high ask +%0d/-%0d saturated beats",
               writes, count[0][0], count[0][1], count[1][0], count[1][1]);
      if (count[0][0] == 0 || count[0][1] == 0 || count[1][0] == 0 || count[1][1] == 0) begin
        fail("kcmd_traffic: saturation in one direction never seen under traffic");
      end

      check_saturation(HIGH_BID, 1'b0);
      check_saturation(HIGH_ASK, 1'b0);
      check_saturation(HIGH_BID, 1'b1);
      e.drain();
      check_deliveries(1'b0, 1'b1);
    endtask
  endclass

  // Random traffic on eight cores with remaps, gaps and back-pressure
  class test_random_system extends test_system;
    localparam int unsigned NUM_MAPPED = 48;
    localparam int unsigned NUM_EVENTS = 15_000;
    localparam int unsigned REMAP_EVERY = 1500;

    bit traffic_done;

    function new();
      super.new("random_system", 300, 600, 1_000_000);
    endfunction

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(60, 10));
        e.apb.credit($urandom_range(NUM_CORES - 1, 0), $urandom_range(24, 1));
      end
    endtask

    // A random row of the remap table
    function automatic logic [APB_DATA_W-1:0] random_call(output int unsigned instrs[$]);
      int unsigned instr;
      int unsigned slot;

      instr = pool[$urandom_range(pool.size() - 1, 0)];
      slot  = $urandom_range(NUM_MAPPED + 7, 0);
      instrs = '{instr, pool[$urandom_range(pool.size() - 1, 0)], instr};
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

    virtual task body();
      logic [APB_DATA_W-1:0] call;
      int unsigned           instrs[$];
      int unsigned           instr;
      int unsigned           calls;

      tracker_reset();
      for (int unsigned kset = 0; kset < 4; kset++) begin
        random_kernel(kset);
      end
      for (int unsigned index = 0; index < NUM_MAPPED + 8; index++) begin
        instr = (113 * index + 29) % (NUM_INSTR - 1);
        pool.push_back(instr);
        if (index < NUM_MAPPED) begin
          map_now(instr, index, index % 4);
        end
      end
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        configure_core(core, $urandom_range(1, 0) ? ALL_LEVELS : MASK_W'($urandom) | 32'h8000_0001,
                       $urandom_range(4, 0), $urandom_range(3, 0) == 0 ? $urandom_range(1 << 22, 1) : 0,
                       $urandom_range(3, 0));
        e.apb.credit(core, 32);
      end
      for (int unsigned slot = 0; slot < NUM_MAPPED + 8; slot++) begin
        subscribe_slot(slot, NUM_CORES'($urandom) & NUM_CORES'($urandom) |
                       NUM_CORES'(1 << (slot % NUM_CORES)));
      end

      feed_gap             = -1;
      feed_junk            = 1'b1;
      batch_max            = 16;
      e.events.gap_percent = 20;
      e.events.gap_max     = 4;
      e.sink.ready_percent = $urandom_range(100, 60);
      check_rate           = 1'b1;
      traffic_done         = 1'b0;
      fork
        credit_loop();
      join_none
      start_feeder();
      calls = 0;
      while (pushed < NUM_EVENTS) begin
        wait_events(REMAP_EVERY);
        call = random_call(instrs);
        call_in(call, spread_batch(instrs, 16), null);
        calls++;
      end
      stop_feeder();
      traffic_done = 1'b1;
      e.sink.ready_percent = 100;
      e.drain();
      check_deliveries(1'b1, 1'b0);
      $display("random_system: %0d map calls under traffic", calls);
    endtask
  endclass

  // Map calls made at an idle stream while the drain still works through a
  // 64-slot batch, so that their markers queue behind its jobs and reach the
  // queues in a burst
  class test_remap_burst extends test_system;
    localparam int unsigned NUM_MAPPED = 64;
    localparam int unsigned NUM_CALLS = 12;

    function new();
      super.new("remap_burst", NUM_MAPPED + NUM_CALLS, 100, 200_000);
    endfunction

    virtual task body();
      longint unsigned seq;
      int unsigned     mark;
      int unsigned     count;

      tracker_reset();
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        map_now(10 + 61 * index, 3 + 6 * index, 0);
      end
      load_kernel(0, 1, 2, 3, 4, 5);
      configure_core(0, ALL_LEVELS, 1, 0, 0);
      configure_core(1, ALL_LEVELS, 2, 0, 1);
      for (int unsigned index = 0; index < NUM_MAPPED + NUM_CALLS; index++) begin
        subscribe_slot(3 + 6 * index, 8'b0000_0011);
      end
      e.apb.credit(0, 500);
      e.apb.credit(1, 500);

      // One batch over every mapped slot, then calls while its jobs drain
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        void'(push_event(random_event(10 + 61 * index), index == NUM_MAPPED - 1, 0));
      end
      e.events.wait_idle();
      for (int unsigned index = 0; index < NUM_CALLS; index++) begin
        map_now(2000 + index, 3 + 6 * (NUM_MAPPED + index), 0);
      end

      // Every newly mapped instrument's first record carries resync
      mark = beats.size();
      for (int unsigned index = 0; index < NUM_CALLS; index++) begin
        seq = push_event(random_event(2000 + index), index == NUM_CALLS - 1, 0);
      end
      e.settle();
      count = 0;
      for (int unsigned index = mark; index < beats.size(); index++) begin
        count += beat_instr(beats[index]) >= 2000 && beat_seq(beats[index]) == seq &&
            beat_resync(beats[index]);
      end
      if (count != 2 * NUM_CALLS) begin
        fail($sformatf("remap_burst: %0d first records with resync, expected %0d", count,
                       2 * NUM_CALLS));
      end
    endtask
  endclass
