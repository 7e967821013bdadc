// Simulation model of a single-port macro without a write mask. A write
// leaves the read data X until the next read, and an unknown enable or
// address corrupts the whole array, so 4-state simulation shows any reliance
// on either.
module tio_model_sram #(
  parameter int unsigned DEPTH  = 512,
  parameter int unsigned WIDTH  = 8,
  parameter int unsigned ADDR_W = 9
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [ WIDTH-1:0] wd_in,
  output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
