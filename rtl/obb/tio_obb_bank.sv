// One bucket bank of the order table. The bank is split into tiles of
// TILE_DEPTH buckets, so that the sweep can clean one tile while a slot reads
// or writes another. Every read returns its word one cycle later, with the
// write of that cycle to the same bucket forwarded into it, because a read in
// cycle S cannot see the write that lands in S+1.
module tio_obb_bank
  import tio_obb_pkg::*;
#(
  parameter  int unsigned BUCKETS     = NUM_BUCKETS,
  parameter  int unsigned WIDTH       = 1056,
  parameter  int unsigned INIT_DEPTH  = NUM_BUCKETS,
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS),
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Memory sweep after reset
  input logic                   i_init_valid,
  input logic [INIT_ADDR_W-1:0] i_init_addr,

  // Slot read in cycle S, word in S+1
  input  logic                   i_read,
  input  logic [BUCKET_BITS-1:0] i_read_bucket,
  output logic [      WIDTH-1:0] o_read_data,

  // Slot write-back
  input logic                   i_write,
  input logic [BUCKET_BITS-1:0] i_write_bucket,
  input logic [      WIDTH-1:0] i_write_data,

  // Sweep read and write-back
  input  logic                   i_sweep_read,
  input  logic [BUCKET_BITS-1:0] i_sweep_read_bucket,
  output logic [      WIDTH-1:0] o_sweep_data,
  input  logic                   i_sweep_write,
  input  logic [BUCKET_BITS-1:0] i_sweep_write_bucket,
  input  logic [      WIDTH-1:0] i_sweep_write_data
);

  localparam int unsigned TILES = BUCKETS / TILE_DEPTH;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

  typedef logic [TILE_W-1:0] tile_t;
  typedef logic [TILE_ADDR_W-1:0] tile_addr_t;

  function automatic tile_t tile_of(input logic [BUCKET_BITS-1:0] bucket);
    if (TILES > 1) begin
      return tile_t'(bucket >> TILE_ADDR_W);
    end
    return '0;
  endfunction

  logic [TILES-1:0] ram_en;
  logic [TILES-1:0] ram_we;
  tile_addr_t [TILES-1:0] ram_addr;
  logic [TILES-1:0][WIDTH-1:0] ram_wdata;
  logic [TILES-1:0][WIDTH-1:0] ram_rdata;

  logic init_valid_r;
  logic [INIT_ADDR_W-1:0] init_addr_r;
  logic init_hit;
  logic [BUCKET_BITS-1:0] init_bucket;

  logic [BUCKET_BITS-1:0] read_bucket_r;
  logic [BUCKET_BITS-1:0] sweep_bucket_r;
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] sweep_word;

  // Tile ports. The sweep after reset reaches every tile, so its inputs are
  // registered first to keep their fan-out off the slot's timing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b0;
    end else begin
      init_valid_r <= i_init_valid;
    end
    init_addr_r <= i_init_addr;
  end

  assign init_hit = init_valid_r && (32'(init_addr_r) < BUCKETS);
  assign init_bucket = BUCKET_BITS'(init_addr_r);

  always_comb begin
    for (int tile = 0; tile < TILES; tile++) begin
      ram_en[tile] = 1'b0;
      ram_we[tile] = 1'b0;
      ram_addr[tile] = tile_addr_t'(i_read_bucket);
      ram_wdata[tile] = i_write_data;
      if (init_hit && tile_of(init_bucket) == tile_t'(tile)) begin
        ram_en[tile] = 1'b1;
        ram_we[tile] = 1'b1;
        ram_addr[tile] = tile_addr_t'(init_bucket);
        ram_wdata[tile] = '0;
      end else if (i_write && tile_of(i_write_bucket) == tile_t'(tile)) begin
        ram_en[tile]   = 1'b1;
        ram_we[tile]   = 1'b1;
        ram_addr[tile] = tile_addr_t'(i_write_bucket);
      end else if (i_sweep_write && tile_of(i_sweep_write_bucket) == tile_t'(tile)) begin
        ram_en[tile] = 1'b1;
        ram_we[tile] = 1'b1;
        ram_addr[tile] = tile_addr_t'(i_sweep_write_bucket);
        ram_wdata[tile] = i_sweep_write_data;
      end else if (i_read && tile_of(i_read_bucket) == tile_t'(tile)) begin
        ram_en[tile] = 1'b1;
      end else if (i_sweep_read && tile_of(i_sweep_read_bucket) == tile_t'(tile)) begin
        ram_en[tile]   = 1'b1;
        ram_addr[tile] = tile_addr_t'(i_sweep_read_bucket);
      end
    end
  end

  tio_ram_1rw_tiles #(
    .DEPTH     (BUCKETS),
    .WIDTH     (WIDTH),
    .TILE_DEPTH(TILE_DEPTH)
  ) u_ram (
    .i_clk  (i_clk),
    .i_en   (ram_en),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  // Read words
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_bucket_r <= i_read_bucket;
    end
    if (i_sweep_read) begin
      sweep_bucket_r <= i_sweep_read_bucket;
    end
  end

  assign read_word  = ram_rdata[tile_of(read_bucket_r)];
  assign sweep_word = ram_rdata[tile_of(sweep_bucket_r)];

  // Forwarding from the write of this cycle
  always_comb begin
    o_read_data = read_word;
    if (i_write && i_write_bucket == read_bucket_r) begin
      o_read_data = i_write_data;
    end else if (i_sweep_write && i_sweep_write_bucket == read_bucket_r) begin
      o_read_data = i_sweep_write_data;
    end
  end

  always_comb begin
    o_sweep_data = sweep_word;
    if (i_write && i_write_bucket == sweep_bucket_r) begin
      o_sweep_data = i_write_data;
    end else if (i_sweep_write && i_sweep_write_bucket == sweep_bucket_r) begin
      o_sweep_data = i_sweep_write_data;
    end
  end

  // Assertions
  tile_t read_tile;
  tile_t write_tile;
  tile_t sweep_read_tile;
  tile_t sweep_write_tile;

  assign read_tile = tile_of(i_read_bucket);
  assign write_tile = tile_of(i_write_bucket);
  assign sweep_read_tile = tile_of(i_sweep_read_bucket);
  assign sweep_write_tile = tile_of(i_sweep_write_bucket);

  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_valid || init_valid_r |-> !(i_read || i_write || i_sweep_read || i_sweep_write));
  a_read_write_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && i_write |-> read_tile != write_tile);
  a_sweep_read_not_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_read && i_read |-> sweep_read_tile != read_tile);
  a_sweep_read_not_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_read && i_write |-> sweep_read_tile != write_tile);
  a_sweep_read_not_on_sweep_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_read && i_sweep_write |-> sweep_read_tile != sweep_write_tile);
  a_sweep_write_not_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_write && i_read |-> sweep_write_tile != read_tile);
  a_sweep_write_not_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_write && i_write |-> sweep_write_tile != write_tile);

endmodule
