// Proof harness of the queue manager at reduced size. Inputs are free within
// the unit's contract: jobs two cycles apart, markers four apart, grants to
// staged cores only. Each job's instrument is its slot and its seq counts up,
// so a record names its slot and the order of its job.
module qm_formal
  import tio_pkg::*;
#(
  parameter int unsigned CORES = 2,
  parameter int unsigned SLOTS = 4,
  parameter int unsigned RING  = 4
) (
  input logic clk,

  input logic             f_job_valid,
  input logic [SLOTS-1:0] f_job_slot_hot,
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

  // Contract
  logic                 job_valid;
  logic [SLOT_BITS-1:0] job_slot;
  logic                 job_prev_r = 1'b0;
  logic [ SEQ_BITS-1:0] seq_r = '0;
  logic                 mark_valid;
  logic [          2:0] mark_gap_r = '0;
  logic                 grant_valid;
  logic [    CORES-1:0] staged;

  always_comb begin
    job_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (f_job_slot_hot[s]) begin
        job_slot = SLOT_BITS'(s);
      end
    end
  end

  assign job_valid = run && f_job_valid && !job_prev_r;
  assign mark_valid = run && f_mark_valid && (mark_gap_r == 0) && (f_enter_valid || f_leave_valid)
    && !(f_enter_valid && f_leave_valid && f_enter_slot == f_leave_slot)
    && (int'(f_enter_slot) < SLOTS) && (int'(f_leave_slot) < SLOTS);
  assign grant_valid = run && f_grant_valid && staged[f_grant_core];

  always_ff @(posedge clk) begin
    job_prev_r <= job_valid;
    if (job_valid) begin
      seq_r <= seq_r + 1'b1;
    end
    if (mark_valid) begin
      mark_gap_r <= 3'd3;
    end else if (mark_gap_r != 0) begin
      mark_gap_r <= mark_gap_r - 1'b1;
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
  logic                mark_free;
  logic    [CORES-1:0] drop_inc;
  logic    [CORES-1:0] conflation_inc;

  always_comb begin
    job = '0;
    job.hdr.slot = slot_t'(job_slot);
    job.hdr.instr = instr_t'(job_slot);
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
    .NUM_CORES (CORES),
    .NUM_SLOTS (SLOTS),
    .RING_DEPTH(RING)
  ) dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_init            (init),
    .i_init_addr       (INIT_ADDR_W'(cycle_r - 1'b1)),
    .i_job_valid       (job_valid),
    .i_job             (job),
    .i_hit             (f_hit),
    .i_mark_valid      (mark_valid),
    .i_mark            (mark),
    .i_jsel            (jsel),
    .i_sub_req         (sub_busy_r),
    .i_sub_write       (sub_write_r),
    .i_sub_slot        (slot_t'(sub_slot_r)),
    .i_sub_wdata       (sub_wdata_r),
    .o_sub_ack         (sub_ack),
    .o_sub_rdata       (sub_rdata),
    .o_staged          (staged),
    .i_grant_valid     (grant_valid),
    .i_grant_core      (core_t'(f_grant_core)),
    .o_rec_valid       (rec_valid),
    .o_rec             (rec),
    .o_mark_free       (mark_free),
    .o_drop_inc        (drop_inc),
    .o_conflation_inc  (conflation_inc)
  );

  // What each core has been sent since its last record of each slot. A job
  // presented in one cycle commits in the next, a marker applies in the next
  // cycle ahead of that cycle's commit, and a grant comes first of all.
  logic                 commit_r = 1'b0;
  logic [SLOT_BITS-1:0] commit_slot_r;
  logic [          3:0] commit_mask_r;
  logic                 commit_prev_r = 1'b0;
  logic [SLOT_BITS-1:0] commit_prev_slot_r;
  logic [          3:0] commit_prev_mask_r;
  logic                 marked_r = 1'b0;
  logic                 enter_r;
  logic [          1:0] enter_slot_r;
  logic                 leave_r;
  logic [          1:0] leave_slot_r;
  logic                 grant_r = 1'b0;
  logic                 grant_core_r;

  logic [          3:0] changed_r            [CORES][SLOTS];
  logic [          3:0] changed_prev_r       [CORES][SLOTS];
  logic                 fresh_r              [CORES][SLOTS];
  logic                 fresh_prev_r         [CORES][SLOTS];
  logic                 sent_r               [CORES][SLOTS];
  logic [ SEQ_BITS-1:0] last_seq_r           [CORES][SLOTS];


  logic                 deliver;
  logic                 deliver_core;
  logic [SLOT_BITS-1:0] deliver_slot;

  assign deliver      = rec_valid;
  assign deliver_core = grant_core_r;
  assign deliver_slot = rec.instr[SLOT_BITS-1:0];

  function automatic logic marks(input int s);
    return marked_r && ((enter_r && int'(enter_slot_r) == s) || (leave_r && int'(leave_slot_r) == s));
  endfunction

  always_ff @(posedge clk) begin
    commit_r           <= job_valid;
    commit_slot_r      <= job_slot;
    commit_mask_r      <= f_job_mask;
    commit_prev_r      <= commit_r;
    commit_prev_slot_r <= commit_slot_r;
    commit_prev_mask_r <= commit_mask_r;
    marked_r           <= mark_valid;
    enter_r            <= f_enter_valid;
    enter_slot_r       <= f_enter_slot;
    leave_r            <= f_leave_valid;
    leave_slot_r       <= f_leave_slot;
    grant_r            <= grant_valid;
    grant_core_r       <= f_grant_core;
    for (int c = 0; c < CORES; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic [3:0] now_mask;
        logic [3:0] prev_mask;
        now_mask  = (commit_r && int'(commit_slot_r) == s) ? commit_mask_r : '0;
        prev_mask = (commit_prev_r && int'(commit_prev_slot_r) == s) ? commit_prev_mask_r : '0;
        changed_prev_r[c][s] <= changed_r[c][s];
        fresh_prev_r[c][s]   <= fresh_r[c][s];
        if (!rst_n) begin
          changed_r[c][s] <= '0;
          fresh_r[c][s] <= 1'b0;
          sent_r[c][s] <= 1'b0;
          last_seq_r[c][s] <= '0;
        end else if (deliver && int'(deliver_core) == c && int'(deliver_slot) == s) begin
          // The record left as it stood before the grant cycle's commit
          changed_r[c][s] <= (marks(s) ? '0 : prev_mask) | now_mask;
          fresh_r[c][s] <= (commit_prev_r && int'(commit_prev_slot_r) == s)
            || (commit_r && int'(commit_slot_r) == s);
          sent_r[c][s] <= 1'b1;
          last_seq_r[c][s] <= rec.seq[SEQ_BITS-1:0];
        end else begin
          changed_r[c][s] <= (marks(s) ? '0 : changed_r[c][s]) | now_mask;
          fresh_r[c][s]   <= fresh_r[c][s] || (commit_r && int'(commit_slot_r) == s);
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n && deliver) begin
      // No silent loss
      p_no_loss :
      assert (rec.resync || ((changed_prev_r[deliver_core][deliver_slot] & ~rec.mask[3:0]) == '0));
      // Strictly increasing seq per core and slot
      p_seq_order :
      assert (!sent_r[deliver_core][deliver_slot]
        || rec.seq[SEQ_BITS-1:0] > last_seq_r[deliver_core][deliver_slot]);
      // One pending record per core and slot: each record needs a job of its own
      p_one_pending : assert (fresh_prev_r[deliver_core][deliver_slot]);
      p_core : assert (rec.core == core_t'(deliver_core));
      p_resync_mask : assert (!rec.resync || rec.mask == '1);
    end
    if (rst_n) begin
      p_record_after_grant : assert (rec_valid == grant_r);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_drop : cover (drop_inc[0]);
      c_resync_record : cover (deliver && rec.resync && rec.mask == '1);
      c_conflated_record : cover (deliver && rec.conflated);
    end
  end

endmodule
