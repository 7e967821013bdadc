// Colliding ids, dead ways, the sweep among bucket writes, and row edges

// Ids whose buckets are b0 in bank 0 and b1 in bank 1, by the mix of the
// specification, checked against the model's bucket helper
function automatic void pair_ids(
  input  int unsigned     bucket0,
  input  int unsigned     bucket1,
  input  int unsigned     count,
  output longint unsigned ids[$]
);
  logic [63:0]     x;
  longint unsigned candidate;
  bit              seen[longint unsigned];

  ids.delete();
  while (ids.size() < count) begin
    x                  = {$urandom, $urandom};
    x[TB_BUCKET_W-1:0] = '0;
    x[TB_BUCKET_W-1:0] = TB_BUCKET_W'(bucket0 ^ fold(x, TB_BUCKETS));
    candidate          = spec_unmix(0, x);
    if (spec_bucket(1, candidate, TB_BUCKETS) == bucket1 && !seen.exists(candidate)) begin
      seen[candidate] = 1'b1;
      ids.push_back(candidate);
    end
  end
  foreach (ids[index]) begin
    if (tio_obb_model_bucket(0, ids[index]) != bucket0 ||
        tio_obb_model_bucket(1, ids[index]) != bucket1) begin
      fail($sformatf("id 0x%016h: model buckets 0x%03h, 0x%03h, wanted 0x%03h, 0x%03h", ids[index],
                     tio_obb_model_bucket(0, ids[index]), tio_obb_model_bucket(1, ids[index]),
                     bucket0, bucket1));
    end
  end
endfunction

// Ids in one bucket of bank 0 whose bank 1 bucket is anything but avoid
function automatic void bank0_ids(
  input  int unsigned     bucket0,
  input  int unsigned     avoid,
  input  int unsigned     count,
  output longint unsigned ids[$]
);
  logic [63:0]     x;
  longint unsigned candidate;

  ids.delete();
  while (ids.size() < count) begin
    x                  = {$urandom, $urandom};
    x[TB_BUCKET_W-1:0] = '0;
    x[TB_BUCKET_W-1:0] = TB_BUCKET_W'(bucket0 ^ fold(x, TB_BUCKETS));
    candidate          = spec_unmix(0, x);
    if (spec_bucket(1, candidate, TB_BUCKETS) != avoid) begin
      ids.push_back(candidate);
    end
  end
  foreach (ids[index]) begin
    if (tio_obb_model_bucket(0, ids[index]) != bucket0) begin
      fail($sformatf("id 0x%016h: model bucket 0x%03h in bank 0, wanted 0x%03h", ids[index],
                     tio_obb_model_bucket(0, ids[index]), bucket0));
    end
  end
endfunction

// Order table kept from the message rules alone: live orders, bucket counts
// and bank choice, and the error counts. Every order message of a test goes
// through it, so that the order window and the counters can be checked
// without the model.
typedef struct {
  int unsigned instr;
  side_e       side;
  int unsigned price;
  int unsigned qty;
  int unsigned bank;
} shadow_order_t;

class order_shadow;
  env            e;
  shadow_order_t orders[longint unsigned];
  int unsigned   fill[NUM_BANKS][int unsigned];
  int unsigned   full;
  int unsigned   duplicate;
  int unsigned   not_found;
  int unsigned   reduce_over;

  function new(input env e);
    this.e = e;
  endfunction

  function automatic int unsigned count(
    input int unsigned bank,
    input int unsigned bucket
  );
    return fill[bank].exists(bucket) ? fill[bank][bucket] : 0;
  endfunction

  function automatic bit live(input longint unsigned order_id);
    return orders.exists(order_id);
  endfunction

  function automatic bit found(
    input int unsigned     instr,
    input longint unsigned order_id
  );
    return orders.exists(order_id) && orders[order_id].instr == instr;
  endfunction

  // Room for one more order in the id's pair
  function automatic bit room(input longint unsigned order_id);
    return count(0, spec_bucket(0, order_id, TB_BUCKETS)) < NUM_WAYS ||
           count(1, spec_bucket(1, order_id, TB_BUCKETS)) < NUM_WAYS;
  endfunction

  function automatic void drop(input longint unsigned order_id);
    int unsigned bank;

    bank = orders[order_id].bank;
    fill[bank][spec_bucket(bank, order_id, TB_BUCKETS)]--;
    orders.delete(order_id);
  endfunction

  function automatic longint unsigned add(
    input int unsigned     instr,
    input side_e           side,
    input longint unsigned order_id,
    input int unsigned     price,
    input int unsigned     qty,
    input bit              last = 1'b1,
    input int              gap = 0
  );
    shadow_order_t item;
    int unsigned   count0;
    int unsigned   count1;

    if (orders.exists(order_id)) begin
      duplicate++;
    end else begin
      count0 = count(0, spec_bucket(0, order_id, TB_BUCKETS));
      count1 = count(1, spec_bucket(1, order_id, TB_BUCKETS));
      if (count0 >= NUM_WAYS && count1 >= NUM_WAYS) begin
        full++;
      end else begin
        item.instr = instr;
        item.side  = side;
        item.price = price;
        item.qty   = qty;
        item.bank  = count1 < count0 ? 1 : 0;
        orders[order_id] = item;
        fill[item.bank][spec_bucket(item.bank, order_id, TB_BUCKETS)]++;
      end
    end
    return e.add(instr, side, order_id, price, qty, last, gap);
  endfunction

  function automatic longint unsigned modify(
    input int unsigned     instr,
    input longint unsigned order_id,
    input int unsigned     price,
    input int unsigned     qty,
    input bit              last = 1'b1,
    input int              gap = 0
  );
    if (!found(instr, order_id)) begin
      not_found++;
    end else begin
      orders[order_id].price = price;
      orders[order_id].qty   = qty;
    end
    return e.modify(instr, order_id, price, qty, last, gap);
  endfunction

  function automatic longint unsigned reduce(
    input int unsigned     instr,
    input longint unsigned order_id,
    input int unsigned     qty,
    input bit              last = 1'b1,
    input int              gap = 0
  );
    if (!found(instr, order_id)) begin
      not_found++;
    end else if (qty >= orders[order_id].qty) begin
      if (qty > orders[order_id].qty) begin
        reduce_over++;
      end
      drop(order_id);
    end else begin
      orders[order_id].qty -= qty;
    end
    return e.reduce(instr, order_id, qty, last, gap);
  endfunction

  function automatic longint unsigned delete_order(
    input int unsigned     instr,
    input longint unsigned order_id,
    input bit              last = 1'b1,
    input int              gap = 0
  );
    if (!found(instr, order_id)) begin
      not_found++;
    end else begin
      drop(order_id);
    end
    return e.delete_order(instr, order_id, last, gap);
  endfunction

  function automatic longint unsigned clear(
    input int unsigned instr,
    input bit          last = 1'b1,
    input int          gap = 0
  );
    longint unsigned gone[$];

    foreach (orders[order_id]) begin
      if (orders[order_id].instr == instr) begin
        gone.push_back(order_id);
      end
    end
    foreach (gone[index]) begin
      drop(gone[index]);
    end
    return e.clear(instr, last, gap);
  endfunction

  // Order window against the kept table, after a settle
  task automatic check(
    input longint unsigned order_id,
    input string           what
  );
    order_t        info;
    shadow_order_t item;

    e.order(order_id, info);
    if (!orders.exists(order_id)) begin
      if (info.found || info.bank != 0 || info.side != SIDE_BID || info.instr != 0 ||
          info.price != 0 || info.qty != 0) begin
        fail($sformatf("%s: order 0x%016h found=%0d bank %0d side %0d instr %0d price %0d qty %0d, expected not found and zero",
                       what, order_id, info.found, info.bank, info.side, info.instr, info.price,
                       info.qty));
      end
      return;
    end
    item = orders[order_id];
    if (!info.found || info.bank != item.bank || info.side != item.side ||
        info.instr != item.instr || info.price != item.price || info.qty != item.qty) begin
      fail($sformatf("%s: order 0x%016h found=%0d bank %0d side %0d instr %0d price %0d qty %0d, expected bank %0d side %0d instr %0d price %0d qty %0d",
                     what, order_id, info.found, info.bank, info.side, info.instr, info.price,
                     info.qty, item.bank, item.side, item.instr, item.price, item.qty));
    end
  endtask

  task automatic check_all(
    input longint unsigned ids[$],
    input string           what
  );
    foreach (ids[index]) begin
      check(ids[index], what);
    end
  endtask
endclass

// Test base with the kept table and its counter checks
class collide_base extends test_base;
  order_shadow table_copy;

  function new(
    input string           name,
    input int unsigned     min_events,
    input int unsigned     min_checks,
    input longint unsigned limit
  );
    super.new(name, min_events, min_checks, limit);
  endfunction

  task automatic start_table();
    table_copy = new(e);
    snapshot();
  endtask

  task automatic expect_errors(input string what);
    expect_counter(CNT_FULL, table_copy.full, what);
    expect_counter(CNT_DUPLICATE, table_copy.duplicate, what);
    expect_counter(CNT_NOT_FOUND, table_copy.not_found, what);
    expect_counter(CNT_REDUCE_OVER, table_copy.reduce_over, what);
    expect_counter(CNT_NO_LEVEL, 0, what);
  endtask
endclass

// Back-to-back slots on one bucket pair, on bank 0 alone and on other
// buckets of the same tile: the last free way filled and then asked for
// again, ways freed by DELETE and full REDUCE and taken in the next slot,
// and MODIFY and REDUCE right after their ADD
class test_collide_bucket extends collide_base;
  localparam int unsigned INSTR = 700;
  localparam int unsigned PROBE = 701;
  localparam int unsigned BUCKET0 = 3 * TILE_DEPTH + 8'h41;
  localparam int unsigned BUCKET1 = 5 * TILE_DEPTH + 8'h17;

  function new();
    super.new("collide_bucket", 60, 400, 400_000);
  endfunction

  virtual task body();
    longint unsigned pair[$];
    longint unsigned next_door[$];
    longint unsigned far_side[$];
    longint unsigned next_tile[$];
    longint unsigned bank0[$];
    longint unsigned every[$];

    pair_ids(BUCKET0, BUCKET1, 20, pair);
    pair_ids(BUCKET0 ^ 1, BUCKET1 ^ 1, 4, next_door);
    pair_ids(BUCKET0 ^ 8'h80, BUCKET1 ^ 8'h80, 4, far_side);
    pair_ids((BUCKET0 + TILE_DEPTH) % TB_BUCKETS, (BUCKET1 + TILE_DEPTH) % TB_BUCKETS, 4,
             next_tile);
    bank0_ids(BUCKET0, BUCKET1, 5, bank0);
    every = {pair, next_door, far_side, next_tile, bank0};

    e.build(INSTR);
    e.build(PROBE);
    start_table();

    // Fill the pair, then ask for a seventeenth way in the next slot, and
    // give an id of the full bank 0 bucket to bank 1
    for (int unsigned index = 0; index < 2 * NUM_WAYS; index++) begin
      void'(table_copy.add(INSTR, side_e'(index % 2), pair[index], 500 + index % 4, 10 + index,
                           index % 3 == 2));
    end
    void'(table_copy.add(PROBE, SIDE_BID, pair[16], 400, 1));
    void'(table_copy.add(INSTR, SIDE_ASK, bank0[0], 610, 3));

    // Ways freed and taken again in the next slot
    void'(table_copy.delete_order(INSTR, pair[3], 1'b0));
    void'(table_copy.add(INSTR, SIDE_BID, pair[16], 503, 16));
    void'(table_copy.reduce(INSTR, pair[4], 14, 1'b0));
    void'(table_copy.add(INSTR, SIDE_ASK, pair[17], 504, 17));
    void'(table_copy.add(PROBE, SIDE_BID, pair[18], 400, 1));
    void'(table_copy.reduce(INSTR, pair[5], 3, 1'b0));
    void'(table_copy.modify(INSTR, pair[5], 501, 30, 1'b0));
    void'(table_copy.modify(INSTR, pair[5], 507, 31, 1'b0));
    void'(table_copy.reduce(INSTR, pair[5], 31));
    void'(table_copy.add(INSTR, SIDE_BID, pair[18], 505, 18));
    void'(table_copy.add(PROBE, SIDE_ASK, pair[19], 400, 1));
    e.settle();
    table_copy.check_all(every, "pair filled and refilled");
    expect_errors("pair filled and refilled");

    // Neighbours in the tile, the far half of the tile and the next tile,
    // between writes of the full pair
    for (int unsigned round = 0; round < 4; round++) begin
      void'(table_copy.add(INSTR, SIDE_BID, next_door[round], 520 + round, 5, 1'b0));
      void'(table_copy.add(INSTR, SIDE_ASK, far_side[round], 530 + round, 6, 1'b0));
      void'(table_copy.delete_order(INSTR, pair[6 + round], 1'b0));
      void'(table_copy.add(INSTR, SIDE_BID, next_tile[round], 540 + round, 7, 1'b0));
      void'(table_copy.add(INSTR, SIDE_ASK, pair[6 + round], 550, 20 + round, 1'b0));
      void'(table_copy.add(PROBE, SIDE_ASK, pair[19], 400, 1, 1'b0));
      void'(table_copy.modify(INSTR, next_door[round], 520 + round, 9, 1'b0));
      void'(table_copy.modify(INSTR, pair[6 + round], 551 + round, 21 + round, 1'b0));
      void'(table_copy.reduce(INSTR, far_side[round], 2, 1'b0));
      void'(table_copy.delete_order(INSTR, next_tile[round], 1'b0));
      void'(table_copy.add(INSTR, SIDE_BID, next_tile[round], 545, 8, 1'b0));
      void'(table_copy.add(INSTR, SIDE_ASK, bank0[1 + round], 611, 4, 1'b1));
    end
    e.settle();
    table_copy.check_all(every, "neighbours of the pair");
    expect_errors("neighbours of the pair");

    // MODIFY and REDUCE right after the ADD of the same order
    void'(table_copy.delete_order(INSTR, pair[0], 1'b0));
    void'(table_copy.add(INSTR, SIDE_ASK, pair[0], 600, 5, 1'b0));
    void'(table_copy.modify(INSTR, pair[0], 600, 9, 1'b0));
    void'(table_copy.reduce(INSTR, pair[0], 2, 1'b0));
    void'(table_copy.modify(INSTR, pair[0], 601, 4, 1'b0));
    void'(table_copy.delete_order(INSTR, pair[0], 1'b0));
    void'(table_copy.add(INSTR, SIDE_BID, pair[0], 499, 6, 1'b0));
    void'(table_copy.reduce(INSTR, pair[0], 6, 1'b0));
    void'(table_copy.add(INSTR, SIDE_ASK, pair[0], 602, 7, 1'b0));
    void'(table_copy.modify(INSTR, pair[0], 603, 8, 1'b0));
    void'(table_copy.reduce(INSTR, pair[0], 20, 1'b0));
    void'(table_copy.add(INSTR, SIDE_BID, pair[0], 498, 3, 1'b0));
    void'(table_copy.add(PROBE, SIDE_BID, pair[19], 400, 1, 1'b1));
    e.settle();
    table_copy.check_all(every, "MODIFY and REDUCE after ADD");
    expect_errors("MODIFY and REDUCE after ADD");

    // Everything out, back to back
    foreach (every[index]) begin
      if (table_copy.live(every[index])) begin
        void'(table_copy.delete_order(table_copy.orders[every[index]].instr, every[index],
                                      index == every.size() - 1));
      end
    end
    void'(e.publish(INSTR));
    e.settle();
    table_copy.check_all(every, "pair emptied");
    expect_errors("pair emptied");
    check_book(INSTR, SIDE_BID, 0, 0, 1'b0, 1'b0, 1'b0, "pair emptied");
    check_book(INSTR, SIDE_ASK, 0, 0, 1'b0, 1'b0, 1'b0, "pair emptied");
    if (table_copy.full != 8) begin
      fail($sformatf("%0d ADDs found the pair full, the stimulus makes 8", table_copy.full));
    end
  endtask
endclass

// Ways of cleared instruments: the same id added again right after the
// CLEAR and after the sweep has passed, several instruments and epochs in
// one pair, and CLEARs in the slot after a write of their ways
class test_collide_dead extends collide_base;
  localparam int unsigned FIRST = 710;
  localparam int unsigned OWNERS = 4;
  localparam int unsigned PROBE = 715;
  localparam int unsigned BUCKET0 = 6 * TILE_DEPTH + 8'h9C;
  localparam int unsigned BUCKET1 = 6 * TILE_DEPTH + 8'h9D;
  localparam int unsigned ROUND_WAIT = 4 * TB_BUCKETS;

  function new();
    super.new("collide_dead", 40, 400, 1_000_000);
  endfunction

  // The same id again under its cleared instrument, in the slots right after
  // the CLEAR, with window reads while the messages run
  task automatic again_after_clear(
    input int unsigned     instr,
    input longint unsigned order_id,
    input longint unsigned other_id,
    input bit              wait_round,
    input string           what
  );
    order_t info;

    void'(table_copy.add(instr, SIDE_BID, order_id, 100, 5, 1'b0));
    void'(table_copy.add(instr, SIDE_ASK, other_id, 200, 6, 1'b1));
    e.settle();
    void'(table_copy.clear(instr, 1'b0));
    void'(e.publish(instr, 1'b1, 0));
    if (wait_round) begin
      e.settle();
      e.cycles(ROUND_WAIT);
    end
    void'(table_copy.add(instr, SIDE_BID, order_id, 101, 7, 1'b0));
    e.order(order_id, info);
    void'(table_copy.modify(instr, order_id, 101, 9, 1'b0));
    void'(table_copy.reduce(instr, order_id, 2, 1'b0));
    e.order(other_id, info);
    void'(table_copy.modify(instr, order_id, 102, 3, 1'b1));
    e.settle();
    table_copy.check(order_id, what);
    table_copy.check(other_id, what);
    void'(table_copy.delete_order(instr, order_id, 1'b0));
    void'(table_copy.add(instr, SIDE_ASK, order_id, 201, 4, 1'b0));
    void'(table_copy.reduce(instr, order_id, 4, 1'b0));
    void'(table_copy.add(instr, SIDE_ASK, order_id, 202, 2, 1'b1));
    e.settle();
    table_copy.check(order_id, what);

    // The other order stayed dead, so these fail without a change
    void'(table_copy.modify(instr, other_id, 200, 1, 1'b0));
    void'(table_copy.reduce(instr, other_id, 1, 1'b0));
    void'(table_copy.delete_order(instr, other_id, 1'b1));
    e.settle();
    table_copy.check(other_id, what);
    expect_errors(what);
  endtask

  virtual task body();
    longint unsigned pair[$];
    longint unsigned used[$];
    int unsigned     owner;

    pair_ids(BUCKET0, BUCKET1, 40, pair);
    for (int unsigned index = 0; index <= OWNERS; index++) begin
      e.build(FIRST + index);
    end
    start_table();

    again_after_clear(FIRST, pair[0], pair[1], 1'b0, "same id right after the CLEAR");
    again_after_clear(FIRST + 1, pair[2], pair[3], 1'b1, "same id after the sweep");
    void'(table_copy.delete_order(FIRST, pair[0], 1'b0));
    void'(table_copy.delete_order(FIRST + 1, pair[2], 1'b1));
    for (int unsigned index = 0; index < OWNERS; index++) begin
      e.build(FIRST + index);
    end

    // Sixteen orders of four instruments fill the pair
    for (int unsigned index = 4; index < 20; index++) begin
      void'(table_copy.add(FIRST + index % OWNERS, side_e'(index % 2), pair[index], 300 + index % 5,
                           index, 1'b0));
    end
    void'(table_copy.add(PROBE, SIDE_BID, pair[20], 250, 1, 1'b1));
    e.settle();

    // A write of one owner's way, its CLEAR in the next slot, and ADDs into
    // the freed ways right behind
    owner = FIRST + 1;
    void'(table_copy.modify(owner, pair[5], 333, 50, 1'b0));
    void'(table_copy.clear(owner, 1'b0));
    void'(table_copy.add(FIRST + 2, SIDE_ASK, pair[20], 340, 2, 1'b0));
    void'(table_copy.add(owner, SIDE_BID, pair[5], 341, 3, 1'b0));
    void'(table_copy.add(owner, SIDE_BID, pair[9], 342, 4, 1'b0));
    void'(table_copy.add(owner, SIDE_ASK, pair[21], 343, 5, 1'b0));
    void'(table_copy.add(PROBE, SIDE_ASK, pair[22], 250, 1, 1'b1));
    e.settle();
    table_copy.check_all(pair, "one owner cleared in a full pair");
    expect_errors("one owner cleared in a full pair");

    // Epochs of three instruments in the pair, CLEARs right after writes of
    // their own ways, and the freed ways taken at once
    void'(table_copy.delete_order(FIRST, pair[4], 1'b0));
    void'(table_copy.clear(FIRST, 1'b0));
    void'(table_copy.add(FIRST, SIDE_ASK, pair[8], 350, 6, 1'b0));
    void'(table_copy.reduce(FIRST + 3, pair[7], 1, 1'b0));
    void'(table_copy.clear(FIRST + 3, 1'b0));
    void'(table_copy.add(FIRST + 1, SIDE_BID, pair[7], 351, 7, 1'b0));
    void'(table_copy.add(FIRST + 3, SIDE_BID, pair[23], 352, 8, 1'b0));
    void'(table_copy.add(owner, SIDE_BID, pair[24], 353, 9, 1'b0));
    void'(table_copy.clear(owner, 1'b0));
    void'(table_copy.add(FIRST + 2, SIDE_BID, pair[5], 354, 10, 1'b0));
    void'(table_copy.add(FIRST + 2, SIDE_ASK, pair[25], 355, 11, 1'b1));
    e.settle();
    table_copy.check_all(pair, "three instruments cleared in the pair");
    expect_errors("three instruments cleared in the pair");

    // Refill until FULL, before and after the sweep has passed
    for (int unsigned pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        void'(table_copy.clear(FIRST + 2, 1'b1));
        e.settle();
        e.cycles(ROUND_WAIT);
      end
      for (int unsigned index = 26; index < 40; index++) begin
        if (!table_copy.live(pair[index])) begin
          if (table_copy.room(pair[index])) begin
            void'(table_copy.add(FIRST + index % OWNERS, SIDE_ASK, pair[index], 360 + index, 1,
                                 1'b1));
          end else begin
            void'(table_copy.add(PROBE, SIDE_ASK, pair[index], 250, 1, 1'b1));
          end
        end
      end
      e.settle();
      table_copy.check_all(pair, $sformatf("pair refilled, pass %0d", pass));
      expect_errors($sformatf("pair refilled, pass %0d", pass));
    end

    // Every live order can still be moved and removed
    foreach (pair[index]) begin
      if (table_copy.live(pair[index])) begin
        void'(table_copy.modify(table_copy.orders[pair[index]].instr, pair[index], 370, 2, 1'b0));
        void'(table_copy.delete_order(table_copy.orders[pair[index]].instr, pair[index], 1'b1));
      end
    end
    e.settle();
    table_copy.check_all(pair, "pair emptied");
    expect_errors("pair emptied");
    if (table_copy.full < 2) begin
      fail($sformatf("only %0d ADDs found the pair full", table_copy.full));
    end
  endtask
endclass

// The sweep among message slots that write buckets of its tile. A chase
// after a CLEAR_ALL meets the sweep bucket by bucket with every kind of
// write, a long stream then writes one tile while CLEARs keep the sweep
// going, and CLEARs of the dead instruments turn their epochs over.
class test_collide_sweep extends collide_base;
  localparam int unsigned LIVE = 720;
  localparam int unsigned DEAD = 730;
  localparam int unsigned DEAD_STREAM = 731;
  localparam int unsigned FILLER = 732;
  localparam int unsigned PROBE = 733;
  localparam int unsigned CHURN = 734;
  localparam int unsigned CHURNS = 8;
  localparam int unsigned CHASE = 24;
  localparam int unsigned TILE = 2;
  localparam int unsigned FILLER_TILE = 12;
  localparam int unsigned POOL = 160;
  localparam int unsigned STREAM = 24_000;
  localparam int unsigned EPOCH_CLEARS = 9;

  longint unsigned pool[$];
  longint unsigned dead[$];
  longint unsigned fillers[$];
  bit              reading;
  bit              reader_done;

  function new();
    super.new("collide_sweep", 2000, 20_000, 5_000_000);
  endfunction

  // Order window reads of the pool while the stream runs, checked by the
  // model
  task automatic start_reader();
    reading     = 1'b1;
    reader_done = 1'b0;
    fork
      begin
        order_t info;

        while (reading) begin
          if ($urandom_range(1, 0) == 0) begin
            e.order(dead[$urandom_range(dead.size() - 1, 0)], info);
          end else begin
            e.order(pool[$urandom_range(pool.size() - 1, 0)], info);
          end
          e.cycles($urandom_range(60, 0));
        end
        reader_done = 1'b1;
      end
    join_none
  endtask

  task automatic stop_reader();
    reading = 1'b0;
    while (!reader_done) begin
      e.cycles(1);
    end
  endtask

  function automatic int unsigned price(input side_e side);
    return side == SIDE_BID ? 900 - $urandom_range(12, 0) : 1100 + $urandom_range(12, 0);
  endfunction

  // One message on the id, of a kind that its state allows
  function automatic void touch(
    input int unsigned     instr,
    input longint unsigned order_id
  );
    shadow_order_t item;
    side_e         side;

    if (!table_copy.live(order_id)) begin
      side = side_e'($urandom_range(1, 0));
      if (table_copy.room(order_id)) begin
        void'(table_copy.add(instr, side, order_id, price(side), $urandom_range(50, 1), 1'b1));
      end else begin
        void'(table_copy.add(PROBE, side, order_id, price(side), 1, 1'b1));
      end
      return;
    end
    item = table_copy.orders[order_id];
    case ($urandom_range(4, 0))
      0: void'(table_copy.modify(item.instr, order_id, item.price, $urandom_range(50, 1), 1'b1));
      1: void'(table_copy.modify(item.instr, order_id, price(item.side), $urandom_range(50, 1), 1'b1));
      2: void'(table_copy.reduce(item.instr, order_id, $urandom_range(item.qty, 1), 1'b1));
      default: void'(table_copy.delete_order(item.instr, order_id, 1'b1));
    endcase
  endfunction

  virtual task body();
    longint unsigned chase[CHASE][$];
    longint unsigned chased[$];
    int unsigned     churn;

    for (int unsigned bucket = 0; bucket < CHASE; bucket++) begin
      pair_ids(bucket, bucket, 3, chase[bucket]);
      chased = {chased, chase[bucket]};
    end
    tile_ids(TILE, POOL, pool);
    tile_ids(TILE, 48, dead);
    tile_ids(FILLER_TILE, 32, fillers);

    // After a CLEAR_ALL the first CLEAR starts a round at bucket 0
    void'(e.clear_all(1'b1, 0));
    e.settle();
    e.wait_sweep();
    for (int unsigned index = 0; index < 3; index++) begin
      e.build(LIVE + index);
    end
    e.build(FILLER);
    start_table();
    for (int unsigned bucket = 0; bucket < CHASE; bucket++) begin
      void'(table_copy.add(DEAD, SIDE_BID, chase[bucket][0], 700 + bucket, 1, 1'b1));
      void'(table_copy.add(LIVE, SIDE_ASK, chase[bucket][1], 800 + bucket, 5 + bucket, 1'b1));
    end
    e.settle();

    // Writes of both banks of each bucket, one to three slots apart, while
    // the sweep walks the buckets in the slots between
    void'(table_copy.clear(DEAD, 1'b0));
    for (int unsigned bucket = 0; bucket < CHASE; bucket++) begin
      case (bucket % 4)
        0: void'(table_copy.add(LIVE, SIDE_BID, chase[bucket][2], 750 + bucket, 2, 1'b0));
        1: void'(table_copy.modify(LIVE, chase[bucket][1], 810 + bucket, 3, 1'b0));
        2: void'(table_copy.reduce(LIVE, chase[bucket][1], 1, 1'b0));
        default: begin
          void'(table_copy.delete_order(LIVE, chase[bucket][1], 1'b0));
          void'(table_copy.add(LIVE, SIDE_BID, chase[bucket][2], 760 + bucket, 4, 1'b0));
        end
      endcase
      for (int unsigned close = 0; close <= (bucket / 4) % 3; close++) begin
        void'(e.send(e.make(4'd11, LIVE, SIDE_BID, 0, 0, 0), 1'b1, 0));
      end
    end
    e.settle();
    table_copy.check_all(chased, "chase");
    expect_errors("chase");

    // Dead orders in the stream tile, then the stream with CLEARs queued
    foreach (dead[index]) begin
      void'(table_copy.add(DEAD_STREAM, side_e'(index % 2), dead[index], 600 + index % 7, 1, 1'b1));
    end
    e.settle();
    void'(table_copy.clear(DEAD_STREAM, 1'b1));
    start_reader();
    churn = 0;
    for (int unsigned step = 0; step < STREAM; step++) begin
      if (step % 1500 == 0) begin
        void'(table_copy.clear(CHURN + churn % CHURNS, 1'b1));
        churn++;
      end
      if ($urandom_range(1, 0) == 0) begin
        touch(FILLER, fillers[$urandom_range(fillers.size() - 1, 0)]);
      end else begin
        touch(LIVE + $urandom_range(2, 0), pool[$urandom_range(pool.size() - 1, 0)]);
      end
      if (step % 64 == 63) begin
        e.msgs.wait_below(32);
      end
    end
    e.settle();
    stop_reader();
    table_copy.check_all(pool, "stream tile");
    table_copy.check_all(dead, "dead in the stream tile");
    table_copy.check_all(fillers, "filler tile");
    expect_errors("stream");

    // Every live order is moved and removed, every dead one is not found
    foreach (pool[index]) begin
      if (table_copy.live(pool[index])) begin
        void'(table_copy.modify(table_copy.orders[pool[index]].instr, pool[index], 1000, 1, 1'b0));
        void'(table_copy.delete_order(table_copy.orders[pool[index]].instr, pool[index], 1'b1));
      end
    end
    foreach (dead[index]) begin
      void'(table_copy.delete_order(DEAD_STREAM, dead[index], 1'b1));
    end
    e.settle();
    expect_errors("stream emptied");

    // The epochs of the dead instruments turn over, with traffic on their
    // tiles, and their old orders must stay gone
    for (int unsigned round = 0; round < EPOCH_CLEARS; round++) begin
      void'(table_copy.clear(DEAD, 1'b1));
      void'(table_copy.clear(DEAD_STREAM, 1'b1));
      for (int unsigned step = 0; step < 200; step++) begin
        if (step % 2 == 0) begin
          touch(LIVE, pool[$urandom_range(pool.size() - 1, 0)]);
        end else begin
          touch(LIVE + 1, chase[$urandom_range(CHASE - 1, 0)][1 + $urandom_range(1, 0)]);
        end
      end
      e.settle();
      table_copy.check_all(dead, $sformatf("dead after %0d more CLEARs", round + 1));
      foreach (chase[bucket]) begin
        table_copy.check(chase[bucket][0], $sformatf("chase dead after %0d more CLEARs", round + 1));
      end
    end
    table_copy.check_all(pool, "after the epochs");
    table_copy.check_all(chased, "after the epochs");
    foreach (dead[index]) begin
      void'(table_copy.delete_order(DEAD_STREAM, dead[index], 1'b1));
    end
    foreach (chase[bucket]) begin
      void'(table_copy.reduce(DEAD, chase[bucket][0], 1, 1'b1));
    end
    e.settle();
    expect_errors("after the epochs");
  endtask
endclass

// Level rows at their edges: a full row with deep orders, inserts and
// deletes at levels 0, 15, 16, 30 and 31, a MODIFY across the row, all back
// to back on one side, then a PUBLISH right behind
class test_collide_rows extends collide_base;
  localparam int unsigned FIRST = 740;
  localparam longint unsigned BASE = 64'h7E00_0000;

  function new();
    super.new("collide_rows", 120, 300, 400_000);
  endfunction

  function automatic int unsigned level_price(
    input side_e       side,
    input int unsigned level
  );
    return side == SIDE_BID ? 3000 - 4 * level : 4000 + 4 * level;
  endfunction

  // A price the given ticks worse (positive) or better (negative)
  function automatic int unsigned shift(
    input side_e       side,
    input int unsigned price,
    input int          ticks
  );
    return side == SIDE_BID ? price - ticks : price + ticks;
  endfunction

  function automatic longint unsigned order_of(
    input side_e       side,
    input int unsigned index
  );
    return BASE + 256 * side + index;
  endfunction

  virtual task body();
    int unsigned     instr;
    int unsigned     mark;
    int unsigned     expected;
    longint unsigned seq[$];
    longint unsigned publish_seq;
    book_t           copy[2];
    side_e           side;

    start_table();
    for (int unsigned pass = 0; pass < 2; pass++) begin
      side  = side_e'(pass);
      instr = FIRST + pass;
      e.build(instr);

      // 32 levels, quantity 100 + level, and two deep orders
      for (int unsigned level = 0; level < NUM_ROW_LEVELS; level++) begin
        void'(table_copy.add(instr, side, order_of(side, level), level_price(side, level),
                             100 + level, 1'b1));
      end
      void'(table_copy.add(instr, side, order_of(side, 40), shift(side, level_price(side, 31), 10),
                           1, 1'b1));
      void'(table_copy.add(instr, side, order_of(side, 41), shift(side, level_price(side, 31), 20),
                           1, 1'b1));
      e.settle();
      check_book(instr, side, 32, 2, 1'b0, 1'b0, 1'b0, "full row");

      // Back to back, one packet each
      mark = beats.size();
      seq.delete();
      // level 31 and then level 30 inserted, each pushing level 31 out
      void'(table_copy.add(instr, side, order_of(side, 50), shift(side, level_price(side, 30), 2), 1));
      void'(table_copy.add(instr, side, order_of(side, 51), shift(side, level_price(side, 29), 2), 1));
      void'(table_copy.delete_order(instr, order_of(side, 51)));
      // level 15 in and out, then level 16
      seq.push_back(table_copy.add(instr, side, order_of(side, 52),
                                   shift(side, level_price(side, 14), 2), 7));
      seq.push_back(table_copy.delete_order(instr, order_of(side, 52)));
      void'(table_copy.add(instr, side, order_of(side, 53), shift(side, level_price(side, 15), 2), 8));
      void'(table_copy.delete_order(instr, order_of(side, 53)));
      // a new level 0, then levels 31 and 30 removed
      seq.push_back(table_copy.add(instr, side, order_of(side, 54),
                                   shift(side, level_price(side, 0), -2), 9));
      void'(table_copy.delete_order(instr, order_of(side, 30)));
      void'(table_copy.delete_order(instr, order_of(side, 29)));
      // deep add at k = N, then an insert at level 29
      void'(table_copy.add(instr, side, order_of(side, 55), shift(side, level_price(side, 28), 1), 2));
      void'(table_copy.add(instr, side, order_of(side, 56), shift(side, level_price(side, 27), 2), 3));
      // MODIFY from level 4 to level 21, from level 26 to level 0, and at
      // level 15 without a move
      seq.push_back(table_copy.modify(instr, order_of(side, 3), shift(side, level_price(side, 20), 2),
                                      33));
      seq.push_back(table_copy.modify(instr, order_of(side, 25), shift(side, level_price(side, 0), -4),
                                      44));
      seq.push_back(table_copy.modify(instr, order_of(side, 14), level_price(side, 14), 55));
      publish_seq = e.publish(instr, 1'b1, 0);
      e.settle();

      // Events from the level table
      expected = 6 + PUBLISH_EVENTS;
      expect_events(mark, expected, "row edges");
      check_event(mark + 0, EV_INSERT, side, 15, 7, instr, seq[0], 1'b1, "insert at level 15");
      check_event(mark + 1, EV_DELETE, side, 15, 115, instr, seq[1], 1'b1, "delete at level 15");
      check_event(mark + 2, EV_INSERT, side, 0, 9, instr, seq[2], 1'b1, "insert at level 0");
      check_event(mark + 3, EV_DELETE, side, 4, 115, instr, seq[3], 1'b1, "MODIFY out of level 4");
      check_event(mark + 4, EV_INSERT, side, 0, 44, instr, seq[4], 1'b1, "MODIFY into level 0");
      check_event(mark + 5, EV_UPDATE, side, 15, 55, instr, seq[5], 1'b1, "MODIFY at level 15");
      for (int unsigned index = 0; index < PUBLISH_EVENTS; index++) begin
        if (mark + 6 + index < beats.size() &&
            (ev_opcode(beats[mark + 6 + index]) != EV_RESYNC ||
             ev_seq(beats[mark + 6 + index]) != publish_seq[SEQ_W-1:0])) begin
          fail($sformatf("PUBLISH event %0d: %s", index, beat_text(beats[mark + 6 + index])));
        end
      end

      // The PUBLISH shows the book as the window reads it
      e.book(instr, SIDE_BID, copy[0]);
      e.book(instr, SIDE_ASK, copy[1]);
      for (int unsigned index = 0; index < PUBLISH_EVENTS && mark + 6 + index < beats.size();
           index++) begin
        if (ev_side(beats[mark + 6 + index]) != index / NUM_EVENT_LEVELS ||
            ev_level(beats[mark + 6 + index]) != index % NUM_EVENT_LEVELS ||
            ev_qty(beats[mark + 6 + index]) !=
            copy[index / NUM_EVENT_LEVELS].qty[index % NUM_EVENT_LEVELS]) begin
          fail($sformatf("PUBLISH event %0d: %s, the book window holds qty %0d", index,
                         beat_text(beats[mark + 6 + index]),
                         copy[index / NUM_EVENT_LEVELS].qty[index % NUM_EVENT_LEVELS]));
        end
      end
      if (copy[side].n != 31 || copy[side].deep != 5 || copy[side].marked) begin
        fail($sformatf("side %0d after the edges: N=%0d D=%0d marked=%0d, expected 31 5 0", side,
                       copy[side].n, copy[side].deep, copy[side].marked));
      end
      if (copy[side].price[0] != shift(side, level_price(side, 0), -4) ||
          copy[side].qty[0] != 44 || copy[side].price[1] != shift(side, level_price(side, 0), -2) ||
          copy[side].price[15] != level_price(side, 14) || copy[side].qty[15] != 55) begin
        fail($sformatf("side %0d after the edges: level 0 at %0d qty %0d, level 1 at %0d, level 15 at %0d qty %0d",
                       side, copy[side].price[0], copy[side].qty[0], copy[side].price[1],
                       copy[side].price[15], copy[side].qty[15]));
      end

      // The deep orders go first, so that the side is never exhausted, and
      // then the row empties back to back
      seq = '{order_of(side, 40), order_of(side, 41), order_of(side, 31), order_of(side, 50),
              order_of(side, 55)};
      foreach (table_copy.orders[order_id]) begin
        if (table_copy.orders[order_id].instr == instr && !(order_id inside {seq})) begin
          seq.push_back(order_id);
        end
      end
      foreach (seq[index]) begin
        void'(table_copy.delete_order(instr, seq[index], 1'b1));
      end
      e.settle();
      check_book(instr, side, 0, 0, 1'b0, 1'b0, 1'b0, "row emptied");
    end
    expect_errors("row edges");
    expect_counter(CNT_EXHAUSTED, 0, "row edges");
  endtask
endclass

// Random traffic on a few bucket pairs and one bank 0 bucket: duplicates,
// FULL, dead ways after CLEARs, window reads, all at full rate
class test_collide_random extends collide_base;
  localparam int unsigned FIRST = 760;
  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned PROBE = 764;
  localparam int unsigned STEPS = 8000;
  localparam int unsigned TILE = 9;

  longint unsigned pool[$];
  bit              reading;
  bit              reader_done;

  function new();
    super.new("collide_random", 1000, 10_000, 2_000_000);
  endfunction

  function automatic int unsigned price(input side_e side);
    return side == SIDE_BID ? 2000 - $urandom_range(20, 0) : 2100 + $urandom_range(20, 0);
  endfunction

  function automatic bit close();
    return $urandom_range(2, 0) == 0;
  endfunction

  virtual task body();
    longint unsigned ids[$];
    longint unsigned order_id;
    shadow_order_t   item;
    int unsigned     instr;
    int unsigned     draw;
    side_e           side;
    order_t          info;

    // Three pairs side by side in one tile, one in the next tile, and ids
    // that share only the bank 0 bucket of the first pair
    for (int unsigned pair = 0; pair < 3; pair++) begin
      pair_ids(TILE * TILE_DEPTH + pair, TILE * TILE_DEPTH + 200 + pair, 20, ids);
      pool = {pool, ids};
    end
    pair_ids((TILE + 1) * TILE_DEPTH, (TILE + 1) * TILE_DEPTH + 200, 12, ids);
    pool = {pool, ids};
    bank0_ids(TILE * TILE_DEPTH, TILE * TILE_DEPTH + 200, 12, ids);
    pool = {pool, ids};

    for (int unsigned index = 0; index < INSTRUMENTS; index++) begin
      e.build(FIRST + index);
    end
    start_table();

    reading     = 1'b1;
    reader_done = 1'b0;
    fork
      begin
        while (reading) begin
          e.order(pool[$urandom_range(pool.size() - 1, 0)], info);
          e.cycles($urandom_range(40, 0));
        end
        reader_done = 1'b1;
      end
    join_none

    for (int unsigned step = 0; step < STEPS; step++) begin
      order_id = pool[$urandom_range(pool.size() - 1, 0)];
      instr    = FIRST + $urandom_range(INSTRUMENTS - 1, 0);
      draw     = $urandom_range(199, 0);
      if (draw < 2) begin
        void'(table_copy.clear(instr, close()));
        void'(e.publish(instr, close(), 0));
      end else if (draw < 6) begin
        // Error probes: a DUPLICATE, or an order of another instrument
        if (table_copy.live(order_id)) begin
          void'(table_copy.add(PROBE, SIDE_BID, order_id, 2000, 1, close()));
        end else begin
          void'(table_copy.delete_order(PROBE, order_id, close()));
        end
      end else if (!table_copy.live(order_id)) begin
        side = side_e'($urandom_range(1, 0));
        void'(table_copy.add(table_copy.room(order_id) ? instr : PROBE, side, order_id,
                             price(side), $urandom_range(40, 1), close()));
      end else begin
        item = table_copy.orders[order_id];
        case ($urandom_range(5, 0))
          0: void'(table_copy.modify(item.instr, order_id, item.price, $urandom_range(40, 1), close()));
          1: void'(table_copy.modify(item.instr, order_id, price(item.side), $urandom_range(40, 1),
                                     close()));
          2: void'(table_copy.reduce(item.instr, order_id, $urandom_range(item.qty, 1), close()));
          3: void'(table_copy.reduce(item.instr, order_id, item.qty + $urandom_range(1, 0), close()));
          default: void'(table_copy.delete_order(item.instr, order_id, close()));
        endcase
      end
      if (step % 64 == 63) begin
        e.msgs.wait_below(32);
      end
      if (step % 2000 == 1999) begin
        void'(e.publish(FIRST, 1'b1, 0));
        e.settle();
        reading = 1'b0;
        while (!reader_done) begin
          e.cycles(1);
        end
        table_copy.check_all(pool, $sformatf("quiet point after step %0d", step + 1));
        expect_errors($sformatf("quiet point after step %0d", step + 1));
        reading     = 1'b1;
        reader_done = 1'b0;
        fork
          begin
            while (reading) begin
              e.order(pool[$urandom_range(pool.size() - 1, 0)], info);
              e.cycles($urandom_range(40, 0));
            end
            reader_done = 1'b1;
          end
        join_none
      end
    end
    void'(e.publish(FIRST, 1'b1, 0));
    e.settle();
    reading = 1'b0;
    while (!reader_done) begin
      e.cycles(1);
    end
    table_copy.check_all(pool, "end of the mix");
    expect_errors("end of the mix");
    $display("collide_random: %0d FULL, %0d DUPLICATE, %0d NOT_FOUND, %0d REDUCE_OVER",
             table_copy.full, table_copy.duplicate, table_copy.not_found, table_copy.reduce_over);
    if (table_copy.full == 0) begin
      fail("the mix never filled a bucket pair");
    end
  endtask
endclass
