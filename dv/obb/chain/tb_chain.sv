// The builder's event stream into the trigger, each block checked by its own model
module tb_chain;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;
  import tio_chain_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned DRAIN_CREDITS = 2048;
  localparam int unsigned PARTIAL_STROBE = 32'h10;
  localparam int unsigned HOLD_STEPS = 500;
  localparam int unsigned HOLD_MESSAGES = 4000;
  localparam longint unsigned MIN_LINK_EVENTS = 2000;
  localparam longint unsigned MIN_TRIGGER_BEATS = 100;
  localparam int unsigned MIN_BUILDER_CHECKS = 2000;
  localparam int unsigned MIN_TRIGGER_CHECKS = 100;

  logic clk;
  logic rst_n;
  logic irq;
  logic link;

  logic [tio_pkg::NUM_CORES-1:0] arb_staged;
  logic [tio_pkg::NUM_CORES-1:0] arb_credit;
  logic [tio_pkg::NUM_CORES-1:0] arb_grant;
  logic                          arb_room;

  tio_obb_tb_ctl_if   ctl (.i_clk(clk));
  tio_obb_tb_apb_if obb_apb (
    .i_clk  (clk),
    .i_rst_n(rst_n)
  );
  tio_obb_tb_msg_if   msg_axis (.i_clk(clk));
  tio_obb_tb_event_if link_axis (.i_clk(clk));
  tio_tb_apb_if obt_apb (
    .i_clk  (clk),
    .i_rst_n(rst_n)
  );
  tio_tb_axis_if      beat_axis (.i_clk(clk));

  assign rst_n = ctl.rst_n;
  assign link  = rst_n === 1'b1 && link_axis.tvalid === 1'b1 && link_axis.tready === 1'b1;

  // Clock, 390.625 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_PERIOD) clk = ~clk;
    end
  end

  tio_obb #(
    .INSTRUMENTS(TB_INSTRUMENTS),
    .BUCKETS    (TB_BUCKETS)
  ) u_obb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_s_tvalid(msg_axis.tvalid),
    .o_s_tready(msg_axis.tready),
    .i_s_tdata (msg_axis.tdata),
    .i_s_tlast (msg_axis.tlast),
    .o_m_tvalid(link_axis.tvalid),
    .i_m_tready(link_axis.tready),
    .o_m_tdata (link_axis.tdata),
    .o_m_tlast (link_axis.tlast),
    .i_psel    (obb_apb.psel),
    .i_penable (obb_apb.penable),
    .i_pwrite  (obb_apb.pwrite),
    .i_paddr   (obb_apb.paddr),
    .i_pwdata  (obb_apb.pwdata),
    .i_pstrb   (obb_apb.pstrb),
    .i_pprot   (obb_apb.pprot),
    .o_prdata  (obb_apb.prdata),
    .o_pready  (obb_apb.pready),
    .o_pslverr (obb_apb.pslverr),
    .o_irq     (irq)
  );

  tio_obt u_obt (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_s_tvalid  (link_axis.tvalid),
    .o_s_tready  (link_axis.tready),
    .i_s_tdata   (link_axis.tdata),
    .i_s_tlast   (link_axis.tlast),
    .o_m_tvalid  (beat_axis.tvalid),
    .i_m_tready  (beat_axis.tready),
    .o_m_tdata   (beat_axis.tdata),
    .o_m_tdest   (beat_axis.tdest),
    .o_m_tlast   (beat_axis.tlast),
    .i_psel      (obt_apb.psel),
    .i_penable   (obt_apb.penable),
    .i_pwrite    (obt_apb.pwrite),
    .i_paddr     (obt_apb.paddr),
    .i_pwdata    (obt_apb.pwdata),
    .i_pstrb     (obt_apb.pstrb),
    .i_pprot     (obt_apb.pprot),
    .o_pready    (obt_apb.pready),
    .o_prdata    (obt_apb.prdata),
    .o_pslverr   (obt_apb.pslverr),
    .o_arb_staged(arb_staged),
    .o_arb_credit(arb_credit),
    .o_arb_grant (arb_grant),
    .o_arb_room  (arb_room)
  );

  // Both models, each called in the order of its own contract, with the
  // values sampled at this edge. A handshake on the link is a beat for the
  // builder's model and an event for the trigger's.
  always @(posedge clk) begin
    longint unsigned cycle;
    int unsigned     apb_kind;

    cycle = cycle_count;

    // Builder
    if (rst_n !== 1'b1) begin
      tio_obb_model_reset(cycle, TB_INSTRUMENTS, TB_BUCKETS);
    end
    if (rst_n === 1'b1 && msg_axis.tvalid === 1'b1 && msg_axis.tready === 1'b1) begin
      tio_obb_model_message(cycle, msg_axis.tdata[255:224], msg_axis.tdata[223:192],
                            msg_axis.tdata[191:160], msg_axis.tdata[159:128],
                            msg_axis.tdata[127:96], msg_axis.tdata[95:64],
                            msg_axis.tdata[63:32], msg_axis.tdata[31:0],
                            32'(msg_axis.tlast));
      accept_count++;
    end
    if (rst_n === 1'b1 && obb_apb.psel === 1'b1 && obb_apb.penable === 1'b0) begin
      tio_obb_model_apb_setup(cycle, 32'(obb_apb.pwrite), 32'(obb_apb.paddr), obb_apb.pwdata);
    end
    if (rst_n === 1'b1 && obb_apb.psel === 1'b1 && obb_apb.penable === 1'b1 &&
        obb_apb.pready === 1'b1) begin
      tio_obb_model_apb(cycle, 32'(obb_apb.pwrite), 32'(obb_apb.paddr), obb_apb.pwdata,
                        obb_apb.prdata, 32'(obb_apb.pslverr));
    end
    if (link) begin
      tio_obb_model_beat(cycle, link_axis.tdata[127:96], link_axis.tdata[95:64],
                         link_axis.tdata[63:32], link_axis.tdata[31:0], 32'(link_axis.tlast));
      note_link(cycle, link_axis.tdata, link_axis.tlast);
    end
    if (rst_n === 1'b1) begin
      note_ready(link_axis.tvalid === 1'b1, link_axis.tready === 1'b1);
      tio_obb_model_irq(cycle, 32'(irq));
    end

    // Trigger
    if (rst_n !== 1'b1) begin
      tio_tb_pkg::tio_model_reset(cycle);
    end
    if (link) begin
      tio_tb_pkg::tio_model_event(cycle, link_axis.tdata[127:96], link_axis.tdata[95:64],
                                  link_axis.tdata[63:32], link_axis.tdata[31:0],
                                  32'(link_axis.tlast));
    end
    if (obt_apb.psel === 1'b1 && obt_apb.penable === 1'b0) begin
      tio_tb_pkg::tio_model_apb_setup(cycle);
    end
    if (obt_apb.psel === 1'b1 && obt_apb.penable === 1'b1 && obt_apb.pready === 1'b1) begin
      apb_kind = 32'(obt_apb.pwrite);
      if (obt_apb.pwrite && obt_apb.pstrb != 4'hF) begin
        apb_kind |= PARTIAL_STROBE;
      end
      tio_tb_pkg::tio_model_apb(cycle, apb_kind, 32'(obt_apb.paddr), obt_apb.pwdata,
                                obt_apb.prdata, 32'(obt_apb.pslverr));
    end
    if (beat_axis.tvalid === 1'b1 && beat_axis.tready === 1'b1) begin
      tio_tb_pkg::tio_model_beat(cycle, 32'(beat_axis.tdest), beat_axis.tdata[127:96],
                                 beat_axis.tdata[95:64], beat_axis.tdata[63:32],
                                 beat_axis.tdata[31:0], 32'(beat_axis.tlast));
      trigger_beats++;
    end
    if (rst_n === 1'b1) begin
      tio_tb_pkg::tio_model_arb(cycle, 32'(arb_staged), 32'(arb_credit), 32'(arb_grant),
                                32'(arb_room));
    end

    // Watchdog
    if (cycle >= CYCLE_LIMIT) begin
      tio_obb_model_final(cycle, 0);
      tio_tb_pkg::tio_model_final(cycle, 0);
      fail($sformatf("watchdog: test still running after %0d cycles", CYCLE_LIMIT));
      $fatal(1, "ERROR watchdog");
    end

    cycle_count             = cycle + 1;
    tio_tb_pkg::cycle_count = cycle + 1;
  end

  // Test: books (default), hold or errors
  initial begin
    env                    builder;
    tio_tb_pkg::apb_master trigger;
    tio_tb_pkg::beat_sink  sink;
    chain_base             test;
    chain_test             books;
    chain_error_test       errors;
    string                 name;
    string                 why;
    int unsigned           value;
    int unsigned           builder_errors;
    int unsigned           builder_checks;
    int unsigned           trigger_errors;
    int unsigned           trigger_checks;
    int unsigned           testbench_errors;
    bit                    test_ok;

    if (!$value$plusargs("TEST=%s", name)) begin
      name = "books";
    end

    // The builder's env is used for its bus master, message driver and
    // message builders only. Its event sink is never started, because the
    // trigger drives the link's TREADY.
    builder = new(ctl, obb_apb, msg_axis, link_axis);
    trigger = new(obt_apb);
    sink    = new(beat_axis);
    case (name)
      "books", "hold": begin
        books = new(builder, trigger, sink);
        if ($value$plusargs("steps=%d", value)) begin
          books.steps = value;
        end
        if (name == "hold") begin
          books.add_stream();
          books.steps         = HOLD_STEPS;
          books.quiet_every   = HOLD_STEPS;
          books.hold_steps    = '{HOLD_STEPS / 5};
          books.hold_ready    = '{85, 30};
          books.hold_messages = HOLD_MESSAGES;
          if ($value$plusargs("hold_messages=%d", value)) begin
            books.hold_messages = value;
          end
        end
        builder.msgs.gap_percent = 15;
        builder.msgs.gap_max     = 5;
        sink.ready_percent       = 85;
        test                     = books;
      end
      "errors": begin
        errors             = new(builder, trigger, sink);
        sink.ready_percent = 80;
        test               = errors;
      end
      default: begin
        $fatal(1, "ERROR no chained test named %s", name);
      end
    endcase

    ctl.rst_n <= 1'b0;
    builder.apb.start();
    trigger.start();
    fork
      builder.msgs.run();
      sink.run();
    join_none
    repeat (RESET_CYCLES) begin
      @(posedge clk);
    end
    ctl.rst_n <= 1'b1;

    test.run();

    // Drain: every core gets credit, and both models must owe nothing
    sink.ready_percent = 100;
    for (int unsigned core = 0; core < tio_pkg::NUM_CORES; core++) begin
      trigger.credit(core, DRAIN_CREDITS);
    end
    builder.settle();
    builder.cycles(4 * builder.SETTLE_CYCLES);
    while (tio_obb_model_events_owed() != 0 || tio_tb_pkg::tio_model_beats_owed() != 0) begin
      @(posedge clk);
    end
    tio_obb_model_final(cycle_count, 1);
    tio_tb_pkg::tio_model_final(cycle_count, 1);

    builder_errors   = tio_obb_model_errors();
    builder_checks   = tio_obb_model_checks();
    trigger_errors   = tio_tb_pkg::tio_model_errors();
    trigger_checks   = tio_tb_pkg::tio_model_checks();
    testbench_errors = sv_errors + tio_tb_pkg::sv_errors;
    $display("chain %s: %0d messages, %0d level events in %0d packets, %0d trigger beats, %0d cycles",
             name, accept_count, link_events, link_packets, trigger_beats, cycle_count);
    $display("chain: link held by the trigger in %0d cycles (%0.2f %% of the cycles out of reset), longest stall %0d cycles",
             link_stalls, 100.0 * real'(link_stalls) / real'(cycle_count - RESET_CYCLES),
             stall_longest);
    test.report();
    $display("chain: builder model %0d checks %0d errors, trigger model %0d checks %0d errors, %0d testbench errors",
             builder_checks, builder_errors, trigger_checks, trigger_errors, testbench_errors);
    test_ok = test.passed(why);
    if (builder_errors == 0 && trigger_errors == 0 && testbench_errors == 0 &&
        builder_checks >= MIN_BUILDER_CHECKS && trigger_checks >= MIN_TRIGGER_CHECKS &&
        link_events >= MIN_LINK_EVENTS && trigger_beats >= MIN_TRIGGER_BEATS && test_ok) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR chain %s failed: %0d builder model errors, %0d trigger model errors, %0d testbench errors, %0d of %0d builder checks, %0d of %0d trigger checks, %0d of %0d level events, %0d of %0d trigger beats%s",
               name, builder_errors, trigger_errors, testbench_errors, builder_checks,
               MIN_BUILDER_CHECKS, trigger_checks, MIN_TRIGGER_CHECKS, link_events,
               MIN_LINK_EVENTS, trigger_beats, MIN_TRIGGER_BEATS, why);
      $fatal(1, "ERROR chain test failed");
    end
  end

  // Link and port assertions
  a_link_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    link_axis.tvalid && !link_axis.tready |=>
      link_axis.tvalid && $stable(link_axis.tdata) && $stable(link_axis.tlast))
    else fail("the builder changed an event on the link before its handshake");

  a_link_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !$isunknown({link_axis.tvalid, link_axis.tready}) &&
      (link_axis.tvalid -> !$isunknown({link_axis.tdata, link_axis.tlast})))
    else fail("unknown bits on the link");

  a_message_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    msg_axis.tvalid && !msg_axis.tready |=>
      msg_axis.tvalid && $stable(msg_axis.tdata) && $stable(msg_axis.tlast))
    else fail("message stream changed before its handshake");

  a_reset_idle : assert property (@(posedge clk)
    rst_n !== 1'b1 |-> msg_axis.tready === 1'b0 && link_axis.tvalid === 1'b0 &&
      link_axis.tready === 1'b0 && beat_axis.tvalid === 1'b0 && obb_apb.pready === 1'b0 &&
      obt_apb.pready === 1'b0)
    else fail("a ready, valid or PREADY output high in reset");

  a_beat_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    beat_axis.tvalid |-> !$isunknown({beat_axis.tdata, beat_axis.tdest}))
    else fail("unknown bits on a trigger beat");

endmodule
