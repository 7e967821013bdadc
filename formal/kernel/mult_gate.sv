// Proof top with the Booth multiplier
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

  tio_mult #(
      .A_W(A_W),
      .B_W(B_W),
      .P_W(P_W)
  ) u_mult (
      .i_clk(i_clk),
      .i_a  (i_a),
      .i_b  (i_b),
      .o_p  (o_p)
  );

endmodule
