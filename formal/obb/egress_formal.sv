// Proof harness of the egress
module obb_egress_formal
  import tio_obb_pkg::*;
(
  input  logic          clk,
  input  logic          f_res_valid,
  input  result_t       f_res,
  input  logic          f_m_tready,
  output logic          o_active,
  output logic    [2:0] o_checks,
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

  // Invariants for induction
  // The harness's counts and flags agree with the egress, and each followed
  // event that was sent and has not left sits in exactly one place, the
  // first ahead of the second, with the first one's content as it will
  // leave. Places are the output register (0), the FIFO from its head (1 to
  // 12) and the hold register (13), and within a publish item its levels.
  // The head is the egress's own copy, and the places behind it are words
  // of the memory.
  localparam int unsigned FIFO_DEPTH = EGRESS_CREDITS;
  localparam int unsigned HOLD_PLACE = FIFO_DEPTH + 1;
  localparam int unsigned PLACES = FIFO_DEPTH + 2;
  localparam int unsigned POS_W = $clog2(PLACES * NUM_EVENT_LEVELS);
  localparam int unsigned SUM_W = OWED_W + 1;

  typedef struct packed {
    logic   publish;
    logic   last;
    event_t event_data;
    seq_t   seq;
  } item_t;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Entry of the FIFO at a distance from its head
  function automatic int unsigned fifo_index(input logic [$clog2(FIFO_DEPTH)-1:0] head,
                                             input int unsigned distance);
    logic [4:0] index;
    index = 5'(head) + 5'(distance);
    return (index >= 5'(FIFO_DEPTH)) ? 32'(index - 5'(FIFO_DEPTH)) : 32'(index);
  endfunction

  logic         place_valid [PLACES];
  item_t        place_item  [PLACES];
  level_t       place_from  [PLACES];
  publish_qty_t pub_qty     [2];
  logic   [1:0] waiting;

  always_comb begin
    pub_qty[0] = dut.pub_qty_r[0];
    pub_qty[1] = dut.pub_qty_r[1];
    waiting = '0;
    place_valid[0] = 1'b0;
    place_item[0] = item_t'(dut.hold_r);
    place_from[0] = '0;
    for (int place = 1; place <= FIFO_DEPTH; place++) begin
      place_valid[place] = 32'(dut.fill_r) >= place;
      place_item[place] = item_t'(dut.head);
      if (place > 1) begin
        place_item[place] = item_t'(dut.u_fifo.mem_r[0]);
        for (int index = 0; index < FIFO_DEPTH; index++) begin
          if (fifo_index(dut.rd_ptr_r, place - 1) == index) begin
            place_item[place] = item_t'(dut.u_fifo.mem_r[index]);
          end
        end
      end
      place_from[place] = (place == 1) ? dut.pub_level_r : '0;
    end
    place_valid[HOLD_PLACE] = dut.hold_valid_r;
    place_item[HOLD_PLACE] = item_t'(dut.hold_r);
    place_from[HOLD_PLACE] = (dut.fill_r == '0) ? dut.pub_level_r : '0;
    for (int place = 1; place < PLACES; place++) begin
      if (place_valid[place] && place_item[place].publish && place_from[place] != LAST_LEVEL) begin
        waiting[place_item[place].event_data.side] = 1'b1;
      end
    end
  end

  // Marks at every place, and the first one's beat checked where it sits.
  // Levels 0 to 14 of a publish item are in the publish buffers, and at most
  // one item of each side still reads them, so those levels are looked up
  // once per side. Flags for one and for more than one find a mark that sits
  // twice, which solvers handle far better than a count.
  logic   [1:0] found;
  logic   [1:0] twice;
  pos_t   [1:0] pos;
  logic         first_ok;
  logic   [1:0] mark_here;
  logic         side_waiting[2];
  int unsigned  side_place  [2];
  level_t       side_from   [2];
  instr_t       side_instr  [2];
  event_t       beat_event;
  logic         beat_held;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      side_waiting[side] = 1'b0;
      side_place[side] = 0;
      side_from[side] = '0;
      side_instr[side] = '0;
      for (int place = 1; place < PLACES; place++) begin
        if (place_valid[place] && place_item[place].publish && place_from[place] != LAST_LEVEL
            && place_item[place].event_data.side == side_e'(side)) begin
          side_waiting[side] = 1'b1;
          side_place[side] = place;
          side_from[side] = place_from[place];
          side_instr[side] = place_item[place].event_data.instr;
        end
      end
    end
  end

  always_comb begin
    found = '0;
    twice = '0;
    pos = '0;
    first_ok = 1'b1;
    mark_here = '0;
    beat_event = '0;
    beat_held = 1'b0;

    // Output register
    for (int m = 0; m < 2; m++) begin
      if (dut.out_valid_r && marks_of(dut.out_event_r.qty)[m]) begin
        found[m] = 1'b1;
      end
    end
    if (dut.out_valid_r && marks_of(dut.out_event_r.qty)[0]) begin
      first_ok &= dut.out_event_r == expect_event_r && dut.out_seq_r == expect_seq_r
          && dut.out_last_r == expect_last_r && last_known_r && !turnable_r;
    end

    // Each item's own event, level 15 of a publish item
    for (int place = 1; place < PLACES; place++) begin
      beat_event = place_item[place].event_data;
      beat_held = place == HOLD_PLACE;
      if (place_item[place].publish) begin
        beat_event.opcode = EV_RESYNC;
        beat_event.level = LAST_LEVEL;
      end
      mark_here = place_valid[place] ? marks_of(beat_event.qty) : '0;
      for (int m = 0; m < 2; m++) begin
        if (mark_here[m]) begin
          twice[m] |= found[m];
          found[m] = 1'b1;
          pos[m] = pos_t'(place * NUM_EVENT_LEVELS + NUM_EVENT_LEVELS - 1);
        end
      end
      if (mark_here[0]) begin
        first_ok &= beat_event == expect_event_r && place_item[place].seq == expect_seq_r
            && place_item[place].last == expect_last_r && (last_known_r || beat_held);
        if (beat_held && last_known_r) begin
          first_ok &= place_item[place].last || (place_item[place].publish
              && place_item[place].event_data.side == SIDE_BID && pair_open_r && pair_publish_r);
        end
        if (beat_held && !place_item[place].publish) begin
          first_ok &= turnable_r == dut.hold_open_r;
        end else begin
          first_ok &= !turnable_r;
        end
      end
    end

    // Levels 0 to 14 in the publish buffers
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < NUM_EVENT_LEVELS - 1; k++) begin
        beat_event.opcode = EV_RESYNC;
        beat_event.side = side_e'(side);
        beat_event.level = level_t'(k);
        beat_event.qty = pub_qty[side][k];
        beat_event.instr = side_instr[side];
        mark_here = (side_waiting[side] && level_t'(k) >= side_from[side])
            ? marks_of(beat_event.qty) : '0;
        for (int m = 0; m < 2; m++) begin
          if (mark_here[m]) begin
            twice[m] |= found[m];
            found[m] = 1'b1;
            pos[m] = pos_t'(side_place[side] * NUM_EVENT_LEVELS + k);
          end
        end
        if (mark_here[0]) begin
          first_ok &= beat_event == expect_event_r && dut.pub_seq_r == expect_seq_r
              && !expect_last_r && last_known_r && !turnable_r;
        end
      end
    end
  end

  logic [1:0] flying;
  logic       ok_marks;
  logic       ok_harness;
  sum_t       items;

  assign flying = sent_r & ~left_r;
  assign items = sum_t'(dut.hold_valid_r) + sum_t'(dut.fill_r)
      + sum_t'(dut.out_valid_r && dut.out_final_r) + sum_t'(credit);

  assign ok_marks = (left_r & ~sent_r) == '0 && (!sent_r[1] || sent_r[0])
      && (!left_r[1] || left_r[0])
      && found == flying && twice == '0
      && (flying != 2'b11 || pos[0] < pos[1])
      && (!flying[0] || (first_ok && (last_known_r || !expect_last_r)));

  assign ok_harness = sum_t'(owed_r) == items && owed_r <= OWED_W'(EGRESS_CREDITS)
      && !(dut.hold_valid_r && dut.hold_r.last && !res_prev_r)
      && (!dut.hold_open_r || (pair_open_r && pair_publish_r == dut.hold_r.publish))
      && (!(pair_open_r && pair_publish_r)
          || (pub_open_r && !pub_done && pair_seq_r == dut.pub_seq_r && !waiting[SIDE_ASK]))
      && (waiting == '0 || pub_open_r);

  // The publish flags and sides that the invariants keep for the items
  // behind the head agree with the memory
  logic ok_tags;

  always_comb begin
    ok_tags = 1'b1;
    for (int place = 2; place <= FIFO_DEPTH; place++) begin
      for (int index = 0; index < FIFO_DEPTH; index++) begin
        if (place_valid[place] && fifo_index(dut.rd_ptr_r, place - 1) == index) begin
          ok_tags &= dut.u_egress_invariants.tag_r[index].publish == place_item[place].publish
              && dut.u_egress_invariants.tag_r[index].side == place_item[place].event_data.side;
        end
      end
    end
  end

  logic ok_invariants;

  assign ok_invariants = ok_marks && ok_harness && ok_tags
      && dut.u_egress_invariants.ok_pointers
      && dut.u_egress_invariants.ok_out_final && dut.u_egress_invariants.ok_hold_open
      && dut.u_egress_invariants.ok_pub_level && dut.u_egress_invariants.ok_pub_done
      && dut.u_egress_invariants.ok_pub_waiting;

  assign o_active = rst_n;
  assign o_checks = {ok_invariants, ok_tlast, ok_event_order};
  assign o_assumes = legal && narrow && marks_legal;

endmodule
