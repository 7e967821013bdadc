// Egress of the order-book builder.
// Results arrive in message order, and the newest event of a packet waits in
// the hold register until the packet's next event or its end decides its TLAST
// and SEQ. Released items queue in a FIFO in a register-file macro, whose
// oldest item is read ahead to the FIFO head, and the head feeds the output
// register, where a publish item is sent as sixteen resync events, one a
// cycle. A closing event that finds the hold and the FIFO empty goes straight
// to the output register.
module tio_obb_egress
  import tio_obb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Results from the level book
  input logic    i_res_valid,
  input result_t i_res,

  // Level events
  output logic                 o_m_tvalid,
  input  logic                 i_m_tready,
  output logic [M_TDATA_W-1:0] o_m_tdata,
  output logic                 o_m_tlast,

  // Credits and counting
  output logic [1:0] o_credit,
  output logic       o_pub_done,
  output logic       o_event_count
);

  localparam int unsigned FIFO_DEPTH = EGRESS_CREDITS;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned NUM_SIDES = 2;
  localparam level_t LAST_LEVEL = level_t'(NUM_EVENT_LEVELS - 1);

  // An item is one event or one side of a publish. seq is the SEQ of the
  // item's final event, and last is its TLAST. A publish item keeps the
  // quantity of its level 15 in event_data.qty.
  typedef struct packed {
    logic   publish;
    logic   last;
    event_t event_data;
    seq_t   seq;
  } item_t;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [FILL_W-1:0] fill_t;

  // Result kinds
  logic  new_item;
  logic  close_only;
  logic  retire_on_arrival;
  item_t new_entry;

  assign new_item = i_res_valid && (i_res.event_valid || i_res.publish);
  assign close_only = i_res_valid && i_res.last && !new_item;
  assign retire_on_arrival = i_res_valid && !new_item;

  always_comb begin
    new_entry.publish = i_res.publish;
    new_entry.last = i_res.last;
    new_entry.event_data = i_res.event_data;
    new_entry.seq = i_res.seq;
    if (i_res.publish) begin
      new_entry.event_data.qty = i_res.publish_qty[LAST_LEVEL];
    end
  end

  // Hold register
  logic  hold_valid_r;
  logic  hold_open_r;
  item_t hold_r;

  logic  turn_held;
  logic  release_hold;
  logic  direct;
  logic  take_new;
  logic  push;
  item_t held;
  item_t push_entry;

  // Only an event of the message still in progress can be turned. The flag
  // drops with the message's last result even when the event stays held.
  assign turn_held = i_res_valid && i_res.turn && hold_valid_r && hold_open_r;
  assign release_hold = hold_valid_r && (hold_r.last || new_item || close_only);
  assign direct = new_item && i_res.last && !hold_valid_r;
  assign take_new = new_item && !direct;
  assign push = release_hold || direct;

  // A result with last and no event closes the packet on the held item, which
  // then carries that result's SEQ on its final event.
  always_comb begin
    held = hold_r;
    if (turn_held) begin
      held.event_data.opcode = EV_RESYNC;
    end
    if (close_only) begin
      held.last = 1'b1;
      held.seq  = i_res.seq;
    end
    push_entry = direct ? new_entry : held;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_open_r  <= 1'b0;
    end else if (take_new) begin
      hold_valid_r <= 1'b1;
      hold_open_r  <= !i_res.op_last;
    end else begin
      if (release_hold) begin
        hold_valid_r <= 1'b0;
      end
      if (release_hold || (i_res_valid && i_res.op_last)) begin
        hold_open_r <= 1'b0;
      end
    end
  end

  // A turn without a new item only rewrites the opcode. A close in the same
  // cycle releases the item, so its last and SEQ are never kept.
  always_ff @(posedge i_clk) begin
    if (take_new) begin
      hold_r <= new_entry;
    end else if (turn_held) begin
      hold_r.event_data.opcode <= EV_RESYNC;
    end
  end

  // Publish quantities
  // Only one PUBLISH is in flight, so one buffer per side and one SEQ serve
  // it. The bid side can still be sending when the ask result arrives. Level
  // 15 travels in its item, so the buffers are free once the ask side's level
  // 14 has been sent.
  publish_qty_t [NUM_SIDES-1:0] pub_qty_r;
  seq_t                         pub_seq_r;

  always_ff @(posedge i_clk) begin
    if (i_res_valid && i_res.publish) begin
      pub_qty_r[i_res.event_data.side] <= i_res.publish_qty;
      pub_seq_r <= i_res.seq;
    end
  end

  // Item FIFO
  //
  // Every item is written to the memory, and the FIFO head is a copy of the
  // oldest one. An item written into an empty FIFO, or behind a head that
  // leaves in the same cycle, is also loaded into head_r. Otherwise a pop
  // reads the item behind the head, which the memory then holds on its read
  // data until the next read. That item was written at least a cycle
  // earlier, and a write in the pop cycle goes further back, so the read
  // never meets the write.
  localparam int unsigned ITEM_W = $bits(item_t);

  ptr_t   rd_ptr_r;
  ptr_t   wr_ptr_r;
  fill_t  fill_r;
  level_t pub_level_r;
  item_t  head_r;
  logic   head_read_r;

  logic   fifo_empty;
  item_t  fifo_rdata;
  item_t  head;
  logic   peek;
  logic   bypass;
  logic   fifo_write;
  logic   fifo_read;
  logic   head_write;
  logic   pop;
  logic   serialize;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(FIFO_DEPTH - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  tio_ram_1r1w #(
    .DEPTH    (FIFO_DEPTH),
    .WIDTH    (ITEM_W),
    .USE_MACRO(1'b1)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_ren  (fifo_read),
    .i_raddr(next_ptr(rd_ptr_r)),
    .o_rdata(fifo_rdata),
    .i_wen  (fifo_write),
    .i_waddr(wr_ptr_r),
    .i_wdata(push_entry)
  );

  assign fifo_empty = (fill_r == '0);
  assign head = head_read_r ? fifo_rdata : head_r;
  assign bypass = fifo_empty && push && !push_entry.publish;

  // A held publish item sends its first fifteen events from the hold register
  // while the FIFO is empty. Only its level 15 waits for the packet rule, so
  // that a second PUBLISH in the same packet can start.
  assign peek = fifo_empty && hold_valid_r && hold_r.publish && (pub_level_r != LAST_LEVEL);

  // Next beat
  item_t  source;
  logic   beat_valid;
  event_t beat_event;
  seq_t   beat_seq;
  logic   beat_last;
  logic   beat_final;
  logic   beat_pub_end;

  always_comb begin
    if (!fifo_empty) begin
      source = head;
    end else if (peek) begin
      source = hold_r;
    end else begin
      source = push_entry;
    end

    beat_valid = !fifo_empty || peek || bypass;
    beat_event = source.event_data;
    beat_seq = source.seq;
    beat_last = source.last;
    beat_final = 1'b1;
    beat_pub_end = 1'b0;
    if (source.publish) begin
      beat_final = (pub_level_r == LAST_LEVEL);
      beat_event.opcode = EV_RESYNC;
      beat_event.level = pub_level_r;
      if (!beat_final) begin
        beat_event.qty = pub_qty_r[source.event_data.side][pub_level_r];
        beat_seq = pub_seq_r;
      end
      beat_last = source.last && beat_final;
      beat_pub_end = (pub_level_r == LAST_LEVEL - 1) && (source.event_data.side == SIDE_ASK);
    end
  end

  // Output register
  logic   out_valid_r;
  logic   out_final_r;
  event_t out_event_r;
  seq_t   out_seq_r;
  logic   out_last_r;

  logic   out_ready;
  logic   load;
  logic   handshake;

  assign out_ready = !out_valid_r || i_m_tready;
  assign load = out_ready && beat_valid;
  assign handshake = out_valid_r && i_m_tready;
  assign serialize = load && source.publish;
  assign pop = load && !fifo_empty && beat_final;
  assign fifo_write = push && !(bypass && out_ready);
  assign fifo_read = pop && (fill_r > fill_t'(1));
  assign head_write = fifo_write && (fill_r == fill_t'(pop));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      fill_r <= '0;
      pub_level_r <= '0;
      head_read_r <= 1'b0;
    end else begin
      fill_r <= fill_r + fill_t'(fifo_write) - fill_t'(pop);
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      if (fifo_write) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (serialize) begin
        pub_level_r <= pub_level_r + level_t'(1);
      end
      if (fifo_read) begin
        head_read_r <= 1'b1;
      end else if (head_write) begin
        head_read_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_write) begin
      head_r <= push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_final_r <= 1'b0;
    end else if (out_ready) begin
      out_valid_r <= beat_valid;
      out_final_r <= beat_valid && beat_final;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_event_r <= beat_event;
      out_seq_r   <= beat_seq;
      out_last_r  <= beat_last;
    end
  end

  // Stream port
  // TVALID is gated with the reset so that it is low from the first reset
  // cycle, before the synchronous reset has cleared the flop.
  always_comb begin
    o_m_tdata = '0;
    o_m_tdata[EV_OPCODE_LSB+:2] = out_event_r.opcode;
    o_m_tdata[EV_SIDE_BIT] = out_event_r.side;
    o_m_tdata[EV_LEVEL_LSB+:LEVEL_W] = out_event_r.level;
    o_m_tdata[EV_QTY_LSB+:EVENT_QTY_W] = out_event_r.qty;
    o_m_tdata[EV_INSTR_LSB+:INSTR_W] = out_event_r.instr;
    o_m_tdata[EV_SEQ_LSB+:SEQ_W] = out_seq_r;
  end

  assign o_m_tvalid = out_valid_r && i_rst_n;
  assign o_m_tlast  = out_last_r;

  // Credits, publish end and event count
  // The publish end is reported when the ask side's level 14 moves to the
  // output register, which is the last read of the publish buffers.
  logic [1:0] credit_r;
  logic       pub_done_r;
  logic       event_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      pub_done_r <= 1'b0;
      event_count_r <= 1'b0;
    end else begin
      credit_r <= 2'(retire_on_arrival) + 2'(handshake && out_final_r);
      pub_done_r <= load && beat_pub_end;
      event_count_r <= handshake;
    end
  end

  assign o_credit = credit_r;
  assign o_pub_done = pub_done_r;
  assign o_event_count = event_count_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned OWED_W = $clog2(EGRESS_CREDITS + 3);

  typedef logic [OWED_W-1:0] owed_t;

  // Results received and not yet given back on o_credit
  owed_t                 owed_r;
  owed_t                 items;
  logic  [NUM_SIDES-1:0] pub_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      pub_busy_r <= '0;
    end else begin
      owed_r <= owed_r + owed_t'(i_res_valid) - owed_t'(o_credit);
      if (load && source.publish && (pub_level_r == LAST_LEVEL - 1)) begin
        pub_busy_r[source.event_data.side] <= 1'b0;
      end
      if (i_res_valid && i_res.publish) begin
        pub_busy_r[i_res.event_data.side] <= 1'b1;
      end
    end
  end

  assign items = owed_t'(hold_valid_r) + owed_t'(fill_r) + owed_t'(out_valid_r && out_final_r);

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
    o_m_tdata
  ) && $stable(
    o_m_tlast
  ));

  a_result_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |=> !i_res_valid);

  a_result_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> !(i_res.event_valid && i_res.publish));

  a_closed_hold_leaves_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r && hold_r.last |-> !i_res_valid);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_write |-> fill_r < fill_t'(FIFO_DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !fifo_empty);

  // The read never meets the write
  logic read_at_write;

  assign read_at_write = fifo_read && fifo_write && next_ptr(rd_ptr_r) == wr_ptr_r;

  a_fifo_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_at_write);

  a_fifo_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= fill_t'(FIFO_DEPTH));

  a_credits_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r == items + owed_t'(o_credit));

  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= owed_t'(EGRESS_CREDITS));

  a_publish_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && i_res.publish |-> !pub_busy_r[i_res.event_data.side]);

  a_publish_level_in_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pub_level_r != '0 |-> (!fifo_empty && head.publish) || (fifo_empty && hold_valid_r
    && hold_r.publish));

  c_close_replaces_seq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_only && hold_valid_r);

  c_turn_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) turn_held);

  c_publish_closed_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_only && hold_valid_r && hold_r.publish);

  c_publish_peek :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load && peek);

  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_r == fill_t'(FIFO_DEPTH));

  c_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass && out_ready);
`endif

endmodule
