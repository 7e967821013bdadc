// Order table. Every slot folds its mixed order id into one bucket of eight
// ways in each of two banks, reads both buckets and the instrument's epoch in
// cycle S, compares the sixteen tags in S+1, decides and builds the new
// buckets in S+2, and writes them back with its level operation in S+3. A
// CLEAR only steps the instrument's epoch and enters it on the clear list, and
// a sweep clears the valid bits of dead ways afterwards in tiles that the
// slots leave idle.
module tio_obb_orders
  import tio_obb_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = NUM_INSTR,
  parameter  int unsigned BUCKETS     = NUM_BUCKETS,
  parameter  int unsigned INIT_DEPTH  = NUM_BUCKETS,
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Slots
  input logic  i_slot_valid,
  input slot_t i_slot,

  // Memory sweep after reset and CLEAR_ALL
  input logic                   i_init_valid,
  input logic [INIT_ADDR_W-1:0] i_init_addr,
  input logic                   i_flush,

  // Flow control
  input  instr_t i_clear_instr,
  output logic   o_clear_ok,
  output logic   o_sweep_req,

  // Level operations
  output logic o_op_valid,
  output op_t  o_op,

  // Order window
  output logic        o_order_done,
  output order_info_t o_order_info,

  // DUPLICATE, FULL, NOT_FOUND, REDUCE_OVER
  output logic [NUM_ORDER_COUNTERS-1:0] o_count
);

  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);
  localparam int unsigned TAG_W = ORDER_ID_W - BUCKET_BITS;
  localparam int unsigned FOLD_PIECES = (ORDER_ID_W + BUCKET_BITS - 1) / BUCKET_BITS;
  localparam int unsigned TILES = BUCKETS / TILE_DEPTH;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned WAY_COUNT_W = $clog2(NUM_WAYS + 1);

  // Epoch table, sixteen instruments to a word
  localparam int unsigned EPOCHS_PER_WORD = 16;
  localparam int unsigned EPOCH_WORD_W = EPOCHS_PER_WORD * EPOCH_W;
  localparam int unsigned EPOCH_WORDS = INSTRUMENTS / EPOCHS_PER_WORD;
  localparam int unsigned EPOCH_ADDR_W = $clog2(EPOCH_WORDS);
  localparam int unsigned EPOCH_SEL_W = $clog2(EPOCHS_PER_WORD);

  typedef logic [BUCKET_BITS-1:0] bucket_index_t;
  typedef logic [$clog2(TILES+1)-1:0] tile_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [EPOCH_ADDR_W-1:0] epoch_addr_t;
  typedef logic [EPOCH_WORD_W-1:0] epoch_word_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [CLEAR_LIST_DEPTH-1:0] entry_mask_t;
  typedef instr_t [CLEAR_LIST_DEPTH-1:0] entry_instr_t;
  typedef logic [CLEAR_LIST_DEPTH-1:0][(1<<EPOCH_W)-1:0] entry_stale_t;

  typedef struct packed {
    tag_t   tag;
    instr_t instr;
    side_e  side;
    price_t price;
    qty_t   qty;
    epoch_t epoch;
    logic   valid;
  } way_t;

  typedef way_t [NUM_WAYS-1:0] bucket_t;

  // A bank stores the valid bits, the keys and the payloads of a bucket apart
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

  typedef way_key_t [NUM_WAYS-1:0] bucket_key_t;
  typedef way_payload_t [NUM_WAYS-1:0] bucket_payload_t;

  localparam int unsigned KEY_W = $bits(bucket_key_t);
  localparam int unsigned PAYLOAD_W = $bits(bucket_payload_t);

  // The slot as the later stages keep it. The mixed ids are only needed in
  // cycle S.
  typedef struct packed {
    slot_kind_e kind;
    logic       last;
    logic       op_last;
    side_e      side;
    instr_t     instr;
    seq_t       seq;
    order_id_t  order_id;
    price_t     price;
    qty_t       qty;
    logic       book;
    logic       order;
  } stage_slot_t;

  // Bucket of a mixed id, the XOR of its pieces
  function automatic bucket_index_t fold(input order_id_t value);
    logic [FOLD_PIECES*BUCKET_BITS-1:0] padded;
    bucket_index_t folded;
    padded = (FOLD_PIECES * BUCKET_BITS)'(value);
    folded = '0;
    for (int piece = 0; piece < FOLD_PIECES; piece++) begin
      folded ^= padded[piece*BUCKET_BITS+:BUCKET_BITS];
    end
    return folded;
  endfunction

  function automatic tile_t tile_of(input bucket_index_t bucket);
    return tile_t'(bucket >> TILE_ADDR_W);
  endfunction

  function automatic way_count_t count_ways(input way_mask_t mask);
    way_count_t count;
    count = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      count += way_count_t'(mask[way]);
    end
    return count;
  endfunction

  function automatic way_mask_t lowest_one(input way_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Slot kinds
  logic                                     slot_reads_banks;
  logic                                     slot_reads_epoch;

  // Stage S
  stage_slot_t                              slot_stage;

  // Stage S+1
  logic                                     s1_valid_r;
  stage_slot_t                              s1_slot_r;
  logic                                     s1_banks_r;
  bucket_index_t                            s1_bucket_r          [NUM_BANKS];
  tag_t                                     s1_tag_r             [NUM_BANKS];
  epoch_addr_t                              s1_epoch_addr_r;

  // Stage S+2
  logic                                     s2_valid_r;
  stage_slot_t                              s2_slot_r;
  logic                                     s2_banks_r;
  bucket_index_t                            s2_bucket_r          [NUM_BANKS];
  tag_t                                     s2_tag_r             [NUM_BANKS];
  epoch_addr_t                              s2_epoch_addr_r;
  epoch_word_t                              s2_epoch_word_r;
  epoch_t                                   s2_epoch_r;
  way_mask_t                                s2_live_r            [NUM_BANKS];
  way_mask_t                                s2_match_any_r       [NUM_BANKS];
  way_mask_t                                s2_match_instr_r     [NUM_BANKS];
  way_mask_t                                s2_pick_r            [NUM_BANKS];
  way_mask_t                                s2_place_r           [NUM_BANKS];
  logic                                     s2_table_full_r;

  // Bucket words. The register holds the read word from S+1 to S+2 and the
  // new word from S+2 to the write in S+3, which the two-cycle slot spacing
  // allows.
  bucket_t                                  bucket_r             [NUM_BANKS];
  bucket_t                                  bucket_nxt           [NUM_BANKS];
  logic                                     write_r              [NUM_BANKS];
  logic                                     write_nxt            [NUM_BANKS];
  bucket_index_t                            write_bucket_r       [NUM_BANKS];

  // Bank ports
  bucket_index_t                            slot_bucket          [NUM_BANKS];
  tag_t                                     slot_tag             [NUM_BANKS];
  way_mask_t                                read_valid           [NUM_BANKS];
  bucket_key_t                              read_key             [NUM_BANKS];
  bucket_payload_t                          read_payload         [NUM_BANKS];
  bucket_t                                  read_bucket          [NUM_BANKS];
  way_mask_t                                sweep_valid          [NUM_BANKS];
  bucket_key_t                              sweep_key            [NUM_BANKS];
  way_mask_t                                write_valid          [NUM_BANKS];
  bucket_key_t                              write_key            [NUM_BANKS];
  bucket_payload_t                          write_payload        [NUM_BANKS];

  // Epoch table
  logic                                     epoch_ram_en;
  logic                                     epoch_ram_we;
  epoch_addr_t                              epoch_ram_addr;
  epoch_word_t                              epoch_ram_wdata;
  epoch_word_t                              epoch_ram_rdata;
  epoch_word_t                              epoch_word;
  logic                                     epoch_write_r;
  epoch_addr_t                              epoch_write_addr_r;
  epoch_word_t                              epoch_write_data_r;
  logic                                     epoch_write_nxt;
  epoch_word_t                              epoch_write_data_nxt;
  logic                                     epoch_init_hit;

  // Clear list
  logic                                     s1_own_epoch;
  epoch_t                                   epoch_now;
  entry_mask_t                              entry_valid;
  entry_instr_t                             entry_instr;
  entry_stale_t                             entry_stale;
  way_mask_t                                read_live            [NUM_BANKS];
  way_mask_t                                sweep_live           [NUM_BANKS];
  logic                                     clear_busy;
  instr_t                                   clear_busy_instr;
  logic                                     clear_update;
  logic                                     sweep_active;
  bucket_index_t                            sweep_position;

  // Sweep
  tile_t                                    sweep_tile;
  tile_t                                    slot_tile            [NUM_BANKS];
  logic                                     sweep_step;
  logic                                     sweep_step_r;
  bucket_index_t                            sweep_pair_r;
  way_mask_t                                sweep_clean_r        [NUM_BANKS];
  logic                                     sweep_dirty_r        [NUM_BANKS];
  bucket_index_t                            sweep_write_pair_r;
  logic                                     sweep_pending_r;
  logic                                     sweep_write_r        [NUM_BANKS];

  // Decision in S+2
  way_mask_t                                read_match_any       [NUM_BANKS];
  way_mask_t                                read_match_instr     [NUM_BANKS];
  way_mask_t                                read_first_free      [NUM_BANKS];
  way_count_t                               read_live_count      [NUM_BANKS];
  logic                                     read_insert_bank;
  logic                                     found;
  logic                                     found_any;
  way_t                                     found_entry;
  op_t                                      op_nxt;
  logic            [NUM_ORDER_COUNTERS-1:0] count_nxt;
  order_info_t                              order_info_nxt;

  // Modify result for the MOVE slot
  logic                                     move_found_r;
  side_e                                    move_side_r;
  logic                                     move_price_r;
  logic                                     move_found_nxt;
  side_e                                    move_side_nxt;
  logic                                     move_price_nxt;

  // Outputs in S+3
  logic                                     op_valid_r;
  op_t                                      op_r;
  logic            [NUM_ORDER_COUNTERS-1:0] count_r;
  logic                                     order_done_r;
  order_info_t                              order_info_r;

  function automatic way_mask_t way_valid(input bucket_t bucket);
    way_mask_t mask;
    for (int way = 0; way < NUM_WAYS; way++) begin
      mask[way] = bucket[way].valid;
    end
    return mask;
  endfunction

  // Dead when the instrument is on the clear list with the way's epoch stale
  function automatic logic way_live(input logic valid, input instr_t instr, input epoch_t epoch,
                                    input entry_mask_t list_valid, input entry_instr_t list_instr,
                                    input entry_stale_t list_stale);
    logic dead;
    dead = 1'b0;
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      dead |= list_valid[entry] && list_instr[entry] == instr && list_stale[entry][epoch];
    end
    return valid && !dead;
  endfunction

  // Stage S: bucket, tag and reads
  assign slot_stage = '{
      kind: i_slot.kind,
      last: i_slot.last,
      op_last: i_slot.op_last,
      side: i_slot.side,
      instr: i_slot.instr,
      seq: i_slot.seq,
      order_id: i_slot.order_id,
      price: i_slot.price,
      qty: i_slot.qty,
      book: i_slot.book,
      order: i_slot.order
    };

  assign slot_reads_banks = i_slot_valid && (i_slot.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE,
                                                                 SLOT_DELETE}
                                             || (i_slot.kind == SLOT_MAINT && i_slot.order));
  assign slot_reads_epoch = i_slot_valid
      && i_slot.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE, SLOT_CLEAR};

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      slot_bucket[bank] = fold(i_slot.order_mix[bank]);
      slot_tag[bank] = i_slot.order_mix[bank][ORDER_ID_W-1:BUCKET_BITS];
    end
  end

  // The sweep reads in the slot's own cycle and writes in the slot's write
  // cycle, so it may only take a tile that this slot leaves alone.
  assign sweep_tile = tile_of(sweep_position);
  assign slot_tile[0] = tile_of(slot_bucket[0]);
  assign slot_tile[1] = tile_of(slot_bucket[1]);
  assign sweep_step = i_slot_valid && sweep_active
      && !(slot_reads_banks && (slot_tile[0] == sweep_tile || slot_tile[1] == sweep_tile));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_banks_r <= 1'b0;
    end else begin
      s1_valid_r <= i_slot_valid;
      s1_banks_r <= slot_reads_banks;
    end
    if (i_slot_valid) begin
      s1_slot_r <= slot_stage;
      s1_epoch_addr_r <= epoch_addr_t'(i_slot.instr >> EPOCH_SEL_W);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        s1_bucket_r[bank] <= slot_bucket[bank];
        s1_tag_r[bank] <= slot_tag[bank];
      end
    end
  end

  // Bucket banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    tio_obb_bank #(
      .BUCKETS   (BUCKETS),
      .KEY_W     (KEY_W),
      .PAYLOAD_W (PAYLOAD_W),
      .INIT_DEPTH(INIT_DEPTH)
    ) u_bank (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_valid        (i_init_valid),
      .i_init_addr         (i_init_addr),
      .i_read              (slot_reads_banks),
      .i_read_bucket       (slot_bucket[bank]),
      .o_read_valid        (read_valid[bank]),
      .o_read_key          (read_key[bank]),
      .o_read_payload      (read_payload[bank]),
      .i_write             (write_r[bank]),
      .i_write_bucket      (write_bucket_r[bank]),
      .i_write_valid       (write_valid[bank]),
      .i_write_key         (write_key[bank]),
      .i_write_payload     (write_payload[bank]),
      .i_sweep_read        (sweep_step),
      .i_sweep_read_bucket (sweep_position),
      .o_sweep_valid       (sweep_valid[bank]),
      .o_sweep_key         (sweep_key[bank]),
      .i_sweep_write       (sweep_write_r[bank]),
      .i_sweep_write_bucket(sweep_write_pair_r),
      .i_sweep_write_valid (sweep_clean_r[bank])
    );

    always_comb begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        read_bucket[bank][way] = '{
          tag: read_payload[bank][way].tag,
          instr: read_key[bank][way].instr,
          side: read_payload[bank][way].side,
          price: read_payload[bank][way].price,
          qty: read_payload[bank][way].qty,
          epoch: read_key[bank][way].epoch,
          valid: read_valid[bank][way]
        };
        write_valid[bank][way] = bucket_r[bank][way].valid;
        write_key[bank][way] = '{
          instr: bucket_r[bank][way].instr,
          epoch: bucket_r[bank][way].epoch
        };
        write_payload[bank][way] = '{
          tag: bucket_r[bank][way].tag,
          side: bucket_r[bank][way].side,
          price: bucket_r[bank][way].price,
          qty: bucket_r[bank][way].qty
        };
      end
    end
  end

  // Epoch table
  assign epoch_init_hit = i_init_valid && (32'(i_init_addr) < EPOCH_WORDS);

  always_comb begin
    epoch_ram_en = 1'b0;
    epoch_ram_we = 1'b0;
    epoch_ram_addr = epoch_addr_t'(i_slot.instr >> EPOCH_SEL_W);
    epoch_ram_wdata = epoch_write_data_r;
    if (epoch_init_hit) begin
      epoch_ram_en = 1'b1;
      epoch_ram_we = 1'b1;
      epoch_ram_addr = epoch_addr_t'(i_init_addr);
      epoch_ram_wdata = '0;
    end else if (epoch_write_r) begin
      epoch_ram_en   = 1'b1;
      epoch_ram_we   = 1'b1;
      epoch_ram_addr = epoch_write_addr_r;
    end else if (slot_reads_epoch) begin
      epoch_ram_en = 1'b1;
    end
  end

  tio_ram_1rw #(
    .DEPTH(EPOCH_WORDS),
    .WIDTH(EPOCH_WORD_W)
  ) u_epochs (
    .i_clk  (i_clk),
    .i_en   (epoch_ram_en),
    .i_we   (epoch_ram_we),
    .i_addr (epoch_ram_addr),
    .i_wdata(epoch_ram_wdata),
    .o_rdata(epoch_ram_rdata)
  );

  assign epoch_word = (epoch_write_r && epoch_write_addr_r == s1_epoch_addr_r) ?
      epoch_write_data_r : epoch_ram_rdata;

  // Liveness of the read words. A way of the slot's own instrument also
  // needs the instrument's current epoch, whatever the list holds.
  assign s1_own_epoch = s1_slot_r.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE};
  assign epoch_now = epoch_word[EPOCH_SEL_W'(s1_slot_r.instr)*EPOCH_W+:EPOCH_W];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        read_live[bank][way] = way_live(
          read_bucket[bank][way].valid,
          read_bucket[bank][way].instr,
          read_bucket[bank][way].epoch,
          entry_valid,
          entry_instr,
          entry_stale
        ) && !(s1_own_epoch && read_bucket[bank][way].instr == s1_slot_r.instr &&
               read_bucket[bank][way].epoch != epoch_now);
        sweep_live[bank][way] = way_live(
          sweep_valid[bank][way],
          sweep_key[bank][way].instr,
          sweep_key[bank][way].epoch,
          entry_valid,
          entry_instr,
          entry_stale
        );
      end
    end
  end

  // Tags, instruments and the insert choice of the read words
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        read_match_any[bank][way] = read_live[bank][way]
            && read_bucket[bank][way].tag == s1_tag_r[bank];
        read_match_instr[bank][way] = read_match_any[bank][way]
            && read_bucket[bank][way].instr == s1_slot_r.instr;
      end
      read_live_count[bank] = count_ways(read_live[bank]);
      read_first_free[bank] = lowest_one(~read_live[bank]);
    end
    read_insert_bank = read_live_count[1] < read_live_count[0];
  end

  // Stage S+1: compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_banks_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_banks_r <= s1_banks_r;
    end
    if (s1_valid_r) begin
      s2_slot_r <= s1_slot_r;
      s2_epoch_addr_r <= s1_epoch_addr_r;
      s2_epoch_word_r <= epoch_word;
      s2_table_full_r <= read_live_count[read_insert_bank] == way_count_t'(NUM_WAYS);
      s2_epoch_r <= epoch_now;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        s2_bucket_r[bank] <= s1_bucket_r[bank];
        s2_tag_r[bank] <= s1_tag_r[bank];
        for (int way = 0; way < NUM_WAYS; way++) begin
          s2_live_r[bank][way] <= read_live[bank][way];
          s2_match_any_r[bank][way] <= read_match_any[bank][way];
          s2_match_instr_r[bank][way] <= read_match_instr[bank][way];
          s2_pick_r[bank][way] <= (s1_slot_r.kind == SLOT_MAINT) ? read_match_any[bank][way]
              : read_match_instr[bank][way];
          s2_place_r[bank][way] <= read_first_free[bank][way] && (bank == int'(read_insert_bank));
        end
      end
    end
  end

  // Stage S+2: decide. The match vectors hold one bit at most, so the way is
  // picked by AND-OR rather than by an index. A message uses the way of its
  // own instrument and the order window the way of any instrument, so one
  // pick serves both.
  always_comb begin
    found = |{s2_match_instr_r[1], s2_match_instr_r[0]};
    found_any = |{s2_match_any_r[1], s2_match_any_r[0]};
    found_entry = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (s2_pick_r[bank][way]) begin
          found_entry |= bucket_r[bank][way];
        end
      end
    end
  end

  always_comb begin
    op_t  op;
    way_t changed;
    logic change_way;
    logic remove_way;
    logic place_way;

    op = '0;
    op.last = s2_slot_r.last;
    op.op_last = s2_slot_r.op_last;
    op.side = s2_slot_r.side;
    op.instr = s2_slot_r.instr;
    op.seq = s2_slot_r.seq;
    count_nxt = '0;
    order_info_nxt = '0;
    move_found_nxt = move_found_r;
    move_side_nxt = move_side_r;
    move_price_nxt = move_price_r;
    epoch_write_nxt = 1'b0;
    epoch_write_data_nxt = s2_epoch_word_r;
    epoch_write_data_nxt[EPOCH_SEL_W'(s2_slot_r.instr)*EPOCH_W+:EPOCH_W] = s2_epoch_r + 1'b1;

    changed = found_entry;
    change_way = 1'b0;
    remove_way = 1'b0;
    place_way = 1'b0;

    case (s2_slot_r.kind)
      SLOT_ADD: begin
        if (found_any) begin
          op.kind = OP_MARK;
          count_nxt[CNT_DUPLICATE-CNT_DUPLICATE] = 1'b1;
        end else if (s2_table_full_r) begin
          op.kind = OP_MARK;
          count_nxt[CNT_FULL-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind = OP_LEVEL;
          op.price = s2_slot_r.price;
          op.qty_delta = delta_t'({1'b0, s2_slot_r.qty});
          op.count_delta = 2'sd1;
          place_way = 1'b1;
        end
      end
      SLOT_MODIFY: begin
        move_found_nxt = found;
        move_side_nxt  = found_entry.side;
        move_price_nxt = found && found_entry.price != s2_slot_r.price;
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind  = OP_LEVEL;
          op.side  = found_entry.side;
          op.price = found_entry.price;
          if (found_entry.price == s2_slot_r.price) begin
            op.qty_delta   = delta_t'({1'b0, s2_slot_r.qty}) - delta_t'({1'b0, found_entry.qty});
            op.count_delta = 2'sd0;
          end else begin
            op.qty_delta   = -delta_t'({1'b0, found_entry.qty});
            op.count_delta = -2'sd1;
          end
          changed.price = s2_slot_r.price;
          changed.qty = s2_slot_r.qty;
          change_way = 1'b1;
        end
      end
      SLOT_MOVE: begin
        op.side = move_side_r;
        if (move_found_r && move_price_r) begin
          op.kind = OP_LEVEL;
          op.price = s2_slot_r.price;
          op.qty_delta = delta_t'({1'b0, s2_slot_r.qty});
          op.count_delta = 2'sd1;
        end else begin
          op.kind = OP_NONE;
          if (!move_found_r) begin
            op.side = s2_slot_r.side;
          end
        end
      end
      SLOT_REDUCE: begin
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind  = OP_LEVEL;
          op.side  = found_entry.side;
          op.price = found_entry.price;
          if (s2_slot_r.qty < found_entry.qty) begin
            op.qty_delta = -delta_t'({1'b0, s2_slot_r.qty});
            op.count_delta = 2'sd0;
            changed.qty = found_entry.qty - s2_slot_r.qty;
            change_way = 1'b1;
          end else begin
            op.qty_delta = -delta_t'({1'b0, found_entry.qty});
            op.count_delta = -2'sd1;
            remove_way = 1'b1;
            count_nxt[CNT_REDUCE_OVER-CNT_DUPLICATE] = s2_slot_r.qty != found_entry.qty;
          end
        end
      end
      SLOT_DELETE: begin
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind = OP_LEVEL;
          op.side = found_entry.side;
          op.price = found_entry.price;
          op.qty_delta = -delta_t'({1'b0, found_entry.qty});
          op.count_delta = -2'sd1;
          remove_way = 1'b1;
        end
      end
      SLOT_CLEAR: begin
        op.kind = OP_CLEAR;
        epoch_write_nxt = 1'b1;
      end
      SLOT_PUBLISH: begin
        op.kind = OP_PUBLISH;
      end
      SLOT_CLOSE: begin
        op.kind = OP_CLOSE;
      end
      default: begin
        op.kind = OP_MAINT;
        op.book = s2_slot_r.book;
        if (s2_slot_r.order && found_any) begin
          order_info_nxt.found = 1'b1;
          order_info_nxt.bank  = |s2_match_any_r[1];
          order_info_nxt.side  = found_entry.side;
          order_info_nxt.instr = found_entry.instr;
          order_info_nxt.price = found_entry.price;
          order_info_nxt.qty   = found_entry.qty;
        end
      end
    endcase
    op_nxt = op;

    // New buckets, with every dead way freed on the way back
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_nxt[bank] = s2_banks_r && s2_slot_r.kind != SLOT_MAINT &&
        (|(way_valid(bucket_r[bank]) & ~s2_live_r[bank]));
      for (int way = 0; way < NUM_WAYS; way++) begin
        bucket_nxt[bank][way] = bucket_r[bank][way];
        bucket_nxt[bank][way].valid = s2_live_r[bank][way];
        if (s2_match_instr_r[bank][way] && change_way) begin
          bucket_nxt[bank][way] = changed;
          write_nxt[bank] = 1'b1;
        end
        if (s2_match_instr_r[bank][way] && remove_way) begin
          bucket_nxt[bank][way].valid = 1'b0;
          write_nxt[bank] = 1'b1;
        end
        if (s2_place_r[bank][way] && place_way) begin
          bucket_nxt[bank][way] = '{
            tag: s2_tag_r[bank],
            instr: s2_slot_r.instr,
            side: s2_slot_r.side,
            price: s2_slot_r.price,
            qty: s2_slot_r.qty,
            epoch: s2_epoch_r,
            valid: 1'b1
          };
          write_nxt[bank] = 1'b1;
        end
      end
    end
  end

  // CLEAR in flight, which the clear check counts until its list update lands
  assign clear_busy = (s1_valid_r && s1_slot_r.kind == SLOT_CLEAR)
      || (s2_valid_r && s2_slot_r.kind == SLOT_CLEAR);
  assign clear_busy_instr = (s1_valid_r && s1_slot_r.kind == SLOT_CLEAR) ? s1_slot_r.instr
      : s2_slot_r.instr;

  // Bucket register and stage S+3
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s1_valid_r && s1_banks_r) begin
        bucket_r[bank] <= read_bucket[bank];
      end else if (s2_valid_r && s2_banks_r) begin
        bucket_r[bank] <= bucket_nxt[bank];
      end
      if (s2_valid_r) begin
        write_bucket_r[bank] <= s2_bucket_r[bank];
      end
    end
    if (s2_valid_r) begin
      op_r <= op_nxt;
      order_info_r <= order_info_nxt;
      epoch_write_addr_r <= s2_epoch_addr_r;
      epoch_write_data_r <= epoch_write_data_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      count_r <= '0;
      order_done_r <= 1'b0;
      epoch_write_r <= 1'b0;
      move_found_r <= 1'b0;
      move_side_r <= SIDE_BID;
      move_price_r <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        write_r[bank] <= 1'b0;
      end
    end else begin
      op_valid_r <= s2_valid_r;
      count_r <= s2_valid_r ? count_nxt : '0;
      order_done_r <= s2_valid_r && s2_slot_r.kind == SLOT_MAINT && s2_slot_r.order;
      epoch_write_r <= s2_valid_r && epoch_write_nxt;
      if (s2_valid_r) begin
        move_found_r <= move_found_nxt;
        move_side_r  <= move_side_nxt;
        move_price_r <= move_price_nxt;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        write_r[bank] <= s2_valid_r && write_nxt[bank];
      end
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_count = count_r;
  assign o_order_done = order_done_r;
  assign o_order_info = order_info_r;

  // Clear list and sweep position
  assign clear_update = s2_valid_r && s2_slot_r.kind == SLOT_CLEAR;

  tio_obb_clear_list #(
    .BUCKETS(BUCKETS)
  ) u_clear_list (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_clear_instr (i_clear_instr),
    .i_clear_busy  (clear_busy),
    .i_busy_instr  (clear_busy_instr),
    .o_clear_ok    (o_clear_ok),
    .i_update      (clear_update),
    .i_update_instr(s2_slot_r.instr),
    .i_update_epoch(s2_epoch_r),
    .o_entry_valid (entry_valid),
    .o_entry_instr (entry_instr),
    .o_entry_stale (entry_stale),
    .i_slot_valid  (i_slot_valid),
    .i_step        (sweep_step),
    .o_active      (sweep_active),
    .o_position    (sweep_position),
    .o_sweep_req   (o_sweep_req)
  );

  // Sweep: clean in S+1, write the valid bits back in S+3
  always_ff @(posedge i_clk) begin
    if (sweep_step) begin
      sweep_pair_r <= sweep_position;
    end
    if (sweep_step_r) begin
      sweep_write_pair_r <= sweep_pair_r;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sweep_clean_r[bank] <= sweep_live[bank];
        sweep_dirty_r[bank] <= |(sweep_valid[bank] & ~sweep_live[bank]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sweep_step_r <= 1'b0;
      sweep_pending_r <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sweep_write_r[bank] <= 1'b0;
      end
    end else begin
      sweep_step_r <= sweep_step;
      sweep_pending_r <= sweep_step_r;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sweep_write_r[bank] <= sweep_pending_r && sweep_dirty_r[bank];
      end
    end
  end

  // Assertions
  logic sweep_writes;
  logic sweep_on_slot_tile;
  tile_t write_tile[NUM_BANKS];
  tile_t sweep_write_tile;
  logic [$clog2(NUM_BANKS*NUM_WAYS+1)-1:0] id_matches;

  assign sweep_writes = sweep_write_r[0] || sweep_write_r[1];
  assign write_tile[0] = tile_of(write_bucket_r[0]);
  assign write_tile[1] = tile_of(write_bucket_r[1]);
  assign sweep_write_tile = tile_of(sweep_write_pair_r);
  assign sweep_on_slot_tile = (write_r[0] && write_tile[0] == sweep_write_tile)
      || (write_r[1] && write_tile[1] == sweep_write_tile);
  assign id_matches = $countones({s2_match_any_r[1], s2_match_any_r[0]});

  a_even_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid |=> !i_slot_valid ##2 !i_slot_valid);
  a_op_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_valid |-> ##OP_OFFSET o_op_valid);
  a_op_only_after_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid |-> $past(
    i_slot_valid, OP_OFFSET
  ));
  a_no_slot_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !i_slot_valid);
  a_clear_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid && i_slot.kind == SLOT_CLEAR |-> o_clear_ok && i_clear_instr == i_slot.instr);
  a_slot_mix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_reads_banks |-> i_slot.order_mix == mix_order_id_banks(
    i_slot.order_id
  ));
  a_move_follows_modify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid && i_slot.kind == SLOT_MOVE |->
      s2_valid_r && s2_slot_r.kind == SLOT_MODIFY && s2_slot_r.order_id == i_slot.order_id);
  a_one_live_way_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_banks_r |-> id_matches <= 1);
  a_epoch_forward_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(epoch_write_r && slot_reads_epoch));
  a_sweep_not_on_slot_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_writes |-> !sweep_on_slot_tile);
  a_sweep_write_in_write_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_writes |-> !i_slot_valid);
  a_no_slot_write_in_read_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid |-> !write_r[0] && !write_r[1] && !epoch_write_r);

endmodule
