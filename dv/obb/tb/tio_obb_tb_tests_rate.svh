// Message rate while window writes wait back to back
class test_window_rate extends test_base;
  localparam int unsigned FIRST = 1200;
  localparam int unsigned COUNT = 64;
  localparam int unsigned MESSAGES = 20_000;
  localparam int unsigned MIN_WRITES = MESSAGES / 20;

  function new();
    super.new("window_rate", 2000, 2000, 600_000);
  endfunction

  virtual task body();
    feed             traffic;
    bit              done;
    int unsigned     writes;
    longint unsigned order_id;
    longint unsigned took;
    longint unsigned worst;
    longint unsigned cycles;
    longint unsigned slots;
    longint unsigned bound;

    // Only one-slot messages and no CLEAR, so that every stall of the input
    // is a maintenance slot for a window write
    traffic                   = new(e, FIRST, COUNT);
    traffic.modify_percent    = 0;
    traffic.error_percent     = 0;
    traffic.snapshot_permille = 0;
    traffic.build_all();
    traffic.run(2000);
    e.settle();

    accept_count = 0;
    slot_count   = 0;
    writes       = 0;
    worst        = 0;
    done         = 1'b0;
    fork
      begin
        traffic.run(MESSAGES);
        e.msgs.wait_idle();
        done = 1'b1;
      end
      begin
        while (!done) begin
          if (writes % 2 == 0) begin
            e.select_book(FIRST + $urandom_range(COUNT - 1, 0), side_e'($urandom_range(1, 0)));
          end else begin
            if (!traffic.pick_order(FIRST + $urandom_range(COUNT - 1, 0), order_id)) begin
              order_id = {$urandom, $urandom};
            end
            e.lookup(order_id);
          end
          e.cycles(1);
          took   = apb_done_cycle - apb_setup_cycle;
          worst  = took > worst ? took : worst;
          writes = writes + 1;
        end
      end
    join
    e.settle();

    // One maintenance slot in every MAINT_INTERVAL, rounded up, and one
    // interval of margin
    cycles = last_accept_cycle - first_accept_cycle;
    slots  = slot_count;
    bound  = (2 * MAINT_INTERVAL * slots + MAINT_INTERVAL - 2) / (MAINT_INTERVAL - 1);
    bound  = bound + 2 * MAINT_INTERVAL;
    $display("window_rate: %0d slots in %0d cycles, bound %0d, %0d window writes within %0d cycles",
             slots, cycles, bound, writes, worst);
    if (accept_count != MESSAGES) begin
      fail($sformatf("%0d messages taken, %0d sent", accept_count, MESSAGES));
    end
    if (writes < MIN_WRITES) begin
      fail($sformatf("only %0d window writes during the feed, fewer than %0d", writes, MIN_WRITES));
    end
    if (cycles > bound) begin
      fail($sformatf("%0d cycles for %0d slots, more than %0d", cycles, slots, bound));
    end
    if (worst > WINDOW_TARGET) begin
      fail($sformatf("a window write took %0d cycles, more than %0d", worst, WINDOW_TARGET));
    end
  endtask
endclass
