// Proof harness of the queue manager at reduced size
module qm_formal
  import tio_pkg::*;
#(
  parameter int unsigned CORES = 2,
  parameter int unsigned SLOTS = 4,
  parameter int unsigned RING = 4,
  // Markers ask for a gap after this many cycles, shorter than in the block
  // so that the whole wait fits the proof depth
  parameter int unsigned GAP_WAIT = 2
) (
  input logic clk,

  input logic             f_job_valid,
  input logic [      1:0] f_job_slot,
  input logic [      3:0] f_job_mask,
  input logic [CORES-1:0] f_hit,
  input logic             f_mark_valid,
  input logic             f_enter_valid,
  input logic [      1:0] f_enter_slot,
  input logic             f_leave_valid,
  input logic [      1:0] f_leave_slot,
  input logic             f_sub_req,
  input logic             f_sub_write,
  input logic [      1:0] f_sub_slot,
  input logic [CORES-1:0] f_sub_wdata,
  input logic             f_grant_valid,
  input logic             f_grant_core
);

  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned START = SLOTS + 1;
  localparam int unsigned SEQ_BITS = 8;
`ifdef QM_GRANT_ALL
  localparam bit GRANT_ALL = 1'b1;
`else
  localparam bit GRANT_ALL = 1'b0;
`endif

  // Reset, then the sweep, then traffic
  logic [3:0] cycle_r = '0;
  logic       rst_n;
  logic       init;
  logic       run;

  assign rst_n = cycle_r != 0;
  assign init  = (cycle_r >= 1) && (cycle_r <= SLOTS);
  assign run   = cycle_r >= START;

  always_ff @(posedge clk) begin
    if (cycle_r != 4'hf) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // Jobs two cycles apart, on a slot of the harness, and none in the cycles
  // of a gap that the design asked for. Each job's instrument is its slot and
  // its seq counts up without wrapping.
  localparam int unsigned GAP_END = MARK_GAP_DELAY + MARK_GAP_CYCLES;

  logic                job_valid;
  logic                job_prev_r = 1'b0;
  logic [SEQ_BITS-1:0] seq_r = 8'd1;
  logic                mark_gap;
  logic [ GAP_END-2:0] gap_hist_r = '0;
  logic                in_gap;

  assign in_gap = |gap_hist_r[GAP_END-2:MARK_GAP_DELAY-1];
  assign job_valid = run && f_job_valid && !job_prev_r && (int'(f_job_slot) < SLOTS)
      && (seq_r != '1) && !in_gap;

  always_ff @(posedge clk) begin
    gap_hist_r <= {gap_hist_r[GAP_END-3:0], mark_gap && rst_n};
  end

  always_ff @(posedge clk) begin
    job_prev_r <= job_valid;
    if (job_valid) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  // Markers with enter and leave on different slots, each taking one of two
  // credits, which come back with o_mark_free
  logic       mark_valid;
  logic       mark_prev_r = 1'b0;
  logic [1:0] credits_r = 2'd2;
  logic       mark_free;

  assign mark_valid = run && f_mark_valid && (credits_r != 0) && (f_enter_valid || f_leave_valid)
      && !(f_enter_valid && f_leave_valid && f_enter_slot == f_leave_slot)
      && (int'(f_enter_slot) < SLOTS) && (int'(f_leave_slot) < SLOTS);

  always_ff @(posedge clk) begin
    mark_prev_r <= mark_valid;
    if (rst_n) begin
      credits_r <= credits_r - 2'(mark_valid) + 2'(mark_free);
    end
  end

  // Grants to staged cores only. With GRANT_ALL a core is granted in every
  // cycle it is staged, in turns when both are.
  logic             grant_valid;
  logic             grant_core;
  logic             grant_last_r = 1'b0;
  logic [CORES-1:0] staged;

  always_comb begin
    if (GRANT_ALL) begin
      grant_valid = run && (|staged);
      grant_core  = staged[!grant_last_r] ? !grant_last_r : grant_last_r;
    end else begin
      grant_valid = run && f_grant_valid && staged[f_grant_core];
      grant_core  = f_grant_core;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      grant_last_r <= grant_core;
    end
  end

  // Subscription requests are held until their acknowledge
  logic             sub_busy_r = 1'b0;
  logic             sub_write_r;
  logic [      1:0] sub_slot_r;
  logic [CORES-1:0] sub_wdata_r;
  logic             sub_ack;
  logic [CORES-1:0] sub_rdata;

  always_ff @(posedge clk) begin
    if (!sub_busy_r && f_sub_req && run && int'(f_sub_slot) < SLOTS) begin
      sub_busy_r  <= 1'b1;
      sub_write_r <= f_sub_write;
      sub_slot_r  <= f_sub_slot;
      sub_wdata_r <= f_sub_wdata;
    end else if (sub_ack) begin
      sub_busy_r <= 1'b0;
    end
  end

  // Design
  job_t                job;
  marker_t             mark;
  jsel_t   [CORES-1:0] jsel;
  logic                rec_valid;
  record_t             rec;
  logic    [CORES-1:0] drop_inc;
  logic    [CORES-1:0] conflation_inc;

  always_comb begin
    job = '0;
    job.hdr.slot = slot_t'(f_job_slot);
    job.hdr.instr = instr_t'(f_job_slot);
    job.hdr.seq = seq_t'(seq_r);
    job.hdr.mask = mask_t'(f_job_mask);
    mark = '0;
    mark.enter_valid = f_enter_valid;
    mark.enter_slot = slot_t'(f_enter_slot);
    mark.leave_valid = f_leave_valid;
    mark.leave_slot = slot_t'(f_leave_slot);
    jsel = '0;
  end

  tio_queue_mgr #(
    .NUM_CORES    (CORES),
    .NUM_SLOTS    (SLOTS),
    .RING_DEPTH   (RING),
    .MARK_GAP_WAIT(GAP_WAIT)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_init          (init),
    .i_init_addr     (INIT_ADDR_W'(cycle_r - 1'b1)),
    .i_job_valid     (job_valid),
    .i_job           (job),
    .i_hit           (f_hit),
    .i_mark_valid    (mark_valid),
    .i_mark          (mark),
    .i_jsel          (jsel),
    .i_sub_req       (sub_busy_r),
    .i_sub_write     (sub_write_r),
    .i_sub_slot      (slot_t'(sub_slot_r)),
    .i_sub_wdata     (sub_wdata_r),
    .o_sub_ack       (sub_ack),
    .o_sub_rdata     (sub_rdata),
    .o_staged        (staged),
    .i_grant_valid   (grant_valid),
    .i_grant_core    (core_t'(grant_core)),
    .o_rec_valid     (rec_valid),
    .o_rec           (rec),
    .o_mark_free     (mark_free),
    .o_mark_gap      (mark_gap),
    .o_drop_inc      (drop_inc),
    .o_conflation_inc(conflation_inc)
  );

  // Checks of the harness and of the checker's copies. The copies match the
  // memories, a written store entry holds its own slot's instrument, no seq
  // is ahead of the feed, and every marker credit is held or in the bank.
  localparam int unsigned DIFFS_BITS = $bits(diffs_t);
  localparam int unsigned ROW_BITS = MASK_W + 3 + $clog2(RING);

  for (genvar s = 0; s < SLOTS; s++) begin : g_store
    logic [ INSTR_W-1:0] instr;
    logic [   SEQ_W-1:0] seq;
    logic [SEQ_BITS-1:0] copy;

    assign {instr, seq} = dut.u_store.g_flops.mem_r[s][DIFFS_BITS+:INSTR_W+SEQ_W];
    assign copy = dut.u_props.store_seq_r[s];

    h_store_instr :
    assert property (@(posedge clk) !run || seq == '0 || instr == INSTR_W'(s));

    h_store_copy :
    assert property (@(posedge clk) !run || seq == SEQ_W'(copy));

    h_store_behind :
    assert property (@(posedge clk) !run || seq < SEQ_W'(seq_r));
  end

  logic seen_job_r = 1'b0;

  always_ff @(posedge clk) begin
    if (job_valid) begin
      seen_job_r <= 1'b1;
    end
  end

  h_job_seq :
  assert property (@(posedge clk) !run || !seen_job_r || dut.job_seq_r == SEQ_W'(seq_r - 1'b1));

  h_commit_seq :
  assert property (@(posedge clk) !run || !dut.u_props.commit_r
    || dut.u_props.commit_seq_r == seq_r - 1'b1);

  h_store_next_seq :
  assert property (@(posedge clk) !run || !dut.u_props.store_write_r
    || dut.u_props.store_next_seq_r < seq_r);

  h_credits :
  assert property (@(posedge clk) !run || 32'(credits_r) + 32'(dut.mark_valid_r[0])
    + 32'(dut.mark_valid_r[1]) + 32'(dut.mark_free_r) == 2);

  for (genvar c = 0; c < CORES; c++) begin : g_lane
    for (genvar s = 0; s < SLOTS; s++) begin : g_row
      logic [ROW_BITS-1:0] row;
      logic [ROW_BITS-1:0] copy;

      assign row  = dut.g_lane[c].u_lane.u_state.g_flops.mem_r[s];
      assign copy = dut.u_props.g_core[c].rows_r[s];

      h_row_copy :
      assert property (@(posedge clk) !run || row == copy);
    end
    for (genvar p = 0; p < RING; p++) begin : g_place
      logic [SLOT_BITS-1:0] place;
      logic [SLOT_BITS-1:0] copy;

      assign place = dut.g_lane[c].u_lane.u_ring.g_flops.mem_r[p];
      assign copy  = dut.u_props.g_core[c].places_r[p];

      h_place_copy :
      assert property (@(posedge clk) !run || place == copy);
    end
  end

  // Reachability
  logic victim_job;

  assign victim_job = dut.g_lane[0].u_lane.drop_write && job_valid
      && f_job_slot == dut.u_props.g_core[0].pop_slot_r;

  always_ff @(posedge clk) begin
    if (run) begin
      c_drop : cover (drop_inc[0]);
      c_conflated_record : cover (rec_valid && rec.conflated);
      c_resync_record : cover (rec_valid && rec.resync);
      c_victim_job : cover (victim_job);
      c_marker_pair : cover (mark_valid && mark_prev_r);
      c_job_stage : cover (dut.g_lane[0].u_lane.job_stage);
      c_marker_gap : cover (mark_gap);
    end
  end

endmodule

bind tio_queue_mgr qm_props #(
  .NUM_CORES(NUM_CORES),
  .NUM_SLOTS(NUM_SLOTS),
  .SEQ_BITS(8),
  .MARK_GAP_WAIT(MARK_GAP_WAIT),
`ifdef QM_GRANT_ALL
  .COUNT_HELD(1'b1),
`endif
`ifdef QM_RECORD_BOUND
  .RECORD_BOUND(`QM_RECORD_BOUND),
`endif
`ifdef QM_HEAD_BOUND
  .HEAD_BOUND(`QM_HEAD_BOUND),
`endif
`ifdef QM_MARK_BOUND
  .MARK_BOUND(`QM_MARK_BOUND),
`endif
  .RING_DEPTH(RING_DEPTH)
) u_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_init       (i_init),
  .i_job_valid  (i_job_valid),
  .i_job        (i_job),
  .i_mark_valid (i_mark_valid),
  .i_mark       (i_mark),
  .i_grant_valid(i_grant_valid),
  .i_grant_core (i_grant_core),
  .o_rec_valid  (o_rec_valid),
  .o_rec        (o_rec),
  .o_mark_free  (o_mark_free)
);
