// Batch coalescer.
// Each beat is looked up in the dirty list of the open batch, which gives the
// sides already touched for the shadow and the slot's operand ring entry.
// Every mapped event rewrites its slot's entry in full when its shadow result
// arrives, and every beat rewrites the batch's seq and markers, so a closed
// batch leaves its final state in first-touch order for the drain. The drain
// sees each closed batch a cycle after the ring write, and takes a one-slot
// batch from a register of the shadow result when it is idle.
module tio_coalescer
  import tio_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_ev_valid,
  // The event's book fields reach the rings through the shadow result
  /* verilator lint_off UNUSEDSIGNAL */
  input  event_t                       i_ev,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         [NUM_SIDES-1:0] o_touched,
  input  logic                         i_upd_valid,
  input  upd_t                         i_upd,
  output logic                         o_space_ok,
  output logic                         o_job_valid,
  output kset_t                        o_job_kset,
  output side_levels_t                 o_job_bid,
  output side_levels_t                 o_job_ask,
  output logic                         o_hdr_valid,
  output job_hdr_t                     o_hdr,
  output logic                         o_mark_valid,
  output marker_t                      o_mark,
  input  logic                         i_mark_free,
  input  logic                         i_mark_gap,
  output logic                         o_split_inc
);

  localparam int unsigned LIST_POS_W = $clog2(DIRTY_DEPTH);
  localparam int unsigned LIST_CNT_W = $clog2(DIRTY_DEPTH + 1);
  localparam int unsigned RING_IDX_W = OPRING_PTR_W;
  localparam int unsigned RING_CNT_W = $clog2(OPRING_DEPTH + 1);
  localparam int unsigned DESC_IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned SIDE_LEVELS_W = KERNEL_LEVELS * QTY_W;
  localparam int unsigned OPERAND_W = 2 + KSET_W + 2 * SIDE_LEVELS_W;
  localparam int unsigned HEADER_W = SLOT_W + INSTR_W + MASK_W;
  localparam int unsigned BATCH_W = $bits(marker_t) + SEQ_W;
  localparam int unsigned RING_FREE_MIN = OPRING_DEPTH - INGRESS_HEADROOM;
  localparam int unsigned DESC_FREE_MIN = DESC_DEPTH - INGRESS_HEADROOM - 1;

  function automatic logic [RING_IDX_W-1:0] ring_add(input logic [RING_IDX_W-1:0] base,
                                                     input logic [LIST_POS_W-1:0] offset);
    logic [RING_IDX_W:0] sum;
    sum = {1'b0, base} + (RING_IDX_W + 1)'(offset);
    if (sum >= (RING_IDX_W + 1)'(OPRING_DEPTH)) begin
      sum -= (RING_IDX_W + 1)'(OPRING_DEPTH);
    end
    return sum[RING_IDX_W-1:0];
  endfunction

  function automatic logic [DESC_IDX_W-1:0] desc_inc(input logic [DESC_IDX_W-1:0] idx);
    return (idx == DESC_IDX_W'(DESC_DEPTH - 1)) ? '0 : idx + 1'b1;
  endfunction

  // Dirty list
  logic    [DIRTY_DEPTH-1:0][   SLOT_W-1:0] list_slot_r;
  logic    [DIRTY_DEPTH-1:0][NUM_SIDES-1:0] list_sides_r;
  logic    [ LIST_CNT_W-1:0]                list_count_r;
  logic    [ LIST_CNT_W-1:0]                list_count_nxt;
  logic    [ LIST_CNT_W-1:0]                list_base;
  logic    [ LIST_CNT_W-1:0]                count_after;
  logic    [DIRTY_DEPTH-1:0]                match;
  logic                                     hit;
  logic    [ LIST_POS_W-1:0]                hit_pos;
  logic    [  NUM_SIDES-1:0]                hit_sides;
  logic    [  NUM_SIDES-1:0]                side_bit;

  // Beat
  logic                                     ev_mapped;
  logic                                     ev_last;
  logic                                     ev_has_mark;
  logic                                     new_slot;
  logic                                     split;
  logic                                     close_jobs;
  logic                                     mark_entry;
  logic                                     entry_first;
  logic    [ RING_IDX_W-1:0]                entry_idx;
  marker_t                                  mark_cur;
  marker_t                                  mark_new;
  logic    [  NUM_SIDES-1:0]                touched_r;

  // Open batch
  marker_t                                  mark_open_r;
  logic    [ RING_IDX_W-1:0]                open_first_r;
  logic    [ RING_IDX_W-1:0]                open_first_nxt;
  logic    [ RING_IDX_W-1:0]                alloc_ptr_r;
  logic    [ RING_IDX_W-1:0]                alloc_ptr_inc;
  logic    [ RING_IDX_W-1:0]                alloc_ptr_nxt;
  logic    [ DESC_IDX_W-1:0]                open_desc_r;
  logic    [ DESC_IDX_W-1:0]                open_desc_nxt;
  logic    [ DESC_IDX_W-1:0]                seq_waddr;
  logic                                     ring_alloc;
  logic    [            1:0]                desc_alloc;
  logic                                     ready_valid;
  logic    [ RING_IDX_W-1:0]                ready_ptr;
  logic                                     bypass_ok;

  // Beat pipeline up to the shadow result
  logic                                     p1_valid_r;
  logic                                     p1_mapped_r;
  logic                                     p1_write_r;
  logic                                     p1_job_r;
  logic                                     p1_first_r;
  logic    [ RING_IDX_W-1:0]                p1_idx_r;
  logic                                     p1_split_r;
  logic                                     p1_ready_valid_r;
  logic    [ RING_IDX_W-1:0]                p1_ready_ptr_r;
  logic                                     p1_bypass_ok_r;
  logic                                     p1_opens_r;
  logic                                     p1_opens_mark_r;
  logic                                     p1_late_mark_r;
  logic    [ RING_IDX_W-1:0]                p1_open_first_r;
  logic                                     p1_bypass_mark_r;
  logic                                     p2_bypass_mark_r;
  logic                                     p2_valid_r;
  logic                                     p2_mapped_r;
  logic                                     p2_write_r;
  logic                                     p2_job_r;
  logic                                     p2_first_r;
  logic    [ RING_IDX_W-1:0]                p2_idx_r;
  logic                                     p2_ready_valid_r;
  logic    [ RING_IDX_W-1:0]                p2_ready_ptr_r;
  logic                                     p2_bypass_ok_r;

  // Drain inputs, a cycle after the ring write
  logic                                     p3_ready_valid_r;
  logic    [ RING_IDX_W-1:0]                p3_ready_ptr_r;
  logic                                     p3_hint_valid_r;
  logic    [ RING_IDX_W-1:0]                p3_hint_idx_r;
  logic                                     p3_bypass_ok_r;
  logic                                     p3_bypass_mark_r;
  kset_t                                    bypass_kset_r;
  side_levels_t                             bypass_bid_r;
  side_levels_t                             bypass_ask_r;

  // Marker flags
  logic                                     opens_batch;
  logic                                     late_mark;
  logic                                     flag_wen;
  logic    [ RING_IDX_W-1:0]                flag_waddr;
  logic                                     flag_rdata;

  // Memories
  logic                                     operand_ren;
  logic    [ RING_IDX_W-1:0]                operand_raddr;
  logic    [  OPERAND_W-1:0]                operand_rdata;
  logic    [  OPERAND_W-1:0]                operand_wdata;
  logic                                     header_ren;
  logic    [ RING_IDX_W-1:0]                header_raddr;
  logic    [   HEADER_W-1:0]                header_rdata;
  logic    [   HEADER_W-1:0]                header_wdata;
  logic    [    BATCH_W-1:0]                batch_wdata;
  logic                                     seq_ren;
  logic    [ DESC_IDX_W-1:0]                seq_raddr;
  logic    [    BATCH_W-1:0]                seq_rdata;

  // Occupancy
  logic                                     ring_free;
  logic                                     ring_alloc_r;
  logic    [            1:0]                desc_alloc_r;
  logic                                     desc_free;
  logic    [ RING_CNT_W-1:0]                ring_used_r;
  logic    [ DESC_CNT_W-1:0]                desc_used_r;
  logic                                     space_ok_r;

  assign ev_mapped   = i_ev_valid && i_ev.mapped;
  assign ev_last     = i_ev_valid && i_ev.last;
  assign ev_has_mark = i_ev_valid && (i_ev.marker.enter_valid || i_ev.marker.leave_valid);
  assign side_bit    = (i_ev.side == SIDE_ASK) ? 2'b10 : 2'b01;

  // Membership
  always_comb begin
    hit_pos   = '0;
    hit_sides = '0;
    for (int unsigned pos = 0; pos < DIRTY_DEPTH; pos++) begin
      match[pos] = ev_mapped && LIST_CNT_W'(pos) < list_count_r && list_slot_r[pos] == i_ev.slot;
      if (match[pos]) begin
        hit_pos |= LIST_POS_W'(pos);
        hit_sides |= list_sides_r[pos];
      end
    end
  end

  assign hit            = |match;
  assign new_slot       = ev_mapped && !hit;
  assign split          = new_slot && list_count_r == LIST_CNT_W'(DIRTY_DEPTH);

  // List update
  assign list_base      = split ? '0 : list_count_r;
  assign count_after    = list_base + LIST_CNT_W'(new_slot);
  assign list_count_nxt = ev_last ? '0 : count_after;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r <= '0;
    end else if (i_ev_valid) begin
      list_count_r <= list_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned pos = 0; pos < DIRTY_DEPTH; pos++) begin
      if (new_slot && list_base == LIST_CNT_W'(pos)) begin
        list_slot_r[pos]  <= i_ev.slot;
        list_sides_r[pos] <= side_bit;
      end else if (match[pos]) begin
        list_sides_r[pos] <= list_sides_r[pos] | side_bit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touched_r <= '0;
    end else begin
      touched_r <= hit ? hit_sides : '0;
    end
  end

  assign o_touched  = touched_r;

  // Markers
  //
  // Markers go ahead of every job of the batch whose beat carries them, on
  // whichever beat they arrive. Markers on a beat without an event, while the
  // list is still empty, get a ring entry of their own at once, because map
  // calls between batches can send several of them before the next event. A
  // later set is kept for the open batch and written with its seq. A
  // splitting beat starts a new batch, so the markers gathered so far stay
  // with the batch being split off.
  assign mark_entry = ev_has_mark && !ev_mapped && list_count_r == '0;
  assign mark_cur   = (ev_has_mark && !mark_entry) ? i_ev.marker : mark_open_r;
  assign mark_new   = split ? (ev_has_mark ? i_ev.marker : '0) : mark_cur;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_open_r <= '0;
    end else if (i_ev_valid) begin
      mark_open_r <= ev_last ? '0 : mark_new;
    end
  end

  // Ring entry of the beat
  assign alloc_ptr_inc = (alloc_ptr_r == RING_IDX_W'(OPRING_DEPTH - 1)) ? '0 : alloc_ptr_r + 1'b1;
  assign entry_idx = hit ? ring_add(open_first_r, hit_pos) : alloc_ptr_r;
  assign entry_first = hit ? hit_pos == '0 : list_base == '0;

  // Batch release
  assign close_jobs = ev_last && count_after != '0;
  assign ring_alloc = new_slot || mark_entry;
  assign alloc_ptr_nxt = ring_alloc ? alloc_ptr_inc : alloc_ptr_r;
  assign ready_valid = split || close_jobs || mark_entry;
  assign ready_ptr = (ev_last || mark_entry) ? alloc_ptr_nxt : alloc_ptr_r;
  assign bypass_ok = close_jobs && ev_mapped && !split && count_after == LIST_CNT_W'(1);

  always_comb begin
    open_first_nxt = open_first_r;
    if (ev_last || mark_entry) begin
      open_first_nxt = alloc_ptr_nxt;
    end else if (split) begin
      open_first_nxt = alloc_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r  <= '0;
      open_first_r <= '0;
    end else begin
      alloc_ptr_r  <= alloc_ptr_nxt;
      open_first_r <= open_first_nxt;
    end
  end

  // Batch seq and markers
  //
  // Every beat writes its seq and the batch's markers into the open batch's
  // entry, so the entry ends with the closing beat's seq. A split batch keeps
  // the seq of the beat before the split, because the splitting beat writes
  // the next entry.
  assign seq_waddr   = split ? desc_inc(open_desc_r) : open_desc_r;
  assign batch_wdata = {mark_entry ? i_ev.marker : mark_new, i_ev.seq};
  assign desc_alloc  = 2'(split) + 2'(close_jobs || mark_entry);

  always_comb begin
    open_desc_nxt = open_desc_r;
    if (split) begin
      open_desc_nxt = desc_inc(open_desc_nxt);
    end
    if (close_jobs || mark_entry) begin
      open_desc_nxt = desc_inc(open_desc_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_desc_r <= '0;
    end else begin
      open_desc_r <= open_desc_nxt;
    end
  end

  assign o_split_inc = p1_split_r;

  // Align with the shadow result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r       <= 1'b0;
      p1_mapped_r      <= 1'b0;
      p1_write_r       <= 1'b0;
      p1_split_r       <= 1'b0;
      p1_ready_valid_r <= 1'b0;
      p1_bypass_ok_r   <= 1'b0;
      p2_valid_r       <= 1'b0;
      p2_mapped_r      <= 1'b0;
      p2_write_r       <= 1'b0;
      p2_ready_valid_r <= 1'b0;
      p2_bypass_ok_r   <= 1'b0;
    end else begin
      p1_valid_r       <= i_ev_valid;
      p1_mapped_r      <= ev_mapped;
      p1_write_r       <= ev_mapped || mark_entry;
      p1_split_r       <= split;
      p1_ready_valid_r <= ready_valid;
      p1_bypass_ok_r   <= bypass_ok;
      p2_valid_r       <= p1_valid_r;
      p2_mapped_r      <= p1_mapped_r;
      p2_write_r       <= p1_write_r;
      p2_ready_valid_r <= p1_ready_valid_r;
      p2_bypass_ok_r   <= p1_bypass_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_job_r       <= ev_mapped;
    p1_first_r     <= !ev_mapped || entry_first;
    p1_idx_r       <= ev_mapped ? entry_idx : alloc_ptr_r;
    p1_ready_ptr_r <= ready_ptr;
    p2_job_r       <= p1_job_r;
    p2_first_r     <= p1_first_r;
    p2_idx_r       <= p1_idx_r;
    p2_ready_ptr_r <= p1_ready_ptr_r;
  end

  // Marker flags
  //
  // The drain must not start a batch with markers while the queue manager's
  // marker bank is full, and the batch queue is read far too late to tell it.
  // So each ring entry that opens a batch gets a flag, read with the operand
  // ring, that says whether the batch has markers. Markers that arrive once
  // the batch has entries set the flag of its first entry. A beat either opens
  // a batch or brings such markers, never both, so one write port is enough.
  // The writes are made a cycle late to keep the list lookup off them, and
  // still land a cycle before the batch can be read.
  assign opens_batch = mark_entry || (new_slot && list_base == '0);
  assign late_mark   = ev_has_mark && list_count_r != '0 && !split;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_opens_r       <= 1'b0;
      p1_late_mark_r   <= 1'b0;
      p1_bypass_mark_r <= 1'b0;
      p2_bypass_mark_r <= 1'b0;
    end else begin
      p1_opens_r       <= opens_batch;
      p1_late_mark_r   <= late_mark;
      p1_bypass_mark_r <= bypass_ok && (mark_new.enter_valid || mark_new.leave_valid);
      p2_bypass_mark_r <= p1_bypass_mark_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_opens_mark_r <= ev_has_mark;
    p1_open_first_r <= open_first_r;
  end

  assign flag_wen   = p1_opens_r || p1_late_mark_r;
  assign flag_waddr = p1_late_mark_r ? p1_open_first_r : p1_idx_r;

  // On macros although small: in flops the flags take some 790 cells, and the
  // equivalence check of the routed unit then gave no answer.
  tio_ram_1r1w #(
      .DEPTH    (OPRING_DEPTH),
      .WIDTH    (1),
      .USE_MACRO(1'b1)
  ) u_mark_flags (
      .i_clk  (i_clk),
      .i_ren  (operand_ren && i_rst_n),
      .i_raddr(operand_raddr),
      .o_rdata(flag_rdata),
      .i_wen  (flag_wen && i_rst_n),
      .i_waddr(flag_waddr),
      .i_wdata(p1_late_mark_r || p1_opens_mark_r)
  );

  // Operand and header rings, batch seq queue. Their enables are held off in
  // reset because the enable registers hold anything until its first edge.
  assign operand_wdata = {p2_job_r, p2_first_r, i_upd.ev.kset, i_upd.bid, i_upd.ask};
  assign header_wdata  = {i_upd.ev.slot, i_upd.ev.instr, i_upd.mask};

  tio_ram_1r1w #(
      .DEPTH(OPRING_DEPTH),
      .WIDTH(OPERAND_W)
  ) u_operand_ring (
      .i_clk  (i_clk),
      .i_ren  (operand_ren && i_rst_n),
      .i_raddr(operand_raddr),
      .o_rdata(operand_rdata),
      .i_wen  (p2_write_r && i_rst_n),
      .i_waddr(p2_idx_r),
      .i_wdata(operand_wdata)
  );

  tio_ram_1r1w #(
      .DEPTH(OPRING_DEPTH),
      .WIDTH(HEADER_W)
  ) u_header_ring (
      .i_clk  (i_clk),
      .i_ren  (header_ren && i_rst_n),
      .i_raddr(header_raddr),
      .o_rdata(header_rdata),
      .i_wen  (p2_write_r && i_rst_n),
      .i_waddr(p2_idx_r),
      .i_wdata(header_wdata)
  );

  tio_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(BATCH_W)
  ) u_seq_queue (
      .i_clk  (i_clk),
      .i_ren  (seq_ren && i_rst_n),
      .i_raddr(seq_raddr),
      .o_rdata(seq_rdata),
      .i_wen  (i_ev_valid && i_rst_n),
      .i_waddr(seq_waddr),
      .i_wdata(batch_wdata)
  );

  // Drain inputs
  //
  // The bypass takes its operands from registers, because straight from
  // i_upd they formed a path from port to port too short for the minimum
  // delays between units and too long to pad. Everything else the drain
  // sees moves by the same cycle, so its timing stays as it was.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_ready_valid_r <= 1'b0;
      p3_hint_valid_r  <= 1'b0;
      p3_bypass_ok_r   <= 1'b0;
      p3_bypass_mark_r <= 1'b0;
    end else begin
      p3_ready_valid_r <= p2_ready_valid_r;
      p3_hint_valid_r  <= p2_write_r && !p2_job_r;
      p3_bypass_ok_r   <= p2_bypass_ok_r;
      p3_bypass_mark_r <= p2_bypass_mark_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p3_ready_ptr_r <= p2_ready_ptr_r;
    p3_hint_idx_r  <= p2_idx_r;
    bypass_kset_r  <= i_upd.ev.kset;
    bypass_bid_r   <= i_upd.bid;
    bypass_ask_r   <= i_upd.ask;
  end

  // Drain
  tio_coalescer_drain #(
      .RING_IDX_W(RING_IDX_W),
      .DESC_IDX_W(DESC_IDX_W),
      .OPERAND_W (OPERAND_W),
      .HEADER_W  (HEADER_W),
      .BATCH_W   (BATCH_W)
  ) u_drain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready_valid  (p3_ready_valid_r),
      .i_ready_ptr    (p3_ready_ptr_r),
      .i_hint_valid   (p3_hint_valid_r),
      .i_hint_idx     (p3_hint_idx_r),
      .i_bypass_valid (p3_bypass_ok_r),
      .i_bypass_mark  (p3_bypass_mark_r),
      .i_mark_rdata   (flag_rdata),
      .i_mark_free    (i_mark_free),
      .i_mark_gap     (i_mark_gap),
      .i_bypass_kset  (bypass_kset_r),
      .i_bypass_bid   (bypass_bid_r),
      .i_bypass_ask   (bypass_ask_r),
      .o_operand_ren  (operand_ren),
      .o_operand_raddr(operand_raddr),
      .i_operand_rdata(operand_rdata),
      .o_header_ren   (header_ren),
      .o_header_raddr (header_raddr),
      .i_header_rdata (header_rdata),
      .o_seq_ren      (seq_ren),
      .o_seq_raddr    (seq_raddr),
      .i_seq_rdata    (seq_rdata),
      .o_ring_free    (ring_free),
      .o_desc_free    (desc_free),
      .o_job_valid    (o_job_valid),
      .o_job_kset     (o_job_kset),
      .o_job_bid      (o_job_bid),
      .o_job_ask      (o_job_ask),
      .o_hdr_valid    (o_hdr_valid),
      .o_hdr          (o_hdr),
      .o_mark_valid   (o_mark_valid),
      .o_mark         (o_mark)
  );

  // Free space towards the ingress
  //
  // Allocations reach the counts one cycle late to keep the list lookup off
  // the counters. The check adds the late ones and assumes that the beat of
  // this cycle allocates too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_alloc_r <= 1'b0;
      desc_alloc_r <= '0;
      ring_used_r  <= '0;
      desc_used_r  <= '0;
      space_ok_r   <= 1'b0;
    end else begin
      ring_alloc_r <= ring_alloc;
      desc_alloc_r <= desc_alloc;
      ring_used_r <= ring_used_r + RING_CNT_W'(ring_alloc_r) - RING_CNT_W'(ring_free);
      desc_used_r <= desc_used_r + DESC_CNT_W'(desc_alloc_r) - DESC_CNT_W'(desc_free);
      space_ok_r   <= ring_used_r + RING_CNT_W'(ring_alloc_r) < RING_CNT_W'(RING_FREE_MIN - 1)
          && desc_used_r + DESC_CNT_W'(desc_alloc_r) < DESC_CNT_W'(DESC_FREE_MIN - 2);
    end
  end

  assign o_space_ok = space_ok_r;

  // Assertions
`ifndef SYNTHESIS
  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_count_r <= LIST_CNT_W'(DIRTY_DEPTH));

  a_list_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));

  a_ring_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_used_r <= RING_CNT_W'(OPRING_DEPTH));

  a_ring_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_free |-> ring_used_r != '0);

  // The open batch holds one seq entry beyond the counted ones
  a_desc_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_used_r < DESC_CNT_W'(DESC_DEPTH));

  a_desc_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_free |-> desc_used_r != '0);

  a_one_mark_per_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_has_mark && !mark_entry |-> !mark_open_r.enter_valid && !mark_open_r.leave_valid);

  a_flag_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(opens_batch && late_mark));

  a_upd_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid == p2_valid_r && (!i_upd_valid || i_upd.ev.mapped == p2_mapped_r));

  a_space_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_alloc |-> ring_used_r + RING_CNT_W'(ring_alloc_r) < RING_CNT_W'(OPRING_DEPTH));

  // Every beat that takes entries, markers alone included, passed the space
  // check when it entered the ingress
  a_alloc_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_alloc || desc_alloc != '0 |-> $past(space_ok_r, 2));

  // A 65th slot starts the next batch
  c_split_65th_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split);
`endif

endmodule
