// Testbench components for the order-book builder
package tio_obb_tb_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;

  `include "tio_obb_model_dpi.svh"

  // Sizes of the block under test
  localparam int unsigned TB_INSTRUMENTS = NUM_INSTR;
  localparam int unsigned TB_BUCKETS = NUM_BUCKETS;
  localparam int unsigned TB_BUCKET_W = $clog2(TB_BUCKETS);
  localparam int unsigned SWEEP_CYCLES = TB_INSTRUMENTS > TB_BUCKETS ? TB_INSTRUMENTS : TB_BUCKETS;
  localparam int unsigned PUBLISH_EVENTS = 2 * NUM_EVENT_LEVELS;
  localparam int unsigned QTY_MAX = 32'hFFFF_FFFF;
  localparam int unsigned EVENT_QTY_MAX = (1 << EVENT_QTY_W) - 1;

  typedef struct {
    logic [OPCODE_W-1:0] opcode;
    side_e               side;
    int unsigned         instr;
    longint unsigned     seq;
    longint unsigned     order_id;
    int unsigned         price;
    int unsigned         qty;
  } msg_t;

  typedef struct {
    longint unsigned      cycle;
    logic [M_TDATA_W-1:0] data;
    bit                   last;
  } beat_t;

  typedef struct {
    longint unsigned      cycle;
    logic [S_TDATA_W-1:0] data;
    bit                   last;
  } accept_t;

  typedef struct {
    int unsigned n;
    int unsigned deep;
    bit          unbuilt;
    bit          marked;
    bit          posted;
    int unsigned price[NUM_EVENT_LEVELS];
    int unsigned qty[NUM_EVENT_LEVELS];
    int unsigned count[NUM_EVENT_LEVELS];
  } book_t;

  typedef struct {
    bit          found;
    int unsigned bank;
    side_e       side;
    int unsigned instr;
    int unsigned price;
    int unsigned qty;
  } order_t;

  // Shared log, written by the monitor in tb_obb
  longint unsigned cycle_count;
  longint unsigned release_cycle;
  longint unsigned first_ready_cycle;
  bit              out_of_reset;
  bit              ready_seen;
  longint unsigned cycle_limit;
  int unsigned     sv_errors;
  bit              keep_log = 1'b1;
  beat_t           beats[$];
  accept_t         accepted[$];
  longint unsigned beat_count;
  longint unsigned accept_count;
  longint unsigned slot_count;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned input_hold;
  longint unsigned input_hold_max;
  longint unsigned ready_low;
  longint unsigned ready_low_max;
  longint unsigned apb_setup_cycle;
  longint unsigned apb_done_cycle;
  longint unsigned irq_cycles;

  function automatic void fail(input string message);
    sv_errors++;
    $display("ERROR %s (cycle %0d)", message, cycle_count);
  endfunction

  // Message fields
  function automatic logic [S_TDATA_W-1:0] message_data(
    input msg_t msg,
    input bit   junk
  );
    logic [S_TDATA_W-1:0] data;

    data = '0;
    if (junk) begin
      for (int word = 0; word < S_TDATA_W / 32; word++) begin
        data[32*word+:32] = $urandom;
      end
    end
    data[MSG_OPCODE_LSB+:OPCODE_W]    = msg.opcode;
    data[MSG_SIDE_BIT]                = msg.side;
    data[MSG_INSTR_LSB+:MSG_INSTR_W]  = msg.instr[MSG_INSTR_W-1:0];
    data[MSG_SEQ_LSB+:SEQ_W]          = msg.seq[SEQ_W-1:0];
    data[MSG_ORDER_ID_LSB+:ORDER_ID_W] = msg.order_id;
    data[MSG_PRICE_LSB+:PRICE_W]      = msg.price;
    data[MSG_QTY_LSB+:QTY_W]          = msg.qty;
    return data;
  endfunction

  function automatic bit malformed(input logic [S_TDATA_W-1:0] data);
    logic [OPCODE_W-1:0] opcode;
    int unsigned         instr;
    int unsigned         qty;

    opcode = data[MSG_OPCODE_LSB+:OPCODE_W];
    instr  = int'(data[MSG_INSTR_LSB+:MSG_INSTR_W]);
    qty    = data[MSG_QTY_LSB+:QTY_W];
    if (opcode < MSG_ADD || opcode > MSG_CLEAR_ALL) begin
      return 1'b1;
    end
    if (opcode != MSG_CLEAR_ALL && instr >= TB_INSTRUMENTS) begin
      return 1'b1;
    end
    return (opcode == MSG_ADD || opcode == MSG_MODIFY || opcode == MSG_REDUCE) && qty == 0;
  endfunction

  // Slots that an accepted message takes, as the rate rules count them
  function automatic int unsigned slot_cost(
    input logic [S_TDATA_W-1:0] data,
    input bit                   last
  );
    logic [OPCODE_W-1:0] opcode;

    opcode = data[MSG_OPCODE_LSB+:OPCODE_W];
    if (malformed(data)) begin
      return last ? 1 : 0;
    end
    return (opcode == MSG_MODIFY || opcode == MSG_PUBLISH) ? 2 : 1;
  endfunction

  // Level event fields
  function automatic int unsigned ev_opcode(input beat_t beat);
    return int'(beat.data[EV_OPCODE_LSB+:2]);
  endfunction

  function automatic int unsigned ev_side(input beat_t beat);
    return int'(beat.data[EV_SIDE_BIT]);
  endfunction

  function automatic int unsigned ev_level(input beat_t beat);
    return int'(beat.data[EV_LEVEL_LSB+:LEVEL_W]);
  endfunction

  function automatic int unsigned ev_qty(input beat_t beat);
    return int'(beat.data[EV_QTY_LSB+:EVENT_QTY_W]);
  endfunction

  function automatic int unsigned ev_instr(input beat_t beat);
    return int'(beat.data[EV_INSTR_LSB+:INSTR_W]);
  endfunction

  function automatic longint unsigned ev_seq(input beat_t beat);
    return longint'(beat.data[EV_SEQ_LSB+:SEQ_W]);
  endfunction

  function automatic string beat_text(input beat_t beat);
    string names[4] = '{"update", "insert", "delete", "resync"};

    return $sformatf("%s side %0d level %0d qty %0d instr %0d seq 0x%0h%s", names[ev_opcode(beat)],
                     ev_side(beat), ev_level(beat), ev_qty(beat), ev_instr(beat), ev_seq(beat),
                     beat.last ? " last" : "");
  endfunction

  // Hash mix of the specification: four Feistel rounds with the bank's
  // keys, then the fold into W-bit pieces
  function automatic logic [31:0] rotl32(
    input logic [31:0] value,
    input int unsigned count
  );
    return (value << count) | (value >> (32 - count));
  endfunction

  function automatic logic [31:0] mix_round(input logic [31:0] value);
    return (rotl32(value, 1) & rotl32(value, 8)) ^ rotl32(value, 2);
  endfunction

  function automatic logic [31:0] mix_key(
    input int unsigned bank,
    input int unsigned round
  );
    return bank == 0 ? MIX_KEYS_BANK0[round] : MIX_KEYS_BANK1[round];
  endfunction

  function automatic logic [63:0] spec_mix(
    input int unsigned     bank,
    input longint unsigned order_id
  );
    logic [31:0] left;
    logic [31:0] right;
    logic [31:0] next;

    left  = order_id[63:32];
    right = order_id[31:0];
    for (int unsigned round = 0; round < MIX_ROUNDS; round++) begin
      next  = left ^ mix_round(right) ^ mix_key(bank, round);
      left  = right;
      right = next;
    end
    return {left, right};
  endfunction

  // The id whose mix in the bank is x
  function automatic longint unsigned spec_unmix(
    input int unsigned bank,
    input logic [63:0] x
  );
    logic [31:0] left;
    logic [31:0] right;
    logic [31:0] previous;

    left  = x[63:32];
    right = x[31:0];
    for (int round = MIX_ROUNDS - 1; round >= 0; round--) begin
      previous = right ^ mix_round(left) ^ mix_key(bank, round);
      right    = left;
      left     = previous;
    end
    return {left, right};
  endfunction

  function automatic int unsigned fold(
    input logic [63:0] x,
    input int unsigned buckets
  );
    int unsigned width;
    int unsigned bucket;

    width  = $clog2(buckets);
    bucket = 0;
    for (int unsigned pos = 0; pos < 64; pos += width) begin
      bucket = bucket ^ int'((x >> pos) & ((64'd1 << width) - 1));
    end
    return bucket;
  endfunction

  function automatic int unsigned spec_bucket(
    input int unsigned     bank,
    input longint unsigned order_id,
    input int unsigned     buckets
  );
    return fold(spec_mix(bank, order_id), buckets);
  endfunction

  // Register addresses
  function automatic logic [APB_ADDR_W-1:0] counter_reg(input int unsigned index);
    return REG_COUNT_BASE + APB_ADDR_W'(4 * index);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] book_level_reg(
    input int unsigned level,
    input int unsigned word
  );
    return REG_BOOK_LEVEL_BASE + APB_ADDR_W'(BOOK_LEVEL_STRIDE * level + 4 * word);
  endfunction

  // APB4 master
  class apb_master extends tio_apb_pkg::tio_apb_master #(virtual tio_obb_tb_apb_if, APB_ADDR_W, APB_DATA_W);
    function new(input virtual tio_obb_tb_apb_if vif);
      super.new(vif);
    endfunction

    virtual function void error(input string message);
      fail(message);
    endfunction

    // The block ignores PSTRB, so every transfer drives a random one
    virtual function logic [3:0] strobe(
      input bit         write,
      input logic [3:0] strb
    );
      return 4'($urandom);
    endfunction

    task automatic transfer(
      input  bit                    write,
      input  logic [APB_ADDR_W-1:0] addr,
      input  logic [APB_DATA_W-1:0] wdata,
      output logic [APB_DATA_W-1:0] rdata,
      output logic                  slverr,
      output bit                    done
    );
      access(write, addr, wdata, 4'hF, rdata, slverr, done);
    endtask
  endclass

  // Message driver
  typedef struct {
    logic [S_TDATA_W-1:0] data;
    bit                   last;
    int unsigned          gap;
  } stream_item_t;

  class msg_driver;
    virtual tio_obb_tb_msg_if vif;
    stream_item_t             items[$];
    bit                       busy;
    bit                       abort;
    int unsigned              gap_percent;
    int unsigned              gap_max;

    function new(input virtual tio_obb_tb_msg_if vif);
      this.vif    = vif;
      gap_percent = 0;
      gap_max     = 1;
    endfunction

    function automatic int unsigned draw_gap();
      if (gap_percent == 0 || $urandom_range(99, 0) >= gap_percent) begin
        return 0;
      end
      return $urandom_range(gap_max, 1);
    endfunction

    function automatic void push(
      input logic [S_TDATA_W-1:0] data,
      input bit                   last,
      input int                   gap
    );
      stream_item_t item;

      item.data = data;
      item.last = last;
      item.gap  = gap < 0 ? draw_gap() : gap;
      items.push_back(item);
    endfunction

    task automatic drive_idle();
      vif.tvalid <= 1'b0;
      for (int word = 0; word < S_TDATA_W / 32; word++) begin
        vif.tdata[32*word+:32] <= $urandom;
      end
      vif.tlast <= 1'($urandom);
      @(posedge vif.i_clk);
    endtask

    task automatic run();
      stream_item_t item;

      forever begin
        if (items.size() == 0) begin
          abort = 1'b0;
          drive_idle();
        end else begin
          item = items.pop_front();
          busy = 1'b1;
          repeat (item.gap) begin
            drive_idle();
          end

          if (!abort) begin
            vif.tvalid <= 1'b1;
            vif.tdata  <= item.data;
            vif.tlast  <= item.last;
            do begin
              @(posedge vif.i_clk);
            end while (vif.tready !== 1'b1 && !abort);
          end
          busy = 1'b0;
        end
      end
    endtask

    // Drops every queued message and the one on the port, for a reset
    function automatic void flush();
      items.delete();
      abort = 1'b1;
    endfunction

    task automatic wait_idle();
      while (items.size() != 0 || busy) begin
        @(posedge vif.i_clk);
      end
    endtask

    // Keeps at most the given number of messages queued ahead of the port
    task automatic wait_below(input int unsigned count);
      while (items.size() > count) begin
        @(posedge vif.i_clk);
      end
    endtask
  endclass

  // Event stream sink: a random ready, and optional long stalls every
  // stall_period cycles
  class event_sink;
    virtual tio_obb_tb_event_if vif;
    int unsigned                ready_percent;
    int unsigned                stall_period;
    int unsigned                stall_length;

    function new(input virtual tio_obb_tb_event_if vif);
      this.vif      = vif;
      ready_percent = 100;
      stall_period  = 0;
      stall_length  = 0;
    endfunction

    task automatic run();
      bit          ready;
      int unsigned phase;

      phase = 0;
      forever begin
        ready = ready_percent >= 100 || $urandom_range(99, 0) < ready_percent;
        if (stall_period != 0) begin
          phase = (phase + 1) % stall_period;
          if (phase < stall_length) begin
            ready = 1'b0;
          end
        end
        vif.tready <= ready;
        @(posedge vif.i_clk);
      end
    endtask
  endclass

  // Components of one test run
  class env;
    apb_master                  apb;
    msg_driver                  msgs;
    event_sink                  sink;
    virtual tio_obb_tb_msg_if   clock_vif;
    virtual tio_obb_tb_ctl_if   ctl_vif;
    longint unsigned            seq;
    bit                         junk;

    // Cycles from the last handshake until its events are known to the
    // model, with margin over the latency target
    localparam int unsigned SETTLE_CYCLES = 40;

    function new(
      input virtual tio_obb_tb_ctl_if   ctl_vif,
      input virtual tio_obb_tb_apb_if   apb_vif,
      input virtual tio_obb_tb_msg_if   msg_vif,
      input virtual tio_obb_tb_event_if event_vif
    );
      apb          = new(apb_vif);
      msgs         = new(msg_vif);
      sink         = new(event_vif);
      clock_vif    = msg_vif;
      this.ctl_vif = ctl_vif;
      junk         = 1'b1;
      // Start below 2^32 so that the sequence numbers cross a word boundary
      seq          = 64'hFFFF_FF00;
    endfunction

    task automatic start();
      ctl_vif.rst_n <= 1'b0;
      apb.start();
      fork
        msgs.run();
        sink.run();
      join_none
    endtask

    task automatic cycles(input int unsigned count);
      repeat (count) begin
        @(posedge clock_vif.i_clk);
      end
    endtask

    // Messages. Each takes the next sequence number, which is returned.
    function automatic longint unsigned send(
      input msg_t msg,
      input bit   last,
      input int   gap = -1
    );
      seq += 1;
      msg.seq = seq;
      msgs.push(message_data(msg, junk), last, gap);
      return seq;
    endfunction

    function automatic msg_t make(
      input logic [OPCODE_W-1:0] opcode,
      input int unsigned         instr,
      input side_e               side,
      input longint unsigned     order_id,
      input int unsigned         price,
      input int unsigned         qty
    );
      msg_t msg;

      msg.opcode   = opcode;
      msg.instr    = instr;
      msg.side     = side;
      msg.order_id = order_id;
      msg.price    = price;
      msg.qty      = qty;
      msg.seq      = 0;
      return msg;
    endfunction

    function automatic longint unsigned add(
      input int unsigned     instr,
      input side_e           side,
      input longint unsigned order_id,
      input int unsigned     price,
      input int unsigned     qty,
      input bit              last = 1'b1,
      input int              gap = -1
    );
      return send(make(MSG_ADD, instr, side, order_id, price, qty), last, gap);
    endfunction

    function automatic longint unsigned modify(
      input int unsigned     instr,
      input longint unsigned order_id,
      input int unsigned     price,
      input int unsigned     qty,
      input bit              last = 1'b1,
      input int              gap = -1
    );
      return send(make(MSG_MODIFY, instr, side_e'($urandom_range(1, 0)), order_id, price, qty),
                  last, gap);
    endfunction

    function automatic longint unsigned reduce(
      input int unsigned     instr,
      input longint unsigned order_id,
      input int unsigned     qty,
      input bit              last = 1'b1,
      input int              gap = -1
    );
      return send(make(MSG_REDUCE, instr, side_e'($urandom_range(1, 0)), order_id, $urandom, qty),
                  last, gap);
    endfunction

    function automatic longint unsigned delete_order(
      input int unsigned     instr,
      input longint unsigned order_id,
      input bit              last = 1'b1,
      input int              gap = -1
    );
      return send(make(MSG_DELETE, instr, side_e'($urandom_range(1, 0)), order_id, $urandom,
                       $urandom), last, gap);
    endfunction

    function automatic longint unsigned clear(
      input int unsigned instr,
      input bit          last = 1'b1,
      input int          gap = -1
    );
      return send(make(MSG_CLEAR, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom},
                       $urandom, $urandom), last, gap);
    endfunction

    function automatic longint unsigned publish(
      input int unsigned instr,
      input bit          last = 1'b1,
      input int          gap = -1
    );
      return send(make(MSG_PUBLISH, instr, side_e'($urandom_range(1, 0)), {$urandom, $urandom},
                       $urandom, $urandom), last, gap);
    endfunction

    // INSTR of a CLEAR_ALL is ignored, so it carries any value
    function automatic longint unsigned clear_all(
      input bit last = 1'b1,
      input int gap = -1
    );
      return send(make(MSG_CLEAR_ALL, $urandom_range(65535, 0), side_e'($urandom_range(1, 0)),
                       {$urandom, $urandom}, $urandom, $urandom), last, gap);
    endfunction

    // Holds reset for the given cycles and returns in the first cycle out
    // of it, so that the caller's next drive lands in that cycle
    task automatic reset(input int unsigned count);
      msgs.flush();
      apb.abort     = 1'b1;
      ctl_vif.rst_n <= 1'b0;
      cycles(count);
      apb.abort     = 1'b0;
      ctl_vif.rst_n <= 1'b1;
    endtask

    task automatic wait_owed();
      while (tio_obb_model_events_owed() != 0) begin
        @(posedge clock_vif.i_clk);
      end
    endtask

    // Every queued message has entered and the model owes no event
    task automatic settle();
      msgs.wait_idle();
      cycles(SETTLE_CYCLES);
      wait_owed();
    endtask

    // STATUS.INIT clears when the memory sweep has ended
    task automatic wait_sweep();
      logic [APB_DATA_W-1:0] status;

      do begin
        apb.read_ok(REG_STATUS, status);
      end while (status[0] !== 1'b0);
    endtask

    // As settle, but gives up after the given cycles and returns the events
    // that the model still owes
    task automatic settle_within(
      input  int unsigned limit,
      output int unsigned owed
    );
      cycles(SETTLE_CYCLES);
      for (int unsigned index = 0; index < limit; index++) begin
        owed = tio_obb_model_events_owed();
        if (owed == 0 && msgs.items.size() == 0 && !msgs.busy) begin
          return;
        end
        @(posedge clock_vif.i_clk);
      end
      owed = tio_obb_model_events_owed() + msgs.items.size() + 32'(msgs.busy);
    endtask

    task automatic drain();
      sink.ready_percent = 100;
      sink.stall_period  = 0;
      settle();
      cycles(4 * SETTLE_CYCLES);
      wait_owed();
    endtask

    // A PUBLISH makes the instrument built
    task automatic build(input int unsigned instr);
      void'(publish(instr));
      settle();
    endtask

    // Registers
    task automatic read_counter(
      input  int unsigned index,
      output int unsigned value
    );
      logic [APB_DATA_W-1:0] data;

      apb.read_ok(counter_reg(index), data);
      value = data;
    endtask

    task automatic read_counters(output int unsigned values[NUM_COUNTERS]);
      for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
        read_counter(index, values[index]);
      end
    endtask

    task automatic select_book(
      input int unsigned instr,
      input side_e       side
    );
      logic [APB_DATA_W-1:0] value;

      value     = '0;
      value[11:0] = instr[INSTR_W-1:0];
      value[16] = side;
      apb.write_ok(REG_BOOK_SEL, value);
    endtask

    task automatic read_book(output book_t book);
      logic [APB_DATA_W-1:0] value;

      apb.read_ok(REG_BOOK_INFO, value);
      book.n       = int'(value[5:0]);
      book.deep    = int'(value[24:8]);
      book.unbuilt = value[28];
      book.marked  = value[29];
      book.posted  = value[30];
      for (int unsigned level = 0; level < NUM_EVENT_LEVELS; level++) begin
        apb.read_ok(book_level_reg(level, 0), value);
        book.price[level] = value;
        apb.read_ok(book_level_reg(level, 1), value);
        book.qty[level] = value;
        apb.read_ok(book_level_reg(level, 2), value);
        book.count[level] = value;
      end
    endtask

    task automatic book(
      input  int unsigned instr,
      input  side_e       side,
      output book_t       copy
    );
      select_book(instr, side);
      read_book(copy);
    endtask

    // A write of ORDER_ID_HI looks the id up
    task automatic lookup(input longint unsigned order_id);
      apb.write_ok(REG_ORDER_ID_LO, order_id[31:0]);
      apb.write_ok(REG_ORDER_ID_HI, order_id[63:32]);
    endtask

    task automatic read_order(output order_t info);
      logic [APB_DATA_W-1:0] value;

      apb.read_ok(REG_ORDER_INFO, value);
      info.found = value[31];
      info.bank  = int'(value[16]);
      info.side  = side_e'(value[12]);
      info.instr = int'(value[11:0]);
      apb.read_ok(REG_ORDER_PRICE, value);
      info.price = value;
      apb.read_ok(REG_ORDER_QTY, value);
      info.qty = value;
    endtask

    task automatic order(
      input  longint unsigned order_id,
      output order_t          info
    );
      lookup(order_id);
      read_order(info);
    endtask
  endclass

endpackage
