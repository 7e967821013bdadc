// Proof top with the factorized kernel, pre-sums formed in the job's cycle
// and held for its two passes
module tio_kernel_proof #(
    parameter int unsigned LEVEL_W  = 1,
    parameter int unsigned WEIGHT_W = 1,
    parameter int unsigned DIFF_W   = 3
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_bid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_ask,
    input  logic [     tio_pkg::NUM_TAPS-1:0][WEIGHT_W-1:0] i_weights,
    output logic                                            o_valid,
    output logic [  tio_pkg::NUM_OUTPUTS-1:0][  DIFF_W-1:0] o_d
);

  localparam int unsigned PRESUM_W = WEIGHT_W + 2;

  logic [tio_pkg::NUM_PRESUMS-1:0][PRESUM_W-1:0] presums;
  logic [tio_pkg::NUM_PRESUMS-1:0][PRESUM_W-1:0] presums_r;

  tio_kernel_presum #(
      .WEIGHT_W(WEIGHT_W),
      .PRESUM_W(PRESUM_W)
  ) u_presum (
      .i_weights(i_weights),
      .o_presums(presums)
  );

  // Held for both passes, as the kernel's set table holds its output row
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      presums_r <= presums;
    end
  end

  tio_kernel_core #(
      .LEVEL_W (LEVEL_W),
      .WEIGHT_W(WEIGHT_W),
      .PRESUM_W(PRESUM_W),
      .PREADD_W(LEVEL_W + 4),
      .DIFF_W  (DIFF_W)
  ) u_core (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_bid    (i_bid),
      .i_ask    (i_ask),
      .i_presums(presums_r),
      .o_valid  (o_valid),
      .o_d      (o_d)
  );

endmodule
