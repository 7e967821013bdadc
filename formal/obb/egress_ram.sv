// Item FIFO memory of the egress proof, in flops
//
// Stands in for the wrapper and its macros. A read of the address written in
// the same cycle returns a free value, as the macro gives undefined data
// there. free_data is left undriven on purpose, so that the proof tools turn
// it into one free value per cycle.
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] free_data;

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_ren) begin
      o_rdata <= (i_wen && i_waddr == i_raddr) ? free_data : mem_r[i_raddr];
    end
  end

endmodule
