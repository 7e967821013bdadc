// One core's share of the queue manager, with its state memory, its ring of
// pending slots and its staged record. A job reads its slot's row in the cycle
// it arrives and commits in the next, and every cycle without a job arrival
// reads the row of the ring head for staging or for counting a drop. A drop
// writes nothing. A row that is pending but no longer owns its ring place reads
// as dropped, which leaves the other write of each period to markers and
// staging.
module tio_qm_lane
  import tio_pkg::mask_t;
#(
  parameter int unsigned NUM_SLOTS  = tio_pkg::NUM_SLOTS,
  parameter int unsigned RING_DEPTH = tio_pkg::RING_DEPTH,
  parameter int unsigned MARK_ITEMS = 4,
  parameter int unsigned SLOT_BITS  = $clog2(NUM_SLOTS),
  parameter int unsigned POS_BITS   = $clog2(RING_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Reset sweep
  input logic                 i_init,
  input logic [SLOT_BITS-1:0] i_init_addr,

  // Job arrival, row read
  input logic                 i_job_read,
  input logic [SLOT_BITS-1:0] i_job_read_slot,

  // Job commit, one cycle after arrival
  input logic  i_dec_valid,
  input mask_t i_dec_mask,
  input logic  i_dec_sub,
  input logic  i_dec_hit,

  // Markers not yet written in this core, oldest item first
  input  logic [MARK_ITEMS-1:0][SLOT_BITS-1:0] i_mark_slot,
  input  logic [MARK_ITEMS-1:0]                i_mark_enter,
  input  logic [MARK_ITEMS-1:0]                i_mark_pend,
  input  logic [MARK_ITEMS-1:0]                i_mark_fresh,
  input  logic [MARK_ITEMS-1:0]                i_mark_job_match,
  output logic [MARK_ITEMS-1:0]                o_mark_land,

  // Marker that arrived in the previous cycle
  input logic                 i_new_enter_valid,
  input logic [SLOT_BITS-1:0] i_new_enter_slot,
  input logic                 i_new_leave_valid,
  input logic [SLOT_BITS-1:0] i_new_leave_slot,

  // Staged record and grant
  input  logic                  i_grant,
  output logic                  o_staged,
  output logic  [SLOT_BITS-1:0] o_staged_slot,
  output mask_t                 o_staged_mask,
  output logic                  o_staged_conflated,
  output logic                  o_staged_resync,

  // Counter events
  output logic o_drop_inc,
  output logic o_conflation_inc
);

  // State row
  typedef struct packed {
    mask_t               mask;
    logic                resync;
    logic                conflated;
    logic                pending;
    logic [POS_BITS-1:0] pos;
  } row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  function automatic row_t marker_row(input logic enter);
    row_t row;
    row = '0;
    if (enter) begin
      row.mask   = '1;
      row.resync = 1'b1;
    end
    return row;
  endfunction

  // State memory
  logic                    ram_ren;
  logic   [ SLOT_BITS-1:0] ram_raddr;
  logic   [     ROW_W-1:0] ram_rdata;
  logic                    ram_wen;
  logic   [ SLOT_BITS-1:0] ram_waddr;
  row_t                    ram_wrow;
  row_t                    ram_row;

  // Ring
  logic   [ SLOT_BITS-1:0] ring_r             [RING_DEPTH];
  logic   [  POS_BITS-1:0] head_r;
  logic   [  POS_BITS-1:0] head_nxt;
  logic   [    POS_BITS:0] count_r;
  logic   [    POS_BITS:0] count_nxt;
  logic   [  POS_BITS-1:0] tail;
  logic                    ring_empty;
  logic                    ring_full;
  logic   [ SLOT_BITS-1:0] head_slot;

  // Staged record
  logic                    s0_valid_r;
  logic   [ SLOT_BITS-1:0] s0_slot_r;
  mask_t                   s0_mask_r;
  logic                    s0_conflated_r;
  logic                    s0_resync_r;
  logic                    s0_discard;

  // Other-side write of the last cycle, which the job read of that cycle missed
  logic                    owr_valid_r;
  logic   [ SLOT_BITS-1:0] owr_slot_r;
  logic                    owr_mark_r;
  logic                    owr_enter_r;
  row_t                    owr_row;

  // Job view of its row
  logic   [ SLOT_BITS-1:0] dec_slot_r;
  logic                    job_owr_hit;
  logic                    job_mark_hit;
  logic                    job_mark_enter;
  row_t                    job_row;
  logic   [  POS_BITS-1:0] job_offset;
  logic                    job_in_ring;
  logic                    job_live;
  logic                    job_lost;
  mask_t                   job_prev_mask;
  logic                    job_prev_resync;
  mask_t                   job_new_mask;

  // Job decision
  logic                    staged_hit;
  logic                    job_conflate;
  logic                    job_fresh;
  logic                    job_enqueue;
  logic                    job_direct;
  logic                    job_push;
  logic                    job_write;
  row_t                    job_wrow;

  // Head read and pops
  logic                    head_read;
  logic                    stage_pop;
  logic                    drop_pop;
  logic                    pop;
  logic                    head_pop_r;
  logic                    head_drop_r;
  logic                    head_is_job;
  logic                    head_is_job_r;
  logic   [ SLOT_BITS-1:0] head_slot_r;
  logic   [  POS_BITS-1:0] head_pos_r;

  // Head row, one cycle after its read
  logic   [MARK_ITEMS-1:0] head_mark_match;
  logic                    head_mark_hit;
  logic                    head_mark_old_hit;
  logic                    head_own_place;
  logic                    stage_load;
  logic                    drop_live;

  // Marker writes
  logic                    mark_busy;
  logic                    mark_write;
  logic   [MARK_ITEMS-1:0] mark_write_item;
  logic   [ SLOT_BITS-1:0] mark_write_slot;
  logic                    mark_write_enter;

  // Counter events
  logic                    drop_inc_r;
  logic                    conflation_inc_r;

  // Ring pointers
  assign tail        = head_r + count_r[POS_BITS-1:0];
  assign ring_empty  = count_r == '0;
  assign ring_full   = count_r == (POS_BITS + 1)'(RING_DEPTH);
  assign head_slot   = ring_r[head_r];

  // Job view of its row
  //
  // The row was read in the arrival cycle. Only a staging clear or a marker
  // can write in that cycle, so the missed write is rebuilt from its kind. A
  // marker not yet written in this core wins over both because it is older
  // than the job.
  assign ram_row     = row_t'(ram_rdata);
  assign owr_row     = owr_mark_r ? marker_row(owr_enter_r) : '0;
  assign job_owr_hit = owr_valid_r && (owr_slot_r == dec_slot_r);

  always_comb begin
    job_mark_hit   = 1'b0;
    job_mark_enter = 1'b0;
    for (int i = 0; i < MARK_ITEMS; i++) begin
      if (i_mark_pend[i] && i_mark_job_match[i]) begin
        job_mark_hit   = 1'b1;
        job_mark_enter = i_mark_enter[i];
      end
    end
  end

  always_comb begin
    if (job_mark_hit) begin
      job_row = marker_row(job_mark_enter);
    end else if (job_owr_hit) begin
      job_row = owr_row;
    end else begin
      job_row = ram_row;
    end
  end

  // A pending row whose ring place has been taken by another slot or popped
  // was dropped. The slot compare cannot alias, because a newer push of this
  // slot would have rewritten the row.
  assign job_offset = job_row.pos - head_r;
  assign job_in_ring = ({1'b0, job_offset} < count_r) && (ring_r[job_row.pos] == dec_slot_r);
  assign job_live = job_row.pending && job_in_ring;
  assign job_lost = job_row.pending && !job_in_ring;
  assign job_prev_mask = job_lost ? '1 : job_row.mask;
  assign job_prev_resync = job_lost || job_row.resync;
  assign job_new_mask = job_prev_mask | i_dec_mask;

  // Job decision
  assign s0_discard = s0_valid_r && !i_grant
      && ((i_new_enter_valid && (i_new_enter_slot == s0_slot_r))
      || (i_new_leave_valid && (i_new_leave_slot == s0_slot_r)));
  assign staged_hit = i_dec_valid && s0_valid_r && !i_grant && !s0_discard
      && (s0_slot_r == dec_slot_r);
  assign job_conflate = i_dec_valid && !staged_hit && job_live;
  assign job_fresh = i_dec_valid && !staged_hit && !job_live;
  assign job_enqueue = job_fresh && i_dec_sub && (i_dec_hit || job_prev_resync);
  assign job_direct = job_enqueue && !s0_valid_r && ring_empty;
  assign job_push = job_enqueue && !job_direct;
  assign job_write = i_dec_valid && !staged_hit;

  always_comb begin
    job_wrow = '0;
    if (job_live) begin
      job_wrow.mask      = job_row.mask | i_dec_mask;
      job_wrow.resync    = job_row.resync;
      job_wrow.conflated = 1'b1;
      job_wrow.pending   = 1'b1;
      job_wrow.pos       = job_row.pos;
    end else if (!job_direct) begin
      job_wrow.mask    = job_new_mask;
      job_wrow.resync  = job_prev_resync;
      job_wrow.pending = job_push;
      job_wrow.pos     = job_push ? tail : '0;
    end
  end

  // Head read and pops
  //
  // The head row is read in every cycle without a job arrival. A staging pop
  // comes before a job committing in the same cycle, so that job sees the
  // freed place. It waits a cycle when that job is on the head slot, so the
  // job folds into the row first. Pops also wait while a marker is
  // unwritten here, which gives the marker the next free write. So no write
  // overlaps a read whose row is used, except that of a job on the drop victim,
  // and such a victim is always dead.
  assign mark_busy = |i_mark_pend;
  assign head_read = !i_init && !i_job_read && !ring_empty;
  assign head_is_job = i_dec_valid && (dec_slot_r == head_slot);
  assign stage_pop = head_read && (!s0_valid_r || i_grant) && !head_pop_r && !mark_busy
      && !head_is_job;
  assign drop_pop = job_push && ring_full && !stage_pop;
  assign pop = stage_pop || drop_pop;
  assign head_nxt = head_r + POS_BITS'(pop);
  assign count_nxt = count_r + (POS_BITS + 1)'(job_push) - (POS_BITS + 1)'(pop);

  // Head row
  //
  // A staging sees every marker that is not written yet, including one that
  // arrived in its pop cycle, which discards the record. A drop comes before
  // that marker and is counted if the record was live. A marker on the slot
  // makes the entry dead, so its contents are never needed.
  always_comb begin
    head_mark_hit     = 1'b0;
    head_mark_old_hit = 1'b0;
    for (int i = 0; i < MARK_ITEMS; i++) begin
      head_mark_match[i] = i_mark_pend[i] && (i_mark_slot[i] == head_slot_r);
      if (head_mark_match[i]) begin
        head_mark_hit = 1'b1;
        if (!i_mark_fresh[i]) begin
          head_mark_old_hit = 1'b1;
        end
      end
    end
  end

  assign head_own_place = ram_row.pending && (ram_row.pos == head_pos_r);
  assign stage_load = head_pop_r && !head_mark_hit && head_own_place;
  assign drop_live = head_drop_r && !head_is_job_r && !head_mark_old_hit && head_own_place;

  // Marker writes, oldest first
  always_comb begin
    mark_write_item  = '0;
    mark_write_slot  = '0;
    mark_write_enter = 1'b0;
    for (int i = MARK_ITEMS - 1; i >= 0; i--) begin
      if (i_mark_pend[i]) begin
        mark_write_item = '0;
        mark_write_item[i] = 1'b1;
        mark_write_slot = i_mark_slot[i];
        mark_write_enter = i_mark_enter[i];
      end
    end
  end

  assign mark_write = !i_init && !i_dec_valid && !stage_load && mark_busy;

  always_comb begin
    for (int i = 0; i < MARK_ITEMS; i++) begin
      o_mark_land[i] = (job_write && i_mark_job_match[i]) || (mark_write && mark_write_item[i]);
    end
  end

  // State memory ports
  assign ram_ren   = i_job_read || head_read;
  assign ram_raddr = i_job_read ? i_job_read_slot : head_slot;

  always_comb begin
    ram_wen   = 1'b1;
    ram_waddr = i_init_addr;
    ram_wrow  = '0;
    if (i_init) begin
      ram_waddr = i_init_addr;
    end else if (job_write) begin
      ram_waddr = dec_slot_r;
      ram_wrow  = job_wrow;
    end else if (stage_load) begin
      ram_waddr = head_slot_r;
    end else if (mark_write) begin
      ram_waddr = mark_write_slot;
      ram_wrow  = marker_row(mark_write_enter);
    end else begin
      ram_wen = 1'b0;
    end
  end

  tio_ram_1r1w #(
    .DEPTH(NUM_SLOTS),
    .WIDTH(ROW_W)
  ) u_state (
    .i_clk  (i_clk),
    .i_ren  (ram_ren),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata),
    .i_wen  (ram_wen),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wrow)
  );

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r             <= '0;
      count_r            <= '0;
      s0_valid_r         <= 1'b0;
      head_pop_r         <= 1'b0;
      head_drop_r        <= 1'b0;
      owr_valid_r        <= 1'b0;
      drop_inc_r         <= 1'b0;
      conflation_inc_r   <= 1'b0;
    end else begin
      head_r           <= head_nxt;
      count_r          <= count_nxt;
      head_pop_r       <= stage_pop;
      head_drop_r      <= drop_pop;
      owr_valid_r      <= !i_init && !job_write && (stage_load || mark_write);
      drop_inc_r       <= drop_live;
      conflation_inc_r <= staged_hit || job_conflate;

      if (stage_load || job_direct) begin
        s0_valid_r <= 1'b1;
      end else if (i_grant || s0_discard) begin
        s0_valid_r <= 1'b0;
      end
    end
  end

  // Ring places, not reset
  always_ff @(posedge i_clk) begin
    if (job_push) begin
      ring_r[tail] <= dec_slot_r;
    end
  end

  // Staged record contents, not reset
  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      s0_slot_r      <= head_slot_r;
      s0_mask_r      <= ram_row.mask;
      s0_conflated_r <= ram_row.conflated;
      s0_resync_r    <= ram_row.resync;
    end else if (job_direct) begin
      s0_slot_r      <= dec_slot_r;
      s0_mask_r      <= job_new_mask;
      s0_conflated_r <= 1'b0;
      s0_resync_r    <= job_prev_resync;
    end else if (staged_hit) begin
      s0_mask_r      <= s0_mask_r | i_dec_mask;
      s0_conflated_r <= 1'b1;
    end
  end

  // Each lane keeps its own copy of the job slot, which the commit logic
  // compares in many places, so that the top does not drive all lanes.
  always_ff @(posedge i_clk) begin
    if (i_job_read) begin
      dec_slot_r <= i_job_read_slot;
    end
  end

  // Head read and write trail, not reset
  always_ff @(posedge i_clk) begin
    head_slot_r   <= head_slot;
    head_pos_r    <= head_r;
    head_is_job_r <= head_is_job;
    owr_slot_r    <= ram_waddr;
    owr_mark_r    <= !stage_load;
    owr_enter_r   <= mark_write_enter;
  end

  // Outputs
  assign o_staged           = s0_valid_r;
  assign o_staged_slot      = s0_slot_r;
  assign o_staged_mask      = s0_mask_r;
  assign o_staged_conflated = s0_conflated_r;
  assign o_staged_resync    = s0_resync_r;
  assign o_drop_inc         = drop_inc_r;
  assign o_conflation_inc   = conflation_inc_r;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_ring_power_of_two : assert (RING_DEPTH == (1 << POS_BITS));
  end

  a_clear_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && !job_row.pending |-> !job_row.conflated);

  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (POS_BITS + 1)'(RING_DEPTH));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push && ring_full |-> pop);

  a_grant_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> s0_valid_r);

  a_stage_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop_r |-> !s0_valid_r && !i_dec_valid);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stage_load && job_direct));

  a_head_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_pop_r || head_drop_r) |-> !i_dec_valid);

  a_restage_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_pop |=> !stage_pop);

  a_job_not_after_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_read |-> !i_dec_valid);

  a_direct_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_direct |-> !head_pop_r && !stage_pop);
`endif

endmodule
