// Simulation model of a register-file macro with one read and one write port.
// Both ports run on one clock in this design, so the model checks the
// read-write collision in the read port's clock. A read of the address being
// written returns X, and an unknown write enable or address corrupts the
// whole array, so 4-state simulation shows any reliance on either.
module tio_model_regfile #(
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned ADDR_W = 7
) (
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [ WIDTH-1:0] rdata_out,
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [ WIDTH-1:0] wdata_in,
  input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  always @(posedge rclk) begin
    if ($isunknown(ren_in)) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if ($isunknown(raddr_in) || (wen_in !== 1'b0 && waddr_in === raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
