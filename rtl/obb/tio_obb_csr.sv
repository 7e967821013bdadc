// APB4 register unit of the order-book builder.
// An access is decoded in its setup cycle and most registers answer in the
// first access cycle. A counter read is answered from the counter memory in
// that cycle and then held in the read data register. Book window reads take
// one wait state, because the word index goes to the level book from a flop
// and the data comes back in that cycle. BOOK_SEL and ORDER_ID_HI writes raise
// a request and complete when the level book or the order table has filled it.
module tio_obb_csr
  import tio_obb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = NUM_INSTR
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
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
  output logic                  o_irq,

  // Counter pulses
  input logic [NUM_COUNTERS-1:0] i_count,

  // Memory sweep
  input logic i_init_busy,
  input logic i_flush,

  // Recovery posts
  input  logic   i_post_try,
  input  instr_t i_post_instr,
  output logic   o_post_room,

  // Book window
  output logic                     o_book_req,
  output instr_t                   o_book_instr,
  output side_e                    o_book_side,
  input  logic                     i_book_issued,
  input  logic                     i_book_done,
  output logic   [BOOK_WORD_W-1:0] o_book_word,
  input  logic   [ APB_DATA_W-1:0] i_book_rdata,

  // Order window
  output logic        o_order_req,
  output order_id_t   o_order_id,
  input  logic        i_order_issued,
  input  logic        i_order_done,
  input  order_info_t i_order_info
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned WORD_LSB = $clog2(WORD_BYTES);
  localparam int unsigned COUNTER_W = $clog2(NUM_COUNTERS);
  localparam int unsigned LEVEL_FIELDS = 3;
  localparam int unsigned FIELD_W = $clog2(BOOK_LEVEL_STRIDE / WORD_BYTES);
  localparam int unsigned STRIDE_LSB = $clog2(BOOK_LEVEL_STRIDE);
  localparam addr_t COUNT_END = addr_t'(32'(REG_COUNT_BASE) + NUM_COUNTERS * WORD_BYTES);
  localparam addr_t BOOK_LEVEL_END = addr_t'(32'(REG_BOOK_LEVEL_BASE)
    + NUM_EVENT_LEVELS * BOOK_LEVEL_STRIDE);
  localparam int unsigned RECOVERY_PTR_W = $clog2(RECOVERY_DEPTH);
  localparam int unsigned RECOVERY_LEVEL_W = $clog2(RECOVERY_DEPTH + 1);

  // Register fields
  localparam int unsigned STATUS_INIT_BIT = 0;
  localparam int unsigned STATUS_LEVEL_LSB = 8;
  localparam int unsigned CTRL_IRQ_EN_BIT = 0;
  localparam int unsigned RECOVERY_INSTR_LSB = 0;
  localparam int unsigned RECOVERY_VALID_BIT = 31;
  localparam int unsigned BOOK_SEL_INSTR_LSB = 0;
  localparam int unsigned BOOK_SEL_SIDE_BIT = 16;
  localparam int unsigned ORDER_INSTR_LSB = 0;
  localparam int unsigned ORDER_SIDE_BIT = 12;
  localparam int unsigned ORDER_BANK_BIT = 16;
  localparam int unsigned ORDER_FOUND_BIT = 31;

  typedef logic [COUNTER_W-1:0] counter_index_t;
  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [BOOK_WORD_W-1:0] book_word_t;
  typedef logic [RECOVERY_PTR_W-1:0] recovery_ptr_t;
  typedef logic [RECOVERY_LEVEL_W-1:0] recovery_level_t;

  // Address decode
  // APB holds the address until the access completes, so the same decode
  // serves the setup cycle and the completing write.
  logic           sel_id;
  logic           sel_status;
  logic           sel_ctrl;
  logic           sel_recovery;
  logic           sel_counter;
  logic           sel_book_sel;
  logic           sel_book_info;
  logic           sel_book_level;
  logic           sel_order_id_lo;
  logic           sel_order_id_hi;
  logic           sel_order_info;
  logic           sel_order_price;
  logic           sel_order_qty;
  logic           defined;
  logic           writable;
  counter_index_t counter_index;
  level_t         level_index;
  field_t         level_field;
  book_word_t     book_word;

  always_comb begin
    addr_t count_offset;
    addr_t level_offset;
    logic  aligned;

    aligned = (i_paddr[WORD_LSB-1:0] == '0);
    sel_id = (i_paddr == REG_ID);
    sel_status = (i_paddr == REG_STATUS);
    sel_ctrl = (i_paddr == REG_CTRL);
    sel_recovery = (i_paddr == REG_RECOVERY);
    sel_book_sel = (i_paddr == REG_BOOK_SEL);
    sel_book_info = (i_paddr == REG_BOOK_INFO);
    sel_order_id_lo = (i_paddr == REG_ORDER_ID_LO);
    sel_order_id_hi = (i_paddr == REG_ORDER_ID_HI);
    sel_order_info = (i_paddr == REG_ORDER_INFO);
    sel_order_price = (i_paddr == REG_ORDER_PRICE);
    sel_order_qty = (i_paddr == REG_ORDER_QTY);

    count_offset = i_paddr - REG_COUNT_BASE;
    counter_index = counter_index_t'(count_offset >> WORD_LSB);
    sel_counter = aligned && (i_paddr >= REG_COUNT_BASE) && (i_paddr < COUNT_END);

    level_offset = i_paddr - REG_BOOK_LEVEL_BASE;
    level_index = level_t'(level_offset >> STRIDE_LSB);
    level_field = field_t'(level_offset >> WORD_LSB);
    sel_book_level = aligned && (i_paddr >= REG_BOOK_LEVEL_BASE) && (i_paddr < BOOK_LEVEL_END)
      && (level_field < field_t'(LEVEL_FIELDS));

    book_word = '0;
    if (sel_book_level) begin
      book_word = book_word_t'(1) + book_word_t'(LEVEL_FIELDS) * book_word_t'(level_index)
        + book_word_t'(level_field);
    end

    defined = sel_id || sel_status || sel_ctrl || sel_recovery || sel_counter || sel_book_sel
      || sel_book_info || sel_book_level || sel_order_id_lo || sel_order_id_hi || sel_order_info
      || sel_order_price || sel_order_qty;
    writable = sel_ctrl || sel_book_sel || sel_order_id_lo || sel_order_id_hi;
  end

  // Register state
  logic            irq_en_r;
  instr_t          book_instr_r;
  side_e           book_side_r;
  logic            book_loaded_r;
  order_id_t       order_id_r;
  order_info_t     order_info_r;

  instr_t          recovery_r       [RECOVERY_DEPTH];
  recovery_ptr_t   recovery_rd_r;
  recovery_ptr_t   recovery_wr_r;
  recovery_level_t recovery_level_r;
  logic            irq_r;

  // Read mux
  data_t           read_data;

  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = ID_VALUE;
    end
    if (sel_status) begin
      read_data[STATUS_INIT_BIT] = i_init_busy;
      read_data[STATUS_LEVEL_LSB+:RECOVERY_LEVEL_W] = recovery_level_r;
    end
    if (sel_ctrl) begin
      read_data[CTRL_IRQ_EN_BIT] = irq_en_r;
    end
    if (sel_recovery && (recovery_level_r != '0)) begin
      read_data[RECOVERY_INSTR_LSB+:INSTR_W] = recovery_r[recovery_rd_r];
      read_data[RECOVERY_VALID_BIT] = 1'b1;
    end
    if (sel_book_sel) begin
      read_data[BOOK_SEL_INSTR_LSB+:INSTR_W] = book_instr_r;
      read_data[BOOK_SEL_SIDE_BIT] = book_side_r;
    end
    if (sel_order_id_lo) begin
      read_data = order_id_r[APB_DATA_W-1:0];
    end
    if (sel_order_id_hi) begin
      read_data = order_id_r[ORDER_ID_W-1:APB_DATA_W];
    end
    if (sel_order_info) begin
      read_data[ORDER_INSTR_LSB+:INSTR_W] = order_info_r.instr;
      read_data[ORDER_SIDE_BIT] = order_info_r.side;
      read_data[ORDER_BANK_BIT] = order_info_r.bank;
      read_data[ORDER_FOUND_BIT] = order_info_r.found;
    end
    if (sel_order_price) begin
      read_data = order_info_r.price;
    end
    if (sel_order_qty) begin
      read_data = order_info_r.qty;
    end
  end

  // Access checks
  logic book_instr_bad;
  logic access_error;
  logic book_read;
  logic book_write;
  logic order_write;
  logic counter_read;

  assign book_instr_bad = 32'(i_pwdata[BOOK_SEL_INSTR_LSB+:INSTR_W]) >= INSTRUMENTS;
  assign access_error = !defined || (i_pwrite && (!writable || (sel_book_sel && book_instr_bad)));
  assign book_read = !i_pwrite && (sel_book_info || sel_book_level);
  assign book_write = i_pwrite && sel_book_sel && !book_instr_bad;
  assign order_write = i_pwrite && sel_order_id_hi;
  assign counter_read = !i_pwrite && sel_counter;

  // Transfer control
  // A transfer is decoded in the first cycle that PSEL is seen without one in
  // progress. That is the setup cycle, unless setup fell inside reset.
  logic       active_r;
  logic       pready_r;
  logic       pslverr_r;
  data_t      prdata_r;
  logic       write_ok_r;
  logic       book_read_r;
  book_word_t book_word_r;
  logic       book_req_r;
  logic       book_wait_r;
  logic       order_req_r;
  logic       order_wait_r;
  logic       counter_read_r;
  data_t      counter_data;

  logic       decode;
  logic       done;
  logic       write_fire;
  logic       window_busy;
  logic       book_issued;
  logic       book_done;
  logic       order_issued;
  logic       order_done;

  assign decode = i_psel && !active_r;
  assign done = i_psel && i_penable && pready_r;
  assign write_fire = done && write_ok_r;
  assign window_busy = book_req_r || book_wait_r || order_req_r || order_wait_r;
  assign book_issued = book_req_r && i_book_issued;
  assign book_done = book_wait_r && i_book_done;
  assign order_issued = order_req_r && i_order_issued;
  assign order_done = order_wait_r && i_order_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r <= '0;
      write_ok_r <= 1'b0;
      book_read_r <= 1'b0;
      book_word_r <= '0;
      book_req_r <= 1'b0;
      book_wait_r <= 1'b0;
      order_req_r <= 1'b0;
      order_wait_r <= 1'b0;
      counter_read_r <= 1'b0;
    end else if (decode) begin
      active_r <= 1'b1;
      pready_r <= !book_read && !book_write && !order_write;
      pslverr_r <= access_error;
      prdata_r <= (access_error || i_pwrite) ? '0 : read_data;
      write_ok_r <= i_pwrite && !access_error && !book_write && !order_write;
      book_read_r <= book_read;
      book_word_r <= book_word;
      book_req_r <= book_write;
      order_req_r <= order_write;
      counter_read_r <= counter_read;
    end else begin
      counter_read_r <= 1'b0;
      if (counter_read_r) begin
        prdata_r <= counter_data;
      end
      if (book_read_r) begin
        book_read_r <= 1'b0;
        pready_r <= 1'b1;
        prdata_r <= book_loaded_r ? i_book_rdata : '0;
      end
      if (book_issued) begin
        book_req_r  <= 1'b0;
        book_wait_r <= 1'b1;
      end
      if (book_done) begin
        book_wait_r <= 1'b0;
        pready_r <= 1'b1;
      end
      if (order_issued) begin
        order_req_r  <= 1'b0;
        order_wait_r <= 1'b1;
      end
      if (order_done) begin
        order_wait_r <= 1'b0;
        pready_r <= 1'b1;
      end
      if (done || (!i_psel && !window_busy && !book_read_r)) begin
        active_r   <= 1'b0;
        pready_r   <= 1'b0;
        pslverr_r  <= 1'b0;
        write_ok_r <= 1'b0;
      end
    end
  end

  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && o_pready;
  assign o_prdata = counter_read_r ? counter_data : prdata_r;

  // Window requests
  assign o_book_req = book_req_r;
  assign o_book_instr = book_instr_r;
  assign o_book_side = book_side_r;
  assign o_book_word = book_word_r;
  assign o_order_req = order_req_r;
  assign o_order_id = order_id_r;

  // Register writes
  // BOOK_SEL and ORDER_ID_HI are written in the setup cycle, because their
  // requests carry the new value. Other writes land when they complete.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r <= 1'b0;
      book_instr_r <= '0;
      book_side_r <= SIDE_BID;
      book_loaded_r <= 1'b0;
      order_id_r <= '0;
      order_info_r <= '0;
    end else begin
      if (write_fire && sel_ctrl) begin
        irq_en_r <= i_pwdata[CTRL_IRQ_EN_BIT];
      end
      if (decode && book_write) begin
        book_instr_r <= i_pwdata[BOOK_SEL_INSTR_LSB+:INSTR_W];
        book_side_r  <= side_e'(i_pwdata[BOOK_SEL_SIDE_BIT]);
      end
      if (book_done) begin
        book_loaded_r <= 1'b1;
      end
      if (write_fire && sel_order_id_lo) begin
        order_id_r[APB_DATA_W-1:0] <= i_pwdata;
      end
      if (decode && order_write) begin
        order_id_r[ORDER_ID_W-1:APB_DATA_W] <= i_pwdata;
      end
      if (order_done) begin
        order_info_r <= i_order_info.found ? i_order_info : '0;
      end
    end
  end

  // Counters
  // A post try that finds the FIFO full is counted here rather than in the
  // level book, so that the room decode never leaves this unit.
  logic [NUM_COUNTERS-1:0] count_pulse;

  always_comb begin
    count_pulse = i_count;
    count_pulse[CNT_RECOVERY_OVERFLOW] = i_post_try && !o_post_room;
  end

  tio_obb_counters u_counters (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_count    (count_pulse),
    .i_read     (decode && counter_read),
    .i_read_sel (counter_index),
    .o_read_data(counter_data)
  );

  // Recovery FIFO
  // A read samples and pops the head in its setup cycle. A post in the same
  // cycle is pushed as well, and a read of an empty FIFO pops nothing.
  logic recovery_push;
  logic recovery_pop;

  assign o_post_room   = (recovery_level_r != recovery_level_t'(RECOVERY_DEPTH));
  assign recovery_push = i_post_try && o_post_room;
  assign recovery_pop  = decode && !i_pwrite && sel_recovery && (recovery_level_r != '0);

  function automatic recovery_ptr_t next_ptr(recovery_ptr_t ptr);
    return (ptr == recovery_ptr_t'(RECOVERY_DEPTH - 1)) ? '0 : ptr + recovery_ptr_t'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recovery_rd_r <= '0;
      recovery_wr_r <= '0;
      recovery_level_r <= '0;
    end else begin
      recovery_level_r <= recovery_level_r + recovery_level_t'(recovery_push)
        - recovery_level_t'(recovery_pop);
      if (recovery_push) begin
        recovery_wr_r <= next_ptr(recovery_wr_r);
      end
      if (recovery_pop) begin
        recovery_rd_r <= next_ptr(recovery_rd_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (recovery_push) begin
      recovery_r[recovery_wr_r] <= i_post_instr;
    end
  end

  // Interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= irq_en_r && (recovery_level_r != '0);
    end
  end

  assign o_irq = irq_r;

  // Strobes and protection carry no meaning for this block.
  logic unused_apb;

  assign unused_apb = ^{i_pstrb, i_pprot};

  // Assertions
`ifndef SYNTHESIS
  a_apb_enable_in_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  a_apb_held_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
    i_paddr
  ) && $stable(
    i_pwrite
  ) && $stable(
    i_pwdata
  ));

  a_apb_access_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && o_pready |=> !i_penable);

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_register_access_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decode && !book_write && !order_write |=> ##[0:2] o_pready);

  a_recovery_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recovery_level_r <= recovery_level_t'(RECOVERY_DEPTH));

  a_one_try_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_post_try |=> !i_post_try);

  a_try_pushed_or_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_post_try |-> recovery_push != count_pulse[CNT_RECOVERY_OVERFLOW]);

  a_recovery_overflow_counted_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_count[CNT_RECOVERY_OVERFLOW]);

  a_no_post_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_post_try);

  a_book_issued_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_book_issued |-> o_book_req);

  a_book_done_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_book_done |-> book_wait_r);

  a_book_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_book_req && !i_book_issued |=> o_book_req && $stable(
    o_book_instr
  ) && $stable(
    o_book_side
  ));

  a_order_issued_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_order_issued |-> o_order_req);

  a_order_done_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_order_done |-> order_wait_r);

  a_order_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_order_req && !i_order_issued |=> o_order_req && $stable(
    o_order_id
  ));

  a_one_window_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((book_req_r || book_wait_r) && (order_req_r || order_wait_r)));

  a_window_inside_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_busy |-> active_r);

  a_book_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    book_read_r |-> 32'(book_word_r) < BOOK_WORDS);

  c_recovery_push_and_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recovery_push && recovery_pop);

  c_recovery_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !o_post_room);

  c_book_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) book_done);

  c_order_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) order_done);
`endif

endmodule
