// Ring space of map calls, and a reset right after a marker batch

  // Back-to-back map calls at an idle stream while one-event batches on new
  // slots keep the operand ring at its stall point
  class test_map_ring_full extends test_system;
    localparam int unsigned NUM_MAPPED = 300;
    localparam int unsigned NUM_EVENTS = 2000;
    localparam int unsigned NUM_SPARES = 8;
    localparam int unsigned SPARE_INSTR = 3000;
    localparam int unsigned SPARE_SLOT = 400;
    localparam int unsigned SPARE_SLOTS = 2 * NUM_SPARES;
    localparam int unsigned MIN_STALLED_CALLS = 20;

    // A call still busy this long after its write has no bound (the model's
    // window for MAP_BUSY after a call)
    localparam int unsigned CALL_LIMIT = 64;

    bit              calling;
    bit              stalled;
    int unsigned     calls;
    int unsigned     stalled_calls;
    longint unsigned longest;

    function new();
      super.new("map_ring_full", 1000, 2000, 400_000);
    endfunction

    task automatic stall_monitor();
      forever begin
        @(posedge e.events.vif.i_clk);
        stalled = e.events.vif.tvalid === 1'b1 && e.events.vif.tready !== 1'b1;
      end
    endtask

    // Each spare moves two slots on per round, so it always lands on a free
    // slot and every call sends a leave and an enter marker
    task automatic call_loop();
      logic [APB_DATA_W-1:0] call;
      longint unsigned       written;
      int unsigned           round;
      bit                    write_stalled;

      round = 1;
      while (calling) begin
        for (int unsigned spare = 0; spare < NUM_SPARES && calling; spare++) begin
          call = map_cmd(1'b1, SPARE_INSTR + spare,
                         SPARE_SLOT + (2 * spare + round) % SPARE_SLOTS, round % 2);
          e.apb.wait_map_idle();
          e.apb.write_ok(REG_MAP_CMD, call);
          written       = cycle_count;
          write_stalled = stalled;
          apply_call(call, e.seq);
          e.apb.wait_map_idle();
          if (cycle_count - written > longest) begin
            longest = cycle_count - written;
          end
          calls++;
          stalled_calls += write_stalled;
        end
        round++;
      end
    endtask

    virtual task body();
      longint unsigned seq;

      tracker_reset();
      load_kernel(0, 7, -5, 3, -2, 1);
      load_kernel(1, -1, 4, -9, 16, -25);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        map_now(400 + index, index, index % 2);
      end
      for (int unsigned spare = 0; spare < NUM_SPARES; spare++) begin
        map_now(SPARE_INSTR + spare, SPARE_SLOT + 2 * spare, 0);
      end
      configure_core(0, ALL_LEVELS, 0, 0, 3);
      configure_core(1, ALL_LEVELS, 2, 0, 0);
      for (int unsigned index = 0; index < NUM_MAPPED; index++) begin
        subscribe_slot(index, index % 3 == 0 ? 8'b0000_0011 : 8'b0000_0001);
      end
      for (int unsigned slot = SPARE_SLOT; slot < SPARE_SLOT + SPARE_SLOTS; slot++) begin
        subscribe_slot(slot, 8'b0000_0011);
      end
      e.apb.credit(0, 8000);
      e.apb.credit(1, 8000);

      // Calls from the first stall until every event is in
      fork
        stall_monitor();
      join_none
      for (int unsigned index = 0; index < NUM_EVENTS; index++) begin
        void'(push_event(random_event(400 + index % NUM_MAPPED), 1'b1, 0));
      end
      while (!stalled) begin
        e.cycles(1);
      end
      calling = 1'b1;
      fork
        call_loop();
      join_none
      e.events.wait_idle();
      calling = 1'b0;
      e.apb.wait_map_idle();
      e.cycles(2);

      $display("MAP_RING_FULL calls=%0d stalled=%0d longest=%0d", calls, stalled_calls, longest);
      if (stalled_calls < MIN_STALLED_CALLS) begin
        fail($sformatf("map_ring_full: %0d calls written while the stream stalled, at least %0d wanted",
                       stalled_calls, MIN_STALLED_CALLS));
      end
      if (longest > CALL_LIMIT) begin
        fail($sformatf("map_ring_full: a call stayed busy %0d cycles after its write", longest));
      end

      // Every spare's first record after its last move carries resync
      for (int unsigned spare = 0; spare < NUM_SPARES; spare++) begin
        seq = push_event(random_event(SPARE_INSTR + spare), 1'b1, 0);
      end
      e.drain();
      check_deliveries(1'b1, 1'b1);
    endtask
  endclass

  // The drain's last read before a reset is a batch of markers, which the
  // matcher must not pass on out of reset
  class test_reset_after_marker extends test_base;
    function new();
      super.new("reset_after_marker", 2, 4, 40_000);
    endfunction

    task automatic one_record(
      input int unsigned instr,
      input bit          resync,
      input string       what
    );
      longint unsigned seq;
      int unsigned     mark;

      mark = beats.size();
      seq  = send(OP_UPDATE, SIDE_BID, 0, 1000 + instr, instr, 1'b1);
      e.settle();
      expect_beats(mark, 1, what);
      check_beat(mark, 0, instr, seq, what);
      check_mask(mark, ALL_LEVELS, resync, what);
    endtask

    virtual task body();
      e.apb.kernel(0, 1, 2, 3, 4, 5);
      e.apb.map(100, 5, 0);
      e.apb.subscribe(0, 5, ALL_LEVELS, 0, 0, 0);
      e.apb.subscribe(0, 6, ALL_LEVELS, 0, 0, 0);
      e.apb.credit(0, 4);
      one_record(100, 1'b1, "record before the move");

      // A move at the idle stream sends a leave and an enter marker, and the
      // drain reads their batch last
      e.apb.map(100, 6, 0);
      e.cycles(env::SETTLE_CYCLES);
      e.reset(4);

      e.apb.kernel(0, 1, 2, 3, 4, 5);
      e.apb.map(200, 5, 0);
      e.apb.subscribe(0, 5, ALL_LEVELS, 0, 0, 0);
      e.apb.credit(0, 4);
      one_record(200, 1'b1, "record after the reset");
    endtask
  endclass
