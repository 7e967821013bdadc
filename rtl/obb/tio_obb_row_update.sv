// Side row register and apply stage of the level book. The register takes
// the row once, from memory or from the row just written, and the level
// operation then rewrites it in place: every level keeps its value, takes the
// new level, or takes its neighbour above or below. The case of the level
// table, the new N and D, the event and the error flags leave in the apply
// cycle, and the register holds the new row in the next cycle for the write.
module tio_obb_row_update
  import tio_obb_pkg::*;
  import tio_obb_levels_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_load,
  input  side_row_t           i_load_row,
  input  logic                i_apply,
  input  side_e               i_side,
  input  price_t              i_price,
  input  delta_t              i_qty_delta,
  input  logic signed   [1:0] i_count_delta,
  input  side_header_t        i_header,
  input  level_mask_t         i_better,
  output side_header_t        o_header,
  output logic                o_event_valid,
  output event_opcode_e       o_event_opcode,
  output level_t              o_event_level,
  output event_qty_t          o_event_qty,
  output logic                o_no_level,
  output logic                o_overflow,
  output side_row_t           o_row
);

  localparam int unsigned LAST_LEVEL = NUM_ROW_LEVELS - 1;
  localparam int unsigned SUM_W = QTY_W + 2;
  localparam nlevels_t FULL_ROW = nlevels_t'(NUM_ROW_LEVELS);
  localparam nlevels_t FIRST_HIDDEN = nlevels_t'(NUM_EVENT_LEVELS);

  typedef logic signed [SUM_W-1:0] sum_t;

  side_row_t row_r;
  side_row_t row_nxt;

  // Rank
  level_mask_t at_rank;
  level_mask_t after_rank;
  nlevels_t rank;
  logic exists;
  logic rank_is_end;
  logic visible;

  // Level at the rank
  book_level_t found;
  sum_t qty_sum;
  qty_t qty_held;
  logic qty_high;
  logic qty_low;
  count_t count_new;

  // Cases
  logic adding;
  logic removing;
  logic emptied;
  logic update;
  logic remove_level;
  logic into_row;
  logic falls_out;
  logic deep_add;
  logic deep_remove;
  logic deep_any;

  // Level selects
  book_level_t new_level;
  level_mask_t sel_new;
  level_mask_t sel_prev;
  level_mask_t sel_next;
  level_mask_t sel_keep;

  // The compares mark the levels that are better than the price, so they
  // form a run from level 0, and the rank is where the run ends.
  always_comb begin
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      at_rank[i] = ((i == 0) || i_better[i-1]) && !i_better[i];
      after_rank[i] = !i_better[i] && !at_rank[i];
    end
  end

  always_comb begin
    rank = i_better[LAST_LEVEL] ? FULL_ROW : '0;
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      rank = rank | (at_rank[i] ? nlevels_t'(i) : '0);
    end
  end

  assign rank_is_end = rank == i_header.levels;
  assign exists = !rank_is_end && found.price == i_price;
  assign visible = rank < FIRST_HIDDEN;

  // Level at the rank, and one adder for its quantity. The rank is below N
  // unless it is at the end of the row.
  always_comb begin
    found = '0;
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      found = found | (at_rank[i] ? row_r[i] : '0);
    end
  end

  assign qty_sum = sum_t'({2'b00, found.qty}) + sum_t'(i_qty_delta);
  assign qty_low = qty_sum[SUM_W-1];
  assign qty_high = !qty_sum[SUM_W-1] && qty_sum[QTY_W];
  assign qty_held = qty_low ? '0 : (qty_high ? '1 : qty_sum[QTY_W-1:0]);
  assign count_new = found.count + count_t'(i_count_delta);

  // Cases of the level table
  assign adding = i_count_delta == 2'sd1;
  assign removing = i_count_delta == -2'sd1;
  assign emptied = removing && found.count == count_t'(1);
  assign update = exists && !emptied;
  assign remove_level = exists && emptied;
  assign into_row = !exists && adding
      && (!rank_is_end || (i_header.levels != FULL_ROW && i_header.deep == '0));
  assign falls_out = into_row && i_header.levels == FULL_ROW;
  assign deep_add = !exists && adding && !into_row;
  assign deep_any = !exists && rank_is_end && i_header.deep != '0;
  assign deep_remove = deep_any && removing;

  assign o_no_level = !exists && !adding && !deep_any;
  assign o_overflow = exists && (qty_low || qty_high);

  // New N and D
  always_comb begin
    o_header = i_header;
    if (into_row && !falls_out) begin
      o_header.levels = i_header.levels + 1'b1;
    end
    if (remove_level) begin
      o_header.levels = i_header.levels - 1'b1;
    end
    if (falls_out) begin
      o_header.deep = i_header.deep + deep_t'(row_r[LAST_LEVEL].count);
    end
    if (deep_add) begin
      o_header.deep = i_header.deep + 1'b1;
    end
    if (deep_remove) begin
      o_header.deep = i_header.deep - 1'b1;
    end
  end

  // Event. A delete reports the level that moves up into level 15.
  assign o_event_valid = (update || remove_level || into_row) && visible;
  assign o_event_level = rank[LEVEL_W-1:0];

  always_comb begin
    if (update) begin
      o_event_opcode = EV_UPDATE;
      o_event_qty = event_qty(qty_held);
    end else if (remove_level) begin
      o_event_opcode = EV_DELETE;
      o_event_qty = (i_header.levels > FIRST_HIDDEN) ? event_qty(row_r[NUM_EVENT_LEVELS].qty) : '0;
    end else begin
      o_event_opcode = EV_INSERT;
      o_event_qty = event_qty(i_qty_delta[QTY_W-1:0]);
    end
  end

  // New level
  always_comb begin
    new_level.price = i_price;
    if (into_row) begin
      new_level.qty   = i_qty_delta[QTY_W-1:0];
      new_level.count = count_t'(1);
    end else begin
      new_level.qty   = qty_held;
      new_level.count = count_new;
    end
  end

  // Insert and append take the new level at the rank and shift the levels
  // after it down, a delete shifts the levels from the rank up. Outside the
  // apply cycle every level keeps its value.
  assign sel_new  = (i_apply && (update || into_row)) ? at_rank : '0;
  assign sel_prev = (i_apply && into_row) ? after_rank : '0;
  assign sel_next = (i_apply && remove_level) ? ~i_better : '0;
  assign sel_keep = ~(sel_new | sel_prev | sel_next);

  always_comb begin
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      row_nxt[i] = (sel_keep[i] ? row_r[i] : '0) | (sel_new[i] ? new_level : '0);
      if (i > 0) begin
        row_nxt[i] = row_nxt[i] | (sel_prev[i] ? row_r[i-1] : '0);
      end
      if (i < LAST_LEVEL) begin
        row_nxt[i] = row_nxt[i] | (sel_next[i] ? row_r[i+1] : '0);
      end
    end
  end

  // The row is a data register without reset. It is only read in the two
  // cycles after a load, which come before the next load.
  always_ff @(posedge i_clk) begin
    row_r <= i_load ? i_load_row : row_nxt;
  end

  assign o_row = row_r;

  // Assertions
`ifndef SYNTHESIS
  logic     written_r;
  side_e    written_side_r;
  nlevels_t written_levels_r;
  logic     row_sound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else begin
      written_r <= i_apply;
    end
    if (i_apply) begin
      written_side_r   <= i_side;
      written_levels_r <= o_header.levels;
    end
  end

  // Prices strictly ordered and counts above zero below N
  always_comb begin
    row_sound = 1'b1;
    for (int unsigned i = 0; i < NUM_ROW_LEVELS; i++) begin
      if (nlevels_t'(i) < written_levels_r) begin
        if (row_r[i].count == '0) begin
          row_sound = 1'b0;
        end
        if (i > 0) begin
          if (written_side_r == SIDE_BID && row_r[i-1].price <= row_r[i].price) begin
            row_sound = 1'b0;
          end
          if (written_side_r == SIDE_ASK && row_r[i-1].price >= row_r[i].price) begin
            row_sound = 1'b0;
          end
        end
      end
    end
  end

  a_written_row_sound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_r |-> row_sound);

  a_load_not_in_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_apply));

  a_levels_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply |-> i_header.levels <= FULL_ROW && o_header.levels <= FULL_ROW);

  a_better_is_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply |-> (i_better & (i_better + 1'b1)) == '0);

  a_rank_within_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> rank <= i_header.levels);

  a_count_delta_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> i_count_delta != -2'sd2);
`endif

endmodule
