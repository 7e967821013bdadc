// Depth kernel: scores a job's bid and ask levels with its kernel set.
// A set write forms the fourteen weight pre-sums once and stores them in the
// set table. A job reads its set's pre-sums in its own cycle, and the core
// holds them for both passes, so a write never splits a job.
module tio_kernel
  import tio_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Kernel set writes
    input logic     i_kset_wr_valid,
    input kset_t    i_kset_wr_sel,
    input weights_t i_kset_wr_weights,

    // Jobs
    input logic         i_job_valid,
    input kset_t        i_job_kset,
    input side_levels_t i_job_bid,
    input side_levels_t i_job_ask,

    // Differences
    output logic   o_d_valid,
    output diffs_t o_d
);

  // A pre-sum of n weights needs WEIGHT_W + log2(n) bits, so the table keeps
  // only those and sign-extends on the way out.
  function automatic int unsigned stored_width(int unsigned k);
    case (k)
      0, 4, 8, 10, 13: return WEIGHT_W;
      3: return WEIGHT_W + 2;
      default: return WEIGHT_W + 1;
    endcase
  endfunction

  function automatic int unsigned stored_offset(int unsigned k);
    int unsigned offset = 0;
    for (int unsigned i = 0; i < k; i++) begin
      offset += stored_width(i);
    end
    return offset;
  endfunction

  localparam int unsigned STORED_W = stored_offset(NUM_PRESUMS);

  typedef logic [NUM_PRESUMS-1:0][PRESUM_W-1:0] presums_t;
  typedef logic [STORED_W-1:0] stored_t;

  presums_t                 wr_presums;
  stored_t                  wr_stored;
  stored_t                  table_r     [NUM_KSETS];
  logic     [NUM_KSETS-1:0] written_r;
  stored_t                  job_stored;
  presums_t                 job_presums;
  logic                     core_valid;

  // Pre-sums of the set being written
  tio_kernel_presum u_presum (
      .i_weights(i_kset_wr_weights),
      .o_presums(wr_presums)
  );

  for (genvar k = 0; k < NUM_PRESUMS; k++) begin : g_pack
    localparam int unsigned OFFSET = stored_offset(k);
    localparam int unsigned WIDTH = stored_width(k);

    assign wr_stored[OFFSET+:WIDTH] = wr_presums[k][WIDTH-1:0];
    assign job_presums[k] = PRESUM_W'($signed(job_stored[OFFSET+:WIDTH]));
  end

  // Set table
  // Only the written flags are reset. A set that was never written reads as
  // zero pre-sums, which is what a reset table of zero weights would hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_kset_wr_valid) begin
      written_r[i_kset_wr_sel] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_kset_wr_valid) begin
      table_r[i_kset_wr_sel] <= wr_stored;
    end
  end

  assign job_stored = written_r[i_job_kset] ? table_r[i_job_kset] : '0;

  // Factorized kernel
  tio_kernel_core u_core (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_job_valid),
      .i_bid    (i_job_bid),
      .i_ask    (i_job_ask),
      .i_presums(job_presums),
      .o_valid  (core_valid),
      .o_d      (o_d)
  );

  assign o_d_valid = core_valid;

`ifndef SYNTHESIS
  if (KERNEL_LATENCY != 6) begin : g_bad_latency
    $error("tio_kernel: the core has six stages, KERNEL_LATENCY differs");
  end

  for (genvar k = 0; k < NUM_PRESUMS; k++) begin : g_fits
    logic [PRESUM_W-1:0] unpacked;

    assign unpacked = PRESUM_W'($signed(wr_stored[stored_offset(k)+:stored_width(k)]));

    a_presum_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_kset_wr_valid |-> unpacked == wr_presums[k])
    else $error("tio_kernel: pre-sum %0d does not fit its table field", k);
  end

  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid)
  else $error("tio_kernel: jobs less than two cycles apart");

  a_known_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !$isunknown(
      {i_job_kset, i_job_bid, i_job_ask}
  ))
  else $error("tio_kernel: unknown job fields");

  a_known_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kset_wr_valid |-> !$isunknown(
      {i_kset_wr_sel, i_kset_wr_weights}
  ))
  else $error("tio_kernel: unknown set write fields");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> ##KERNEL_LATENCY o_d_valid)
  else $error("tio_kernel: job result missing after KERNEL_LATENCY cycles");

  a_no_extra_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_d_valid |-> $past(
      i_job_valid, KERNEL_LATENCY
  ))
  else $error("tio_kernel: result without a job");
`endif

endmodule
