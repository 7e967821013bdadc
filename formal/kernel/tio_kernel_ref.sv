// Direct-form depth kernel for the equivalence proof, never synthesized.
// Results appear KERNEL_LATENCY cycles after the job. A result whose job had
// another job in the cycle before or after it is unknown, because the kernel
// contract does not define it.
module tio_kernel_ref #(
    parameter int unsigned LEVEL_W  = 1,
    parameter int unsigned WEIGHT_W = 1,
    parameter int unsigned DIFF_W   = 3
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_bid,
    input  logic [tio_pkg::KERNEL_LEVELS-1:0][ LEVEL_W-1:0] i_ask,
    input  logic [     tio_pkg::NUM_TAPS-1:0][WEIGHT_W-1:0] i_weights,
    output logic                                            o_valid,
    output logic [  tio_pkg::NUM_OUTPUTS-1:0][  DIFF_W-1:0] o_d
);

  localparam int unsigned TAPS = tio_pkg::NUM_TAPS;
  localparam int unsigned OUTPUTS = tio_pkg::NUM_OUTPUTS;
  localparam int unsigned LATENCY = tio_pkg::KERNEL_LATENCY;
  localparam int unsigned WIDE_W = LEVEL_W + WEIGHT_W + 8;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [OUTPUTS-1:0][DIFF_W-1:0] diffs_t;

  localparam wide_t LIMIT_HIGH = wide_t'((64'sd1 <<< (DIFF_W - 1)) - 1);
  localparam wide_t LIMIT_LOW = -wide_t'(64'sd1 <<< (DIFF_W - 1));

  logic   [  LATENCY:1] ref_valid_r;
  logic   [  LATENCY:2] ref_clean_r;
  diffs_t               ref_now;
  diffs_t [LATENCY-1:0] ref_delay_r;

  // Direct form on the job's own cycle. Each product is only as wide as its
  // operands, which keeps the proof small.
  function automatic wide_t tap(logic [WEIGHT_W-1:0] weight, logic [LEVEL_W-1:0] level);
    logic signed [WEIGHT_W+LEVEL_W:0] product;
    product = $signed(weight) * $signed({1'b0, level});
    return wide_t'(product);
  endfunction

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      wide_t bid_sum;
      wide_t ask_sum;
      wide_t diff;
      bid_sum = '0;
      ask_sum = '0;
      for (int i = 0; i < TAPS; i++) begin
        bid_sum += tap(i_weights[i], i_bid[i+j]);
        ask_sum += tap(i_weights[i], i_ask[i+j]);
      end
      diff = bid_sum - ask_sum;
      if (diff > LIMIT_HIGH) begin
        diff = LIMIT_HIGH;
      end else if (diff < LIMIT_LOW) begin
        diff = LIMIT_LOW;
      end
      ref_now[j] = diff[DIFF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    ref_delay_r[0] <= ref_now;
    for (int s = 1; s < LATENCY; s++) begin
      ref_delay_r[s] <= ref_delay_r[s-1];
    end
  end

  // A job is clean when no job came in the cycle before or after it. The
  // flag travels apart from o_valid, because the proof cuts the design at
  // every output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= '0;
      ref_clean_r <= '0;
    end else begin
      ref_valid_r <= {ref_valid_r[LATENCY-1:1], i_valid};
      ref_clean_r <= {ref_clean_r[LATENCY-1:2], ref_valid_r[1] && !ref_valid_r[2] && !i_valid};
    end
  end

  assign o_valid = ref_valid_r[LATENCY];
  assign o_d = ref_clean_r[LATENCY] ? ref_delay_r[LATENCY-1] : 'x;

endmodule
