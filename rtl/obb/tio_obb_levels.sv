// Level book. Each operation reads its side row and its instrument's header
// at L, takes the words that the operation before writes at L+1 where it
// addresses the same row or header, and ranks its price there by 32 parallel
// compares. One row register and one header register carry the operation
// from there: the row update rewrites the row in place at L+2, and at L+3 the
// registers are written back and the result goes to the egress.
module tio_obb_levels
  import tio_obb_pkg::*;
  import tio_obb_levels_pkg::*;
#(
    parameter  int unsigned INSTRUMENTS = NUM_INSTR,
    parameter  int unsigned INIT_DEPTH  = NUM_INSTR,
    localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_op_valid,
  input  op_t                              i_op,
  input  logic                             i_init_valid,
  input  logic    [       INIT_ADDR_W-1:0] i_init_addr,
  output logic                             o_res_valid,
  output result_t                          o_res,
  output logic                             o_book_done,
  input  logic    [       BOOK_WORD_W-1:0] i_book_word,
  output logic    [        APB_DATA_W-1:0] o_book_rdata,
  output logic                             o_post_try,
  output instr_t                           o_post_instr,
  input  logic                             i_post_room,
  output logic    [NUM_LEVEL_COUNTERS-1:0] o_count
);

  localparam int unsigned INSTR_ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned ROW_W = $bits(side_row_t);
  localparam int unsigned HEADER_W = $bits(book_header_t);

  // Memories that are deep enough take tiles of 2,048 words, so that the side
  // rows sit on 268 macros (2048x39) instead of 2,592 with tiles of 256
  // words, for about the same area.
  localparam int unsigned LARGE_TILE_DEPTH = 2048;
  localparam int unsigned ROW_DEPTH = NUM_SIDES * INSTRUMENTS;
  localparam int unsigned ROW_ADDR_W = INSTR_ADDR_W + 1;
  localparam int unsigned ROW_TILE_DEPTH =
      (ROW_DEPTH >= LARGE_TILE_DEPTH) ? LARGE_TILE_DEPTH : TILE_DEPTH;
  localparam int unsigned ROW_TILES = ROW_DEPTH / ROW_TILE_DEPTH;
  localparam int unsigned ROW_TILE_ADDR_W = $clog2(ROW_TILE_DEPTH);
  localparam int unsigned HEADER_TILE_DEPTH =
      (INSTRUMENTS >= LARGE_TILE_DEPTH) ? LARGE_TILE_DEPTH : TILE_DEPTH;
  localparam int unsigned HEADER_TILES = INSTRUMENTS / HEADER_TILE_DEPTH;
  localparam int unsigned HEADER_TILE_ADDR_W = $clog2(HEADER_TILE_DEPTH);

  // BOOK_INFO fields
  localparam int unsigned INFO_DEEP_LSB = 8;
  localparam int unsigned INFO_UNBUILT_BIT = 28;
  localparam int unsigned INFO_MARKED_BIT = 29;
  localparam int unsigned INFO_POSTED_BIT = 30;
  localparam int unsigned BOOK_FIELDS = 3;

  // Counter lines
  localparam int unsigned COUNT_NO_LEVEL = CNT_NO_LEVEL - CNT_NO_LEVEL;
  localparam int unsigned COUNT_OVERFLOW = CNT_OVERFLOW - CNT_NO_LEVEL;
  localparam int unsigned COUNT_EXHAUSTED = CNT_EXHAUSTED - CNT_NO_LEVEL;

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [INSTR_ADDR_W-1:0] header_addr_t;
  typedef book_level_t [NUM_EVENT_LEVELS-1:0] copy_levels_t;

  // Row memory
  logic row_read;
  row_addr_t row_addr;
  logic [ROW_TILES-1:0] row_hit;
  logic [ROW_TILES-1:0] row_hit_r;
  logic [ROW_TILES-1:0] row_en;
  logic [ROW_TILES-1:0] row_we;
  logic [ROW_TILES-1:0][ROW_TILE_ADDR_W-1:0] row_tile_addr;
  logic [ROW_TILES-1:0][ROW_W-1:0] row_wdata;
  logic [ROW_TILES-1:0][ROW_W-1:0] row_rdata;
  side_row_t row_read_data;

  // Header memory
  logic header_read;
  logic init_write;
  logic header_write;
  header_addr_t header_addr;
  book_header_t header_wdata;
  logic [HEADER_TILES-1:0] header_hit;
  logic [HEADER_TILES-1:0] header_hit_r;
  logic [HEADER_TILES-1:0] header_en;
  logic [HEADER_TILES-1:0] header_we;
  logic [HEADER_TILES-1:0][HEADER_TILE_ADDR_W-1:0] header_tile_addr;
  logic [HEADER_TILES-1:0][HEADER_W-1:0] header_tile_wdata;
  logic [HEADER_TILES-1:0][HEADER_W-1:0] header_rdata;
  book_header_t header_read_data;

  // Operation, held from L+1 to L+2
  op_t op_r;

  // Row and header registers, loaded at L+1, rewritten at L+2, written at L+3
  side_row_t row;
  book_header_t header_r;

  // Forward and rank, L+1
  logic fw_valid_r;
  logic fw_row_hit_r;
  logic fw_header_hit_r;
  side_row_t fw_row;
  book_header_t fw_header;
  nlevels_t fw_levels;
  price_t fw_threshold;
  logic fw_ask_any;
  level_mask_t fw_better;

  // Apply, L+2
  logic ap_valid_r;
  level_mask_t ap_better_r;
  logic ap_level;
  logic ap_header_write;
  logic ap_post_kind;
  logic ap_publish;
  logic ap_unbuilt;
  side_header_t ap_side;
  side_header_t ap_side_level;
  side_header_t ap_side_after;
  logic ap_event_valid;
  event_opcode_e ap_event_opcode;
  level_t ap_event_level;
  event_qty_t ap_event_qty;
  logic ap_no_level;
  logic ap_overflow;
  logic ap_judged;
  logic ap_exhausted;
  logic ap_mark;
  logic ap_marked;
  logic ap_post_try;
  logic ap_book_copy;
  book_header_t ap_header_nxt;
  result_t ap_res_nxt;
  logic seen_level_r;
  logic seen_event_r;

  // Write and result, L+3
  logic wr_res_valid_r;
  result_t wr_res_r;
  logic wr_row_write_r;
  logic wr_header_write_r;
  instr_t wr_instr_r;
  side_e wr_side_r;
  book_header_t wr_header;
  nlevels_t wr_levels;
  logic wr_post_try_r;
  logic wr_post;
  logic wr_no_level_r;
  logic wr_overflow_r;
  logic wr_exhausted_r;
  logic book_done_r;

  // Book window copy
  copy_levels_t copy_levels_r;
  side_header_t copy_side_r;
  logic copy_unbuilt_r;
  logic copy_marked_r;
  logic copy_posted_r;
  level_t book_word_level;
  logic [1:0] book_word_field;
  logic book_word_copied;
  book_level_t book_level;

  // Row memory port. Reads come at even offsets and writes at odd ones, so
  // the two never meet.
  assign row_read = i_op_valid && (i_op.kind == OP_LEVEL || i_op.kind == OP_PUBLISH
      || (i_op.kind == OP_MAINT && i_op.book));
  assign row_addr = row_read ? {i_op.instr[INSTR_ADDR_W-1:0], i_op.side}
      : {wr_instr_r[INSTR_ADDR_W-1:0], wr_side_r};

  for (genvar tile = 0; tile < ROW_TILES; tile++) begin : g_row_tile
    assign row_hit[tile] = (row_addr >> ROW_TILE_ADDR_W) == row_addr_t'(tile);
    assign row_en[tile] = (row_read || wr_row_write_r) && row_hit[tile];
    assign row_we[tile] = !row_read;
    assign row_tile_addr[tile] = row_addr[ROW_TILE_ADDR_W-1:0];
    assign row_wdata[tile] = row;
  end

  tio_ram_1rw_tiles #(
      .DEPTH     (ROW_DEPTH),
      .WIDTH     (ROW_W),
      .TILE_DEPTH(ROW_TILE_DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_en   (row_en),
      .i_we   (row_we),
      .i_addr (row_tile_addr),
      .i_wdata(row_wdata),
      .o_rdata(row_rdata)
  );

  // The tile select has no reset. It is only used in the cycle after a read,
  // which loads it.
  always_ff @(posedge i_clk) begin
    if (row_read) begin
      row_hit_r <= row_hit;
    end
  end

  always_comb begin
    row_read_data = '0;
    for (int unsigned tile = 0; tile < ROW_TILES; tile++) begin
      row_read_data = row_read_data | (row_hit_r[tile] ? row_rdata[tile] : '0);
    end
  end

  // Header memory port, shared with the memory sweep
  assign header_read  = i_op_valid && i_op.kind != OP_CLOSE && (i_op.kind != OP_MAINT || i_op.book);
  assign init_write   = i_init_valid && 32'(i_init_addr) < INSTRUMENTS;
  assign header_write = init_write || wr_header_write_r;

  always_comb begin
    if (init_write) begin
      header_addr  = header_addr_t'(i_init_addr);
      header_wdata = HEADER_UNBUILT;
    end else if (header_read) begin
      header_addr  = i_op.instr[INSTR_ADDR_W-1:0];
      header_wdata = wr_header;
    end else begin
      header_addr  = wr_instr_r[INSTR_ADDR_W-1:0];
      header_wdata = wr_header;
    end
  end

  for (genvar tile = 0; tile < HEADER_TILES; tile++) begin : g_header_tile
    assign header_hit[tile] = (header_addr >> HEADER_TILE_ADDR_W) == header_addr_t'(tile);
    assign header_en[tile] = (header_read || header_write) && header_hit[tile];
    assign header_we[tile] = !header_read;
    assign header_tile_addr[tile] = header_addr[HEADER_TILE_ADDR_W-1:0];
    assign header_tile_wdata[tile] = header_wdata;
  end

  tio_ram_1rw_tiles #(
      .DEPTH     (INSTRUMENTS),
      .WIDTH     (HEADER_W),
      .TILE_DEPTH(HEADER_TILE_DEPTH)
  ) u_headers (
      .i_clk  (i_clk),
      .i_en   (header_en),
      .i_we   (header_we),
      .i_addr (header_tile_addr),
      .i_wdata(header_tile_wdata),
      .o_rdata(header_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (header_read) begin
      header_hit_r <= header_hit;
    end
  end

  always_comb begin
    header_read_data = '0;
    for (int unsigned tile = 0; tile < HEADER_TILES; tile++) begin
      header_read_data = header_read_data | (header_hit_r[tile] ? header_rdata[tile] : '0);
    end
  end

  // Read, L
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_valid_r <= 1'b0;
      ap_valid_r <= 1'b0;
    end else begin
      fw_valid_r <= i_op_valid;
      ap_valid_r <= fw_valid_r;
    end
  end

  // The operation in the apply stage writes back in this operation's next
  // cycle, which the memory read misses. Operations come at most every second
  // cycle, so op_r still holds that operation here and holds this one until
  // its apply stage ends.
  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      op_r <= i_op;
      fw_row_hit_r <= ap_valid_r && ap_level && op_r.instr == i_op.instr && op_r.side == i_op.side;
      fw_header_hit_r <= ap_valid_r && ap_header_write && op_r.instr == i_op.instr;
    end
  end

  // Forward and rank, L+1
  assign fw_row = fw_row_hit_r ? row : row_read_data;
  assign fw_header = fw_header_hit_r ? wr_header : header_read_data;
  assign fw_levels = fw_header.sides[op_r.side].levels;

  // One compare per level serves both sides. A bid level is better when it
  // is above the price, an ask level when it is not above the price less one,
  // and no ask level is better than price 0. Whether the level at the rank
  // has the price is found in the apply stage.
  assign fw_threshold = (op_r.side == SIDE_BID) ? op_r.price : op_r.price - 1'b1;
  assign fw_ask_any = op_r.price != '0;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      if (op_r.side == SIDE_BID) begin
        fw_better[i] = nlevels_t'(i) < fw_levels && fw_row[i].price > fw_threshold;
      end else begin
        fw_better[i] = nlevels_t'(i) < fw_levels && !(fw_row[i].price > fw_threshold) && fw_ask_any;
      end
    end
  end

  // The mask and the header register are loaded in every cycle and only
  // read in the cycles that follow a load at L+1 or L+2.
  always_ff @(posedge i_clk) begin
    ap_better_r <= fw_better;
    header_r    <= fw_valid_r ? fw_header : ap_header_nxt;
  end

  // Apply, L+2
  assign ap_level = op_r.kind == OP_LEVEL;
  assign ap_header_write = op_r.kind inside {OP_NONE, OP_LEVEL, OP_MARK, OP_CLEAR, OP_PUBLISH};
  assign ap_post_kind = op_r.kind inside {OP_NONE, OP_LEVEL, OP_MARK, OP_PUBLISH};
  assign ap_side = header_r.sides[op_r.side];

  tio_obb_row_update u_row_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (fw_valid_r),
      .i_load_row    (fw_row),
      .i_apply       (ap_valid_r && ap_level),
      .i_side        (op_r.side),
      .i_price       (op_r.price),
      .i_qty_delta   (op_r.qty_delta),
      .i_count_delta (op_r.count_delta),
      .i_header      (ap_side),
      .i_better      (ap_better_r),
      .o_header      (ap_side_level),
      .o_event_valid (ap_event_valid),
      .o_event_opcode(ap_event_opcode),
      .o_event_level (ap_event_level),
      .o_event_qty   (ap_event_qty),
      .o_no_level    (ap_no_level),
      .o_overflow    (ap_overflow),
      .o_row         (row)
  );

  // Exhaustion is judged at the message's last slot. A MODIFY that keeps its
  // price ends with an OP_NONE, which carries the side of its level
  // operation, so the level operation of the slot before is remembered. Each
  // PUBLISH slot judges its own side.
  assign ap_side_after = ap_level ? ap_side_level : ap_side;
  assign ap_publish = op_r.kind == OP_PUBLISH;
  assign ap_judged = (op_r.op_last && (ap_level || (op_r.kind == OP_NONE && seen_level_r)))
      || ap_publish;
  assign ap_exhausted = ap_judged && ap_side_after.deep != '0
      && ap_side_after.levels < nlevels_t'(EXHAUSTED_BELOW);

  // A turn is only useful when the first slot of the message left an event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_level_r <= 1'b0;
      seen_event_r <= 1'b0;
    end else if (ap_valid_r && op_r.kind != OP_MAINT) begin
      seen_level_r <= ap_level && !op_r.op_last;
      seen_event_r <= ap_level && !op_r.op_last && ap_res_nxt.event_valid;
    end
  end

  // Instrument state. PUBLISH clears unbuilt before it judges its side.
  assign ap_unbuilt = header_r.unbuilt && !ap_publish;
  assign ap_mark = (ap_level && (ap_no_level || ap_overflow)) || ap_exhausted
      || op_r.kind == OP_MARK;
  assign ap_marked = !ap_unbuilt && (header_r.marked || ap_mark);
  assign ap_post_try = ap_post_kind && ap_marked && !header_r.posted;

  always_comb begin
    ap_header_nxt = header_r;
    ap_header_nxt.sides[op_r.side] = ap_side_after;
    ap_header_nxt.marked = ap_marked;
    ap_header_nxt.unbuilt = ap_unbuilt;
    if (op_r.kind == OP_CLEAR) begin
      ap_header_nxt = HEADER_UNBUILT;
    end
  end

  // Result. The publish quantities are added at L+3.
  always_comb begin
    ap_res_nxt = '0;
    ap_res_nxt.last = op_r.last;
    ap_res_nxt.op_last = op_r.op_last;
    ap_res_nxt.seq = op_r.seq;
    ap_res_nxt.event_data.side = op_r.side;
    ap_res_nxt.event_data.instr = op_r.instr;
    ap_res_nxt.event_data.opcode = EV_RESYNC;
    if (ap_level && ap_event_valid && !ap_unbuilt) begin
      ap_res_nxt.event_valid = 1'b1;
      ap_res_nxt.event_data.level = ap_event_level;
      ap_res_nxt.event_data.qty = ap_event_qty;
      if (!ap_marked) begin
        ap_res_nxt.event_data.opcode = ap_event_opcode;
      end
    end
    ap_res_nxt.turn = ap_exhausted && seen_event_r;
    ap_res_nxt.publish = ap_publish;
  end

  // Book window copy. The levels at N and above are cleared when the copy is
  // read.
  assign ap_book_copy = ap_valid_r && op_r.kind == OP_MAINT && op_r.book;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_levels_r  <= '0;
      copy_side_r    <= '0;
      copy_unbuilt_r <= 1'b0;
      copy_marked_r  <= 1'b0;
      copy_posted_r  <= 1'b0;
    end else if (ap_book_copy) begin
      copy_levels_r  <= row[NUM_EVENT_LEVELS-1:0];
      copy_side_r    <= ap_side;
      copy_unbuilt_r <= header_r.unbuilt;
      copy_marked_r  <= header_r.marked;
      copy_posted_r  <= header_r.posted;
    end
  end

  // Write and result, L+3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_res_valid_r    <= 1'b0;
      wr_row_write_r    <= 1'b0;
      wr_header_write_r <= 1'b0;
      wr_post_try_r     <= 1'b0;
      wr_no_level_r     <= 1'b0;
      wr_overflow_r     <= 1'b0;
      wr_exhausted_r    <= 1'b0;
      book_done_r       <= 1'b0;
    end else begin
      wr_res_valid_r    <= ap_valid_r && op_r.kind != OP_MAINT;
      wr_row_write_r    <= ap_valid_r && ap_level;
      wr_header_write_r <= ap_valid_r && ap_header_write;
      wr_post_try_r     <= ap_valid_r && ap_post_try;
      wr_no_level_r     <= ap_valid_r && ap_level && ap_no_level;
      wr_overflow_r     <= ap_valid_r && ap_level && ap_overflow;
      wr_exhausted_r    <= ap_valid_r && ap_exhausted;
      book_done_r       <= ap_book_copy;
    end
  end

  // Only read in the cycle after the apply stage
  always_ff @(posedge i_clk) begin
    wr_res_r   <= ap_res_nxt;
    wr_instr_r <= op_r.instr;
    wr_side_r  <= op_r.side;
  end

  // The register unit pushes the try in the cycle that finds room, and the
  // header written in that cycle records it. The room only reaches memory and
  // registers here, never an output, so no path crosses the level book.
  assign wr_post = wr_post_try_r && i_post_room;

  always_comb begin
    wr_header = header_r;
    wr_header.posted = header_r.posted || wr_post;
  end

  // A PUBLISH leaves the row register as it was read, so its quantities are
  // taken from it here.
  assign wr_levels = header_r.sides[wr_side_r].levels;

  always_comb begin
    o_res = wr_res_r;
    for (int unsigned k = 0; k < NUM_EVENT_LEVELS; k++) begin
      o_res.publish_qty[k] = (nlevels_t'(k) < wr_levels) ? event_qty(row[k].qty) : '0;
    end
  end

  assign o_res_valid  = wr_res_valid_r;
  assign o_post_try   = wr_post_try_r;
  assign o_post_instr = wr_instr_r;
  assign o_book_done  = book_done_r;

  always_comb begin
    o_count = '0;
    o_count[COUNT_NO_LEVEL] = wr_no_level_r;
    o_count[COUNT_OVERFLOW] = wr_overflow_r;
    o_count[COUNT_EXHAUSTED] = wr_exhausted_r;
  end

  // Book window words. Word 1 + 3k + f is field f of level k, so the word
  // picks a level first and a field of it second.
  always_comb begin
    book_word_level  = '0;
    book_word_field  = '0;
    book_word_copied = 1'b0;
    for (int unsigned k = 0; k < NUM_EVENT_LEVELS; k++) begin
      for (int unsigned f = 0; f < BOOK_FIELDS; f++) begin
        if (i_book_word == BOOK_WORD_W'(1 + BOOK_FIELDS * k + f)) begin
          book_word_level  = level_t'(k);
          book_word_field  = 2'(f);
          book_word_copied = nlevels_t'(k) < copy_side_r.levels;
        end
      end
    end
  end

  assign book_level = copy_levels_r[book_word_level];

  always_comb begin
    o_book_rdata = '0;
    if (i_book_word == '0) begin
      o_book_rdata[N_W-1:0] = copy_side_r.levels;
      o_book_rdata[INFO_DEEP_LSB+:DEEP_W] = copy_side_r.deep;
      o_book_rdata[INFO_UNBUILT_BIT] = copy_unbuilt_r;
      o_book_rdata[INFO_MARKED_BIT] = copy_marked_r;
      o_book_rdata[INFO_POSTED_BIT] = copy_posted_r;
    end
    if (book_word_copied) begin
      case (book_word_field)
        2'd0: o_book_rdata = APB_DATA_W'(book_level.price);
        2'd1: o_book_rdata = APB_DATA_W'(book_level.qty);
        default: o_book_rdata = APB_DATA_W'(book_level.count);
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic op_in_flight;

  assign op_in_flight = i_op_valid || fw_valid_r || ap_valid_r || wr_row_write_r
      || wr_header_write_r;

  a_op_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |=> !i_op_valid);

  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !op_in_flight);

  a_row_port_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_read && wr_row_write_r));

  a_header_port_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(header_read && header_write));

  a_instr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    header_read |-> 32'(i_op.instr) < INSTRUMENTS);

  a_result_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid && i_op.kind != OP_MAINT |-> ##3 o_res_valid);

  a_result_from_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(
      i_op_valid && i_op.kind != OP_MAINT, 3
  ));

  a_book_done_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid && i_op.kind == OP_MAINT && i_op.book |-> ##3 o_book_done);

  a_one_try_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_post_try |=> !o_post_try);

  a_posted_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_post_try |-> wr_header_write_r && wr_header.posted == i_post_room);

  a_header_levels_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_header_write_r |-> wr_header.sides[SIDE_BID].levels <= nlevels_t'(NUM_ROW_LEVELS)
        && wr_header.sides[SIDE_ASK].levels <= nlevels_t'(NUM_ROW_LEVELS));

  a_marked_when_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_header_write_r |-> !(wr_header.unbuilt && wr_header.marked));
`endif

endmodule
