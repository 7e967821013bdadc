// Order-book builder. Order messages come in on a 256-bit stream, one a beat,
// and the ingress turns each into one or two slots at most one every two
// cycles. A slot looks up the order table, which hands one level operation to
// the level book, and the level book hands the resulting level event to the
// egress, which sends events in message order on the 128-bit output stream.
module tio_obb
  import tio_obb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = NUM_INSTR,
  parameter int unsigned BUCKETS = NUM_BUCKETS
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Order messages
  input  logic                  i_s_tvalid,
  output logic                  o_s_tready,
  input  logic [S_TDATA_W-1:0]  i_s_tdata,
  input  logic                  i_s_tlast,

  // Level events
  output logic                  o_m_tvalid,
  input  logic                  i_m_tready,
  output logic [M_TDATA_W-1:0]  o_m_tdata,
  output logic                  o_m_tlast,

  // Registers
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [           3:0] i_pstrb,
  input  logic [           2:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq
);

  localparam int unsigned INIT_DEPTH = (INSTRUMENTS > BUCKETS) ? INSTRUMENTS : BUCKETS;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);

  // Slots
  logic   slot_valid;
  slot_t  slot;
  logic   op_valid;
  op_t    op;
  logic   res_valid;
  result_t res;

  // Memory sweep
  logic                   init_valid;
  logic [INIT_ADDR_W-1:0] init_addr;
  logic                   init_busy;
  logic                   flush;

  // Flow control
  instr_t     clear_instr;
  logic       clear_ok;
  logic       sweep_req;
  logic [1:0] credit;
  logic       pub_done;

  // Windows
  logic              book_req;
  instr_t            book_instr;
  side_e             book_side;
  logic              book_issued;
  logic              book_done;
  logic [BOOK_WORD_W-1:0] book_word;
  logic [APB_DATA_W-1:0]  book_rdata;
  logic              order_req;
  order_id_t         order_id;
  logic              order_issued;
  logic              order_done;
  order_info_t       order_info;

  // Recovery requests
  logic   post_try;
  instr_t post_instr;
  logic   post_room;

  // Counter pulses
  logic [  NUM_MSG_COUNTERS-1:0] msg_count;
  logic [NUM_ORDER_COUNTERS-1:0] order_count;
  logic [NUM_LEVEL_COUNTERS-1:0] level_count;
  logic                          event_count;
  logic [      NUM_COUNTERS-1:0] count;

  always_comb begin
    count = '0;
    count[CNT_ADD+:NUM_MSG_COUNTERS] = msg_count;
    count[CNT_DUPLICATE+:NUM_ORDER_COUNTERS] = order_count;
    count[CNT_NO_LEVEL+:NUM_LEVEL_COUNTERS] = level_count;
    count[CNT_EVENTS] = event_count;
  end

  tio_obb_ingress #(
    .INSTRUMENTS(INSTRUMENTS),
    .INIT_DEPTH (INIT_DEPTH)
  ) u_ingress (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_s_tvalid    (i_s_tvalid),
    .o_s_tready    (o_s_tready),
    .i_s_tdata     (i_s_tdata),
    .i_s_tlast     (i_s_tlast),
    .o_slot_valid  (slot_valid),
    .o_slot        (slot),
    .o_init_valid  (init_valid),
    .o_init_addr   (init_addr),
    .o_init_busy   (init_busy),
    .o_flush       (flush),
    .o_clear_instr (clear_instr),
    .i_clear_ok    (clear_ok),
    .i_sweep_req   (sweep_req),
    .i_credit      (credit),
    .i_pub_done    (pub_done),
    .i_book_req    (book_req),
    .i_book_instr  (book_instr),
    .i_book_side   (book_side),
    .o_book_issued (book_issued),
    .i_order_req   (order_req),
    .i_order_id    (order_id),
    .o_order_issued(order_issued),
    .o_msg_count   (msg_count)
  );

  tio_obb_orders #(
    .INSTRUMENTS(INSTRUMENTS),
    .BUCKETS    (BUCKETS),
    .INIT_DEPTH (INIT_DEPTH)
  ) u_orders (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot_valid (slot_valid),
    .i_slot       (slot),
    .i_init_valid (init_valid),
    .i_init_addr  (init_addr),
    .i_flush      (flush),
    .i_clear_instr(clear_instr),
    .o_clear_ok   (clear_ok),
    .o_sweep_req  (sweep_req),
    .o_op_valid   (op_valid),
    .o_op         (op),
    .o_order_done (order_done),
    .o_order_info (order_info),
    .o_count      (order_count)
  );

  tio_obb_levels #(
    .INSTRUMENTS(INSTRUMENTS),
    .INIT_DEPTH (INIT_DEPTH)
  ) u_levels (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_op_valid  (op_valid),
    .i_op        (op),
    .i_init_valid(init_valid),
    .i_init_addr (init_addr),
    .o_res_valid (res_valid),
    .o_res       (res),
    .o_book_done (book_done),
    .i_book_word (book_word),
    .o_book_rdata(book_rdata),
    .o_post_try  (post_try),
    .o_post_instr(post_instr),
    .i_post_room (post_room),
    .o_count     (level_count)
  );

  tio_obb_egress u_egress (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_res_valid  (res_valid),
    .i_res        (res),
    .o_m_tvalid   (o_m_tvalid),
    .i_m_tready   (i_m_tready),
    .o_m_tdata    (o_m_tdata),
    .o_m_tlast    (o_m_tlast),
    .o_credit     (credit),
    .o_pub_done   (pub_done),
    .o_event_count(event_count)
  );

  tio_obb_csr #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_csr (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_prdata      (o_prdata),
    .o_pready      (o_pready),
    .o_pslverr     (o_pslverr),
    .o_irq         (o_irq),
    .i_count       (count),
    .i_init_busy   (init_busy),
    .i_flush       (flush),
    .i_post_try    (post_try),
    .i_post_instr  (post_instr),
    .o_post_room   (post_room),
    .o_book_req    (book_req),
    .o_book_instr  (book_instr),
    .o_book_side   (book_side),
    .i_book_issued (book_issued),
    .i_book_done   (book_done),
    .o_book_word   (book_word),
    .i_book_rdata  (book_rdata),
    .o_order_req   (order_req),
    .o_order_id    (order_id),
    .i_order_issued(order_issued),
    .i_order_done  (order_done),
    .i_order_info  (order_info)
  );

  // Assertions
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid |=> !slot_valid);
  a_op_follows_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid |-> ##OP_OFFSET op_valid);
  a_result_follows_message_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_valid && op.kind != OP_MAINT |-> ##(RESULT_OFFSET - OP_OFFSET) res_valid);

endmodule
