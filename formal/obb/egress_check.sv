// Assertions of the egress proof
module obb_egress_check
  import tio_obb_pkg::*;
(
  input logic    clk,
  input logic    f_res_valid,
  input result_t f_res,
  input logic    f_m_tready
);

  logic       active;
  logic [2:0] checks;
  logic       assumes;

  obb_egress_formal u_harness (
    .clk        (clk),
    .f_res_valid(f_res_valid),
    .f_res      (f_res),
    .f_m_tready (f_m_tready),
    .o_active   (active),
    .o_checks   (checks),
    .o_assumes  (assumes)
  );

  always_comb begin
    assume (!active || assumes);
  end

  p_event_order :
  assert property (@(posedge clk) !active || checks[0]);
  p_tlast :
  assert property (@(posedge clk) !active || checks[1]);
  h_invariants :
  assert property (@(posedge clk) !active || checks[2]);

endmodule
