// Cover points seen at the builder's ports
module tio_obb_tb_cover
  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_s_tvalid,
  input logic                 i_s_tready,
  input logic [S_TDATA_W-1:0] i_s_tdata,
  input logic                 i_s_tlast,
  input logic                 i_m_tvalid,
  input logic                 i_m_tready,
  input logic [M_TDATA_W-1:0] i_m_tdata,
  input logic                 i_m_tlast,
  input logic                 i_irq
);
  timeunit 1ps;
  timeprecision 1ps;

  logic                accept;
  logic                beat;
  logic [OPCODE_W-1:0] opcode;
  logic [1:0]          event_opcode;
  logic [LEVEL_W-1:0]  event_level;
  logic                bad;

  assign accept       = i_rst_n === 1'b1 && i_s_tvalid === 1'b1 && i_s_tready === 1'b1;
  assign beat         = i_rst_n === 1'b1 && i_m_tvalid === 1'b1 && i_m_tready === 1'b1;
  assign opcode       = i_s_tdata[MSG_OPCODE_LSB+:OPCODE_W];
  assign event_opcode = i_m_tdata[EV_OPCODE_LSB+:2];
  assign event_level  = i_m_tdata[EV_LEVEL_LSB+:LEVEL_W];
  assign bad          = malformed(i_s_tdata);

  // Messages
  c_op_add : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_ADD);
  c_op_modify : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_MODIFY);
  c_op_reduce : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_REDUCE);
  c_op_delete : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_DELETE);
  c_op_clear : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_CLEAR);
  c_op_publish : cover property (@(posedge i_clk) accept && !bad && opcode == MSG_PUBLISH);
  c_op_clear_all : cover property (@(posedge i_clk) accept && opcode == MSG_CLEAR_ALL);
  c_malformed_last : cover property (@(posedge i_clk) accept && bad && i_s_tlast);
  c_malformed_open : cover property (@(posedge i_clk) accept && bad && !i_s_tlast);
  c_back_to_back : cover property (@(posedge i_clk) accept ##1 accept);
  c_input_held : cover property (@(posedge i_clk)
    i_rst_n && i_s_tvalid && !i_s_tready [*64]);

  // Events
  c_event_update : cover property (@(posedge i_clk) beat && event_opcode == EV_UPDATE);
  c_event_insert : cover property (@(posedge i_clk) beat && event_opcode == EV_INSERT);
  c_event_delete : cover property (@(posedge i_clk) beat && event_opcode == EV_DELETE);
  c_event_resync : cover property (@(posedge i_clk) beat && event_opcode == EV_RESYNC);
  c_level_15 : cover property (@(posedge i_clk) beat && event_opcode != EV_RESYNC && event_level == 4'd15);
  c_open_event : cover property (@(posedge i_clk) beat && !i_m_tlast);
  c_output_stalled : cover property (@(posedge i_clk)
    i_rst_n && i_m_tvalid && !i_m_tready [*256]);
  c_irq : cover property (@(posedge i_clk) i_rst_n && $rose(i_irq));

endmodule
