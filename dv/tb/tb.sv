// Top-level testbench of the book-event trigger
module tb;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_pkg::*;
  import tio_tb_pkg::*;
  import tio_tb_test_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned PARTIAL_STROBE = 32'h10;

  logic                 clk;
  logic                 rst_n;
  logic [NUM_CORES-1:0] arb_staged;
  logic [NUM_CORES-1:0] arb_credit;
  logic [NUM_CORES-1:0] arb_grant;
  logic                 arb_room;

  tio_tb_ctl_if ctl (.i_clk(clk));
  tio_tb_apb_if apb (
    .i_clk  (clk),
    .i_rst_n(rst_n)
  );
  tio_tb_axis_if event_axis (.i_clk(clk));
  tio_tb_axis_if beat_axis (.i_clk(clk));

  assign rst_n = ctl.rst_n;

  // Clock, 390.625 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_PERIOD) clk = ~clk;
    end
  end

  tio_obt u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_s_tvalid  (event_axis.tvalid),
    .o_s_tready  (event_axis.tready),
    .i_s_tdata   (event_axis.tdata),
    .i_s_tlast   (event_axis.tlast),
    .o_m_tvalid  (beat_axis.tvalid),
    .i_m_tready  (beat_axis.tready),
    .o_m_tdata   (beat_axis.tdata),
    .o_m_tdest   (beat_axis.tdest),
    .o_m_tlast   (beat_axis.tlast),
    .i_psel      (apb.psel),
    .i_penable   (apb.penable),
    .i_pwrite    (apb.pwrite),
    .i_paddr     (apb.paddr),
    .i_pwdata    (apb.pwdata),
    .i_pstrb     (apb.pstrb),
    .i_pprot     (apb.pprot),
    .o_pready    (apb.pready),
    .o_prdata    (apb.prdata),
    .o_pslverr   (apb.pslverr),
    .o_arb_staged(arb_staged),
    .o_arb_credit(arb_credit),
    .o_arb_grant (arb_grant),
    .o_arb_room  (arb_room)
  );

  tio_tb_cover u_cover (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_s_tvalid (event_axis.tvalid),
    .i_s_tready (event_axis.tready),
    .i_s_tdata  (event_axis.tdata),
    .i_s_tlast  (event_axis.tlast),
    .i_m_tvalid (beat_axis.tvalid),
    .i_m_tready (beat_axis.tready),
    .i_m_tdata  (beat_axis.tdata),
    .i_arb_grant(arb_grant)
  );

  // Monitor and model calls, with the values sampled at this edge
  always @(posedge clk) begin
    beat_t           beat;
    int unsigned     apb_kind;
    longint unsigned cycle;

    cycle = cycle_count;

    if (rst_n !== 1'b1) begin
      tio_model_reset(cycle);
    end

    if (event_axis.tvalid === 1'b1 && event_axis.tready === 1'b1) begin
      tio_model_event(cycle, event_axis.tdata[127:96], event_axis.tdata[95:64],
                      event_axis.tdata[63:32], event_axis.tdata[31:0], 32'(event_axis.tlast));
      event_count++;
      accept_log.push_back('{cycle: cycle, seq: longint'(event_axis.tdata[EV_SEQ_LSB+:SEQ_W])});
      if (event_axis.tlast) begin
        closing_cycles.push_back(cycle);
      end
    end

    if (apb.psel === 1'b1 && apb.penable === 1'b0) begin
      tio_model_apb_setup(cycle);
    end

    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
      apb_kind = 32'(apb.pwrite);
      if (apb.pwrite && apb.pstrb != 4'hF) begin
        apb_kind |= PARTIAL_STROBE;
      end
      tio_model_apb(cycle, apb_kind, 32'(apb.paddr), apb.pwdata, apb.prdata, 32'(apb.pslverr));
      if (apb.pwrite && apb.pslverr !== 1'b1) begin
        write_log.push_back('{cycle: cycle, addr: apb.paddr, data: apb.pwdata});
      end
    end

    if (beat_axis.tvalid === 1'b1 && beat_axis.tready === 1'b1) begin
      tio_model_beat(cycle, 32'(beat_axis.tdest), beat_axis.tdata[127:96],
                     beat_axis.tdata[95:64], beat_axis.tdata[63:32], beat_axis.tdata[31:0],
                     32'(beat_axis.tlast));
      beat.cycle = cycle;
      beat.dest  = beat_axis.tdest;
      beat.data  = beat_axis.tdata;
      beats.push_back(beat);
    end

    if (rst_n === 1'b1) begin
      tio_model_arb(cycle, 32'(arb_staged), 32'(arb_credit), 32'(arb_grant), 32'(arb_room));
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (arb_grant[core] === 1'b1) begin
          grant_log.push_back('{cycle: cycle, core: core});
        end
      end
      if (!out_of_reset) begin
        release_cycle = cycle;
      end
      out_of_reset = 1'b1;
      if (watch_tready && event_axis.tvalid === 1'b1 && event_axis.tready !== 1'b1) begin
        fail("o_s_tready low where the event rate target requires it high");
      end
    end else begin
      out_of_reset = 1'b0;
    end

    // Watchdog
    if (cycle_limit != 0 && cycle >= cycle_limit) begin
      tio_model_final(cycle, 0);
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      $fatal(1, "ERROR watchdog");
    end

    cycle_count = cycle + 1;
  end

  // Test
  initial begin
    string           name;
    test_base        test;
    env              test_env;
    int unsigned     model_errors;
    int unsigned     model_checks;

    cycle_limit = 0;
    if (!$value$plusargs("TEST=%s", name)) begin
      $fatal(1, "ERROR no test named, use +TEST=<name>");
    end
    test = create_test(name);
    if (test == null) begin
      $fatal(1, "ERROR unknown test %s", name);
    end
    cycle_limit = test.limit;
    test_env    = new(ctl, apb, event_axis, beat_axis);
    test.e      = test_env;
    test_env.start();

    repeat (RESET_CYCLES) begin
      @(posedge clk);
    end
    // The body starts in the first cycle out of reset, so that its first
    // access lands there
    ctl.rst_n <= 1'b1;
    test.body();
    test_env.drain();

    tio_model_final(cycle_count, 1);
    model_errors = tio_model_errors();
    model_checks = tio_model_checks() - checks_before_traffic;
    $display("%s: %0d beats, %0d model checks since the first event, %0d model errors, %0d testbench errors, %0d cycles",
             name, beats.size(), model_checks, model_errors, sv_errors, cycle_count);
    if (model_errors == 0 && sv_errors == 0 && model_checks >= test.min_checks &&
        beats.size() >= test.min_beats) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR %s failed: %0d model errors, %0d testbench errors, %0d of %0d checks, %0d of %0d beats",
               name, model_errors, sv_errors, model_checks, test.min_checks, beats.size(),
               test.min_beats);
      $fatal(1, "ERROR test failed");
    end
  end

  // Port assertions
  a_event_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    event_axis.tvalid && !event_axis.tready |=>
      event_axis.tvalid && $stable(event_axis.tdata) && $stable(event_axis.tlast))
    else fail("event stream changed before its handshake");

  a_beat_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    beat_axis.tvalid && !beat_axis.tready |=>
      beat_axis.tvalid && $stable(beat_axis.tdata) && $stable(beat_axis.tdest))
    else fail("o_m_tvalid, o_m_tdata or o_m_tdest changed before the handshake");

  a_beat_last : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    beat_axis.tvalid |-> beat_axis.tlast === 1'b1)
    else fail("o_m_tlast low on a beat");

  a_beat_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    beat_axis.tvalid |-> !$isunknown({beat_axis.tdata, beat_axis.tdest}))
    else fail("unknown bits on a beat");

  a_reset_idle : assert property (@(posedge clk)
    rst_n !== 1'b1 |-> event_axis.tready === 1'b0 && beat_axis.tvalid === 1'b0 &&
      apb.pready === 1'b0)
    else fail("o_s_tready, o_m_tvalid or o_pready high in reset");

  a_controls_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !$isunknown({event_axis.tready, beat_axis.tvalid, apb.pready, arb_staged, arb_credit,
                 arb_grant, arb_room}))
    else fail("unknown control output");

  a_grant_onehot : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    $onehot0(arb_grant))
    else fail("o_arb_grant not one-hot");

  a_grant_request : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    arb_grant != '0 |-> arb_room && (arb_grant & arb_staged & arb_credit) == arb_grant)
    else fail("grant to a core that does not request, or without room");

  a_grant_progress : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    arb_room && (arb_staged & arb_credit) != '0 |-> arb_grant != '0)
    else fail("a core requests with room and nothing is granted");

endmodule
