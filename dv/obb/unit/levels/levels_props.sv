// Level book properties, bound into the level book
module tio_obb_levels_props
  import tio_obb_pkg::*;
  import tio_obb_levels_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS        = NUM_INSTR,
  parameter  int unsigned INIT_DEPTH         = NUM_INSTR,
  parameter  int unsigned ROW_TILES          = 1,
  parameter  int unsigned ROW_TILE_ADDR_W    = 8,
  parameter  int unsigned HEADER_TILES       = 1,
  parameter  int unsigned HEADER_TILE_ADDR_W = 8,
  localparam int unsigned INIT_ADDR_W        = $clog2(INIT_DEPTH),
  localparam int unsigned ROW_W              = $bits(side_row_t),
  localparam int unsigned HEADER_W           = $bits(book_header_t)
) (
  input logic                                                  i_clk,
  input logic                                                  i_rst_n,
  input logic                                                  i_op_valid,
  input op_t                                                   i_op,
  input logic                                                  i_init_valid,
  input logic [       INIT_ADDR_W-1:0]                         i_init_addr,
  input logic [NUM_LEVEL_COUNTERS-1:0]                         o_count,
  input logic [         ROW_TILES-1:0]                         i_row_en,
  input logic [         ROW_TILES-1:0]                         i_row_we,
  input logic [         ROW_TILES-1:0][   ROW_TILE_ADDR_W-1:0] i_row_addr,
  input logic [         ROW_TILES-1:0][             ROW_W-1:0] i_row_wdata,
  input logic [      HEADER_TILES-1:0]                         i_header_en,
  input logic [      HEADER_TILES-1:0]                         i_header_we,
  input logic [      HEADER_TILES-1:0][HEADER_TILE_ADDR_W-1:0] i_header_addr,
  input logic [      HEADER_TILES-1:0][          HEADER_W-1:0] i_header_wdata
);

  localparam int unsigned INSTR_ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned ROW_ADDR_W = INSTR_ADDR_W + 1;
  localparam int unsigned WRITE_DELAY = 3;
  localparam int unsigned ORDERS_W = DEEP_W + 1;
  localparam int unsigned SUM_W = COUNT_W + $clog2(NUM_ROW_LEVELS) + 1;
  localparam int unsigned COUNT_NO_LEVEL = CNT_NO_LEVEL - CNT_NO_LEVEL;

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [INSTR_ADDR_W-1:0] header_addr_t;
  typedef logic [ORDERS_W-1:0] orders_t;
  typedef logic [SUM_W-1:0] sum_t;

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

  // Operations at their write cycle
  logic valid_r[WRITE_DELAY];
  op_t  op_r   [WRITE_DELAY];
  op_t  done;
  logic done_valid;
  logic done_counts;

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < WRITE_DELAY; stage++) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else begin
        valid_r[stage] <= (stage == 0) ? i_op_valid : valid_r[stage-1];
      end
      op_r[stage] <= (stage == 0) ? i_op : op_r[stage-1];
    end
  end

  assign done = op_r[WRITE_DELAY-1];
  assign done_valid = valid_r[WRITE_DELAY-1];
  assign done_counts = done_valid && done.kind == OP_LEVEL && !o_count[COUNT_NO_LEVEL];

  // The checked side. A proof harness drives the fixed side with a free
  // value that it keeps, and simulation checks the side written in the
  // cycle before.
  instr_t check_instr;
  side_e  check_side;
  logic   check_valid;

`ifdef OBB_FORMAL
  instr_t fixed_instr;
  side_e  fixed_side;

  assign check_instr = fixed_instr;
  assign check_side  = fixed_side;
  assign check_valid = 1'b1;
`else
  instr_t written_instr_r;
  side_e  written_side_r;
  logic   written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else begin
      written_r <= done_valid && done.kind == OP_LEVEL;
    end
    written_instr_r <= done.instr;
    written_side_r  <= done.side;
  end

  assign check_instr = written_instr_r;
  assign check_side  = written_side_r;
  assign check_valid = written_r;
`endif

  // Live orders of each side as the operations give them: one more for an
  // add, one less for a remove that found its level or a deep order. A
  // CLEAR and the memory sweep empty both sides.
  function automatic logic swept(input instr_t instr);
    return i_init_valid && 32'(i_init_addr) < INSTRUMENTS
        && header_addr_t'(i_init_addr) == header_addr_t'(instr);
  endfunction

  function automatic orders_t counted(input orders_t orders, input instr_t instr,
                                      input side_e side);
    if (swept(instr) || (done_valid && done.kind == OP_CLEAR && done.instr == instr)) begin
      return '0;
    end
    if (done_counts && done.instr == instr && done.side == side) begin
      return orders + orders_t'(done.count_delta);
    end
    return orders;
  endfunction

  // Copies of the rows and headers, taken at the memory ports
  side_row_t    row;
  book_header_t header;
  orders_t      orders;
  orders_t      orders_now;

`ifdef OBB_FORMAL
  side_row_t    row_copy_r;
  book_header_t header_copy_r;
  orders_t      orders_r;

  always_ff @(posedge i_clk) begin
    for (int tile = 0; tile < ROW_TILES; tile++) begin
      if (i_row_en[tile] && i_row_we[tile] && row_addr_t'({tile, i_row_addr[tile]})
          == {header_addr_t'(check_instr), check_side}) begin
        row_copy_r <= side_row_t'(i_row_wdata[tile]);
      end
    end
    for (int tile = 0; tile < HEADER_TILES; tile++) begin
      if (i_header_en[tile] && i_header_we[tile]
          && header_addr_t'({tile, i_header_addr[tile]}) == header_addr_t'(check_instr)) begin
        header_copy_r <= book_header_t'(i_header_wdata[tile]);
      end
    end
    orders_r <= counted(orders_r, check_instr, check_side);
  end

  assign row    = row_copy_r;
  assign header = header_copy_r;
  assign orders = orders_r;
`else
  side_row_t    row_copy_r   [2*INSTRUMENTS];
  book_header_t header_copy_r[  INSTRUMENTS];
  orders_t      orders_r     [  INSTRUMENTS] [2];

  always_ff @(posedge i_clk) begin
    for (int tile = 0; tile < ROW_TILES; tile++) begin
      if (i_row_en[tile] && i_row_we[tile]) begin
        row_copy_r[row_addr_t'({tile, i_row_addr[tile]})] <= side_row_t'(i_row_wdata[tile]);
      end
    end
    for (int tile = 0; tile < HEADER_TILES; tile++) begin
      if (i_header_en[tile] && i_header_we[tile]) begin
        header_copy_r[header_addr_t'({
          tile, i_header_addr[tile]
        })] <= book_header_t'(i_header_wdata[tile]);
      end
    end
    if (i_init_valid && 32'(i_init_addr) < INSTRUMENTS) begin
      orders_r[i_init_addr][0] <= '0;
      orders_r[i_init_addr][1] <= '0;
    end else if (done_valid && done.kind == OP_CLEAR) begin
      orders_r[done.instr][0] <= '0;
      orders_r[done.instr][1] <= '0;
    end else if (done_counts) begin
      orders_r[done.instr][done.side] <= orders_r[done.instr][done.side]
          + orders_t'(done.count_delta);
    end
  end

  assign row    = row_copy_r[{header_addr_t'(check_instr), check_side}];
  assign header = header_copy_r[header_addr_t'(check_instr)];
  assign orders = orders_r[check_instr][check_side];
`endif

  assign orders_now = counted(orders, check_instr, check_side);

  // Stored levels strictly ordered with N of them, no stored level empty, and
  // every live order either in a stored level or counted in D. The sum is
  // wide enough that it never wraps.
  nlevels_t levels;
  deep_t    deep;
  sum_t     stored;
  logic     ok_levels_ordered;
  logic     ok_count_nonzero;
  logic     ok_deep_count;

  assign levels = header.sides[check_side].levels;
  assign deep   = header.sides[check_side].deep;

  always_comb begin
    ok_levels_ordered = levels <= nlevels_t'(NUM_ROW_LEVELS);
    ok_count_nonzero = 1'b1;
    stored = '0;
    for (int i = 0; i < NUM_ROW_LEVELS; i++) begin
      if (nlevels_t'(i) < levels) begin
        stored += sum_t'(row[i].count);
        if (row[i].count == '0) begin
          ok_count_nonzero = 1'b0;
        end
        if (i > 0 && check_side == SIDE_BID && row[i-1].price <= row[i].price) begin
          ok_levels_ordered = 1'b0;
        end
        if (i > 0 && check_side == SIDE_ASK && row[i-1].price >= row[i].price) begin
          ok_levels_ordered = 1'b0;
        end
      end
    end
    ok_deep_count = stored + sum_t'(deep) == sum_t'(orders);
    ok_levels_ordered = ok_levels_ordered || !check_valid;
    ok_count_nonzero = ok_count_nonzero || !check_valid;
    ok_deep_count = ok_deep_count || !check_valid;
  end

  p_levels_ordered :
  assert property (@(posedge i_clk) disable iff (!active) ok_levels_ordered);

  p_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!active) ok_count_nonzero);

  p_deep_count :
  assert property (@(posedge i_clk) disable iff (!active) ok_deep_count);

endmodule

bind tio_obb_levels tio_obb_levels_props #(
  .INSTRUMENTS       (INSTRUMENTS),
  .INIT_DEPTH        (INIT_DEPTH),
  .ROW_TILES         (ROW_TILES),
  .ROW_TILE_ADDR_W   (ROW_TILE_ADDR_W),
  .HEADER_TILES      (HEADER_TILES),
  .HEADER_TILE_ADDR_W(HEADER_TILE_ADDR_W)
) u_levels_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_op_valid    (i_op_valid),
  .i_op          (i_op),
  .i_init_valid  (i_init_valid),
  .i_init_addr   (i_init_addr),
  .o_count       (o_count),
  .i_row_en      (row_en),
  .i_row_we      (row_we),
  .i_row_addr    (row_tile_addr),
  .i_row_wdata   (row_wdata),
  .i_header_en   (header_en),
  .i_header_we   (header_we),
  .i_header_addr (header_tile_addr),
  .i_header_wdata(header_tile_wdata)
);
