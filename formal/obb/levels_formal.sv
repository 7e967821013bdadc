// Proof harness of the level book at 256 instruments
module obb_levels_formal
  import tio_obb_pkg::*;
  import tio_obb_levels_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 256
) (
  input  logic                     clk,
  input  op_t                      f_op,
  input  logic                     f_post_room,
  input  logic   [BOOK_WORD_W-1:0] f_book_word,
  input  instr_t                   f_instr,
  input  side_e                    f_side,
  output logic                     o_active,
  output logic   [            2:0] o_checks,
  output logic                     o_assumes
);

  localparam int unsigned INIT_DEPTH = INSTRUMENTS;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);
  localparam int unsigned ORDERS_W = DEEP_W + 1;
  localparam int unsigned TABLE_ORDERS = NUM_BANKS * NUM_BUCKETS * NUM_WAYS;

  localparam int unsigned ROW_TILES = 2 * INSTRUMENTS / TILE_DEPTH;
  localparam int unsigned HEADER_TILES = INSTRUMENTS / TILE_DEPTH;
  localparam int unsigned INSTR_ADDR_W = $clog2(INSTRUMENTS);

  localparam int unsigned SUM_W = COUNT_W + $clog2(NUM_ROW_LEVELS) + 1;

  typedef logic [ORDERS_W-1:0] orders_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Reset, a sweep of the followed instrument's header, then one operation
  // every second cycle
  logic [1:0] cycle_r = '0;
  logic       phase_r = 1'b0;
  logic       rst_n;
  logic       init_valid;
  logic       run;

  assign rst_n = cycle_r != '0;
  assign init_valid = cycle_r == 2'd1;
  assign run = cycle_r == 2'd2;

  always_ff @(posedge clk) begin
    if (cycle_r != 2'd2) begin
      cycle_r <= cycle_r + 1'b1;
    end
    phase_r <= run && !phase_r;
  end

  // Design
  logic                             op_valid;
  logic                             res_valid;
  result_t                          res;
  logic                             book_done;
  logic    [        APB_DATA_W-1:0] book_rdata;
  logic                             post_valid;
  instr_t                           post_instr;
  logic    [NUM_LEVEL_COUNTERS-1:0] count;

  assign op_valid = run && !phase_r;

  tio_obb_levels #(
    .INSTRUMENTS(INSTRUMENTS),
    .INIT_DEPTH (INIT_DEPTH)
  ) dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_op_valid  (op_valid),
    .i_op        (f_op),
    .i_init_valid(init_valid),
    .i_init_addr (INIT_ADDR_W'(f_instr)),
    .o_res_valid (res_valid),
    .o_res       (res),
    .o_book_done (book_done),
    .i_book_word (f_book_word),
    .o_book_rdata(book_rdata),
    .o_post_valid(post_valid),
    .o_post_instr(post_instr),
    .i_post_room (f_post_room),
    .o_count     (count)
  );

  // The side as it stands before an operation: the copy, or the word being
  // written in this cycle
  side_row_t    row_now;
  book_header_t header_now;
  logic         row_here;
  logic         header_here;

  always_comb begin
    row_now = dut.u_levels_props.row_copy_r;
    header_now = dut.u_levels_props.header_copy_r;
    for (int tile = 0; tile < ROW_TILES; tile++) begin
      if (dut.row_en[tile] && dut.row_we[tile] && {tile, dut.row_tile_addr[tile]}
          == {f_instr[$clog2(
              INSTRUMENTS
          )-1:0], f_side}) begin
        row_now = dut.row_wdata[tile];
      end
    end
    for (int tile = 0; tile < HEADER_TILES; tile++) begin
      if (dut.header_en[tile] && dut.header_we[tile] && {tile, dut.header_tile_addr[tile]}
          == f_instr[$clog2(
              INSTRUMENTS
          )-1:0]) begin
        header_now = dut.header_tile_wdata[tile];
      end
    end
  end

  // Operations as the order table makes them. A remove or change of the
  // followed side names an order that exists: one in a stored level, or a
  // deep order, whose price is worse than every stored level. Adds stop at
  // the order table's size.
  logic     op_here_r = 1'b0;
  op_t      op_prev_r;
  nlevels_t levels_now;
  sum_t     stored_now;
  orders_t  pending;
  logic     in_level;
  logic     below_levels;
  logic     op_legal;
  logic     side_legal;

  always_ff @(posedge clk) begin
    op_here_r <= op_valid && f_op.kind == OP_LEVEL && f_op.instr == f_instr && f_op.side == f_side;
    op_prev_r <= f_op;
  end

  always_comb begin
    levels_now = header_now.sides[f_side].levels;
    stored_now = '0;
    in_level = 1'b0;
    below_levels = 1'b1;
    for (int i = 0; i < NUM_ROW_LEVELS; i++) begin
      if (nlevels_t'(i) < levels_now) begin
        stored_now += sum_t'(row_now[i].count);
        if (row_now[i].price == op_prev_r.price) begin
          in_level = 1'b1;
        end
        if (op_prev_r.side == SIDE_BID ? row_now[i].price <= op_prev_r.price
            : row_now[i].price >= op_prev_r.price) begin
          below_levels = 1'b0;
        end
      end
    end
  end

  // Live orders of the side, with the write of this cycle
  assign pending = dut.u_levels_props.orders_now;

  always_comb begin
    side_legal = 1'b1;
    if (op_here_r && op_prev_r.count_delta != 2'sd1) begin
      side_legal = in_level || (below_levels && sum_t'(pending) > stored_now);
    end
    if (op_here_r && op_prev_r.count_delta == 2'sd1 && pending >= orders_t'(TABLE_ORDERS)) begin
      side_legal = 1'b0;
    end
  end

  always_comb begin
    op_legal = f_op.kind <= OP_CLOSE && 32'(f_op.instr) < INSTRUMENTS && f_op.count_delta != -2'sd2;
    if (f_op.kind == OP_LEVEL && f_op.count_delta == 2'sd1 && f_op.qty_delta <= 0) begin
      op_legal = 1'b0;
    end
    if (f_op.kind == OP_LEVEL && f_op.count_delta == -2'sd1 && f_op.qty_delta >= 0) begin
      op_legal = 1'b0;
    end
  end

  // The followed side is a free value that keeps its first value, and the
  // memories keep its row and header
  assign dut.u_rows.tracked_index = {f_instr[INSTR_ADDR_W-1:0], f_side};
  assign dut.u_headers.tracked_index = f_instr[INSTR_ADDR_W-1:0];
  assign dut.u_levels_props.fixed_instr = f_instr;
  assign dut.u_levels_props.fixed_side = f_side;

  instr_t fixed_instr_r;
  side_e  fixed_side_r;
  logic   fixed_kept;

  always_ff @(posedge clk) begin
    fixed_instr_r <= f_instr;
    fixed_side_r  <= f_side;
  end

  assign fixed_kept = 32'(f_instr) < INSTRUMENTS && (!rst_n
      || (f_instr == fixed_instr_r
          && f_side == fixed_side_r));

  // The memories' words and the property module's copies start equal and
  // take the same writes
  logic row_same;
  logic header_same;

  assign row_same = dut.u_rows.word_r == dut.u_levels_props.row_copy_r;
  assign header_same = dut.u_headers.word_r == dut.u_levels_props.header_copy_r;

  assign o_active = dut.u_levels_props.active;
  assign o_checks = {
    dut.u_levels_props.ok_deep_count,
    dut.u_levels_props.ok_count_nonzero,
    dut.u_levels_props.ok_levels_ordered
  };
  assign o_assumes = (rst_n || (row_same && header_same)) && fixed_kept && side_legal && (!op_valid || op_legal);

endmodule
