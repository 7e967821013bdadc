// Reset of the block, driven by the test
interface tio_tb_ctl_if (
  input logic i_clk
);
  timeunit 1ps;
  timeprecision 1ps;

  logic rst_n;

endinterface
