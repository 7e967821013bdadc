// Assertion of the scheduler proof
module obb_sched_check
  import tio_obb_pkg::*;
(
  input logic                      clk,
  input logic                      f_s_tvalid,
  input logic      [S_TDATA_W-1:0] f_s_tdata,
  input logic                      f_s_tlast,
  input logic                      f_clear_ok,
  input logic                      f_sweep_req,
  input logic      [          1:0] f_credit,
  input logic                      f_pub_done,
  input logic                      f_book_req,
  input instr_t                    f_book_instr,
  input side_e                     f_book_side,
  input logic                      f_order_req,
  input order_id_t                 f_order_id
);

  logic active;
  logic checks;
  logic assumes;

  obb_sched_formal u_harness (
    .clk         (clk),
    .f_s_tvalid  (f_s_tvalid),
    .f_s_tdata   (f_s_tdata),
    .f_s_tlast   (f_s_tlast),
    .f_clear_ok  (f_clear_ok),
    .f_sweep_req (f_sweep_req),
    .f_credit    (f_credit),
    .f_pub_done  (f_pub_done),
    .f_book_req  (f_book_req),
    .f_book_instr(f_book_instr),
    .f_book_side (f_book_side),
    .f_order_req (f_order_req),
    .f_order_id  (f_order_id),
    .o_active    (active),
    .o_checks    (checks),
    .o_assumes   (assumes)
  );

  always_comb begin
    assume (!active || assumes);
  end

  p_maint_slot :
  assert property (@(posedge clk) !active || checks);

endmodule
