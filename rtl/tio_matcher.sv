// Interest and threshold hits of one job against every core.
// Each core selects its own kernel output d_J and compares it with its
// threshold on both signs at once, so no absolute value sits in the path. The
// job, its hit vector and any marker leave together one cycle later.
module tio_matcher
  import tio_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Configuration
  input mask_t      [NUM_CORES-1:0] i_interest,
  input jsel_t      [NUM_CORES-1:0] i_jsel,
  input threshold_t [NUM_CORES-1:0] i_threshold,

  // Job from the coalescer and the kernel
  input logic     i_hdr_valid,
  input job_hdr_t i_hdr,
  input logic     i_d_valid,
  input diffs_t   i_d,
  input logic     i_mark_valid,
  input marker_t  i_mark,

  // Matched job to the queue manager
  output logic    o_job_valid,
  output job_t    o_job,
  output cores_t  o_hit,
  output logic    o_mark_valid,
  output marker_t o_mark
);

  // One bit above the threshold's own width holds both +T and -T for any
  // unsigned 32-bit T, and the sign-extended d.
  localparam int unsigned CMP_W = DIFF_W + 1;

  typedef logic signed [CMP_W-1:0] cmp_t;

  // Hits per core
  cores_t hit;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      diff_t d_sel;
      cmp_t  d_ext;
      cmp_t  t_pos;
      cmp_t  t_neg;
      logic  interest_hit;
      logic  threshold_hit;
      d_sel = '0;
      for (int j = 0; j < NUM_OUTPUTS; j++) begin
        if (i_jsel[c] == jsel_t'(j)) begin
          d_sel = i_d[j];
        end
      end
      d_ext = cmp_t'(d_sel);
      t_pos = cmp_t'({1'b0, i_threshold[c]});
      t_neg = -t_pos;
      interest_hit = |(i_hdr.mask & i_interest[c]);
      threshold_hit = (i_threshold[c] != '0) && ((d_ext >= t_pos) || (d_ext <= t_neg));
      hit[c] = i_hdr_valid && (interest_hit || threshold_hit);
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_valid <= 1'b0;
      o_hit <= '0;
      o_mark_valid <= 1'b0;
    end else begin
      o_job_valid <= i_hdr_valid;
      o_hit <= hit;
      o_mark_valid <= i_mark_valid;
    end
  end

  // Payload, not reset
  always_ff @(posedge i_clk) begin
    o_job.hdr <= i_hdr;
    o_job.diffs <= i_d;
    o_mark <= i_mark;
  end

  // Assertions
`ifndef SYNTHESIS
  a_d_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_d_valid == i_hdr_valid);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_jsel_check
    a_jsel_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_valid |-> i_jsel[c] < jsel_t'(NUM_OUTPUTS));
  end

  a_hit_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_job_valid |-> (o_hit == '0));
`endif

endmodule
