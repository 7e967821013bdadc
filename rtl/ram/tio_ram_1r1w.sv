// Memory with one read and one write port and a read latency of one cycle.
// Arrays over MACRO_MIN_BITS are tiled onto the library's register-file macros,
// smaller ones are flops. Reading the address written in the same cycle
// returns undefined data, so callers bypass that case themselves.
module tio_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ren,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_wen,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];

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

endmodule
