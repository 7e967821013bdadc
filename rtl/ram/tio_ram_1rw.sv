// Single-port memory with a read latency of one cycle. A write returns no
// read data. Arrays over the macro threshold are tiled onto the library's
// single-port macros, smaller ones are flops.
module tio_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end
  end

endmodule
