// Event order and TLAST of the egress
module tio_obb_egress_props
  import tio_obb_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_res_valid,
  input result_t                 i_res,
  input logic                    o_m_tvalid,
  input logic                    i_m_tready,
  input logic    [M_TDATA_W-1:0] o_m_tdata,
  input logic                    o_m_tlast
);

  localparam int unsigned FLIGHT_W = 10;
  localparam level_t LAST_LEVEL = level_t'(NUM_EVENT_LEVELS - 1);

  typedef logic [FLIGHT_W-1:0] flight_t;

  // One event at a time is followed from its result to the output. In a
  // proof the choice of event is free, in simulation the next event after
  // the last one that left is taken.
  logic   pick;
  level_t pick_level;

`ifdef OBB_FORMAL
  (* anyseq *)logic   free_pick;
  (* anyseq *)level_t free_level;

  assign pick       = free_pick;
  assign pick_level = free_level;
`else
  level_t level_turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_turn_r <= '0;
    end else if (i_res_valid) begin
      level_turn_r <= level_turn_r + level_t'(7);
    end
  end

  assign pick       = 1'b1;
  assign pick_level = level_turn_r;
`endif

  // Events in and out
  logic    handshake;
  flight_t arriving;
  flight_t flight_r;
  event_t  out_event;
  seq_t    out_seq;

  assign handshake = o_m_tvalid && i_m_tready;
  assign arriving = !i_res_valid ? '0 :
      i_res.publish ? flight_t'(NUM_EVENT_LEVELS) : flight_t'(i_res.event_valid);

  always_comb begin
    out_event.opcode = event_opcode_e'(o_m_tdata[EV_OPCODE_LSB+:2]);
    out_event.side = side_e'(o_m_tdata[EV_SIDE_BIT]);
    out_event.level = o_m_tdata[EV_LEVEL_LSB+:LEVEL_W];
    out_event.qty = o_m_tdata[EV_QTY_LSB+:EVENT_QTY_W];
    out_event.instr = o_m_tdata[EV_INSTR_LSB+:INSTR_W];
    out_seq = o_m_tdata[EV_SEQ_LSB+:SEQ_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + arriving - flight_t'(handshake);
    end
  end

  // The followed event. Its TLAST is known once the packet's next event or
  // its end arrives. An event of the first result of a pair turns to resync
  // when the pair's second result asks for it.
  logic    watch_r;
  flight_t ahead_r;
  event_t  expect_event_r;
  seq_t    expect_seq_r;
  logic    last_known_r;
  logic    expect_last_r;
  logic    turnable_r;
  logic    arm;
  event_t  arm_event;
  logic    arm_final;
  logic    watched_out;

  assign arm = i_res_valid && (i_res.event_valid || i_res.publish) && pick
      && (!watch_r || watched_out);
  assign watched_out = watch_r && handshake && ahead_r == '0;

  always_comb begin
    arm_event = i_res.event_data;
    arm_final = 1'b1;
    if (i_res.publish) begin
      arm_event.opcode = EV_RESYNC;
      arm_event.level = pick_level;
      arm_event.qty = i_res.publish_qty[pick_level];
      arm_final = pick_level == LAST_LEVEL && i_res.event_data.side == SIDE_ASK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
    end else if (arm) begin
      watch_r <= 1'b1;
      ahead_r <= flight_r - flight_t'(handshake) + (i_res.publish ? flight_t'(pick_level) : '0);
      expect_event_r <= arm_event;
      expect_seq_r <= i_res.seq;
      last_known_r <= !arm_final || i_res.last;
      expect_last_r <= arm_final && i_res.last;
      turnable_r <= !i_res.publish && !i_res.op_last;
    end else if (watch_r) begin
      if (watched_out) begin
        watch_r <= 1'b0;
      end
      if (handshake && ahead_r != '0) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (i_res_valid) begin
        turnable_r <= 1'b0;
        if (turnable_r && i_res.turn) begin
          expect_event_r.opcode <= EV_RESYNC;
        end
        if (!last_known_r && (i_res.event_valid || i_res.publish)) begin
          last_known_r <= 1'b1;
        end else if (!last_known_r && i_res.last) begin
          last_known_r  <= 1'b1;
          expect_last_r <= 1'b1;
          expect_seq_r  <= i_res.seq;
        end
      end
    end
  end

  // Every event that leaves was sent in, and the followed one leaves in its
  // place with its own content
  logic ok_event_order;
  logic ok_tlast;

  assign ok_event_order = !handshake || (flight_r != '0 && (!watched_out
      || (out_event == expect_event_r && out_seq == expect_seq_r)));
  assign ok_tlast = !watched_out || (last_known_r && o_m_tlast == expect_last_r);

  p_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_event_order);

  p_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_tlast);

endmodule

bind tio_obb_egress tio_obb_egress_props u_egress_props (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_res_valid(i_res_valid),
  .i_res      (i_res),
  .o_m_tvalid (o_m_tvalid),
  .i_m_tready (i_m_tready),
  .o_m_tdata  (o_m_tdata),
  .o_m_tlast  (o_m_tlast)
);

// Invariants of the egress's own state. The proof of the egress needs them
// to close by induction, and they hold in every reachable state.
module tio_obb_egress_invariants
  import tio_obb_pkg::*;
#(
  parameter  int unsigned FIFO_DEPTH = EGRESS_CREDITS,
  localparam int unsigned PTR_W      = $clog2(FIFO_DEPTH),
  localparam int unsigned FILL_W     = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned ITEM_W     = 2 + $bits(event_t) + SEQ_W
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_hold_valid,
  input logic                i_hold_open,
  input logic   [ITEM_W-1:0] i_hold,
  input logic   [ITEM_W-1:0] i_head,
  input logic                i_fifo_write,
  input logic   [ITEM_W-1:0] i_fifo_wdata,
  input logic   [ PTR_W-1:0] i_rd_ptr,
  input logic   [ PTR_W-1:0] i_wr_ptr,
  input logic   [FILL_W-1:0] i_fill,
  input level_t              i_pub_level,
  input logic                i_pub_done,
  input logic                i_out_valid,
  input logic                i_out_final
);

  localparam level_t LAST_LEVEL = level_t'(NUM_EVENT_LEVELS - 1);

  typedef struct packed {
    logic   publish;
    logic   last;
    event_t event_data;
    seq_t   seq;
  } item_t;

  typedef struct packed {
    logic  publish;
    side_e side;
  } tag_t;

  // Entry of the FIFO at a distance from its head. The sum stays below
  // twice the depth while the pointers are in range.
  function automatic logic [PTR_W-1:0] fifo_index(input logic [PTR_W-1:0] head,
                                                  input logic [FILL_W-1:0] distance);
    logic [FILL_W:0] index;
    index = (FILL_W + 1)'(head) + (FILL_W + 1)'(distance);
    if (index >= (FILL_W + 1)'(FIFO_DEPTH)) begin
      index = index - (FILL_W + 1)'(FIFO_DEPTH);
    end
    return PTR_W'(index);
  endfunction

  // The items behind the head are in a macro, so we keep the publish flag
  // and side of every item as it is written
  item_t wdata;
  tag_t  tag_r [FIFO_DEPTH];

  assign wdata = item_t'(i_fifo_wdata);

  always_ff @(posedge i_clk) begin
    if (i_fifo_write) begin
      tag_r[i_wr_ptr] <= '{publish: wdata.publish, side: wdata.event_data.side};
    end
  end

  // Items in order from the FIFO head to the hold register. A publish item
  // still needs the publish buffers unless it is the one being sent and has
  // reached level 15.
  localparam int unsigned PLACES = FIFO_DEPTH + 1;

  item_t hold;
  item_t head;
  logic  fifo_empty;
  logic  source_publish;
  logic  item_valid     [PLACES];
  tag_t  item           [PLACES];
  logic  item_source    [PLACES];
  logic  item_waiting   [PLACES];
  logic  bid_waiting;
  logic  ask_waiting;
  logic  waiting_twice;
  logic  ask_first;

  assign hold = item_t'(i_hold);
  assign head = item_t'(i_head);
  assign fifo_empty = i_fill == '0;

  always_comb begin
    item_valid[0] = !fifo_empty;
    item[0] = '{publish: head.publish, side: head.event_data.side};
    item_source[0] = 1'b1;
    for (int place = 1; place < FIFO_DEPTH; place++) begin
      item_valid[place] = 32'(i_fill) > place;
      item[place] = tag_r[0];
      for (int index = 0; index < FIFO_DEPTH; index++) begin
        if (fifo_index(i_rd_ptr, FILL_W'(place)) == PTR_W'(index)) begin
          item[place] = tag_r[index];
        end
      end
      item_source[place] = 1'b0;
    end
    item_valid[FIFO_DEPTH] = i_hold_valid;
    item[FIFO_DEPTH] = '{publish: hold.publish, side: hold.event_data.side};
    item_source[FIFO_DEPTH] = fifo_empty;
  end

  always_comb begin
    source_publish = fifo_empty ? i_hold_valid && hold.publish : item[0].publish;
    bid_waiting = 1'b0;
    ask_waiting = 1'b0;
    waiting_twice = 1'b0;
    ask_first = 1'b0;
    for (int place = 0; place < PLACES; place++) begin
      item_waiting[place] = item_valid[place] && item[place].publish
          && (!item_source[place] || i_pub_level != LAST_LEVEL);
      if (item_waiting[place] && item[place].side == SIDE_BID) begin
        waiting_twice |= bid_waiting;
        bid_waiting = 1'b1;
      end
      if (item_waiting[place] && item[place].side == SIDE_ASK) begin
        waiting_twice |= ask_waiting;
        ask_first |= !bid_waiting;
        ask_waiting = 1'b1;
      end
    end
  end

  logic ok_pointers;
  logic ok_out_final;
  logic ok_hold_open;
  logic ok_pub_level;
  logic ok_pub_done;
  logic ok_pub_waiting;

  assign ok_pointers = i_fill <= FILL_W'(FIFO_DEPTH) && 32'(i_rd_ptr) < FIFO_DEPTH
      && i_wr_ptr == fifo_index(
      i_rd_ptr, i_fill
  );
  assign ok_out_final = !i_out_final || i_out_valid;
  assign ok_hold_open = !i_hold_open || (i_hold_valid && !hold.last);
  assign ok_pub_level = i_pub_level == '0 || source_publish;
  assign ok_pub_done = !i_pub_done || (i_pub_level == LAST_LEVEL && !bid_waiting && !ask_waiting);
  assign ok_pub_waiting = !waiting_twice && !(ask_first && bid_waiting);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pointers);

  a_out_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_out_final);

  a_hold_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_hold_open);

  a_pub_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pub_level);

  a_pub_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pub_done);

  a_pub_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pub_waiting);

endmodule

bind tio_obb_egress tio_obb_egress_invariants u_egress_invariants (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_hold_valid(hold_valid_r),
  .i_hold_open (hold_open_r),
  .i_hold      (hold_r),
  .i_head      (head),
  .i_fifo_write(fifo_write),
  .i_fifo_wdata(push_entry),
  .i_rd_ptr    (rd_ptr_r),
  .i_wr_ptr    (wr_ptr_r),
  .i_fill      (fill_r),
  .i_pub_level (pub_level_r),
  .i_pub_done  (pub_done_r),
  .i_out_valid (out_valid_r),
  .i_out_final (out_final_r)
);
