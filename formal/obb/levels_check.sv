// Assertions of the level book proofs
module obb_levels_check
  import tio_obb_pkg::*;
  import tio_obb_levels_pkg::*;
(
  input logic                     clk,
  input op_t                      f_op,
  input logic                     f_post_room,
  input logic   [BOOK_WORD_W-1:0] f_book_word,
  input instr_t                   f_instr,
  input side_e                    f_side
);

  logic       active;
  logic [2:0] checks;
  logic       assumes;

  obb_levels_formal u_harness (
    .clk        (clk),
    .f_op       (f_op),
    .f_post_room(f_post_room),
    .f_book_word(f_book_word),
    .f_instr    (f_instr),
    .f_side     (f_side),
    .o_active   (active),
    .o_checks   (checks),
    .o_assumes  (assumes)
  );

  always_comb begin
    assume (assumes);
  end

  p_levels_ordered :
  assert property (@(posedge clk) !active || checks[0]);
  p_count_nonzero :
  assert property (@(posedge clk) !active || checks[1]);
  p_deep_count :
  assert property (@(posedge clk) !active || checks[2]);

endmodule
