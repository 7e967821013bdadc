// Reset of the builder, driven by the test
interface tio_obb_tb_ctl_if (
  input logic i_clk
);
  timeunit 1ps;
  timeprecision 1ps;

  logic rst_n;

endinterface
