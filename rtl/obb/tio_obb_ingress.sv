// Ingress and slot scheduler. Every accepted message is decoded at the port
// into one of two buffer entries, and the scheduler starts a slot every second
// cycle: the next slot of the head message when its credit, clear, publish and
// maintenance checks pass, a maintenance slot otherwise. The unit also runs
// the memory sweep after reset, and for a CLEAR_ALL once its close slot has
// left the level book.
module tio_obb_ingress
  import tio_obb_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = NUM_INSTR,
  parameter  int unsigned INIT_DEPTH  = NUM_INSTR,
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Order messages
  input  logic                 i_s_tvalid,
  output logic                 o_s_tready,
  input  logic [S_TDATA_W-1:0] i_s_tdata,
  input  logic                 i_s_tlast,

  // Slots
  output logic  o_slot_valid,
  output slot_t o_slot,

  // Memory sweep
  output logic                   o_init_valid,
  output logic [INIT_ADDR_W-1:0] o_init_addr,
  output logic                   o_init_busy,
  output logic                   o_flush,

  // Flow control
  output instr_t       o_clear_instr,
  input  logic         i_clear_ok,
  input  logic         i_sweep_req,
  input  logic   [1:0] i_credit,
  input  logic         i_pub_done,

  // Window requests
  input  logic      i_book_req,
  input  instr_t    i_book_instr,
  input  side_e     i_book_side,
  output logic      o_book_issued,
  input  logic      i_order_req,
  input  order_id_t i_order_id,
  output logic      o_order_issued,

  // Counter pulses
  output logic [NUM_MSG_COUNTERS-1:0] o_msg_count
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(EGRESS_CREDITS + 1);
  localparam int unsigned RUN_W = $clog2(MAINT_INTERVAL);
  localparam int unsigned DRAIN_W = $clog2(RESULT_OFFSET + 1);
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(MAINT_INTERVAL - 1);
  localparam logic [RUN_W-1:0] RUN_PAIR_MAX = RUN_W'(MAINT_INTERVAL - 2);
  localparam logic [INIT_ADDR_W-1:0] INIT_LAST = INIT_ADDR_W'(INIT_DEPTH - 1);
  localparam int unsigned HELD_YIELD_CYCLES = 4 * MAINT_INTERVAL - 8;
  localparam int unsigned LOOKUP_WAIT_W = $clog2(HELD_YIELD_CYCLES + 1);

  typedef enum logic [1:0] {
    STATE_RUN   = 2'd0,
    STATE_DRAIN = 2'd1,
    STATE_SWEEP = 2'd2
  } state_e;

  // Decoded message as the buffer holds it. The kind is that of the first
  // slot, and pair marks a MODIFY or PUBLISH, which takes a second slot.
  typedef struct packed {
    slot_kind_e kind;
    logic       pair;
    logic       clear_all;
    logic       last;
    side_e      side;
    instr_t     instr;
    seq_t       seq;
    order_id_t  order_id;
    price_t     price;
    qty_t       qty;
  } message_t;

  // Port decode
  logic                              accept;
  logic       [        OPCODE_W-1:0] in_opcode;
  logic       [     MSG_INSTR_W-1:0] in_instr;
  qty_t                              in_qty;
  slot_kind_e                        in_kind;
  logic                              in_known;
  logic                              in_needs_qty;
  logic                              in_pair;
  logic       [NUM_MSG_COUNTERS-1:0] in_count;
  logic                              in_instr_bad;
  logic                              in_malformed;
  message_t                          in_message;
  logic                              push;
  logic       [NUM_MSG_COUNTERS-1:0] msg_count_r;

  // Input buffer, entry 0 is the head
  message_t   [    BUFFER_DEPTH-1:0] buffer_r;
  message_t   [    BUFFER_DEPTH-1:0] buffer_nxt;
  logic       [    BUFFER_DEPTH-1:0] buffer_valid_r;
  logic       [    BUFFER_DEPTH-1:0] buffer_valid_nxt;
  message_t                          head;
  logic                              pop;
  instr_t                            clear_instr_r;

  // Scheduler
  state_e                            state_r;
  state_e                            state_nxt;
  logic                              decide;
  logic                              maint_wait;
  logic                              credit_ok;
  logic                              maint_ok;
  logic                              clear_ok;
  logic                              publish_ok;
  logic                              first_go;
  logic                              issue_first;
  logic                              issue_second;
  logic                              issue_message;
  logic                              issue_maint;
  logic                              second_r;
  logic                              second_nxt;
  logic                              pub_busy_r;
  logic                              pub_busy_nxt;
  logic       [           RUN_W-1:0] run_r;
  logic       [           RUN_W-1:0] run_nxt;
  logic       [        CREDIT_W-1:0] credit_r;
  logic       [          CREDIT_W:0] credit_sum;
  logic                              slot_valid_r;
  slot_t                             slot_r;
  slot_t                             slot_nxt;
  logic                              book_issued_r;
  logic                              order_issued_r;

  // Order lookups against the sweep
  logic                              clear_held;
  logic                              lookup_overdue;
  logic                              carry_order;
  logic                              lookup_due;
  logic                              lookup_held_r;
  logic       [   LOOKUP_WAIT_W-1:0] lookup_wait_r;

  // Drain and sweep
  logic       [         DRAIN_W-1:0] drain_r;
  logic       [         DRAIN_W-1:0] drain_nxt;
  logic       [     INIT_ADDR_W-1:0] init_addr_r;
  logic       [     INIT_ADDR_W-1:0] init_addr_nxt;
  logic                              flush_r;

  // Stream handshake
  assign o_s_tready = i_rst_n && (state_r != STATE_SWEEP) && !buffer_valid_r[BUFFER_DEPTH-1];
  assign accept = i_s_tvalid && o_s_tready;

  // Port decode
  assign in_opcode = i_s_tdata[MSG_OPCODE_LSB+:OPCODE_W];
  assign in_instr = i_s_tdata[MSG_INSTR_LSB+:MSG_INSTR_W];
  assign in_qty = i_s_tdata[MSG_QTY_LSB+:QTY_W];

  always_comb begin
    in_kind      = SLOT_CLOSE;
    in_known     = 1'b1;
    in_needs_qty = 1'b0;
    in_pair      = 1'b0;
    in_count     = '0;
    case (in_opcode)
      MSG_ADD: begin
        in_kind           = SLOT_ADD;
        in_needs_qty      = 1'b1;
        in_count[CNT_ADD] = 1'b1;
      end
      MSG_MODIFY: begin
        in_kind              = SLOT_MODIFY;
        in_needs_qty         = 1'b1;
        in_pair              = 1'b1;
        in_count[CNT_MODIFY] = 1'b1;
      end
      MSG_REDUCE: begin
        in_kind              = SLOT_REDUCE;
        in_needs_qty         = 1'b1;
        in_count[CNT_REDUCE] = 1'b1;
      end
      MSG_DELETE: begin
        in_kind              = SLOT_DELETE;
        in_count[CNT_DELETE] = 1'b1;
      end
      MSG_CLEAR: begin
        in_kind             = SLOT_CLEAR;
        in_count[CNT_CLEAR] = 1'b1;
      end
      MSG_PUBLISH: begin
        in_kind               = SLOT_PUBLISH;
        in_pair               = 1'b1;
        in_count[CNT_PUBLISH] = 1'b1;
      end
      MSG_CLEAR_ALL: begin
        in_count[CNT_CLEAR_ALL] = 1'b1;
      end
      default: begin
        in_known = 1'b0;
      end
    endcase
  end

  assign in_instr_bad = (in_opcode != MSG_CLEAR_ALL) && (32'(in_instr) >= INSTRUMENTS);
  assign in_malformed = !in_known || in_instr_bad || (in_needs_qty && (in_qty == '0));

  always_comb begin
    in_message.kind      = in_malformed ? SLOT_CLOSE : in_kind;
    in_message.pair      = in_pair && !in_malformed;
    in_message.clear_all = in_opcode == MSG_CLEAR_ALL;
    in_message.last      = i_s_tlast;
    in_message.side      = (in_opcode == MSG_PUBLISH) ? SIDE_BID : side_e'(i_s_tdata[MSG_SIDE_BIT]);
    in_message.instr     = in_instr[INSTR_W-1:0];
    in_message.seq       = i_s_tdata[MSG_SEQ_LSB+:SEQ_W];
    in_message.order_id  = i_s_tdata[MSG_ORDER_ID_LSB+:ORDER_ID_W];
    in_message.price     = i_s_tdata[MSG_PRICE_LSB+:PRICE_W];
    in_message.qty       = in_qty;
  end

  // A malformed message without TLAST has no slot and no effect, so it is
  // counted and dropped here instead of taking a buffer entry.
  assign push = accept && (!in_malformed || i_s_tlast);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_count_r <= '0;
    end else if (accept) begin
      msg_count_r <= in_malformed ? NUM_MSG_COUNTERS'(1) << CNT_MALFORMED : in_count;
    end else begin
      msg_count_r <= '0;
    end
  end

  // Input buffer
  assign head = buffer_r[0];

  always_comb begin
    buffer_nxt       = buffer_r;
    buffer_valid_nxt = buffer_valid_r;
    if (pop) begin
      buffer_nxt[0]       = buffer_r[1];
      buffer_valid_nxt[0] = buffer_valid_r[1];
      buffer_valid_nxt[1] = 1'b0;
    end
    if (push) begin
      if (buffer_valid_nxt[0]) begin
        buffer_nxt[1]       = in_message;
        buffer_valid_nxt[1] = 1'b1;
      end else begin
        buffer_nxt[0]       = in_message;
        buffer_valid_nxt[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_valid_r <= '0;
    end else begin
      buffer_valid_r <= buffer_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    buffer_r <= buffer_nxt;
  end

  // The CLEAR leaves the buffer when its slot is decided, one cycle before
  // the slot starts. The instrument is held through the slot cycle, so that
  // i_clear_ok still answers for the CLEAR while the order table sees it.
  always_ff @(posedge i_clk) begin
    if (!(issue_first && (head.kind == SLOT_CLEAR))) begin
      clear_instr_r <= buffer_nxt[0].instr;
    end
  end

  assign o_clear_instr = clear_instr_r;

  // Slot checks
  assign decide = (state_r == STATE_RUN) && !slot_valid_r;
  assign maint_wait = i_book_req || i_order_req || i_sweep_req;
  assign credit_ok = head.pair ? (credit_r > CREDIT_W'(1)) : (credit_r != '0);
  assign maint_ok = !lookup_due
      && (!maint_wait || (head.pair ? (run_r < RUN_PAIR_MAX) : (run_r < RUN_MAX)));
  assign clear_ok = (head.kind != SLOT_CLEAR) || i_clear_ok;
  assign publish_ok = (head.kind != SLOT_PUBLISH) || !pub_busy_r;
  assign first_go = buffer_valid_r[0] && !second_r && credit_ok && maint_ok && clear_ok
      && publish_ok;

  // The second slot of a pair goes without checks. Its credit was checked
  // with the first, and its maintenance room too.
  assign issue_second = decide && second_r;
  assign issue_first = decide && first_go;
  assign issue_message = issue_first || issue_second;
  assign issue_maint = decide && !issue_message;
  assign pop = issue_second || (issue_first && !head.pair);

  // An order lookup reads the banks and keeps the sweep off their tiles, so
  // while a CLEAR waits for the sweep it gives its maintenance slot to the
  // sweep for up to HELD_YIELD_CYCLES. Every slot is then a maintenance slot,
  // so it still finishes within 64 cycles. A lookup held back by a CLEAR
  // takes the first slot after the CLEAR may go, ahead of it. Outside a
  // held CLEAR the lookup keeps its slot, so that it is never passed by
  // MAINT_INTERVAL message slots.
  assign clear_held = buffer_valid_r[0] && !second_r && (head.kind == SLOT_CLEAR) && !i_clear_ok;
  assign lookup_overdue = lookup_wait_r >= LOOKUP_WAIT_W'(HELD_YIELD_CYCLES);
  assign carry_order = i_order_req && (!clear_held || lookup_overdue);
  assign lookup_due = i_order_req && lookup_held_r && !clear_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_order_req || (issue_maint && carry_order)) begin
      lookup_held_r <= 1'b0;
      lookup_wait_r <= '0;
    end else begin
      if (issue_maint && clear_held) begin
        lookup_held_r <= 1'b1;
      end
      if (!lookup_overdue) begin
        lookup_wait_r <= lookup_wait_r + LOOKUP_WAIT_W'(1);
      end
    end
  end

  // Slot
  // The id mix of a message is taken from the buffer head rather than at the
  // port, so that the buffer does not carry it.
  order_mix_t head_mix;

  assign head_mix = mix_order_id_banks(head.order_id);

  always_comb begin
    slot_nxt = '0;
    if (second_r) begin
      slot_nxt.kind     = (head.kind == SLOT_MODIFY) ? SLOT_MOVE : SLOT_PUBLISH;
      slot_nxt.last     = head.last;
      slot_nxt.op_last  = 1'b1;
      slot_nxt.side     = (head.kind == SLOT_PUBLISH) ? SIDE_ASK : head.side;
      slot_nxt.instr    = head.instr;
      slot_nxt.seq      = head.seq;
      slot_nxt.order_id = head.order_id;
      slot_nxt.order_mix = head_mix;
      slot_nxt.price    = head.price;
      slot_nxt.qty      = head.qty;
    end else if (first_go) begin
      slot_nxt.kind     = head.kind;
      slot_nxt.last     = head.last && !head.pair;
      slot_nxt.op_last  = !head.pair;
      slot_nxt.side     = head.side;
      slot_nxt.instr    = head.instr;
      slot_nxt.seq      = head.seq;
      slot_nxt.order_id = head.order_id;
      slot_nxt.order_mix = head_mix;
      slot_nxt.price    = head.price;
      slot_nxt.qty      = head.qty;
    end else begin
      slot_nxt.kind     = SLOT_MAINT;
      slot_nxt.side     = i_book_side;
      slot_nxt.instr    = i_book_instr;
      slot_nxt.order_id = i_order_id;
      slot_nxt.order_mix = mix_order_id_banks(i_order_id);
      slot_nxt.book     = i_book_req;
      slot_nxt.order    = carry_order;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= 1'b0;
      book_issued_r  <= 1'b0;
      order_issued_r <= 1'b0;
    end else begin
      slot_valid_r   <= decide;
      book_issued_r  <= issue_maint && i_book_req;
      order_issued_r <= issue_maint && carry_order;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      slot_r <= slot_nxt;
    end
  end

  assign o_slot_valid = slot_valid_r;
  assign o_slot = slot_r;
  assign o_book_issued = book_issued_r;
  assign o_order_issued = order_issued_r;

  // Pair, publish and maintenance state
  always_comb begin
    second_nxt = second_r;
    if (issue_second) begin
      second_nxt = 1'b0;
    end else if (issue_first && head.pair) begin
      second_nxt = 1'b1;
    end
  end

  assign pub_busy_nxt = (issue_first && (head.kind == SLOT_PUBLISH)) || (pub_busy_r && !i_pub_done);

  always_comb begin
    run_nxt = run_r;
    if (issue_maint) begin
      run_nxt = '0;
    end else if (issue_message && (run_r != RUN_MAX)) begin
      run_nxt = run_r + RUN_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r   <= 1'b0;
      pub_busy_r <= 1'b0;
      run_r      <= '0;
    end else begin
      second_r   <= second_nxt;
      pub_busy_r <= pub_busy_nxt;
      run_r      <= run_nxt;
    end
  end

  // Credits
  assign credit_sum = {1'b0, credit_r} + (CREDIT_W + 1)'(i_credit) - (CREDIT_W + 1)'(issue_message);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(EGRESS_CREDITS);
    end else begin
      credit_r <= credit_sum[CREDIT_W-1:0];
    end
  end

  // Drain and sweep. The drain holds slots back from the CLEAR_ALL's close
  // slot until it has left the level book, and the sweep follows.
  always_comb begin
    state_nxt     = state_r;
    drain_nxt     = drain_r;
    init_addr_nxt = init_addr_r;
    unique case (state_r)
      STATE_RUN: begin
        if (issue_first && head.clear_all) begin
          state_nxt = STATE_DRAIN;
          drain_nxt = DRAIN_W'(RESULT_OFFSET);
        end
      end
      STATE_DRAIN: begin
        if (drain_r == '0) begin
          state_nxt     = STATE_SWEEP;
          init_addr_nxt = '0;
        end else begin
          drain_nxt = drain_r - DRAIN_W'(1);
        end
      end
      STATE_SWEEP: begin
        if (init_addr_r == INIT_LAST) begin
          state_nxt = STATE_RUN;
        end else begin
          init_addr_nxt = init_addr_r + INIT_ADDR_W'(1);
        end
      end
      default: begin
        state_nxt = STATE_SWEEP;
        init_addr_nxt = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= STATE_SWEEP;
      drain_r     <= '0;
      init_addr_r <= '0;
      flush_r     <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      drain_r     <= drain_nxt;
      init_addr_r <= init_addr_nxt;
      flush_r     <= (state_r == STATE_DRAIN) && (drain_r == '0);
    end
  end

  assign o_init_valid = state_r == STATE_SWEEP;
  assign o_init_busy = state_r == STATE_SWEEP;
  assign o_init_addr = init_addr_r;
  assign o_flush = flush_r;
  assign o_msg_count = msg_count_r;

`ifndef SYNTHESIS
  logic   [  RUN_W:0] waited_slots_r;
  logic               pub_open_r;
  slot_t              prev_slot_r;
  logic               pair_match;
  logic               past_clear_ok_r;
  instr_t             past_clear_instr_r;
  logic   [RUN_W+1:0] lookup_slots_r;

  // Message slots started while a maintenance request waited, since the last
  // maintenance slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_slots_r <= '0;
    end else if (issue_maint || !maint_wait) begin
      waited_slots_r <= '0;
    end else if (issue_message) begin
      waited_slots_r <= waited_slots_r + (RUN_W + 1)'(1);
    end
  end

  // Message slots started while an order lookup waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_order_req || (issue_maint && carry_order)) begin
      lookup_slots_r <= '0;
    end else if (issue_message) begin
      lookup_slots_r <= lookup_slots_r + (RUN_W + 2)'(1);
    end
  end

  // PUBLISH in flight, from the slots' own view
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pub_open_r <= 1'b0;
    end else if (o_slot_valid && (o_slot.kind == SLOT_PUBLISH) && (o_slot.side == SIDE_BID)) begin
      pub_open_r <= 1'b1;
    end else if (i_pub_done) begin
      pub_open_r <= 1'b0;
    end
  end

  // Previous slot and the clear answer of the cycle before
  always_ff @(posedge i_clk) begin
    if (o_slot_valid) begin
      prev_slot_r <= o_slot;
    end
    past_clear_ok_r    <= i_clear_ok;
    past_clear_instr_r <= o_clear_instr;
  end

  assign pair_match = (o_slot.instr == prev_slot_r.instr) && (o_slot.seq == prev_slot_r.seq)
      && (o_slot.order_id == prev_slot_r.order_id) && (o_slot.order_mix == prev_slot_r.order_mix)
      && (o_slot.price == prev_slot_r.price)
      && (o_slot.qty == prev_slot_r.qty) && !prev_slot_r.op_last && !prev_slot_r.last
      && o_slot.op_last && !prev_slot_r.book && !prev_slot_r.order && !o_slot.book
      && !o_slot.order;

  // Stream slave
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready);
  a_ready_in_sweep :
  assert property (@(posedge i_clk) o_init_valid |-> !o_s_tready);
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_tvalid && !o_s_tready |=> i_s_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !o_s_tready |=> $stable(
      i_s_tdata
  ) && $stable(
      i_s_tlast
  ));
  a_count_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> $onehot(o_msg_count));
  a_count_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept |=> o_msg_count == '0);

  // A message other than a CLEAR that finds the buffer empty and nothing to
  // wait for starts its first slot two or three cycles after its handshake
  a_idle_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !buffer_valid_r[0] && (state_r == STATE_RUN) && (credit_r > CREDIT_W'(1))
      && !pub_busy_r && (run_r < RUN_PAIR_MAX) && !maint_wait
      && (in_message.kind != SLOT_CLEAR)
      |-> ##[2:3] o_slot_valid && (o_slot.kind != SLOT_MAINT));

  // Credits
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_sum <= (CREDIT_W + 1)'(EGRESS_CREDITS));
  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_message |-> credit_r != '0);

  // Cadence
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_valid |=> !o_slot_valid);
  a_slot_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_RUN) && !o_slot_valid |=> o_slot_valid);
  a_no_slot_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_valid |-> !o_slot_valid);
  a_no_slot_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_DRAIN |=> !o_slot_valid);

  // Pairs
  a_move_after_modify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_MODIFY) |-> ##2 o_slot_valid && (o_slot.kind == SLOT_MOVE));
  a_move_pairs_modify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_MOVE)
      |-> (prev_slot_r.kind == SLOT_MODIFY) && pair_match);
  a_publish_ask_after_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_PUBLISH) && (o_slot.side == SIDE_BID)
      |-> ##2 o_slot_valid && (o_slot.kind == SLOT_PUBLISH) && (o_slot.side == SIDE_ASK));
  a_publish_ask_pairs_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_PUBLISH) && (o_slot.side == SIDE_ASK)
      |-> (prev_slot_r.kind == SLOT_PUBLISH) && (prev_slot_r.side == SIDE_BID) && pair_match);
  a_single_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_PUBLISH) && (o_slot.side == SIDE_BID) |-> !pub_open_r);

  // CLEAR
  a_clear_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && (o_slot.kind == SLOT_CLEAR)
      |-> past_clear_ok_r && (past_clear_instr_r == o_slot.instr)
      && (o_clear_instr == o_slot.instr));
  a_clear_instr_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && buffer_valid_r[0] |-> o_clear_instr == head.instr);

  // Maintenance
  a_maint_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waited_slots_r < (RUN_W + 1)'(MAINT_INTERVAL));
  a_book_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_book_issued == (o_slot_valid && (o_slot.kind == SLOT_MAINT) && o_slot.book));
  a_order_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_order_issued == (o_slot_valid && (o_slot.kind == SLOT_MAINT) && o_slot.order));
  a_book_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_book_req && !o_book_issued |=> i_book_req && $stable(
      i_book_instr
  ) && $stable(
      i_book_side
  ));
  a_lookup_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(lookup_slots_r) < MAINT_INTERVAL);
  a_lookup_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && lookup_due && !second_r |=> o_order_issued);
  a_order_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_order_req && !o_order_issued |=> i_order_req && $stable(
      i_order_id
  ));

  // Sweep and flush
  a_init_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_valid && (o_init_addr != '0) |-> $past(
      o_init_valid
  ) && (o_init_addr == $past(
      o_init_addr
  ) + INIT_ADDR_W'(1)));
  a_init_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_valid && (o_init_addr != INIT_LAST) |=> o_init_valid);
  a_init_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_valid && !$past(
      o_init_valid
  ) |-> o_init_addr == '0);
  a_flush_in_first_sweep_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush |-> o_init_valid && (o_init_addr == '0));
  a_flush_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> $past(
      o_slot_valid, RESULT_OFFSET + 1
  ) && ($past(
      o_slot.kind, RESULT_OFFSET + 1
  ) == SLOT_CLOSE));
`endif

  a_slot_mix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid |-> o_slot.order_mix == mix_order_id_banks(o_slot.order_id));

endmodule
