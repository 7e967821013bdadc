// Depth kernel: scores a job's bid and ask levels with its kernel set.
// A set write forms the fourteen weight pre-sums once and stores them in the
// set table, a small register-file memory. A job reads its set's row in its
// own cycle, and the memory holds the row on its output for both passes,
// because the next job reads no earlier than two cycles later.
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

  logic                     held_valid_r;
  kset_t                    held_sel_r;
  weights_t                 held_weights_r;
  logic                     table_wen;
  kset_t                    table_wsel;
  weights_t                 table_weights;
  presums_t                 wr_presums;
  stored_t                  wr_stored;
  logic     [NUM_KSETS-1:0] written_r;
  logic                     job_written_r;
  stored_t                  table_rdata;
  stored_t                  job_stored;
  presums_t                 job_presums;
  logic                     core_valid;

  // Set writes
  // A write that meets a job's table read is held for one cycle, because
  // reading the row being written returns undefined data. The job then uses
  // the old set, and no job can come in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else begin
      held_valid_r <= i_kset_wr_valid && i_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_kset_wr_valid) begin
      held_sel_r     <= i_kset_wr_sel;
      held_weights_r <= i_kset_wr_weights;
    end
  end

  assign table_wen     = held_valid_r || (i_kset_wr_valid && !i_job_valid);
  assign table_wsel    = held_valid_r ? held_sel_r : i_kset_wr_sel;
  assign table_weights = held_valid_r ? held_weights_r : i_kset_wr_weights;

  // Pre-sums of the set being written
  tio_kernel_presum u_presum (
      .i_weights(table_weights),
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
    end else if (table_wen) begin
      written_r[table_wsel] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_written_r <= 1'b0;
    end else if (i_job_valid) begin
      job_written_r <= written_r[i_job_kset];
    end
  end

  // Flops would cost about four times the area of the macro rows here
  tio_ram_1r1w #(
      .DEPTH    (NUM_KSETS),
      .WIDTH    (STORED_W),
      .USE_MACRO(1'b1)
  ) u_table (
      .i_clk  (i_clk),
      .i_ren  (i_job_valid && i_rst_n),
      .i_raddr(i_job_kset),
      .o_rdata(table_rdata),
      .i_wen  (table_wen && i_rst_n),
      .i_waddr(table_wsel),
      .i_wdata(wr_stored)
  );

  assign job_stored = job_written_r ? table_rdata : '0;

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
        table_wen |-> unpacked == wr_presums[k])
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

  a_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kset_wr_valid |=> !i_kset_wr_valid)
  else $error("tio_kernel: set writes less than two cycles apart");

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
