// Record invariants of the queue manager, checked in every cycle
module qm_props
  import tio_pkg::*;
#(
  parameter int unsigned NUM_CORES     = tio_pkg::NUM_CORES,
  parameter int unsigned NUM_SLOTS     = tio_pkg::NUM_SLOTS,
  parameter int unsigned RING_DEPTH    = tio_pkg::RING_DEPTH,
  parameter int unsigned MARK_ITEMS    = 4,
  parameter int unsigned SEQ_BITS      = SEQ_W,
  parameter int unsigned RECORD_BOUND  = 2 * RING_DEPTH + 1,
  parameter bit          COUNT_HELD    = 1'b0,
  parameter int unsigned HEAD_BOUND    = 4,
  // A marker asks for a gap after MARK_GAP_WAIT cycles. The gap's writes
  // follow MARK_GAP_DELAY + 3 cycles later, and a marker behind another can
  // wait for that one's gap first.
  parameter int unsigned MARK_GAP_WAIT = tio_pkg::MARK_GAP_WAIT,
  parameter int unsigned MARK_BOUND    = MARK_GAP_WAIT + 2 * (MARK_GAP_DELAY + 5)
) (
  input logic    i_clk,
  input logic    i_rst_n,
  input logic    i_init,
  input logic    i_job_valid,
  input job_t    i_job,
  input logic    i_mark_valid,
  input marker_t i_mark,
  input logic    i_grant_valid,
  input core_t   i_grant_core,
  input logic    o_rec_valid,
  input record_t o_rec,
  input logic    o_mark_free
);

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);
  localparam int unsigned POS_BITS = $clog2(RING_DEPTH);
  localparam int unsigned CORE_BITS = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned RECORD_WAIT_BITS = $clog2(RECORD_BOUND + 2);
  localparam int unsigned STORE_SEQ_LSB = $bits(diffs_t);
  localparam int unsigned HEAD_WAIT_BITS = $clog2(HEAD_BOUND + 2);
  localparam int unsigned MARK_DEPTH = MARK_ITEMS / 2;
  localparam int unsigned MARK_WAIT_BITS = $clog2(MARK_BOUND + 3);

  typedef logic [SLOT_BITS-1:0] lane_slot_t;
  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [SEQ_BITS-1:0] check_seq_t;

  // Same layout as the lane's state row
  typedef struct packed {
    mask_t mask;
    logic  resync;
    logic  conflated;
    logic  pending;
    pos_t  pos;
  } row_t;

  // Checks start once the sweep has cleared every row
  logic swept_r;
  logic active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r <= 1'b0;
    end else if (i_init) begin
      swept_r <= 1'b1;
    end
  end

  assign active = i_rst_n && swept_r && !i_init;

  // Job commits and markers as the lanes see them. A job commits in the
  // cycle after its arrival. A marker applies in the cycle after its arrival,
  // after a grant of that cycle and ahead of its commit.
  logic       commit_r;
  lane_slot_t commit_slot_r;
  mask_t      commit_mask_r;
  check_seq_t commit_seq_r;
  instr_t     commit_instr_r;
  logic       enter_r;
  lane_slot_t enter_slot_r;
  logic       leave_r;
  lane_slot_t leave_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= 1'b0;
      enter_r  <= 1'b0;
      leave_r  <= 1'b0;
    end else begin
      commit_r <= i_job_valid;
      enter_r  <= i_mark_valid && i_mark.enter_valid;
      leave_r  <= i_mark_valid && i_mark.leave_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_slot_r  <= i_job.hdr.slot[SLOT_BITS-1:0];
    commit_mask_r  <= i_job.hdr.mask;
    commit_seq_r   <= i_job.hdr.seq[SEQ_BITS-1:0];
    commit_instr_r <= i_job.hdr.instr;
    enter_slot_r   <= i_mark.enter_slot[SLOT_BITS-1:0];
    leave_slot_r   <= i_mark.leave_slot[SLOT_BITS-1:0];
  end

  function automatic logic marks(input int s);
    return (enter_r && int'(enter_slot_r) == s) || (leave_r && int'(leave_slot_r) == s);
  endfunction

  // A slot that takes a new instrument has every level changed for every
  // core, and one that loses its instrument has none left
  function automatic mask_t after_mark(input int s, input mask_t changed);
    if (enter_r && int'(enter_slot_r) == s) begin
      return '1;
    end
    if (leave_r && int'(leave_slot_r) == s) begin
      return '0;
    end
    return changed;
  endfunction

  // Record store seq and instrument, from its write port. A job's entry is
  // written in the cycle after its commit, and a grant in that cycle reads
  // the job register.
  check_seq_t store_seq_r        [NUM_SLOTS];
  instr_t     store_instr_r      [NUM_SLOTS];
  logic       store_write_r;
  lane_slot_t store_slot_r;
  check_seq_t store_next_seq_r;
  instr_t     store_next_instr_r;

  always_ff @(posedge i_clk) begin
    if (u_store.i_wen) begin
      store_seq_r[u_store.i_waddr]   <= u_store.i_wdata[STORE_SEQ_LSB+:SEQ_BITS];
      store_instr_r[u_store.i_waddr] <= u_store.i_wdata[STORE_SEQ_LSB+SEQ_W+:INSTR_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_write_r <= 1'b0;
    end else begin
      store_write_r <= commit_r;
    end
    store_slot_r       <= commit_slot_r;
    store_next_seq_r   <= commit_seq_r;
    store_next_instr_r <= commit_instr_r;
  end

  function automatic check_seq_t store_seq(input int s);
    return (store_write_r && int'(store_slot_r) == s) ? store_next_seq_r : store_seq_r[s];
  endfunction

  function automatic instr_t store_instr(input int s);
    return (store_write_r && int'(store_slot_r) == s) ? store_next_instr_r : store_instr_r[s];
  endfunction

  // Per core and slot: levels changed since the last delivered record, that
  // record's seq, and whether a marker came after the slot's last job
  logic       [NUM_CORES-1:0] grant;
  logic       [NUM_CORES-1:0] s0_valid;
  lane_slot_t [NUM_CORES-1:0] s0_slot;
  mask_t                      changed_r     [NUM_CORES][NUM_SLOTS];
  logic                       stale_r       [NUM_CORES][NUM_SLOTS];
  logic                       sent_r        [NUM_CORES][NUM_SLOTS];
  check_seq_t                 last_seq_r    [NUM_CORES][NUM_SLOTS];
  logic                       rec_pending_r;
  core_t                      rec_core_r;
  lane_slot_t                 rec_slot_r;
  mask_t                      rec_changed_r;
  check_seq_t                 rec_seq_r;
  instr_t                     rec_instr_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!i_rst_n || i_init) begin
          changed_r[c][s] <= '0;
          stale_r[c][s]   <= 1'b0;
          sent_r[c][s]    <= 1'b0;
        end else begin
          mask_t kept;
          kept = (grant[c] && s0_valid[c] && int'(s0_slot[c]) == s) ? '0 : changed_r[c][s];
          if (commit_r && int'(commit_slot_r) == s) begin
            changed_r[c][s] <= after_mark(s, kept) | commit_mask_r;
            stale_r[c][s]   <= 1'b0;
          end else begin
            changed_r[c][s] <= after_mark(s, kept);
            stale_r[c][s]   <= stale_r[c][s] || marks(s);
          end
          if (o_rec_valid && int'(rec_core_r) == c && int'(rec_slot_r) == s) begin
            sent_r[c][s]     <= 1'b1;
            last_seq_r[c][s] <= o_rec.seq[SEQ_BITS-1:0];
          end
        end
      end
    end
  end

  // Delivered record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_pending_r <= 1'b0;
    end else begin
      rec_pending_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      rec_core_r <= i_grant_core;
      rec_slot_r <= s0_slot[i_grant_core[CORE_BITS-1:0]];
      rec_changed_r <= changed_r[i_grant_core[CORE_BITS-1:0]][s0_slot[i_grant_core[CORE_BITS-1:0]]];
      rec_seq_r <= store_seq(int'(s0_slot[i_grant_core[CORE_BITS-1:0]]));
      rec_instr_r <= store_instr(int'(s0_slot[i_grant_core[CORE_BITS-1:0]]));
    end
  end

  p_record_after_grant :
  assert property (@(posedge i_clk) disable iff (!active) o_rec_valid == rec_pending_r);

  p_record_core :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid || o_rec.core == rec_core_r);

  // The record carries the seq and instrument of its slot's latest job
  // before the grant
  p_record_seq :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid
    || o_rec.seq[SEQ_BITS-1:0] == rec_seq_r);

  p_record_instr :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid || o_rec.instr == rec_instr_r);

  // The store only moves forward. Each written seq is above every stored
  // one, and a record in flight carries no seq above its slot's.
  logic store_order_ok;

  always_comb begin
    store_order_ok = !rec_pending_r || rec_seq_r <= store_seq(int'(rec_slot_r));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (store_write_r && store_seq_r[s] >= store_next_seq_r) begin
        store_order_ok = 1'b0;
      end
    end
  end

  p_store_order :
  assert property (@(posedge i_clk) disable iff (!active) store_order_ok);

  p_resync_mask :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid || !o_rec.resync
    || o_rec.mask == '1);

  p_delivered_levels :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid || o_rec.resync
    || (rec_changed_r & ~o_rec.mask) == '0);

  logic       rec_sent;
  check_seq_t rec_last_seq;

  always_comb begin
    rec_sent     = sent_r[rec_core_r[CORE_BITS-1:0]][rec_slot_r];
    rec_last_seq = last_seq_r[rec_core_r[CORE_BITS-1:0]][rec_slot_r];
  end

  p_seq_order :
  assert property (@(posedge i_clk) disable iff (!active) !o_rec_valid || !rec_sent
    || o_rec.seq[SEQ_BITS-1:0] > rec_last_seq);

  // Marker bound. Each marker counts the cycles from its arrival, and its
  // bank entry must be free within MARK_BOUND of them, whatever the jobs do.
  // The entry retires one cycle before its o_mark_free pulse.
  logic [MARK_DEPTH-1:0]                     mark_held_r;
  logic [MARK_DEPTH-1:0][MARK_WAIT_BITS-1:0] mark_wait_r;
  logic                                      mark_wait_ok;

  always_ff @(posedge i_clk) begin
    logic [MARK_DEPTH-1:0]                     held;
    logic [MARK_DEPTH-1:0][MARK_WAIT_BITS-1:0] waited;
    logic                                      placed;
    held   = mark_held_r;
    waited = mark_wait_r;
    if (o_mark_free) begin
      for (int e = 0; e < MARK_DEPTH - 1; e++) begin
        held[e]   = held[e+1];
        waited[e] = waited[e+1];
      end
      held[MARK_DEPTH-1] = 1'b0;
    end
    placed = 1'b0;
    for (int e = 0; e < MARK_DEPTH; e++) begin
      if (held[e] && waited[e] <= MARK_WAIT_BITS'(MARK_BOUND + 1)) begin
        waited[e] = waited[e] + 1'b1;
      end else if (!held[e] && !placed && i_mark_valid
          && (i_mark.enter_valid || i_mark.leave_valid)) begin
        held[e]   = 1'b1;
        waited[e] = MARK_WAIT_BITS'(1);
        placed    = 1'b1;
      end
    end
    if (!i_rst_n || i_init) begin
      mark_held_r <= '0;
      mark_wait_r <= '0;
    end else begin
      mark_held_r <= held;
      mark_wait_r <= waited;
    end
  end

  always_comb begin
    mark_wait_ok = 1'b1;
    for (int e = 0; e < MARK_DEPTH; e++) begin
      if (mark_held_r[e] && mark_wait_r[e] > MARK_WAIT_BITS'(MARK_BOUND + 1)) begin
        mark_wait_ok = 1'b0;
      end
    end
  end

  p_mark_applied :
  assert property (@(posedge i_clk) disable iff (!active) mark_wait_ok);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    row_t                        rows_r      [ NUM_SLOTS];
    lane_slot_t                  places_r    [RING_DEPTH];
    mask_t                       s0_mask;
    logic                        s0_resync;
    pos_t                        head;
    logic       [    POS_BITS:0] count;
    logic                        stage_pop_r;
    logic                        drop_pop_r;
    pos_t                        head_prev_r;
    lane_slot_t                  pop_slot_r;
    logic       [MARK_ITEMS-1:0] mark_pend;
    lane_slot_t [MARK_ITEMS-1:0] mark_slot;
    logic       [MARK_ITEMS-1:0] mark_enter;
    logic       [ NUM_SLOTS-1:0] live;
    logic       [ NUM_SLOTS-1:0] staged;
    row_t                        row         [ NUM_SLOTS];
    logic                        place_ok;
    logic                        one_ok;
    logic                        fresh_ok;
    logic                        levels_ok;
    logic                        seq_ok;
    logic                        stored_ok;
    logic                        resync_ok;

    assign grant[c]    = i_grant_valid && int'(i_grant_core) == c;
    assign s0_valid[c] = g_lane[c].u_lane.s0_valid_r;
    assign s0_slot[c]  = g_lane[c].u_lane.s0_slot_r;
    assign s0_mask     = g_lane[c].u_lane.s0_mask_r;
    assign s0_resync   = g_lane[c].u_lane.s0_resync_r;
    assign head        = g_lane[c].u_lane.head_r;
    assign count       = g_lane[c].u_lane.count_r;
    assign mark_pend   = g_lane[c].u_lane.i_mark_pend;
    assign mark_slot   = g_lane[c].u_lane.i_mark_slot;
    assign mark_enter  = g_lane[c].u_lane.i_mark_enter;

    // Copies of the state rows and ring places, from their write ports
    always_ff @(posedge i_clk) begin
      if (g_lane[c].u_lane.u_state.i_wen) begin
        rows_r[g_lane[c].u_lane.u_state.i_waddr] <= row_t'(g_lane[c].u_lane.u_state.i_wdata);
      end
      if (g_lane[c].u_lane.u_ring.i_wen) begin
        places_r[g_lane[c].u_lane.u_ring.i_waddr] <= g_lane[c].u_lane.u_ring.i_wdata;
      end
    end

    // Pops of the last cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_pop_r <= 1'b0;
        drop_pop_r  <= 1'b0;
      end else begin
        stage_pop_r <= g_lane[c].u_lane.stage_pop;
        drop_pop_r  <= g_lane[c].u_lane.drop_pop;
      end
      head_prev_r <= head;
      pop_slot_r  <= places_r[head];
    end

    // Each slot's row as the lane would read it. A marker not yet written in
    // this lane overrides the row. A pending row owns a place between head
    // and tail, or the place that was popped in the last cycle. A drop writes
    // its row one cycle after the pop, so in that cycle the victim's row still
    // says pending.
    always_comb begin
      place_ok = 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic marked;
        logic enter;
        logic owned;
        logic popped;
        pos_t pos;
        marked = 1'b0;
        enter  = 1'b0;
        for (int i = 0; i < MARK_ITEMS; i++) begin
          if (mark_pend[i] && int'(mark_slot[i]) == s) begin
            marked = 1'b1;
            enter  = mark_enter[i];
          end
        end
        pos = rows_r[s].pos;
        owned = ({1'b0, pos_t'(pos - head)} < count) && (int'(places_r[pos]) == s);
        popped = (pos == head_prev_r) && (int'(pop_slot_r) == s);
        live[s] = !marked && rows_r[s].pending && (owned || (stage_pop_r && popped));
        if (!marked && rows_r[s].pending && !owned && !((stage_pop_r || drop_pop_r) && popped)) begin
          place_ok = 1'b0;
        end
        staged[s] = s0_valid[c] && int'(s0_slot[c]) == s;
        row[s] = rows_r[s];
        if (marked) begin
          row[s] = '0;
          row[s].mask = enter ? '1 : '0;
          row[s].resync = enter;
        end else if (rows_r[s].pending && !live[s]) begin
          row[s].mask = '1;
          row[s].resync = 1'b1;
          row[s].pending = 1'b0;
        end
      end
    end

    p_live_place :
    assert property (@(posedge i_clk) disable iff (!active) place_ok);

    // The next record of each slot is the staged one or comes from the row
    always_comb begin
      one_ok = 1'b1;
      fresh_ok = 1'b1;
      levels_ok = 1'b1;
      seq_ok = 1'b1;
      stored_ok = 1'b1;
      resync_ok = 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        mask_t next_mask;
        logic  next_resync;
        mask_t since;
        next_mask = staged[s] ? s0_mask : row[s].mask;
        next_resync = staged[s] ? s0_resync : row[s].resync;
        since = staged[s] ? changed_r[c][s] : after_mark(s, changed_r[c][s]);
        if (staged[s] && live[s]) begin
          one_ok = 1'b0;
        end
        if (stale_r[c][s] && (staged[s] || live[s])) begin
          fresh_ok = 1'b0;
        end
        if (!next_resync && (since & ~next_mask) != '0) begin
          levels_ok = 1'b0;
        end
        if ((staged[s] || live[s]) && sent_r[c][s] && store_seq(s) <= last_seq_r[c][s]) begin
          seq_ok = 1'b0;
        end
        if (sent_r[c][s] && store_seq(s) < last_seq_r[c][s]) begin
          stored_ok = 1'b0;
        end
        if (row[s].resync && row[s].mask != '1) begin
          resync_ok = 1'b0;
        end
      end
    end

    // A committing job, a staging and a drop act on the rows as they stand,
    // and the lane's head slot is the slot in the head place
    logic view_ok;

    always_comb begin
      row_t job_row;
      row_t want;
      row_t head_row;
      job_row = row_t'(g_lane[c].u_lane.job_row);
      want = row[g_lane[c].u_lane.dec_slot_r];
      head_row = row_t'(g_lane[c].u_lane.ram_rdata);
      view_ok = 1'b1;
      if (g_lane[c].u_lane.i_dec_valid && (job_row.pending != want.pending
          || job_row.mask != want.mask || job_row.resync != want.resync
          || job_row.conflated != want.conflated || (want.pending && job_row.pos != want.pos))) begin
        view_ok = 1'b0;
      end
      if ((g_lane[c].u_lane.head_pop_r
          || (g_lane[c].u_lane.head_drop_r && !g_lane[c].u_lane.head_is_job_r))
          && head_row != rows_r[pop_slot_r]) begin
        view_ok = 1'b0;
      end
      if (count != '0 && g_lane[c].u_lane.head_slot_r != places_r[head]) begin
        view_ok = 1'b0;
      end
      if ((stage_pop_r || drop_pop_r) && g_lane[c].u_lane.pop_slot_r != pop_slot_r) begin
        view_ok = 1'b0;
      end
    end

    p_lane_view :
    assert property (@(posedge i_clk) disable iff (!active) view_ok);

    p_one_pending :
    assert property (@(posedge i_clk) disable iff (!active) one_ok);

    // No record outlives a marker on its slot
    p_marker_discards :
    assert property (@(posedge i_clk) disable iff (!active) fresh_ok);

    p_levels_kept :
    assert property (@(posedge i_clk) disable iff (!active) levels_ok);

    // A waiting record has seen a job since the last delivery of its slot
    p_seq_ahead :
    assert property (@(posedge i_clk) disable iff (!active) seq_ok);

    p_seq_stored :
    assert property (@(posedge i_clk) disable iff (!active) stored_ok);

    p_row_resync :
    assert property (@(posedge i_clk) disable iff (!active) resync_ok);

    p_staged_resync :
    assert property (@(posedge i_clk) disable iff (!active) !s0_valid[c] || !s0_resync
      || s0_mask == '1);

    // Staging progress. The lane may not stage in a job's arrival cycle, in
    // a commit on the head slot, or outside commit cycles while a marker is
    // unwritten here. Each live record counts the other cycles until it is
    // staged or discarded, and must not count past RECORD_BOUND. Cycles with
    // a staged record are left out unless COUNT_HELD is set, which suits an
    // arbiter that grants staged cores without delay.
    logic free;

    assign free = !i_job_valid && !(commit_r && commit_slot_r == places_r[head] && s0_valid[c])
        && !((|mark_pend) && !commit_r);

    logic [RECORD_WAIT_BITS-1:0] wait_r  [NUM_SLOTS];
    logic                        wait_ok;

    always_ff @(posedge i_clk) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!i_rst_n || i_init || !live[s]) begin
          wait_r[s] <= '0;
        end else if (free && (COUNT_HELD || !s0_valid[c])
            && wait_r[s] <= RECORD_WAIT_BITS'(RECORD_BOUND)) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end

    always_comb begin
      wait_ok = 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (wait_r[s] > RECORD_WAIT_BITS'(RECORD_BOUND)) begin
          wait_ok = 1'b0;
        end
      end
    end

    p_record_progress :
    assert property (@(posedge i_clk) disable iff (!active) wait_ok);

    // Head staging. While the core has a live record at the head of its
    // queue and nothing staged, it must stage within HEAD_BOUND cycles,
    // whatever the jobs do. A staging pop of a live record keeps the count
    // going until the record is loaded, and a pop of a discarded place or a
    // drop starts it again for the next record. Cycles without a commit while
    // a marker is unwritten here are not counted, because the marker takes
    // them, and p_mark_applied bounds those.
    logic                      head_live;
    logic                      head_loading;
    logic                      head_moved_on;
    logic [HEAD_WAIT_BITS-1:0] head_wait_r;

    assign head_live = (count != '0) && live[places_r[head]]
        && (rows_r[places_r[head]].pos == head);
    assign head_loading = stage_pop_r && live[pop_slot_r];
    assign head_moved_on = (head != head_prev_r) && !head_loading;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_init || s0_valid[c] || !(head_live || head_loading) || head_moved_on) begin
        head_wait_r <= '0;
      end else if (!((|mark_pend) && !commit_r) && head_wait_r <= HEAD_WAIT_BITS'(HEAD_BOUND)) begin
        head_wait_r <= head_wait_r + 1'b1;
      end
    end

    p_head_staged :
    assert property (@(posedge i_clk) disable iff (!active)
      head_wait_r <= HEAD_WAIT_BITS'(HEAD_BOUND));
  end

endmodule

`ifndef QM_FORMAL
bind tio_queue_mgr qm_props #(
  .NUM_CORES (NUM_CORES),
  .NUM_SLOTS (NUM_SLOTS),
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
`endif
