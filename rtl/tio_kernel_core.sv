// Arithmetic core of the depth kernel, Y = T(5x14) D(14) T(14x9) X.
// A job's bid levels go through the pre-adders in its own cycle and its ask
// levels one cycle later, so both sides share the fourteen multipliers. The
// output adders form y(bid) and hold it in the accumulator, the ask pass is
// subtracted from it a cycle later, and the difference is saturated. The
// factorization follows "VLSI-Friendly Filtering Algorithms for Deep Neural
// Networks", section 4.2, with the corrected matrices of the kernel design
// note. Widths are parameters so that the core can be proved at small sizes.
// The caller holds a job's pre-sums on i_presums for the two cycles after
// i_valid, when the bid and ask passes multiply.
module tio_kernel_core #(
    parameter int unsigned LEVEL_W  = tio_pkg::QTY_W,
    parameter int unsigned WEIGHT_W = tio_pkg::WEIGHT_W,
    parameter int unsigned PRESUM_W = tio_pkg::PRESUM_W,
    parameter int unsigned PREADD_W = tio_pkg::PREADD_W,
    parameter int unsigned DIFF_W   = tio_pkg::DIFF_W,
    // Wide enough for any bid-minus-ask difference before saturation
    parameter int unsigned SUM_W    = LEVEL_W + WEIGHT_W + 4
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_bid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_ask,
    input  logic [  tio_pkg::NUM_PRESUMS-1:0][PRESUM_W-1:0] i_presums,
    output logic                                            o_valid,
    output logic [  tio_pkg::NUM_OUTPUTS-1:0][  DIFF_W-1:0] o_d
);

  localparam int unsigned LEVELS = tio_pkg::KERNEL_LEVELS;
  localparam int unsigned PRESUMS = tio_pkg::NUM_PRESUMS;
  localparam int unsigned OUTPUTS = tio_pkg::NUM_OUTPUTS;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned BID_SUM_STAGE = 3;
  localparam int unsigned ASK_SUM_STAGE = 4;
  localparam int unsigned TERMS = 5;

  localparam logic signed [SUM_W-1:0] DIFF_MAX = SUM_W'({1'b0, {(DIFF_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] DIFF_MIN = ~DIFF_MAX;

  typedef logic signed [PREADD_W-1:0] preadd_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic    [  LATENCY:1]              valid_r;
  logic    [ LEVELS-1:0][LEVEL_W-1:0] ask_r;
  logic    [ LEVELS-1:0][LEVEL_W-1:0] pass_levels;
  preadd_t                            x           [ LEVELS];
  preadd_t                            preadd_nxt  [PRESUMS];
  preadd_t                            preadd_r    [PRESUMS];
  sum_t                               product     [PRESUMS];
  logic                               ask_sum;
  sum_t                               invert;
  sum_t                               correction;
  sum_t                               acc_base    [OUTPUTS];
  sum_t                               acc_nxt     [OUTPUTS];
  sum_t                               acc_r       [OUTPUTS];
  logic    [OUTPUTS-1:0][ DIFF_W-1:0] d_nxt;
  logic    [OUTPUTS-1:0][ DIFF_W-1:0] d_r;

  // Job timeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], i_valid};
    end
  end

  // Ask side held for the second pass
  always_ff @(posedge i_clk) begin
    ask_r <= i_ask;
  end

  // Pre-adders
  assign pass_levels = valid_r[1] ? ask_r : i_bid;

  for (genvar n = 0; n < LEVELS; n++) begin : g_level
    assign x[n] = preadd_t'(pass_levels[n]);
  end

  assign preadd_nxt[0]  = x[0] - x[1] - x[2] + x[3] - x[4];
  assign preadd_nxt[1]  = x[1] - x[3];
  assign preadd_nxt[2]  = x[2] - x[3];
  assign preadd_nxt[3]  = x[3];
  assign preadd_nxt[4]  = x[2] + x[3] - x[1] - x[4] - x[5];
  assign preadd_nxt[5]  = x[4];
  assign preadd_nxt[6]  = x[4] - x[3];
  assign preadd_nxt[7]  = x[5] - x[3];
  assign preadd_nxt[8]  = x[3] + x[4] - x[2] - x[5] - x[6];
  assign preadd_nxt[9]  = x[5];
  assign preadd_nxt[10] = x[3] - x[4] - x[5] + x[6] - x[7];
  assign preadd_nxt[11] = x[6];
  assign preadd_nxt[12] = x[7];
  assign preadd_nxt[13] = x[8] - x[4] - x[5] - x[6] - x[7];

  always_ff @(posedge i_clk) begin
    preadd_r <= preadd_nxt;
  end

  // Multipliers
  for (genvar k = 0; k < PRESUMS; k++) begin : g_mult
    tio_mult #(
        .A_W(PREADD_W),
        .B_W(PRESUM_W),
        .P_W(SUM_W)
    ) u_mult (
        .i_clk(i_clk),
        .i_a  (preadd_r[k]),
        .i_b  (i_presums[k]),
        .o_p  (product[k])
    );
  end

  // Output adders
  // The ask pass is subtracted as inverted products plus one per product,
  // which keeps each output a single multi-operand sum.
  assign ask_sum = valid_r[ASK_SUM_STAGE];
  assign invert = {SUM_W{ask_sum}};

  assign correction = ask_sum ? sum_t'(TERMS) : '0;

  for (genvar j = 0; j < OUTPUTS; j++) begin : g_base
    assign acc_base[j] = ask_sum ? acc_r[j] : '0;
  end

  assign acc_nxt[0] = acc_base[0] + correction + (product[0] ^ invert) + (product[1] ^ invert)
      + (product[2] ^ invert) + (product[3] ^ invert) + (product[5] ^ invert);
  assign acc_nxt[1] = acc_base[1] + correction + (product[1] ^ invert) + (product[3] ^ invert)
      + (product[4] ^ invert) + (product[6] ^ invert) + (product[9] ^ invert);
  assign acc_nxt[2] = acc_base[2] + correction + (product[2] ^ invert) + (product[3] ^ invert)
      + (product[7] ^ invert) + (product[8] ^ invert) + (product[11] ^ invert);
  assign acc_nxt[3] = acc_base[3] + correction + (product[3] ^ invert) + (product[6] ^ invert)
      + (product[7] ^ invert) + (product[10] ^ invert) + (product[12] ^ invert);
  assign acc_nxt[4] = acc_base[4] + correction + (product[5] ^ invert) + (product[9] ^ invert)
      + (product[11] ^ invert) + (product[12] ^ invert) + (product[13] ^ invert);

  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
  end

  // Saturation
  for (genvar j = 0; j < OUTPUTS; j++) begin : g_saturate
    always_comb begin
      if (acc_r[j] > DIFF_MAX) begin
        d_nxt[j] = DIFF_MAX[DIFF_W-1:0];
      end else if (acc_r[j] < DIFF_MIN) begin
        d_nxt[j] = DIFF_MIN[DIFF_W-1:0];
      end else begin
        d_nxt[j] = acc_r[j][DIFF_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    d_r <= d_nxt;
  end

  assign o_valid = valid_r[LATENCY];
  assign o_d = d_r;

`ifndef SYNTHESIS
  if (PREADD_W < LEVEL_W + 3) begin : g_bad_preadd
    $error("tio_kernel_core: PREADD_W must be at least LEVEL_W + 3");
  end

  if (SUM_W < LEVEL_W + WEIGHT_W + 4 || SUM_W < DIFF_W) begin : g_bad_sum
    $error("tio_kernel_core: SUM_W too narrow for the difference");
  end

  if (PRESUM_W < WEIGHT_W + 2) begin : g_bad_presum
    $error("tio_kernel_core: PRESUM_W must be at least WEIGHT_W + 2");
  end

  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("tio_kernel_core: jobs less than two cycles apart");

  a_one_pass_per_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_r[BID_SUM_STAGE] && valid_r[ASK_SUM_STAGE]))
  else $error("tio_kernel_core: bid and ask passes met in the output adders");

  a_known_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_d))
  else $error("tio_kernel_core: unknown difference on a valid output");
`endif

endmodule
