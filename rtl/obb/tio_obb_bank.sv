// One bucket bank of the order table. The valid bits and the keys (instrument
// and epoch of every way) sit in tiles of TILE_DEPTH buckets, each with its
// own address, so that the sweep can read and clean one tile while a slot
// uses another. The rest of every way (tag, side, price, quantity) sits in a
// payload memory of its own way, so that a slot writes one way's payload and
// no other. Only slots use the payload memories, and the sweep writes nothing
// but valid bits.
module tio_obb_bank
  import tio_obb_pkg::*;
#(
  parameter  int unsigned BUCKETS     = NUM_BUCKETS,
  parameter  int unsigned KEY_W       = 112,
  parameter  int unsigned PAYLOAD_W   = 117,
  parameter  int unsigned INIT_DEPTH  = NUM_BUCKETS,
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS),
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Memory sweep after reset
  input logic                   i_init_valid,
  input logic [INIT_ADDR_W-1:0] i_init_addr,

  // Slot read in cycle S, words in S+1. The payloads are the memory's, and
  // o_read_forward marks the way whose payload is i_write_payload instead.
  input  logic                                  i_read,
  input  logic [BUCKET_BITS-1:0]                i_read_bucket,
  output logic [   NUM_WAYS-1:0]                o_read_valid,
  output logic [      KEY_W-1:0]                o_read_key,
  output logic [   NUM_WAYS-1:0][PAYLOAD_W-1:0] o_read_payload,
  output logic [   NUM_WAYS-1:0]                o_read_forward,

  // Slot write-back, with the payload into the ways of i_write_way
  input logic                   i_write,
  input logic [BUCKET_BITS-1:0] i_write_bucket,
  input logic [   NUM_WAYS-1:0] i_write_valid,
  input logic [      KEY_W-1:0] i_write_key,
  input logic [   NUM_WAYS-1:0] i_write_way,
  input logic [  PAYLOAD_W-1:0] i_write_payload,

  // Sweep read in cycle S, words taken in S+1 and put out on the slot's read
  // port in S+2 while i_sweep_judge is high, and write-back of the valid bits
  input logic                   i_sweep_read,
  input logic [BUCKET_BITS-1:0] i_sweep_read_bucket,
  input logic                   i_sweep_judge,
  input logic                   i_sweep_write,
  input logic [BUCKET_BITS-1:0] i_sweep_write_bucket,
  input logic [   NUM_WAYS-1:0] i_sweep_write_valid
);

  localparam int unsigned TILES = BUCKETS / TILE_DEPTH;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

  // Deep payload tiles keep the payload's read select at two words a way
  localparam int unsigned LARGE_TILE_DEPTH = 2048;
  localparam int unsigned PAYLOAD_TILE_DEPTH = (BUCKETS > LARGE_TILE_DEPTH) ? LARGE_TILE_DEPTH
                                                                            : BUCKETS;
  localparam int unsigned PAYLOAD_TILES = BUCKETS / PAYLOAD_TILE_DEPTH;
  localparam int unsigned PAYLOAD_ADDR_W = $clog2(PAYLOAD_TILE_DEPTH);

  typedef logic [BUCKET_BITS-1:0] bucket_index_t;
  typedef logic [TILE_W-1:0] tile_t;
  typedef logic [TILE_ADDR_W-1:0] tile_addr_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [PAYLOAD_TILES-1:0][PAYLOAD_W-1:0] payload_tiles_t;

  function automatic tile_t tile_of(input bucket_index_t bucket);
    if (TILES > 1) begin
      return tile_t'(bucket >> TILE_ADDR_W);
    end
    return '0;
  endfunction

  function automatic logic [PAYLOAD_TILES-1:0] payload_tile_of(input bucket_index_t bucket);
    return PAYLOAD_TILES'(1) << (bucket >> PAYLOAD_ADDR_W);
  endfunction

  // Valid and key tiles
  logic           [        TILES-1:0]                     valid_en;
  logic           [        TILES-1:0]                     valid_we;
  way_mask_t      [        TILES-1:0]                     valid_wdata;
  way_mask_t      [        TILES-1:0]                     valid_rdata;
  logic           [        TILES-1:0]                     key_en;
  logic           [        TILES-1:0]                     key_we;
  logic           [        TILES-1:0][         KEY_W-1:0] key_wdata;
  logic           [        TILES-1:0][         KEY_W-1:0] key_rdata;
  tile_addr_t     [        TILES-1:0]                     tile_addr;
  tile_addr_t                                             slot_addr;
  tile_addr_t                                             sweep_addr;
  way_mask_t                                              slot_valid_data;

  // Payload tiles, shared by the ways but for the enables
  bucket_index_t                                          payload_bucket;
  logic           [PAYLOAD_TILES-1:0]                     payload_hit;
  logic           [PAYLOAD_TILES-1:0][PAYLOAD_ADDR_W-1:0] payload_addr;
  logic           [PAYLOAD_TILES-1:0][     PAYLOAD_W-1:0] payload_wdata;
  payload_tiles_t [     NUM_WAYS-1:0]                     payload_rdata;

  // Memory sweep after reset
  logic                                                   init_valid_r;
  logic           [  INIT_ADDR_W-1:0]                     init_addr_r;
  logic                                                   init_hit;
  bucket_index_t                                          init_bucket;

  // Read words
  bucket_index_t                                          read_bucket_r;
  bucket_index_t                                          sweep_bucket_r;
  logic           [        TILES-1:0]                     read_tile_r;
  logic           [        TILES-1:0]                     sweep_tile_r;
  logic           [PAYLOAD_TILES-1:0]                     payload_tile_r;
  way_mask_t                                              read_valid_word;
  logic           [        KEY_W-1:0]                     read_key_word;
  way_mask_t                                              sweep_valid_word;
  logic           [        KEY_W-1:0]                     sweep_key_word;
  logic                                                   read_written;
  logic                                                   read_swept;
  logic                                                   sweep_written;
  way_mask_t                                              sweep_valid_r;
  logic           [        KEY_W-1:0]                     sweep_key_r;

  // The memory sweep reaches every tile, so its inputs are registered first to
  // keep their fan-out off the slot's timing. Only the valid bits are cleared,
  // because keys and payloads of invalid ways are never used.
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

  // Valid and key tile ports. A tile takes its address from one of two
  // buses, the table's sweep or the rest, because one tile never sees two
  // accesses in a cycle. Keys are written by slots alone, so their write data
  // needs no choice per tile.
  assign slot_addr = init_hit ? tile_addr_t'(init_bucket)
      : tile_addr_t'(i_write ? i_write_bucket : i_read_bucket);
  assign slot_valid_data = init_hit ? '0 : i_write_valid;
  assign sweep_addr = tile_addr_t'(i_sweep_write ? i_sweep_write_bucket : i_sweep_read_bucket);

  always_comb begin
    for (int tile = 0; tile < TILES; tile++) begin
      logic init_here;
      logic write_here;
      logic sweep_write_here;
      logic read_here;
      logic sweep_read_here;

      init_here = init_hit && tile_of(init_bucket) == tile_t'(tile);
      write_here = i_write && tile_of(i_write_bucket) == tile_t'(tile);
      sweep_write_here = i_sweep_write && tile_of(i_sweep_write_bucket) == tile_t'(tile);
      read_here = i_read && tile_of(i_read_bucket) == tile_t'(tile);
      sweep_read_here = i_sweep_read && tile_of(i_sweep_read_bucket) == tile_t'(tile);

      valid_en[tile] = init_here || write_here || sweep_write_here || read_here || sweep_read_here;
      valid_we[tile] = init_here || write_here || sweep_write_here;
      valid_wdata[tile] = sweep_write_here ? i_sweep_write_valid : slot_valid_data;
      key_en[tile] = write_here || read_here || sweep_read_here;
      key_we[tile] = write_here;
      key_wdata[tile] = i_write_key;
      tile_addr[tile] = (sweep_write_here || sweep_read_here) ? sweep_addr : slot_addr;
    end
  end

  tio_ram_1rw_tiles #(
    .DEPTH     (BUCKETS),
    .WIDTH     (NUM_WAYS),
    .TILE_DEPTH(TILE_DEPTH)
  ) u_valid (
    .i_clk  (i_clk),
    .i_en   (valid_en),
    .i_we   (valid_we),
    .i_addr (tile_addr),
    .i_wdata(valid_wdata),
    .o_rdata(valid_rdata)
  );

  tio_ram_1rw_tiles #(
    .DEPTH     (BUCKETS),
    .WIDTH     (KEY_W),
    .TILE_DEPTH(TILE_DEPTH)
  ) u_keys (
    .i_clk  (i_clk),
    .i_en   (key_en),
    .i_we   (key_we),
    .i_addr (tile_addr),
    .i_wdata(key_wdata),
    .o_rdata(key_rdata)
  );

  // Payload ports. Slots read in even cycles and write in odd ones, so one
  // address serves every tile of every way.
  assign payload_bucket = i_write ? i_write_bucket : i_read_bucket;
  assign payload_hit = payload_tile_of(payload_bucket);

  for (genvar tile = 0; tile < PAYLOAD_TILES; tile++) begin : g_payload_tile
    assign payload_addr[tile]  = payload_bucket[PAYLOAD_ADDR_W-1:0];
    assign payload_wdata[tile] = i_write_payload;
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    logic [PAYLOAD_TILES-1:0] to_way;
    logic [PAYLOAD_TILES-1:0] payload_en;
    logic [PAYLOAD_TILES-1:0] payload_we;

    assign to_way = (i_write && i_write_way[way]) ? payload_hit : '0;
    assign payload_en = i_read ? payload_hit : to_way;
    assign payload_we = to_way;

    tio_ram_1rw_tiles #(
      .DEPTH     (BUCKETS),
      .WIDTH     (PAYLOAD_W),
      .TILE_DEPTH(PAYLOAD_TILE_DEPTH)
    ) u_payload (
      .i_clk  (i_clk),
      .i_en   (payload_en),
      .i_we   (payload_we),
      .i_addr (payload_addr),
      .i_wdata(payload_wdata),
      .o_rdata(payload_rdata[way])
    );
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      o_read_payload[way] = '0;
      for (int tile = 0; tile < PAYLOAD_TILES; tile++) begin
        o_read_payload[way] |= payload_tile_r[tile] ? payload_rdata[way][tile] : '0;
      end
    end
  end

  // Tile selects of the read words. They load in every cycle and have no
  // reset, because each is only used in the cycle after a read.
  always_ff @(posedge i_clk) begin
    read_bucket_r  <= i_read_bucket;
    payload_tile_r <= payload_hit;
    sweep_bucket_r <= i_sweep_read_bucket;
    for (int tile = 0; tile < TILES; tile++) begin
      read_tile_r[tile]  <= i_read && tile_of(i_read_bucket) == tile_t'(tile);
      sweep_tile_r[tile] <= tile_of(i_sweep_read_bucket) == tile_t'(tile);
    end
  end

  always_comb begin
    read_valid_word = '0;
    read_key_word = '0;
    sweep_valid_word = '0;
    sweep_key_word = '0;
    for (int tile = 0; tile < TILES; tile++) begin
      read_valid_word |= read_tile_r[tile] ? valid_rdata[tile] : '0;
      read_key_word |= read_tile_r[tile] ? key_rdata[tile] : '0;
      sweep_valid_word |= sweep_tile_r[tile] ? valid_rdata[tile] : '0;
      sweep_key_word |= sweep_tile_r[tile] ? key_rdata[tile] : '0;
    end
    read_valid_word |= i_sweep_judge ? sweep_valid_r : '0;
    read_key_word |= i_sweep_judge ? sweep_key_r : '0;
  end

  // Forwarding from the writes of this cycle. The sweep never reads the pair
  // that its own previous step writes back, so the sweep takes only the slot's
  // write.
  assign read_written = i_write && i_write_bucket == read_bucket_r;
  assign read_swept = i_sweep_write && i_sweep_write_bucket == read_bucket_r;
  assign sweep_written = i_write && i_write_bucket == sweep_bucket_r;

  always_comb begin
    o_read_valid = read_valid_word;
    o_read_key   = read_key_word;
    if (read_written) begin
      o_read_valid = i_write_valid;
      o_read_key   = i_write_key;
    end else if (read_swept) begin
      o_read_valid = i_sweep_write_valid;
    end
  end

  assign o_read_forward = read_written ? i_write_way : '0;

  // The sweep's words wait for S+2, when no slot takes read words, so that the
  // slot and the sweep share the select and the liveness compare behind it
  always_ff @(posedge i_clk) begin
    sweep_valid_r <= sweep_written ? i_write_valid : sweep_valid_word;
    sweep_key_r   <= sweep_written ? i_write_key : sweep_key_word;
  end

  // Assertions
  logic sweep_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_read_r <= 1'b0;
    end else begin
      sweep_read_r <= i_sweep_read;
    end
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile_checks
    logic [4:0] access;

    assign access = {
      init_hit && tile_of(init_bucket) == tile_t'(tile),
      i_write && tile_of(i_write_bucket) == tile_t'(tile),
      i_sweep_write && tile_of(i_sweep_write_bucket) == tile_t'(tile),
      i_read && tile_of(i_read_bucket) == tile_t'(tile),
      i_sweep_read && tile_of(i_sweep_read_bucket) == tile_t'(tile)
    };

    a_one_access_per_tile :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(access));
  end

  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_valid || init_valid_r |-> !(i_read || i_write || i_sweep_read || i_sweep_write));
  a_payload_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write));
  a_one_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_written && read_swept));
  a_payload_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> $onehot0(i_write_way));
  a_sweep_judge_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_judge |-> read_tile_r == '0 && !read_written && !read_swept);
  a_sweep_not_on_own_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_read_r && i_sweep_write |-> i_sweep_write_bucket != sweep_bucket_r);

endmodule
