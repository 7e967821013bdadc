// Memory with one read and one write port and a read latency of one cycle.
// Arrays over 4,096 bits are tiled onto the library's register-file macros by
// default, smaller ones are flops. Reading the address written in the same
// cycle returns undefined data, so callers bypass that case themselves.
module tio_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  parameter bit USE_MACRO = (DEPTH * WIDTH > 4096)
) (
  input  logic              i_clk,
  input  logic              i_ren,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata,
  input  logic              i_wen,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [ WIDTH-1:0] i_wdata
);

  // Macro kinds
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;

  // Macro areas in square microns, scaled by 1,000, from the library's
  // Liberty files. They only steer the choice of tiles.
  localparam int unsigned AREA_128X64 = 275188;
  localparam int unsigned AREA_64X64 = 229324;
  localparam int unsigned AREA_32X46 = 82413;

  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned EXT_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  // Tile plan
  //
  // Full rows of 128 words go on the 128x64 macro, which has the lowest area
  // per bit. The rest of the depth is covered by whichever mix of one more
  // 128x64 row, 64x64 rows and 32x46 rows has the least area, because a
  // 160-word ring otherwise wastes most of a second 128x64 row.
  localparam int FULL_ROWS = DEPTH / 128;
  localparam int TAIL = DEPTH % 128;

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned row_area(input int unsigned kind);
    case (kind)
      KIND_128X64: return ceil_div(WIDTH, 64) * AREA_128X64;
      KIND_64X64: return ceil_div(WIDTH, 64) * AREA_64X64;
      default: return ceil_div(WIDTH, 46) * AREA_32X46;
    endcase
  endfunction

  // Returns {rows of 128x64, rows of 64x64, rows of 32x46} for the tail
  function automatic logic [11:0] tail_plan();
    int unsigned best_area;
    logic [11:0] best;
    int rest;
    int rows_32;
    int unsigned area;
    best = '0;
    best_area = 0;
    if (TAIL != 0) begin
      best = {4'd1, 4'd0, 4'd0};
      best_area = row_area(KIND_128X64);
      for (int rows_64 = 0; rows_64 < 2; rows_64++) begin
        rest = (TAIL > rows_64 * 64) ? TAIL - rows_64 * 64 : 0;
        rows_32 = (rest + 31) / 32;
        area = rows_64 * row_area(KIND_64X64) + rows_32 * row_area(KIND_32X46);
        if (area < best_area) begin
          best_area = area;
          best = {4'd0, 4'(rows_64), 4'(rows_32)};
        end
      end
    end
    return best;
  endfunction

  localparam logic [11:0] TAIL_PLAN = tail_plan();
  localparam int ROWS_128 = FULL_ROWS + int'(TAIL_PLAN[11:8]);
  localparam int ROWS_64 = int'(TAIL_PLAN[7:4]);
  localparam int ROWS_32 = int'(TAIL_PLAN[3:0]);
  localparam int NUM_ROWS = ROWS_128 + ROWS_64 + ROWS_32;

  // Rows run from the largest macro to the smallest, so each row's base
  // address is a multiple of its own depth.
  function automatic int unsigned row_kind(input int row);
    if (row < ROWS_128) begin
      return KIND_128X64;
    end
    if (row < ROWS_128 + ROWS_64) begin
      return KIND_64X64;
    end
    return KIND_32X46;
  endfunction

  function automatic int unsigned row_base(input int row);
    if (row < ROWS_128) begin
      return row * 128;
    end
    if (row < ROWS_128 + ROWS_64) begin
      return ROWS_128 * 128 + (row - ROWS_128) * 64;
    end
    return ROWS_128 * 128 + ROWS_64 * 64 + (row - ROWS_128 - ROWS_64) * 32;
  endfunction

  function automatic int unsigned kind_addr_w(input int unsigned kind);
    case (kind)
      KIND_128X64: return 7;
      KIND_64X64: return 6;
      default: return 5;
    endcase
  endfunction

  function automatic int unsigned kind_data_w(input int unsigned kind);
    return (kind == KIND_32X46) ? 46 : 64;
  endfunction

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        o_rdata <= mem_r[i_raddr];
      end
    end

  end else begin : g_macros

    logic [EXT_ADDR_W-1:0] raddr_ext;
    logic [EXT_ADDR_W-1:0] waddr_ext;
    logic [NUM_ROWS-1:0] row_hit;
    logic [NUM_ROWS-1:0] row_hit_r;
    logic [NUM_ROWS-1:0][WIDTH-1:0] row_rdata;

    assign raddr_ext = EXT_ADDR_W'(i_raddr);
    assign waddr_ext = EXT_ADDR_W'(i_waddr);

    for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
      localparam int unsigned KIND = row_kind(row);
      localparam int unsigned BASE = row_base(row);
      localparam int unsigned ROW_ADDR_W = kind_addr_w(KIND);
      localparam int unsigned ROW_DATA_W = kind_data_w(KIND);
      localparam int unsigned COLS = ceil_div(WIDTH, ROW_DATA_W);

      logic                       ren;
      logic                       wen;
      logic [     ROW_ADDR_W-1:0] raddr;
      logic [     ROW_ADDR_W-1:0] waddr;
      logic [COLS*ROW_DATA_W-1:0] wdata;
      logic [COLS*ROW_DATA_W-1:0] rdata;

      logic                       write_hit;

      if (EXT_ADDR_W > ROW_ADDR_W) begin : g_decode
        localparam int unsigned HIGH_W = EXT_ADDR_W - ROW_ADDR_W;
        localparam logic [HIGH_W-1:0] HIGH = HIGH_W'(BASE >> ROW_ADDR_W);
        assign row_hit[row] = raddr_ext[EXT_ADDR_W-1:ROW_ADDR_W] == HIGH;
        assign write_hit = waddr_ext[EXT_ADDR_W-1:ROW_ADDR_W] == HIGH;
      end else begin : g_single
        assign row_hit[row] = 1'b1;
        assign write_hit = 1'b1;
      end

      assign ren = i_ren && row_hit[row];
      assign wen = i_wen && write_hit;
      assign raddr = raddr_ext[ROW_ADDR_W-1:0];
      assign waddr = waddr_ext[ROW_ADDR_W-1:0];
      assign wdata = (COLS * ROW_DATA_W)'(i_wdata);
      assign row_rdata[row] = rdata[WIDTH-1:0];

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wmask_in ({ROW_DATA_W{1'b1}})
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wmask_in ({ROW_DATA_W{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata[col*ROW_DATA_W+:ROW_DATA_W]),
            .wmask_in ({ROW_DATA_W{1'b1}})
          );
        end
      end
    end

    // Row select
    //
    // The select has no reset because the wrapper has none. Its value only
    // matters after a read, which loads it.
    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        row_hit_r <= row_hit;
      end
    end

    always_comb begin
      o_rdata = '0;
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (row_hit_r[row]) begin
          o_rdata = o_rdata | row_rdata[row];
        end
      end
    end

  end

  // Assertions
  if (DEPTH < (1 << ADDR_W)) begin : g_range_checks
    a_raddr_range :
    assert property (@(posedge i_clk) i_ren |-> 32'(i_raddr) < DEPTH);
    a_waddr_range :
    assert property (@(posedge i_clk) i_wen |-> 32'(i_waddr) < DEPTH);
  end

endmodule
