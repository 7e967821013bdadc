// Proof top with the direct-form kernel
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

  tio_kernel_ref #(
      .LEVEL_W (LEVEL_W),
      .WEIGHT_W(WEIGHT_W),
      .DIFF_W  (DIFF_W)
  ) u_ref (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_bid    (i_bid),
      .i_ask    (i_ask),
      .i_weights(i_weights),
      .o_valid  (o_valid),
      .o_d      (o_d)
  );

endmodule
