// Order message stream into the builder
interface tio_obb_tb_msg_if
  import tio_obb_pkg::*;
(
  input logic i_clk
);
  timeunit 1ps;
  timeprecision 1ps;

  logic                 tvalid;
  logic                 tready;
  logic [S_TDATA_W-1:0] tdata;
  logic                 tlast;

endinterface
