// Unit testbench of the counter unit against cycle-exact reference counts

// Rows of the counter memory's simulation model
`define TB_COUNTER_ROWS dut.u_counts.g_macros.g_row[0].g_col[0].g_32x46.u_macro.u_model.mem

module tb_counters;
  timeunit 1ps; timeprecision 1ps;

  import tio_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned NUM_COUNTERS = 2 + 2 * NUM_CORES;
  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned FIRST_DROPS = 2;
  localparam int unsigned FIRST_CONFLATIONS = FIRST_DROPS + NUM_CORES;
  localparam int unsigned READ_GAP = 3;
  localparam int unsigned EVENT_GAP = 2;
  localparam int unsigned DEFAULT_CYCLES = 60000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned MEMORY_WIDTH = 46;

  // Minimum counts of each case for a pass
  localparam int unsigned MIN_READS_EACH = 100;
  localparam int unsigned MIN_READS_AT_FLUSH = 200;
  localparam int unsigned MIN_READS_CROWDED = 200;
  localparam int unsigned MIN_READS_IN_SWEEP = 10;
  localparam int unsigned MIN_RESETS = 4;
  localparam int unsigned MIN_WRAPPED_READS = 100;
  localparam int unsigned MIN_FLUSH_WRAPS = 20;

  // Stimulus modes
  typedef enum int {
    MODE_MAX,
    MODE_RANDOM,
    MODE_AT_FLUSH,
    MODE_QUIET
  } mode_e;

  typedef logic [INDEX_W-1:0] index_t;

  // DUT ports
  logic                              clk;
  logic                              rst_n;
  logic                              init;
  logic            [INIT_ADDR_W-1:0] init_addr;
  logic                              unmapped_inc;
  logic                              split_inc;
  cores_t                            drop_inc;
  cores_t                            conflation_inc;
  logic                              read;
  index_t                            read_sel;
  logic                              read_valid;
  count_t                            read_data;

  // Sweep, as the register unit runs it
  logic                              init_r;
  logic            [INIT_ADDR_W-1:0] init_addr_r;

  // Reference
  count_t                            ref_count       [NUM_COUNTERS];
  bit                                wrapped         [NUM_COUNTERS];
  bit                                expect_valid;
  count_t                            expect_data;
  int                                expect_sel;
  bit                                expect_wrapped;

  // Stimulus state
  mode_e                             mode;
  int unsigned                       phase_left;
  int unsigned                       rate            [NUM_COUNTERS];
  int unsigned                       read_rate;
  int unsigned                       since_read;
  int unsigned                       since_event     [NUM_COUNTERS];
  int unsigned                       reset_left;
  int unsigned                       seed;
  int unsigned                       cycles;
  longint unsigned                   cycle;

  // Results
  int unsigned                       errors;
  int unsigned                       reads_checked;
  int unsigned                       reads_each      [NUM_COUNTERS];
  int unsigned                       reads_at_flush;
  int unsigned                       reads_crowded;
  int unsigned                       reads_in_sweep;
  int unsigned                       reads_pointer;
  int unsigned                       resets;
  int unsigned                       backdoor_writes;
  int unsigned                       wrapped_reads;
  int unsigned                       flush_wraps;
  int unsigned                       events_seen;

  tio_counters dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_init          (init),
    .i_init_addr     (init_addr),
    .i_unmapped_inc  (unmapped_inc),
    .i_split_inc     (split_inc),
    .i_drop_inc      (drop_inc),
    .i_conflation_inc(conflation_inc),
    .i_read          (read),
    .i_read_sel      (read_sel),
    .o_read_valid    (read_valid),
    .o_read_data     (read_data)
  );

  initial begin
    clk = 1'b0;
    forever #CLK_HALF_PERIOD clk = ~clk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_ADDR_W'(INIT_ROWS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign init = init_r && rst_n;
  assign init_addr = init_addr_r;

  function automatic void error(input string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned urange(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [NUM_COUNTERS-1:0] event_vector();
    logic [NUM_COUNTERS-1:0] vector;
    vector[0] = unmapped_inc;
    vector[1] = split_inc;
    vector[FIRST_DROPS+:NUM_CORES] = drop_inc;
    vector[FIRST_CONFLATIONS+:NUM_CORES] = conflation_inc;
    return vector;
  endfunction

  function automatic void new_phase();
    mode_e modes[4] = '{MODE_MAX, MODE_RANDOM, MODE_AT_FLUSH, MODE_QUIET};
    mode = modes[urange(0, 3)];
    if (urange(0, 7) == 0) begin
      mode = MODE_QUIET;
    end
    phase_left = urange(PHASE_CYCLES / 2, PHASE_CYCLES);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      rate[i] = (mode == MODE_RANDOM) ? urange(0, 100) : 100;
    end
    read_rate = (mode == MODE_RANDOM) ? urange(5, 100) : 100;
  endfunction

  // Stimulus for the next cycle, chosen at the edge that ends this one
  function automatic void drive_next();
    logic [NUM_COUNTERS-1:0] next_events;
    bit                      next_rst_n;
    bit                      next_read;
    int                      next_sel;
    bit                      next_init_r;

    if (phase_left == 0) begin
      new_phase();
    end
    phase_left--;

    // Reset in mid-traffic, a few cycles long
    next_rst_n = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      next_rst_n = (reset_left == 0);
    end else if (rst_n && !init && mode != MODE_QUIET && urange(0, 9999) < 3) begin
      reset_left = urange(1, 4);
      next_rst_n = 1'b0;
      resets++;
    end

    // The sweep runs in the next cycle unless it ends at this edge
    next_init_r = !rst_n || (init_r && (init_addr_r != INIT_ADDR_W'(INIT_ROWS - 1)));

    // Events, none in the sweep, drops and conflations at most every other cycle
    next_events = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      bit ok;
      bit want;
      ok = (!next_rst_n || !next_init_r) && (i < FIRST_DROPS || since_event[i] >= EVENT_GAP - 1);
      case (mode)
        MODE_MAX, MODE_AT_FLUSH: want = 1'b1;
        MODE_RANDOM: want = urange(1, 100) <= rate[i];
        default: want = 1'b0;
      endcase
      next_events[i] = ok && want;
      since_event[i] = next_events[i] ? 0 : since_event[i] + 1;
    end

    // Reads at most every READ_GAP cycles, never in reset
    next_read = 1'b0;
    next_sel  = urange(0, NUM_COUNTERS - 1);
    if (next_rst_n && since_read >= READ_GAP - 1) begin
      case (mode)
        MODE_MAX: next_read = 1'b1;
        MODE_RANDOM: next_read = urange(1, 100) <= read_rate;
        MODE_AT_FLUSH: begin
          // The counter flushed in this cycle is in flight in the next one
          next_read = 1'b1;
          if (dut.flush && urange(0, 3) != 0) begin
            next_sel = int'(dut.flush_sel);
          end
        end
        default: next_read = urange(0, 19) == 0;
      endcase
    end
    since_read = next_read ? 0 : since_read + 1;

    rst_n          <= next_rst_n;
    unmapped_inc   <= next_events[0];
    split_inc      <= next_events[1];
    drop_inc       <= next_events[FIRST_DROPS+:NUM_CORES];
    conflation_inc <= next_events[FIRST_CONFLATIONS+:NUM_CORES];
    read           <= next_read;
    read_sel       <= index_t'(next_sel);
  endfunction

  // Check and reference, with the values of the cycle that this edge ends
  always @(posedge clk) begin
    logic [NUM_COUNTERS-1:0] events;

    events = event_vector();

    if (rst_n) begin
      if (expect_valid) begin
        if (read_valid !== 1'b1) begin
          error($sformatf("no answer to the read of counter %0d", expect_sel));
        end else if (read_data !== expect_data) begin
          error($sformatf(
                "counter %0d read 0x%08h, expected 0x%08h", expect_sel, read_data, expect_data));
        end else begin
          reads_checked++;
          reads_each[expect_sel]++;
          if (expect_wrapped) begin
            wrapped_reads++;
          end
        end
      end else if (read_valid !== 1'b0) begin
        error("answer without a read");
      end
    end

    if (rst_n && dut.f1_flush_r && dut.wide_sum[COUNT_W]) begin
      flush_wraps++;
    end

    expect_valid = 1'b0;
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        ref_count[i] = '0;
        wrapped[i]   = 1'b0;
      end
    end else begin
      if (read) begin
        expect_valid   = 1'b1;
        expect_sel     = int'(read_sel);
        expect_data    = ref_count[read_sel];
        expect_wrapped = wrapped[read_sel];
        if (dut.merge) begin
          reads_at_flush++;
        end
        if ($countones(events) >= NUM_COUNTERS / 2) begin
          reads_crowded++;
        end
        if (init) begin
          reads_in_sweep++;
        end
        if (read_sel == dut.next_r) begin
          reads_pointer++;
        end
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (events[i]) begin
          events_seen++;
          ref_count[i] = ref_count[i] + 1;
          if (ref_count[i] == '0) begin
            wrapped[i] = 1'b1;
          end
        end
      end
    end

    cycle++;
    drive_next();
  end

  // Backdoor load of a counter row near the top, so that the count wraps soon.
  // The row written at the end of this cycle is left alone, because that
  // write would undo the load.
  always @(negedge clk) begin
    int     row;
    count_t old_value;
    count_t new_value;

    if (rst_n && !init && mode != MODE_QUIET && urange(0, 299) == 0) begin
      row = urange(0, NUM_COUNTERS - 1);
      if (!(dut.ram_wen && int'(dut.ram_waddr) == row)) begin
        old_value = `TB_COUNTER_ROWS[row][COUNT_W-1:0];
        new_value = count_t'(32'hFFFF_FFFF - urange(0, 40));
        `TB_COUNTER_ROWS[row] = MEMORY_WIDTH'(new_value);
        ref_count[row] = ref_count[row] + (new_value - old_value);
        backdoor_writes++;
      end
    end
  end

  initial begin
    errors          = 0;
    reads_checked   = 0;
    reads_at_flush  = 0;
    reads_crowded   = 0;
    reads_in_sweep  = 0;
    reads_pointer   = 0;
    resets          = 0;
    backdoor_writes = 0;
    wrapped_reads   = 0;
    flush_wraps     = 0;
    events_seen     = 0;
    cycle           = 0;
    expect_valid    = 1'b0;
    since_read      = READ_GAP;
    reset_left      = 0;
    phase_left      = 0;
    mode            = MODE_QUIET;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      ref_count[i]   = '0;
      wrapped[i]     = 1'b0;
      reads_each[i]  = 0;
      since_event[i] = EVENT_GAP;
    end

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    void'($urandom(seed));

    rst_n          = 1'b0;
    unmapped_inc   = 1'b0;
    split_inc      = 1'b0;
    drop_inc       = '0;
    conflation_inc = '0;
    read           = 1'b0;
    read_sel       = '0;
    reset_left     = 3;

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
    if (reads_crowded < MIN_READS_CROWDED) begin
      error($sformatf(
            "%0d reads with half the counters counting, at least %0d needed",
            reads_crowded,
            MIN_READS_CROWDED
            ));
    end
    if (reads_in_sweep < MIN_READS_IN_SWEEP) begin
      error($sformatf(
            "%0d reads in the sweep, at least %0d needed", reads_in_sweep, MIN_READS_IN_SWEEP));
    end
    if (resets < MIN_RESETS) begin
      error($sformatf("%0d resets in traffic, at least %0d needed", resets, MIN_RESETS));
    end
    if (flush_wraps < MIN_FLUSH_WRAPS) begin
      error($sformatf(
            "%0d flushes past 0xFFFF_FFFF, at least %0d needed", flush_wraps, MIN_FLUSH_WRAPS));
    end
    if (wrapped_reads < MIN_WRAPPED_READS) begin
      error($sformatf(
            "%0d reads after a wrap, at least %0d needed", wrapped_reads, MIN_WRAPPED_READS));
    end

    $display("cycles %0d, events %0d, reads checked %0d", cycle, events_seen, reads_checked);
    $display("reads at a flush %0d, with half the counters counting %0d, in the sweep %0d",
             reads_at_flush, reads_crowded, reads_in_sweep);
    $display("reads of the round robin's own counter %0d", reads_pointer);
    $display("resets %0d, backdoor loads %0d, flushes past the top %0d, reads after a wrap %0d",
             resets, backdoor_writes, flush_wraps, wrapped_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule

`undef TB_COUNTER_ROWS
