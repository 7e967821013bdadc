// Single-port macro behind the subscription memory, for the equivalence
// proofs. The macro takes wd_in only in a write (ce_in and we_in set), so
// this shell zeroes it otherwise and hands a write, a read, the address and
// the data to a black box, which the proof compares at its pins.
module fakeram_512x8 (
  input  logic       clk,
  input  logic       ce_in,
  input  logic       we_in,
  input  logic [8:0] addr_in,
  input  logic [7:0] wd_in,
  output logic [7:0] rd_out
);

  logic write;
  logic read;

  assign write = ce_in && we_in;
  assign read  = ce_in && !we_in;

  fakeram_512x8_pins u_pins (
    .clk    (clk),
    .i_write(write),
    .i_read (read),
    .i_addr (addr_in),
    // Masked with the pins rather than with write, because every net that
    // reaches a black box is a cut point of the proof and the enables'
    // logic must stay in view.
    .i_wdata(wd_in & {8{ce_in}} & {8{we_in}}),
    .o_rdata(rd_out)
  );

endmodule

(* blackbox *)
module fakeram_512x8_pins (
  input  logic       clk,
  input  logic       i_write,
  input  logic       i_read,
  input  logic [8:0] i_addr,
  input  logic [7:0] i_wdata,
  output logic [7:0] o_rdata
);
endmodule

// Needed by the parser only, since the two-port wrapper stays a black box
(* blackbox *)
module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
endmodule
