// Queue manager: per-core conflating, drop-oldest queues of slots, the shared
// record store and the subscription memory. Each job reads its slot in every
// core lane when it arrives and commits the next cycle, and its record store
// entry follows one cycle later, so a grant sees either all or none of a job.
// Remap markers wait in a bank of two until every core has written them, and
// until then they override any read of their slot. The sender keeps one credit
// per bank entry and gets it back with o_mark_free. A marker that a busy lane
// keeps from its write for MARK_GAP_WAIT cycles asks the sender for a short gap
// in the job stream with o_mark_gap.
module tio_queue_mgr
  import tio_pkg::INIT_ADDR_W, tio_pkg::NUM_OUTPUTS, tio_pkg::job_t, tio_pkg::marker_t;
  import tio_pkg::jsel_t, tio_pkg::slot_t, tio_pkg::core_t, tio_pkg::record_t;
  import tio_pkg::mask_t, tio_pkg::instr_t, tio_pkg::seq_t;
  import tio_pkg::diffs_t, tio_pkg::diff_t;
#(
  parameter int unsigned NUM_CORES     = tio_pkg::NUM_CORES,
  parameter int unsigned NUM_SLOTS     = tio_pkg::NUM_SLOTS,
  parameter int unsigned RING_DEPTH    = tio_pkg::RING_DEPTH,
  parameter int unsigned MARK_GAP_WAIT = tio_pkg::MARK_GAP_WAIT
) (
  input logic i_clk,
  input logic i_rst_n,

  // Reset sweep
  input logic                   i_init,
  input logic [INIT_ADDR_W-1:0] i_init_addr,

  // Jobs and markers from the matcher. A marker needs a free bank entry,
  // which the sender counts from o_mark_free.
  input logic                    i_job_valid,
  input job_t                    i_job,
  input logic    [NUM_CORES-1:0] i_hit,
  input logic                    i_mark_valid,
  input marker_t                 i_mark,

  // Configuration
  input jsel_t [NUM_CORES-1:0] i_jsel,

  // Subscription access from the registers
  input  logic                  i_sub_req,
  input  logic                  i_sub_write,
  input  slot_t                 i_sub_slot,
  input  logic  [NUM_CORES-1:0] i_sub_wdata,
  output logic                  o_sub_ack,
  output logic  [NUM_CORES-1:0] o_sub_rdata,

  // Staged records and grants
  output logic    [NUM_CORES-1:0] o_staged,
  input  logic                    i_grant_valid,
  input  core_t                   i_grant_core,
  output logic                    o_rec_valid,
  output record_t                 o_rec,

  // Marker bank entry freed, and a request for a gap in the job stream
  output logic o_mark_free,
  output logic o_mark_gap,

  // Counter events, one pulse per drop or conflation
  output logic [NUM_CORES-1:0] o_drop_inc,
  output logic [NUM_CORES-1:0] o_conflation_inc
);

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);
  localparam int unsigned CORE_BITS = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned MARK_DEPTH = tio_pkg::MARK_BANK_DEPTH;
  localparam int unsigned MARK_ITEMS = 2 * MARK_DEPTH;
  localparam int unsigned ITEM_LEAVE = 0;
  localparam int unsigned ITEM_ENTER = 1;
  localparam int unsigned SUB_MACRO_BITS = 4096;
  // A gap reaches the lanes MARK_GAP_DELAY cycles after its request, and its
  // last marker write is done MARK_GAP_CYCLES cycles later
  localparam int unsigned GAP_DELAY = tio_pkg::MARK_GAP_DELAY;
  localparam int unsigned GAP_CYCLES = tio_pkg::MARK_GAP_CYCLES;
  localparam int unsigned GAP_REPEAT = GAP_DELAY + GAP_CYCLES + 1;
  localparam int unsigned QUIET_W = $clog2(GAP_REPEAT + 1);
  localparam int unsigned MARK_AGE_W = $clog2(MARK_GAP_WAIT + 1);

  typedef logic [SLOT_BITS-1:0] lane_slot_t;

  // Record store row
  typedef struct packed {
    instr_t instr;
    seq_t   seq;
    diffs_t d;
  } store_t;

  localparam int unsigned STORE_W = $bits(store_t);

  function automatic diff_t select_d(input diffs_t d, input jsel_t jsel);
    diff_t selected;
    selected = d[0];
    for (int j = 1; j < NUM_OUTPUTS; j++) begin
      if (jsel == jsel_t'(j)) begin
        selected = d[j];
      end
    end
    return selected;
  endfunction

  // Job held from arrival to its record store write
  logic                                        job_dec_r;
  logic                                        store_write_r;
  lane_slot_t                                  job_slot_r;
  instr_t                                      job_instr_r;
  seq_t                                        job_seq_r;
  mask_t                                       job_mask_r;
  diffs_t                                      job_d_r;
  logic       [ NUM_CORES-1:0]                 job_hit_r;
  lane_slot_t                                  job_arrival_slot;

  // Subscription memory
  logic                                        sub_busy_r;
  logic                                        sub_issue;
  logic                                        sub_en;
  logic                                        sub_we;
  lane_slot_t                                  sub_addr;
  logic       [ NUM_CORES-1:0]                 sub_wdata;
  logic       [ NUM_CORES-1:0]                 sub_rdata;

  // Marker bank, item 2e+ITEM_LEAVE and 2e+ITEM_ENTER belong to entry e
  logic       [MARK_DEPTH-1:0]                 mark_valid_r;
  logic       [MARK_DEPTH-1:0]                 mark_fresh_r;
  lane_slot_t [MARK_ITEMS-1:0]                 mark_slot_r;
  logic       [MARK_ITEMS-1:0][ NUM_CORES-1:0] mark_pend_r;
  logic       [MARK_DEPTH-1:0]                 mark_valid_nxt;
  logic       [MARK_DEPTH-1:0]                 mark_fresh_nxt;
  lane_slot_t [MARK_ITEMS-1:0]                 mark_slot_nxt;
  logic       [MARK_ITEMS-1:0][ NUM_CORES-1:0] mark_pend_nxt;
  logic       [MARK_ITEMS-1:0][ NUM_CORES-1:0] mark_pend_left;
  logic       [MARK_ITEMS-1:0]                 mark_enter;
  logic       [MARK_ITEMS-1:0]                 mark_fresh_item;
  logic       [MARK_ITEMS-1:0]                 mark_job_match;
  logic                                        mark_in;
  logic                                        mark_retire;
  logic                                        mark_free_r;
  logic                                        mark_placed;
  logic                                        new_enter_valid_r;
  lane_slot_t                                  new_enter_slot_r;
  logic                                        new_leave_valid_r;
  lane_slot_t                                  new_leave_slot_r;

  // Marker waits and gap requests
  logic       [MARK_DEPTH-1:0][MARK_AGE_W-1:0] mark_age_r;
  logic       [MARK_DEPTH-1:0][MARK_AGE_W-1:0] mark_age_nxt;
  logic       [   QUIET_W-1:0]                 gap_quiet_r;
  logic                                        gap_due;
  logic                                        mark_gap_r;

  // Lanes
  logic       [ NUM_CORES-1:0][MARK_ITEMS-1:0] lane_mark_pend;
  logic       [ NUM_CORES-1:0][MARK_ITEMS-1:0] lane_mark_land;
  lane_slot_t [ NUM_CORES-1:0]                 staged_slot;
  mask_t      [ NUM_CORES-1:0]                 staged_mask;
  logic       [ NUM_CORES-1:0]                 staged_conflated;
  logic       [ NUM_CORES-1:0]                 staged_resync;
  logic       [ NUM_CORES-1:0]                 grant;

  // Record store and grant
  logic                                        store_wen;
  lane_slot_t                                  store_waddr;
  store_t                                      store_wrow;
  lane_slot_t                                  store_raddr;
  logic       [   STORE_W-1:0]                 store_rdata;
  store_t                                      store_row;
  logic       [ CORE_BITS-1:0]                 grant_index;
  logic                                        store_bypass;
  logic                                        rec_valid_r;
  core_t                                       rec_core_r;
  mask_t                                       rec_mask_r;
  logic                                        rec_conflated_r;
  logic                                        rec_resync_r;
  jsel_t                                       rec_jsel_r;
  logic                                        rec_bypass_r;
  instr_t                                      rec_bypass_instr_r;
  seq_t                                        rec_bypass_seq_r;
  diff_t                                       rec_bypass_d_r;

  assign job_arrival_slot = i_job.hdr.slot[SLOT_BITS-1:0];

  // Job register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_dec_r     <= 1'b0;
      store_write_r <= 1'b0;
    end else begin
      job_dec_r     <= i_job_valid;
      store_write_r <= job_dec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      job_slot_r  <= job_arrival_slot;
      job_instr_r <= i_job.hdr.instr;
      job_seq_r   <= i_job.hdr.seq;
      job_mask_r  <= i_job.hdr.mask;
      job_d_r     <= i_job.diffs;
      job_hit_r   <= i_hit;
    end
  end

  // Subscription memory
  //
  // Jobs read it in their arrival cycle and register accesses take any other
  // cycle. Jobs come at least two cycles apart, so an access waits at most one
  // cycle however busy the cores are.
  assign sub_issue = i_sub_req && !sub_busy_r && !i_job_valid && !i_init;
  assign sub_en    = i_init || i_job_valid || sub_issue;
  assign sub_we    = i_init || (sub_issue && i_sub_write);

  always_comb begin
    if (i_init) begin
      sub_addr = i_init_addr[SLOT_BITS-1:0];
    end else if (i_job_valid) begin
      sub_addr = job_arrival_slot;
    end else begin
      sub_addr = i_sub_slot[SLOT_BITS-1:0];
    end
  end

  assign sub_wdata = i_init ? '0 : i_sub_wdata;

  // The full-size memory is exactly one macro, which the wrapper's size rule
  // would leave in flops.
  tio_ram_1rw #(
    .DEPTH    (NUM_SLOTS),
    .WIDTH    (NUM_CORES),
    .USE_MACRO(NUM_SLOTS * NUM_CORES >= SUB_MACRO_BITS)
  ) u_sub (
    .i_clk  (i_clk),
    .i_en   (sub_en),
    .i_we   (sub_we),
    .i_addr (sub_addr),
    .i_wdata(sub_wdata),
    .o_rdata(sub_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_busy_r <= 1'b0;
    end else begin
      sub_busy_r <= sub_issue;
    end
  end

  assign o_sub_ack = sub_busy_r;
  assign o_sub_rdata = sub_rdata;

  // Marker bank
  //
  // An item stays pending in a core until that core writes it or a job writes
  // the same slot there. Entry 0 retires once no core has it pending, and a
  // new marker takes the first free entry after the shift.
  assign mark_in = i_mark_valid && (i_mark.enter_valid || i_mark.leave_valid);

  always_comb begin
    for (int i = 0; i < MARK_ITEMS; i++) begin
      mark_enter[i]      = (i % 2) == ITEM_ENTER;
      mark_fresh_item[i] = mark_fresh_r[i/2];
      mark_job_match[i]  = mark_slot_r[i] == job_slot_r;
      for (int c = 0; c < NUM_CORES; c++) begin
        mark_pend_left[i][c] = mark_pend_r[i][c] && !lane_mark_land[c][i];
      end
    end
  end

  assign mark_retire = mark_valid_r[0] && (mark_pend_left[ITEM_LEAVE] == '0)
      && (mark_pend_left[ITEM_ENTER] == '0);

  always_comb begin
    mark_valid_nxt = mark_valid_r;
    mark_slot_nxt  = mark_slot_r;
    mark_pend_nxt  = mark_pend_left;
    mark_fresh_nxt = '0;
    mark_placed    = 1'b0;

    if (mark_retire) begin
      for (int e = 0; e < MARK_DEPTH - 1; e++) begin
        mark_valid_nxt[e]             = mark_valid_r[e+1];
        mark_slot_nxt[2*e+ITEM_LEAVE] = mark_slot_r[2*e+2+ITEM_LEAVE];
        mark_slot_nxt[2*e+ITEM_ENTER] = mark_slot_r[2*e+2+ITEM_ENTER];
        mark_pend_nxt[2*e+ITEM_LEAVE] = mark_pend_left[2*e+2+ITEM_LEAVE];
        mark_pend_nxt[2*e+ITEM_ENTER] = mark_pend_left[2*e+2+ITEM_ENTER];
      end
      mark_valid_nxt[MARK_DEPTH-1]             = 1'b0;
      mark_pend_nxt[2*MARK_DEPTH-2+ITEM_LEAVE] = '0;
      mark_pend_nxt[2*MARK_DEPTH-2+ITEM_ENTER] = '0;
    end

    for (int e = 0; e < MARK_DEPTH; e++) begin
      if (mark_in && !mark_placed && !mark_valid_nxt[e]) begin
        mark_placed                   = 1'b1;
        mark_valid_nxt[e]             = 1'b1;
        mark_fresh_nxt[e]             = 1'b1;
        mark_slot_nxt[2*e+ITEM_LEAVE] = i_mark.leave_slot[SLOT_BITS-1:0];
        mark_slot_nxt[2*e+ITEM_ENTER] = i_mark.enter_slot[SLOT_BITS-1:0];
        mark_pend_nxt[2*e+ITEM_LEAVE] = {NUM_CORES{i_mark.leave_valid}};
        mark_pend_nxt[2*e+ITEM_ENTER] = {NUM_CORES{i_mark.enter_valid}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r      <= '0;
      mark_fresh_r      <= '0;
      mark_pend_r       <= '0;
      new_enter_valid_r <= 1'b0;
      new_leave_valid_r <= 1'b0;
    end else begin
      mark_valid_r      <= mark_valid_nxt;
      mark_fresh_r      <= mark_fresh_nxt;
      mark_pend_r       <= mark_pend_nxt;
      new_enter_valid_r <= i_mark_valid && i_mark.enter_valid;
      new_leave_valid_r <= i_mark_valid && i_mark.leave_valid;
    end
  end

  // Marker waits
  //
  // Each entry counts its cycles in the bank up to MARK_GAP_WAIT. The oldest
  // entry asks for a gap once it has waited that long, and no request follows
  // until the gap of the last one has passed, which is when that gap's marker
  // writes are done.
  always_comb begin
    mark_age_nxt = mark_age_r;
    if (mark_retire) begin
      for (int e = 0; e < MARK_DEPTH - 1; e++) begin
        mark_age_nxt[e] = mark_age_r[e+1];
      end
      mark_age_nxt[MARK_DEPTH-1] = '0;
    end
    for (int e = 0; e < MARK_DEPTH; e++) begin
      if (!mark_valid_nxt[e] || mark_fresh_nxt[e]) begin
        mark_age_nxt[e] = '0;
      end else if (mark_age_nxt[e] != MARK_AGE_W'(MARK_GAP_WAIT)) begin
        mark_age_nxt[e] = mark_age_nxt[e] + 1'b1;
      end
    end
  end

  assign gap_due = mark_valid_r[0] && !mark_retire && (gap_quiet_r == '0)
      && (mark_age_r[0] == MARK_AGE_W'(MARK_GAP_WAIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_age_r  <= '0;
      gap_quiet_r <= '0;
      mark_gap_r  <= 1'b0;
    end else begin
      mark_age_r <= mark_age_nxt;
      mark_gap_r <= gap_due;
      if (gap_due) begin
        gap_quiet_r <= QUIET_W'(GAP_REPEAT);
      end else if (gap_quiet_r != '0) begin
        gap_quiet_r <= gap_quiet_r - 1'b1;
      end
    end
  end

  assign o_mark_gap = mark_gap_r;

  always_ff @(posedge i_clk) begin
    mark_slot_r      <= mark_slot_nxt;
    new_enter_slot_r <= i_mark.enter_slot[SLOT_BITS-1:0];
    new_leave_slot_r <= i_mark.leave_slot[SLOT_BITS-1:0];
  end

  // Core lanes
  assign grant_index = i_grant_core[CORE_BITS-1:0];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_lane
    for (genvar i = 0; i < MARK_ITEMS; i++) begin : g_pend
      assign lane_mark_pend[c][i] = mark_pend_r[i][c];
    end

    assign grant[c] = i_grant_valid && (grant_index == CORE_BITS'(c));

    tio_qm_lane #(
      .NUM_SLOTS (NUM_SLOTS),
      .RING_DEPTH(RING_DEPTH),
      .MARK_ITEMS(MARK_ITEMS)
    ) u_lane (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init            (i_init),
      .i_init_addr       (i_init_addr[SLOT_BITS-1:0]),
      .i_job_read        (i_job_valid),
      .i_job_read_slot   (job_arrival_slot),
      .i_dec_valid       (job_dec_r),
      .i_dec_mask        (job_mask_r),
      .i_dec_sub         (sub_rdata[c]),
      .i_dec_hit         (job_hit_r[c]),
      .i_mark_slot       (mark_slot_r),
      .i_mark_enter      (mark_enter),
      .i_mark_pend       (lane_mark_pend[c]),
      .i_mark_fresh      (mark_fresh_item),
      .i_mark_job_match  (mark_job_match),
      .o_mark_land       (lane_mark_land[c]),
      .i_new_enter_valid (new_enter_valid_r),
      .i_new_enter_slot  (new_enter_slot_r),
      .i_new_leave_valid (new_leave_valid_r),
      .i_new_leave_slot  (new_leave_slot_r),
      .i_grant           (grant[c]),
      .o_staged          (o_staged[c]),
      .o_staged_slot     (staged_slot[c]),
      .o_staged_mask     (staged_mask[c]),
      .o_staged_conflated(staged_conflated[c]),
      .o_staged_resync   (staged_resync[c]),
      .o_drop_inc        (o_drop_inc[c]),
      .o_conflation_inc  (o_conflation_inc[c])
    );
  end

  // Record store
  //
  // A job's entry is written one cycle after its commit. A grant in the commit
  // cycle reads the old entry, and a grant in the write cycle takes the new one
  // from the job register instead of the memory.
  assign store_raddr  = staged_slot[grant_index];
  assign store_bypass = store_write_r && (job_slot_r == store_raddr);

  always_comb begin
    store_wen   = i_init || store_write_r;
    store_waddr = i_init ? i_init_addr[SLOT_BITS-1:0] : job_slot_r;
    store_wrow  = '0;
    if (!i_init) begin
      store_wrow.instr = job_instr_r;
      store_wrow.seq   = job_seq_r;
      store_wrow.d     = job_d_r;
    end
  end

  tio_ram_1r1w #(
    .DEPTH(NUM_SLOTS),
    .WIDTH(STORE_W)
  ) u_store (
    .i_clk  (i_clk),
    .i_ren  (i_grant_valid),
    .i_raddr(store_raddr),
    .o_rdata(store_rdata),
    .i_wen  (store_wen),
    .i_waddr(store_waddr),
    .i_wdata(store_wrow)
  );

  // Granted record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      rec_core_r         <= i_grant_core;
      rec_mask_r         <= staged_mask[grant_index];
      rec_conflated_r    <= staged_conflated[grant_index];
      rec_resync_r       <= staged_resync[grant_index];
      rec_jsel_r         <= i_jsel[grant_index];
      rec_bypass_r       <= store_bypass;
      rec_bypass_instr_r <= job_instr_r;
      rec_bypass_seq_r   <= job_seq_r;
      rec_bypass_d_r     <= select_d(job_d_r, i_jsel[grant_index]);
    end
  end

  assign store_row = store_t'(store_rdata);

  always_comb begin
    o_rec.core      = rec_core_r;
    o_rec.mask      = rec_mask_r;
    o_rec.conflated = rec_conflated_r;
    o_rec.resync    = rec_resync_r;
    if (rec_bypass_r) begin
      o_rec.instr = rec_bypass_instr_r;
      o_rec.seq   = rec_bypass_seq_r;
      o_rec.d     = rec_bypass_d_r;
    end else begin
      o_rec.instr = store_row.instr;
      o_rec.seq   = store_row.seq;
      o_rec.d     = select_d(store_row.d, rec_jsel_r);
    end
  end

  assign o_rec_valid = rec_valid_r;
  // The freed entry is reported a cycle late, which only holds the sender's
  // credit back, because the retire follows the grant within the cycle and
  // the credit register sits in the coalescer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_free_r <= 1'b0;
    end else begin
      mark_free_r <= mark_retire;
    end
  end

  assign o_mark_free = mark_free_r;

  // Assertions
`ifndef SYNTHESIS
  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid);

  a_no_job_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !i_job_valid);

  a_mark_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_in |-> mark_placed);

  a_grant_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> o_staged[grant_index] && (int'(i_grant_core) < NUM_CORES));

  a_record_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |=> o_rec_valid);

  a_record_only_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_grant_valid |=> !o_rec_valid);

  a_sub_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sub_ack |=> !o_sub_ack);

  a_sub_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sub_ack |-> $past(i_sub_req));

  a_sub_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sub_req && !sub_busy_r && !i_init |-> ##[0:1] sub_issue);

  a_mark_pend_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !mark_valid_r[0] |-> (mark_pend_r[ITEM_LEAVE] == '0) && (mark_pend_r[ITEM_ENTER] == '0));

  a_mark_free_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_retire |-> mark_valid_r[0]);

  a_gap_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_gap |-> ##GAP_DELAY !i_job_valid [* GAP_CYCLES]);

  a_mark_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_valid_r[MARK_DEPTH-1] |-> mark_valid_r[0]);

  // Cover points
  c_marker_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_gap);

  c_marker_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mark_in ##1 mark_in);

  c_marker_and_job_same_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && i_mark_valid
      && ((i_mark.enter_valid && (i_mark.enter_slot == i_job.hdr.slot))
      || (i_mark.leave_valid && (i_mark.leave_slot == i_job.hdr.slot))));
`endif

endmodule
