// Tests of the order-book builder, selected with +TEST=<name>
package tio_obb_tb_test_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;

  localparam int unsigned LATENCY_TARGET = 14;
  localparam int unsigned WINDOW_TARGET = 64;
  localparam int unsigned CLEAR_HOLD_TARGET = 2 * TB_BUCKETS + 64;

  class test_base;
    string           name;
    int unsigned     min_events;
    int unsigned     min_checks;
    longint unsigned limit;
    env              e;
    int unsigned     counts[NUM_COUNTERS];

    function new(
      input string           name,
      input int unsigned     min_events,
      input int unsigned     min_checks,
      input longint unsigned limit
    );
      this.name       = name;
      this.min_events = min_events;
      this.min_checks = min_checks;
      this.limit      = limit;
    endfunction

    virtual task body();
    endtask

    // Counters
    task automatic snapshot();
      e.read_counters(counts);
    endtask

    task automatic expect_counter(
      input int unsigned index,
      input int unsigned delta,
      input string       what
    );
      int unsigned value;

      e.read_counter(index, value);
      if (value != counts[index] + delta) begin
        fail($sformatf("%s: counter %0d went from %0d to %0d, expected +%0d", what, index,
                       counts[index], value, delta));
      end
    endtask

    // Events, by their place in the log
    function automatic void expect_events(
      input int unsigned mark,
      input int unsigned count,
      input string       what
    );
      if (beats.size() != mark + count) begin
        fail($sformatf("%s: %0d events, %0d expected", what, beats.size() - mark, count));
      end
    endfunction

    function automatic void check_event(
      input int unsigned     index,
      input event_opcode_e   opcode,
      input side_e           side,
      input int unsigned     level,
      input int unsigned     qty,
      input int unsigned     instr,
      input longint unsigned seq,
      input bit              last,
      input string           what
    );
      if (index >= beats.size()) begin
        fail($sformatf("%s: event %0d missing", what, index));
        return;
      end
      if (ev_opcode(beats[index]) != opcode || ev_side(beats[index]) != side ||
          ev_level(beats[index]) != level || ev_qty(beats[index]) != qty ||
          ev_instr(beats[index]) != instr || ev_seq(beats[index]) != seq[SEQ_W-1:0] ||
          beats[index].last != last) begin
        fail($sformatf("%s: got %s, expected %s side %0d level %0d qty %0d instr %0d seq 0x%0h%s",
                       what, beat_text(beats[index]), opcode.name(), side, level, qty, instr, seq,
                       last ? " last" : ""));
      end
    endfunction

    // The 32 events of a PUBLISH whose book is empty but for the given
    // quantities of level 0
    function automatic void check_publish(
      input int unsigned     mark,
      input int unsigned     instr,
      input longint unsigned seq,
      input int unsigned     bid_top,
      input int unsigned     ask_top,
      input string           what
    );
      int unsigned qty;

      for (int unsigned index = 0; index < PUBLISH_EVENTS; index++) begin
        qty = 0;
        if (index == 0) begin
          qty = bid_top;
        end else if (index == NUM_EVENT_LEVELS) begin
          qty = ask_top;
        end
        check_event(mark + index, EV_RESYNC, side_e'(index / NUM_EVENT_LEVELS),
                    index % NUM_EVENT_LEVELS, qty, instr, seq, index == PUBLISH_EVENTS - 1,
                    $sformatf("%s event %0d", what, index));
      end
    endfunction

    task automatic check_book(
      input int unsigned instr,
      input side_e       side,
      input int unsigned n,
      input int unsigned deep,
      input bit          unbuilt,
      input bit          marked,
      input bit          posted,
      input string       what
    );
      book_t copy;

      e.book(instr, side, copy);
      if (copy.n != n || copy.deep != deep || copy.unbuilt != unbuilt || copy.marked != marked ||
          copy.posted != posted) begin
        fail($sformatf("%s: instrument %0d side %0d has N=%0d D=%0d unbuilt=%0d marked=%0d posted=%0d, expected %0d %0d %0d %0d %0d",
                       what, instr, side, copy.n, copy.deep, copy.unbuilt, copy.marked,
                       copy.posted, n, deep, unbuilt, marked, posted));
      end
    endtask

    task automatic check_order(
      input longint unsigned order_id,
      input bit              found,
      input int unsigned     instr,
      input string           what
    );
      order_t info;

      e.order(order_id, info);
      if (info.found != found || (found && info.instr != instr)) begin
        fail($sformatf("%s: order 0x%0h found=%0d instr %0d, expected found=%0d instr %0d", what,
                       order_id, info.found, info.instr, found, instr));
      end
    endtask

    task automatic read_status(output logic [APB_DATA_W-1:0] status);
      e.apb.read_ok(REG_STATUS, status);
    endtask

    task automatic expect_recovery_level(
      input int unsigned level,
      input string       what
    );
      logic [APB_DATA_W-1:0] status;

      read_status(status);
      if (int'(status[12:8]) != level) begin
        fail($sformatf("%s: RECOVERY_LEVEL %0d, expected %0d", what, status[12:8], level));
      end
    endtask

    task automatic enable_irq();
      e.apb.write_ok(REG_CTRL, 32'h1);
    endtask
  endclass

  // Order feed with state: live orders by instrument, prices around a best
  // that moves, hot and cold instruments, snapshots and injected errors
  typedef struct {
    int unsigned instr;
    side_e       side;
    int unsigned price;
    int unsigned qty;
  } live_t;

  class feed;
    env              e;
    live_t           live[longint unsigned];
    longint unsigned by_instr[int unsigned][$];
    int unsigned     place[longint unsigned];
    int unsigned     mid[int unsigned];
    int unsigned     first_instr;
    int unsigned     instruments;
    int unsigned     hot_count;
    int unsigned     hot_percent;
    int unsigned     per_instr_cap;
    int unsigned     add_percent;
    int unsigned     modify_percent;
    int unsigned     reduce_percent;
    int unsigned     error_percent;
    int unsigned     snapshot_permille;
    int unsigned     snapshot_size;
    int unsigned     packet_mean;
    int unsigned     price_spread;
    int unsigned     clear_period;
    bit              sequential_ids;
    longint unsigned next_id;
    longint unsigned slots;
    longint unsigned messages;
    longint unsigned slots_at_clear;
    int unsigned     clears;
    bit              pending_valid;
    msg_t            pending;
    bit              stop;

    function new(
      input env          e,
      input int unsigned first_instr,
      input int unsigned instruments
    );
      this.e            = e;
      this.first_instr  = first_instr;
      this.instruments  = instruments;
      hot_count         = instruments >= 8 ? 4 : 1;
      hot_percent       = 50;
      per_instr_cap     = 160;
      add_percent       = 40;
      modify_percent    = 25;
      reduce_percent    = 15;
      error_percent     = 2;
      snapshot_permille = 2;
      snapshot_size     = 12;
      packet_mean       = 3;
      price_spread      = 40;
      clear_period      = 0;
      sequential_ids    = 1'b0;
      next_id           = 64'h0000_0100_0000_0000;
      for (int unsigned index = 0; index < instruments; index++) begin
        mid[first_instr+index] = 100_000 + 1000 * index;
      end
    endfunction

    function automatic int unsigned live_count();
      return live.size();
    endfunction

    function automatic int unsigned pick_instr();
      if (hot_count != 0 && $urandom_range(99, 0) < hot_percent) begin
        return first_instr + $urandom_range(hot_count - 1, 0);
      end
      return first_instr + $urandom_range(instruments - 1, 0);
    endfunction

    // Distance from the best, mostly close to it
    function automatic int unsigned distance();
      int unsigned value;

      value = $urandom_range(price_spread, 1);
      if ($urandom_range(3, 0) != 0) begin
        value = (value + 3) / 4;
      end
      return value;
    endfunction

    function automatic int unsigned price_for(
      input int unsigned instr,
      input side_e       side
    );
      if (!mid.exists(instr)) begin
        mid[instr] = 100_000;
      end
      if ($urandom_range(15, 0) == 0) begin
        mid[instr] = $urandom_range(1, 0) ? mid[instr] + 1 : mid[instr] - 1;
      end
      return side == SIDE_BID ? mid[instr] - distance() : mid[instr] + distance();
    endfunction

    function automatic int unsigned draw_qty();
      return $urandom_range(3, 0) == 0 ? $urandom_range(5000, 1) : $urandom_range(100, 1);
    endfunction

    function automatic longint unsigned new_id();
      longint unsigned order_id;

      if (sequential_ids) begin
        order_id = next_id;
        next_id++;
        return order_id;
      end
      do begin
        order_id = {$urandom, $urandom};
      end while (live.exists(order_id));
      return order_id;
    endfunction

    // Stream order of emitted messages: the one before is pushed when the
    // next comes, so that the packet end can be placed on any of them
    function automatic void emit(
      input msg_t msg,
      input bit   close = 1'b0
    );
      if (pending_valid) begin
        void'(e.send(pending, packet_mean <= 1 || $urandom_range(packet_mean - 1, 0) == 0, 0));
      end
      pending       = msg;
      pending_valid = 1'b1;
      slots += slot_cost(message_data(msg, 1'b0), 1'b1);
      messages++;
      if (close) begin
        flush();
      end
    endfunction

    function automatic void flush();
      if (pending_valid) begin
        void'(e.send(pending, 1'b1, 0));
        pending_valid = 1'b0;
      end
    endfunction

    function automatic void track_add(
      input longint unsigned order_id,
      input live_t           item
    );
      live[order_id] = item;
      if (!by_instr.exists(item.instr)) begin
        by_instr[item.instr] = {};
      end
      place[order_id] = by_instr[item.instr].size();
      by_instr[item.instr].push_back(order_id);
    endfunction

    function automatic void track_remove(input longint unsigned order_id);
      int unsigned     instr;
      int unsigned     index;
      longint unsigned moved;

      instr = live[order_id].instr;
      index = place[order_id];
      moved = by_instr[instr][by_instr[instr].size()-1];
      by_instr[instr][index] = moved;
      place[moved] = index;
      void'(by_instr[instr].pop_back());
      live.delete(order_id);
      place.delete(order_id);
    endfunction

    function automatic bit pick_order(
      input  int unsigned     instr,
      output longint unsigned order_id
    );
      if (!by_instr.exists(instr) || by_instr[instr].size() == 0) begin
        return 1'b0;
      end
      order_id = by_instr[instr][$urandom_range(by_instr[instr].size() - 1, 0)];
      return 1'b1;
    endfunction

    // Messages
    function automatic void add(input int unsigned instr);
      live_t           item;
      longint unsigned order_id;

      item.instr = instr;
      item.side  = side_e'($urandom_range(1, 0));
      item.price = price_for(instr, item.side);
      item.qty   = draw_qty();
      order_id   = new_id();
      emit(e.make(MSG_ADD, instr, item.side, order_id, item.price, item.qty));
      track_add(order_id, item);
    endfunction

    function automatic void modify(input longint unsigned order_id);
      live_t item;

      item = live[order_id];
      if ($urandom_range(1, 0) == 0) begin
        item.price = price_for(item.instr, item.side);
      end
      item.qty = draw_qty();
      emit(e.make(MSG_MODIFY, item.instr, side_e'($urandom_range(1, 0)), order_id, item.price,
                  item.qty));
      live[order_id] = item;
    endfunction

    function automatic void reduce(input longint unsigned order_id);
      live_t       item;
      int unsigned qty;

      item = live[order_id];
      qty  = $urandom_range(2, 0) == 0 ? item.qty : $urandom_range(item.qty, 1);
      emit(e.make(MSG_REDUCE, item.instr, side_e'($urandom_range(1, 0)), order_id, $urandom, qty));
      if (qty == item.qty) begin
        track_remove(order_id);
      end else begin
        live[order_id].qty = item.qty - qty;
      end
    endfunction

    function automatic void delete_order(input longint unsigned order_id);
      emit(e.make(MSG_DELETE, live[order_id].instr, side_e'($urandom_range(1, 0)), order_id,
                  $urandom, $urandom));
      track_remove(order_id);
    endfunction

    function automatic void clear(input int unsigned instr);
      emit(e.make(MSG_CLEAR, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom}, $urandom,
                  $urandom));
      while (by_instr.exists(instr) && by_instr[instr].size() != 0) begin
        track_remove(by_instr[instr][0]);
      end
    endfunction

    function automatic void publish(input int unsigned instr);
      emit(e.make(MSG_PUBLISH, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom},
                  $urandom, $urandom));
    endfunction

    // CLEAR, the book again and PUBLISH, as a feed handler recovers
    function automatic void snapshot(input int unsigned instr);
      clear(instr);
      for (int unsigned index = 0; index < snapshot_size; index++) begin
        add(instr);
      end
      publish(instr);
    endfunction

    // One injected error, of a kind drawn at random
    function automatic void error();
      longint unsigned order_id;
      int unsigned     instr;
      msg_t            msg;

      instr = pick_instr();
      case ($urandom_range(5, 0))
        0: begin
          emit(e.make(MSG_MODIFY, instr, SIDE_BID, new_id(), price_for(instr, SIDE_BID), 1));
        end
        1: begin
          emit(e.make(MSG_DELETE, instr, SIDE_BID, new_id(), $urandom, $urandom));
        end
        2: begin
          if (pick_order(instr, order_id)) begin
            emit(e.make(MSG_ADD, pick_instr(), side_e'($urandom_range(1, 0)), order_id,
                        price_for(instr, SIDE_ASK), draw_qty()));
          end
        end
        3: begin
          if (pick_order(instr, order_id)) begin
            emit(e.make(MSG_REDUCE, instr, SIDE_BID, order_id, $urandom,
                        live[order_id].qty + $urandom_range(100, 1)));
            track_remove(order_id);
          end
        end
        4: begin
          msg = e.make(4'($urandom_range(15, 8)), instr, SIDE_BID, new_id(), 1, 1);
          emit(msg);
        end
        default: begin
          msg = e.make(MSG_ADD, instr, SIDE_ASK, new_id(), price_for(instr, SIDE_ASK), 0);
          emit(msg);
        end
      endcase
    endfunction

    // One step of the feed
    function automatic void step();
      int unsigned     instr;
      int unsigned     draw;
      longint unsigned order_id;

      if (clear_period != 0 && slots - slots_at_clear >= clear_period) begin
        slots_at_clear = slots;
        clears++;
        clear(pick_instr());
        return;
      end
      if (snapshot_permille != 0 && $urandom_range(999, 0) < snapshot_permille) begin
        snapshot(pick_instr());
        return;
      end
      if (error_percent != 0 && $urandom_range(99, 0) < error_percent) begin
        error();
        return;
      end
      instr = pick_instr();
      draw  = $urandom_range(99, 0);
      if (!pick_order(instr, order_id) ||
          (draw < add_percent && by_instr[instr].size() < per_instr_cap)) begin
        add(instr);
      end else if (draw < add_percent + modify_percent) begin
        modify(order_id);
      end else if (draw < add_percent + modify_percent + reduce_percent) begin
        reduce(order_id);
      end else begin
        delete_order(order_id);
      end
    endfunction

    // Runs count steps, keeping the driver's queue short. A stop from
    // another thread ends it without sending the held message.
    task automatic run(input int unsigned count);
      for (int unsigned index = 0; index < count; index++) begin
        if (stop) begin
          return;
        end
        step();
        if (index % 64 == 63) begin
          e.msgs.wait_below(32);
        end
      end
      flush();
    endtask

    // Forgets every order, after a reset or CLEAR_ALL
    function automatic void forget();
      live.delete();
      by_instr.delete();
      place.delete();
      pending_valid = 1'b0;
      stop          = 1'b0;
    endfunction

    // A PUBLISH of every instrument of the feed, each closing its packet
    task automatic build_all();
      for (int unsigned index = 0; index < instruments; index++) begin
        publish(first_instr + index);
        flush();
        if (index % 16 == 15) begin
          e.msgs.wait_below(8);
        end
      end
      e.settle();
    endtask
  endclass

  `include "tio_obb_tb_tests_book.svh"
  `include "tio_obb_tb_tests_errors.svh"
  `include "tio_obb_tb_tests_flow.svh"
  `include "tio_obb_tb_tests_random.svh"
  `include "tio_obb_tb_tests_cover.svh"
  `include "tio_obb_tb_tests_rate.svh"
  `include "tio_obb_tb_tests_recovery.svh"
  `include "tio_obb_tb_tests_review.svh"
  `include "tio_obb_tb_tests_windows.svh"
  `include "tio_obb_tb_tests_collisions.svh"

  function automatic test_base create_test(input string name);
    test_base tests[$];

    begin
      test_smoke                 smoke = new();
      test_opcodes               opcodes = new();
      test_level_cases           level_cases = new();
      test_full_row              full_row = new();
      test_modify_exhaustion     modify_exhaustion = new();
      test_errors_order          errors_order = new();
      test_errors_level          errors_level = new();
      test_malformed             malformed = new();
      test_unbuilt_errors        unbuilt_errors = new();
      test_recovery_overflow     recovery_overflow = new();
      test_clear_list            clear_list = new();
      test_back_to_back          back_to_back = new();
      test_publish_clear_traffic publish_clear_traffic = new();
      test_publish_packets       publish_packets = new();
      test_clear_all             clear_all = new();
      test_windows_traffic       windows_traffic = new();
      test_backpressure          backpressure_random = new("backpressure_random", 40, 0, 0);
      test_backpressure          backpressure_long = new("backpressure_long", 95, 8000, 5000);
      test_reset_traffic         reset_traffic = new();
      test_registers             registers = new();
      test_random_feed           random_feed = new();
      test_throughput            throughput = new();
      test_latency               latency = new();
      test_capacity              capacity_random = new("capacity_random", 1'b0);
      test_capacity              capacity_sequential = new("capacity_sequential", 1'b1);
      test_recovery_burst        recovery_burst = new();
      test_window_rate           window_rate = new();
      test_sweep_blocked         sweep_blocked = new();
      test_recovery_meets        recovery_meets = new();
      test_recovery_race         recovery_race = new();
      test_clear_leave           clear_leave = new();
      test_review_clear_hold_polls review_clear_hold_polls = new();
      test_review_clear_burst    review_clear_burst = new();
      test_review_clear_round_edge review_clear_round_edge = new();
      test_review_window_edges   review_window_edges = new();
      test_review_publish_stall  review_publish_stall = new();
      test_review_full_after_clear review_full_after_clear = new();
      test_review_clear_all_windows review_clear_all_windows = new();
      test_review_sweep_meets_add review_sweep_meets_add = new();
      test_recovery_slots        recovery_slots = new();
      test_book_sel_fields       book_sel_fields = new();
      test_window_malformed      window_malformed = new();
      test_collide_bucket        collide_bucket = new();
      test_collide_dead          collide_dead = new();
      test_collide_sweep         collide_sweep = new();
      test_collide_rows          collide_rows = new();
      test_collide_random        collide_random = new();

      tests = '{smoke, opcodes, level_cases, full_row, modify_exhaustion, errors_order,
                errors_level, malformed, unbuilt_errors, recovery_overflow, clear_list,
                back_to_back, publish_clear_traffic, publish_packets, clear_all, windows_traffic,
                backpressure_random, backpressure_long, reset_traffic, registers, random_feed,
                throughput, latency, capacity_random, capacity_sequential, recovery_burst,
                sweep_blocked, recovery_meets, window_rate, recovery_race, clear_leave,
                review_clear_hold_polls, review_clear_burst, review_clear_round_edge,
                review_window_edges, review_publish_stall, review_full_after_clear,
                review_clear_all_windows, review_sweep_meets_add, recovery_slots, book_sel_fields,
                window_malformed, collide_bucket, collide_dead, collide_sweep, collide_rows,
                collide_random};
    end
    foreach (tests[index]) begin
      if (tests[index].name == name) begin
        return tests[index];
      end
    end
    return null;
  endfunction

endpackage
