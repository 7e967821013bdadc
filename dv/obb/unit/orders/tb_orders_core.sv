// Order table under slots at the full rate, checked against a reference table
// of orders kept by the rules of the Tioga-OBB interface specification

module tb_orders_core
  import tio_obb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 4096,
  parameter int unsigned BUCKETS = 4096
) (
  input bit i_run
);
  timeunit 1ps; timeprecision 1ps;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned INIT_DEPTH = (INSTRUMENTS > BUCKETS) ? INSTRUMENTS : BUCKETS;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);
  localparam int unsigned BITS = $clog2(BUCKETS);

  // A list entry stays for at least one round of one step a slot
  localparam longint unsigned MIN_ROUND = 2 * BUCKETS;
  localparam longint unsigned MAX_CLEAR_HOLD = 2 * BUCKETS + 64;
  localparam int unsigned SUSTAIN_GAP = 512;
  localparam int unsigned ROUNDS = (BUCKETS > 1024) ? 4 : 12;

  // Stimulus
  localparam int unsigned HOT_INSTRUMENTS = 24;
  localparam int unsigned HOT_PAIRS = 3;
  localparam int unsigned HOT_IDS = 20;
  localparam int unsigned WIDE_IDS = 1 << 14;
  localparam int unsigned TRAFFIC_INSTR = HOT_INSTRUMENTS + 1;
  localparam int unsigned CASE_INSTR_BASE = 512;
  localparam int unsigned DIRECTED_CASES = 9;

  // Minimum counts for a pass
  localparam int unsigned MIN_FULL = 20;
  localparam int unsigned MIN_DUPLICATE = 50;
  localparam int unsigned MIN_NOT_FOUND = 50;
  localparam int unsigned MIN_REDUCE_OVER = 20;
  localparam int unsigned MIN_MOVES = 200;
  localparam int unsigned MIN_CLEARS = 100;
  localparam int unsigned MIN_HELD_CLEARS = 10;
  localparam int unsigned MIN_LIMIT_HOLDS = 3;
  localparam int unsigned MIN_ORDER_FOUND = 20;
  localparam int unsigned MIN_ORDER_MISSED = 20;
  localparam int unsigned MIN_SAME_BUCKET_PAIRS = 100;
  localparam int unsigned MIN_SUSTAINED = 8;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_STORM,
    PHASE_SUSTAIN,
    PHASE_REFILL,
    PHASE_SCRIPT,
    PHASE_TRAFFIC,
    PHASE_IDLE,
    PHASE_AUDIT
  } phase_e;

  typedef struct {
    instr_t instr;
    side_e  side;
    price_t price;
    qty_t   qty;
    int     bank;
  } order_t;

  typedef struct {
    slot_kind_e kind;
    side_e      side;
    instr_t     instr;
    order_id_t  order_id;
    price_t     price;
    qty_t       qty;
    bit         last;
  } message_t;

  typedef struct {
    longint unsigned cycle;
    op_kind_e        kind;
    bit              last;
    bit              op_last;
    instr_t          instr;
    seq_t            seq;
    bit              check_side;
    side_e           side;
    bit              check_level;
    price_t          price;
    delta_t          qty_delta;
    logic signed [1:0] count_delta;
    bit              book;
    logic [NUM_ORDER_COUNTERS-1:0] counts;
    bit              order;
    order_info_t     info;
  } expect_t;

  // DUT ports
  logic                          clk;
  logic                          rst_n;
  logic                          slot_valid;
  slot_t                         slot;
  logic                          init_valid;
  logic        [INIT_ADDR_W-1:0] init_addr;
  logic                          flush;
  instr_t                        clear_instr;
  logic                          clear_ok;
  logic                          sweep_req;
  logic                          op_valid;
  op_t                           op;
  logic                          order_done;
  order_info_t                   order_info;
  logic [NUM_ORDER_COUNTERS-1:0] count;

  // Reference
  order_t                        orders      [order_id_t];
  int unsigned                   live        [2][BUCKETS];
  expect_t                       expected    [$];
  longint unsigned               clear_times [instr_t][$];

  order_id_t hot_ids[HOT_PAIRS][HOT_IDS];
  order_id_t near_ids[HOT_IDS];

  // Scripted messages and order window reads
  message_t  script[$];
  order_id_t audit_ids[$];
  order_id_t no_ids[$];

  // Stimulus state
  longint unsigned cycle;
  phase_e          phase;
  int unsigned     phase_slots;
  bit              have_head;
  message_t        head;
  bit              head_waited;
  bit              head_released;
  longint unsigned head_since;
  bit              have_second;
  slot_t           second;
  bit              order_request;
  order_id_t       order_request_id;
  int unsigned     since_maint;
  seq_t            seq;
  order_id_t       last_id;
  bit              last_was_clear;
  instr_t          last_clear_instr;
  instr_t          storm_instr;
  longint unsigned slots_since_clear;
  int unsigned     seed;

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned seen_full;
  int unsigned seen_duplicate;
  int unsigned seen_not_found;
  int unsigned seen_reduce_over;
  int unsigned seen_moves;
  int unsigned seen_clears;
  int unsigned held_clears;
  int unsigned limit_holds;
  int unsigned order_found;
  int unsigned order_missed;
  int unsigned same_bucket_pairs;
  int unsigned sustained;
  int unsigned ops_seen;
  int unsigned flushes;
  int unsigned rounds;
  int unsigned audited;
  int unsigned resets;
  int unsigned directed_cases;
  int unsigned case_instrs;
  longint unsigned longest_hold;
  int unsigned     last_buckets[2];

  tio_obb_orders #(
    .INSTRUMENTS(INSTRUMENTS),
    .BUCKETS    (BUCKETS),
    .INIT_DEPTH (INIT_DEPTH)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_slot_valid (slot_valid),
    .i_slot       (slot),
    .i_init_valid (init_valid),
    .i_init_addr  (init_addr),
    .i_flush      (flush),
    .i_clear_instr(clear_instr),
    .o_clear_ok   (clear_ok),
    .o_sweep_req  (sweep_req),
    .o_op_valid   (op_valid),
    .o_op         (op),
    .o_order_done (order_done),
    .o_order_info (order_info),
    .o_count      (count)
  );

  function automatic void error(input string text);
    errors++;
    $display("ERROR: buckets %0d cycle %0d: %s", BUCKETS, cycle, text);
  endfunction

  function automatic int unsigned urange(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Hash of the specification: four Feistel rounds on the halves of the id
  // with the round keys of the bank, then a fold into W-bit pieces
  localparam bit [31:0] ROUND_KEYS[2][4] = '{
      '{32'h243F6A88, 32'h85A308D3, 32'h13198A2E, 32'h03707344},
      '{32'hA4093822, 32'h299F31D0, 32'h082EFA98, 32'hEC4E6C89}
  };

  function automatic bit [31:0] rotate(input bit [31:0] value, input int amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic bit [31:0] feistel(input bit [31:0] half);
    return (rotate(half, 1) & rotate(half, 8)) ^ rotate(half, 2);
  endfunction

  function automatic order_id_t mixed_id(input int bank, input order_id_t id);
    bit [31:0] high;
    bit [31:0] low;
    bit [31:0] previous_low;
    high = id[63:32];
    low = id[31:0];
    for (int round = 0; round < 4; round++) begin
      previous_low = low;
      low = high ^ feistel(low) ^ ROUND_KEYS[bank][round];
      high = previous_low;
    end
    return {high, low};
  endfunction

  function automatic order_id_t unmixed_id(input int bank, input order_id_t mixed);
    bit [31:0] high;
    bit [31:0] low;
    bit [31:0] previous_high;
    high = mixed[63:32];
    low = mixed[31:0];
    for (int round = 3; round >= 0; round--) begin
      previous_high = low ^ feistel(high) ^ ROUND_KEYS[bank][round];
      low = high;
      high = previous_high;
    end
    return {high, low};
  endfunction

  // The ingress hands over both banks' mixed ids with the slot
  function automatic slot_t with_mix(input slot_t s);
    for (int bank = 0; bank < 2; bank++) begin
      s.order_mix[bank] = mixed_id(bank, s.order_id);
    end
    return s;
  endfunction

  function automatic int unsigned fold(input order_id_t value);
    int unsigned result;
    result = 0;
    while (value != 0) begin
      result ^= int'(value & order_id_t'(BUCKETS - 1));
      value = value >> BITS;
    end
    return result;
  endfunction

  function automatic int unsigned bucket_of(input int bank, input order_id_t id);
    return fold(mixed_id(bank, id));
  endfunction

  // The examples of the specification, at W = 12
  function automatic void check_hash();
    order_id_t id;
    id = 64'h0000_0000_0012_3456;
    if (mixed_id(0, id) != 64'h6E3C_7B2B_F3A4_BE4A || mixed_id(1, id) != 64'hDE20_5851_4C1D_EF84
        || unmixed_id(1, mixed_id(1, id)) != id) begin
      error("the testbench's hash differs from the examples of the specification");
    end
    if (BITS == 12 && (bucket_of(0, id) != 'h67A || bucket_of(1, id) != 'h4BE)) begin
      error("the testbench's fold differs from the examples of the specification");
    end
  endfunction

  // Ids in a given bank 0 bucket, made by undoing the mix of a chosen x
  function automatic order_id_t id_in_bucket(input int unsigned bucket0);
    order_id_t mixed;
    order_id_t id;
    mixed = {$urandom, $urandom};
    mixed[BITS-1:0] = mixed[BITS-1:0] ^ BITS'(fold(mixed) ^ bucket0);
    id = unmixed_id(0, mixed);
    if (bucket_of(0, id) != bucket0) begin
      error($sformatf("id %h is not in bank 0 bucket %0d", id, bucket0));
    end
    return id;
  endfunction

  // Ids in a given pair of buckets, by trying ids of the bank 0 bucket
  function automatic order_id_t id_in_pair(input int unsigned bucket0, input int unsigned bucket1);
    order_id_t id;
    for (int attempt = 0; attempt < 64 * BUCKETS; attempt++) begin
      id = id_in_bucket(bucket0);
      if (bucket_of(1, id) == bucket1) begin
        return id;
      end
    end
    error($sformatf("no id found for buckets %0d and %0d", bucket0, bucket1));
    return id;
  endfunction

  function automatic void build_id_pools();
    int unsigned near_bucket;
    check_hash();
    for (int pair = 0; pair < HOT_PAIRS; pair++) begin
      int unsigned bucket0;
      int unsigned bucket1;
      bucket0 = urange(0, BUCKETS - 1);
      bucket1 = urange(0, BUCKETS - 1);
      for (int index = 0; index < HOT_IDS; index++) begin
        hot_ids[pair][index] = id_in_pair(bucket0, bucket1);
      end
    end
    near_bucket = urange(0, BUCKETS - 1);
    for (int index = 0; index < HOT_IDS; index++) begin
      near_ids[index] = id_in_bucket(near_bucket);
    end
  endfunction

  // Reference table
  function automatic bit is_live(input order_id_t id);
    return orders.exists(id);
  endfunction

  function automatic bit is_found(input order_id_t id, input instr_t instr);
    return orders.exists(id) && orders[id].instr == instr;
  endfunction

  function automatic void drop_order(input order_id_t id);
    int unsigned bucket;
    bucket = bucket_of(orders[id].bank, id);
    live[orders[id].bank][bucket]--;
    orders.delete(id);
  endfunction

  function automatic void reset_reference();
    orders.delete();
    clear_times.delete();
    for (int bank = 0; bank < 2; bank++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        live[bank][bucket] = 0;
      end
    end
  endfunction

  function automatic expect_t new_expect(input slot_t s, input op_kind_e kind);
    expect_t e;
    e.cycle = cycle + OP_OFFSET;
    e.check_side = 1'b0;
    e.check_level = 1'b0;
    e.price = '0;
    e.qty_delta = '0;
    e.count_delta = '0;
    e.book = 1'b0;
    e.counts = '0;
    e.order = 1'b0;
    e.info = '0;
    e.kind = kind;
    e.last = s.last;
    e.op_last = s.op_last;
    e.instr = s.instr;
    e.seq = s.seq;
    e.side = s.side;
    return e;
  endfunction

  function automatic void level(inout expect_t e, input side_e side, input price_t price,
                                input longint qty_delta, input int count_delta);
    e.kind = OP_LEVEL;
    e.check_side = 1'b1;
    e.side = side;
    e.check_level = 1'b1;
    e.price = price;
    e.qty_delta = delta_t'(qty_delta);
    e.count_delta = 2'(count_delta);
  endfunction

  // Outcome of one slot, in stream order
  bit     modify_found;
  bit     modify_moved;
  side_e  modify_side;

  function automatic void reference_slot(input slot_t s);
    expect_t e;
    e = new_expect(s, OP_MARK);
    case (s.kind)
      SLOT_ADD: begin
        int unsigned bucket0;
        int unsigned bucket1;
        bucket0 = bucket_of(0, s.order_id);
        bucket1 = bucket_of(1, s.order_id);
        if (is_live(s.order_id)) begin
          e.counts[CNT_DUPLICATE-CNT_DUPLICATE] = 1'b1;
          seen_duplicate++;
        end else if (live[0][bucket0] == NUM_WAYS && live[1][bucket1] == NUM_WAYS) begin
          e.counts[CNT_FULL-CNT_DUPLICATE] = 1'b1;
          seen_full++;
        end else begin
          order_t o;
          o.instr = s.instr;
          o.side = s.side;
          o.price = s.price;
          o.qty = s.qty;
          o.bank = (live[1][bucket1] < live[0][bucket0]) ? 1 : 0;
          live[o.bank][(o.bank == 0) ? bucket0 : bucket1]++;
          orders[s.order_id] = o;
          level(e, s.side, s.price, longint'(s.qty), 1);
        end
      end
      SLOT_MODIFY: begin
        modify_found = is_found(s.order_id, s.instr);
        modify_moved = 1'b0;
        if (!modify_found) begin
          e.counts[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
          seen_not_found++;
        end else begin
          order_t o;
          o = orders[s.order_id];
          modify_side = o.side;
          if (o.price == s.price) begin
            level(e, o.side, o.price, longint'(s.qty) - longint'(o.qty), 0);
          end else begin
            level(e, o.side, o.price, -longint'(o.qty), -1);
            modify_moved = 1'b1;
          end
          o.price = s.price;
          o.qty = s.qty;
          orders[s.order_id] = o;
        end
      end
      SLOT_MOVE: begin
        if (modify_found && modify_moved) begin
          level(e, modify_side, s.price, longint'(s.qty), 1);
          seen_moves++;
        end else begin
          e.kind = OP_NONE;
          e.check_side = modify_found;
          e.side = modify_side;
        end
      end
      SLOT_REDUCE, SLOT_DELETE: begin
        if (!is_found(s.order_id, s.instr)) begin
          e.counts[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
          seen_not_found++;
        end else begin
          order_t o;
          o = orders[s.order_id];
          if (s.kind == SLOT_REDUCE && s.qty < o.qty) begin
            level(e, o.side, o.price, -longint'(s.qty), 0);
            o.qty = o.qty - s.qty;
            orders[s.order_id] = o;
          end else begin
            level(e, o.side, o.price, -longint'(o.qty), -1);
            if (s.kind == SLOT_REDUCE && s.qty > o.qty) begin
              e.counts[CNT_REDUCE_OVER-CNT_DUPLICATE] = 1'b1;
              seen_reduce_over++;
            end
            drop_order(s.order_id);
          end
        end
      end
      SLOT_CLEAR: begin
        order_id_t gone[$];
        e.kind = OP_CLEAR;
        foreach (orders[id]) begin
          if (orders[id].instr == s.instr) begin
            gone.push_back(id);
          end
        end
        foreach (gone[index]) begin
          drop_order(gone[index]);
        end
        clear_times[s.instr].push_back(cycle);
        seen_clears++;
      end
      SLOT_PUBLISH: begin
        e.kind = OP_PUBLISH;
        e.check_side = 1'b1;
      end
      SLOT_CLOSE: begin
        e.kind = OP_CLOSE;
      end
      default: begin
        e.kind = OP_MAINT;
        e.book = s.book;
        e.check_side = s.book;
        if (s.order) begin
          e.order = 1'b1;
          if (is_live(s.order_id)) begin
            order_t o;
            o = orders[s.order_id];
            e.info.found = 1'b1;
            e.info.bank = o.bank[0];
            e.info.side = o.side;
            e.info.instr = o.instr;
            e.info.price = o.price;
            e.info.qty = o.qty;
            order_found++;
          end else begin
            order_missed++;
          end
        end
      end
    endcase
    expected.push_back(e);
  endfunction

  // Outputs of this cycle against the oldest expected operation
  function automatic void check_outputs();
    expect_t e;
    bit due;
    while (expected.size() > 0 && expected[0].cycle < cycle) begin
      error("an expected operation was skipped");
      void'(expected.pop_front());
    end
    due = expected.size() > 0 && expected[0].cycle == cycle;
    if (!due) begin
      if (op_valid) begin
        error("operation without a slot three cycles before");
      end
      if (count != '0) begin
        error($sformatf("counter pulses %b without an operation", count));
      end
      if (order_done) begin
        error("order window result without a window slot");
      end
      return;
    end
    e = expected.pop_front();
    checks++;
    if (!op_valid) begin
      error($sformatf("no operation for the %s slot", e.kind.name()));
      return;
    end
    ops_seen++;
    if (op.kind != e.kind) begin
      error($sformatf("operation %s, expected %s (instr %0d seq %0d)", op.kind.name(),
                      e.kind.name(), e.instr, e.seq));
    end
    if (op.last != e.last || op.op_last != e.op_last || op.instr != e.instr || op.seq != e.seq) begin
      error($sformatf("slot fields of the %s operation differ", e.kind.name()));
    end
    if (e.check_side && op.side != e.side) begin
      error($sformatf("side %0d of the %s operation, expected %0d", op.side, e.kind.name(),
                      e.side));
    end
    if (e.check_level && (op.price != e.price || op.qty_delta != e.qty_delta
                          || op.count_delta != e.count_delta)) begin
      error($sformatf("level operation %0d %0d %0d, expected %0d %0d %0d", op.price,
                      op.qty_delta, op.count_delta, e.price, e.qty_delta, e.count_delta));
    end
    if (e.kind == OP_MAINT && op.book != e.book) begin
      error("book flag of the maintenance operation differs");
    end
    if (count != e.counts) begin
      error($sformatf("counter pulses %b, expected %b", count, e.counts));
    end
    if (order_done != e.order) begin
      error($sformatf("order window done %0d, expected %0d", order_done, e.order));
    end else if (e.order && order_info != e.info) begin
      error($sformatf("order window %p, expected %p", order_info, e.info));
    end
  endfunction

  // Instruments that must still be on the clear list: CLEARed less than a
  // round ago. An instrument whose last three CLEARs follow each other within
  // a round each has three stale epochs.
  function automatic bit clear_must_wait(input instr_t instr, output bit at_limit);
    int unsigned recent;
    recent = 0;
    at_limit = 1'b0;
    foreach (clear_times[other]) begin
      if (clear_times[other].size() > 0 && cycle - clear_times[other][$] < MIN_ROUND) begin
        recent++;
      end
    end
    if (clear_times.exists(instr) && clear_times[instr].size() >= 3) begin
      int size;
      size = clear_times[instr].size();
      at_limit = cycle - clear_times[instr][size-1] < MIN_ROUND
          && clear_times[instr][size-1] - clear_times[instr][size-2] < MIN_ROUND
          && clear_times[instr][size-2] - clear_times[instr][size-3] < MIN_ROUND;
    end
    if (at_limit) begin
      return 1'b1;
    end
    if (clear_times.exists(instr) && clear_times[instr].size() > 0
        && cycle - clear_times[instr][$] < MIN_ROUND) begin
      return 1'b0;
    end
    return recent >= CLEAR_LIST_DEPTH;
  endfunction

  // The clear check from the list entries, with the CLEAR of the previous
  // slot counted as if its update had landed. A CLEAR behind a CLEAR must go
  // whenever the list then has room.
  function automatic bit clear_allowed(input instr_t instr);
    int unsigned free;
    bit          listed;
    bit          limit;
    bit          busy_listed;
    bit          busy_same;
    free        = 0;
    listed      = 1'b0;
    limit       = 1'b0;
    busy_listed = 1'b0;
    busy_same   = last_was_clear && last_clear_instr == instr;
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      if (!dut.u_clear_list.entry_r[entry].valid) begin
        free++;
      end else begin
        if (dut.u_clear_list.entry_r[entry].instr == instr) begin
          listed = 1'b1;
          limit = $countones(dut.u_clear_list.entry_r[entry].stale) == (busy_same ? 2 : 3);
        end
        if (last_was_clear && dut.u_clear_list.entry_r[entry].instr == last_clear_instr) begin
          busy_listed = 1'b1;
        end
      end
    end
    if (listed) begin
      return !limit;
    end
    if (busy_same) begin
      return 1'b1;
    end
    return free >= ((last_was_clear && !busy_listed) ? 2 : 1);
  endfunction

  // Messages
  function automatic instr_t pick_instr();
    if (chance(85)) begin
      return instr_t'(urange(0, HOT_INSTRUMENTS - 1));
    end
    return instr_t'(urange(0, INSTRUMENTS - 1));
  endfunction

  function automatic order_id_t pick_live_id(output bit ok);
    int unsigned skip;
    ok = orders.num() > 0;
    if (!ok) begin
      return '0;
    end
    if (chance(30) && orders.exists(last_id)) begin
      return last_id;
    end
    skip = urange(0, (orders.num() > 64) ? 63 : orders.num() - 1);
    foreach (orders[id]) begin
      if (skip == 0) begin
        return id;
      end
      skip--;
    end
    return '0;
  endfunction

  function automatic order_id_t pick_new_id();
    case (urange(0, 9))
      0, 1, 2: return hot_ids[urange(0, HOT_PAIRS - 1)][urange(0, HOT_IDS - 1)];
      3: return near_ids[urange(0, HOT_IDS - 1)];
      4, 5, 6: return order_id_t'(urange(1, WIDE_IDS));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic price_t pick_price(input price_t base);
    return base + price_t'(urange(0, 3));
  endfunction

  function automatic message_t next_message();
    message_t m;
    bit ok;
    m.kind = SLOT_ADD;
    m.side = side_e'(urange(0, 1));
    m.instr = pick_instr();
    m.order_id = pick_new_id();
    m.price = pick_price(100);
    m.qty = qty_t'(urange(1, 500));
    m.last = chance(30);
    if (script.size() > 0) begin
      return script.pop_front();
    end
    if (phase == PHASE_TRAFFIC) begin
      order_id_t id;
      m.instr = instr_t'(TRAFFIC_INSTR);
      m.order_id = chance(50) ? order_id_t'(urange(1, WIDE_IDS)) : {$urandom, $urandom};
      if (chance(20)) begin
        id = pick_live_id(ok);
        if (ok && orders[id].instr == m.instr) begin
          m.kind = chance(70) ? SLOT_DELETE : SLOT_MODIFY;
          m.order_id = id;
        end
      end
      return m;
    end
    case (phase)
      PHASE_STORM: begin
        if (chance(30)) begin
          // Repeat an instrument now and then, so that some reach the epoch
          // limit while the list still has room
          m.kind = SLOT_CLEAR;
          m.instr = chance(25) ? storm_instr : instr_t'(urange(0, HOT_INSTRUMENTS - 1));
          storm_instr = m.instr;
          return m;
        end
      end
      PHASE_SUSTAIN: begin
        if (slots_since_clear >= SUSTAIN_GAP) begin
          m.kind = SLOT_CLEAR;
          m.instr = instr_t'(urange(0, INSTRUMENTS - 1));
          return m;
        end
      end
      PHASE_REFILL: begin
      end
      default: begin
        if (chance(2)) begin
          m.kind = SLOT_CLEAR;
          return m;
        end
      end
    endcase
    if (phase == PHASE_REFILL && chance(90)) begin
      m.kind = SLOT_ADD;
      if (chance(80)) begin
        m.order_id = hot_ids[urange(0, HOT_PAIRS - 1)][urange(0, HOT_IDS - 1)];
      end
      return m;
    end
    case (urange(0, 19))
      0, 1, 2, 3, 4, 5: begin
        if (phase == PHASE_REFILL || chance(70)) begin
          m.kind = SLOT_ADD;
        end else begin
          order_id_t id;
          id = pick_live_id(ok);
          m.kind = SLOT_ADD;
          if (ok) begin
            m.order_id = id;
            if (chance(50)) begin
              m.instr = orders[id].instr;
            end
          end
        end
      end
      6, 7, 8, 9, 10: begin
        m.kind = SLOT_MODIFY;
      end
      11, 12, 13: begin
        m.kind = SLOT_REDUCE;
      end
      14, 15: begin
        m.kind = SLOT_DELETE;
      end
      16: begin
        m.kind = SLOT_PUBLISH;
      end
      17: begin
        m.kind = SLOT_CLOSE;
      end
      default: begin
        m.kind = (phase == PHASE_REFILL) ? SLOT_ADD : SLOT_MODIFY;
      end
    endcase
    if (m.kind inside {SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE} && chance(90)) begin
      order_id_t id;
      id = pick_live_id(ok);
      if (ok) begin
        m.order_id = id;
        m.instr = orders[id].instr;
        if (chance(4)) begin
          m.instr = m.instr + 1'b1;
        end
        if (m.kind == SLOT_MODIFY && chance(50)) begin
          m.price = orders[id].price;
        end
        if (m.kind == SLOT_REDUCE) begin
          case (urange(0, 2))
            0: m.qty = orders[id].qty;
            1: m.qty = orders[id].qty + qty_t'(urange(1, 20));
            default: m.qty = (orders[id].qty > 1) ? qty_t'(urange(1, orders[id].qty - 1)) : 1;
          endcase
        end
      end
    end
    return m;
  endfunction

  function automatic slot_t message_slot(input message_t m, input bit second_slot);
    slot_t s;
    s = '0;
    s.kind = m.kind;
    s.side = m.side;
    s.instr = m.instr;
    s.seq = seq;
    s.order_id = m.order_id;
    s.price = m.price;
    s.qty = m.qty;
    s.op_last = 1'b1;
    s.last = m.last;
    if (m.kind == SLOT_MODIFY) begin
      s.kind = second_slot ? SLOT_MOVE : SLOT_MODIFY;
      s.op_last = second_slot;
      s.last = second_slot && m.last;
    end else if (m.kind == SLOT_PUBLISH) begin
      s.side = second_slot ? SIDE_ASK : SIDE_BID;
      s.op_last = second_slot;
      s.last = second_slot && m.last;
    end
    return s;
  endfunction

  function automatic slot_t maint_slot();
    slot_t s;
    s = '0;
    s.kind = SLOT_MAINT;
    s.seq = seq;
    s.book = chance(30);
    s.instr = instr_t'(urange(0, INSTRUMENTS - 1));
    s.side = side_e'(urange(0, 1));
    if (order_request) begin
      s.order = 1'b1;
      s.order_id = order_request_id;
      order_request = 1'b0;
    end
    return s;
  endfunction

  function automatic void new_order_request();
    bit ok;
    order_request = 1'b1;
    case (urange(0, 3))
      0, 1: begin
        order_request_id = pick_live_id(ok);
        if (!ok) begin
          order_request_id = pick_new_id();
        end
      end
      default: order_request_id = pick_new_id();
    endcase
  endfunction

  // One slot cycle: choose the slot as the ingress would
  task automatic issue_slot();
    slot_t s;
    bit maint;
    bit want_maint;
    bit must_wait;
    bit at_limit;

    if (!have_head && !(phase inside {PHASE_IDLE, PHASE_AUDIT})) begin
      head = next_message();
      have_head = 1'b1;
      head_waited = 1'b0;
      head_released = 1'b0;
      head_since = cycle;
      seq++;
    end
    clear_instr = have_head ? head.instr : '0;
    #1ps;

    // Permission checks before any slot is chosen
    if (clear_ok != clear_allowed(clear_instr)) begin
      error($sformatf("o_clear_ok %0d for instrument %0d, expected %0d from the list", clear_ok,
                      clear_instr, !clear_ok));
    end
    must_wait = clear_must_wait(clear_instr, at_limit);
    if (must_wait && clear_ok) begin
      error($sformatf("o_clear_ok high for instrument %0d, which the full list must hold back",
                      head.instr));
    end

    if (have_head && head.kind == SLOT_CLEAR && head_waited && !head_released && clear_ok) begin
      head_released = 1'b1;
      if (cycle - head_since > longest_hold) begin
        longest_hold = cycle - head_since;
      end
    end

    if (!order_request && chance(2)) begin
      new_order_request();
    end
    want_maint = (sweep_req || order_request) && since_maint >= MAINT_INTERVAL - 1;
    want_maint = want_maint || chance(3) || (order_request && chance(20));
    want_maint = want_maint || !have_head;
    if (phase == PHASE_AUDIT && !order_request && audit_ids.size() > 0
        && !(have_head && head.kind == SLOT_CLEAR && !clear_ok)) begin
      order_request = 1'b1;
      order_request_id = audit_ids.pop_front();
      want_maint = 1'b1;
    end

    maint = 1'b0;
    if (have_second) begin
      s = second;
      have_second = 1'b0;
    end else if (want_maint) begin
      maint = 1'b1;
    end else if (!have_head) begin
      maint = 1'b1;
    end else if (head.kind == SLOT_CLEAR && !clear_ok) begin
      maint = 1'b1;
      if (!head_waited) begin
        head_waited = 1'b1;
        head_since = cycle;
        held_clears++;
        if (at_limit) begin
          limit_holds++;
        end
        if (phase == PHASE_SUSTAIN) begin
          error("a CLEAR at the sustained rate found the clear list full");
        end
      end
      if (cycle - head_since > MAX_CLEAR_HOLD) begin
        error($sformatf("CLEAR of instrument %0d held for %0d cycles", head.instr,
                        cycle - head_since));
        head_since = cycle;
      end
    end else begin
      s = message_slot(head, 1'b0);
      if (head.kind inside {SLOT_MODIFY, SLOT_PUBLISH}) begin
        second = message_slot(head, 1'b1);
        have_second = 1'b1;
      end
      if (head.kind == SLOT_CLEAR) begin
        slots_since_clear = 0;
        if (phase == PHASE_SUSTAIN) begin
          sustained++;
        end
      end
      if (head.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE}) begin
        int unsigned buckets_now[2];
        buckets_now[0] = bucket_of(0, head.order_id);
        buckets_now[1] = bucket_of(1, head.order_id);
        if (buckets_now[0] == last_buckets[0] || buckets_now[1] == last_buckets[1]) begin
          same_bucket_pairs++;
        end
        last_buckets = buckets_now;
      end
      last_id = head.order_id;
      have_head = 1'b0;
    end
    if (maint) begin
      s = maint_slot();
      since_maint = 0;
    end else begin
      since_maint++;
    end

    last_was_clear = s.kind == SLOT_CLEAR;
    last_clear_instr = s.instr;
    slots_since_clear++;
    phase_slots++;
    slot_valid = 1'b1;
    slot = with_mix(s);
    reference_slot(s);
  endtask

  // Reset, then the memory sweep, with a flush in its first cycle after a
  // CLEAR_ALL
  task automatic sweep_memories(input bit hold_reset, input bit with_flush);
    slot_valid = 1'b0;
    if (hold_reset) begin
      rst_n = 1'b0;
      repeat (urange(1, 4)) begin
        @(negedge clk);
        cycle++;
      end
      rst_n = 1'b1;
      expected.delete();
    end else begin
      repeat (OP_OFFSET + 4) begin
        @(negedge clk);
        cycle++;
        check_outputs();
      end
    end
    reset_reference();
    last_was_clear = 1'b0;
    have_second = 1'b0;
    for (int addr = 0; addr < INIT_DEPTH; addr++) begin
      init_valid = 1'b1;
      init_addr = INIT_ADDR_W'(addr);
      flush = with_flush && addr == 0;
      @(negedge clk);
      cycle++;
      check_outputs();
    end
    init_valid = 1'b0;
    flush = 1'b0;
    @(negedge clk);
    cycle++;
    check_outputs();
    clear_instr = instr_t'(urange(0, INSTRUMENTS - 1));
    #1ps;
    if (!clear_ok) begin
      error("o_clear_ok low after the memory sweep");
    end
  endtask

  task automatic run_slots(input phase_e next_phase, input int unsigned slots);
    phase = next_phase;
    phase_slots = 0;
    while (phase_slots < slots) begin
      issue_slot();
      @(negedge clk);
      cycle++;
      slot_valid = 1'b0;
      check_outputs();
      @(negedge clk);
      cycle++;
      check_outputs();
    end
  endtask

  task automatic run_script();
    phase = PHASE_SCRIPT;
    while (script.size() > 0 || have_head || have_second) begin
      issue_slot();
      @(negedge clk);
      cycle++;
      slot_valid = 1'b0;
      check_outputs();
      @(negedge clk);
      cycle++;
      check_outputs();
    end
  endtask

  // Every live order and the given ids through the order window
  task automatic run_audit(input order_id_t extra[$]);
    foreach (orders[id]) begin
      audit_ids.push_back(id);
    end
    foreach (extra[index]) begin
      audit_ids.push_back(extra[index]);
    end
    audited += audit_ids.size();
    while (audit_ids.size() > 0 || order_request) begin
      run_slots(PHASE_AUDIT, 1);
    end
  endtask

  // One order of an instrument in every bank 0 bucket, then a CLEAR of the
  // instrument and a round of the sweep, with other traffic or none. Every
  // dead order must stay dead after its clear list entry has left, so the ids
  // are read through the order window and added again.
  task automatic run_round(input bit with_traffic);
    order_id_t fill_ids[$];
    instr_t fill_instr;
    message_t m;

    run_slots(PHASE_IDLE, 2 * BUCKETS + 64);
    fill_instr = instr_t'(urange(0, HOT_INSTRUMENTS - 1));
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      fill_ids.push_back(id_in_bucket(bucket));
      m.kind = SLOT_ADD;
      m.side = side_e'(urange(0, 1));
      m.instr = fill_instr;
      m.order_id = fill_ids[$];
      m.price = pick_price(200);
      m.qty = qty_t'(urange(1, 500));
      m.last = chance(30);
      script.push_back(m);
    end
    m.kind = SLOT_CLEAR;
    script.push_back(m);
    run_script();
    if (with_traffic) begin
      run_slots(PHASE_TRAFFIC, 3 * BUCKETS);
    end
    run_slots(PHASE_IDLE, 2 * BUCKETS + 64);
    run_audit(fill_ids);
    foreach (fill_ids[index]) begin
      m.kind = SLOT_ADD;
      m.instr = fill_instr + 1'b1;
      m.order_id = fill_ids[index];
      script.push_back(m);
    end
    run_script();
    rounds++;
  endtask

  // Directed cases where the sweep meets the slots. Each starts with an empty
  // clear list, so that the sweep position stands still until its CLEAR, and
  // aims its messages at pairs by that position. Outcomes are checked by the
  // reference table alone. A case is built as a list of actions, which one
  // loop carries out, because the simulators copy a task with timing into
  // every place that calls it.
  typedef enum int {
    ACT_MESSAGE,
    ACT_CHECK_BANK,
    ACT_LOOKUP,
    ACT_QUIET,
    ACT_STEP_TO,
    ACT_DRAIN,
    ACT_EXPECT_PAIR,
    ACT_EXPECT_ACTIVE,
    ACT_BUILD
  } action_e;

  typedef struct {
    action_e         kind;
    message_t        message;
    int              value;
    int unsigned     count;
    bit              second;
    bit              waiting;
    longint unsigned since;
    string           note;
  } action_t;

  action_t actions[$];

  function automatic int unsigned sweep_pair();
    return int'(dut.sweep_position);
  endfunction

  function automatic int unsigned pair_after(input int unsigned pair, input int steps);
    return int'((longint'(pair) + longint'(steps) + longint'(BUCKETS)) % longint'(BUCKETS));
  endfunction

  // A pair some steps ahead of the sweep whose buckets hold no live order
  function automatic int unsigned free_pair(input int steps);
    int unsigned pair;
    pair = pair_after(sweep_pair(), steps);
    while (live[0][pair] != 0 || live[1][pair] != 0) begin
      pair = pair_after(pair, 1);
    end
    return pair;
  endfunction

  function automatic instr_t case_instr();
    case_instrs++;
    return instr_t'(CASE_INSTR_BASE + case_instrs);
  endfunction

  function automatic slot_t quiet_slot();
    slot_t s;
    s = '0;
    s.kind = SLOT_MAINT;
    s.seq = seq;
    return s;
  endfunction

  function automatic message_t new_message(input slot_kind_e kind, input instr_t instr,
                                           input order_id_t id);
    message_t m;
    m.kind = kind;
    m.side = side_e'(urange(0, 1));
    m.instr = instr;
    m.order_id = id;
    m.price = pick_price(300);
    m.qty = qty_t'(urange(1, 500));
    m.last = chance(30);
    return m;
  endfunction

  function automatic void act(input action_e kind, input int value, input string note);
    action_t a;
    a.kind = kind;
    a.value = value;
    a.note = note;
    a.count = 0;
    a.second = 1'b0;
    a.waiting = 1'b0;
    a.since = 0;
    actions.push_back(a);
  endfunction

  function automatic void act_message(input slot_kind_e kind, input instr_t instr,
                                      input order_id_t id);
    act(ACT_MESSAGE, 0, "");
    actions[$].message = new_message(kind, instr, id);
  endfunction

  // An ADD that the reference must place in the given bank
  function automatic void act_add(input order_id_t id, input instr_t instr, input int bank);
    act_message(SLOT_ADD, instr, id);
    act(ACT_CHECK_BANK, bank, "");
    actions[$].message.order_id = id;
  endfunction

  function automatic void act_lookup(input order_id_t id);
    act(ACT_LOOKUP, 0, "");
    actions[$].message.order_id = id;
  endfunction

  // One slot and the idle cycle after it, with the checks of the ingress
  task automatic drive_slot(input slot_t s);
    bit at_limit;
    if (s.kind == SLOT_CLEAR) begin
      clear_instr = s.instr;
    end
    #1ps;
    if (clear_ok != clear_allowed(clear_instr)) begin
      error($sformatf("o_clear_ok %0d for instrument %0d, expected %0d from the list", clear_ok,
                      clear_instr, !clear_ok));
    end
    if (clear_must_wait(clear_instr, at_limit) && clear_ok) begin
      error($sformatf("o_clear_ok high for instrument %0d, which the full list must hold back",
                      clear_instr));
    end
    last_was_clear = s.kind == SLOT_CLEAR;
    last_clear_instr = s.instr;
    slot_valid = 1'b1;
    slot = with_mix(s);
    reference_slot(s);
    @(negedge clk);
    cycle++;
    slot_valid = 1'b0;
    check_outputs();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  // The next slot of the actions, or none when the head action drives none.
  // A CLEAR waits in maintenance slots for o_clear_ok, as the ingress holds
  // it.
  function automatic void next_action(output slot_t s, output bit go);
    action_t a;
    bit at_limit;
    s = quiet_slot();
    go = 1'b0;
    a = actions[0];
    case (a.kind)
      ACT_MESSAGE: begin
        if (a.message.kind == SLOT_CLEAR && !a.second && !clear_ok) begin
          if (!a.waiting) begin
            a.waiting = 1'b1;
            a.since = cycle;
            held_clears++;
            if (clear_must_wait(a.message.instr, at_limit) && at_limit) begin
              limit_holds++;
            end
          end
          if (cycle - a.since > MAX_CLEAR_HOLD) begin
            error($sformatf("CLEAR of instrument %0d held for %0d cycles", a.message.instr,
                            cycle - a.since));
            a.since = cycle;
          end
          actions[0] = a;
          go = 1'b1;
          return;
        end
        if (a.waiting && cycle - a.since > longest_hold) begin
          longest_hold = cycle - a.since;
        end
        s = message_slot(a.message, a.second);
        go = 1'b1;
        if (a.message.kind inside {SLOT_MODIFY, SLOT_PUBLISH} && !a.second) begin
          a.second = 1'b1;
          a.waiting = 1'b0;
          actions[0] = a;
          return;
        end
        void'(actions.pop_front());
        seq++;
      end
      ACT_CHECK_BANK: begin
        if (!orders.exists(a.message.order_id) || orders[a.message.order_id].bank != a.value) begin
          error($sformatf("case setup: id %h did not go into bank %0d", a.message.order_id,
                          a.value));
        end
        void'(actions.pop_front());
      end
      ACT_LOOKUP: begin
        s.order = 1'b1;
        s.order_id = a.message.order_id;
        go = 1'b1;
        void'(actions.pop_front());
      end
      ACT_QUIET: begin
        go = 1'b1;
        a.count++;
        actions[0] = a;
        if (a.count >= a.value) begin
          void'(actions.pop_front());
        end
      end
      ACT_STEP_TO: begin
        // A CLEAR just sent reaches the list two cycles after its slot
        if (sweep_pair() == a.value) begin
          void'(actions.pop_front());
        end else if ((a.count > 0 && !dut.sweep_active) || a.count > BUCKETS + 1) begin
          error($sformatf("case setup: the sweep did not come to pair %0d", a.value));
          void'(actions.pop_front());
        end else begin
          go = 1'b1;
          a.count++;
          actions[0] = a;
        end
      end
      ACT_DRAIN: begin
        if (!dut.sweep_active) begin
          void'(actions.pop_front());
        end else if (a.count > 2 * BUCKETS) begin
          error("case setup: the clear list did not empty");
          void'(actions.pop_front());
        end else begin
          go = 1'b1;
          a.count++;
          actions[0] = a;
        end
      end
      ACT_EXPECT_PAIR: begin
        if (sweep_pair() != a.value) begin
          error($sformatf("case setup: sweep at pair %0d, not %0d, %s", sweep_pair(), a.value,
                          a.note));
        end
        void'(actions.pop_front());
      end
      ACT_EXPECT_ACTIVE: begin
        if (dut.sweep_active != (a.value != 0)) begin
          error($sformatf("case setup: %s", a.note));
        end
        void'(actions.pop_front());
      end
      default: begin
        void'(actions.pop_front());
        build_case(a.value);
      end
    endcase
  endfunction

  task automatic run_actions();
    slot_t s;
    bit go;
    while (actions.size() > 0) begin
      if (actions[0].kind == ACT_MESSAGE && actions[0].message.kind == SLOT_CLEAR) begin
        clear_instr = actions[0].message.instr;
      end
      #1ps;
      next_action(s, go);
      if (go) begin
        drive_slot(s);
      end
    end
  endtask

  // The sweep reads a pair in the slot right after a message slot on that
  // pair, which has left the pair's read to the sweep because of the tile.
  // Only the forwarded word of the message write shows what the pair holds.
  function automatic void case_sweep_after_message(input slot_kind_e kind);
    instr_t dead;
    instr_t own;
    order_id_t target;
    order_id_t gone[2];
    int unsigned pair;
    dead = case_instr();
    own = case_instr();
    pair = free_pair(8);
    target = id_in_pair(pair, pair);
    gone[0] = id_in_pair(pair, pair);
    gone[1] = id_in_pair(pair, pair);
    if (kind == SLOT_ADD) begin
      act_add(gone[0], dead, 0);
      act_add(gone[1], dead, 1);
    end else begin
      act_add(target, own, 0);
      act_add(gone[0], dead, 1);
      act_add(gone[1], dead, 0);
    end
    act_message(SLOT_CLEAR, dead, '0);
    act(ACT_STEP_TO, pair, "");
    act_message(kind, own, target);
    if (kind != SLOT_MODIFY) begin
      act(ACT_EXPECT_PAIR, pair, "before the maintenance slot");
      act(ACT_QUIET, 1, "");
    end
    act(ACT_EXPECT_PAIR, pair_after(pair, 1), "after the step");
    act_lookup(target);
    act_lookup(gone[0]);
    act_lookup(gone[1]);
  endfunction

  // Order window lookups in the sweep's tile must keep the sweep out of it
  function automatic void case_lookup_in_sweep_tile();
    instr_t dead;
    instr_t own;
    order_id_t target;
    order_id_t gone;
    int unsigned pair;
    dead = case_instr();
    own = case_instr();
    pair = free_pair(8);
    target = id_in_pair(pair, pair);
    gone = id_in_pair(pair, pair);
    act_add(target, own, 0);
    act_add(gone, dead, 1);
    act_message(SLOT_CLEAR, dead, '0);
    act(ACT_STEP_TO, pair, "");
    act_lookup(target);
    act_lookup(gone);
    act_lookup(id_in_bucket(pair ^ 1));
    act_lookup(id_in_pair(pair_after(pair, BUCKETS / 2), pair ^ 1));
    act(ACT_EXPECT_PAIR, pair, "after lookups in its tile");
    act(ACT_QUIET, 1, "");
    act(ACT_EXPECT_PAIR, pair_after(pair, 1), "after the step");
    act_lookup(gone);
  endfunction

  // Message slots at S+2 on the pair that the sweep step of slot S writes
  // back in S+3, once in the middle of a round and once on the step that
  // closes the round. The closing step is first held back by a slot in its
  // tile, so that an entry leaving one step early would miss the pair.
  function automatic void case_message_after_sweep_write();
    instr_t dead;
    instr_t own;
    int unsigned pairs[2];
    order_id_t kept[2];
    order_id_t gone[2][2];
    order_id_t fresh;
    dead = case_instr();
    own = case_instr();
    pairs[0] = free_pair(8);
    pairs[1] = pair_after(sweep_pair(), -1);
    foreach (pairs[index]) begin
      kept[index] = id_in_pair(pairs[index], pairs[index]);
      gone[index][0] = id_in_pair(pairs[index], pairs[index]);
      gone[index][1] = id_in_pair(pairs[index], pairs[index]);
      act_add(kept[index], own, 0);
      act_add(gone[index][0], dead, 1);
      act_add(gone[index][1], dead, 0);
    end
    act_message(SLOT_CLEAR, dead, '0);

    // Middle of the round
    act(ACT_STEP_TO, pairs[0], "");
    act(ACT_QUIET, 1, "");
    act_message(SLOT_DELETE, own, kept[0]);
    act_lookup(kept[0]);
    act_lookup(gone[0][0]);
    act_lookup(gone[0][1]);

    // Closing step
    act(ACT_STEP_TO, pairs[1], "");
    act_message(SLOT_ADD, case_instr(), id_in_bucket(pairs[1] ^ 1));
    act(ACT_EXPECT_PAIR, pairs[1], "after a slot in its tile");
    act(ACT_QUIET, 1, "");
    fresh = id_in_pair(pairs[1], pairs[1]);
    act_message(SLOT_ADD, own, fresh);
    act(ACT_QUIET, 2, "");
    act(ACT_EXPECT_ACTIVE, 0, "the closing step left the entry on the list");
    act_lookup(gone[1][0]);
    act_lookup(gone[1][1]);
    act_lookup(kept[1]);
    act_lookup(fresh);
    act_message(SLOT_ADD, own, gone[1][0]);
    act_message(SLOT_ADD, dead, gone[1][1]);
  endfunction

  // A CLEAR whose own slot's sweep step reads a pair with one of its orders,
  // then an ADD of the same id by the same instrument at once
  function automatic void case_clear_on_own_order();
    instr_t first;
    instr_t own;
    order_id_t held;
    order_id_t gone[2];
    int unsigned pair;
    first = case_instr();
    own = case_instr();
    pair = free_pair(8);
    held = id_in_pair(pair, pair);
    gone[0] = id_in_pair(pair, pair);
    gone[1] = id_in_pair(pair, pair);
    act_add(held, own, 0);
    act_add(gone[0], first, 1);
    act_add(gone[1], first, 0);
    act_message(SLOT_CLEAR, first, '0);
    act(ACT_STEP_TO, pair, "");
    act_message(SLOT_CLEAR, own, '0);
    act(ACT_EXPECT_PAIR, pair_after(pair, 1), "after the CLEAR's own step");
    act_message(SLOT_ADD, own, held);
    act_lookup(held);
    act_message(SLOT_DELETE, own, held);
    act_lookup(held);
    act_message(SLOT_ADD, first, held);
  endfunction

  // Seventeen CLEARs back to back. Sixteen fill the list one a slot, and the
  // last waits for a free entry.
  function automatic void case_clear_burst();
    instr_t instrs[CLEAR_LIST_DEPTH+1];
    order_id_t ids[CLEAR_LIST_DEPTH+1];
    foreach (instrs[index]) begin
      instrs[index] = case_instr();
      ids[index] = {$urandom, $urandom};
      act_message(SLOT_ADD, instrs[index], ids[index]);
    end
    foreach (instrs[index]) begin
      act_message(SLOT_CLEAR, instrs[index], '0);
    end
    foreach (instrs[index]) begin
      act_message(SLOT_ADD, instrs[index], ids[index]);
      act_lookup(ids[index]);
    end
  endfunction

  // An instrument with two stale epochs takes a third CLEAR and waits with
  // the fourth, whose new epoch is the first one's again
  function automatic void case_epoch_limit();
    instr_t own;
    order_id_t ids[5];
    own = case_instr();
    foreach (ids[index]) begin
      ids[index] = {$urandom, $urandom};
      act_message(SLOT_ADD, own, ids[index]);
      if (index < 4) begin
        act_message(SLOT_CLEAR, own, '0);
      end
    end
    foreach (ids[index]) begin
      act_lookup(ids[index]);
    end
    act(ACT_DRAIN, 0, "");
    foreach (ids[index]) begin
      act_lookup(ids[index]);
    end
    act_message(SLOT_ADD, own, ids[0]);
    act_lookup(ids[0]);
  endfunction

  // A CLEAR in the slot whose sweep step closes its own entry's round keeps
  // the entry for another round, so an order added between the two CLEARs
  // stays dead
  function automatic void case_clear_on_closing_step();
    instr_t own;
    order_id_t early;
    order_id_t between;
    int unsigned start;
    own = case_instr();
    start = sweep_pair();
    early = id_in_pair(pair_after(start, -1), pair_after(start, -1));
    between = id_in_pair(pair_after(start, 8), pair_after(start, 8));
    act_message(SLOT_ADD, own, early);
    act_message(SLOT_CLEAR, own, '0);
    act_message(SLOT_ADD, own, between);
    act_message(SLOT_ADD, own, early);
    act(ACT_STEP_TO, pair_after(start, -1), "");
    act_message(SLOT_CLEAR, own, '0);
    act(ACT_QUIET, 2, "");
    act(ACT_EXPECT_ACTIVE, 1, "the CLEAR on the closing step did not keep its entry");
    act_lookup(between);
    act_lookup(early);
    act(ACT_QUIET, BUCKETS / 2, "");
    act_lookup(between);
    act(ACT_DRAIN, 0, "");
    act_lookup(between);
    act_lookup(early);
    act_message(SLOT_ADD, own, between);
  endfunction

  // Case k, then an empty list and case k + 1
  function automatic void build_case(input int index);
    case (index)
      0: case_sweep_after_message(SLOT_ADD);
      1: case_sweep_after_message(SLOT_MODIFY);
      2: case_sweep_after_message(SLOT_DELETE);
      3: case_lookup_in_sweep_tile();
      4: case_message_after_sweep_write();
      5: case_clear_on_own_order();
      6: case_clear_burst();
      7: case_epoch_limit();
      default: case_clear_on_closing_step();
    endcase
    directed_cases++;
    act(ACT_DRAIN, 0, "");
    if (index + 1 < DIRECTED_CASES) begin
      act(ACT_BUILD, index + 1, "");
    end
  endfunction

  task automatic run_directed();
    phase = PHASE_SCRIPT;
    act(ACT_DRAIN, 0, "");
    act(ACT_BUILD, 0, "");
    run_actions();
  endtask

  // Clock, only in the test that runs this core
  initial begin
    clk = 1'b0;
    wait (i_run);
    forever #CLK_HALF_PERIOD clk = ~clk;
  end

  initial begin
    int unsigned scale;
    rst_n = 1'b0;
    slot_valid = 1'b0;
    slot = '0;
    init_valid = 1'b0;
    init_addr = '0;
    flush = 1'b0;
    clear_instr = '0;
    wait (i_run);
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("scale=%d", scale)) begin
      scale = 1;
    end
    cycle = 0;
    seq = 1;
    since_maint = 0;
    slots_since_clear = 0;
    storm_instr = '0;
    have_head = 1'b0;
    order_request = 1'b0;
    last_buckets = '{BUCKETS, BUCKETS};
    build_id_pools();

    @(negedge clk);
    sweep_memories(1'b1, 1'b0);
    run_directed();
    run_slots(PHASE_RANDOM, 20000 * scale);
    run_slots(PHASE_STORM, 6 * BUCKETS * scale);
    run_slots(PHASE_RANDOM, 4000 * scale);
    run_audit(no_ids);
    sweep_memories(1'b0, 1'b1);
    flushes++;
    run_slots(PHASE_SUSTAIN, SUSTAIN_GAP * 12 * scale);
    run_slots(PHASE_REFILL, 3000 * scale);
    run_audit(no_ids);
    for (int round = 0; round < ROUNDS * scale; round++) begin
      run_round(round % 2 == 1);
    end
    sweep_memories(1'b1, 1'b0);
    resets++;
    run_slots(PHASE_STORM, 2 * BUCKETS * scale);
    run_slots(PHASE_RANDOM, 6000 * scale);
    run_audit(no_ids);

    repeat (OP_OFFSET + 4) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end
    if (expected.size() != 0) begin
      error($sformatf("%0d operations never came", expected.size()));
    end

    $display("buckets %0d: %0d operations checked, %0d live orders at the end", BUCKETS, checks,
             orders.num());
    $display("  FULL %0d, DUPLICATE %0d, NOT_FOUND %0d, REDUCE_OVER %0d, moves %0d",
             seen_full, seen_duplicate, seen_not_found, seen_reduce_over, seen_moves);
    $display("  CLEARs %0d, held %0d (%0d at the epoch limit), sustained %0d, longest hold %0d",
             seen_clears, held_clears, limit_holds, sustained, longest_hold);
    $display("  order window found %0d, missed %0d, consecutive slots on one bucket %0d",
             order_found, order_missed, same_bucket_pairs);
    $display("  sweep rounds %0d, orders audited %0d, directed cases %0d", rounds, audited,
             directed_cases);
    if (seen_full < MIN_FULL || seen_duplicate < MIN_DUPLICATE || seen_not_found < MIN_NOT_FOUND
        || seen_reduce_over < MIN_REDUCE_OVER || seen_moves < MIN_MOVES) begin
      error("too few FULL, DUPLICATE, NOT_FOUND, REDUCE_OVER or moved orders");
    end
    if (seen_clears < MIN_CLEARS || held_clears < MIN_HELD_CLEARS
        || limit_holds < MIN_LIMIT_HOLDS || sustained < MIN_SUSTAINED) begin
      error("too few CLEARs, held CLEARs or sustained CLEARs");
    end
    if (order_found < MIN_ORDER_FOUND || order_missed < MIN_ORDER_MISSED
        || same_bucket_pairs < MIN_SAME_BUCKET_PAIRS) begin
      error("too few order window reads or consecutive slots on one bucket");
    end
    if (directed_cases != DIRECTED_CASES) begin
      error($sformatf("%0d of %0d directed cases ran", directed_cases, DIRECTED_CASES));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
