// Fourteen weight pre-sums of the five-tap Hankel factorization.
module tio_kernel_presum #(
    parameter int unsigned WEIGHT_W = tio_pkg::WEIGHT_W,
    parameter int unsigned PRESUM_W = tio_pkg::PRESUM_W
) (
    input  logic [tio_pkg::NUM_TAPS-1:0][WEIGHT_W-1:0]    i_weights,
    output logic [tio_pkg::NUM_PRESUMS-1:0][PRESUM_W-1:0] o_presums
);

  logic signed [PRESUM_W-1:0] w0;
  logic signed [PRESUM_W-1:0] w1;
  logic signed [PRESUM_W-1:0] w2;
  logic signed [PRESUM_W-1:0] w3;
  logic signed [PRESUM_W-1:0] w4;

  assign w0 = PRESUM_W'($signed(i_weights[0]));
  assign w1 = PRESUM_W'($signed(i_weights[1]));
  assign w2 = PRESUM_W'($signed(i_weights[2]));
  assign w3 = PRESUM_W'($signed(i_weights[3]));
  assign w4 = PRESUM_W'($signed(i_weights[4]));

  assign o_presums[0] = w0;
  assign o_presums[1] = w0 + w1;
  assign o_presums[2] = w0 + w2;
  assign o_presums[3] = w0 + w1 + w2 + w3;
  assign o_presums[4] = w1;
  assign o_presums[5] = w0 + w4;
  assign o_presums[6] = w1 + w3;
  assign o_presums[7] = w2 + w3;
  assign o_presums[8] = w2;
  assign o_presums[9] = w1 + w4;
  assign o_presums[10] = w3;
  assign o_presums[11] = w2 + w4;
  assign o_presums[12] = w3 + w4;
  assign o_presums[13] = w4;

`ifndef SYNTHESIS
  // s3 adds four weights
  if (PRESUM_W < WEIGHT_W + 2) begin : g_bad_width
    $error("tio_kernel_presum: PRESUM_W must be at least WEIGHT_W + 2");
  end
`endif

endmodule
