// Reset of the builder's synthesized netlist from unknown register and
// memory state. With idle inputs, every control output must be known from
// the last reset cycle on, and the memory sweep must end within the window.
module tb_gate_reset_obb;
  import tio_obb_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 1200;
  localparam time CLK_HALF_PERIOD = 1280ps;

  logic                         clk;
  logic                         rst_n;
  logic                         s_tready;
  logic                         m_tvalid;
  logic        [ M_TDATA_W-1:0] m_tdata;
  logic                         m_tlast;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  int unsigned                  unknown_cycles;
  int unsigned                  ready_cycles;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_PERIOD) clk = ~clk;
    end
  end

  tio_obb_reduced u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_s_tvalid(1'b0),
      .o_s_tready(s_tready),
      .i_s_tdata ('0),
      .i_s_tlast (1'b0),
      .o_m_tvalid(m_tvalid),
      .i_m_tready(1'b1),
      .o_m_tdata (m_tdata),
      .o_m_tlast (m_tlast),
      .i_psel    (1'b0),
      .i_penable (1'b0),
      .i_pwrite  (1'b0),
      .i_paddr   ('0),
      .i_pwdata  ('0),
      .i_pstrb   ('0),
      .i_pprot   ('0),
      .o_prdata  (prdata),
      .o_pready  (pready),
      .o_pslverr (pslverr),
      .o_irq     (irq)
  );

  initial begin
    unknown_cycles = 0;
    ready_cycles = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Outputs are sampled half a cycle after each edge
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown({s_tready, m_tvalid, pready, pslverr, irq})) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          $error(
              "cycle %0d after reset: unknown control output, s_tready %b m_tvalid %b pready %b pslverr %b irq %b",
              cycle, s_tready, m_tvalid, pready, pslverr, irq);
        end
      end
      if (s_tready === 1'b1) begin
        ready_cycles++;
      end
      rst_n = 1'b1;
      @(posedge clk);
    end

    $display("gate reset: %0d of %0d cycles with an unknown control output, ready in %0d",
             unknown_cycles, CHECK_CYCLES, ready_cycles);
    if (ready_cycles == 0) begin
      $error("o_s_tready never rose, so the sweep did not end within %0d cycles", CHECK_CYCLES);
    end
    if (unknown_cycles == 0 && ready_cycles != 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
