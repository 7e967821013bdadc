// AXI4-Stream link, used for both the event and the delivery port
interface tio_tb_axis_if
  import tio_pkg::*;
(
  input logic i_clk
);
  timeunit 1ps;
  timeprecision 1ps;

  logic               tvalid;
  logic               tready;
  logic [TDATA_W-1:0] tdata;
  logic               tlast;
  logic [CORE_W-1:0]  tdest;

endinterface
