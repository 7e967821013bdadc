// Arbiter, credits and delivery stream.
// Each cycle at most one core with a staged record and credit is granted, by
// aged strict priority with a round-robin pointer per priority level. The queue
// manager answers a grant with the record one cycle later, and the record waits
// in a four-beat output buffer whose head drives the stream port directly.
module tio_egress
  import tio_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Configuration and credit returns
  input  prio_t   [NUM_CORES-1:0] i_prio,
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
  // These depend on flops and configuration only, so the level masks settle
  // while the staged vector is still on its way from the queue manager.
  prio_t  [NUM_CORES-1:0] eff_prio;
  cores_t [NUM_PRIOS-1:0] level_mask;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [PRIO_W:0] raised;
      raised = {1'b0, i_prio[c]} + {1'b0, age_t'(wait_r[c] >> AGE_LSB)};
      eff_prio[c] = (raised > {1'b0, PRIO_TOP}) ? PRIO_TOP : raised[PRIO_W-1:0];
    end
    for (int p = 0; p < NUM_PRIOS; p++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        level_mask[p][c] = (eff_prio[c] == prio_t'(p));
      end
    end
  end

  // Round robin per level
  cores_t [NUM_PRIOS-1:0] level_request;
  cores_t [NUM_PRIOS-1:0] level_pick;

  always_comb begin
    for (int p = 0; p < NUM_PRIOS; p++) begin
      cores_t from_pointer;
      cores_t upper;
      level_request[p] = request & level_mask[p];
      for (int c = 0; c < NUM_CORES; c++) begin
        from_pointer[c] = (core_t'(c) >= pointer_r[p]);
      end
      upper = level_request[p] & from_pointer;
      if (|upper) begin
        level_pick[p] = upper & (~upper + cores_t'(1));
      end else begin
        level_pick[p] = level_request[p] & (~level_request[p] + cores_t'(1));
      end
    end
  end

  // Highest level with a request
  prio_t  top_level;
  cores_t grant;
  core_t  grant_core;

  always_comb begin
    top_level = '0;
    for (int p = 0; p < NUM_PRIOS; p++) begin
      if (|level_request[p]) begin
        top_level = prio_t'(p);
      end
    end
  end

  assign grant = room ? level_pick[top_level] : '0;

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
  wait_t [NUM_CORES-1:0] wait_nxt;
  core_t [NUM_PRIOS-1:0] pointer_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (request[c] && !grant[c]) begin
        wait_nxt[c] = (wait_r[c] == WAIT_MAX) ? WAIT_MAX : wait_r[c] + wait_t'(1);
      end else begin
        wait_nxt[c] = '0;
      end
    end
    pointer_nxt = pointer_r;
    if (o_grant_valid) begin
      pointer_nxt[top_level] = grant_core + core_t'(1);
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
      pointer_r <= '0;
      credit_r <= '0;
      credit_nz_r <= '0;
      granted_r <= 1'b0;
    end else begin
      wait_r <= wait_nxt;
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
  prio_t  [NUM_CORES-1:0] eff_prio_r;
  cores_t                 waited_r;
  logic   [NUM_PRIOS-2:0] promoted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r     <= '0;
      eff_prio_r <= '0;
      waited_r   <= '0;
    end else begin
      prio_r     <= i_prio;
      eff_prio_r <= eff_prio;
      waited_r   <= request & ~grant;
    end
  end

  always_comb begin
    promoted = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int p = 0; p < NUM_PRIOS - 1; p++) begin
        if (waited_r[c] && (i_prio[c] == prio_r[c]) && (eff_prio_r[c] == prio_t'(p))
            && (eff_prio[c] == prio_t'(p + 1))) begin
          promoted[p] = 1'b1;
        end
      end
    end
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
