// Shadow book with per-side batch masks.
// Every mapped beat reads the bid and ask rows of its slot, applies its opcode
// to its own side and writes that side back from the modify stage. The beat
// one cycle ahead is forwarded from the output register, so beats on one slot
// in consecutive cycles see each other. A fresh beat starts from an empty book
// and writes both sides, the other one marked blank.
module tio_shadow
  import tio_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_ev_valid,
  input  event_t                 i_ev,
  input  logic   [NUM_SIDES-1:0] i_touched,
  output logic                   o_upd_valid,
  output upd_t                   o_upd
);

  localparam int unsigned LEVELS_W = NUM_LEVELS * QTY_W;
  localparam int unsigned BANK_W = 1 + NUM_LEVELS + LEVELS_W;
  localparam int unsigned LAST_LEVEL = NUM_LEVELS - 1;

  typedef logic [NUM_LEVELS-1:0][QTY_W-1:0] row_levels_t;
  typedef logic [NUM_LEVELS-1:0] row_mask_t;

  // Read stage
  logic rd_mapped;
  row_mask_t sel_keep_nxt;
  row_mask_t sel_qty_nxt;
  row_mask_t sel_prev_nxt;
  row_mask_t sel_next_nxt;
  row_mask_t changed_nxt;
  logic near_nxt;

  // Modify stage
  logic mod_valid_r;
  event_t mod_ev_r;
  row_mask_t mod_sel_keep_r;
  row_mask_t mod_sel_qty_r;
  row_mask_t mod_sel_prev_r;
  row_mask_t mod_sel_next_r;
  row_mask_t mod_changed_r;
  logic mod_near_r;
  logic mod_mapped;
  logic [NUM_SIDES-1:0][BANK_W-1:0] ram_rdata;
  logic [NUM_SIDES-1:0] ram_blank;
  row_levels_t [NUM_SIDES-1:0] ram_levels;
  row_mask_t [NUM_SIDES-1:0] ram_mask;
  logic [NUM_SIDES-1:0] out_hit;
  logic [NUM_SIDES-1:0] use_out;
  logic [NUM_SIDES-1:0] use_ram;
  row_levels_t [NUM_SIDES-1:0] cur_levels;
  row_mask_t [NUM_SIDES-1:0] cur_mask;
  row_levels_t own_levels;
  row_mask_t own_mask;
  side_levels_t other_levels;
  row_mask_t other_mask;
  logic own_touched;
  logic other_touched;
  row_levels_t new_levels;
  row_mask_t new_mask;
  row_mask_t new_other_mask;
  logic [NUM_SIDES-1:0] ram_wen;
  logic [NUM_SIDES-1:0][BANK_W-1:0] ram_wdata;

  // Output stage, also the forward source for the next beat
  logic out_valid_r;
  event_t out_ev_r;
  row_levels_t out_levels_r;
  row_mask_t out_mask_r;
  side_levels_t out_other_levels_r;
  row_mask_t out_other_mask_r;
  logic out_mapped;
  side_levels_t out_own_levels;

  assign rd_mapped = i_ev_valid && i_ev.mapped;

  // Level selects and changed levels
  always_comb begin
    for (int unsigned lvl = 0; lvl < NUM_LEVELS; lvl++) begin
      sel_keep_nxt[lvl] = 1'b0;
      sel_qty_nxt[lvl]  = 1'b0;
      sel_prev_nxt[lvl] = 1'b0;
      sel_next_nxt[lvl] = 1'b0;
      changed_nxt[lvl]  = 1'b0;
      unique case (i_ev.opcode)
        OP_INSERT: begin
          sel_keep_nxt[lvl] = level_t'(lvl) < i_ev.level;
          sel_qty_nxt[lvl]  = level_t'(lvl) == i_ev.level;
          sel_prev_nxt[lvl] = level_t'(lvl) > i_ev.level;
          changed_nxt[lvl]  = level_t'(lvl) >= i_ev.level;
        end
        OP_DELETE: begin
          sel_keep_nxt[lvl] = level_t'(lvl) < i_ev.level;
          sel_qty_nxt[lvl]  = lvl == LAST_LEVEL;
          sel_next_nxt[lvl] = level_t'(lvl) >= i_ev.level && lvl != LAST_LEVEL;
          changed_nxt[lvl]  = level_t'(lvl) >= i_ev.level;
        end
        OP_RESYNC: begin
          sel_keep_nxt[lvl] = level_t'(lvl) != i_ev.level;
          sel_qty_nxt[lvl]  = level_t'(lvl) == i_ev.level;
          changed_nxt[lvl]  = 1'b1;
        end
        default: begin
          sel_keep_nxt[lvl] = level_t'(lvl) != i_ev.level;
          sel_qty_nxt[lvl]  = level_t'(lvl) == i_ev.level;
          changed_nxt[lvl]  = level_t'(lvl) == i_ev.level;
        end
      endcase
    end
  end

  // The beat ahead writes in this beat's read cycle, which the banks do not
  // resolve, so it is forwarded instead.
  assign near_nxt = mod_mapped && mod_ev_r.slot == i_ev.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mod_valid_r <= 1'b0;
    end else begin
      mod_valid_r <= i_ev_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mod_ev_r       <= i_ev;
    mod_sel_keep_r <= sel_keep_nxt;
    mod_sel_qty_r  <= sel_qty_nxt;
    mod_sel_prev_r <= sel_prev_nxt;
    mod_sel_next_r <= sel_next_nxt;
    mod_changed_r  <= changed_nxt;
    mod_near_r     <= near_nxt;
  end

  assign mod_mapped = mod_valid_r && mod_ev_r.mapped;

  // Row banks
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_bank
    tio_ram_1r1w #(
        .DEPTH(NUM_SLOTS),
        .WIDTH(BANK_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_ren  (rd_mapped),
        .i_raddr(i_ev.slot),
        .o_rdata(ram_rdata[side]),
        .i_wen  (ram_wen[side]),
        .i_waddr(mod_ev_r.slot),
        .i_wdata(ram_wdata[side])
    );

    assign {ram_blank[side], ram_mask[side], ram_levels[side]} = ram_rdata[side];
  end

  // Current rows
  always_comb begin
    for (int unsigned side = 0; side < NUM_SIDES; side++) begin
      out_hit[side] = mod_near_r && (out_ev_r.side == side_e'(side) || out_ev_r.fresh);
      use_out[side] = !mod_ev_r.fresh && out_hit[side] && out_ev_r.side == side_e'(side);
      use_ram[side] = !mod_ev_r.fresh && !out_hit[side] && !ram_blank[side];
      cur_levels[side] = ({LEVELS_W{use_out[side]}} & out_levels_r)
          | ({LEVELS_W{use_ram[side]}} & ram_levels[side]);
      cur_mask[side] = ({NUM_LEVELS{use_out[side]}} & out_mask_r)
          | ({NUM_LEVELS{use_ram[side]}} & ram_mask[side]);
    end
  end

  // Own and other side
  always_comb begin
    if (mod_ev_r.side == SIDE_ASK) begin
      own_levels    = cur_levels[SIDE_ASK];
      own_mask      = cur_mask[SIDE_ASK];
      other_levels  = cur_levels[SIDE_BID][KERNEL_LEVELS-1:0];
      other_mask    = cur_mask[SIDE_BID];
      own_touched   = i_touched[SIDE_ASK];
      other_touched = i_touched[SIDE_BID];
    end else begin
      own_levels    = cur_levels[SIDE_BID];
      own_mask      = cur_mask[SIDE_BID];
      other_levels  = cur_levels[SIDE_ASK][KERNEL_LEVELS-1:0];
      other_mask    = cur_mask[SIDE_ASK];
      own_touched   = i_touched[SIDE_BID];
      other_touched = i_touched[SIDE_ASK];
    end
  end

  // Opcode
  always_comb begin
    for (int unsigned lvl = 0; lvl < NUM_LEVELS; lvl++) begin
      new_levels[lvl] = ({QTY_W{mod_sel_keep_r[lvl]}} & own_levels[lvl])
          | ({QTY_W{mod_sel_qty_r[lvl]}} & mod_ev_r.qty);
      if (lvl > 0) begin
        new_levels[lvl] |= {QTY_W{mod_sel_prev_r[lvl]}} & own_levels[lvl-1];
      end
      if (lvl < LAST_LEVEL) begin
        new_levels[lvl] |= {QTY_W{mod_sel_next_r[lvl]}} & own_levels[lvl+1];
      end
    end
  end

  // Batch masks
  assign new_mask       = ({NUM_LEVELS{own_touched}} & own_mask) | mod_changed_r;
  assign new_other_mask = {NUM_LEVELS{other_touched}} & other_mask;

  // Write back, the other side blank after a fresh beat
  always_comb begin
    for (int unsigned side = 0; side < NUM_SIDES; side++) begin
      ram_wen[side]   = mod_mapped && (mod_ev_r.side == side_e'(side) || mod_ev_r.fresh);
      ram_wdata[side] = {mod_ev_r.side != side_e'(side), new_mask, new_levels};
    end
  end

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= mod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_ev_r           <= mod_ev_r;
    out_levels_r       <= new_levels;
    out_mask_r         <= new_mask;
    out_other_levels_r <= other_levels;
    out_other_mask_r   <= new_other_mask;
  end

  assign out_mapped     = out_valid_r && out_ev_r.mapped;
  assign out_own_levels = out_levels_r[KERNEL_LEVELS-1:0];
  assign o_upd_valid    = out_valid_r;

  always_comb begin
    o_upd.ev = out_ev_r;
    if (out_ev_r.side == SIDE_ASK) begin
      o_upd.bid  = out_other_levels_r;
      o_upd.ask  = out_own_levels;
      o_upd.mask = {out_mask_r, out_other_mask_r};
    end else begin
      o_upd.bid  = out_own_levels;
      o_upd.ask  = out_other_levels_r;
      o_upd.mask = {out_other_mask_r, out_mask_r};
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_SIDES-1:0] out_wrote;

  always_comb begin
    for (int unsigned side = 0; side < NUM_SIDES; side++) begin
      out_wrote[side] = out_mapped && (out_ev_r.side == side_e'(side) || out_ev_r.fresh);
    end
  end

  a_upd_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_valid |-> ##2 o_upd_valid);

  a_upd_from_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> $past(i_ev_valid, 2));

  a_touched_mapped_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mod_mapped |-> i_touched == '0);

  a_fresh_first_touch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.fresh |-> i_touched == '0);

  // A row written in the read cycle must come from the forward path
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_fwd_check
    a_no_stale_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mod_mapped && out_wrote[side] && out_ev_r.slot == mod_ev_r.slot |-> !use_ram[side]);
  end

  a_levels_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && o_upd.ev.mapped |-> !$isunknown(
      {o_upd.bid, o_upd.ask, o_upd.mask}
  ));

  // Opcodes
  c_op_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_UPDATE);

  c_op_insert :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_INSERT);

  c_op_delete :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_DELETE);

  c_op_resync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_RESYNC);

  c_insert_level15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_INSERT && mod_ev_r.level == level_t'(LAST_LEVEL));

  c_delete_level15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && mod_ev_r.opcode == OP_DELETE && mod_ev_r.level == level_t'(LAST_LEVEL));

  // Own row taken from the beat ahead, which writes it in this beat's read cycle
  c_back_to_back_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_mapped && out_ev_r.side == mod_ev_r.side && use_out != '0);
`endif

endmodule
