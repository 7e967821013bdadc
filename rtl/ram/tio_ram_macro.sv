// One single-port macro of the kind that KIND names in tio_ram_pkg
module tio_ram_macro
  import tio_ram_pkg::*;
#(
  parameter  int unsigned KIND   = KIND_256X32,
  localparam int unsigned ADDR_W = KIND_ADDR_W[KIND],
  localparam int unsigned DATA_W = KIND_DATA_W[KIND]
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [DATA_W-1:0] i_wdata,
  output logic [DATA_W-1:0] o_rdata
);

  if (KIND == KIND_256X256) begin : g_256x256
    fakeram7_256x256 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_256X128) begin : g_256x128
    fakeram_256x128 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_256X64) begin : g_256x64
    fakeram_256x64 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_256X34) begin : g_256x34
    fakeram7_256x34 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_256X32) begin : g_256x32
    fakeram7_256x32 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_2048X39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_128X64) begin : g_128x64
    fakeram7_128x64 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_512X8) begin : g_512x8
    fakeram_512x8 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X256) begin : g_64x256
    fakeram7_64x256 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X28) begin : g_64x28
    fakeram7_64x28 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X25) begin : g_64x25
    fakeram7_64x25 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X22) begin : g_64x22
    fakeram_64x22 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X21) begin : g_64x21
    fakeram7_64x21 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_64X20) begin : g_64x20
    fakeram_64x20 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (KIND == KIND_32X46) begin : g_32x46
    fakeram_32x46 u_ram (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end

  // Assertions
  initial begin
    a_known_kind : assert (KIND < NUM_KINDS);
  end

endmodule
