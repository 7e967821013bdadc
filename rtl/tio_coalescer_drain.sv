// Drain of closed batches.
// Walks the closed part of the operand ring in order and starts one job at most
// every two cycles. A short token per entry follows the kernel latency, and the
// header side, which walks the ring in the same order, reads the entry's
// header and its batch's seq and markers in time for the kernel result. An
// idle drain takes a one-slot batch straight from the shadow.
module tio_coalescer_drain
  import tio_pkg::*;
#(
    parameter int unsigned RING_IDX_W = OPRING_PTR_W,
    parameter int unsigned DESC_IDX_W = $clog2(DESC_DEPTH),
    parameter int unsigned OPERAND_W = 2 + KSET_W + 2 * KERNEL_LEVELS * QTY_W,
    parameter int unsigned HEADER_W = SLOT_W + INSTR_W + MASK_W,
    parameter int unsigned BATCH_W = $bits(marker_t) + SEQ_W,
    parameter int unsigned MARK_CREDITS = MARK_BANK_DEPTH
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_ready_valid,
  input  logic         [RING_IDX_W-1:0] i_ready_ptr,
  input  logic                          i_hint_valid,
  input  logic         [RING_IDX_W-1:0] i_hint_idx,
  input  logic                          i_bypass_valid,
  input  kset_t                         i_bypass_kset,
  input  side_levels_t                  i_bypass_bid,
  input  side_levels_t                  i_bypass_ask,
  input  logic                          i_bypass_mark,
  input  logic                          i_mark_rdata,
  input  logic                          i_mark_free,
  input  logic                          i_mark_gap,
  output logic                          o_operand_ren,
  output logic         [RING_IDX_W-1:0] o_operand_raddr,
  input  logic         [ OPERAND_W-1:0] i_operand_rdata,
  output logic                          o_header_ren,
  output logic         [RING_IDX_W-1:0] o_header_raddr,
  input  logic         [  HEADER_W-1:0] i_header_rdata,
  output logic                          o_seq_ren,
  output logic         [DESC_IDX_W-1:0] o_seq_raddr,
  input  logic         [   BATCH_W-1:0] i_seq_rdata,
  output logic                          o_ring_free,
  output logic                          o_desc_free,
  output logic                          o_job_valid,
  output kset_t                         o_job_kset,
  output side_levels_t                  o_job_bid,
  output side_levels_t                  o_job_ask,
  output logic                          o_hdr_valid,
  output job_hdr_t                      o_hdr,
  output logic                          o_mark_valid,
  output marker_t                       o_mark
);

  localparam int unsigned TOKEN_STAGES = KERNEL_LATENCY - 1;
  localparam int unsigned MARK_CREDIT_W = $clog2(MARK_CREDITS + 1);
  localparam int unsigned GAP_W = $clog2(MARK_GAP_CYCLES + 1);

  // Read side
  logic [RING_IDX_W-1:0] ready_r;
  logic [RING_IDX_W-1:0] rd_ptr_r;
  logic [RING_IDX_W-1:0] rd_ptr_inc;
  logic rd_data_valid_r;
  logic rd_hinted_r;
  logic pending;
  logic idle;
  logic bypass;
  logic hint_match;
  logic issue;
  logic job_prev_r;
  logic hint_valid_r;
  logic [RING_IDX_W-1:0] hint_idx_r;
  logic hint_pop;
  logic hint_push;

  // Marker credits
  logic [MARK_CREDIT_W-1:0] credit_r;
  logic mark_due;
  logic mark_hold;
  logic bypass_hold;
  logic mark_spend;
  logic [GAP_W-1:0] gap_r;
  logic gap_hold;

  // Operand entry
  logic op_job;
  logic op_first;
  kset_t op_kset;
  side_levels_t op_bid;
  side_levels_t op_ask;

  // Token
  logic tok_valid;
  logic tok_job;
  logic tok_first;
  logic [TOKEN_STAGES-1:0] tok_valid_r;
  logic [TOKEN_STAGES-1:0] tok_job_r;
  logic [TOKEN_STAGES-1:0] tok_first_r;

  // Header side
  logic late_valid;
  logic late_job;
  logic late_first;
  logic late_opens;
  logic [RING_IDX_W-1:0] hdr_ptr_r;
  logic [DESC_IDX_W-1:0] hdr_batch_r;
  logic [DESC_IDX_W-1:0] hdr_batch_inc;
  logic have_batch_r;
  logic out_valid_r;
  logic out_job_r;
  logic out_first_r;
  slot_t hd_slot;
  instr_t hd_instr;
  mask_t hd_mask;
  marker_t batch_mark;
  seq_t batch_seq;

  assign {op_job, op_first, op_kset, op_bid, op_ask} = i_operand_rdata;

  assign rd_ptr_inc = (rd_ptr_r == RING_IDX_W'(OPRING_DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
  assign pending = rd_ptr_r != ready_r;
  assign idle = !pending && !rd_data_valid_r && !job_prev_r;
  assign bypass = i_bypass_valid && idle && !bypass_hold && !gap_hold;

  // Jobs
  assign o_job_valid = (rd_data_valid_r && op_job && !mark_hold) || bypass;
  assign o_job_kset = bypass ? i_bypass_kset : op_kset;
  assign o_job_bid = bypass ? i_bypass_bid : op_bid;
  assign o_job_ask = bypass ? i_bypass_ask : op_ask;

  // Ring reads
  //
  // A read is issued only when no job leaves in this cycle, so that the next
  // one is two cycles away. A hinted entry is known to hold markers only and
  // may be read in the job's cycle, which puts its markers in the gap.
  assign hint_match = hint_valid_r && hint_idx_r == rd_ptr_r;
  assign issue = pending && (!o_job_valid || hint_match) && !mark_hold;
  assign o_operand_ren = issue;
  assign o_operand_raddr = rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r         <= '0;
      rd_ptr_r        <= '0;
      rd_data_valid_r <= 1'b0;
      job_prev_r      <= 1'b0;
    end else begin
      if (i_ready_valid) begin
        ready_r <= i_ready_ptr;
      end
      if (issue || bypass) begin
        rd_ptr_r <= rd_ptr_inc;
      end
      rd_data_valid_r <= issue || mark_hold;
      job_prev_r      <= o_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!mark_hold) begin
      rd_hinted_r <= hint_match;
    end
  end

  // Marker credits
  //
  // Each credit is a free entry of the queue manager's marker bank. A batch
  // with markers takes one when its first entry leaves the read register or
  // is bypassed, which is earlier than its markers reach the bank, so markers
  // on the header timeline and in the matcher are already paid for. Without a
  // credit the entry stays in the read register, whose memories hold their
  // output while not read, and everything behind it waits. A returned credit
  // is used from the next cycle on, to keep the queue manager's retire logic
  // off the read enables.
  assign mark_due    = rd_data_valid_r && op_first && i_mark_rdata;
  assign mark_hold   = (mark_due && credit_r == '0) || (rd_data_valid_r && gap_hold);
  assign bypass_hold = i_bypass_mark && credit_r == '0;
  assign mark_spend  = (mark_due && !mark_hold) || (bypass && i_bypass_mark);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= MARK_CREDIT_W'(MARK_CREDITS);
    end else begin
      credit_r <= credit_r - MARK_CREDIT_W'(mark_spend) + MARK_CREDIT_W'(i_mark_free);
    end
  end

  // Gap for the queue manager's markers
  //
  // A request holds the read register for MARK_GAP_CYCLES cycles from the
  // next one on, so that no job leaves in them. The request comes from a
  // register in the queue manager and only loads the counter here, which
  // keeps the path between the units short.
  assign gap_hold = gap_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (i_mark_gap) begin
      gap_r <= GAP_W'(MARK_GAP_CYCLES);
    end else if (gap_hold) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // One hint is kept at a time, and a marker entry that finds it taken is read
  // the slow way. Hints leave in ring order, so a later one cannot overtake.
  assign hint_pop  = issue && hint_match;
  assign hint_push = i_hint_valid && (!hint_valid_r || hint_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_valid_r <= 1'b0;
    end else begin
      hint_valid_r <= hint_push || (hint_valid_r && !hint_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (hint_push) begin
      hint_idx_r <= i_hint_idx;
    end
  end

  // Token for the header timeline
  assign tok_valid = (rd_data_valid_r && !mark_hold) || bypass;
  assign tok_job   = bypass || op_job;
  assign tok_first = bypass || op_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_valid_r <= '0;
    end else begin
      tok_valid_r <= {tok_valid_r[TOKEN_STAGES-2:0], tok_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tok_job_r   <= {tok_job_r[TOKEN_STAGES-2:0], tok_job};
    tok_first_r <= {tok_first_r[TOKEN_STAGES-2:0], tok_first};
  end

  // Header reads, one cycle before the kernel result
  //
  // Tokens arrive in ring order, so the header side keeps its own ring pointer
  // and counts batches by their first entry. The batch index starts one
  // before zero, so the first batch after reset reads seq entry zero.
  assign late_valid = tok_valid_r[TOKEN_STAGES-1];
  assign late_job = tok_job_r[TOKEN_STAGES-1];
  assign late_first = tok_first_r[TOKEN_STAGES-1];
  assign late_opens = late_valid && late_first;
  assign hdr_batch_inc = (hdr_batch_r == DESC_IDX_W'(DESC_DEPTH - 1)) ? '0 : hdr_batch_r + 1'b1;
  assign o_header_ren = late_valid;
  assign o_header_raddr = hdr_ptr_r;
  assign o_seq_ren = late_valid;
  assign o_seq_raddr = late_first ? hdr_batch_inc : hdr_batch_r;

  // A seq entry is released when the next batch's first header is read, the
  // cheapest point at which its last header is known to be out.
  assign o_ring_free = late_valid;
  assign o_desc_free = late_opens && have_batch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_ptr_r    <= '0;
      hdr_batch_r  <= DESC_IDX_W'(DESC_DEPTH - 1);
      have_batch_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (late_valid) begin
        hdr_ptr_r <= (hdr_ptr_r == RING_IDX_W'(OPRING_DEPTH - 1)) ? '0 : hdr_ptr_r + 1'b1;
      end
      if (late_opens) begin
        hdr_batch_r  <= hdr_batch_inc;
        have_batch_r <= 1'b1;
      end
      out_valid_r <= late_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_job_r   <= late_job;
    out_first_r <= late_first;
  end

  // Header and markers
  assign {hd_slot, hd_instr, hd_mask} = i_header_rdata;
  assign {batch_mark, batch_seq} = i_seq_rdata;

  assign o_hdr_valid = out_valid_r && out_job_r;
  assign o_hdr.slot = hd_slot;
  assign o_hdr.instr = hd_instr;
  assign o_hdr.seq = batch_seq;
  assign o_hdr.mask = hd_mask;
  assign o_mark_valid = out_valid_r && out_first_r
      && (batch_mark.enter_valid || batch_mark.leave_valid);
  assign o_mark = batch_mark;

  // Assertions
`ifndef SYNTHESIS
  logic [RING_IDX_W-1:0] rd_idx_r;
  logic [TOKEN_STAGES-1:0][RING_IDX_W-1:0] tok_idx_r;
  logic [MARK_CREDIT_W-1:0] marks_out_r;

  always_ff @(posedge i_clk) begin
    if (!mark_hold) begin
      rd_idx_r <= rd_ptr_r;
    end
    tok_idx_r <= {tok_idx_r[TOKEN_STAGES-2:0], bypass ? rd_ptr_r : rd_idx_r};
  end

  // Markers sent and not yet freed, counted at the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_out_r <= '0;
    end else begin
      marks_out_r <= marks_out_r + MARK_CREDIT_W'(o_mark_valid) - MARK_CREDIT_W'(i_mark_free);
    end
  end

  a_header_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_valid |-> hdr_ptr_r == tok_idx_r[TOKEN_STAGES-1]);

  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |=> !o_job_valid);

  a_hdr_follows_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid |-> ##KERNEL_LATENCY o_hdr_valid);

  a_hdr_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> $past(
      o_job_valid, KERNEL_LATENCY
  ));

  // A marker goes out with the first entry of its batch, so every header of
  // an earlier batch is already out and a header beside it is the batch's
  // first. An entry without a job exists only for markers.
  a_mark_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> out_first_r);

  a_markers_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !out_job_r |-> o_mark_valid);

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= MARK_CREDIT_W'(MARK_CREDITS));

  a_credit_spend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_spend |-> credit_r != '0);

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark_free |-> credit_r != MARK_CREDIT_W'(MARK_CREDITS));

  a_mark_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid |-> marks_out_r < MARK_CREDIT_W'(MARK_CREDITS) || i_mark_free);

  a_mark_free_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_free |-> marks_out_r != '0);

  // The flag and the batch queue must agree on every batch with markers
  a_mark_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_spend |-> ##KERNEL_LATENCY o_mark_valid);

  a_mark_paid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> $past(
      mark_spend, KERNEL_LATENCY
  ));

  a_gap_no_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_hold |-> !o_job_valid);

  a_hold_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_hold |-> !issue && !bypass);

  c_marker_credit_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mark_hold);

  c_marker_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid ##1 o_mark_valid);

  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> pending);

  a_bypass_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> i_ready_valid && i_ready_ptr == rd_ptr_inc);

  a_hint_markers_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_data_valid_r && rd_hinted_r |-> !op_job);

  a_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_data_valid_r |-> !$isunknown(
      {op_job, op_first}
  ));
`endif

endmodule
