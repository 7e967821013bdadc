// Waits of the queue manager under full-rate job streams

  // Two-event batches on one instrument at full rate give a job every two
  // cycles on one slot. The slot waits at the head of core 0's queue behind a
  // staged record while the core has no credit, and the credit arrives once
  // the stream has reached the queues. The core must then get a beat at least
  // every BEAT_SPACING cycles while the stream lasts.
  class test_head_stream extends cores_test;
    localparam int unsigned STREAM_INSTR = 1500;
    localparam int unsigned STREAM_SLOT = 40;
    localparam int unsigned STAGED_INSTR = 1501;
    localparam int unsigned STAGED_SLOT = 41;
    localparam int unsigned STREAM_BATCHES = 400;
    localparam int unsigned STREAM_LEAD = 64;
    // A pending record is staged within a few cycles, and its beat leaves two
    // cycles after the grant, so the latency target is a loose bound here
    localparam int unsigned BEAT_SPACING = LATENCY_TARGET;

    function new();
      super.new("head_stream", 200, 400, 200_000);
    endfunction

    virtual task body();
      longint unsigned start;
      longint unsigned finish;
      longint unsigned last;
      int unsigned     widest;
      int unsigned     found[$];
      int unsigned     mark;

      e.apb.kernel(0, 1, -2, 3, -4, 5);
      e.apb.map(STREAM_INSTR, STREAM_SLOT, 0);
      e.apb.map(STAGED_INSTR, STAGED_SLOT, 0);
      configure(0, ALL_LEVELS, 0, 0, 3);
      set_sub(STREAM_SLOT, NUM_CORES'(1));
      set_sub(STAGED_SLOT, NUM_CORES'(1));

      // One record staged, the stream's slot queued behind it
      void'(send(OP_UPDATE, SIDE_BID, 0, 10, STAGED_INSTR, 1'b1, 0));
      void'(send(OP_UPDATE, SIDE_BID, 1, 20, STREAM_INSTR, 1'b1, 0));
      hold();
      if (beats.size() != 0) begin
        fail("a beat left before the core had credit");
      end

      mark = beats.size();
      for (int unsigned batch = 0; batch < STREAM_BATCHES; batch++) begin
        void'(send(OP_UPDATE, SIDE_BID, batch % NUM_LEVELS, 100 + batch, STREAM_INSTR, 1'b0, 0));
        void'(send(OP_UPDATE, SIDE_ASK, batch % NUM_LEVELS, 200 + batch, STREAM_INSTR, 1'b1, 0));
      end
      // Credit once the stream's jobs are folding into the head record
      watch_tready = 1'b1;
      e.cycles(STREAM_LEAD);
      give(0, 2 * STREAM_BATCHES);
      start = cycle_count;
      e.events.wait_idle();
      watch_tready = 1'b0;
      finish       = cycle_count;

      // Beat spacing while the stream lasts
      beats_for(0, mark, found);
      last   = start;
      widest = 0;
      foreach (found[index]) begin
        if (beats[found[index]].cycle > finish) begin
          break;
        end
        if (int'(beats[found[index]].cycle - last) > widest) begin
          widest = int'(beats[found[index]].cycle - last);
        end
        last = beats[found[index]].cycle;
      end
      if (int'(finish - last) > widest) begin
        widest = int'(finish - last);
      end
      $display("head_stream: %0d beats for core 0 in %0d cycles of stream, widest spacing %0d",
               beats_of(0, mark), finish - start, widest);
      if (widest > BEAT_SPACING) begin
        fail($sformatf("core 0 went %0d cycles without a beat while its head slot streamed",
                       widest));
      end
      e.settle();
      check_credit_balance("head_stream");
    endtask
  endclass

  // Core 0 has no credit and is subscribed to more instruments than its queue
  // holds, which two-event batches visit in turn at full rate, so it drops on
  // every job. Map calls move one instrument between two slots under that
  // stream, each with an enter and a leave marker. The specification allows
  // each call CALL_DELAY cycles of the drain, and the operand ring holds that
  // delay for CALLS calls, so o_s_tready must stay high.
  class test_marker_drops extends cores_test;
    localparam int unsigned FIRST_INSTR = 1600;
    localparam int unsigned FIRST_SLOT = 60;
    localparam int unsigned NUM_STREAM = 40;
    localparam int unsigned MOVED_INSTR = 1700;
    localparam int unsigned MOVE_SLOT = 120;
    localparam int unsigned CALLS = 64;
    localparam int unsigned CALL_DELAY = 3;
    // Jobs delayed by the calls, against the ring entries above the
    // ingress headroom
    localparam int unsigned DELAYED_JOBS = (CALLS * CALL_DELAY + 1) / 2;
    localparam int unsigned BATCHES = 1200;

    bit          traffic_done;
    int unsigned calls_made;

    function new();
      super.new("marker_drops", 30, 400, 400_000);
    endfunction

    task automatic call_loop();
      while (!traffic_done && calls_made < CALLS) begin
        e.apb.map(MOVED_INSTR, MOVE_SLOT + calls_made % 2, 0);
        calls_made++;
      end
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] value;
      longint unsigned       start;

      if (DELAYED_JOBS + INGRESS_HEADROOM >= OPRING_DEPTH) begin
        fail("the calls of this test could fill the operand ring by themselves");
      end
      e.apb.kernel(0, 2, 1, 0, -1, -2);
      for (int unsigned index = 0; index < NUM_STREAM; index++) begin
        e.apb.map(FIRST_INSTR + index, FIRST_SLOT + index, 0);
        set_sub(FIRST_SLOT + index, NUM_CORES'(1));
      end
      e.apb.map(MOVED_INSTR, MOVE_SLOT + 1, 0);
      configure(0, ALL_LEVELS, 0, 0, 0);

      // The rate target allows one slot per two events
      for (int unsigned batch = 0; batch < BATCHES; batch++) begin
        void'(send(OP_UPDATE, SIDE_BID, batch % NUM_LEVELS, 300 + batch,
                   FIRST_INSTR + batch % NUM_STREAM, 1'b0, 0));
        void'(send(OP_UPDATE, SIDE_ASK, batch % NUM_LEVELS, 400 + batch,
                   FIRST_INSTR + batch % NUM_STREAM, 1'b1, 0));
      end
      start        = cycle_count;
      watch_tready = 1'b1;
      traffic_done = 1'b0;
      calls_made   = 0;
      // The queue fills within 33 jobs, and the calls start once it drops
      e.cycles(2 * (RING_DEPTH + 8));
      fork
        call_loop();
      join_none
      e.events.wait_idle();
      traffic_done = 1'b1;
      watch_tready = 1'b0;
      $display("marker_drops: %0d map calls in %0d cycles of stream", calls_made,
               cycle_count - start);
      if (calls_made < CALLS) begin
        fail($sformatf("only %0d of %0d map calls made under the stream", calls_made, CALLS));
      end
      e.apb.wait_map_idle();

      // The drain works off the jobs that the calls delayed
      hold(2 * OPRING_DEPTH);
      // Jobs on the staged record's slot are folded into it
      e.apb.read_ok(core_reg(0, CORE_DROPS), value);
      if (value < BATCHES - 2 * NUM_STREAM) begin
        fail($sformatf("core 0 dropped %0d records, at least %0d expected", value,
                       BATCHES - 2 * NUM_STREAM));
      end
      give(0, 2 * (RING_DEPTH + 1));
      e.settle();
      check_credit_balance("marker_drops");
    endtask
  endclass
