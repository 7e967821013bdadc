// Assertions of the order table proofs
module obb_orders_check
  import tio_obb_pkg::*;
(
  input logic      clk,
  input slot_t     f_slot,
  input instr_t    f_clear_instr,
  input order_id_t f_id
);

  logic       active;
  logic [4:0] checks;
  logic       assumes;

  obb_orders_formal u_harness (
    .clk          (clk),
    .f_slot       (f_slot),
    .f_clear_instr(f_clear_instr),
    .f_id         (f_id),
    .o_active     (active),
    .o_checks     (checks),
    .o_assumes    (assumes)
  );

  always_comb begin
    assume (assumes);
  end

  p_live_found :
  assert property (@(posedge clk) !active || checks[0]);
  p_dead_no_match :
  assert property (@(posedge clk) !active || checks[1]);
  p_one_live_way :
  assert property (@(posedge clk) !active || checks[2]);
  p_clear_no_revive :
  assert property (@(posedge clk) !active || checks[3]);
  h_followed_buckets :
  assert property (@(posedge clk) checks[4]);

endmodule
