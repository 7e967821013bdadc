// The builder's event stream into the trigger, each checked by its own model
module tb_obb_chain;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_obb_pkg::*;
  import tio_obb_tb_pkg::*;
  import tio_obb_tb_test_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned FIRST = 10;
  localparam int unsigned COUNT = 8;
  localparam int unsigned STEPS = 6000;
  localparam int unsigned CREDITS = 2048;
  localparam logic [tio_pkg::MASK_W-1:0] ALL_LEVELS = '1;

  logic clk;
  logic rst_n;
  logic irq;

  // Builder to trigger
  logic                 link_tvalid;
  logic                 link_tready;
  logic [M_TDATA_W-1:0] link_tdata;
  logic                 link_tlast;

  logic [tio_pkg::NUM_CORES-1:0] arb_staged;
  logic [tio_pkg::NUM_CORES-1:0] arb_credit;
  logic [tio_pkg::NUM_CORES-1:0] arb_grant;
  logic                          arb_room;

  tio_obb_tb_ctl_if   ctl (.i_clk(clk));
  tio_obb_tb_apb_if   obb_apb (.i_clk(clk));
  tio_obb_tb_msg_if   msg_axis (.i_clk(clk));
  tio_obb_tb_event_if unused_axis (.i_clk(clk));
  tio_tb_apb_if       obt_apb (.i_clk(clk));
  tio_tb_axis_if      beat_axis (.i_clk(clk));

  assign rst_n = ctl.rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_PERIOD) clk = ~clk;
    end
  end

  tio_obb u_obb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_s_tvalid(msg_axis.tvalid),
    .o_s_tready(msg_axis.tready),
    .i_s_tdata (msg_axis.tdata),
    .i_s_tlast (msg_axis.tlast),
    .o_m_tvalid(link_tvalid),
    .i_m_tready(link_tready),
    .o_m_tdata (link_tdata),
    .o_m_tlast (link_tlast),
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
    .i_s_tvalid  (link_tvalid),
    .o_s_tready  (link_tready),
    .i_s_tdata   (link_tdata),
    .i_s_tlast   (link_tlast),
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

  // Both models, each in the order of its own contract
  always @(posedge clk) begin
    longint unsigned cycle;
    logic            link;

    cycle = cycle_count;
    link  = rst_n === 1'b1 && link_tvalid === 1'b1 && link_tready === 1'b1;

    if (rst_n !== 1'b1) begin
      tio_obb_model_reset(cycle, TB_INSTRUMENTS, TB_BUCKETS);
      tio_tb_pkg::tio_model_reset(cycle);
    end

    // Builder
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
      tio_obb_model_beat(cycle, link_tdata[127:96], link_tdata[95:64], link_tdata[63:32],
                         link_tdata[31:0], 32'(link_tlast));
      beat_count++;
    end
    if (rst_n === 1'b1) begin
      tio_obb_model_irq(cycle, 32'(irq));
    end

    // Trigger
    if (link) begin
      tio_tb_pkg::tio_model_event(cycle, link_tdata[127:96], link_tdata[95:64], link_tdata[63:32],
                      link_tdata[31:0], 32'(link_tlast));
    end
    if (obt_apb.psel === 1'b1 && obt_apb.penable === 1'b0) begin
      tio_tb_pkg::tio_model_apb_setup(cycle);
    end
    if (obt_apb.psel === 1'b1 && obt_apb.penable === 1'b1 && obt_apb.pready === 1'b1) begin
      tio_tb_pkg::tio_model_apb(cycle, 32'(obt_apb.pwrite), 32'(obt_apb.paddr), obt_apb.pwdata,
                    obt_apb.prdata, 32'(obt_apb.pslverr));
    end
    if (beat_axis.tvalid === 1'b1 && beat_axis.tready === 1'b1) begin
      tio_tb_pkg::tio_model_beat(cycle, 32'(beat_axis.tdest), beat_axis.tdata[127:96],
                     beat_axis.tdata[95:64], beat_axis.tdata[63:32], beat_axis.tdata[31:0],
                     32'(beat_axis.tlast));
      tio_tb_pkg::event_count++;
    end
    if (rst_n === 1'b1) begin
      tio_tb_pkg::tio_model_arb(cycle, 32'(arb_staged), 32'(arb_credit), 32'(arb_grant), 32'(arb_room));
    end

    if (cycle_limit != 0 && cycle >= cycle_limit) begin
      tio_obb_model_final(cycle, 0);
      tio_tb_pkg::tio_model_final(cycle, 0);
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      $fatal(1, "ERROR watchdog");
    end

    cycle_count              = cycle + 1;
    tio_tb_pkg::cycle_count  = cycle + 1;
  end

  initial begin
    env                    builder;
    feed                   traffic;
    tio_tb_pkg::apb_master trigger;
    tio_tb_pkg::beat_sink  sink;
    int unsigned           obb_errors;
    int unsigned           obb_checks;
    int unsigned           obt_errors;
    int unsigned           obt_checks;

    cycle_limit = 1_000_000;
    builder     = new(ctl, obb_apb, msg_axis, unused_axis);
    trigger     = new(obt_apb);
    sink        = new(beat_axis);
    sink.ready_percent = 80;
    builder.start();
    trigger.start();
    fork
      sink.run();
    join_none
    repeat (RESET_CYCLES) begin
      @(posedge clk);
    end
    ctl.rst_n <= 1'b1;

    // Trigger: one kernel set, the feed's instruments on slots 0 to 7, core
    // 0 subscribed to every level of them
    trigger.kernel(0, 1, 2, 3, 4, 5);
    for (int unsigned index = 0; index < COUNT; index++) begin
      trigger.map(FIRST + index, index, 0);
      trigger.subscribe(0, index, ALL_LEVELS, 0, 0, 0);
    end
    trigger.credit(0, CREDITS);

    // Builder: a built book for each instrument, then random traffic
    traffic = new(builder, FIRST, COUNT);
    traffic.snapshot_permille = 0;
    traffic.build_all();
    traffic.error_percent = 1;
    for (int unsigned round = 0; round < STEPS / 500; round++) begin
      traffic.run(500);
      trigger.credit(0, CREDITS);
    end
    traffic.flush();
    builder.settle();

    for (int unsigned core = 0; core < tio_pkg::NUM_CORES; core++) begin
      trigger.credit(core, CREDITS);
    end
    builder.cycles(200);
    while (tio_tb_pkg::tio_model_beats_owed() != 0 || tio_obb_model_events_owed() != 0) begin
      @(posedge clk);
    end

    tio_obb_model_final(cycle_count, 1);
    tio_tb_pkg::tio_model_final(cycle_count, 1);
    obb_errors = tio_obb_model_errors();
    obb_checks = tio_obb_model_checks();
    obt_errors = tio_tb_pkg::tio_model_errors();
    obt_checks = tio_tb_pkg::tio_model_checks();
    $display("chain: %0d messages, %0d level events, %0d trigger beats, builder model %0d checks %0d errors, trigger model %0d checks %0d errors, %0d testbench errors",
             accept_count, beat_count, tio_tb_pkg::event_count, obb_checks, obb_errors,
             obt_checks, obt_errors, sv_errors + tio_tb_pkg::sv_errors);
    if (obb_errors == 0 && obt_errors == 0 && obb_checks > 0 && obt_checks > 0 &&
        sv_errors == 0 && tio_tb_pkg::sv_errors == 0 && beat_count > 1000 &&
        tio_tb_pkg::event_count > 100) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "ERROR chain test failed");
    end
  end

endmodule
