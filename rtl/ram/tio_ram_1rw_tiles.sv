// Single-port memory split into tiles of TILE_DEPTH words, each with its own
// enable, write enable and address, so that different tiles can be read and
// written in the same cycle. Reads take one cycle. A tile's read data holds
// its last read while the tile is idle, and a write to the tile leaves it
// undefined until the tile's next read. Every tile is one row of the PDK's
// one-port macro kind with the least total area, or flops for arrays of
// 4,096 bits or less.
module tio_ram_1rw_tiles #(
  parameter  int unsigned DEPTH       = 4096,
  parameter  int unsigned WIDTH       = 1056,
  parameter  int unsigned TILE_DEPTH  = 256,
  localparam int unsigned TILES       = DEPTH / TILE_DEPTH,
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH)
) (
  input  logic                              i_clk,
  input  logic [TILES-1:0]                  i_en,
  input  logic [TILES-1:0]                  i_we,
  input  logic [TILES-1:0][TILE_ADDR_W-1:0] i_addr,
  input  logic [TILES-1:0][      WIDTH-1:0] i_wdata,
  output logic [TILES-1:0][      WIDTH-1:0] o_rdata
);

  // Macro kinds
  localparam int unsigned NUM_KINDS = 15;
  localparam int unsigned KIND_256X256 = 0;
  localparam int unsigned KIND_256X128 = 1;
  localparam int unsigned KIND_256X64 = 2;
  localparam int unsigned KIND_256X34 = 3;
  localparam int unsigned KIND_256X32 = 4;
  localparam int unsigned KIND_2048X39 = 5;
  localparam int unsigned KIND_128X64 = 6;
  localparam int unsigned KIND_512X8 = 7;
  localparam int unsigned KIND_64X256 = 8;
  localparam int unsigned KIND_64X28 = 9;
  localparam int unsigned KIND_64X25 = 10;
  localparam int unsigned KIND_64X22 = 11;
  localparam int unsigned KIND_64X21 = 12;
  localparam int unsigned KIND_64X20 = 13;
  localparam int unsigned KIND_32X46 = 14;

  // Macro shapes and areas in square microns, scaled by 1,000, from the
  // Liberty files. The areas only steer the choice of kind.
  localparam int unsigned KIND_ADDR_W[NUM_KINDS] = '{8, 8, 8, 8, 8, 11, 7, 9, 6, 6, 6, 6, 6, 6, 5};
  localparam int unsigned KIND_DATA_W[NUM_KINDS] = '{
      256,
      128,
      64,
      34,
      32,
      39,
      64,
      8,
      256,
      28,
      25,
      22,
      21,
      20,
      46
  };
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{
      2751883,
      1375941,
      687971,
      365484,
      343985,
      3353857,
      343985,
      171993,
      1517411,
      75247,
      67185,
      59122,
      56435,
      53748,
      61810
  };

  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // A tile is one row of macros, so only kinds at least as deep as a tile
  // qualify. The first kind of least area wins.
  function automatic int unsigned best_kind();
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      if ((1 << KIND_ADDR_W[kind]) >= TILE_DEPTH) begin
        area = longint'(ceil_div(WIDTH, KIND_DATA_W[kind])) * longint'(KIND_AREA[kind]);
        if (area < best_area) begin
          best = kind;
          best_area = area;
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_ADDR_W = KIND_ADDR_W[KIND];
  localparam int unsigned MACRO_DATA_W = KIND_DATA_W[KIND];
  localparam int unsigned COLS = ceil_div(WIDTH, MACRO_DATA_W);

  if (!USE_MACRO) begin : g_flops

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [WIDTH-1:0] mem_r[TILE_DEPTH];

      always_ff @(posedge i_clk) begin
        if (i_en[tile] && i_we[tile]) begin
          mem_r[i_addr[tile]] <= i_wdata[tile];
        end
        if (i_en[tile] && !i_we[tile]) begin
          o_rdata[tile] <= mem_r[i_addr[tile]];
        end
      end
    end

  end else begin : g_macros

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [MACRO_ADDR_W-1:0] addr;
      logic [COLS*MACRO_DATA_W-1:0] wdata;
      logic [COLS*MACRO_DATA_W-1:0] rdata;

      // A macro deeper than the tile keeps its upper address bits at zero
      assign addr = MACRO_ADDR_W'(i_addr[tile]);
      assign wdata = (COLS * MACRO_DATA_W)'(i_wdata[tile]);
      assign o_rdata[tile] = rdata[WIDTH-1:0];

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_512X8) begin : g_512x8
          fakeram_512x8 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X22) begin : g_64x22
          fakeram_64x22 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_64X20) begin : g_64x20
          fakeram_64x20 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end else if (KIND == KIND_32X46) begin : g_32x46
          fakeram_32x46 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en[tile]),
            .we_in  (i_we[tile]),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
            .rd_out (rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
          );
        end
      end
    end

  end

  // Assertions
  initial begin
    a_tile_depth_pow2 : assert (TILE_DEPTH >= 2 && (TILE_DEPTH & (TILE_DEPTH - 1)) == 0);
    a_tiles_divide : assert (TILES >= 1 && TILES * TILE_DEPTH == DEPTH);
    a_kind_fits : assert (!USE_MACRO || (1 << MACRO_ADDR_W) >= TILE_DEPTH);
  end

endmodule
