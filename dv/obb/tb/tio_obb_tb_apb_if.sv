// APB4 bus between the testbench master and the builder
interface tio_obb_tb_apb_if
  import tio_obb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n = 1'b1
);
  timeunit 1ps;
  timeprecision 1ps;

  `include "tio_apb_bus.svh"

endinterface
