// Unit testbench of the depth kernel against a direct-form model
module tb_kernel;
  timeunit 1ps; timeprecision 1ps;

  import tio_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RANDOM_JOBS = 24000;
  localparam int unsigned MIN_CHECKED = 5 * (RANDOM_JOBS + 400);
  localparam int unsigned QTY_MAX = (1 << QTY_W) - 1;
  localparam int W_MAX = (1 << (WEIGHT_W - 1)) - 1;
  localparam int W_MIN = -(1 << (WEIGHT_W - 1));
  localparam longint D_MAX = (64'sd1 <<< (DIFF_W - 1)) - 1;
  localparam longint D_MIN = -(64'sd1 <<< (DIFF_W - 1));

  typedef struct {
    longint unsigned cycle;
    diffs_t d;
    int unsigned job;
  } expect_t;

  logic            clk;
  logic            rst_n;
  logic            kset_wr_valid;
  kset_t           kset_wr_sel;
  weights_t        kset_wr_weights;
  logic            job_valid;
  kset_t           job_kset;
  side_levels_t    job_bid;
  side_levels_t    job_ask;
  logic            d_valid;
  diffs_t          d;

  // Model state
  int              model_w          [NUM_KSETS] [NUM_TAPS];
  expect_t         expected         [        $];
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     checked;
  int unsigned     jobs;
  longint unsigned last_job_cycle;
  int unsigned     sat_high;
  int unsigned     sat_low;
  int unsigned     exact_limit;
  int unsigned     three_tap_jobs;
  int unsigned     writes_in_flight;
  int unsigned     jobs_after_reset;

  tio_kernel u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_kset_wr_valid  (kset_wr_valid),
      .i_kset_wr_sel    (kset_wr_sel),
      .i_kset_wr_weights(kset_wr_weights),
      .i_job_valid      (job_valid),
      .i_job_kset       (job_kset),
      .i_job_bid        (job_bid),
      .i_job_ask        (job_ask),
      .o_d_valid        (d_valid),
      .o_d              (d)
  );

  // Clock, 390.625 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_PERIOD) clk = ~clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Direct form
  function automatic longint side_sum(side_levels_t levels, int j, int w[NUM_TAPS]);
    longint sum = 0;
    for (int i = 0; i < NUM_TAPS; i++) begin
      sum += longint'(w[i]) * longint'(levels[i+j]);
    end
    return sum;
  endfunction

  function automatic diffs_t model_diffs(side_levels_t bid, side_levels_t ask, int w[NUM_TAPS]);
    diffs_t result;
    for (int j = 0; j < NUM_OUTPUTS; j++) begin
      longint diff = side_sum(bid, j, w) - side_sum(ask, j, w);
      if (diff > D_MAX) begin
        diff = D_MAX;
      end else if (diff < D_MIN) begin
        diff = D_MIN;
      end
      result[j] = diff_t'(diff);
    end
    return result;
  endfunction

  // Output check, every cycle
  task automatic check_outputs();
    if (expected.size() > 0 && expected[0].cycle == cycle) begin
      expect_t head;
      head = expected.pop_front();
      if (d_valid !== 1'b1) begin
        $display("ERROR: job %0d result missing in cycle %0d", head.job, cycle);
        errors++;
      end else begin
        for (int j = 0; j < NUM_OUTPUTS; j++) begin
          if (d[j] !== head.d[j]) begin
            $display("ERROR: job %0d d%0d = %0d, expected %0d", head.job, j, $signed(d[j]),
                     $signed(head.d[j]));
            errors++;
          end
          checked++;
        end
      end
    end else if (d_valid !== 1'b0) begin
      $display("ERROR: unexpected or unknown o_d_valid in cycle %0d", cycle);
      errors++;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        check_outputs();
      end
    end
  end

  int unsigned     writes_driven = 0;
  longint unsigned last_write_cycle = 0;

  // Stimulus helpers, all called just after a falling edge
  task automatic idle();
    job_valid = 1'b0;
    kset_wr_valid = 1'b0;
    job_kset = 'x;
    job_bid = 'x;
    job_ask = 'x;
    kset_wr_sel = 'x;
    kset_wr_weights = 'x;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle();
  endtask

  // A write drives the port now, and the model sees it after any job of this cycle
  task automatic drive_write(int unsigned sel, int w[NUM_TAPS]);
    kset_wr_valid = 1'b1;
    kset_wr_sel   = kset_t'(sel);
    for (int i = 0; i < NUM_TAPS; i++) begin
      kset_wr_weights[i] = weight_t'(w[i]);
    end
    if (job_valid || (jobs > 0 && cycle == last_job_cycle + 1)) begin
      writes_in_flight++;
    end
  endtask

  task automatic commit_write();
    if (kset_wr_valid && rst_n) begin
      for (int i = 0; i < NUM_TAPS; i++) begin
        model_w[kset_wr_sel][i] = int'($signed(kset_wr_weights[i]));
      end
    end
  endtask

  task automatic drive_job(int sel, side_levels_t bid, side_levels_t ask);
    expect_t entry;
    diffs_t  result;
    job_valid = 1'b1;
    job_kset = kset_t'(sel);
    job_bid = bid;
    job_ask = ask;
    result = model_diffs(bid, ask, model_w[sel]);
    entry.cycle = cycle + longint'(KERNEL_LATENCY);
    entry.d = result;
    entry.job = jobs;
    expected.push_back(entry);
    jobs++;
    last_job_cycle = cycle;
    if (model_w[sel][3] == 0 && model_w[sel][4] == 0 && model_w[sel][0] != 0) begin
      three_tap_jobs++;
    end
    for (int j = 0; j < NUM_OUTPUTS; j++) begin
      if (longint'($signed(result[j])) == D_MAX) sat_high++;
      if (longint'($signed(result[j])) == D_MIN) sat_low++;
    end
  endtask

  // One cycle with an optional job and an optional write
  task automatic step(bit do_job, int job_sel, side_levels_t bid, side_levels_t ask, bit do_write,
                      int write_sel, int w[NUM_TAPS]);
    if (do_job) begin
      drive_job(job_sel, bid, ask);
    end
    // Set writes come from register writes, so never in consecutive cycles
    if (do_write && !(writes_driven > 0 && cycle == last_write_cycle + 1)) begin
      drive_write(write_sel, w);
      writes_driven++;
      last_write_cycle = cycle;
    end
    commit_write();
    next_cycle();
  endtask

  task automatic reset(int unsigned cycles);
    rst_n = 1'b0;
    expected.delete();
    for (int s = 0; s < NUM_KSETS; s++) begin
      for (int i = 0; i < NUM_TAPS; i++) begin
        model_w[s][i] = 0;
      end
    end
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic drain();
    repeat (KERNEL_LATENCY + 2) next_cycle();
    if (expected.size() != 0) begin
      $display("ERROR: %0d results still outstanding", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  function automatic int unsigned random_level();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return QTY_MAX;
      2: return $urandom_range(15);
      3: return QTY_MAX - $urandom_range(15);
      default: return $urandom_range(QTY_MAX);
    endcase
  endfunction

  function automatic int random_weight();
    case ($urandom_range(
        9
    ))
      0: return W_MIN;
      1: return W_MAX;
      2: return 0;
      3: return int'($urandom_range(8)) - 4;
      default: return int'($urandom_range(W_MAX - W_MIN)) + W_MIN;
    endcase
  endfunction

  function automatic side_levels_t random_side();
    side_levels_t levels;
    for (int n = 0; n < KERNEL_LEVELS; n++) begin
      levels[n] = qty_t'(random_level());
    end
    return levels;
  endfunction

  function automatic side_levels_t fill_side(int unsigned value);
    side_levels_t levels;
    for (int n = 0; n < KERNEL_LEVELS; n++) begin
      levels[n] = qty_t'(value);
    end
    return levels;
  endfunction

  task automatic random_weights(output int w[NUM_TAPS]);
    for (int i = 0; i < NUM_TAPS; i++) begin
      w[i] = random_weight();
    end
    if ($urandom_range(7) == 0) begin
      w[3] = 0;
      w[4] = 0;
    end
  endtask

  task automatic fill_weights(output int w[NUM_TAPS], input int value);
    for (int i = 0; i < NUM_TAPS; i++) begin
      w[i] = value;
    end
  endtask

  // Directed cases
  task automatic run_first_cycle_after_reset();
    int w[NUM_TAPS];
    fill_weights(w, W_MAX);
    reset(RESET_CYCLES);
    // Job and write in the first cycle out of reset: the job still sees zero
    step(1, 5, fill_side(QTY_MAX), fill_side(0), 1, 5, w);
    jobs_after_reset++;
    next_cycle();
    step(1, 5, fill_side(QTY_MAX), fill_side(0), 0, 0, w);
    drain();
  endtask

  task automatic run_extremes();
    int w[NUM_TAPS];
    side_levels_t full;
    side_levels_t zero;
    full = fill_side(QTY_MAX);
    zero = fill_side(0);

    // Set 0 all +2047, set 1 all -2048, set 2 three taps, set 3 mixed
    fill_weights(w, W_MAX);
    step(0, 0, zero, zero, 1, 0, w);
    next_cycle();
    fill_weights(w, W_MIN);
    step(0, 0, zero, zero, 1, 1, w);
    next_cycle();
    w = '{W_MAX, W_MIN, 1000, 0, 0};
    step(0, 0, zero, zero, 1, 2, w);
    next_cycle();
    w = '{W_MIN, W_MAX, W_MIN, W_MAX, W_MIN};
    step(0, 0, zero, zero, 1, 3, w);
    next_cycle();

    // Full book on one side, empty on the other, back to back
    for (int s = 0; s < 4; s++) begin
      step(1, s, full, zero, 0, 0, w);
      next_cycle();
      step(1, s, zero, full, 0, 0, w);
      next_cycle();
      step(1, s, full, full, 0, 0, w);
      next_cycle();
    end

    // One level at a time, to pin every tap to its level
    w = '{1, -3, 7, -15, 31};
    step(0, 0, zero, zero, 1, 4, w);
    next_cycle();
    for (int n = 0; n < KERNEL_LEVELS; n++) begin
      side_levels_t one;
      one = zero;
      one[n] = qty_t'(QTY_MAX);
      step(1, 4, one, zero, 0, 0, w);
      next_cycle();
      step(1, 4, zero, one, 0, 0, w);
      next_cycle();
    end

    // Exactly at the 32-bit limits, then one lot past them
    w = '{W_MAX, 2, 0, 0, 0};
    step(0, 0, zero, zero, 1, 6, w);
    next_cycle();
    // 2047 * x0 + 2 * x1 gives 2^31 - 1, 2^31 + 1, 2^31 and 2^31 + 2
    for (int pattern = 0; pattern < 4; pattern++) begin
      side_levels_t limit;
      limit = zero;
      limit[0] = qty_t'(pattern < 2 ? QTY_MAX : QTY_MAX - 1);
      limit[1] = qty_t'((pattern < 2 ? 525311 : 526335) + pattern % 2);
      step(1, 6, limit, zero, 0, 0, w);
      next_cycle();
      step(1, 6, zero, limit, 0, 0, w);
      next_cycle();
      exact_limit++;
    end
    drain();
  endtask

  // Writes land on the set in use while jobs run back to back
  task automatic run_writes_under_traffic(int unsigned count);
    int w[NUM_TAPS];
    for (int unsigned k = 0; k < count; k++) begin
      int sel = $urandom_range(1);
      random_weights(w);
      // Write in the job's own cycle
      step(1, sel, random_side(), random_side(), 1'($urandom_range(1)), sel, w);
      // Write between the job's bid and ask passes
      random_weights(w);
      step(0, 0, '0, '0, 1'($urandom_range(1)), sel, w);
    end
    drain();
  endtask

  task automatic run_reset_under_traffic();
    int w[NUM_TAPS];
    for (int k = 0; k < 40; k++) begin
      random_weights(w);
      step(1, $urandom_range(NUM_KSETS - 1), random_side(), random_side(), 1'($urandom_range(1)),
           $urandom_range(NUM_KSETS - 1), w);
      next_cycle();
    end
    // Jobs still in flight are lost
    reset(1);
    step(1, 3, random_side(), random_side(), 0, 0, w);
    jobs_after_reset++;
    drain();
  endtask

  task automatic run_random(int unsigned count);
    int w[NUM_TAPS];
    for (int s = 0; s < NUM_KSETS; s++) begin
      random_weights(w);
      step(0, 0, '0, '0, 1, s, w);
    end
    for (int unsigned k = 0; k < count; k++) begin
      bit do_write = ($urandom_range(15) == 0);
      random_weights(w);
      step(1, $urandom_range(NUM_KSETS - 1), random_side(), random_side(), do_write, $urandom_range(
           NUM_KSETS - 1), w);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3)) next_cycle();
      end
      do_write = ($urandom_range(15) == 0);
      random_weights(w);
      step(0, 0, '0, '0, do_write, $urandom_range(NUM_KSETS - 1), w);
    end
    drain();
  endtask

  // Sequence
  initial begin
    errors = 0;
    checked = 0;
    jobs = 0;
    cycle = 0;
    last_job_cycle = 0;
    sat_high = 0;
    sat_low = 0;
    exact_limit = 0;
    three_tap_jobs = 0;
    writes_in_flight = 0;
    jobs_after_reset = 0;
    idle();
    run_first_cycle_after_reset();
    run_extremes();
    run_writes_under_traffic(400);
    run_reset_under_traffic();
    run_random(RANDOM_JOBS);

    // Every case must have happened
    if (sat_high == 0 || sat_low == 0) begin
      $display("ERROR: saturation reached high %0d and low %0d times", sat_high, sat_low);
      errors++;
    end
    if (three_tap_jobs == 0 || writes_in_flight == 0 || jobs_after_reset < 2 ||
        exact_limit == 0) begin
      $display("ERROR: a directed case did not run");
      errors++;
    end
    if (checked < MIN_CHECKED) begin
      $display("ERROR: only %0d outputs checked, at least %0d needed", checked, MIN_CHECKED);
      errors++;
    end

    $display("jobs %0d, outputs checked %0d, saturated high %0d low %0d, three-tap jobs %0d", jobs,
             checked, sat_high, sat_low, three_tap_jobs);
    $display("set writes while a job was in flight %0d", writes_in_flight);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
