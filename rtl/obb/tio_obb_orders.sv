// Order table. Every slot folds its mixed order id into one bucket of eight
// ways in each of two banks, reads both buckets and the instrument's epoch in
// cycle S, compares the sixteen tags and keeps only the found way in S+1,
// decides and builds the new valid bits, keys and one way's payload in S+2,
// and writes them back with its level operation in S+3. A CLEAR only steps
// the instrument's epoch and enters it on the clear list, and a sweep clears
// the valid bits of dead ways afterwards in tiles that the slots leave idle.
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

  // A bank keeps the valid bits and the keys of a bucket as whole words, and
  // the payload of every way in a memory of its own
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
  localparam int unsigned PAYLOAD_W = $bits(way_payload_t);

  // The way that a slot found, all that S+2 needs of the keys and payloads
  typedef struct packed {
    instr_t instr;
    side_e  side;
    price_t price;
    qty_t   qty;
  } found_t;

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

  // Slot kinds
  logic                                     slot_reads_banks;
  logic                                     slot_reads_epoch;

  // Stage S
  stage_slot_t                              slot_stage;

  // Slot in S+1 and S+2
  stage_slot_t                              slot_r;
  bucket_index_t                            bucket_r             [NUM_BANKS];
  tag_t                                     tag_r                [NUM_BANKS];
  epoch_addr_t                              epoch_addr_r;

  // Stage S+1
  logic                                     s1_valid_r;
  logic                                     s1_banks_r;

  // Stage S+2
  logic                                     s2_valid_r;
  logic                                     s2_banks_r;
  epoch_word_t                              s2_epoch_word_r;
  epoch_t                                   s2_epoch_r;
  way_mask_t                                s2_live_r            [NUM_BANKS];
  way_mask_t                                s2_match_instr_r     [NUM_BANKS];
  way_mask_t                                s2_place_r           [NUM_BANKS];
  logic                                     s2_found_any_r;
  logic                                     s2_found_bank_r;
  found_t                                   s2_found_r;
  logic                                     s2_table_full_r;
  logic                                     s2_tag_bank_r;

  // Valid and key words. Each register holds the read word from S+1 to S+2
  // and the new word from S+2 to the write in S+3, which the two-cycle slot
  // spacing allows.
  way_mask_t                                valid_r              [NUM_BANKS];
  way_mask_t                                valid_nxt            [NUM_BANKS];
  bucket_key_t                              key_r                [NUM_BANKS];
  bucket_key_t                              key_nxt              [NUM_BANKS];

  // Stage S+3 writes
  logic                                     write_r              [NUM_BANKS];
  logic                                     write_nxt            [NUM_BANKS];
  bucket_index_t                            write_bucket_r       [NUM_BANKS];
  way_mask_t                                write_way_r          [NUM_BANKS];
  way_mask_t                                write_way_nxt        [NUM_BANKS];
  way_payload_t                             write_payload_r;
  way_payload_t                             write_payload_nxt;

  // Bank ports
  bucket_index_t                            slot_bucket          [NUM_BANKS];
  tag_t                                     slot_tag             [NUM_BANKS];
  way_mask_t                                read_valid           [NUM_BANKS];
  bucket_key_t                              read_key             [NUM_BANKS];
  bucket_payload_t                          read_payload         [NUM_BANKS];
  way_mask_t                                read_forward         [NUM_BANKS];

  // Epoch table
  logic                                     epoch_ram_en;
  logic                                     epoch_ram_we;
  epoch_addr_t                              epoch_ram_addr;
  epoch_word_t                              epoch_ram_wdata;
  epoch_word_t                              epoch_ram_rdata;
  epoch_word_t                              epoch_word;
  logic                                     epoch_write_r;
  epoch_addr_t                              epoch_write_addr_r;
  logic                                     epoch_write_nxt;
  epoch_word_t                              epoch_write_data_nxt;
  logic                                     epoch_init_hit;

  // Clear list
  logic                                     s1_own_epoch;
  epoch_t                                   epoch_now;
  entry_mask_t                              entry_valid;
  entry_mask_t                              entry_left;
  entry_mask_t                              entry_left_r;
  entry_mask_t                              judge_entry_valid;
  entry_instr_t                             entry_instr;
  entry_stale_t                             entry_stale;
  logic                                     clear_busy;
  instr_t                                   clear_busy_instr;
  logic                                     clear_update;
  logic                                     sweep_active;
  bucket_index_t                            sweep_position;

  // Liveness, shared by the slot in S+1 and the sweep step in S+2
  way_mask_t                                list_live            [NUM_BANKS];
  way_mask_t                                read_live            [NUM_BANKS];

  // Sweep
  tile_t                                    sweep_tile;
  tile_t                                    slot_tile            [NUM_BANKS];
  logic                                     sweep_step;
  logic                                     sweep_step_r;
  bucket_index_t                            sweep_pair_r;
  way_mask_t                                sweep_clean_r        [NUM_BANKS];
  bucket_index_t                            sweep_write_pair_r;
  logic                                     sweep_pending_r;
  logic                                     sweep_write_r        [NUM_BANKS];

  // Compare in S+1
  logic                                     written_tag_match    [NUM_BANKS];
  way_mask_t                                read_tag_match       [NUM_BANKS];
  way_mask_t                                read_instr_match     [NUM_BANKS];
  way_mask_t                                read_match_any       [NUM_BANKS];
  way_mask_t                                read_match_instr     [NUM_BANKS];
  way_mask_t                                read_pick            [NUM_BANKS];
  way_mask_t                                read_first_free      [NUM_BANKS];
  way_count_t                               read_live_count      [NUM_BANKS];
  logic                                     read_insert_bank;
  found_t                                   read_found;

  // Decision in S+2
  logic                                     found;
  op_t                                      op_nxt;
  logic            [NUM_ORDER_COUNTERS-1:0] count_nxt;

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

  // The slot's fields hold from S+1 to S+2, because the next slot loads them
  // at the end of S+2 at the earliest. Later stage registers load in every
  // cycle, since each is only read in the cycle after its slot's.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_banks_r <= 1'b0;
    end else begin
      s1_valid_r <= i_slot_valid;
      s1_banks_r <= slot_reads_banks;
    end
    if (i_slot_valid) begin
      slot_r <= slot_stage;
      epoch_addr_r <= epoch_addr_t'(i_slot.instr >> EPOCH_SEL_W);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bucket_r[bank] <= slot_bucket[bank];
        tag_r[bank] <= slot_tag[bank];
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
      .o_read_forward      (read_forward[bank]),
      .i_write             (write_r[bank]),
      .i_write_bucket      (write_bucket_r[bank]),
      .i_write_valid       (valid_r[bank]),
      .i_write_key         (key_r[bank]),
      .i_write_way         (write_way_r[bank]),
      .i_write_payload     (write_payload_r),
      .i_sweep_read        (sweep_step),
      .i_sweep_read_bucket (sweep_position),
      .i_sweep_judge       (sweep_pending_r),
      .i_sweep_write       (sweep_write_r[bank]),
      .i_sweep_write_bucket(sweep_write_pair_r),
      .i_sweep_write_valid (sweep_clean_r[bank])
    );
  end

  // Epoch table
  assign epoch_init_hit = i_init_valid && (32'(i_init_addr) < EPOCH_WORDS);

  always_comb begin
    epoch_ram_en = 1'b0;
    epoch_ram_we = 1'b0;
    epoch_ram_addr = epoch_addr_t'(i_slot.instr >> EPOCH_SEL_W);
    epoch_ram_wdata = s2_epoch_word_r;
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

  assign epoch_word = (epoch_write_r && epoch_write_addr_r == epoch_addr_r) ?
      s2_epoch_word_r : epoch_ram_rdata;

  // Liveness. A way of the slot's own instrument also needs the instrument's
  // current epoch, whatever the list holds.
  assign s1_own_epoch = slot_r.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_REDUCE, SLOT_DELETE};
  assign epoch_now = epoch_word[EPOCH_SEL_W'(slot_r.instr)*EPOCH_W+:EPOCH_W];

  // One compare against the list judges the slot's words in S+1 and the
  // sweep step's words in S+2, which the banks put out on the same port. The
  // two never meet, because slots start an even number of cycles apart. An
  // entry leaves at the end of an odd cycle, which can be the step's S+1, so
  // the step still counts an entry that left then and meets the list that it
  // would have met in S+1.
  assign judge_entry_valid = entry_valid | entry_left_r;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        list_live[bank][way] = way_live(
          read_valid[bank][way],
          read_key[bank][way].instr,
          read_key[bank][way].epoch,
          judge_entry_valid,
          entry_instr,
          entry_stale
        );
        read_instr_match[bank][way] = read_key[bank][way].instr == slot_r.instr;
        read_live[bank][way] = list_live[bank][way] && !(s1_own_epoch
            && read_instr_match[bank][way] && read_key[bank][way].epoch != epoch_now);
      end
    end
  end

  // Tags of the read words. The way written in this cycle compares the
  // written tag, which takes one compare a bank instead of a select of every
  // tag.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      written_tag_match[bank] = write_payload_r.tag == tag_r[bank];
      for (int way = 0; way < NUM_WAYS; way++) begin
        read_tag_match[bank][way] = read_forward[bank][way] ? written_tag_match[bank]
            : read_payload[bank][way].tag == tag_r[bank];
        read_match_any[bank][way] = read_live[bank][way] && read_tag_match[bank][way];
        read_match_instr[bank][way] = read_match_any[bank][way] && read_instr_match[bank][way];
        read_pick[bank][way] = (slot_r.kind == SLOT_MAINT) ? read_match_any[bank][way]
            : read_match_instr[bank][way];
      end
      read_live_count[bank] = count_ways(read_live[bank]);
      read_first_free[bank] = lowest_one(~read_live[bank]);
    end
    read_insert_bank = read_live_count[1] < read_live_count[0];
  end

  // Found way. The pick holds one bit at most, so the way is taken by AND-OR
  // rather than by an index. A message uses the way of its own instrument and
  // the order window the way of any instrument, so one pick serves both.
  always_comb begin
    logic picked_written;

    read_found = '0;
    picked_written = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (read_pick[bank][way]) begin
          read_found.instr |= read_key[bank][way].instr;
        end
        if (read_pick[bank][way] && !read_forward[bank][way]) begin
          read_found.side = side_e'(read_found.side | read_payload[bank][way].side);
          read_found.price |= read_payload[bank][way].price;
          read_found.qty |= read_payload[bank][way].qty;
        end
        picked_written |= read_pick[bank][way] && read_forward[bank][way];
      end
    end
    if (picked_written) begin
      read_found.side = side_e'(read_found.side | write_payload_r.side);
      read_found.price |= write_payload_r.price;
      read_found.qty |= write_payload_r.qty;
    end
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
    // The epoch word takes the new word in S+2 for the write in S+3, like the
    // valid and key words
    s2_epoch_word_r <= s1_valid_r ? epoch_word : epoch_write_data_nxt;
    s2_table_full_r <= read_live_count[read_insert_bank] == way_count_t'(NUM_WAYS);
    s2_tag_bank_r <= (slot_r.kind == SLOT_ADD) ? read_insert_bank : |read_pick[1];
    s2_epoch_r <= epoch_now;
    // The found way holds until S+3, where it is the order window's result.
    // Its fields are zero when no way was picked.
    if (s1_valid_r) begin
      s2_found_any_r  <= |{read_match_any[1], read_match_any[0]};
      s2_found_bank_r <= |read_pick[1];
      s2_found_r      <= read_found;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        s2_live_r[bank][way] <= read_live[bank][way];
        s2_match_instr_r[bank][way] <= read_match_instr[bank][way];
        s2_place_r[bank][way] <= read_first_free[bank][way] && (bank == int'(read_insert_bank));
      end
    end
  end

  // Stage S+2: decide
  assign found = |{s2_match_instr_r[1], s2_match_instr_r[0]};

  always_comb begin
    op_t  op;
    logic change_way;
    logic remove_way;
    logic place_way;

    op = '0;
    op.last = slot_r.last;
    op.op_last = slot_r.op_last;
    op.side = slot_r.side;
    op.instr = slot_r.instr;
    op.seq = slot_r.seq;
    count_nxt = '0;
    move_found_nxt = move_found_r;
    move_side_nxt = move_side_r;
    move_price_nxt = move_price_r;
    epoch_write_nxt = 1'b0;
    epoch_write_data_nxt = s2_epoch_word_r;
    epoch_write_data_nxt[EPOCH_SEL_W'(slot_r.instr)*EPOCH_W+:EPOCH_W] = s2_epoch_r + 1'b1;

    // A changed way keeps its tag and side
    write_payload_nxt = '{
        tag: tag_r[s2_tag_bank_r],
        side: s2_found_r.side,
        price: slot_r.price,
        qty: slot_r.qty
    };
    change_way = 1'b0;
    remove_way = 1'b0;
    place_way = 1'b0;

    case (slot_r.kind)
      SLOT_ADD: begin
        write_payload_nxt.side = slot_r.side;
        if (s2_found_any_r) begin
          op.kind = OP_MARK;
          count_nxt[CNT_DUPLICATE-CNT_DUPLICATE] = 1'b1;
        end else if (s2_table_full_r) begin
          op.kind = OP_MARK;
          count_nxt[CNT_FULL-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind = OP_LEVEL;
          op.price = slot_r.price;
          op.qty_delta = delta_t'({1'b0, slot_r.qty});
          op.count_delta = 2'sd1;
          place_way = 1'b1;
        end
      end
      SLOT_MODIFY: begin
        move_found_nxt = found;
        move_side_nxt  = s2_found_r.side;
        move_price_nxt = found && s2_found_r.price != slot_r.price;
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind  = OP_LEVEL;
          op.side  = s2_found_r.side;
          op.price = s2_found_r.price;
          if (s2_found_r.price == slot_r.price) begin
            op.qty_delta   = delta_t'({1'b0, slot_r.qty}) - delta_t'({1'b0, s2_found_r.qty});
            op.count_delta = 2'sd0;
          end else begin
            op.qty_delta   = -delta_t'({1'b0, s2_found_r.qty});
            op.count_delta = -2'sd1;
          end
          change_way = 1'b1;
        end
      end
      SLOT_MOVE: begin
        op.side = move_side_r;
        if (move_found_r && move_price_r) begin
          op.kind = OP_LEVEL;
          op.price = slot_r.price;
          op.qty_delta = delta_t'({1'b0, slot_r.qty});
          op.count_delta = 2'sd1;
        end else begin
          op.kind = OP_NONE;
          if (!move_found_r) begin
            op.side = slot_r.side;
          end
        end
      end
      SLOT_REDUCE: begin
        write_payload_nxt.price = s2_found_r.price;
        write_payload_nxt.qty   = s2_found_r.qty - slot_r.qty;
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind  = OP_LEVEL;
          op.side  = s2_found_r.side;
          op.price = s2_found_r.price;
          if (slot_r.qty < s2_found_r.qty) begin
            op.qty_delta = -delta_t'({1'b0, slot_r.qty});
            op.count_delta = 2'sd0;
            change_way = 1'b1;
          end else begin
            op.qty_delta = -delta_t'({1'b0, s2_found_r.qty});
            op.count_delta = -2'sd1;
            remove_way = 1'b1;
            count_nxt[CNT_REDUCE_OVER-CNT_DUPLICATE] = slot_r.qty != s2_found_r.qty;
          end
        end
      end
      SLOT_DELETE: begin
        if (!found) begin
          op.kind = OP_MARK;
          count_nxt[CNT_NOT_FOUND-CNT_DUPLICATE] = 1'b1;
        end else begin
          op.kind = OP_LEVEL;
          op.side = s2_found_r.side;
          op.price = s2_found_r.price;
          op.qty_delta = -delta_t'({1'b0, s2_found_r.qty});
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
        op.book = slot_r.book;
      end
    endcase
    op_nxt = op;

    // New valid bits and keys, with every dead way freed on the way back, and
    // the way that takes the payload word
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_nxt[bank] = s2_banks_r && slot_r.kind != SLOT_MAINT &&
        (|(valid_r[bank] & ~s2_live_r[bank]));
      valid_nxt[bank] = s2_live_r[bank];
      key_nxt[bank] = key_r[bank];
      write_way_nxt[bank] = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (s2_match_instr_r[bank][way] && change_way) begin
          write_way_nxt[bank][way] = 1'b1;
          write_nxt[bank] = 1'b1;
        end
        if (s2_match_instr_r[bank][way] && remove_way) begin
          valid_nxt[bank][way] = 1'b0;
          write_nxt[bank] = 1'b1;
        end
        if (s2_place_r[bank][way] && place_way) begin
          valid_nxt[bank][way] = 1'b1;
          key_nxt[bank][way] = '{instr: slot_r.instr, epoch: s2_epoch_r};
          write_way_nxt[bank][way] = 1'b1;
          write_nxt[bank] = 1'b1;
        end
      end
    end
  end

  // CLEAR in flight, which the clear check counts until its list update lands
  assign clear_busy = (s1_valid_r || s2_valid_r) && slot_r.kind == SLOT_CLEAR;
  assign clear_busy_instr = slot_r.instr;

  // Valid and key words, and stage S+3. Outside S+1 the word registers take
  // the new words, which only a slot in S+2 writes back.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s1_valid_r && s1_banks_r) begin
        valid_r[bank] <= read_valid[bank];
        key_r[bank]   <= read_key[bank];
      end else begin
        valid_r[bank] <= valid_nxt[bank];
        key_r[bank]   <= key_nxt[bank];
      end
      write_bucket_r[bank] <= bucket_r[bank];
    end
    epoch_write_addr_r <= epoch_addr_r;
    write_payload_r <= write_payload_nxt;
    op_r <= op_nxt;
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
        write_way_r[bank] <= '0;
      end
    end else begin
      op_valid_r <= s2_valid_r;
      count_r <= s2_valid_r ? count_nxt : '0;
      order_done_r <= s2_valid_r && slot_r.kind == SLOT_MAINT && slot_r.order;
      epoch_write_r <= s2_valid_r && epoch_write_nxt;
      if (s2_valid_r) begin
        move_found_r <= move_found_nxt;
        move_side_r  <= move_side_nxt;
        move_price_r <= move_price_nxt;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        write_r[bank] <= s2_valid_r && write_nxt[bank];
        write_way_r[bank] <= s2_valid_r ? write_way_nxt[bank] : '0;
      end
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_count = count_r;
  assign o_order_done = order_done_r;
  assign o_order_info = '{
          found: s2_found_any_r,
          bank: s2_found_bank_r,
          side: s2_found_r.side,
          instr: s2_found_r.instr,
          price: s2_found_r.price,
          qty: s2_found_r.qty
      };

  // Clear list and sweep position
  assign clear_update = s2_valid_r && slot_r.kind == SLOT_CLEAR;

  tio_obb_clear_list #(
    .BUCKETS(BUCKETS)
  ) u_clear_list (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_clear_instr (i_clear_instr),
    .i_clear_start (i_slot_valid && i_slot.kind == SLOT_CLEAR),
    .i_clear_busy  (clear_busy),
    .i_busy_instr  (clear_busy_instr),
    .o_clear_ok    (o_clear_ok),
    .i_update      (clear_update),
    .i_update_instr(slot_r.instr),
    .i_update_epoch(s2_epoch_r),
    .o_entry_valid (entry_valid),
    .o_entry_left  (entry_left),
    .o_entry_instr (entry_instr),
    .o_entry_stale (entry_stale),
    .i_slot_valid  (i_slot_valid),
    .i_step        (sweep_step),
    .o_active      (sweep_active),
    .o_position    (sweep_position),
    .o_sweep_req   (o_sweep_req)
  );

  // Sweep: the banks take the words in S+1, the step judges them in S+2 and
  // writes the valid bits back in S+3
  always_ff @(posedge i_clk) begin
    sweep_pair_r <= sweep_position;
    if (sweep_step_r) begin
      sweep_write_pair_r <= sweep_pair_r;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      sweep_clean_r[bank] <= list_live[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sweep_step_r <= 1'b0;
      sweep_pending_r <= 1'b0;
      entry_left_r <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sweep_write_r[bank] <= 1'b0;
      end
    end else begin
      sweep_step_r <= sweep_step;
      sweep_pending_r <= sweep_step_r;
      entry_left_r <= entry_left;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sweep_write_r[bank] <= sweep_pending_r && (|(read_valid[bank] & ~list_live[bank]));
      end
    end
  end

  // Assertions
  logic sweep_writes;
  logic sweep_on_slot_tile;
  tile_t write_tile[NUM_BANKS];
  tile_t sweep_write_tile;
  logic [$clog2(NUM_BANKS*NUM_WAYS+1)-1:0] id_matches;
  logic forward_from_write[NUM_BANKS];
  way_mask_t live_without_left[NUM_BANKS];

  assign sweep_writes = sweep_write_r[0] || sweep_write_r[1];
  assign write_tile[0] = tile_of(write_bucket_r[0]);
  assign write_tile[1] = tile_of(write_bucket_r[1]);
  assign sweep_write_tile = tile_of(sweep_write_pair_r);
  assign sweep_on_slot_tile = (write_r[0] && write_tile[0] == sweep_write_tile)
      || (write_r[1] && write_tile[1] == sweep_write_tile);
  assign id_matches = $countones({read_match_any[1], read_match_any[0]});
  assign forward_from_write[0] = write_r[0] && write_bucket_r[0] == bucket_r[0];
  assign forward_from_write[1] = write_r[1] && write_bucket_r[1] == bucket_r[1];

  // An entry that left at the end of the step's S+1 has had its round, so it
  // kills no way of the pair that the step judges
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        live_without_left[bank][way] = way_live(
          read_valid[bank][way],
          read_key[bank][way].instr,
          read_key[bank][way].epoch,
          entry_valid,
          entry_instr,
          entry_stale
        );
      end
    end
  end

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
      s2_valid_r && slot_r.kind == SLOT_MODIFY && slot_r.order_id == i_slot.order_id);
  a_one_live_way_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_banks_r |-> id_matches <= 1);
  a_epoch_forward_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(epoch_write_r && slot_reads_epoch));
  a_sweep_not_on_slot_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_writes |-> !sweep_on_slot_tile);
  a_sweep_write_in_write_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_writes |-> !i_slot_valid);
  a_no_slot_write_in_read_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid |-> !write_r[0] && !write_r[1] && !epoch_write_r);
  a_judge_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && sweep_pending_r));
  a_left_entry_kills_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_pending_r && entry_left_r != '0 |->
      live_without_left[0] == list_live[0] && live_without_left[1] == list_live[1]);
  a_no_leave_before_slot_judge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> entry_left_r == '0);
  a_payload_way_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_way_r[0] == '0 || write_r[0]) && (write_way_r[1] == '0 || write_r[1]));
  a_payload_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_way_r[0] == '0 || write_way_r[1] == '0);
  a_forward_from_own_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_banks_r |->
      (read_forward[0] == (forward_from_write[0] ? write_way_r[0] : '0))
      && (read_forward[1] == (forward_from_write[1] ? write_way_r[1] : '0)));

endmodule
