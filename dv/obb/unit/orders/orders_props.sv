// Order table properties, bound into the order table
module tio_obb_orders_props
  import tio_obb_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = NUM_INSTR,
  parameter  int unsigned BUCKETS     = NUM_BUCKETS,
  parameter  int unsigned INIT_DEPTH  = NUM_BUCKETS,
  localparam int unsigned EPOCHS      = 1 << EPOCH_W
) (
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input logic                                 i_slot_valid,
  input slot_t                                i_slot,
  input logic                                 i_init_valid,
  input logic        [$clog2(INIT_DEPTH)-1:0] i_init_addr,
  input logic                                 i_flush,
  input logic                                 o_op_valid,
  input op_t                                  o_op,
  input logic                                 o_order_done,
  input order_info_t                          o_order_info,
  input logic        [NUM_ORDER_COUNTERS-1:0] o_count,

  // Epoch table port and clear list entries
  input logic                                            i_epoch_en,
  input logic                                            i_epoch_we,
  input logic   [$clog2(INSTRUMENTS/16)-1:0]             i_epoch_addr,
  input logic   [            16*EPOCH_W-1:0]             i_epoch_wdata,
  input logic   [      CLEAR_LIST_DEPTH-1:0]             i_entry_valid,
  input instr_t [      CLEAR_LIST_DEPTH-1:0]             i_entry_instr,
  input logic   [      CLEAR_LIST_DEPTH-1:0][EPOCHS-1:0] i_entry_stale
);

  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);
  localparam int unsigned TAG_W = ORDER_ID_W - BUCKET_BITS;
  localparam int unsigned FOLD_PIECES = (ORDER_ID_W + BUCKET_BITS - 1) / BUCKET_BITS;
  localparam int unsigned EPOCHS_PER_WORD = 16;
  localparam int unsigned EPOCH_WORDS = INSTRUMENTS / EPOCHS_PER_WORD;
  localparam int unsigned EPOCH_ADDR_W = $clog2(EPOCH_WORDS);
  localparam int unsigned EPOCH_SEL_W = $clog2(EPOCHS_PER_WORD);
  localparam int unsigned MATCH_W = $clog2(NUM_BANKS * NUM_WAYS + 1);
  localparam int unsigned REST_SLOTS = 64;

  typedef logic [BUCKET_BITS-1:0] bucket_index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [EPOCHS_PER_WORD*EPOCH_W-1:0] epoch_word_t;

  // Bucket layout at the bank ports: valid bits, keys and payloads
  typedef struct packed {
    instr_t instr;
    epoch_t epoch;
  } way_key_t;

  typedef struct packed {
    tag_t   tag;
    side_e  side;
    price_t price;
    qty_t   qty;
  } way_payload_t;

  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef way_key_t [NUM_WAYS-1:0] bucket_key_t;
  typedef way_payload_t [NUM_WAYS-1:0] bucket_payload_t;

  // Bucket and tag of an id in each bank: four Feistel rounds on the id's
  // halves, then a fold of the result
  function automatic logic [31:0] rotl32(input logic [31:0] value, input int amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic order_id_t mixed(input int bank, input order_id_t id);
    logic [31:0] left;
    logic [31:0] right;
    logic [31:0] key;
    logic [31:0] next;
    left  = id[63:32];
    right = id[31:0];
    for (int round = 0; round < MIX_ROUNDS; round++) begin
      key   = (bank == 0) ? MIX_KEYS_BANK0[round] : MIX_KEYS_BANK1[round];
      next  = left ^ ((rotl32(right, 1) & rotl32(right, 8)) ^ rotl32(right, 2)) ^ key;
      left  = right;
      right = next;
    end
    return {left, right};
  endfunction

  function automatic bucket_index_t bucket_of(input int bank, input order_id_t id);
    logic [FOLD_PIECES*BUCKET_BITS-1:0] padded;
    bucket_index_t folded;
    padded = (FOLD_PIECES * BUCKET_BITS)'(mixed(bank, id));
    folded = '0;
    for (int piece = 0; piece < FOLD_PIECES; piece++) begin
      folded ^= padded[piece*BUCKET_BITS+:BUCKET_BITS];
    end
    return folded;
  endfunction

  function automatic tag_t tag_of(input int bank, input order_id_t id);
    return mixed(bank, id) >> BUCKET_BITS;
  endfunction

  // Checks start once the memory sweep after reset has run
  logic swept_r;
  logic active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r <= 1'b0;
    end else if (i_init_valid) begin
      swept_r <= 1'b1;
    end
  end

  assign active = i_rst_n && swept_r && !i_init_valid;

  // The followed order id. A proof harness drives fixed_id with a free value
  // that it keeps, and names its buckets and tags by free values too, so
  // that the solver need not match two copies of the hash. Simulation
  // follows the id
  // of an ADD that inserted, and moves on to the next one some slots after
  // the order has gone.
  logic      watch;
  order_id_t watch_id;
  logic      rearm;

`ifdef OBB_FORMAL
  order_id_t     fixed_id;
  bucket_index_t fixed_bucket[NUM_BANKS];
  tag_t          fixed_tag   [NUM_BANKS];

  assign watch    = 1'b1;
  assign watch_id = fixed_id;
  assign rearm    = 1'b0;
`else
  logic                                 watch_r;
  order_id_t                            watch_id_r;
  logic      [$clog2(REST_SLOTS+1)-1:0] rest_r;

  assign watch    = watch_r;
  assign watch_id = watch_id_r;
`endif

  // Slots at the operation's cycle
  logic  slot_valid_r[OP_OFFSET];
  slot_t slot_r      [OP_OFFSET];
  slot_t done;
  logic  done_valid;
  logic  on_watch;

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < OP_OFFSET; stage++) begin
      if (!i_rst_n) begin
        slot_valid_r[stage] <= 1'b0;
      end else begin
        slot_valid_r[stage] <= (stage == 0) ? i_slot_valid : slot_valid_r[stage-1];
      end
      slot_r[stage] <= (stage == 0) ? i_slot : slot_r[stage-1];
    end
  end

  assign done = slot_r[OP_OFFSET-1];
  assign done_valid = slot_valid_r[OP_OFFSET-1] && active;
  assign on_watch   = done_valid && watch && done.order_id == watch_id
      && (done.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE}
          || (done.kind == SLOT_MAINT && done.order));

  // Reference of the followed order
  logic   live_r;
  instr_t instr_r;
  side_e  side_r;
  price_t price_r;
  qty_t   qty_r;
  logic   found;
  logic   added;

  assign found = live_r && (done.kind == SLOT_ADD || done.kind == SLOT_MAINT
      || done.instr == instr_r);
  assign added = done_valid && done.kind == SLOT_ADD && o_op.kind == OP_LEVEL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      live_r <= 1'b0;
    end else if (on_watch && done.kind == SLOT_ADD && !live_r && o_op.kind == OP_LEVEL) begin
      live_r  <= 1'b1;
      instr_r <= done.instr;
      side_r  <= done.side;
      price_r <= done.price;
      qty_r   <= done.qty;
    end else if (on_watch && found) begin
      case (done.kind)
        SLOT_MODIFY: begin
          price_r <= done.price;
          qty_r   <= done.qty;
        end
        SLOT_REDUCE: begin
          if (done.qty < qty_r) begin
            qty_r <= qty_r - done.qty;
          end else begin
            live_r <= 1'b0;
          end
        end
        SLOT_DELETE: begin
          live_r <= 1'b0;
        end
        default: begin
        end
      endcase
    end else if (done_valid && done.kind == SLOT_CLEAR && done.instr == instr_r) begin
      live_r <= 1'b0;
    end
`ifndef OBB_FORMAL
    if (rearm) begin
      live_r  <= 1'b1;
      instr_r <= done.instr;
      side_r  <= done.side;
      price_r <= done.price;
      qty_r   <= done.qty;
    end
`endif
  end

`ifndef OBB_FORMAL
  assign rearm = added && (!watch_r || (!live_r && rest_r == REST_SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      rest_r  <= '0;
    end else if (rearm) begin
      watch_r    <= 1'b1;
      watch_id_r <= done.order_id;
      rest_r     <= '0;
    end else if (done_valid && !live_r && rest_r != REST_SLOTS) begin
      rest_r <= rest_r + 1'b1;
    end
  end
`endif

  // What a lookup of the followed id must give
  logic   level_right;
  delta_t remove_delta;

  assign remove_delta = -delta_t'({1'b0, qty_r});

  always_comb begin
    level_right = o_op.kind == OP_LEVEL && o_op.side == side_r && o_op.price == price_r;
    case (done.kind)
      SLOT_MODIFY: begin
        if (done.price == price_r) begin
          level_right &= o_op.qty_delta == delta_t'({1'b0, done.qty}) + remove_delta
              && o_op.count_delta == 2'sd0;
        end else begin
          level_right &= o_op.qty_delta == remove_delta && o_op.count_delta == -2'sd1;
        end
      end
      SLOT_REDUCE: begin
        if (done.qty < qty_r) begin
          level_right &= o_op.qty_delta == -delta_t'({1'b0, done.qty}) && o_op.count_delta == 2'sd0;
        end else begin
          level_right &= o_op.qty_delta == remove_delta && o_op.count_delta == -2'sd1;
        end
      end
      SLOT_DELETE: begin
        level_right &= o_op.qty_delta == remove_delta && o_op.count_delta == -2'sd1;
      end
      default: begin
      end
    endcase
  end

  logic ok_live_found;
  logic ok_dead_no_match;

  always_comb begin
    ok_live_found = 1'b1;
    ok_dead_no_match = 1'b1;
    if (on_watch && found) begin
      case (done.kind)
        SLOT_ADD: ok_live_found = o_op.kind == OP_MARK && o_count[CNT_DUPLICATE-CNT_DUPLICATE];
        SLOT_MAINT: begin
          ok_live_found = o_order_done && o_order_info.found && o_order_info.instr == instr_r
              && o_order_info.side == side_r && o_order_info.price == price_r
              && o_order_info.qty == qty_r;
        end
        default:  ok_live_found = level_right;
      endcase
    end
    if (on_watch && !found) begin
      case (done.kind)
        SLOT_ADD:   ok_dead_no_match = !o_count[CNT_DUPLICATE-CNT_DUPLICATE];
        SLOT_MAINT: ok_dead_no_match = o_order_done && !o_order_info.found;
        default: begin
          ok_dead_no_match = o_op.kind == OP_MARK && o_count[CNT_NOT_FOUND-CNT_DUPLICATE];
        end
      endcase
    end
  end

  // Copies of the followed buckets, taken at the bank ports, and of the
  // epoch table. The memory sweep clears valid bits, the table's own sweep
  // writes valid bits alone, and a slot writes the valid bits, the keys and
  // the payload of the ways that it names.
  bucket_index_t   watch_bucket[  NUM_BANKS];
  tag_t            watch_tag   [  NUM_BANKS];
  way_mask_t       valid       [  NUM_BANKS];
  bucket_key_t     key         [  NUM_BANKS];
  bucket_payload_t payload     [  NUM_BANKS];
  epoch_word_t     epoch_copy_r[EPOCH_WORDS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_copy
    logic          init_write;
    logic          slot_write;
    logic          sweep_write;
    bucket_index_t init_bucket;
    bucket_index_t slot_bucket;
    bucket_index_t sweep_bucket;

`ifdef OBB_FORMAL
    assign watch_bucket[bank] = fixed_bucket[bank];
    assign watch_tag[bank] = fixed_tag[bank];
`else
    assign watch_bucket[bank] = bucket_of(bank, watch_id);
    assign watch_tag[bank] = tag_of(bank, watch_id);
`endif
    assign init_write   = i_init_valid && 32'(i_init_addr) < BUCKETS;
    assign init_bucket  = bucket_index_t'(i_init_addr);
    assign slot_write   = g_bank[bank].u_bank.i_write;
    assign slot_bucket  = g_bank[bank].u_bank.i_write_bucket;
    assign sweep_write  = g_bank[bank].u_bank.i_sweep_write;
    assign sweep_bucket = g_bank[bank].u_bank.i_sweep_write_bucket;

`ifdef OBB_FORMAL
    way_mask_t       valid_r;
    bucket_key_t     key_r;
    bucket_payload_t payload_r;

    always_ff @(posedge i_clk) begin
      if (init_write && init_bucket == watch_bucket[bank]) begin
        valid_r <= '0;
      end else if (slot_write && slot_bucket == watch_bucket[bank]) begin
        valid_r <= g_bank[bank].u_bank.i_write_valid;
        key_r   <= g_bank[bank].u_bank.i_write_key;
        for (int way = 0; way < NUM_WAYS; way++) begin
          if (g_bank[bank].u_bank.i_write_way[way]) begin
            payload_r[way] <= g_bank[bank].u_bank.i_write_payload;
          end
        end
      end else if (sweep_write && sweep_bucket == watch_bucket[bank]) begin
        valid_r <= g_bank[bank].u_bank.i_sweep_write_valid;
      end
    end

    assign valid[bank]   = valid_r;
    assign key[bank]     = key_r;
    assign payload[bank] = payload_r;
`else
    way_mask_t       valid_r  [BUCKETS];
    bucket_key_t     key_r    [BUCKETS];
    bucket_payload_t payload_r[BUCKETS];

    always_ff @(posedge i_clk) begin
      if (init_write) begin
        valid_r[init_bucket] <= '0;
      end
      if (slot_write) begin
        valid_r[slot_bucket] <= g_bank[bank].u_bank.i_write_valid;
        key_r[slot_bucket]   <= g_bank[bank].u_bank.i_write_key;
        for (int way = 0; way < NUM_WAYS; way++) begin
          if (g_bank[bank].u_bank.i_write_way[way]) begin
            payload_r[slot_bucket][way] <= g_bank[bank].u_bank.i_write_payload;
          end
        end
      end
      if (sweep_write && !(slot_write && slot_bucket == sweep_bucket)) begin
        valid_r[sweep_bucket] <= g_bank[bank].u_bank.i_sweep_write_valid;
      end
    end

    assign valid[bank]   = valid_r[watch_bucket[bank]];
    assign key[bank]     = key_r[watch_bucket[bank]];
    assign payload[bank] = payload_r[watch_bucket[bank]];
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_epoch_en && i_epoch_we) begin
      epoch_copy_r[i_epoch_addr] <= i_epoch_wdata;
    end
  end

  function automatic epoch_t current_epoch(input instr_t instr);
    epoch_word_t epochs;
    epochs = epoch_copy_r[EPOCH_ADDR_W'(instr>>EPOCH_SEL_W)];
    return epochs[EPOCH_SEL_W'(instr)*EPOCH_W+:EPOCH_W];
  endfunction

  function automatic logic way_dead(input way_key_t way);
    logic dead;
    dead = 1'b0;
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      dead |= i_entry_valid[entry] && i_entry_instr[entry] == way.instr
          && i_entry_stale[entry][way.epoch];
    end
    return dead;
  endfunction

  // One live way per id, and a way of an older epoch than its instrument's
  // current one is dead
  logic [MATCH_W-1:0] id_ways;
  logic               ok_one_live_way;
  logic               ok_clear_no_revive;

  always_comb begin
    id_ways = '0;
    ok_clear_no_revive = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (valid[bank][way] && !way_dead(key[bank][way])) begin
          if (payload[bank][way].tag == watch_tag[bank]) begin
            id_ways += 1'b1;
          end
          if (key[bank][way].epoch != current_epoch(key[bank][way].instr)) begin
            ok_clear_no_revive = 1'b0;
          end
        end
      end
    end
    ok_one_live_way = !watch || id_ways <= MATCH_W'(1);
    ok_clear_no_revive = ok_clear_no_revive || !watch;
  end

  p_live_found :
  assert property (@(posedge i_clk) disable iff (!active) ok_live_found);

  p_dead_no_match :
  assert property (@(posedge i_clk) disable iff (!active) ok_dead_no_match);

  p_one_live_way :
  assert property (@(posedge i_clk) disable iff (!active) ok_one_live_way);

  p_clear_no_revive :
  assert property (@(posedge i_clk) disable iff (!active) ok_clear_no_revive);

endmodule

bind tio_obb_orders tio_obb_orders_props #(
  .INSTRUMENTS(INSTRUMENTS),
  .BUCKETS    (BUCKETS),
  .INIT_DEPTH (INIT_DEPTH)
) u_orders_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_slot_valid (i_slot_valid),
  .i_slot       (i_slot),
  .i_init_valid (i_init_valid),
  .i_init_addr  (i_init_addr),
  .i_flush      (i_flush),
  .o_op_valid   (o_op_valid),
  .o_op         (o_op),
  .o_order_done (o_order_done),
  .o_order_info (o_order_info),
  .o_count      (o_count),
  .i_epoch_en   (epoch_ram_en),
  .i_epoch_we   (epoch_ram_we),
  .i_epoch_addr (epoch_ram_addr),
  .i_epoch_wdata(epoch_ram_wdata),
  .i_entry_valid(entry_valid),
  .i_entry_instr(entry_instr),
  .i_entry_stale(entry_stale)
);
