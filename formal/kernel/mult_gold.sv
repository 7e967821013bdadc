// Proof top with a behavioural two-stage multiplier
module tio_mult_proof #(
    parameter int unsigned A_W = 8,
    parameter int unsigned B_W = 6,
    parameter int unsigned P_W = 12
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  logic signed [A_W+B_W-1:0] ref_product;
  logic signed [    P_W-1:0] ref_stage_r;

  assign ref_product = i_a * i_b;

  always_ff @(posedge i_clk) begin
    ref_stage_r <= ref_product[P_W-1:0];
    o_p         <= ref_stage_r;
  end

endmodule
