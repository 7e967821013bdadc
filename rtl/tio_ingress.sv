// Ingress and map. An accepted event is registered, its forward map word is
// read in the next cycle and the event leaves as a beat in the cycle after,
// carrying its slot, kernel set and fresh bit, or is dropped and counted when
// its instrument is unmapped. The remap engine shares the forward map read
// ports with the stream and hands the stage 1 logic the call, the write
// collisions and the markers to send.
module tio_ingress
  import tio_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Level events
  input  logic               i_s_tvalid,
  output logic               o_s_tready,
  input  logic [TDATA_W-1:0] i_s_tdata,
  input  logic               i_s_tlast,

  // Reset sweep and headroom
  input logic                   i_init,
  input logic [INIT_ADDR_W-1:0] i_init_addr,
  input logic                   i_space_ok,

  // Map calls and reverse map reads
  input  logic      i_map_valid,
  input  map_call_t i_map_call,
  output logic      o_map_busy,
  input  logic      i_rmap_req,
  input  slot_t     i_rmap_slot,
  output logic      o_rmap_ack,
  output logic      o_rmap_valid,
  output instr_t    o_rmap_instr,
  output kset_t     o_rmap_kset,

  // Mapped events
  output logic   o_ev_valid,
  output event_t o_ev,
  output count_t o_unmapped_count
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned WORD_ADDR_W = $clog2(MAP_WORDS);
  localparam int unsigned ROW_W = WORD_ADDR_W - 1;
  localparam int unsigned BANK_ROWS = MAP_WORDS / NUM_BANKS;
  localparam int unsigned ENTRY_POS_W = $clog2(MAP_ENTRIES_PER_WORD);

  // Forward entry {valid, slot, kset}
  localparam int unsigned ENTRY_KSET_LSB = 0;
  localparam int unsigned ENTRY_SLOT_LSB = ENTRY_KSET_LSB + KSET_W;
  localparam int unsigned ENTRY_VALID_BIT = ENTRY_SLOT_LSB + SLOT_W;

  // Stream port
  logic                                      swept_r;
  logic                                      bubble;
  logic                                      accept;
  instr_t                                    in_instr;
  logic    [WORD_ADDR_W-1:0]                 in_word;

  // Forward map ports
  logic    [  NUM_BANKS-1:0]                 fwd_ren;
  logic    [  NUM_BANKS-1:0][     ROW_W-1:0] fwd_raddr;
  logic    [  NUM_BANKS-1:0][MAP_WORD_W-1:0] fwd_rdata;
  logic    [  NUM_BANKS-1:0]                 fwd_wen;
  logic    [      ROW_W-1:0]                 fwd_waddr;
  logic    [ MAP_WORD_W-1:0]                 fwd_wdata;

  // Remap engine
  logic                                      ctl_req;
  logic    [WORD_ADDR_W-1:0]                 ctl_word;
  logic                                      ctl_grant;
  logic                                      eng_wen;
  logic    [WORD_ADDR_W-1:0]                 eng_waddr;
  logic    [ MAP_WORD_W-1:0]                 eng_wdata;
  logic                                      window;
  logic                                      window_hit;
  logic                                      call_map;
  slot_t                                     call_slot;
  kset_t                                     call_kset;
  logic                                      fix_valid;
  logic    [ MAP_WORD_W-1:0]                 fix_word;
  logic                                      mark_valid;
  marker_t                                   mark;

  // Stage 1
  logic                                      s1_valid_r;
  logic                                      s1_last_r;
  opcode_e                                   s1_opcode_r;
  side_e                                     s1_side_r;
  level_t                                    s1_level_r;
  qty_t                                      s1_qty_r;
  instr_t                                    s1_instr_r;
  seq_t                                      s1_seq_r;

  logic    [ MAP_WORD_W-1:0]                 s1_word;
  logic    [ENTRY_POS_W-1:0]                 s1_pos;
  logic    [MAP_ENTRY_W-1:0]                 s1_entry;
  logic                                      s1_mapped;
  slot_t                                     s1_slot;
  kset_t                                     s1_kset;
  logic                                      s1_fresh;
  logic                                      s1_beat;

  // Fresh bits and counter
  logic    [  NUM_SLOTS-1:0]                 fresh_r;
  logic    [  NUM_SLOTS-1:0]                 fresh_nxt;
  slot_t                                     fresh_set_slot;
  count_t                                    unmapped_r;

  // Output beat
  logic                                      ev_valid_r;
  event_t                                    ev_r;
  event_t                                    ev_nxt;

  // Stream handshake
  assign o_s_tready = i_rst_n && swept_r && !i_init && i_space_ok && !bubble;
  assign accept = i_s_tvalid && o_s_tready;
  assign in_instr = i_s_tdata[EV_INSTR_LSB+:INSTR_W];
  assign in_word = in_instr[INSTR_W-1:ENTRY_POS_W];

  // Read ports, the event first
  assign ctl_grant = ctl_req && !(accept && (in_word[0] == ctl_word[0])
      && (in_word[WORD_ADDR_W-1:1] != ctl_word[WORD_ADDR_W-1:1]));

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (accept && (in_word[0] == 1'(bank))) begin
        fwd_ren[bank]   = 1'b1;
        fwd_raddr[bank] = in_word[WORD_ADDR_W-1:1];
      end else begin
        fwd_ren[bank]   = ctl_req && (ctl_word[0] == 1'(bank));
        fwd_raddr[bank] = ctl_word[WORD_ADDR_W-1:1];
      end
    end
  end

  // Write ports, the sweep clears both banks
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fwd_wen[bank] = i_init || (eng_wen && (eng_waddr[0] == 1'(bank)));
    end
    fwd_waddr = i_init ? i_init_addr : eng_waddr[WORD_ADDR_W-1:1];
    fwd_wdata = i_init ? '0 : eng_wdata;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    tio_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(MAP_WORD_W)
    ) u_fwd (
      .i_clk  (i_clk),
      .i_ren  (fwd_ren[bank]),
      .i_raddr(fwd_raddr[bank]),
      .o_rdata(fwd_rdata[bank]),
      .i_wen  (fwd_wen[bank]),
      .i_waddr(fwd_waddr),
      .i_wdata(fwd_wdata)
    );
  end

  tio_remap u_remap (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_init        (i_init),
    .i_init_addr   (i_init_addr),
    .i_map_valid   (i_map_valid),
    .i_map_call    (i_map_call),
    .o_map_busy    (o_map_busy),
    .i_rmap_req    (i_rmap_req),
    .i_rmap_slot   (i_rmap_slot),
    .o_rmap_ack    (o_rmap_ack),
    .o_rmap_valid  (o_rmap_valid),
    .o_rmap_instr  (o_rmap_instr),
    .o_rmap_kset   (o_rmap_kset),
    .i_accept      (accept),
    .i_accept_last (i_s_tlast),
    .i_accept_instr(in_instr),
    .o_ctl_req     (ctl_req),
    .o_ctl_word    (ctl_word),
    .i_ctl_grant   (ctl_grant),
    .i_fwd_rdata   (fwd_rdata),
    .o_bubble      (bubble),
    .o_fwd_wen     (eng_wen),
    .o_fwd_waddr   (eng_waddr),
    .o_fwd_wdata   (eng_wdata),
    .o_window      (window),
    .o_window_hit  (window_hit),
    .o_call_map    (call_map),
    .o_call_slot   (call_slot),
    .o_call_kset   (call_kset),
    .o_fix_valid   (fix_valid),
    .o_fix_word    (fix_word),
    .o_mark_valid  (mark_valid),
    .o_mark        (mark)
  );

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r    <= 1'b0;
      s1_valid_r <= 1'b0;
    end else begin
      swept_r    <= swept_r || i_init;
      s1_valid_r <= accept;
    end
  end

  // Data registers load every cycle, the valid bits qualify them
  always_ff @(posedge i_clk) begin
    s1_last_r   <= i_s_tlast;
    s1_opcode_r <= opcode_e'(i_s_tdata[EV_OPCODE_LSB+:2]);
    s1_side_r   <= side_e'(i_s_tdata[EV_SIDE_BIT]);
    s1_level_r  <= i_s_tdata[EV_LEVEL_LSB+:LEVEL_W];
    s1_qty_r    <= i_s_tdata[EV_QTY_LSB+:QTY_W];
    s1_instr_r  <= in_instr;
    s1_seq_r    <= i_s_tdata[EV_SEQ_LSB+:SEQ_W];
  end

  // Map entry
  assign s1_word = fwd_rdata[s1_instr_r[ENTRY_POS_W]];
  assign s1_pos = s1_instr_r[ENTRY_POS_W-1:0];
  assign s1_entry = fix_valid ? fix_word[s1_pos*MAP_ENTRY_W+:MAP_ENTRY_W]
                              : s1_word[s1_pos*MAP_ENTRY_W+:MAP_ENTRY_W];

  // Between the boundary and the landing of the writes the memory still holds
  // the old mapping, so the call is applied here. The only other entry that
  // changes is the old occupant of the call's slot, which is the one entry
  // that still names that slot.
  always_comb begin
    s1_mapped = s1_entry[ENTRY_VALID_BIT];
    s1_slot   = s1_entry[ENTRY_SLOT_LSB+:SLOT_W];
    s1_kset   = s1_entry[ENTRY_KSET_LSB+:KSET_W];
    if (window && window_hit) begin
      s1_mapped = call_map;
      s1_slot   = call_slot;
      s1_kset   = call_kset;
    end else if (window && call_map && (s1_slot == call_slot)) begin
      s1_mapped = 1'b0;
    end
    s1_mapped = s1_mapped && s1_valid_r;
  end

  // Fresh bits
  assign s1_fresh = s1_mapped
      && (fresh_r[s1_slot] || (mark.enter_valid && (mark.enter_slot == s1_slot)));

  assign fresh_set_slot = i_init ? slot_t'(i_init_addr) : mark.enter_slot;

  // The reset sweep sets every fresh bit, so the bits need no reset of their
  // own and share the set decoder with the enter marker.
  always_comb begin
    fresh_nxt = fresh_r;
    if (i_init || mark.enter_valid) begin
      fresh_nxt[fresh_set_slot] = 1'b1;
    end
    if (s1_mapped) begin
      fresh_nxt[s1_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_r <= fresh_nxt;
  end

  // Unmapped count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unmapped_r <= '0;
    end else if (s1_valid_r && !s1_mapped) begin
      unmapped_r <= unmapped_r + 1'b1;
    end
  end

  // Output beat
  assign s1_beat = s1_mapped || (s1_valid_r && s1_last_r) || mark_valid;

  always_comb begin
    ev_nxt        = '0;
    ev_nxt.mapped = s1_mapped;
    ev_nxt.last   = s1_valid_r && s1_last_r;
    ev_nxt.fresh  = s1_fresh;
    ev_nxt.opcode = s1_opcode_r;
    ev_nxt.side   = s1_side_r;
    ev_nxt.level  = s1_level_r;
    ev_nxt.qty    = s1_qty_r;
    ev_nxt.instr  = s1_instr_r;
    ev_nxt.slot   = s1_slot;
    ev_nxt.kset   = s1_kset;
    ev_nxt.seq    = s1_seq_r;
    ev_nxt.marker = mark;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= s1_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_r <= ev_nxt;
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;
  assign o_unmapped_count = unmapped_r;

`ifndef SYNTHESIS
  // Stream slave
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready);
  a_ready_in_sweep :
  assert property (@(posedge i_clk) i_init |-> !o_s_tready);
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_tvalid && !o_s_tready |=> i_s_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !o_s_tready |=> $stable(
      i_s_tdata
  ) && $stable(
      i_s_tlast
  ));

  // Two-cycle latency
  a_last_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_s_tlast |=> ##1 o_ev_valid && o_ev.last);
  a_seq_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |=> ##1 !o_ev_valid || !(o_ev.mapped || o_ev.last)
      || (o_ev.seq == $past(
      i_s_tdata[EV_SEQ_LSB+:SEQ_W], 2
  )));

  // Beats
  a_beat_carries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid |-> o_ev.mapped || o_ev.last || o_ev.marker.enter_valid
      || o_ev.marker.leave_valid);
  a_fresh_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && o_ev.fresh |-> o_ev.mapped);
  a_marker_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && o_ev.marker.enter_valid && o_ev.marker.leave_valid
      |-> o_ev.marker.enter_slot != o_ev.marker.leave_slot);
  a_marker_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_valid |=> o_ev_valid && (o_ev.marker == $past(
      mark
  )));
  a_marker_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark.enter_valid || mark.leave_valid |-> mark_valid);

  // Bypass and collisions
  a_window_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_valid |-> window);
  a_unmapped_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unmapped_count != $past(
      o_unmapped_count
  ) |-> o_unmapped_count == $past(
      o_unmapped_count
  ) + 1'b1);
`endif

endmodule
