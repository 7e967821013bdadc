// Order feeds, trigger set-up and book comparison of the chained testbench
package tio_chain_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;

  // Level of the trigger model's row for an instrument, NO_SLOT while the
  // instrument is not mapped
  import "DPI-C" function int unsigned tio_chain_trigger_level(
    input int unsigned instr,
    input int unsigned side,
    input int unsigned level
  );

  localparam int unsigned NO_SLOT = 32'hFFFF_FFFF;
  localparam int unsigned POOL_SIZE = 16;
  localparam int unsigned HOT_SIZE = 4;
  localparam int unsigned EDGE_INSTR = 4095;
  localparam int unsigned QUIET_CYCLES = 200;
  localparam int unsigned EDGE_LEVELS = 16;
  localparam int unsigned EDGE_DEEP = 2;
  localparam int unsigned FREE_SLOTS = 300;
  localparam logic [tio_pkg::MASK_W-1:0] ALL_LEVELS = '1;

  // Hold stretches
  localparam int unsigned STREAM_FIRST = 3000;
  localparam int unsigned STREAM_SIZE = 40;
  localparam int unsigned SPARE_INSTR = 4000;
  localparam int unsigned DROP_CORE = 7;
  localparam int unsigned RESTAGE_CORE = 6;

  // Feed with injected errors
  localparam int unsigned ERROR_FIRST = 10;
  localparam int unsigned ERROR_COUNT = 8;
  localparam int unsigned ERROR_STEPS = 6000;
  localparam int unsigned ERROR_CREDITS = 2048;

  // Link log, written by the monitor in tb_chain
  longint unsigned link_events;
  longint unsigned link_packets;
  longint unsigned trigger_beats;
  longint unsigned link_stalls;
  longint unsigned stall_run;
  longint unsigned stall_longest;
  bit              hold_window;
  longint unsigned window_cycles;
  longint unsigned window_stalls;
  longint unsigned window_longest;
  longint unsigned window_fast;
  longint unsigned window_first;
  longint unsigned last_link_cycle;
  bit              last_link_close;
  int unsigned     last_link_instr;
  int unsigned     resyncs[int unsigned];
  bit              watch_on;
  int unsigned     watch_instr;
  beat_t           watched[$];

  function automatic void note_link(
    input longint unsigned      cycle,
    input logic [M_TDATA_W-1:0] data,
    input bit                   last
  );
    beat_t       beat;
    int unsigned instr;

    beat.cycle = cycle;
    beat.data  = data;
    beat.last  = last;
    instr      = ev_instr(beat);
    link_events++;
    if (last) begin
      link_packets++;
    end
    if (ev_opcode(beat) == int'(EV_RESYNC)) begin
      resyncs[instr] = resyncs.exists(instr) ? resyncs[instr] + 1 : 1;
    end
    if (watch_on && instr == watch_instr) begin
      watched.push_back(beat);
    end

    // One-event batches of two instruments in consecutive cycles
    if (hold_window && last && last_link_close && cycle == last_link_cycle + 1 &&
        instr != last_link_instr) begin
      window_fast++;
    end
    last_link_cycle = cycle;
    last_link_close = last;
    last_link_instr = instr;
  endfunction

  // Every cycle out of reset. A stall is a cycle with an event on the link
  // that the trigger does not take.
  function automatic void note_ready(
    input bit valid,
    input bit ready
  );
    if (valid && !ready) begin
      link_stalls++;
      stall_run++;
      stall_longest = stall_run > stall_longest ? stall_run : stall_longest;
    end else begin
      stall_run = 0;
    end
    if (hold_window) begin
      window_cycles++;
      if (valid && !ready) begin
        window_first = window_stalls == 0 ? window_cycles : window_first;
        window_stalls++;
        window_longest = stall_run > window_longest ? stall_run : window_longest;
      end
    end
  endfunction

  typedef struct {
    int unsigned instr;
    side_e       side;
    int unsigned price;
    int unsigned qty;
  } live_order_t;

  // Order feed. It tracks the orders that it believes live and keeps prices
  // around a best that drifts, with a long tail so that books grow past the
  // 32 stored levels.
  class chain_feed;
    env              e;
    live_order_t     orders[longint unsigned];
    longint unsigned ids[int unsigned][$];
    int unsigned     place[longint unsigned];
    int unsigned     mid[int unsigned];
    int unsigned     pool[$];
    int unsigned     cap;
    int unsigned     packet_mean;
    bit              have_pending;
    msg_t            pending;

    int unsigned     adds;
    int unsigned     modifies;
    int unsigned     reduces;
    int unsigned     reduces_over;
    int unsigned     deletes;
    int unsigned     lost;
    int unsigned     snapshots;
    int unsigned     sweeps;
    int unsigned     malformed_closes;

    function new(input env e);
      this.e      = e;
      cap         = 260;
      packet_mean = 4;
    endfunction

    // Order list
    function automatic void track(
      input longint unsigned order_id,
      input live_order_t     order
    );
      orders[order_id] = order;
      if (!ids.exists(order.instr)) begin
        ids[order.instr] = {};
      end
      place[order_id] = ids[order.instr].size();
      ids[order.instr].push_back(order_id);
    endfunction

    function automatic void forget(input longint unsigned order_id);
      int unsigned     instr;
      int unsigned     index;
      longint unsigned moved;

      instr = orders[order_id].instr;
      index = place[order_id];
      moved = ids[instr][ids[instr].size()-1];
      ids[instr][index] = moved;
      place[moved] = index;
      void'(ids[instr].pop_back());
      orders.delete(order_id);
      place.delete(order_id);
    endfunction

    function automatic int unsigned live(input int unsigned instr);
      return ids.exists(instr) ? ids[instr].size() : 0;
    endfunction

    function automatic longint unsigned pick(input int unsigned instr);
      return ids[instr][$urandom_range(ids[instr].size() - 1, 0)];
    endfunction

    function automatic longint unsigned new_id();
      longint unsigned order_id;

      do begin
        order_id = {$urandom, $urandom};
      end while (order_id == 0 || orders.exists(order_id));
      return order_id;
    endfunction

    // Prices and quantities
    function automatic int unsigned offset();
      int unsigned draw;

      draw = $urandom_range(99, 0);
      if (draw < 55) begin
        return $urandom_range(5, 0);
      end
      if (draw < 85) begin
        return $urandom_range(25, 6);
      end
      return $urandom_range(120, 26);
    endfunction

    function automatic int unsigned price_for(
      input int unsigned instr,
      input side_e       side
    );
      if (!mid.exists(instr)) begin
        mid[instr] = 50_000 + 100 * instr;
      end
      if ($urandom_range(11, 0) == 0) begin
        mid[instr] = $urandom_range(1, 0) != 0 ? mid[instr] + 1 : mid[instr] - 1;
      end
      return side == SIDE_BID ? mid[instr] - 1 - offset() : mid[instr] + 1 + offset();
    endfunction

    // Mostly small lots, and now and then a block large enough that a level
    // passes the 20-bit event quantity
    function automatic int unsigned draw_qty();
      int unsigned draw;

      draw = $urandom_range(999, 0);
      if (draw < 5) begin
        return $urandom_range(900_000, 300_000);
      end
      if (draw < 200) begin
        return $urandom_range(5_000, 100);
      end
      return $urandom_range(99, 1);
    endfunction

    // Packets. A message is held until the next one, so that the packet end
    // can fall on any message, and now and then a malformed message closes
    // the packet so that its last event takes that message's SEQ.
    function automatic void send_pending(input bit last);
      msg_t filler;

      if (last && $urandom_range(19, 0) == 0) begin
        void'(e.send(pending, 1'b0));
        filler = e.make(4'($urandom_range(15, 8)), pool[0], SIDE_BID, new_id(), 1, 1);
        void'(e.send(filler, 1'b1));
        malformed_closes++;
      end else begin
        void'(e.send(pending, last));
      end
    endfunction

    function automatic void emit(input msg_t msg);
      if (have_pending) begin
        send_pending($urandom_range(packet_mean - 1, 0) == 0);
      end
      pending      = msg;
      have_pending = 1'b1;
    endfunction

    function automatic void close();
      if (have_pending) begin
        send_pending(1'b1);
      end
      have_pending = 1'b0;
    endfunction

    // Messages
    function automatic longint unsigned add_order(
      input int unsigned instr,
      input side_e       side,
      input int unsigned price,
      input int unsigned qty
    );
      live_order_t     order;
      longint unsigned order_id;

      order.instr = instr;
      order.side  = side;
      order.price = price;
      order.qty   = qty;
      order_id    = new_id();
      emit(e.make(MSG_ADD, instr, side, order_id, price, qty));
      track(order_id, order);
      adds++;
      return order_id;
    endfunction

    function automatic void add(input int unsigned instr);
      side_e side;

      side = side_e'($urandom_range(1, 0));
      void'(add_order(instr, side, price_for(instr, side), draw_qty()));
    endfunction

    function automatic void modify(input longint unsigned order_id);
      live_order_t order;
      int unsigned step;

      order = orders[order_id];
      if ($urandom_range(1, 0) == 0) begin
        step = $urandom_range(3, 1);
        if ($urandom_range(1, 0) == 0 || order.price <= step) begin
          order.price += step;
        end else begin
          order.price -= step;
        end
      end
      order.qty = draw_qty();
      emit(e.make(MSG_MODIFY, order.instr, side_e'($urandom_range(1, 0)), order_id, order.price,
                  order.qty));
      orders[order_id] = order;
      modifies++;
    endfunction

    function automatic void reduce(input longint unsigned order_id);
      live_order_t order;
      int unsigned qty;
      int unsigned draw;

      order = orders[order_id];
      draw  = $urandom_range(9, 0);
      if (draw < 7 && order.qty > 1) begin
        qty = $urandom_range(order.qty - 1, 1);
      end else if (draw < 9) begin
        qty = order.qty;
      end else begin
        qty = order.qty + $urandom_range(50, 1);
        reduces_over++;
      end
      emit(e.make(MSG_REDUCE, order.instr, side_e'($urandom_range(1, 0)), order_id, $urandom, qty));
      if (qty >= order.qty) begin
        forget(order_id);
      end else begin
        orders[order_id].qty = order.qty - qty;
      end
      reduces++;
    endfunction

    function automatic void delete_order(input longint unsigned order_id);
      emit(e.make(MSG_DELETE, orders[order_id].instr, side_e'($urandom_range(1, 0)), order_id,
                  $urandom, $urandom));
      forget(order_id);
      deletes++;
    endfunction

    // Delete of an id never added
    function automatic void lost_delete(input int unsigned instr);
      emit(e.make(MSG_DELETE, instr, side_e'($urandom_range(1, 0)), new_id(), $urandom, $urandom));
      lost++;
    endfunction

    // An aggressive order that trades through the best levels of one side,
    // as executions that remove every order there. One in five goes deep
    // enough to leave fewer than 16 stored levels over deep orders. The best
    // moves to the level behind them.
    function automatic void sweep(input int unsigned instr);
      side_e           side;
      bit              seen[int unsigned];
      int unsigned     prices[$];
      int unsigned     depth;
      int unsigned     limit;
      longint unsigned book[$];
      longint unsigned victims[$];
      longint unsigned order_id;

      if (live(instr) == 0) begin
        return;
      end
      side = side_e'($urandom_range(1, 0));
      book = ids[instr];
      foreach (book[index]) begin
        order_id = book[index];
        if (orders[order_id].side == side) begin
          seen[orders[order_id].price] = 1'b1;
        end
      end
      foreach (seen[price]) begin
        prices.push_back(price);
      end
      if (prices.size() == 0) begin
        return;
      end
      if (side == SIDE_BID) begin
        prices.reverse();
      end
      depth = $urandom_range(4, 0) == 0 ? $urandom_range(24, 10) : $urandom_range(6, 1);
      depth = depth > prices.size() ? prices.size() : depth;
      limit = prices[depth-1];

      foreach (book[index]) begin
        order_id = book[index];
        if (orders[order_id].side == side &&
            (side == SIDE_BID ? orders[order_id].price >= limit : orders[order_id].price <= limit)) begin
          victims.push_back(order_id);
        end
      end
      victims.shuffle();
      foreach (victims[index]) begin
        order_id = victims[index];
        if ($urandom_range(3, 0) == 0) begin
          delete_order(order_id);
        end else begin
          emit(e.make(MSG_REDUCE, instr, side_e'($urandom_range(1, 0)), order_id, $urandom,
                      orders[order_id].qty));
          forget(order_id);
          reduces++;
        end
      end
      mid[instr] = limit;
      sweeps++;
    endfunction

    function automatic void publish(input int unsigned instr);
      emit(e.make(MSG_PUBLISH, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom}, $urandom,
                  $urandom));
    endfunction

    // Fresh book, then PUBLISH
    function automatic void seed_book(
      input int unsigned instr,
      input int unsigned count
    );
      for (int unsigned index = 0; index < count; index++) begin
        add(instr);
      end
      publish(instr);
      close();
    endfunction

    // CLEAR, the book again and PUBLISH, as a feed handler recovers. The
    // book sent is the tracked one with a few orders gone and a few new, as
    // if the market moved during the gap, and old ids are sent again.
    function automatic void snapshot(input int unsigned instr);
      longint unsigned resend[$];
      int unsigned     fresh;

      close();
      emit(e.make(MSG_CLEAR, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom}, $urandom,
                  $urandom));
      if (ids.exists(instr)) begin
        resend = ids[instr];
        resend.shuffle();
      end
      foreach (resend[index]) begin
        if ($urandom_range(9, 0) == 0) begin
          forget(resend[index]);
        end else begin
          emit(e.make(MSG_ADD, instr, orders[resend[index]].side, resend[index],
                      orders[resend[index]].price, orders[resend[index]].qty));
        end
      end
      fresh = $urandom_range(8, 0);
      for (int unsigned index = 0; index < fresh; index++) begin
        add(instr);
      end
      publish(instr);
      close();
      snapshots++;
    endfunction

    // One random step
    function automatic void step();
      int unsigned     instr;
      int unsigned     draw;
      longint unsigned order_id;

      if ($urandom_range(1, 0) == 0) begin
        instr = pool[$urandom_range(HOT_SIZE - 1, 0)];
      end else begin
        instr = pool[$urandom_range(pool.size() - 1, 0)];
      end
      draw = $urandom_range(999, 0);
      if (draw < 2) begin
        snapshot(instr);
        return;
      end
      if (draw < 5) begin
        lost_delete(instr);
        return;
      end
      if (draw < 10) begin
        sweep(instr);
        return;
      end

      draw = $urandom_range(99, 0);
      if (live(instr) < 12 || (draw < 40 && live(instr) < cap)) begin
        add(instr);
        return;
      end
      if (draw < 40) begin
        draw = $urandom_range(99, 40);
      end
      order_id = pick(instr);
      if (draw < 64) begin
        modify(order_id);
      end else if (draw < 80) begin
        reduce(order_id);
      end else begin
        delete_order(order_id);
      end
    endfunction
  endclass

  // Book comparison and recovery, shared by every chained test
  class chain_base;
    env                    e;
    tio_tb_pkg::apb_master trigger;
    tio_tb_pkg::beat_sink  sink;
    int unsigned           instrs[$];
    int unsigned           stream[$];
    int unsigned           slot_of[int unsigned];
    bit                    stream_due;

    int unsigned           quiet_points;
    int unsigned           sides_compared;
    int unsigned           sides_skipped;
    int unsigned           sides_full;
    int unsigned           sides_deep;
    int unsigned           stream_sides;
    int unsigned           levels_compared;
    int unsigned           levels_filled;
    int unsigned           mismatches;
    int unsigned           recoveries;
    int unsigned           popped;
    int unsigned           counts[NUM_COUNTERS];

    function new(
      input env                    e,
      input tio_tb_pkg::apb_master trigger,
      input tio_tb_pkg::beat_sink  sink
    );
      this.e       = e;
      this.trigger = trigger;
      this.sink    = sink;
    endfunction

    virtual task automatic run();
    endtask

    // Sends the held message of the feed
    virtual function void close_feed();
    endfunction

    // CLEAR, the book again and PUBLISH
    virtual function void recover(input int unsigned instr);
    endfunction

    virtual function bit passed(output string why);
      why = "";
      return 1'b1;
    endfunction

    virtual function void report();
    endfunction

    // Builder's window against the trigger model's row
    task automatic compare_side(
      input  int unsigned instr,
      input  side_e       side,
      input  string       where,
      output bit          marked
    );
      logic [APB_DATA_W-1:0] info;
      logic [APB_DATA_W-1:0] value;
      int unsigned           shown[NUM_EVENT_LEVELS];
      int unsigned           row[NUM_EVENT_LEVELS];
      bit                    differ;
      string                 text;

      e.select_book(instr, side);
      e.apb.read_ok(REG_BOOK_INFO, info);
      marked = info[29];
      if (info[28] || info[29]) begin
        sides_skipped++;
        return;
      end
      if (int'(info[5:0]) == NUM_ROW_LEVELS) begin
        sides_full++;
      end
      if (info[24:8] != 0) begin
        sides_deep++;
      end

      differ = 1'b0;
      for (int unsigned level = 0; level < NUM_EVENT_LEVELS; level++) begin
        e.apb.read_ok(book_level_reg(level, 1), value);
        shown[level] = value > EVENT_QTY_MAX ? EVENT_QTY_MAX : value;
        row[level]   = tio_chain_trigger_level(instr, 32'(side), level);
        if (row[level] == NO_SLOT) begin
          fail($sformatf("%s: instrument %0d has no slot in the trigger model", where, instr));
          return;
        end
        if (row[level] != shown[level]) begin
          differ = 1'b1;
        end
        if (value != 0) begin
          levels_filled++;
        end
        levels_compared++;
      end
      sides_compared++;

      if (differ) begin
        mismatches++;
        text = "";
        for (int unsigned level = 0; level < NUM_EVENT_LEVELS; level++) begin
          text = {text, $sformatf(" %0d:%0d/%0d", level, shown[level], row[level])};
        end
        fail($sformatf("%s: instrument %0d side %0d (N=%0d D=%0d) differs, level:builder/trigger%s",
                       where, instr, side, info[5:0], info[24:8], text));
      end
    endtask

    // The stream instruments are compared apart, right after a stretch that
    // held the link. They are never marked, so a skipped side is a fault.
    task automatic compare_books(
      input  string       where,
      output int unsigned marked[$]
    );
      int unsigned books[$];
      int unsigned skipped;
      bit          flag;

      marked = {};
      if (stream_due) begin
        books = stream;
      end else begin
        books = instrs;
      end
      foreach (books[index]) begin
        for (int unsigned side = 0; side < 2; side++) begin
          skipped = sides_skipped;
          compare_side(books[index], side_e'(side), where, flag);
          if (stream_due) begin
            if (sides_skipped != skipped) begin
              fail($sformatf("%s: stream instrument %0d side %0d is unbuilt or marked", where,
                             books[index], side));
            end else begin
              stream_sides++;
            end
          end
          if (flag && (marked.size() == 0 || marked[$] != books[index])) begin
            marked.push_back(books[index]);
          end
        end
      end
      stream_due = 1'b0;
    endtask

    // Wait for a quiet block
    task automatic quiet();
      close_feed();
      e.settle();
      e.cycles(QUIET_CYCLES);
    endtask

    // Recovery and book comparison
    task automatic quiet_point(input string where);
      logic [APB_DATA_W-1:0] entry;
      int unsigned           marked[$];
      bit                    again[int unsigned];

      quiet();
      quiet_points++;
      do begin
        e.apb.read_ok(REG_RECOVERY, entry);
        if (entry[31]) begin
          again[int'(entry[11:0])] = 1'b1;
          popped++;
        end
      end while (entry[31]);
      compare_books(where, marked);
      foreach (marked[index]) begin
        again[marked[index]] = 1'b1;
      end
      foreach (again[instr]) begin
        recover(instr);
        recoveries++;
      end
    endtask

    function automatic void report_books();
      $display("chain: %0d quiet points, %0d sides compared (%0d levels, %0d filled, %0d sides with 32 levels, %0d with deep orders, %0d of stream instruments), %0d skipped as unbuilt or marked, %0d recoveries, %0d recovery entries popped",
               quiet_points, sides_compared, levels_compared, levels_filled, sides_full,
               sides_deep, stream_sides, sides_skipped, recoveries, popped);
      $display("chain: builder counters MALFORMED %0d, NOT_FOUND %0d, REDUCE_OVER %0d, NO_LEVEL %0d, OVERFLOW %0d, EXHAUSTED %0d, RECOVERY_OVERFLOW %0d",
               counts[CNT_MALFORMED], counts[CNT_NOT_FOUND], counts[CNT_REDUCE_OVER],
               counts[CNT_NO_LEVEL], counts[CNT_OVERFLOW], counts[CNT_EXHAUSTED],
               counts[CNT_RECOVERY_OVERFLOW]);
    endfunction
  endclass

  // Random feed with the book comparison, the MODIFY across a level and,
  // with hold set, stretches in which the trigger holds the link
  class chain_test extends chain_base;
    chain_feed             feed;
    int unsigned           steps;
    int unsigned           quiet_every;
    int unsigned           burst_start;
    int unsigned           next_slot;
    int unsigned           moves;
    bit                    traffic_done;
    bit                    edge_done;

    bit                    hold;
    int unsigned           hold_steps[$];
    int unsigned           hold_ready[$];
    int unsigned           hold_messages;
    int unsigned           spare_slots[2];
    int unsigned           spare_at;
    bit                    calls_stop;
    bit                    calls_running;
    int unsigned           map_calls;
    int unsigned           calls_from;
    int unsigned           calls_to_stall;
    int unsigned           rmap_checks;
    int unsigned           stream_messages;
    int unsigned           stream_publishes;
    int unsigned           bursts;
    int unsigned           drops;
    longint unsigned       burst_cycles;
    longint unsigned       burst_stalls;
    longint unsigned       burst_longest;
    longint unsigned       burst_fast;

    function new(
      input env                    e,
      input tio_tb_pkg::apb_master trigger,
      input tio_tb_pkg::beat_sink  sink
    );
      super.new(e, trigger, sink);
      feed        = new(e);
      steps       = 6000;
      quiet_every = 1000;
      burst_start = 3000;
      next_slot   = FREE_SLOTS;
      for (int unsigned index = 0; index < POOL_SIZE; index++) begin
        feed.pool.push_back((167 * index + 3) % TB_INSTRUMENTS);
        instrs.push_back(feed.pool[index]);
      end
      instrs.push_back(EDGE_INSTR);
      foreach (instrs[index]) begin
        slot_of[instrs[index]] = (37 * index + 5) % tio_pkg::NUM_SLOTS;
      end
    endfunction

    virtual function void close_feed();
      feed.close();
    endfunction

    virtual function void recover(input int unsigned instr);
      feed.snapshot(instr);
    endfunction

    // Stream instruments and the two slots of the moving instrument take the
    // next places of the slot sequence of the pool
    function automatic void add_stream();
      int unsigned index;

      hold  = 1'b1;
      index = instrs.size();
      for (int unsigned count = 0; count < STREAM_SIZE; count++) begin
        stream.push_back(STREAM_FIRST + count);
        slot_of[STREAM_FIRST+count] = (37 * index + 5) % tio_pkg::NUM_SLOTS;
        index++;
      end
      for (int unsigned place = 0; place < 2; place++) begin
        spare_slots[place] = (37 * index + 5) % tio_pkg::NUM_SLOTS;
        index++;
      end
    endfunction

    // Trigger set-up
    task automatic setup_trigger();
      int unsigned slot;

      trigger.kernel(0, 64, 32, 16, 8, 4);
      trigger.kernel(1, 256, -128, 0, 0, 0);
      trigger.kernel(2, -3, 7, -11, 13, -17);
      foreach (instrs[index]) begin
        trigger.map(instrs[index], slot_of[instrs[index]], index % 3);
      end
      foreach (instrs[index]) begin
        slot = slot_of[instrs[index]];
        trigger.subscribe(0, slot, ALL_LEVELS, 0, 0, 1);
        if (index % 2 == 0) begin
          trigger.subscribe(1, slot, 32'h0007_0007, 1, 0, 3);
        end
        trigger.subscribe(2, slot, '0, 2, 200_000, 2);
        if (index % 3 == 0) begin
          trigger.subscribe(3, slot, 32'h0000_FFFF, 4, 0, 0);
        end
      end

      // Stream slots
      foreach (stream[index]) begin
        slot = slot_of[stream[index]];
        trigger.map(stream[index], slot, index % 3);
        trigger.subscribe(0, slot, ALL_LEVELS, 0, 0, 1);
        trigger.subscribe(DROP_CORE, slot, ALL_LEVELS, 0, 0, 0);
        trigger.subscribe(RESTAGE_CORE, slot, ALL_LEVELS, 3, 0, 2);
      end
      if (hold) begin
        trigger.map(SPARE_INSTR, spare_slots[0], 0);
      end

      for (int unsigned core = 0; core < 4; core++) begin
        trigger.credit(core, 64);
      end
    endtask

    function automatic bit slot_used(input int unsigned slot);
      if (hold && (slot == spare_slots[0] || slot == spare_slots[1])) begin
        return 1'b1;
      end
      foreach (slot_of[instr]) begin
        if (slot_of[instr] == slot) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Moves an instrument of the pool to a fresh slot of the trigger while
    // the feed runs. The fresh row is empty and takes the events that follow
    // the map call's batch boundary, so a PUBLISH of the built instrument
    // must bring the row back in line with the builder's book.
    task automatic move_instrument();
      int unsigned instr;
      int unsigned slot;

      instr = feed.pool[$urandom_range(feed.pool.size() - 1, 0)];
      while (slot_used(next_slot)) begin
        next_slot = (next_slot + 1) % tio_pkg::NUM_SLOTS;
      end
      slot      = next_slot;
      next_slot = (next_slot + 1) % tio_pkg::NUM_SLOTS;
      trigger.subscribe(0, slot, ALL_LEVELS, 0, 0, 1);
      trigger.map(instr, slot, moves % 3);
      slot_of[instr] = slot;
      feed.publish(instr);
      moves++;
    endtask

    task automatic credit_loop();
      while (!traffic_done) begin
        e.cycles($urandom_range(80, 20));
        trigger.credit($urandom_range(3, 0), $urandom_range(16, 1));
      end
    endtask

    // First PUBLISH of every instrument
    task automatic build_books();
      foreach (feed.pool[index]) begin
        if (index % 2 == 0) begin
          feed.seed_book(feed.pool[index], $urandom_range(200, 80));
        end else begin
          feed.publish(feed.pool[index]);
          feed.close();
        end
        e.msgs.wait_below(32);
      end
      feed.publish(EDGE_INSTR);
      feed.close();
      foreach (stream[index]) begin
        feed.publish(stream[index]);
        feed.close();
        e.msgs.wait_below(32);
      end
    endtask

    task automatic expect_info(
      input int unsigned instr,
      input side_e       side,
      input int unsigned n,
      input int unsigned deep,
      input string       where
    );
      book_t copy;

      e.book(instr, side, copy);
      if (copy.n != n || copy.deep != deep || copy.unbuilt || copy.marked) begin
        fail($sformatf("%s: instrument %0d side %0d has N=%0d D=%0d unbuilt=%0d marked=%0d, expected N=%0d D=%0d, built and not marked",
                       where, instr, side, copy.n, copy.deep, copy.unbuilt, copy.marked, n, deep));
      end
    endtask

    task automatic expect_event(
      input int unsigned     index,
      input event_opcode_e   opcode,
      input side_e           side,
      input int unsigned     qty,
      input longint unsigned seq,
      input bit              last
    );
      string expected;

      expected = $sformatf("%s side %0d level 3 qty %0d instr %0d seq 0x%0h%s", opcode.name(), side,
                           qty, EDGE_INSTR, seq, last ? " last" : "");
      if (index >= watched.size()) begin
        fail($sformatf("MODIFY across a level: event %0d missing, expected %s", index, expected));
        return;
      end
      if (ev_opcode(watched[index]) != int'(opcode) || ev_side(watched[index]) != int'(side) ||
          ev_level(watched[index]) != 3 || ev_qty(watched[index]) != qty ||
          ev_seq(watched[index]) != 64'(seq[SEQ_W-1:0]) || watched[index].last != last) begin
        fail($sformatf("MODIFY across a level: event %0d is %s, expected %s", index,
                       beat_text(watched[index]), expected));
      end
    endtask

    // A side with 16 levels and two deep orders, where the only order of
    // level 3 moves one tick into the gap below it. The remove leaves 15
    // levels and the add makes 16 again, so the side is not exhausted and
    // the trigger must follow with a delete and an insert at level 3.
    task automatic edge_case();
      longint unsigned bid_mover;
      longint unsigned ask_mover;
      longint unsigned edge_ids[$];
      longint unsigned cut[$];
      longint unsigned order_id;
      longint unsigned bid_seq;
      longint unsigned ask_seq;
      int unsigned     resyncs_before;
      int unsigned     bid_qty;
      int unsigned     ask_qty;
      int unsigned     marked[$];
      int unsigned     price;

      // Bids 100 to 97 and 95 to 68, asks 101 to 104 and 106 to 133
      for (int unsigned level = 0; level < NUM_ROW_LEVELS; level++) begin
        for (int unsigned side = 0; side < 2; side++) begin
          if (side == 0) begin
            price = level < 4 ? 100 - level : 99 - level;
          end else begin
            price = level < 4 ? 101 + level : 102 + level;
          end
          order_id = feed.add_order(EDGE_INSTR, side_e'(side), price, $urandom_range(400, 1));
          if (level == 3) begin
            if (side == 0) begin
              bid_mover = order_id;
            end else begin
              ask_mover = order_id;
            end
          end else if ($urandom_range(1, 0) == 0) begin
            void'(feed.add_order(EDGE_INSTR, side_e'(side), price, $urandom_range(400, 1)));
          end
        end
      end

      // Deep orders behind the full rows
      for (int unsigned index = 0; index < EDGE_DEEP; index++) begin
        void'(feed.add_order(EDGE_INSTR, SIDE_BID, 67 - index, $urandom_range(400, 1)));
        void'(feed.add_order(EDGE_INSTR, SIDE_ASK, 134 + index, $urandom_range(400, 1)));
      end

      // Empty levels 16 to 31 of both sides
      edge_ids = feed.ids[EDGE_INSTR];
      foreach (edge_ids[index]) begin
        order_id = edge_ids[index];
        if (feed.orders[order_id].side == SIDE_BID && feed.orders[order_id].price inside {[68:83]} ||
            feed.orders[order_id].side == SIDE_ASK && feed.orders[order_id].price inside {[118:133]}) begin
          cut.push_back(order_id);
        end
      end
      foreach (cut[index]) begin
        feed.delete_order(cut[index]);
      end
      quiet();

      expect_info(EDGE_INSTR, SIDE_BID, EDGE_LEVELS, EDGE_DEEP, "before the MODIFY across a level");
      expect_info(EDGE_INSTR, SIDE_ASK, EDGE_LEVELS, EDGE_DEEP, "before the MODIFY across a level");
      compare_books("before the MODIFY across a level", marked);

      // The two MODIFYs, in one packet
      resyncs_before = resyncs.exists(EDGE_INSTR) ? resyncs[EDGE_INSTR] : 0;
      watched.delete();
      watch_instr = EDGE_INSTR;
      watch_on    = 1'b1;
      bid_qty     = $urandom_range(400, 1);
      ask_qty     = $urandom_range(400, 1);
      bid_seq     = e.modify(EDGE_INSTR, bid_mover, 96, bid_qty, 1'b0);
      ask_seq     = e.modify(EDGE_INSTR, ask_mover, 105, ask_qty, 1'b1);
      feed.orders[bid_mover].price = 96;
      feed.orders[bid_mover].qty   = bid_qty;
      feed.orders[ask_mover].price = 105;
      feed.orders[ask_mover].qty   = ask_qty;
      quiet();
      watch_on = 1'b0;

      if (watched.size() != 4) begin
        fail($sformatf("MODIFY across a level: %0d events of instrument %0d, expected 4",
                       watched.size(), EDGE_INSTR));
      end
      expect_event(0, EV_DELETE, SIDE_BID, 0, bid_seq, 1'b0);
      expect_event(1, EV_INSERT, SIDE_BID, bid_qty, bid_seq, 1'b0);
      expect_event(2, EV_DELETE, SIDE_ASK, 0, ask_seq, 1'b0);
      expect_event(3, EV_INSERT, SIDE_ASK, ask_qty, ask_seq, 1'b1);
      if ((resyncs.exists(EDGE_INSTR) ? resyncs[EDGE_INSTR] : 0) != resyncs_before) begin
        fail("MODIFY across a level: the builder sent resync events");
      end
      expect_info(EDGE_INSTR, SIDE_BID, EDGE_LEVELS, EDGE_DEEP, "after the MODIFY across a level");
      expect_info(EDGE_INSTR, SIDE_ASK, EDGE_LEVELS, EDGE_DEEP, "after the MODIFY across a level");
      compare_books("after the MODIFY across a level", marked);
      if (marked.size() != 0) begin
        quiet_point("after the MODIFY across a level");
      end
      edge_done = 1'b1;
    endtask

    // One message of the stream, each with exactly one event. A stream book
    // holds a few orders within six ticks of its mid price, so every change
    // is in the top sixteen levels, and one PUBLISH in 64 sends its 32
    // resync events back to back.
    function automatic void stream_step(input int unsigned instr);
      live_order_t     order;
      longint unsigned order_id;
      int unsigned     mid;
      int unsigned     qty;

      stream_messages++;
      if ($urandom_range(63, 0) == 0) begin
        void'(e.send(e.make(MSG_PUBLISH, instr, side_e'($urandom_range(1, 0)),
                            {$urandom, $urandom}, $urandom, $urandom), 1'b1, 0));
        stream_publishes++;
        return;
      end
      if (feed.live(instr) < 4 || (feed.live(instr) < 12 && $urandom_range(1, 0) == 0)) begin
        mid         = 50_000 + 100 * instr;
        order.instr = instr;
        order.side  = side_e'($urandom_range(1, 0));
        order.price = order.side == SIDE_BID ? mid - 1 - $urandom_range(5, 0) :
                                               mid + 1 + $urandom_range(5, 0);
        order.qty   = $urandom_range(500, 1);
        order_id    = feed.new_id();
        void'(e.send(e.make(MSG_ADD, instr, order.side, order_id, order.price, order.qty), 1'b1, 0));
        feed.track(order_id, order);
        return;
      end
      order_id = feed.pick(instr);
      order    = feed.orders[order_id];
      if (order.qty > 1 && $urandom_range(2, 0) == 0) begin
        qty = $urandom_range(order.qty - 1, 1);
        void'(e.send(e.make(MSG_REDUCE, instr, side_e'($urandom_range(1, 0)), order_id, $urandom,
                            qty), 1'b1, 0));
        feed.orders[order_id].qty = order.qty - qty;
      end else begin
        void'(e.send(e.make(MSG_DELETE, instr, side_e'($urandom_range(1, 0)), order_id, $urandom,
                            $urandom), 1'b1, 0));
        feed.forget(order_id);
      end
    endfunction

    // Map calls back to back, each moving the spare instrument between its
    // two slots, which gives a leave and an enter marker. Every fourth call
    // reads the reverse map of both slots.
    task automatic call_loop();
      logic [APB_DATA_W-1:0] value;
      int unsigned           kset;

      calls_running = 1'b1;
      trigger.wait_map_idle();
      while (!calls_stop) begin
        spare_at ^= 1;
        kset = map_calls % 3;
        trigger.write_ok(tio_pkg::REG_MAP_CMD,
                         tio_tb_pkg::map_cmd(1'b1, SPARE_INSTR, spare_slots[spare_at], kset));
        trigger.wait_map_idle();
        map_calls++;
        if (window_stalls != 0 && calls_to_stall == 0) begin
          calls_to_stall = map_calls - calls_from;
        end
        if (map_calls % 4 == 0) begin
          trigger.read_ok(tio_tb_pkg::rmap_reg(spare_slots[spare_at]), value);
          if (value[31] !== 1'b1 || value[11:0] !== 12'(SPARE_INSTR) || value[18:16] !== 3'(kset)) begin
            fail($sformatf("RMAP of slot %0d reads 0x%08h after map(%0d, %0d, %0d)",
                           spare_slots[spare_at], value, SPARE_INSTR, spare_slots[spare_at], kset));
          end
          trigger.read_ok(tio_tb_pkg::rmap_reg(spare_slots[spare_at^1]), value);
          if (value[31] !== 1'b0) begin
            fail($sformatf("RMAP of slot %0d reads 0x%08h after its instrument moved",
                           spare_slots[spare_at^1], value));
          end
          rmap_checks++;
        end
      end
      calls_running = 1'b0;
    endtask

    // One stretch of the stream. The drop core has no credit and is
    // subscribed to the stream's slots, which one-message packets visit in
    // turn at full rate, so it drops a record on every job, and the map
    // calls then hold the trigger's job stream until its input fills. The
    // stretch is split evenly among the i_m_tready shares of hold_ready.
    task automatic hold_burst();
      logic [APB_DATA_W-1:0] value;
      int unsigned           drops_before;
      int unsigned           saved_gap;
      int unsigned           saved_ready;
      int unsigned           calls_before;
      int unsigned           messages_before;
      int unsigned           phase;
      int unsigned           marked[$];
      longint unsigned       start;
      longint unsigned       phase_stalls[$];

      feed.close();
      trigger.read_ok(tio_tb_pkg::core_reg(DROP_CORE, tio_pkg::CORE_DROPS), value);
      drops_before = value;
      trigger.credit(RESTAGE_CORE, hold_messages / 2);
      saved_gap          = e.msgs.gap_percent;
      saved_ready        = sink.ready_percent;
      e.msgs.gap_percent = 0;
      sink.ready_percent = hold_ready[0];
      calls_before       = map_calls;
      calls_from         = map_calls;
      calls_to_stall     = 0;
      messages_before    = stream_messages;
      window_cycles      = 0;
      window_stalls      = 0;
      window_longest     = 0;
      window_fast        = 0;
      window_first       = 0;
      start              = cycle_count;
      hold_window        = 1'b1;
      calls_stop         = 1'b0;
      fork
        call_loop();
      join_none

      phase = 0;
      for (int unsigned index = 0; index < hold_messages; index++) begin
        if (index * hold_ready.size() / hold_messages != phase) begin
          phase_stalls.push_back(window_stalls);
          phase++;
          sink.ready_percent = hold_ready[phase];
        end
        stream_step(stream[index % stream.size()]);
        if (index % 32 == 31) begin
          e.msgs.wait_below(16);
        end
      end
      e.msgs.wait_idle();
      calls_stop = 1'b1;
      while (calls_running) begin
        e.cycles(1);
      end
      e.settle();
      hold_window = 1'b0;
      phase_stalls.push_back(window_stalls);

      e.msgs.gap_percent = saved_gap;
      sink.ready_percent = saved_ready;
      trigger.read_ok(tio_tb_pkg::core_reg(DROP_CORE, tio_pkg::CORE_DROPS), value);
      drops         += value - drops_before;
      burst_cycles  += window_cycles;
      burst_stalls  += window_stalls;
      burst_fast    += window_fast;
      burst_longest  = window_longest > burst_longest ? window_longest : burst_longest;
      $display("chain: hold stretch %0d, %0d messages in %0d cycles, %0d map calls, %0d drops of core %0d, link held %0d cycles (%0.1f %%), longest stall %0d cycles, %0d one-event batches of two instruments in consecutive cycles",
               bursts, stream_messages - messages_before, window_cycles, map_calls - calls_before,
               value - drops_before, DROP_CORE, window_stalls,
               100.0 * real'(window_stalls) / real'(window_cycles == 0 ? 1 : window_cycles),
               window_longest, window_fast);
      $display("chain: hold stretch %0d, first stall in cycle %0d of the stretch, after %0d map calls",
               bursts, window_first, calls_to_stall);
      foreach (phase_stalls[index]) begin
        $display("chain: hold stretch %0d, i_m_tready %0d %%, link held %0d cycles", bursts,
                 hold_ready[index], phase_stalls[index] - (index == 0 ? 0 : phase_stalls[index-1]));
      end
      bursts++;

      // Stream books against the trigger's rows
      quiet();
      stream_due = 1'b1;
      compare_books($sformatf("after hold stretch %0d", bursts - 1), marked);
    endtask

    function automatic bit hold_step(input int unsigned step);
      foreach (hold_steps[index]) begin
        if (hold_steps[index] == step) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    task automatic run();
      int unsigned saved_mean;
      int unsigned saved_gap;

      e.apb.write_ok(REG_CTRL, 32'h1);
      setup_trigger();
      traffic_done = 1'b0;
      fork
        credit_loop();
      join_none

      build_books();
      quiet_point("after the first PUBLISH");

      for (int unsigned step = 0; step < steps; step++) begin
        // One stretch of one-message packets at full rate, so that the
        // trigger sees a batch and a job for almost every event
        if (step == burst_start) begin
          saved_mean         = feed.packet_mean;
          saved_gap          = e.msgs.gap_percent;
          feed.packet_mean   = 1;
          e.msgs.gap_percent = 0;
        end
        if (step == burst_start + quiet_every) begin
          feed.packet_mean   = saved_mean;
          e.msgs.gap_percent = saved_gap;
        end
        if (hold && hold_step(step)) begin
          hold_burst();
        end
        feed.step();
        if (step % 64 == 63) begin
          e.msgs.wait_below(32);
        end
        if (step % quiet_every == quiet_every / 2) begin
          move_instrument();
        end
        if (step % quiet_every == quiet_every - 1) begin
          quiet_point($sformatf("after step %0d", step + 1));
          if (!edge_done) begin
            edge_case();
          end
        end
      end
      quiet_point("at the end");
      quiet();
      e.read_counters(counts);
      traffic_done = 1'b1;
    endtask

    virtual function bit passed(output string why);
      why = "";
      if (sides_compared < instrs.size()) begin
        why = {why, $sformatf(", %0d sides compared", sides_compared)};
      end
      if (!edge_done) begin
        why = {why, ", MODIFY across a level not done"};
      end
      if (hold) begin
        if (bursts != hold_steps.size()) begin
          why = {why, $sformatf(", %0d of %0d hold stretches run", bursts, hold_steps.size())};
        end
        if (stream_sides != 2 * stream.size() * bursts) begin
          why = {why, $sformatf(", %0d stream sides compared", stream_sides)};
        end
        if (drops == 0) begin
          why = {why, $sformatf(", core %0d never dropped a record in a hold stretch", DROP_CORE)};
        end
        if (burst_stalls == 0) begin
          why = {why, ", the trigger never held the link in a hold stretch"};
        end
      end
      return why == "";
    endfunction

    virtual function void report();
      $display("chain: feed of %0d adds, %0d modifies, %0d reduces (%0d over), %0d deletes, %0d lost deletes, %0d sweeps, %0d snapshots, %0d malformed packet ends, %0d instruments moved to a fresh slot",
               feed.adds, feed.modifies, feed.reduces, feed.reduces_over, feed.deletes,
               feed.lost, feed.sweeps, feed.snapshots, feed.malformed_closes, moves);
      report_books();
      if (hold) begin
        $display("chain: %0d hold stretches, %0d stream messages (%0d PUBLISH), %0d map calls, %0d reverse map checks, %0d drops of core %0d, link held %0d of %0d cycles (%0.1f %%), longest stall %0d cycles, %0d one-event batches of two instruments in consecutive cycles",
                 bursts, stream_messages, stream_publishes, map_calls, rmap_checks, drops,
                 DROP_CORE, burst_stalls, burst_cycles,
                 100.0 * real'(burst_stalls) / real'(burst_cycles == 0 ? 1 : burst_cycles),
                 burst_longest, burst_fast);
      end
    endfunction
  endclass

  // The builder's random feed with injected errors on eight instruments,
  // then a snapshot of every marked one and a comparison of all their books
  class chain_error_test extends chain_base;
    tio_obb_tb_test_pkg::feed traffic;
    int unsigned              final_sides;

    function new(
      input env                    e,
      input tio_tb_pkg::apb_master trigger,
      input tio_tb_pkg::beat_sink  sink
    );
      super.new(e, trigger, sink);
      traffic = new(e, ERROR_FIRST, ERROR_COUNT);
      for (int unsigned index = 0; index < ERROR_COUNT; index++) begin
        instrs.push_back(ERROR_FIRST + index);
        slot_of[ERROR_FIRST+index] = index;
      end
    endfunction

    virtual function void close_feed();
      traffic.flush();
    endfunction

    virtual function void recover(input int unsigned instr);
      traffic.snapshot(instr);
    endfunction

    task automatic run();
      int unsigned marked[$];
      int unsigned sides_before;

      // One kernel set, core 0 subscribed to every level
      trigger.kernel(0, 1, 2, 3, 4, 5);
      foreach (instrs[index]) begin
        trigger.map(instrs[index], slot_of[instrs[index]], 0);
        trigger.subscribe(0, slot_of[instrs[index]], ALL_LEVELS, 0, 0, 0);
      end
      trigger.credit(0, ERROR_CREDITS);

      traffic.snapshot_permille = 0;
      traffic.build_all();
      traffic.error_percent = 1;
      for (int unsigned round = 0; round < ERROR_STEPS / 500; round++) begin
        traffic.run(500);
        trigger.credit(0, ERROR_CREDITS);
      end
      traffic.flush();
      e.settle();

      // Snapshots of every posted or marked instrument, then every side
      // must be built, unmarked and equal to the trigger's row
      quiet_point("after the feed");
      quiet();
      sides_before = sides_compared;
      compare_books("after the snapshots", marked);
      final_sides = sides_compared - sides_before;
      e.read_counters(counts);
    endtask

    virtual function bit passed(output string why);
      why = "";
      if (final_sides != 2 * instrs.size()) begin
        why = $sformatf(", %0d of %0d sides compared after the snapshots", final_sides,
                        2 * instrs.size());
      end
      return why == "";
    endfunction

    virtual function void report();
      $display("chain: feed of %0d messages on %0d instruments with injected errors",
               traffic.messages, ERROR_COUNT);
      report_books();
    endfunction
  endclass

endpackage
