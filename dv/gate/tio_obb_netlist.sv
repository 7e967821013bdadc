// The builder's synthesized netlist in place of tio_obb in its testbench.
// A netlist has no parameters, so the ones here go unused, and the testbench
// package is given the sizes of the synthesis instead.
module tio_obb
  import tio_obb_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = NUM_INSTR,
    parameter int unsigned BUCKETS = NUM_BUCKETS
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [ S_TDATA_W-1:0] i_s_tdata,
    input  logic                  i_s_tlast,
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [ M_TDATA_W-1:0] o_m_tdata,
    output logic                  o_m_tlast,
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  tio_obb_reduced u_netlist (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_s_tvalid(i_s_tvalid),
      .o_s_tready(o_s_tready),
      .i_s_tdata (i_s_tdata),
      .i_s_tlast (i_s_tlast),
      .o_m_tvalid(o_m_tvalid),
      .i_m_tready(i_m_tready),
      .o_m_tdata (o_m_tdata),
      .o_m_tlast (o_m_tlast),
      .i_psel    (i_psel),
      .i_penable (i_penable),
      .i_pwrite  (i_pwrite),
      .i_paddr   (i_paddr),
      .i_pwdata  (i_pwdata),
      .i_pstrb   (i_pstrb),
      .i_pprot   (i_pprot),
      .o_prdata  (o_prdata),
      .o_pready  (o_pready),
      .o_pslverr (o_pslverr),
      .o_irq     (o_irq)
  );

endmodule
