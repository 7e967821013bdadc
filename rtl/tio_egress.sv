// Arbiter, credits and delivery stream.
// Each cycle at most one core with a staged record and credit is granted, by
// aged strict priority with a round-robin pointer per priority level. The order
// of the cores is decoded from flops ahead of the staged vector, so the grant is
// a few gates behind it. The queue manager answers a grant with the record one
// cycle later, and the record waits in a four-beat output buffer whose head
// drives the stream port directly.
module tio_egress
  import tio_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Priorities of the next cycle and credit returns
  input  prio_t   [NUM_CORES-1:0] i_prio_nxt,
  input  logic                    i_credit_valid,
  input  core_t                   i_credit_core,
  input  credit_t                 i_credit_n,
  output credit_t [NUM_CORES-1:0] o_credit,
  output cores_t                  o_credit_overflow,

  // Queue manager
  input  cores_t  i_staged,
  output logic    o_grant_valid,
  output core_t   o_grant_core,
  input  logic    i_rec_valid,
  input  record_t i_rec,

  // Delivery stream
  output logic               o_m_tvalid,
  input  logic               i_m_tready,
  output logic [TDATA_W-1:0] o_m_tdata,
  output logic [ CORE_W-1:0] o_m_tdest,
  output logic               o_m_tlast,

  // Observation
  output cores_t o_arb_staged,
  output cores_t o_arb_credit,
  output cores_t o_arb_grant,
  output logic   o_arb_room
);

  localparam int unsigned WAIT_W = 8;
  localparam int unsigned AGE_LSB = $clog2(AGE_STEP);
  localparam int unsigned BUF_DEPTH = OUT_FIFO_DEPTH - 1;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned FILL_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [CREDIT_W:0] CREDIT_MAX = {1'b0, {CREDIT_W{1'b1}}};
  localparam prio_t PRIO_TOP = prio_t'(NUM_PRIOS - 1);

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [PRIO_W-1:0] age_t;
  typedef logic [BUF_PTR_W-1:0] buf_ptr_t;
  typedef logic [FILL_W-1:0] fill_t;

  // Arbiter state
  wait_t    [NUM_CORES-1:0] wait_r;
  prio_t    [NUM_CORES-1:0] eff_prio_r;
  core_t    [NUM_PRIOS-1:0] pointer_r;
  credit_t  [NUM_CORES-1:0] credit_r;
  cores_t                   credit_nz_r;
  logic                     granted_r;

  // Output buffer state
  fill_t                    fill_r;
  logic                     head_valid_r;
  record_t                  head_r;
  record_t  [BUF_DEPTH-1:0] buf_r;
  buf_ptr_t                 buf_rd_r;
  buf_ptr_t                 buf_wr_r;
  fill_t                    buf_fill_r;

  // Requests and room
  cores_t                   request;
  logic                     room;

  assign request = i_staged & credit_nz_r;
  assign room = i_rst_n && ((fill_r + fill_t'(granted_r)) < fill_t'(OUT_FIFO_DEPTH));

  // Effective priority levels
  cores_t [NUM_PRIOS-1:0] level_mask;

  always_comb begin
    for (int p = 0; p < NUM_PRIOS; p++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        level_mask[p][c] = (eff_prio_r[c] == prio_t'(p));
      end
    end
  end

  // Order of the cores
  //
  // ahead[c][d] is set when core d goes before core c: at a higher level, or
  // at the same level when d comes first in the round from that level's
  // pointer. The round takes the cores at or above the pointer first, in
  // ascending order, and then the others.
  cores_t                 from_pointer;
  cores_t [NUM_CORES-1:0] ahead;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      from_pointer[c] = (core_t'(c) >= pointer_r[eff_prio_r[c]]);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int d = 0; d < NUM_CORES; d++) begin
        if (d == c) begin
          ahead[c][d] = 1'b0;
        end else if (eff_prio_r[d] != eff_prio_r[c]) begin
          ahead[c][d] = (eff_prio_r[d] > eff_prio_r[c]);
        end else if (from_pointer[d] != from_pointer[c]) begin
          ahead[c][d] = from_pointer[d];
        end else begin
          ahead[c][d] = (d < c);
        end
      end
    end
  end

  // Grant, the requesting core with no requesting core ahead of it
  cores_t grant;
  core_t  grant_core;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      grant[c] = room && request[c] && ((request & ahead[c]) == '0);
    end
  end

  always_comb begin
    grant_core = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (grant[c]) begin
        grant_core = grant_core | core_t'(c);
      end
    end
  end

  assign o_grant_valid = |grant;
  assign o_grant_core  = grant_core;

  // Aging and pointers
  //
  // The next effective level of a waiting core is formed from the next
  // priority and the raised wait count ahead of the grant, which only
  // selects it.
  function automatic prio_t raise(input prio_t prio, input wait_t count);
    logic [PRIO_W:0] raised;
    raised = {1'b0, prio} + {1'b0, age_t'(count >> AGE_LSB)};
    return (raised > {1'b0, PRIO_TOP}) ? PRIO_TOP : raised[PRIO_W-1:0];
  endfunction

  wait_t [NUM_CORES-1:0] wait_inc;
  prio_t [NUM_CORES-1:0] eff_prio_waiting;
  wait_t [NUM_CORES-1:0] wait_nxt;
  prio_t [NUM_CORES-1:0] eff_prio_nxt;
  core_t [NUM_PRIOS-1:0] pointer_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      wait_inc[c] = (wait_r[c] == WAIT_MAX) ? WAIT_MAX : wait_r[c] + wait_t'(1);
      eff_prio_waiting[c] = raise(i_prio_nxt[c], wait_inc[c]);
      if (request[c] && !grant[c]) begin
        wait_nxt[c] = wait_inc[c];
        eff_prio_nxt[c] = eff_prio_waiting[c];
      end else begin
        wait_nxt[c] = '0;
        eff_prio_nxt[c] = i_prio_nxt[c];
      end
    end
    for (int p = 0; p < NUM_PRIOS; p++) begin
      pointer_nxt[p] = pointer_r[p];
      if ((grant & level_mask[p]) != '0) begin
        pointer_nxt[p] = grant_core + core_t'(1);
      end
    end
  end

  // Credits
  // Both outcomes of the grant are formed ahead of it, because the grant is
  // the last signal to settle in this cycle.
  credit_t [NUM_CORES-1:0] credit_nxt;
  cores_t                  credit_nz_nxt;
  cores_t                  overflow;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic    [CREDIT_W:0] added;
      logic    [CREDIT_W:0] keep_sum;
      logic    [CREDIT_W:0] take_sum;
      credit_t              keep_count;
      credit_t              take_count;
      added = (i_credit_valid && (i_credit_core == core_t'(c))) ? {1'b0, i_credit_n} : '0;
      keep_sum = {1'b0, credit_r[c]} + added;
      take_sum = keep_sum - (CREDIT_W + 1)'(1);
      keep_count = keep_sum[CREDIT_W] ? CREDIT_MAX[CREDIT_W-1:0] : keep_sum[CREDIT_W-1:0];
      take_count = take_sum[CREDIT_W] ? CREDIT_MAX[CREDIT_W-1:0] : take_sum[CREDIT_W-1:0];
      if (grant[c]) begin
        credit_nxt[c] = take_count;
        credit_nz_nxt[c] = |take_count;
        overflow[c] = take_sum[CREDIT_W];
      end else begin
        credit_nxt[c] = keep_count;
        credit_nz_nxt[c] = |keep_count;
        overflow[c] = keep_sum[CREDIT_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      eff_prio_r <= '0;
      pointer_r <= '0;
      credit_r <= '0;
      credit_nz_r <= '0;
      granted_r <= 1'b0;
    end else begin
      wait_r <= wait_nxt;
      eff_prio_r <= eff_prio_nxt;
      pointer_r <= pointer_nxt;
      credit_r <= credit_nxt;
      credit_nz_r <= credit_nz_nxt;
      granted_r <= o_grant_valid;
    end
  end

  assign o_credit = credit_r;
  assign o_credit_overflow = i_rst_n ? overflow : '0;

  // Output buffer
  // The head register feeds the port, and up to three more beats wait behind
  // it. Room was reserved at grant time, so a record is always accepted.
  logic  pop;
  logic  buf_empty;
  logic  head_load;
  logic  buf_push;
  logic  buf_pop;
  logic  head_valid_nxt;
  fill_t fill_nxt;
  fill_t buf_fill_nxt;

  assign pop = head_valid_r && i_m_tready;
  assign buf_empty = (buf_fill_r == '0);
  assign buf_pop = pop && !buf_empty;
  assign head_load = buf_pop || (i_rec_valid && buf_empty && (!head_valid_r || pop));
  assign buf_push = i_rec_valid && !(buf_empty && (!head_valid_r || pop));

  always_comb begin
    head_valid_nxt = head_valid_r;
    if (head_load) begin
      head_valid_nxt = 1'b1;
    end else if (pop) begin
      head_valid_nxt = 1'b0;
    end
    fill_nxt = fill_r + fill_t'(i_rec_valid) - fill_t'(pop);
    buf_fill_nxt = buf_fill_r + fill_t'(buf_push) - fill_t'(buf_pop);
  end

  function automatic buf_ptr_t next_ptr(buf_ptr_t ptr);
    return (ptr == buf_ptr_t'(BUF_DEPTH - 1)) ? '0 : ptr + buf_ptr_t'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      head_valid_r <= 1'b0;
      buf_rd_r <= '0;
      buf_wr_r <= '0;
      buf_fill_r <= '0;
    end else begin
      fill_r <= fill_nxt;
      head_valid_r <= head_valid_nxt;
      buf_fill_r <= buf_fill_nxt;
      if (buf_pop) begin
        buf_rd_r <= next_ptr(buf_rd_r);
      end
      if (buf_push) begin
        buf_wr_r <= next_ptr(buf_wr_r);
      end
    end
  end

  // Oldest waiting beat
  record_t buf_oldest;

  always_comb begin
    buf_oldest = buf_r[0];
    for (int i = 1; i < BUF_DEPTH; i++) begin
      if (buf_rd_r == buf_ptr_t'(i)) begin
        buf_oldest = buf_r[i];
      end
    end
  end

  // Beat payload, not reset
  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= buf_pop ? buf_oldest : i_rec;
    end
    if (buf_push) begin
      buf_r[buf_wr_r] <= i_rec;
    end
  end

  // Stream port
  always_comb begin
    o_m_tdata = '0;
    o_m_tdata[BEAT_MASK_LSB+:MASK_W] = head_r.mask;
    o_m_tdata[BEAT_D_LSB+:DIFF_W] = head_r.d;
    o_m_tdata[BEAT_SEQ_LSB+:SEQ_W] = head_r.seq;
    o_m_tdata[BEAT_INSTR_LSB+:INSTR_W] = head_r.instr;
    o_m_tdata[BEAT_CONFLATED_BIT] = head_r.conflated;
    o_m_tdata[BEAT_RESYNC_BIT] = head_r.resync;
  end

  assign o_m_tvalid = head_valid_r && i_rst_n;
  assign o_m_tdest = head_r.core;
  assign o_m_tlast = 1'b1;

  assign o_arb_staged = i_staged;
  assign o_arb_credit = credit_nz_r;
  assign o_arb_grant = grant;
  assign o_arb_room = room;

  // Assertions
`ifndef SYNTHESIS
  core_t grant_core_r;

  always_ff @(posedge i_clk) begin
    grant_core_r <= grant_core;
  end

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
    o_m_tdata
  ) && $stable(
    o_m_tdest
  ));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    grant
  ) && (o_grant_valid == (grant != '0)));

  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> room && request[o_grant_core]);

  a_grant_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room && (request != '0) |-> o_grant_valid);

  a_record_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |=> i_rec_valid && (i_rec.core == grant_core_r));

  a_record_only_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> granted_r);

  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid |-> fill_r < fill_t'(OUT_FIFO_DEPTH));

  a_buffer_fill_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_r == buf_fill_r + fill_t'(head_valid_r));

  // Aging. A core that waited last cycle and now sits one level higher
  // under the same PRIO was promoted by its wait count.
  prio_t  [NUM_CORES-1:0] prio_r;
  prio_t  [NUM_CORES-1:0] prio_prev_r;
  prio_t  [NUM_CORES-1:0] eff_prio_prev_r;
  cores_t                 waited_r;
  logic   [NUM_PRIOS-2:0] promoted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r          <= '0;
      prio_prev_r     <= '0;
      eff_prio_prev_r <= '0;
      waited_r        <= '0;
    end else begin
      prio_r          <= i_prio_nxt;
      prio_prev_r     <= prio_r;
      eff_prio_prev_r <= eff_prio_r;
      waited_r        <= request & ~grant;
    end
  end

  always_comb begin
    promoted = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int p = 0; p < NUM_PRIOS - 1; p++) begin
        if (waited_r[c] && (prio_r[c] == prio_prev_r[c]) && (eff_prio_prev_r[c] == prio_t'(p))
            && (eff_prio_r[c] == prio_t'(p + 1))) begin
          promoted[p] = 1'b1;
        end
      end
    end
  end

  // The registered level is the one the wait count and PRIO give
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_level_check
    a_level_from_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eff_prio_r[c] == raise(prio_r[c], wait_r[c]));
  end

  c_age_promote_0to1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) promoted[0]);

  c_age_promote_1to2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) promoted[1]);

  c_age_promote_2to3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) promoted[2]);

  // Credits and output buffer
  c_credit_saturate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_overflow != '0);

  c_out_buffer_full_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_r == fill_t'(OUT_FIFO_DEPTH) && o_m_tvalid && !i_m_tready);
`endif

endmodule
