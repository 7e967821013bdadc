// Memory stand-ins for the builder's proofs
//
// The tiled memory keeps a single word, the one at tracked_index, which the
// proof harness drives. A read of that word returns it in the next cycle, and
// every other read returns a free value, which covers every content the
// other words could hold. free_data is left undriven on purpose and read
// once, so that the proof tools turn it into one free value per cycle.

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

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [INDEX_W-1:0]            tracked_index;
  logic [  WIDTH-1:0]            word_r;
  logic [  TILES-1:0]            tracked_read_r;
  logic [  TILES-1:0][WIDTH-1:0] free_data;

  function automatic logic tracked(input int tile, input logic [TILE_ADDR_W-1:0] addr);
    return INDEX_W'(tile * TILE_DEPTH + int'(addr)) == tracked_index;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int tile = 0; tile < TILES; tile++) begin
      if (i_en[tile] && i_we[tile] && tracked(tile, i_addr[tile])) begin
        word_r <= i_wdata[tile];
      end
      tracked_read_r[tile] <= i_en[tile] && !i_we[tile] && tracked(tile, i_addr[tile]);
    end
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    assign o_rdata[tile] = tracked_read_r[tile] ? word_r : free_data[tile];
  end

endmodule

// Small one-port memories are kept whole
module tio_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  parameter bit USE_MACRO = (DEPTH * WIDTH > 4096)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end
  end

endmodule
