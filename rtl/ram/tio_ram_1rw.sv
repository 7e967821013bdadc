// Single-port memory with a read latency of one cycle. A write returns no
// read data. Arrays over 4,096 bits are tiled onto the library's single-port
// macros by default, smaller ones are flops.
module tio_ram_1rw
  import tio_ram_pkg::*;
#(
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

  // Every macro is one kind, the one with the least total area
  localparam int unsigned KIND = best_kind(DEPTH, WIDTH, ANY_ROWS);
  localparam int unsigned TILE_ADDR_W = KIND_ADDR_W[KIND];
  localparam int unsigned TILE_DATA_W = KIND_DATA_W[KIND];
  localparam int unsigned ROWS = ceil_div(DEPTH, 1 << TILE_ADDR_W);
  localparam int unsigned COLS = ceil_div(WIDTH, TILE_DATA_W);
  localparam int unsigned EXT_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem_r[i_addr];
      end
    end

  end else begin : g_macros

    logic [EXT_ADDR_W-1:0] addr_ext;
    logic [COLS*TILE_DATA_W-1:0] wdata;
    logic [ROWS-1:0] row_hit;
    logic [ROWS-1:0] row_hit_r;
    logic [ROWS-1:0][WIDTH-1:0] row_rdata;

    assign addr_ext = EXT_ADDR_W'(i_addr);
    assign wdata = (COLS * TILE_DATA_W)'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic                        ce;
      logic [     TILE_ADDR_W-1:0] addr;
      logic [COLS*TILE_DATA_W-1:0] rdata;

      if (EXT_ADDR_W > TILE_ADDR_W) begin : g_decode
        assign row_hit[row] = addr_ext[EXT_ADDR_W-1:TILE_ADDR_W] == (EXT_ADDR_W - TILE_ADDR_W)'(row);
      end else begin : g_single
        assign row_hit[row] = 1'b1;
      end
      assign ce = i_en && row_hit[row];
      assign addr = addr_ext[TILE_ADDR_W-1:0];
      assign row_rdata[row] = rdata[WIDTH-1:0];

      for (genvar col = 0; col < COLS; col++) begin : g_col
        tio_ram_macro #(
          .KIND(KIND)
        ) u_macro (
          .i_clk  (i_clk),
          .i_en   (ce),
          .i_we   (i_we),
          .i_addr (addr),
          .i_wdata(wdata[col*TILE_DATA_W+:TILE_DATA_W]),
          .o_rdata(rdata[col*TILE_DATA_W+:TILE_DATA_W])
        );
      end
    end

    // Row select
    //
    // The select has no reset because the wrapper has none. Its value only
    // matters after a read, which loads it.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_hit_r <= row_hit;
      end
    end

    always_comb begin
      o_rdata = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (row_hit_r[row]) begin
          o_rdata = o_rdata | row_rdata[row];
        end
      end
    end

  end

  // Assertions
  if (DEPTH < (1 << ADDR_W)) begin : g_range_checks
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
  end

endmodule
