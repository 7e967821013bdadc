// Proof harness of the slot scheduler
module obb_sched_formal
  import tio_obb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 256,
  parameter int unsigned INIT_DEPTH  = 4
) (
  input  logic                      clk,
  input  logic                      f_s_tvalid,
  input  logic      [S_TDATA_W-1:0] f_s_tdata,
  input  logic                      f_s_tlast,
  input  logic                      f_clear_ok,
  input  logic                      f_sweep_req,
  input  logic      [          1:0] f_credit,
  input  logic                      f_pub_done,
  input  logic                      f_book_req,
  input  instr_t                    f_book_instr,
  input  side_e                     f_book_side,
  input  logic                      f_order_req,
  input  order_id_t                 f_order_id,
  output logic                      o_active,
  output logic                      o_checks,
  output logic                      o_assumes
);

  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);
  localparam int unsigned OWED_W = $clog2(EGRESS_CREDITS + 1);

  // Reset in the first cycle
  logic started_r = 1'b0;
  logic rst_n;

  assign rst_n = started_r;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  // Design
  logic                          s_tready;
  logic                          slot_valid;
  slot_t                         slot;
  logic                          init_valid;
  logic   [     INIT_ADDR_W-1:0] init_addr;
  logic                          init_busy;
  logic                          flush;
  instr_t                        clear_instr;
  logic                          book_issued;
  logic                          order_issued;
  logic   [NUM_MSG_COUNTERS-1:0] msg_count;

  tio_obb_ingress #(
    .INSTRUMENTS(INSTRUMENTS),
    .INIT_DEPTH (INIT_DEPTH)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_s_tvalid    (f_s_tvalid),
    .o_s_tready    (s_tready),
    .i_s_tdata     (f_s_tdata),
    .i_s_tlast     (f_s_tlast),
    .o_slot_valid  (slot_valid),
    .o_slot        (slot),
    .o_init_valid  (init_valid),
    .o_init_addr   (init_addr),
    .o_init_busy   (init_busy),
    .o_flush       (flush),
    .o_clear_instr (clear_instr),
    .i_clear_ok    (f_clear_ok),
    .i_sweep_req   (f_sweep_req),
    .i_credit      (f_credit),
    .i_pub_done    (f_pub_done),
    .i_book_req    (f_book_req),
    .i_book_instr  (f_book_instr),
    .i_book_side   (f_book_side),
    .o_book_issued (book_issued),
    .i_order_req   (f_order_req),
    .i_order_id    (f_order_id),
    .o_order_issued(order_issued),
    .o_msg_count   (msg_count)
  );

  // Environment. The stream holds a message until it is taken, window
  // requests are held until issued, the sweep request only drops after a
  // slot in which the sweep stepped, credits only come back for message
  // slots that took them, and the publish serializer only finishes a
  // PUBLISH that started.
  logic                      tvalid_wait_r;
  logic      [S_TDATA_W-1:0] tdata_r;
  logic                      tlast_r;
  logic                      book_wait_r;
  instr_t                    book_instr_r;
  side_e                     book_side_r;
  logic                      order_wait_r;
  order_id_t                 order_id_r;
  logic                      sweep_req_r;
  logic                      slot_valid_r;
  logic      [   OWED_W-1:0] owed_r;
  logic                      pub_open_r;
  logic                      legal;
  logic                      narrow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_wait_r <= 1'b0;
      book_wait_r   <= 1'b0;
      order_wait_r  <= 1'b0;
      sweep_req_r   <= 1'b0;
      slot_valid_r  <= 1'b0;
      owed_r        <= '0;
      pub_open_r    <= 1'b0;
    end else begin
      tvalid_wait_r <= f_s_tvalid && !s_tready;
      book_wait_r <= f_book_req && !book_issued;
      order_wait_r <= f_order_req && !order_issued;
      sweep_req_r <= f_sweep_req;
      slot_valid_r <= slot_valid;
      owed_r <= owed_r + OWED_W'(slot_valid && slot.kind != SLOT_MAINT) - OWED_W'(f_credit);
      if (slot_valid && slot.kind == SLOT_PUBLISH && slot.side == SIDE_BID) begin
        pub_open_r <= 1'b1;
      end else if (f_pub_done) begin
        pub_open_r <= 1'b0;
      end
    end
    tdata_r      <= f_s_tdata;
    tlast_r      <= f_s_tlast;
    book_instr_r <= f_book_instr;
    book_side_r  <= f_book_side;
    order_id_r   <= f_order_id;
  end

  always_comb begin
    legal = 1'b1;
    if (tvalid_wait_r && !(f_s_tvalid && f_s_tdata == tdata_r && f_s_tlast == tlast_r)) begin
      legal = 1'b0;
    end
    if (book_wait_r && !(f_book_req && f_book_instr == book_instr_r
        && f_book_side == book_side_r)) begin
      legal = 1'b0;
    end
    if (order_wait_r && !(f_order_req && f_order_id == order_id_r)) begin
      legal = 1'b0;
    end
    if (sweep_req_r && !f_sweep_req && !slot_valid_r) begin
      legal = 1'b0;
    end
    if (32'(f_credit) > 32'(owed_r) || f_credit == 2'd3) begin
      legal = 1'b0;
    end
    if (f_pub_done && !pub_open_r) begin
      legal = 1'b0;
    end
  end

  // Fields that only ride along are held at zero
  assign narrow = f_s_tdata[MSG_SEQ_LSB+:SEQ_W] == '0
      && f_s_tdata[MSG_ORDER_ID_LSB+:ORDER_ID_W] == '0 && f_s_tdata[MSG_PRICE_LSB+:PRICE_W] == '0
      && f_s_tdata[MSG_QTY_LSB+:QTY_W] < qty_t'(2) && f_order_id == '0;

  assign o_active = rst_n;
  assign o_checks = dut.u_sched_props.ok_maint_slot;
  assign o_assumes = legal && narrow;

endmodule
