// Register accesses and map calls that meet traffic

  // INTEREST, CFG and THRESHOLD of every core rewritten while jobs run. The
  // model takes the matching rule with every value that a register held while
  // the job was in flight, which is from the cycle before its batch closed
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
