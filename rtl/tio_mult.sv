// Signed multiplier with two pipeline stages.
// The multiplier operand is recoded to radix-4 Booth digits, and the partial
// products go through a carry-save tree of full adders down to two rows. The
// first stage also adds the lower half of the two rows, so only the upper
// half is carried over in carry-save form, and the second stage adds it. The
// product is formed modulo 2^P_W, so a caller that needs fewer bits than
// A_W + B_W saves the upper columns.
module tio_mult #(
    parameter int unsigned A_W = 24,
    parameter int unsigned B_W = 14,
    parameter int unsigned P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int unsigned DIGITS = (B_W + 1) / 2;
  localparam int unsigned PP_W = A_W + 1;
  localparam int unsigned ROWS = DIGITS + 1;
  localparam int unsigned LOW_W = P_W / 2;
  localparam int unsigned HIGH_W = P_W - LOW_W;

  // Rows left after each carry-save level
  function automatic int unsigned rows_after(int unsigned level);
    int unsigned rows = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned rows = ROWS;
    int unsigned levels = 0;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // Sign compensation of all partial products, one -2^A_W per digit
  function automatic logic [P_W-1:0] sign_constant();
    logic [P_W-1:0] value = '0;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      if (A_W + 2 * d < P_W) begin
        value = value - (P_W'(1) << (A_W + 2 * d));
      end
    end
    return value;
  endfunction

  localparam logic [P_W-1:0] SIGN_CONSTANT = sign_constant();

  logic [2*DIGITS:0] b_ext;
  logic [    PP_W:0] a_ext;
  logic [DIGITS-1:0] digit_one;
  logic [DIGITS-1:0] digit_two;
  logic [DIGITS-1:0] digit_neg;
  // Split per level, or the linter reports the tree as a combinational loop
  logic [   P_W-1:0] tree          [LEVELS+1][ROWS]  /* verilator split_var */;
  logic [   P_W-1:0] neg_row;
  logic [ LOW_W-1:0] low_nxt;
  logic              low_carry_nxt;
  logic [ LOW_W-1:0] low_r;
  logic              low_carry_r;
  logic [HIGH_W-1:0] high_sum_r;
  logic [HIGH_W-1:0] high_carry_r;

  // Booth recoding
  assign b_ext = {{(2 * DIGITS - B_W) {i_b[B_W-1]}}, i_b, 1'b0};
  assign a_ext = {i_a[A_W-1], i_a, 1'b0};

  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    logic low;
    logic mid;
    logic high;

    assign low = b_ext[2*d];
    assign mid = b_ext[2*d+1];
    assign high = b_ext[2*d+2];
    assign digit_one[d] = mid ^ low;
    assign digit_two[d] = (high & ~mid & ~low) | (~high & mid & low);
    assign digit_neg[d] = high;
  end

  // Partial products
  // A negative digit selects the inverted multiple, and its +1 goes into the
  // last row at the digit's own column. The top bit of each row is inverted
  // and SIGN_CONSTANT takes the rows' signs back out, so no row needs a sign
  // extension.
  for (genvar d = 0; d < DIGITS; d++) begin : g_row
    logic [PP_W-1:0] multiple;
    logic [PP_W-1:0] partial;

    for (genvar k = 0; k < PP_W; k++) begin : g_bit
      assign multiple[k] = (digit_one[d] & a_ext[k+1]) | (digit_two[d] & a_ext[k]);
    end

    assign partial = multiple ^ {PP_W{digit_neg[d]}};
    assign tree[0][d] = P_W'({~partial[PP_W-1], partial[PP_W-2:0]}) << (2 * d);
  end

  always_comb begin
    neg_row = '0;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      neg_row[2*d] = digit_neg[d];
    end
  end

  assign tree[0][DIGITS] = SIGN_CONSTANT | neg_row;

  // Carry-save tree
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;

      assign x = tree[l][3*g];
      assign y = tree[l][3*g+1];
      assign z = tree[l][3*g+2];
      assign tree[l+1][2*g] = x ^ y ^ z;
      assign tree[l+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign tree[l+1][r-GROUPS] = tree[l][r];
    end

    for (genvar r = IN_ROWS - GROUPS; r < ROWS; r++) begin : g_unused
      assign tree[l+1][r] = '0;
    end
  end

  // Stage 1, lower half added
  assign {low_carry_nxt, low_nxt} = (LOW_W + 1)'(tree[LEVELS][0][LOW_W-1:0])
      + (LOW_W + 1)'(tree[LEVELS][1][LOW_W-1:0]);

  always_ff @(posedge i_clk) begin
    low_r        <= low_nxt;
    low_carry_r  <= low_carry_nxt;
    high_sum_r   <= tree[LEVELS][0][P_W-1:LOW_W];
    high_carry_r <= tree[LEVELS][1][P_W-1:LOW_W];
  end

  // Stage 2, upper half
  always_ff @(posedge i_clk) begin
    o_p <= {high_sum_r + high_carry_r + HIGH_W'(low_carry_r), low_r};
  end

`ifndef SYNTHESIS
  if (2 * (DIGITS - 1) >= A_W) begin : g_bad_width
    $error("tio_mult: B_W too wide for A_W, the +1 row would overlap the sign constant");
  end

  if (P_W > A_W + B_W) begin : g_bad_product
    $error("tio_mult: P_W is wider than the exact product");
  end

  property p_known_product;
    @(posedge i_clk) !$isunknown(
        $past({i_a, i_b}, 2)
    ) |-> !$isunknown(
        o_p
    );
  endproperty

  a_known_product :
  assert property (p_known_product)
  else $error("tio_mult: unknown product from known operands");
`endif

endmodule
