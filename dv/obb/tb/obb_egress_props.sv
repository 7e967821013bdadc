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
