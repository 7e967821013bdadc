// Proof harness of the egress
module obb_egress_formal
  import tio_obb_pkg::*;
(
  input  logic          clk,
  input  logic          f_res_valid,
  input  result_t       f_res,
  input  logic          f_m_tready,
  output logic          o_active,
  output logic    [1:0] o_checks,
  output logic          o_assumes
);

  // Reset in the first cycle
  logic started_r = 1'b0;
  logic rst_n;

  assign rst_n = started_r;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  // Results as the level book sends them: two cycles apart, within the
  // credits, and a pair's second result right after its first. A PUBLISH
  // sends its bid and then its ask side with one SEQ, and the next PUBLISH
  // waits for the serializer.
  localparam int unsigned OWED_W = $clog2(EGRESS_CREDITS + 1);

  logic [OWED_W-1:0] owed_r;
  logic              res_prev_r;
  logic              pair_open_r;
  logic              pair_publish_r;
  seq_t              pair_seq_r;
  logic              pub_open_r;
  logic [       1:0] credit;
  logic              pub_done;
  logic              legal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_r      <= '0;
      res_prev_r  <= 1'b0;
      pair_open_r <= 1'b0;
      pub_open_r  <= 1'b0;
    end else begin
      owed_r     <= owed_r + OWED_W'(f_res_valid) - OWED_W'(credit);
      res_prev_r <= f_res_valid;
      if (f_res_valid) begin
        pair_open_r    <= !f_res.op_last;
        pair_publish_r <= f_res.publish;
        pair_seq_r     <= f_res.seq;
      end
      if (f_res_valid && f_res.publish && !f_res.op_last) begin
        pub_open_r <= 1'b1;
      end else if (pub_done) begin
        pub_open_r <= 1'b0;
      end
    end
  end

  // Small values keep the solver fast. Two events are followed, and they are
  // told from the rest by quantity bits 19 (first) and 18 (second), which no
  // other event sets.
  localparam int unsigned TAG_W = 5;
  localparam int unsigned SEQ_TAG_W = 4;

  localparam int unsigned FIRST_BIT = EVENT_QTY_W - 1;
  localparam int unsigned SECOND_BIT = EVENT_QTY_W - 2;
  localparam level_t LAST_LEVEL = level_t'(NUM_EVENT_LEVELS - 1);

  logic       narrow;
  logic [1:0] event_marks;
  logic [1:0] publish_marks[NUM_EVENT_LEVELS];

  function automatic logic [1:0] marks_of(input event_qty_t qty);
    return {qty[SECOND_BIT], qty[FIRST_BIT]};
  endfunction

  always_comb begin
    narrow = f_res.seq < seq_t'(1 << SEQ_TAG_W) && f_res.event_data.instr < instr_t'(4)
        && f_res.event_data.qty[SECOND_BIT-1:0] < event_qty_t'(1 << TAG_W);
    event_marks = marks_of(f_res.event_data.qty);
    for (int k = 0; k < NUM_EVENT_LEVELS; k++) begin
      narrow &= f_res.publish_qty[k][SECOND_BIT-1:0] < event_qty_t'(1 << TAG_W);
      publish_marks[k] = marks_of(f_res.publish_qty[k]);
    end
  end

  always_comb begin
    legal = 1'b1;
    if (f_res_valid) begin
      if (res_prev_r || owed_r == OWED_W'(EGRESS_CREDITS)) begin
        legal = 1'b0;
      end
      if (f_res.event_valid && f_res.publish) begin
        legal = 1'b0;
      end
      if (!f_res.op_last && (f_res.last || f_res.turn)) begin
        legal = 1'b0;
      end
      if (pair_open_r && (!f_res.op_last || f_res.publish != pair_publish_r)) begin
        legal = 1'b0;
      end
      if (pair_open_r && pair_publish_r && (f_res.seq != pair_seq_r
          || f_res.event_data.side != SIDE_ASK)) begin
        legal = 1'b0;
      end
      if (!pair_open_r && f_res.publish && (f_res.op_last || pub_open_r
          || f_res.event_data.side != SIDE_BID)) begin
        legal = 1'b0;
      end
    end
  end


  // Design
  logic                 m_tvalid;
  logic [M_TDATA_W-1:0] m_tdata;
  logic                 m_tlast;
  logic                 event_count;

  tio_obb_egress dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_res_valid  (f_res_valid),
    .i_res        (f_res),
    .o_m_tvalid   (m_tvalid),
    .i_m_tready   (f_m_tready),
    .o_m_tdata    (m_tdata),
    .o_m_tlast    (m_tlast),
    .o_credit     (credit),
    .o_pub_done   (pub_done),
    .o_event_count(event_count)
  );

  // The two followed events. A mark may only sit on an event that the
  // result really sends, the first mark comes before the second, and each is
  // given once.
  logic         handshake;
  event_t       out_event;
  seq_t         out_seq;
  logic   [1:0] out_marks;
  logic   [1:0] arriving;
  logic   [1:0] sent_r;
  logic   [1:0] left_r;
  logic         marks_legal;
  level_t       first_level;
  event_t       first_event;
  logic         first_final;
  event_t       expect_event_r;
  seq_t         expect_seq_r;
  logic         last_known_r;
  logic         expect_last_r;
  logic         turnable_r;

  assign handshake = m_tvalid && f_m_tready;

  always_comb begin
    out_event.opcode = event_opcode_e'(m_tdata[EV_OPCODE_LSB+:2]);
    out_event.side = side_e'(m_tdata[EV_SIDE_BIT]);
    out_event.level = m_tdata[EV_LEVEL_LSB+:LEVEL_W];
    out_event.qty = m_tdata[EV_QTY_LSB+:EVENT_QTY_W];
    out_event.instr = m_tdata[EV_INSTR_LSB+:INSTR_W];
    out_seq = m_tdata[EV_SEQ_LSB+:SEQ_W];
    out_marks = marks_of(out_event.qty);
  end

  always_comb begin
    arriving = '0;
    marks_legal = 1'b1;
    first_level = '0;
    if (f_res_valid && f_res.event_valid) begin
      arriving = event_marks;
    end
    for (int k = 0; k < NUM_EVENT_LEVELS; k++) begin
      if (f_res_valid && f_res.publish) begin
        if ((arriving & publish_marks[k]) != '0) begin
          marks_legal = 1'b0;
        end
        arriving |= publish_marks[k];
        if (publish_marks[k][0]) begin
          first_level = level_t'(k);
        end
      end
    end
    if ((!f_res_valid || !(f_res.event_valid || f_res.publish)) && event_marks != '0) begin
      marks_legal = 1'b0;
    end
    if (!f_res_valid || !f_res.publish) begin
      for (int k = 0; k < NUM_EVENT_LEVELS; k++) begin
        if (publish_marks[k] != '0) begin
          marks_legal = 1'b0;
        end
      end
    end
    if (f_res_valid && f_res.publish && event_marks != '0) begin
      marks_legal = 1'b0;
    end
    if ((arriving & sent_r) != '0 || (arriving[1] && !sent_r[0])) begin
      marks_legal = 1'b0;
    end
  end

  always_comb begin
    first_event = f_res.event_data;
    first_final = 1'b1;
    if (f_res.publish) begin
      first_event.opcode = EV_RESYNC;
      first_event.level = first_level;
      first_event.qty = f_res.publish_qty[first_level];
      first_final = first_level == LAST_LEVEL && f_res.event_data.side == SIDE_ASK;
    end
  end

  // Content, TLAST and SEQ that the first followed event must leave with
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_r <= '0;
      left_r <= '0;
    end else begin
      sent_r <= sent_r | arriving;
      if (handshake) begin
        left_r <= left_r | out_marks;
      end
    end
    if (arriving[0]) begin
      expect_event_r <= first_event;
      expect_seq_r   <= f_res.seq;
      last_known_r   <= !first_final || f_res.last;
      expect_last_r  <= first_final && f_res.last;
      turnable_r     <= !f_res.publish && !f_res.op_last;
    end else if (sent_r[0] && f_res_valid) begin
      turnable_r <= 1'b0;
      if (turnable_r && f_res.turn) begin
        expect_event_r.opcode <= EV_RESYNC;
      end
      if (!last_known_r && (f_res.event_valid || f_res.publish)) begin
        last_known_r <= 1'b1;
      end else if (!last_known_r && f_res.last) begin
        last_known_r  <= 1'b1;
        expect_last_r <= 1'b1;
        expect_seq_r  <= f_res.seq;
      end
    end
  end

  // Each followed event leaves once, after it was sent, and the second not
  // before the first. The first leaves with its own content, and with TLAST
  // exactly when it ends its packet.
  logic ok_event_order;
  logic ok_tlast;

  assign ok_event_order = !handshake || ((out_marks & (left_r | ~sent_r)) == '0
      && !(out_marks[1] && !left_r[0])
      && (!out_marks[0] || (out_event == expect_event_r && out_seq == expect_seq_r)));
  assign ok_tlast = !handshake || !out_marks[0] || (last_known_r && m_tlast == expect_last_r);

  assign o_active = rst_n;
  assign o_checks = {ok_tlast, ok_event_order};
  assign o_assumes = legal && narrow && marks_legal;

endmodule
