// Cover points inside the builder's units, bound into the RTL

// Error kinds, from the counter pulses, and recovery reads that meet
// posts and flushes
module tio_obb_csr_cover
  import tio_obb_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic [NUM_COUNTERS-1:0] i_count,
  input logic                    i_recovery_read,
  input logic                    i_recovery_empty,
  input logic                    i_recovery_push,
  input logic                    i_flush
);

  c_error_malformed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_MALFORMED]);
  c_error_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_DUPLICATE]);
  c_error_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_FULL]);
  c_error_not_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_NOT_FOUND]);
  c_error_reduce_over :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_REDUCE_OVER]);
  c_error_no_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_NO_LEVEL]);
  c_error_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_OVERFLOW]);
  c_error_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_EXHAUSTED]);
  c_error_recovery_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_RECOVERY_OVERFLOW]);

  c_recovery_empty_read_meets_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recovery_read && i_recovery_empty && i_recovery_push);
  c_recovery_pop_meets_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recovery_read && !i_recovery_empty && i_recovery_push);
  c_recovery_pop_meets_full_try :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recovery_read && !i_recovery_empty && i_count[CNT_RECOVERY_OVERFLOW]);
  c_recovery_read_at_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recovery_read && !i_recovery_empty && i_flush);

endmodule

// CLEARs that wait at the ingress
module tio_obb_top_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear_head,
  input logic i_clear_ok,
  input logic i_clear_busy,
  input logic i_busy_same,
  input logic i_head_at_limit,
  input logic i_clear_slot,
  input logic i_listed_update
);

  logic at_limit_r;
  logic behind_r;

  // Until its slot starts: the CLEAR at the head was refused because its
  // instrument had three older epochs on the list, or it was taken right
  // behind a CLEAR of its own instrument still in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_slot) begin
      at_limit_r <= 1'b0;
      behind_r   <= 1'b0;
    end else if (i_clear_head && !i_clear_ok) begin
      at_limit_r <= at_limit_r || (i_head_at_limit && !i_clear_busy);
    end else if (i_clear_head) begin
      behind_r <= i_busy_same;
    end
  end

  // The entry has left by the time the CLEAR held at the limit starts, so
  // that CLEAR takes a new entry
  c_clear_retried_listed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_slot && at_limit_r ##2 !i_listed_update);
  c_clear_behind_listed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_slot && behind_r ##2 i_listed_update);

endmodule

// Buckets, ways and the sweep
module tio_obb_orders_cover
  import tio_obb_pkg::*;
#(
  parameter int unsigned WIDTH = 1056
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_read_valid,
  input logic [         3:0] i_live_count0,
  input logic [         3:0] i_live_count1,
  input logic                i_forward0,
  input logic                i_forward1,
  input logic                i_sweep_forward,
  input logic                i_add_placed,
  input logic [NUM_WAYS-1:0] i_place0,
  input logic [NUM_WAYS-1:0] i_place1,
  input logic [   WIDTH-1:0] i_bucket0,
  input logic [   WIDTH-1:0] i_bucket1,
  input logic                i_sweep_write
);

  localparam int unsigned WAY_W = WIDTH / NUM_WAYS;

  // The valid bit is the lowest bit of each way
  logic [NUM_WAYS-1:0] valid0;
  logic [NUM_WAYS-1:0] valid1;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      valid0[way] = i_bucket0[way*WAY_W];
      valid1[way] = i_bucket1[way*WAY_W];
    end
  end

  c_bucket_full_bank0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid && i_live_count0 == 4'(NUM_WAYS));
  c_bucket_full_bank1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid && i_live_count1 == 4'(NUM_WAYS));

  c_bucket_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid && (i_forward0 || i_forward1));
  c_bucket_after_sweep_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid && i_sweep_forward);

  c_dead_way_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_add_placed && ((i_place0 & valid0) != '0 || (i_place1 & valid1) != '0));

  c_sweep_frees_way : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_write);

endmodule

// Clear list
module tio_obb_clear_list_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_full,
  input logic i_update,
  input logic i_update_listed,
  input logic i_update_at_leave
);

  c_clear_list_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full);
  c_clear_listed_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_update && i_update_listed);
  c_clear_restarts_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_update && i_update_at_leave);

endmodule

// Rows of the level table
module tio_obb_row_update_cover (
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_apply,
  input logic       i_exists,
  input logic       i_adding,
  input logic       i_removing,
  input logic       i_update,
  input logic       i_remove_level,
  input logic       i_into_row,
  input logic       i_rank_is_end,
  input logic       i_falls_out,
  input logic       i_deep_add,
  input logic       i_deep_any,
  input logic       i_deep_remove,
  input logic       i_visible,
  input logic       i_incoming,
  input logic       i_no_level
);

  logic changing;

  assign changing = !i_adding && !i_removing;

  c_level_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_update && i_adding);
  c_level_insert :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply && i_into_row && !i_rank_is_end && !i_falls_out);
  c_level_insert_falls_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_falls_out);
  c_level_append :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_into_row && i_rank_is_end);
  c_level_deep_add : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_deep_add);
  c_level_remove :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_update && i_removing);
  c_level_delete_incoming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply && i_remove_level && i_visible && i_incoming);
  c_level_delete_no_incoming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply && i_remove_level && i_visible && !i_incoming);
  c_level_deep_remove :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_deep_remove);
  c_level_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_exists && changing);
  c_level_deep_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_deep_any && changing);
  c_level_no_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_no_level);

endmodule

// Forwarding, MODIFY pairs, exhaustion, window copies and recovery posts
module tio_obb_levels_cover
  import tio_obb_pkg::*;
(
  input logic   i_clk,
  input logic   i_rst_n,
  input logic   i_op_valid,
  input op_t    i_op,
  input logic   i_forward_valid,
  input logic   i_row_hit,
  input logic   i_header_hit,
  input op_t    i_held_op,
  input logic   i_seen_level,
  input logic   i_apply_valid,
  input logic   i_apply_level,
  input logic   i_between_exhausted,
  input logic   i_exhausted,
  input logic   i_was_marked,
  input logic   i_turn,
  input logic   i_post_try,
  input logic   i_post_room,
  input instr_t i_try_instr,
  input logic   i_post_valid,
  input instr_t i_post_instr
);

  logic   message_op;
  logic   book_op;
  logic   second_of_pair;
  logic   stranded_r;
  instr_t stranded_instr_r;

  assign message_op = i_op_valid && i_op.kind != OP_MAINT;
  assign book_op = i_op_valid && i_op.kind == OP_MAINT && i_op.book;
  assign second_of_pair = i_held_op.op_last && i_seen_level;

  // Instrument whose post found the FIFO full
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stranded_r <= 1'b0;
      stranded_instr_r <= '0;
    end else if (i_post_try && !i_post_room) begin
      stranded_r <= 1'b1;
      stranded_instr_r <= i_try_instr;
    end
  end

  c_row_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_forward_valid && i_row_hit && i_held_op.kind == OP_LEVEL);
  c_header_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_valid && i_header_hit);

  c_modify_one_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_forward_valid && i_row_hit && i_held_op.kind == OP_LEVEL && i_held_op.count_delta == 2'sd1
      && second_of_pair);
  c_modify_exhaustion_avoided :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply_valid && i_apply_level && second_of_pair && i_between_exhausted && !i_exhausted);
  c_modify_exhaustion_reached :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply_valid && second_of_pair && i_exhausted && !i_was_marked);
  c_turn_first_event : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_valid && i_turn);

  c_book_copy_under_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) message_op ##2 book_op ##2 message_op);
  c_book_copy_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_forward_valid && i_row_hit && i_held_op.kind == OP_MAINT && i_held_op.book);

  c_recovery_full_later_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    stranded_r && i_post_valid && i_post_instr == stranded_instr_r);

endmodule

// Packet ends and the publish serializer
module tio_obb_egress_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_close_only,
  input logic i_hold_valid,
  input logic i_hold_publish,
  input logic i_publish_busy,
  input logic i_out_valid,
  input logic i_out_ready
);

  c_packet_last_no_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_close_only && i_hold_valid);
  c_publish_closed_by_later_message :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_only && i_hold_valid && i_hold_publish);
  c_publish_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_publish_busy && i_out_valid && !i_out_ready);

endmodule

bind tio_obb_csr tio_obb_csr_cover u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_count         (count_pulse),
  .i_recovery_read (decode && !i_pwrite && sel_recovery),
  .i_recovery_empty(recovery_level_r == '0),
  .i_recovery_push (recovery_push),
  .i_flush         (i_flush)
);

bind tio_obb tio_obb_top_cover u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_clear_head   (u_ingress.decide && u_ingress.buffer_valid_r[0]
                   && u_ingress.head.kind == tio_obb_pkg::SLOT_CLEAR && !u_ingress.second_r),
  .i_clear_ok     (clear_ok),
  .i_clear_busy   (u_orders.clear_busy),
  .i_busy_same    (u_orders.clear_busy && u_orders.clear_busy_instr == u_ingress.head.instr),
  .i_head_at_limit(|(u_orders.u_clear_list.query_hit & u_orders.u_clear_list.at_limit)),
  .i_clear_slot   (slot_valid && slot.kind == tio_obb_pkg::SLOT_CLEAR),
  .i_listed_update(u_orders.clear_update && |u_orders.u_clear_list.update_hit)
);

bind tio_obb_orders tio_obb_orders_cover #(
  .WIDTH(NUM_WAYS)
) u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_read_valid   (s1_valid_r && s1_banks_r),
  .i_live_count0  (4'(read_live_count[0])),
  .i_live_count1  (4'(read_live_count[1])),
  .i_forward0     (write_r[0] && write_bucket_r[0] == bucket_r[0]),
  .i_forward1     (write_r[1] && write_bucket_r[1] == bucket_r[1]),
  .i_sweep_forward((sweep_write_r[0] && sweep_write_pair_r == bucket_r[0])
                   || (sweep_write_r[1] && sweep_write_pair_r == bucket_r[1])),
  .i_add_placed   (s2_valid_r && slot_r.kind == SLOT_ADD && op_nxt.kind == OP_LEVEL),
  .i_place0       (s2_place_r[0]),
  .i_place1       (s2_place_r[1]),
  .i_bucket0      (valid_r[0]),
  .i_bucket1      (valid_r[1]),
  .i_sweep_write  (sweep_write_r[0] || sweep_write_r[1])
);

bind tio_obb_clear_list tio_obb_clear_list_cover u_cover (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_full           (list_full),
  .i_update         (i_update),
  .i_update_listed  (|update_hit),
  .i_update_at_leave(|(round_done & update_hit))
);

bind tio_obb_row_update tio_obb_row_update_cover u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_apply       (i_apply),
  .i_exists      (exists),
  .i_adding      (adding),
  .i_removing    (removing),
  .i_update      (update),
  .i_remove_level(remove_level),
  .i_into_row    (into_row),
  .i_rank_is_end (rank_is_end),
  .i_falls_out   (falls_out),
  .i_deep_add    (deep_add),
  .i_deep_any    (deep_any),
  .i_deep_remove (deep_remove),
  .i_visible     (visible),
  .i_incoming    (i_header.levels > FIRST_HIDDEN),
  .i_no_level    (o_no_level)
);

bind tio_obb_levels tio_obb_levels_cover u_cover (
  .i_clk              (i_clk),
  .i_rst_n            (i_rst_n),
  .i_op_valid         (i_op_valid),
  .i_op               (i_op),
  .i_forward_valid    (fw_valid_r),
  .i_row_hit          (fw_row_hit_r),
  .i_header_hit       (fw_header_hit_r),
  .i_held_op          (op_r),
  .i_seen_level       (seen_level_r),
  .i_apply_valid      (ap_valid_r),
  .i_apply_level      (ap_level),
  .i_between_exhausted(ap_side.deep != '0 && ap_side.levels < nlevels_t'(EXHAUSTED_BELOW)),
  .i_exhausted        (ap_exhausted),
  .i_was_marked       (header_r.marked),
  .i_turn             (ap_res_nxt.turn),
  .i_post_try         (wr_post_try_r),
  .i_post_room        (i_post_room),
  .i_try_instr        (wr_instr_r),
  .i_post_valid       (wr_post),
  .i_post_instr       (o_post_instr)
);

bind tio_obb_egress tio_obb_egress_cover u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_close_only  (close_only),
  .i_hold_valid  (hold_valid_r),
  .i_hold_publish(hold_r.publish),
  .i_publish_busy(pub_level_r != '0),
  .i_out_valid   (out_valid_r),
  .i_out_ready   (i_m_tready)
);
