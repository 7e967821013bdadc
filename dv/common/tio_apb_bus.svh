// APB4 bus signals and protocol checks, the body of each testbench's APB
// interface. The checks pause while i_rst_n is low, and an interface whose
// i_rst_n is left open runs them in every cycle.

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

  // Master side
  a_apb_enable_select : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    penable |-> psel)
    else $error("PENABLE high without PSEL");

  a_apb_setup_first : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !psel || (penable && pready) |=> !penable)
    else $error("APB access phase without a setup phase");

  a_apb_access : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    psel && !(penable && pready) |=>
      psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) &&
      $stable(pstrb) && $stable(pprot))
    else $error("APB master changed a transfer before PREADY");

  // PSTRB is left free on reads, because the builder's testbench drives it
  // at random there to show that the block ignores it
  a_apb_request_known : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !$isunknown({psel, penable}) && (psel -> !$isunknown({pwrite, paddr, pstrb, pprot})))
    else $error("unknown APB request");

  // Slave side
  a_apb_ready_known : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    psel && penable |-> !$isunknown(pready))
    else $error("unknown PREADY in an access phase");

  a_apb_response_known : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    psel && penable && pready |-> !$isunknown({prdata, pslverr}))
    else $error("unknown PRDATA or PSLVERR");

  a_apb_error_ready : assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pslverr === 1'b1 |-> psel && penable && pready)
    else $error("PSLVERR high outside the last cycle of a transfer");
