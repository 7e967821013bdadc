// Remap engine of the ingress. A map call is latched, and the reverse map
// entry of its slot and the forward word of its instrument are read back,
// taking forward read cycles that the event stream leaves free. From the batch
// boundary on, the ingress maps events through the call itself, and the engine
// hands out the new instrument's fresh bit until its word is written. Once the
// markers are out, the engine writes both maps, then reads, clears and writes
// back the old occupant's word if that lies elsewhere.
module tio_remap
  import tio_pkg::*;
#(
  parameter int unsigned WORD_ADDR_W = $clog2(MAP_WORDS),
  parameter int unsigned ENTRY_W     = MAP_ENTRY_W,
  parameter int unsigned WORD_W      = MAP_ENTRIES_PER_WORD * ENTRY_W,
  parameter int unsigned ENTRY_POS_W = $clog2(MAP_ENTRIES_PER_WORD),
  parameter int unsigned NUM_BANKS   = 2,
  parameter int unsigned BUBBLE_WAIT = 64
) (
  input logic i_clk,
  input logic i_rst_n,

  // Reset sweep
  input logic                   i_init,
  input logic [INIT_ADDR_W-1:0] i_init_addr,

  // Map calls
  input  logic      i_map_valid,
  input  map_call_t i_map_call,
  output logic      o_map_busy,

  // Reverse map reads from the registers
  input  logic   i_rmap_req,
  input  slot_t  i_rmap_slot,
  output logic   o_rmap_ack,
  output logic   o_rmap_valid,
  output instr_t o_rmap_instr,
  output kset_t  o_rmap_kset,

  // Event accepted this cycle
  input logic   i_accept,
  input logic   i_accept_last,
  input instr_t i_accept_instr,

  // Ring space for a beat of markers alone
  input logic i_mark_space,

  // Forward map control reads
  output logic                               o_ctl_req,
  output logic [WORD_ADDR_W-1:0]             o_ctl_word,
  input  logic                               i_ctl_grant,
  input  logic [  NUM_BANKS-1:0][WORD_W-1:0] i_fwd_rdata,
  output logic                               o_bubble,

  // Forward map writes, held off by a fresh write-back
  output logic                   o_fwd_wen,
  output logic [WORD_ADDR_W-1:0] o_fwd_waddr,
  output logic [     WORD_W-1:0] o_fwd_wdata,
  input  logic                   i_wb_wen,
  input  logic [WORD_ADDR_W-1:0] i_wb_word,
  input  logic [ENTRY_POS_W-1:0] i_wb_pos,

  // For the event in stage 1
  output logic    o_window,
  output logic    o_window_hit,
  output logic    o_window_call,
  output logic    o_call_map,
  output slot_t   o_call_slot,
  output kset_t   o_call_kset,
  output logic    o_call_fresh,
  output logic    o_mark_valid,
  output marker_t o_mark
);

  // Forward entry {valid, fresh, slot, kset}
  localparam int unsigned ENTRY_KSET_LSB = 0;
  localparam int unsigned ENTRY_SLOT_LSB = ENTRY_KSET_LSB + KSET_W;
  localparam int unsigned ENTRY_FRESH_BIT = ENTRY_SLOT_LSB + SLOT_W;
  localparam int unsigned ENTRY_VALID_BIT = ENTRY_FRESH_BIT + 1;

  // Reverse entry {valid, kset, instr}
  localparam int unsigned RMAP_INSTR_LSB = 0;
  localparam int unsigned RMAP_KSET_LSB = RMAP_INSTR_LSB + INSTR_W;
  localparam int unsigned RMAP_VALID_BIT = RMAP_KSET_LSB + KSET_W;
  localparam int unsigned RMAP_ENTRY_W = RMAP_VALID_BIT + 1;

  localparam int unsigned WAIT_W = $clog2(BUBBLE_WAIT);

  localparam int unsigned STATE_W = 3;
  localparam logic [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] ST_READ = 3'd1;
  localparam logic [STATE_W-1:0] ST_HOLD = 3'd2;
  localparam logic [STATE_W-1:0] ST_WRITE_NEW = 3'd3;
  localparam logic [STATE_W-1:0] ST_WRITE_SLOT = 3'd4;
  localparam logic [STATE_W-1:0] ST_READ_OLD = 3'd5;
  localparam logic [STATE_W-1:0] ST_WRITE_OLD = 3'd6;

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [WORD_W-1:0] word,
                                                  input logic [ENTRY_POS_W-1:0] pos);
    return word[pos*ENTRY_W+:ENTRY_W];
  endfunction

  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] state_nxt;
  map_call_t call_r;
  map_call_t call_nxt;
  logic start;

  // Boundary tracking
  logic batch_open_r;
  logic batch_open_nxt;
  logic applied_r;
  logic applied_nxt;
  logic applied_s1_r;

  // Old state read back
  logic new_known_r;
  logic new_known_nxt;
  logic rev_rd_r;
  logic rev_known_r;
  logic rev_known_nxt;
  logic old_valid_r;
  logic old_valid_nxt;
  instr_t old_instr_r;
  instr_t old_instr_nxt;
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] word_nxt;
  logic word_old;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic got_r;
  logic got_nxt;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  logic bubble_r;
  logic bubble_nxt;

  // Call analysis
  instr_t new_instr;
  logic [ENTRY_POS_W-1:0] new_pos;
  logic [WORD_ADDR_W-1:0] new_addr;
  instr_t old_instr;
  logic [ENTRY_POS_W-1:0] old_pos;
  logic [WORD_ADDR_W-1:0] old_addr;
  logic old_other;
  logic old_shares_word;
  logic old_needs_word;
  logic [ENTRY_W-1:0] old_entry;
  logic old_clear;
  logic [ENTRY_W-1:0] new_entry;
  logic slot_freed;
  logic [WORD_W-1:0] word_write;
  logic write_go;
  logic new_landed;

  // Fresh bit of the new instrument until its word is written
  logic taken_r;
  logic taken_nxt;
  logic call_taken;
  logic new_moves;
  logic new_fresh;

  // Markers
  logic marks_done_r;
  logic marks_done_nxt;
  logic new_now_valid;
  logic [WORD_W-1:0] new_now_word;
  logic [ENTRY_W-1:0] new_now;
  logic mark_emit;
  logic mark_enter;
  logic mark_leave;

  // Reverse map port
  logic rev_en;
  logic rev_we;
  slot_t rev_addr;
  logic [RMAP_ENTRY_W-1:0] rev_wdata;
  logic [RMAP_ENTRY_W-1:0] rev_rdata;
  logic eng_rev_rd;
  logic eng_rev_wr;
  logic csr_rd;
  logic csr_rd_r;

  // Stage 1 tags
  logic window_r;
  logic window_hit_r;
  logic early_r;

  assign start = i_map_valid && (state_r == ST_IDLE);

  // Call analysis
  assign new_instr = call_r.instr;
  assign new_pos = new_instr[ENTRY_POS_W-1:0];
  assign new_addr = new_instr[INSTR_W-1:ENTRY_POS_W];
  assign old_instr = old_instr_r;
  assign old_pos = old_instr[ENTRY_POS_W-1:0];
  assign old_addr = old_instr[INSTR_W-1:ENTRY_POS_W];
  assign old_other = call_r.map && old_valid_r && (old_instr != new_instr);
  assign old_shares_word = old_addr == new_addr;
  assign old_needs_word = old_other && !old_shares_word;

  // The word register holds the new instrument's word as it was before the
  // call until the old occupant's word is read into it.
  assign new_entry = entry_of(word_r, new_pos);
  assign old_entry = entry_of(word_r, old_pos);
  assign slot_freed = new_entry[ENTRY_VALID_BIT]
      && (!call_r.map || (new_entry[ENTRY_SLOT_LSB+:SLOT_W] != call_r.slot));
  assign old_clear = old_other && old_entry[ENTRY_VALID_BIT]
      && (old_entry[ENTRY_SLOT_LSB+:SLOT_W] == call_r.slot)
      && (old_shares_word || (state_r == ST_WRITE_OLD));

  always_comb begin
    word_write = word_r;
    if (old_clear) begin
      word_write[old_pos*ENTRY_W+:ENTRY_W] = '0;
    end
    if (state_r == ST_WRITE_NEW) begin
      word_write[new_pos*ENTRY_W+:ENTRY_W] =
          call_r.map ? {1'b1, new_fresh && !call_taken, call_r.slot, call_r.kset} : '0;
    end
  end

  // A fresh write-back owns the write port in its cycle, so the engine
  // retries its write in the next one.
  assign write_go = !i_wb_wen;
  assign new_landed = ((state_r == ST_WRITE_NEW) && write_go) || (state_r == ST_WRITE_SLOT)
      || (state_r == ST_READ_OLD) || (state_r == ST_WRITE_OLD);

  // Control reads, the first one in the cycle of the call
  always_comb begin
    o_ctl_req = 1'b0;
    if (!i_init && !got_r) begin
      o_ctl_req = start || ((state_r == ST_READ) && !new_known_r) || (state_r == ST_READ_OLD);
    end
  end

  always_comb begin
    o_ctl_word = new_addr;
    if (start) begin
      o_ctl_word = i_map_call.instr[INSTR_W-1:ENTRY_POS_W];
    end else if (state_r == ST_READ_OLD) begin
      o_ctl_word = old_addr;
    end
  end

  assign got_nxt = o_ctl_req && i_ctl_grant;

  always_comb begin
    wait_nxt   = '0;
    bubble_nxt = 1'b0;
    if (o_ctl_req && !i_ctl_grant) begin
      wait_nxt = wait_r + 1'b1;
      if (wait_r == WAIT_W'(BUBBLE_WAIT - 1)) begin
        wait_nxt   = '0;
        bubble_nxt = 1'b1;
      end
    end
  end

  // Read results
  always_comb begin
    new_known_nxt = new_known_r;
    rev_known_nxt = rev_known_r;
    old_valid_nxt = old_valid_r;
    old_instr_nxt = old_instr_r;
    word_nxt      = word_r;
    if (start) begin
      new_known_nxt = 1'b0;
      rev_known_nxt = 1'b0;
    end
    if (rev_rd_r) begin
      rev_known_nxt = 1'b1;
      old_valid_nxt = rev_rdata[RMAP_VALID_BIT];
      old_instr_nxt = rev_rdata[RMAP_INSTR_LSB+:INSTR_W];
    end
    if (got_r && (state_r == ST_READ)) begin
      new_known_nxt = 1'b1;
      word_nxt      = i_fwd_rdata[new_addr[0]];
    end
    if (got_r && (state_r == ST_READ_OLD)) begin
      word_nxt = i_fwd_rdata[old_addr[0]];
    end

    // A fresh write-back into the held word is copied, or the engine's own
    // write would set the bit again.
    if (i_wb_wen && (i_wb_word == word_addr)) begin
      word_nxt[i_wb_pos*ENTRY_W+ENTRY_FRESH_BIT] = 1'b0;
    end
  end

  assign word_old = (got_r && (state_r == ST_READ_OLD)) || (state_r == ST_WRITE_OLD);
  assign word_addr = word_old ? old_addr : new_addr;

  // New instrument's fresh bit
  assign new_moves = !new_now[ENTRY_VALID_BIT] || (new_now[ENTRY_SLOT_LSB+:SLOT_W] != call_r.slot);
  assign new_fresh = call_r.map && (new_moves || new_now[ENTRY_FRESH_BIT]) && !taken_r;
  assign call_taken = early_r && window_hit_r && call_r.map;
  assign taken_nxt = !start && (taken_r || call_taken);

  // Markers
  //
  // Markers wait for the ring space that an event accepted in the cycle
  // before would have had. A beat of markers alone then takes the place of
  // such an event in the coalescer's headroom. An event in stage 1 had that
  // space, so a marker never waits behind an event of its slot.
  assign new_now_valid = new_known_r || (got_r && (state_r == ST_READ));
  assign new_now_word = new_known_r ? word_r : i_fwd_rdata[new_addr[0]];
  assign new_now = entry_of(new_now_word, new_pos);
  assign mark_emit = (state_r != ST_IDLE) && applied_s1_r && !marks_done_r && new_now_valid
      && i_mark_space;
  assign mark_enter = call_r.map && new_moves;
  assign mark_leave = new_now[ENTRY_VALID_BIT]
      && (!call_r.map || (new_now[ENTRY_SLOT_LSB+:SLOT_W] != call_r.slot));

  assign o_mark_valid = mark_emit && (mark_enter || mark_leave);
  assign o_mark.enter_valid = mark_emit && mark_enter;
  assign o_mark.enter_slot = call_r.slot;
  assign o_mark.leave_valid = mark_emit && mark_leave;
  assign o_mark.leave_slot = new_now[ENTRY_SLOT_LSB+:SLOT_W];

  assign marks_done_nxt = start ? 1'b0 : (marks_done_r || mark_emit);

  // Call sequence
  always_comb begin
    state_nxt = state_r;
    call_nxt  = call_r;
    unique case (state_r)
      ST_IDLE: begin
        if (start) begin
          state_nxt = ST_READ;
          call_nxt  = i_map_call;
        end
      end
      ST_READ: begin
        if (new_known_r && rev_known_r) begin
          state_nxt = ST_HOLD;
        end
      end
      ST_HOLD: begin
        if (marks_done_r) begin
          state_nxt = ST_WRITE_NEW;
        end
      end
      ST_WRITE_NEW: begin
        if (write_go) begin
          state_nxt = ST_WRITE_SLOT;
        end
      end
      ST_WRITE_SLOT: begin
        state_nxt = old_needs_word ? ST_READ_OLD : ST_IDLE;
      end
      ST_READ_OLD: begin
        if (got_r) begin
          state_nxt = ST_WRITE_OLD;
        end
      end
      ST_WRITE_OLD: begin
        if (write_go || !old_clear) begin
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // Batch boundary
  assign batch_open_nxt = i_accept ? !i_accept_last : batch_open_r;

  always_comb begin
    applied_nxt = applied_r;
    if (start) begin
      applied_nxt = !batch_open_nxt;
    end else if (state_nxt == ST_IDLE) begin
      applied_nxt = 1'b0;
    end else if (i_accept && i_accept_last) begin
      applied_nxt = 1'b1;
    end
  end

  // Forward writes
  assign o_fwd_wen = write_go
      && ((state_r == ST_WRITE_NEW) || ((state_r == ST_WRITE_OLD) && old_clear));
  assign o_fwd_waddr = (state_r == ST_WRITE_OLD) ? old_addr : new_addr;
  assign o_fwd_wdata = word_write;

  // Reverse map port, sweep first, then the engine, then register reads
  assign eng_rev_rd = start || ((state_r == ST_READ) && !rev_known_r && !rev_rd_r);
  assign eng_rev_wr = ((state_r == ST_WRITE_NEW) && slot_freed)
      || ((state_r == ST_WRITE_SLOT) && call_r.map);
  assign csr_rd = i_rmap_req && !csr_rd_r && !i_init && !eng_rev_rd && !eng_rev_wr;

  always_comb begin
    rev_en    = 1'b0;
    rev_we    = 1'b0;
    rev_addr  = i_rmap_slot;
    rev_wdata = '0;
    if (i_init) begin
      rev_en   = 1'b1;
      rev_we   = 1'b1;
      rev_addr = i_init_addr;
    end else if (eng_rev_rd) begin
      rev_en   = 1'b1;
      rev_addr = start ? i_map_call.slot : call_r.slot;
    end else if (eng_rev_wr) begin
      rev_en = 1'b1;
      rev_we = 1'b1;
      if (state_r == ST_WRITE_SLOT) begin
        rev_addr  = call_r.slot;
        rev_wdata = {1'b1, call_r.kset, call_r.instr};
      end else begin
        rev_addr = new_entry[ENTRY_SLOT_LSB+:SLOT_W];
      end
    end else if (csr_rd) begin
      rev_en = 1'b1;
    end
  end

  tio_ram_1rw #(
    .DEPTH(NUM_SLOTS),
    .WIDTH(RMAP_ENTRY_W)
  ) u_rmap (
    .i_clk  (i_clk),
    .i_en   (rev_en),
    .i_we   (rev_we),
    .i_addr (rev_addr),
    .i_wdata(rev_wdata),
    .o_rdata(rev_rdata)
  );

  assign o_rmap_ack   = csr_rd_r;
  assign o_rmap_valid = rev_rdata[RMAP_VALID_BIT];
  assign o_rmap_instr = rev_rdata[RMAP_INSTR_LSB+:INSTR_W];
  assign o_rmap_kset  = rev_rdata[RMAP_KSET_LSB+:KSET_W];

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      batch_open_r <= 1'b0;
      applied_r    <= 1'b0;
      applied_s1_r <= 1'b0;
      new_known_r  <= 1'b0;
      rev_rd_r     <= 1'b0;
      rev_known_r  <= 1'b0;
      got_r        <= 1'b0;
      wait_r       <= '0;
      bubble_r     <= 1'b0;
      marks_done_r <= 1'b0;
      csr_rd_r     <= 1'b0;
      window_r     <= 1'b0;
      early_r      <= 1'b0;
      taken_r      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      batch_open_r <= batch_open_nxt;
      applied_r    <= applied_nxt;
      applied_s1_r <= applied_r;
      new_known_r  <= new_known_nxt;
      rev_rd_r     <= eng_rev_rd && !i_init;
      rev_known_r  <= rev_known_nxt;
      got_r        <= got_nxt;
      wait_r       <= wait_nxt;
      bubble_r     <= bubble_nxt;
      marks_done_r <= marks_done_nxt;
      csr_rd_r     <= csr_rd;
      window_r     <= i_accept && applied_r;
      early_r      <= i_accept && applied_r && !new_landed;
      taken_r      <= taken_nxt;
    end
  end

  // Call and read data
  always_ff @(posedge i_clk) begin
    call_r       <= call_nxt;
    word_r       <= word_nxt;
    old_valid_r  <= old_valid_nxt;
    old_instr_r  <= old_instr_nxt;
    window_hit_r <= i_accept_instr == call_r.instr;
  end

  assign o_map_busy = (state_r != ST_IDLE) || i_init;
  assign o_bubble = bubble_r;
  assign o_window = window_r;
  assign o_window_hit = window_hit_r;
  assign o_window_call = early_r && window_hit_r;
  assign o_call_map = call_r.map;
  assign o_call_slot = call_r.slot;
  assign o_call_kset = call_r.kset;
  assign o_call_fresh = new_fresh;

`ifndef SYNTHESIS
  // Register unit contract
  a_call_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_valid |-> !o_map_busy);
  a_rmap_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmap_req && !o_rmap_ack |=> i_rmap_req && $stable(
      i_rmap_slot
  ));
  a_rmap_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rmap_ack |=> !o_rmap_ack);

  // One call in flight
  a_busy_after_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_valid |=> o_map_busy);
  a_applied_in_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) applied_r |-> state_r != ST_IDLE);

  // Writes wait for the boundary and the markers
  a_write_after_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_WRITE_NEW |-> applied_r && marks_done_r && new_known_r && rev_known_r);
  a_old_word_after_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_READ_OLD |-> applied_r && old_needs_word);
  a_marks_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_emit |=> !mark_emit);
  a_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !o_fwd_wen && !eng_rev_wr);
  a_no_busy_call_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> state_r == ST_IDLE);

  // Fresh bit of the new instrument
  a_write_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fwd_wen |-> !i_wb_wen);
  a_call_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_window_call |-> new_now_valid
      && ((state_r == ST_READ) || (state_r == ST_HOLD) || (state_r == ST_WRITE_NEW)));
  a_call_fresh_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_window_call && o_call_fresh |=> !o_call_fresh);

  // Control reads
  a_bubble_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bubble |=> !o_bubble);
  a_bubble_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bubble && o_ctl_req |-> i_ctl_grant);
  // The wait for ring space is the drain's, and is left out here
  a_marks_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    applied_s1_r && !marks_done_r && (state_r != ST_IDLE) && !i_init && i_mark_space
    |-> ##[0:BUBBLE_WAIT+4] (mark_emit || !i_mark_space));
  a_mark_event_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_call |-> i_mark_space);

  c_marker_space_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != ST_IDLE) && applied_s1_r && !marks_done_r && new_now_valid && !i_mark_space);

  // Remap cases, told apart when the call's own word is written. The word
  // register still holds the called instrument's entry from before the call.
  logic call_write;
  logic new_was_valid;
  logic new_was_here;

  assign call_write = (state_r == ST_WRITE_NEW) && write_go;
  assign new_was_valid = new_entry[ENTRY_VALID_BIT];
  assign new_was_here = new_entry[ENTRY_SLOT_LSB+:SLOT_W] == call_r.slot;

  c_remap_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    call_write && call_r.map && !old_valid_r && !new_was_valid);
  c_remap_replace :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) call_write && old_other);
  c_remap_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    call_write && call_r.map && new_was_valid && !new_was_here);
  c_remap_kset_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    call_write && call_r.map && new_was_valid && new_was_here);
  c_remap_unmap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    call_write && !call_r.map && new_was_valid);

  // Writes held off by a fresh write-back
  c_remap_retry_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_WRITE_NEW && !write_go);
  c_remap_retry_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_WRITE_OLD && old_clear && !write_go);
`endif

endmodule
