// Unit testbench of the builder's counter unit against reference counts
module tb_obb_counters;
  timeunit 1ps; timeprecision 1ps;

  import tio_obb_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned READ_GAP = 2;
  localparam int unsigned DEFAULT_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 300;

  // Minimum counts of each case for a pass
  localparam int unsigned MIN_READS_EACH = 100;
  localparam int unsigned MIN_READS_AT_FLUSH = 200;
  localparam int unsigned MIN_READS_FULL_RATE = 1000;
  localparam int unsigned MIN_READS_AFTER_RESET = 4;
  localparam int unsigned MIN_RESETS = 4;

  typedef enum int {
    MODE_MAX,
    MODE_RANDOM,
    MODE_AT_FLUSH,
    MODE_QUIET
  } mode_e;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  logic                               clk;
  logic                               rst_n;
  logic            [NUM_COUNTERS-1:0] count;
  logic                               read;
  index_t                             read_sel;
  data_t                              read_data;

  // Reference
  data_t                              ref_count         [NUM_COUNTERS];
  bit                                 expect_valid;
  data_t                              expect_data;
  int                                 expect_sel;

  // Stimulus state
  mode_e                              mode;
  int unsigned                        phase_left;
  int unsigned                        rate              [NUM_COUNTERS];
  int unsigned                        read_rate;
  int unsigned                        since_read;
  int unsigned                        since_reset;
  int unsigned                        reset_left;
  int unsigned                        seed;
  int unsigned                        cycles;
  longint unsigned                    cycle;

  // Results
  int unsigned                        errors;
  int unsigned                        reads_checked;
  int unsigned                        reads_each        [NUM_COUNTERS];
  int unsigned                        reads_at_flush;
  int unsigned                        reads_full_rate;
  int unsigned                        reads_after_reset;
  int unsigned                        resets;
  longint unsigned                    events_seen;

  tio_obb_counters dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_count    (count),
    .i_read     (read),
    .i_read_sel (read_sel),
    .o_read_data(read_data)
  );

  initial begin
    clk = 1'b0;
    forever #CLK_HALF_PERIOD clk = ~clk;
  end

  function automatic void error(input string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned urange(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic void new_phase();
    mode_e modes[4] = '{MODE_MAX, MODE_RANDOM, MODE_AT_FLUSH, MODE_QUIET};
    mode = modes[urange(0, 3)];
    phase_left = PHASE_CYCLES;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      case (mode)
        MODE_MAX: rate[i] = 100;
        MODE_QUIET: rate[i] = 0;
        default: rate[i] = urange(0, 100);
      endcase
    end
    read_rate = (mode == MODE_RANDOM) ? urange(10, 100) : 100;
  endfunction

  // Reference and checks, at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        ref_count[i] = '0;
      end
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= read;
      if (read) begin
        expect_data <= ref_count[read_sel];
        expect_sel  <= int'(read_sel);
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        ref_count[i] = ref_count[i] + data_t'(count[i]);
      end
      events_seen += $countones(count);
    end
  end

  // Stimulus, and the read answer of the cycle, at the falling edge
  always @(negedge clk) begin
    if (rst_n && expect_valid) begin
      reads_checked++;
      if (read_data !== expect_data) begin
        error($sformatf(
              "counter %0d read 0x%08h, expected 0x%08h", expect_sel, read_data, expect_data));
      end
    end

    if (phase_left == 0) begin
      new_phase();
    end
    phase_left--;

    if (reset_left != 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
      since_reset = 0;
    end else if (urange(0, 9999) < 4) begin
      reset_left = urange(1, 3);
      rst_n = 1'b0;
      resets++;
    end else begin
      since_reset++;
    end

    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count[i] = urange(1, 100) <= rate[i];
    end

    read = 1'b0;
    since_read++;
    if (since_read >= READ_GAP && urange(1, 100) <= read_rate) begin
      read = 1'b1;
      read_sel = index_t'(urange(0, NUM_COUNTERS - 1));
      if (mode == MODE_AT_FLUSH && dut.f1_flush_r && urange(0, 1) == 0) begin
        read_sel = dut.f1_sel_r;
      end
    end
    if (rst_n && since_reset == 0 && since_read >= READ_GAP && urange(0, 1) == 0) begin
      read = 1'b1;
      read_sel = index_t'(urange(0, NUM_COUNTERS - 1));
    end
    if (read) begin
      since_read = 0;
      if (rst_n) begin
        reads_each[read_sel]++;
        if (dut.f1_flush_r && read_sel == dut.f1_sel_r) begin
          reads_at_flush++;
        end
        if (mode == MODE_MAX) begin
          reads_full_rate++;
        end
        if (since_reset == 0) begin
          reads_after_reset++;
        end
      end
    end
  end

  initial begin
    errors            = 0;
    reads_checked     = 0;
    reads_at_flush    = 0;
    reads_full_rate   = 0;
    reads_after_reset = 0;
    resets            = 0;
    events_seen       = 0;
    cycle             = 0;
    expect_valid      = 1'b0;
    since_read        = READ_GAP;
    since_reset       = 0;
    phase_left        = 0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      ref_count[i]  = '0;
      reads_each[i] = 0;
    end

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    void'($urandom(seed));

    rst_n      = 1'b0;
    count      = '0;
    read       = 1'b0;
    read_sel   = '0;
    reset_left = 3;

    wait (cycle >= cycles);
    @(negedge clk);

    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (reads_each[i] < MIN_READS_EACH) begin
        error($sformatf(
              "counter %0d read %0d times, at least %0d needed", i, reads_each[i], MIN_READS_EACH));
      end
    end
    if (reads_at_flush < MIN_READS_AT_FLUSH) begin
      error($sformatf(
            "%0d reads at a flush of the same counter, at least %0d needed",
            reads_at_flush,
            MIN_READS_AT_FLUSH
            ));
    end
    if (reads_full_rate < MIN_READS_FULL_RATE) begin
      error($sformatf(
            "%0d reads with every counter counting, at least %0d needed",
            reads_full_rate,
            MIN_READS_FULL_RATE
            ));
    end
    if (reads_after_reset < MIN_READS_AFTER_RESET) begin
      error($sformatf(
            "%0d reads in the first cycle after reset, at least %0d needed",
            reads_after_reset,
            MIN_READS_AFTER_RESET
            ));
    end
    if (resets < MIN_RESETS) begin
      error($sformatf("%0d resets in traffic, at least %0d needed", resets, MIN_RESETS));
    end

    $display("cycles %0d, events %0d, reads checked %0d", cycle, events_seen, reads_checked);
    $display("reads at a flush %0d, at full rate %0d, right after reset %0d, resets %0d",
             reads_at_flush, reads_full_rate, reads_after_reset, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
