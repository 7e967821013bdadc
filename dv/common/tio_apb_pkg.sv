// APB4 master shared by the testbenches
package tio_apb_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  // BUS is the virtual interface of the testbench's APB bus. Each testbench
  // extends the class with its error report and its register sequences.
  virtual class tio_apb_master #(
    type BUS = int,
    int unsigned ADDR_W = 16,
    int unsigned DATA_W = 32
  );
    BUS          vif;
    bit          busy;
    bit          abort;
    int unsigned wait_states;

    function new(input BUS vif);
      this.vif = vif;
    endfunction

    pure virtual function void error(input string message);

    // APB4 keeps PSTRB low on reads
    virtual function logic [3:0] strobe(
      input bit         write,
      input logic [3:0] strb
    );
      return write ? strb : 4'h0;
    endfunction

    task automatic start();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // Every call starts just after a rising edge. The lock keeps two threads
    // of one test from overlapping their transfers. Setting abort, as a reset
    // does, ends a transfer that waits for PREADY, and done then comes back
    // clear.
    task automatic access(
      input  bit                write,
      input  logic [ADDR_W-1:0] addr,
      input  logic [DATA_W-1:0] wdata,
      input  logic [3:0]        strb,
      output logic [DATA_W-1:0] rdata,
      output logic              slverr,
      output bit                done
    );
      while (busy) begin
        @(posedge vif.i_clk);
      end
      busy = 1'b1;

      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : $urandom;
      vif.pstrb   <= strobe(write, strb);
      vif.pprot   <= 3'($urandom);
      @(posedge vif.i_clk);

      vif.penable <= 1'b1;
      wait_states = 0;
      @(posedge vif.i_clk);
      while (vif.pready !== 1'b1 && !abort) begin
        wait_states++;
        @(posedge vif.i_clk);
      end
      done   = vif.pready === 1'b1 && !abort;
      rdata  = vif.prdata;
      slverr = vif.pslverr;

      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      busy = 1'b0;
    endtask

    task automatic read(
      input  logic [ADDR_W-1:0] addr,
      output logic [DATA_W-1:0] data,
      output logic              slverr
    );
      bit done;

      access(1'b0, addr, '0, 4'h0, data, slverr, done);
    endtask

    task automatic write(
      input  logic [ADDR_W-1:0] addr,
      input  logic [DATA_W-1:0] data,
      output logic              slverr,
      input  logic [3:0]        strb = 4'hF
    );
      logic [DATA_W-1:0] rdata;
      bit                done;

      access(1'b1, addr, data, strb, rdata, slverr, done);
    endtask

    task automatic read_ok(
      input  logic [ADDR_W-1:0] addr,
      output logic [DATA_W-1:0] data
    );
      logic slverr;

      read(addr, data, slverr);
      if (slverr !== 1'b0) begin
        error($sformatf("read of 0x%04h got PSLVERR=%b", addr, slverr));
      end
    endtask

    task automatic write_ok(
      input logic [ADDR_W-1:0] addr,
      input logic [DATA_W-1:0] data
    );
      logic slverr;

      write(addr, data, slverr);
      if (slverr !== 1'b0) begin
        error($sformatf("write of 0x%08h to 0x%04h got PSLVERR=%b", data, addr, slverr));
      end
    endtask
  endclass

endpackage
