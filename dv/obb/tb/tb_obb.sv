// Top-level testbench of the order-book builder
module tb_obb;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;
  import tio_obb_tb_test_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned READY_AFTER_SWEEP = 16;
  localparam int unsigned APB_MAX_CYCLES = 4;

  logic clk;
  logic rst_n;
  logic irq;
  logic window_access;

  tio_obb_tb_ctl_if ctl (.i_clk(clk));
  tio_obb_tb_apb_if apb (
    .i_clk  (clk),
    .i_rst_n(rst_n)
  );
  tio_obb_tb_msg_if msg_axis (.i_clk(clk));
  tio_obb_tb_event_if event_axis (.i_clk(clk));

  assign rst_n = ctl.rst_n;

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
  ) u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_s_tvalid(msg_axis.tvalid),
    .o_s_tready(msg_axis.tready),
    .i_s_tdata (msg_axis.tdata),
    .i_s_tlast (msg_axis.tlast),
    .o_m_tvalid(event_axis.tvalid),
    .i_m_tready(event_axis.tready),
    .o_m_tdata (event_axis.tdata),
    .o_m_tlast (event_axis.tlast),
    .i_psel    (apb.psel),
    .i_penable (apb.penable),
    .i_pwrite  (apb.pwrite),
    .i_paddr   (apb.paddr),
    .i_pwdata  (apb.pwdata),
    .i_pstrb   (apb.pstrb),
    .i_pprot   (apb.pprot),
    .o_prdata  (apb.prdata),
    .o_pready  (apb.pready),
    .o_pslverr (apb.pslverr),
    .o_irq     (irq)
  );

  tio_obb_tb_cover u_cover (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_s_tvalid(msg_axis.tvalid),
    .i_s_tready(msg_axis.tready),
    .i_s_tdata (msg_axis.tdata),
    .i_s_tlast (msg_axis.tlast),
    .i_m_tvalid(event_axis.tvalid),
    .i_m_tready(event_axis.tready),
    .i_m_tdata (event_axis.tdata),
    .i_m_tlast (event_axis.tlast),
    .i_irq     (irq)
  );

  // Window writes may wait beyond the usual access time
  assign window_access = apb.pwrite && (apb.paddr == REG_BOOK_SEL || apb.paddr == REG_ORDER_ID_HI);

  // Monitor and model calls, in the order of the model's contract, with the
  // values sampled at this edge
  always @(posedge clk) begin
    beat_t           beat;
    accept_t         item;
    longint unsigned cycle;

    cycle = cycle_count;

    if (rst_n !== 1'b1) begin
      tio_obb_model_reset(cycle, TB_INSTRUMENTS, TB_BUCKETS);
    end

    if (rst_n === 1'b1 && msg_axis.tvalid === 1'b1 && msg_axis.tready === 1'b1) begin
      tio_obb_model_message(cycle, msg_axis.tdata[255:224], msg_axis.tdata[223:192],
                            msg_axis.tdata[191:160], msg_axis.tdata[159:128],
                            msg_axis.tdata[127:96], msg_axis.tdata[95:64],
                            msg_axis.tdata[63:32], msg_axis.tdata[31:0],
                            32'(msg_axis.tlast));
      if (accept_count == 0) begin
        first_accept_cycle = cycle;
      end
      accept_count++;
      slot_count += slot_cost(msg_axis.tdata, msg_axis.tlast);
      last_accept_cycle = cycle;
      if (keep_log) begin
        item.cycle = cycle;
        item.data  = msg_axis.tdata;
        item.last  = msg_axis.tlast;
        accepted.push_back(item);
      end
    end

    if (rst_n === 1'b1 && apb.psel === 1'b1 && apb.penable === 1'b0) begin
      tio_obb_model_apb_setup(cycle, 32'(apb.pwrite), 32'(apb.paddr), apb.pwdata);
      apb_setup_cycle = cycle;
    end

    if (rst_n === 1'b1 && apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
      tio_obb_model_apb(cycle, 32'(apb.pwrite), 32'(apb.paddr), apb.pwdata, apb.prdata,
                        32'(apb.pslverr));
      apb_done_cycle = cycle;
      if (!window_access && cycle - apb_setup_cycle + 1 > APB_MAX_CYCLES) begin
        fail($sformatf("access to 0x%04h took %0d cycles", apb.paddr, cycle - apb_setup_cycle + 1));
      end
    end

    if (rst_n === 1'b1 && event_axis.tvalid === 1'b1 && event_axis.tready === 1'b1) begin
      tio_obb_model_beat(cycle, event_axis.tdata[127:96], event_axis.tdata[95:64],
                         event_axis.tdata[63:32], event_axis.tdata[31:0],
                         32'(event_axis.tlast));
      beat_count++;
      if (keep_log) begin
        beat.cycle = cycle;
        beat.data  = event_axis.tdata;
        beat.last  = event_axis.tlast;
        beats.push_back(beat);
      end
    end

    if (rst_n === 1'b1) begin
      tio_obb_model_irq(cycle, 32'(irq));
      if (irq === 1'b1) begin
        irq_cycles++;
      end
    end

    // Input hold and the rise of o_s_tready after each reset
    if (rst_n === 1'b1) begin
      if (!out_of_reset) begin
        release_cycle = cycle;
        ready_seen    = 1'b0;
      end
      out_of_reset = 1'b1;
      if (msg_axis.tready === 1'b1 && !ready_seen) begin
        ready_seen        = 1'b1;
        first_ready_cycle = cycle;
        if (cycle - release_cycle < SWEEP_CYCLES) begin
          fail($sformatf("o_s_tready high %0d cycles after reset, within the memory sweep",
                         cycle - release_cycle));
        end
      end
      if (!ready_seen && cycle - release_cycle >= SWEEP_CYCLES + READY_AFTER_SWEEP) begin
        fail($sformatf("o_s_tready still low %0d cycles after reset", cycle - release_cycle));
        ready_seen = 1'b1;
      end
      if (msg_axis.tvalid === 1'b1 && msg_axis.tready !== 1'b1) begin
        input_hold++;
        input_hold_max = input_hold > input_hold_max ? input_hold : input_hold_max;
      end else begin
        input_hold = 0;
      end
      if (msg_axis.tready !== 1'b1) begin
        ready_low++;
        ready_low_max = ready_low > ready_low_max ? ready_low : ready_low_max;
      end else begin
        ready_low = 0;
      end
    end else begin
      out_of_reset = 1'b0;
      input_hold   = 0;
      ready_low    = 0;
    end

    // Watchdog
    if (cycle_limit != 0 && cycle >= cycle_limit) begin
      tio_obb_model_final(cycle, 0);
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      $fatal(1, "ERROR watchdog");
    end

    cycle_count = cycle + 1;
  end

  // Test
  initial begin
    string       name;
    test_base    test;
    env          test_env;
    int unsigned model_errors;
    int unsigned model_checks;

    cycle_limit = 0;
    if (!$value$plusargs("TEST=%s", name)) begin
      $fatal(1, "ERROR no test named, use +TEST=<name>");
    end
    test = create_test(name);
    if (test == null) begin
      $fatal(1, "ERROR unknown test %s", name);
    end
    cycle_limit = test.limit;
    test_env    = new(ctl, apb, msg_axis, event_axis);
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

    tio_obb_model_final(cycle_count, 1);
    model_errors = tio_obb_model_errors();
    model_checks = tio_obb_model_checks();
    $display("%s: %0d messages, %0d events, %0d model checks, %0d model errors, %0d testbench errors, %0d cycles",
             name, accept_count, beat_count, model_checks, model_errors, sv_errors, cycle_count);
    if (model_errors == 0 && sv_errors == 0 && model_checks > 0 && model_checks >= test.min_checks &&
        beat_count >= test.min_events) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR %s failed: %0d model errors, %0d testbench errors, %0d of %0d checks, %0d of %0d events",
               name, model_errors, sv_errors, model_checks, test.min_checks, beat_count,
               test.min_events);
      $fatal(1, "ERROR test failed");
    end
  end

  // Port assertions
  a_message_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    msg_axis.tvalid && !msg_axis.tready |=>
      msg_axis.tvalid && $stable(msg_axis.tdata) && $stable(msg_axis.tlast))
    else fail("message stream changed before its handshake");

  a_event_hold : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    event_axis.tvalid && !event_axis.tready |=>
      event_axis.tvalid && $stable(event_axis.tdata) && $stable(event_axis.tlast))
    else fail("o_m_tvalid, o_m_tdata or o_m_tlast changed before the handshake");

  a_event_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    event_axis.tvalid |-> !$isunknown({event_axis.tdata, event_axis.tlast}))
    else fail("unknown bits on an event");

  a_event_spare_zero : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    event_axis.tvalid |-> event_axis.tdata[3] == 1'b0 && event_axis.tdata[31:28] == '0 &&
      event_axis.tdata[63:44] == '0 && event_axis.tdata[127:112] == '0)
    else fail("an unlisted event bit is set");

  a_reset_idle : assert property (@(posedge clk)
    rst_n !== 1'b1 |-> msg_axis.tready === 1'b0 && event_axis.tvalid === 1'b0 &&
      apb.pready === 1'b0)
    else fail("o_s_tready, o_m_tvalid or o_pready high in reset");

  a_controls_known : assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !$isunknown({msg_axis.tready, event_axis.tvalid, apb.pready, irq}))
    else fail("unknown control output");

endmodule
