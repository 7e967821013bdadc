// Single-port memory split into tiles of TILE_DEPTH words, each with its own
// enable, write enable and address, so that different tiles can be read and
// written in the same cycle. Reads take one cycle. A tile's read data holds
// its last read while the tile is idle, and a write to the tile leaves it
// undefined until the tile's next read. Every tile is one row of the PDK's
// one-port macro kind with the least total area, unless MACRO_KIND names
// another, or flops for arrays of 4,096 bits or less.
module tio_ram_1rw_tiles
  import tio_ram_pkg::*;
#(
  parameter  int unsigned DEPTH       = 4096,
  parameter  int unsigned WIDTH       = 1056,
  parameter  int unsigned TILE_DEPTH  = 256,
  parameter  int unsigned MACRO_KIND  = KIND_AUTO,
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

  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);

  // A tile is one row of macros, so only kinds at least as deep as a tile
  // qualify
  localparam int unsigned LEAST_AREA_KIND = best_kind(TILE_DEPTH, WIDTH, 1);
  localparam int unsigned KIND = (MACRO_KIND == KIND_AUTO) ? LEAST_AREA_KIND : MACRO_KIND;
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
        tio_ram_macro #(
          .KIND(KIND)
        ) u_macro (
          .i_clk  (i_clk),
          .i_en   (i_en[tile]),
          .i_we   (i_we[tile]),
          .i_addr (addr),
          .i_wdata(wdata[col*MACRO_DATA_W+:MACRO_DATA_W]),
          .o_rdata(rdata[col*MACRO_DATA_W+:MACRO_DATA_W])
        );
      end
    end

  end

  // Assertions
  initial begin
    a_tile_depth_pow2 : assert (TILE_DEPTH >= 2 && (TILE_DEPTH & (TILE_DEPTH - 1)) == 0);
    a_tiles_divide : assert (TILES >= 1 && TILES * TILE_DEPTH == DEPTH);
    a_kind_known : assert (MACRO_KIND <= KIND_AUTO);
    a_kind_fits : assert (!USE_MACRO || (1 << MACRO_ADDR_W) >= TILE_DEPTH);
  end

endmodule
