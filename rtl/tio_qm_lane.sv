// One core's share of the queue manager, with its state memory, its queue of
// pending slots and its staged record. A job reads its slot's row in the cycle
// it arrives and commits in the next. Every cycle without a job arrival reads
// the row of the queue head, for staging or to learn whether a drop took a
// live record, and a live drop writes its row in the following cycle, so a
// row's pending bit alone says whether the slot holds a live queue place. The
// queue is a FIFO of slot numbers in a small memory that is only read ahead of
// its head.
module tio_qm_lane
  import tio_pkg::mask_t;
#(
  parameter int unsigned NUM_SLOTS  = tio_pkg::NUM_SLOTS,
  parameter int unsigned RING_DEPTH = tio_pkg::RING_DEPTH,
  parameter int unsigned MARK_ITEMS = 4,
  parameter bit          RING_MACRO = (RING_DEPTH >= 32),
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

  // An enter marker and a drop leave the same row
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
  logic                   ram_ren;
  logic  [ SLOT_BITS-1:0] ram_raddr;
  logic  [     ROW_W-1:0] ram_rdata;
  logic                   ram_wen;
  logic  [ SLOT_BITS-1:0] ram_waddr;
  row_t                   ram_wrow;
  row_t                   ram_row;

  // Queue pointers and memory
  logic  [  POS_BITS-1:0] head_r;
  logic  [  POS_BITS-1:0] head_nxt;
  logic  [    POS_BITS:0] count_r;
  logic  [    POS_BITS:0] count_nxt;
  logic  [  POS_BITS-1:0] tail;
  logic                   ring_empty;
  logic                   ring_full;
  logic                   ring_ren;
  logic  [  POS_BITS-1:0] ring_raddr;
  logic  [ SLOT_BITS-1:0] ring_rdata;

  // Head slot, held ahead of the memory
  logic  [ SLOT_BITS-1:0] head_slot_r;
  logic                   next_written_r;
  logic                   head_load;
  logic                   head_from_job;

  // Staged record
  logic                   s0_valid_r;
  logic  [ SLOT_BITS-1:0] s0_slot_r;
  mask_t                  s0_mask_r;
  logic                   s0_conflated_r;
  logic                   s0_resync_r;
  logic                   s0_discard;

  // Other-side write in the arrival cycle, which the job read missed
  logic                   owr_hit_nxt;
  logic                   owr_hit_r;
  logic                   owr_ones_r;
  row_t                   owr_row;

  // Job view of its row
  logic  [ SLOT_BITS-1:0] dec_slot_r;
  logic                   job_mark_hit;
  logic                   job_mark_enter;
  row_t                   job_row;
  logic                   job_live;
  mask_t                  job_new_mask;

  // Job decision
  logic                   staged_hit;
  logic                   job_conflate;
  logic                   job_fresh;
  logic                   job_enqueue;
  logic                   job_direct;
  logic                   job_push;
  logic                   job_write;
  row_t                   job_wrow;

  // Head read and pops
  logic                   head_read;
  logic                   head_is_job;
  logic                   pop_ready;
  logic                   stage_pop;
  logic                   job_head;
  logic                   job_pop;
  logic                   job_stage;
  logic                   drop_pop;
  logic                   pop;
  logic                   pop_r;
  logic                   head_pop_r;
  logic                   head_drop_r;
  logic                   head_is_job_r;
  logic  [ SLOT_BITS-1:0] pop_slot_r;

  // Popped head row, one cycle after its read
  logic  [MARK_ITEMS-1:0] head_mark_match;
  logic                   head_mark_hit;
  logic                   head_mark_old_hit;
  logic                   head_own_place;
  logic                   stage_load;
  logic                   drop_live;
  logic                   drop_write;

  // Marker writes
  logic                   mark_busy;
  logic                   mark_write;
  logic  [MARK_ITEMS-1:0] mark_write_item;
  logic  [ SLOT_BITS-1:0] mark_write_slot;
  logic                   mark_write_enter;

  // Counter events
  logic                   drop_inc_r;
  logic                   conflation_inc_r;

  // Queue pointers
  assign tail       = head_r + count_r[POS_BITS-1:0];
  assign ring_empty = count_r == '0;
  assign ring_full  = count_r == (POS_BITS + 1)'(RING_DEPTH);

  // Job view of its row
  //
  // The row was read in the arrival cycle, whose write can only be a staging
  // clear, a drop or a marker. Those write a clear row or the all-ones resync
  // row, so one bit rebuilds the missed write. A marker not yet written in
  // this core wins over both because it is older than the job.
  assign ram_row    = row_t'(ram_rdata);
  assign owr_row    = marker_row(owr_ones_r);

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
    end else if (owr_hit_r) begin
      job_row = owr_row;
    end else begin
      job_row = ram_row;
    end
  end

  assign job_live = job_row.pending;
  assign job_new_mask = job_row.mask | i_dec_mask;

  // Job decision
  assign s0_discard = s0_valid_r && !i_grant
      && ((i_new_enter_valid && (i_new_enter_slot == s0_slot_r))
      || (i_new_leave_valid && (i_new_leave_slot == s0_slot_r)));
  assign staged_hit = i_dec_valid && s0_valid_r && !i_grant && !s0_discard
      && (s0_slot_r == dec_slot_r);
  assign job_conflate = i_dec_valid && !staged_hit && job_live;
  assign job_fresh = i_dec_valid && !staged_hit && !job_live;
  assign job_enqueue = job_fresh && i_dec_sub && (i_dec_hit || job_row.resync);
  assign job_direct = job_enqueue && !s0_valid_r && ring_empty;
  assign job_push = job_enqueue && !job_direct;
  assign job_write = i_dec_valid && !staged_hit;

  always_comb begin
    job_wrow = '0;
    if (job_live) begin
      if (!job_stage) begin
        job_wrow.mask      = job_new_mask;
        job_wrow.resync    = job_row.resync;
        job_wrow.conflated = 1'b1;
        job_wrow.pending   = 1'b1;
        job_wrow.pos       = job_row.pos;
      end
    end else if (!job_direct) begin
      job_wrow.mask    = job_new_mask;
      job_wrow.resync  = job_row.resync;
      job_wrow.pending = job_push;
      job_wrow.pos     = job_push ? tail : '0;
    end
  end

  // Head read and pops
  //
  // A staging pop comes before a job committing in the same cycle, so that
  // job sees the freed place. When that job is on the head slot, the job
  // pops the head itself: it stages the record it folds into, or drops a
  // place that a marker left behind. It stages only into an empty staged
  // register, which keeps the grant off the staged record's load, but drops
  // a place also when the staged record is granted. Outside commit cycles a
  // staging waits while a marker is unwritten here, because the marker
  // takes that cycle's write. Markers may come in consecutive cycles, so a
  // wait in commit cycles as well could hold stagings for as long as
  // markers keep coming. Stagings never follow a pop directly, because the
  // head is only prefetched one place ahead. A drop is a pop by a push into
  // a full queue.
  assign mark_busy = |i_mark_pend;
  assign head_read = !i_init && !i_job_read && !ring_empty;
  assign head_is_job = i_dec_valid && (dec_slot_r == head_slot_r);
  assign pop_ready = head_read && !pop_r && !(mark_busy && !i_dec_valid);
  assign stage_pop = pop_ready && !head_is_job && (!s0_valid_r || i_grant);
  assign job_head = job_live && (job_row.pos == head_r);
  assign job_pop = pop_ready && head_is_job && (!s0_valid_r || (i_grant && !job_head));
  assign job_stage = job_pop && job_head;
  assign drop_pop = job_push && ring_full && !stage_pop && !job_pop;
  assign pop = stage_pop || job_pop || drop_pop;
  assign head_nxt = head_r + POS_BITS'(pop);
  assign count_nxt = count_r + (POS_BITS + 1)'(job_push) - (POS_BITS + 1)'(pop);

  // Queue memory
  //
  // The memory reads the place after the head in every cycle that holds two
  // or more slots, from the registered pointers. A push into that place is
  // not read back in the next cycle, because the job register still holds
  // the slot then. The read port never meets the write port, since the tail
  // is the place after the head only when one slot is queued.
  assign ring_ren = count_r > (POS_BITS + 1)'(1);
  assign ring_raddr = head_r + POS_BITS'(1);

  tio_ram_1r1w #(
    .DEPTH    (RING_DEPTH),
    .WIDTH    (SLOT_BITS),
    .USE_MACRO(RING_MACRO)
  ) u_ring (
    .i_clk  (i_clk),
    .i_ren  (ring_ren),
    .i_raddr(ring_raddr),
    .o_rdata(ring_rdata),
    .i_wen  (job_push),
    .i_waddr(tail),
    .i_wdata(dec_slot_r)
  );

  assign head_from_job = (count_r <= (POS_BITS + 1)'(1)) || next_written_r;
  assign head_load     = pop || (ring_empty && job_push);

  // Popped head row
  //
  // A staging sees every marker that is not written yet, including one that
  // arrived in its pop cycle, which discards the record. A drop comes before
  // a marker of its own commit cycle, so only older markers make the victim
  // dead, and a live victim with any marker pending is left to that marker's
  // write. A victim on the committing job's slot is always dead, because a
  // live one would have taken the job as a conflation.
  always_comb begin
    head_mark_hit     = 1'b0;
    head_mark_old_hit = 1'b0;
    for (int i = 0; i < MARK_ITEMS; i++) begin
      head_mark_match[i] = i_mark_pend[i] && (i_mark_slot[i] == pop_slot_r);
      if (head_mark_match[i]) begin
        head_mark_hit = 1'b1;
        if (!i_mark_fresh[i]) begin
          head_mark_old_hit = 1'b1;
        end
      end
    end
  end

  assign head_own_place = ram_row.pending && (POS_BITS'(ram_row.pos + 1'b1) == head_r);
  assign stage_load = head_pop_r && !head_mark_hit && head_own_place;
  assign drop_live = head_drop_r && !head_is_job_r && !head_mark_old_hit && head_own_place;
  assign drop_write = drop_live && !head_mark_hit;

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

  assign mark_write = !i_init && !i_dec_valid && !stage_load && !drop_write && mark_busy;

  always_comb begin
    for (int i = 0; i < MARK_ITEMS; i++) begin
      o_mark_land[i] = (job_write && i_mark_job_match[i]) || (mark_write && mark_write_item[i]);
    end
  end

  // State memory ports
  assign ram_ren   = i_job_read || head_read;
  assign ram_raddr = i_job_read ? i_job_read_slot : head_slot_r;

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
      ram_waddr = pop_slot_r;
    end else if (drop_write) begin
      ram_waddr = pop_slot_r;
      ram_wrow  = marker_row(1'b1);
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

  // A job never arrives in a commit cycle, so the write of its arrival cycle
  // is a staging clear, a drop or a marker. The slot compares are made per
  // source to keep them off the write select.
  assign owr_hit_nxt = i_job_read
      && (((stage_load || drop_write) && (pop_slot_r == i_job_read_slot))
      || (mark_write && (mark_write_slot == i_job_read_slot)));

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r           <= '0;
      count_r          <= '0;
      next_written_r   <= 1'b0;
      s0_valid_r       <= 1'b0;
      pop_r            <= 1'b0;
      head_pop_r       <= 1'b0;
      head_drop_r      <= 1'b0;
      owr_hit_r        <= 1'b0;
      drop_inc_r       <= 1'b0;
      conflation_inc_r <= 1'b0;
    end else begin
      head_r           <= head_nxt;
      count_r          <= count_nxt;
      next_written_r   <= job_push && (count_r == (POS_BITS + 1)'(1));
      pop_r            <= pop;
      head_pop_r       <= stage_pop;
      head_drop_r      <= drop_pop;
      owr_hit_r        <= owr_hit_nxt;
      drop_inc_r       <= drop_live;
      conflation_inc_r <= staged_hit || job_conflate;

      if (stage_load || job_direct || job_stage) begin
        s0_valid_r <= 1'b1;
      end else if (i_grant || s0_discard) begin
        s0_valid_r <= 1'b0;
      end
    end
  end

  // Head slot, not reset
  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_slot_r <= head_from_job ? dec_slot_r : ring_rdata;
    end
  end

  // Staged record contents, not reset
  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      s0_slot_r      <= pop_slot_r;
      s0_mask_r      <= ram_row.mask;
      s0_conflated_r <= ram_row.conflated;
      s0_resync_r    <= ram_row.resync;
    end else if (job_direct) begin
      s0_slot_r      <= dec_slot_r;
      s0_mask_r      <= job_new_mask;
      s0_conflated_r <= 1'b0;
      s0_resync_r    <= job_row.resync;
    end else if (job_stage) begin
      s0_slot_r      <= dec_slot_r;
      s0_mask_r      <= job_new_mask;
      s0_conflated_r <= 1'b1;
      s0_resync_r    <= job_row.resync;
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

  // Pop and write trail, not reset
  always_ff @(posedge i_clk) begin
    pop_slot_r    <= head_slot_r;
    head_is_job_r <= head_is_job;
    owr_ones_r    <= drop_write || (mark_write && mark_write_enter);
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

  // Reference copy of the queue
  logic [SLOT_BITS-1:0] ref_ring_r [RING_DEPTH];
  logic [ POS_BITS-1:0] ref_offset;

  always_ff @(posedge i_clk) begin
    if (job_push) begin
      ref_ring_r[tail] <= dec_slot_r;
    end
  end

  assign ref_offset = job_row.pos - head_r;

  a_pending_owns_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && job_row.pending |->
      ({1'b0, ref_offset} < count_r) && (ref_ring_r[job_row.pos] == dec_slot_r));

  a_head_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ring_empty |-> head_slot_r == ref_ring_r[head_r]);

  a_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && !head_from_job |-> ring_rdata == ref_ring_r[ring_raddr]);

  a_ring_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ring_ren && job_push && (tail == ring_raddr)));

  a_job_read_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_read && ram_wen && !i_init && (ram_waddr == i_job_read_slot) |-> owr_hit_nxt);

  a_head_read_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_read && ram_wen && !i_init && (ram_waddr == head_slot_r) |-> !stage_pop
      && (!drop_pop || head_is_job));

  a_clear_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && !job_row.pending |-> !job_row.conflated);

  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (POS_BITS + 1)'(RING_DEPTH));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push && ring_full |-> pop);

  a_pop_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |=> !pop);

  a_grant_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> s0_valid_r);

  a_stage_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop_r |-> !s0_valid_r && !i_dec_valid);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {stage_load, job_direct, job_stage}
  ));

  a_job_stage_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_stage |-> (ref_ring_r[head_r] == dec_slot_r) && !job_mark_hit && !s0_valid_r);

  a_head_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_pop_r || head_drop_r) |-> !i_dec_valid);

  a_drop_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_write |-> !i_init && !i_dec_valid && !head_pop_r);

  a_drop_victim_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_pop |-> head_read);

  a_job_not_after_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_read |-> !i_dec_valid);

  a_direct_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_direct |-> !head_pop_r && !stage_pop);

  // Cover points
  c_conflate_on_dequeue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && i_grant && (s0_slot_r == dec_slot_r));

  c_drop_with_enqueue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_push && drop_pop ##1 drop_write);

  c_drop_write_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_write && i_job_read && (i_job_read_slot == pop_slot_r));

  c_ring_full_push :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_push && ring_full);

  c_direct_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_direct);

  c_dead_place_at_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_drop_r && !drop_live);

  c_job_stages_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_stage);

  c_job_pops_dead_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_pop && !job_stage);
`endif

endmodule
