// Maintenance slot bound of the slot scheduler
module tio_obb_sched_props
  import tio_obb_pkg::*;
(
  input logic  i_clk,
  input logic  i_rst_n,
  input logic  i_book_req,
  input logic  i_order_req,
  input logic  i_sweep_req,
  input logic  o_book_issued,
  input logic  o_order_issued,
  input logic  o_slot_valid,
  input slot_t o_slot
);

  localparam int unsigned WAIT_W = $clog2(MAINT_INTERVAL + 1);

  typedef logic [WAIT_W-1:0] wait_t;

  // A slot is decided one cycle before it starts, so a request counts as
  // waiting for the slots that start after a cycle in which it was high. A
  // request that drops has been served, and one that rises again waits anew.
  logic  book_seen_r;
  logic  order_seen_r;
  logic  sweep_seen_r;
  logic  message_slot;
  logic  maint_slot;
  wait_t book_slots_r;
  wait_t order_slots_r;
  wait_t sweep_slots_r;

  assign message_slot = o_slot_valid && o_slot.kind != SLOT_MAINT;
  assign maint_slot   = o_slot_valid && o_slot.kind == SLOT_MAINT;

  function automatic wait_t waited(input wait_t slots);
    return (slots == wait_t'(MAINT_INTERVAL)) ? slots : slots + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_seen_r   <= 1'b0;
      order_seen_r  <= 1'b0;
      sweep_seen_r  <= 1'b0;
      book_slots_r  <= '0;
      order_slots_r <= '0;
      sweep_slots_r <= '0;
    end else begin
      book_seen_r  <= i_book_req;
      order_seen_r <= i_order_req;
      sweep_seen_r <= i_sweep_req;

      if (o_book_issued || !book_seen_r) begin
        book_slots_r <= '0;
      end else if (message_slot && book_seen_r) begin
        book_slots_r <= waited(book_slots_r);
      end

      if (o_order_issued || !order_seen_r) begin
        order_slots_r <= '0;
      end else if (message_slot && order_seen_r) begin
        order_slots_r <= waited(order_slots_r);
      end

      if (maint_slot || !sweep_seen_r) begin
        sweep_slots_r <= '0;
      end else if (message_slot && sweep_seen_r) begin
        sweep_slots_r <= waited(sweep_slots_r);
      end
    end
  end

  // At most MAINT_INTERVAL - 1 message slots pass a waiting request, so its
  // maintenance slot is one of the first MAINT_INTERVAL slots.
  logic ok_maint_slot;

  assign ok_maint_slot = book_slots_r < wait_t'(MAINT_INTERVAL)
      && order_slots_r < wait_t'(MAINT_INTERVAL) && sweep_slots_r < wait_t'(MAINT_INTERVAL);

  p_maint_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_maint_slot);

endmodule

bind tio_obb_ingress tio_obb_sched_props u_sched_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_book_req    (i_book_req),
  .i_order_req   (i_order_req),
  .i_sweep_req   (i_sweep_req),
  .o_book_issued (o_book_issued),
  .o_order_issued(o_order_issued),
  .o_slot_valid  (o_slot_valid),
  .o_slot        (o_slot)
);
