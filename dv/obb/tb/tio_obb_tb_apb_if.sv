// APB4 bus between the testbench master and the builder
interface tio_obb_tb_apb_if
  import tio_obb_pkg::*;
(
  input logic i_clk
);
  timeunit 1ps;
  timeprecision 1ps;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

endinterface
