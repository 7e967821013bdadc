// Ingress and map. An accepted event is registered, its forward map word is
// read in the next cycle and the event leaves as a beat in the cycle after,
// carrying its slot, kernel set and fresh bit, or is dropped and counted when
// its instrument is unmapped. The fresh bit lives in the forward entry, and the
// event that finds it set writes its word back with the bit cleared. The remap
// engine shares the forward map ports with the stream and hands the stage 1
// logic the call and the markers to send.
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
  output logic o_unmapped_inc
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned WORD_ADDR_W = $clog2(MAP_WORDS);
  localparam int unsigned ROW_W = WORD_ADDR_W - 1;
  localparam int unsigned BANK_ROWS = MAP_WORDS / NUM_BANKS;
  localparam int unsigned ENTRY_POS_W = $clog2(MAP_ENTRIES_PER_WORD);

  // Forward entry {valid, fresh, slot, kset}. The fresh bit takes one of the
  // spare bits of the 64-bit macro words, so four entries still fit a word.
  localparam int unsigned ENTRY_W = MAP_ENTRY_W;
  localparam int unsigned WORD_W = MAP_WORD_W;
  localparam int unsigned ENTRY_KSET_LSB = 0;
  localparam int unsigned ENTRY_SLOT_LSB = ENTRY_KSET_LSB + KSET_W;
  localparam int unsigned ENTRY_FRESH_BIT = ENTRY_SLOT_LSB + SLOT_W;
  localparam int unsigned ENTRY_VALID_BIT = ENTRY_FRESH_BIT + 1;

  // Stream port
  logic                                  swept_r;
  logic                                  bubble;
  logic                                  accept;
  instr_t                                in_instr;
  logic    [WORD_ADDR_W-1:0]             in_word;

  // Forward map ports
  logic    [  NUM_BANKS-1:0]             fwd_ren;
  logic    [  NUM_BANKS-1:0][ ROW_W-1:0] fwd_raddr;
  logic    [  NUM_BANKS-1:0][WORD_W-1:0] fwd_rdata;
  logic    [  NUM_BANKS-1:0]             fwd_wen;
  logic    [      ROW_W-1:0]             fwd_waddr;
  logic    [     WORD_W-1:0]             fwd_wdata;

  // Reads that met a write of their row
  logic    [  NUM_BANKS-1:0]             clash_nxt;
  logic    [  NUM_BANKS-1:0]             clash_r;
  logic    [     WORD_W-1:0]             written_r;
  logic    [  NUM_BANKS-1:0][WORD_W-1:0] read_word;

  // Remap engine
  logic                                  ctl_req;
  logic    [WORD_ADDR_W-1:0]             ctl_word;
  logic                                  ctl_grant;
  logic                                  eng_wen;
  logic    [WORD_ADDR_W-1:0]             eng_waddr;
  logic    [     WORD_W-1:0]             eng_wdata;
  logic                                  window;
  logic                                  window_hit;
  logic                                  window_call;
  logic                                  call_map;
  slot_t                                 call_slot;
  kset_t                                 call_kset;
  logic                                  call_fresh;
  logic                                  mark_valid;
  marker_t                               mark;

  // Stage 1
  logic                                  mark_space_r;
  logic                                  s1_valid_r;
  logic                                  s1_last_r;
  opcode_e                               s1_opcode_r;
  side_e                                 s1_side_r;
  level_t                                s1_level_r;
  qty_t                                  s1_qty_r;
  instr_t                                s1_instr_r;
  seq_t                                  s1_seq_r;

  logic    [WORD_ADDR_W-1:0]             s1_addr;
  logic    [     WORD_W-1:0]             s1_word;
  logic    [ENTRY_POS_W-1:0]             s1_pos;
  logic    [    ENTRY_W-1:0]             s1_entry;
  logic                                  s1_mapped;
  slot_t                                 s1_slot;
  kset_t                                 s1_kset;
  logic                                  s1_fresh;
  logic                                  s1_beat;

  // Fresh write-back
  logic                                  wb_wen;
  logic    [     WORD_W-1:0]             wb_wdata;

  // Unmapped event
  logic                                  dropped_r;

  // Output beat
  logic                                  ev_valid_r;
  event_t                                ev_r;
  event_t                                ev_nxt;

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

  // Write ports, the sweep clears both banks and a write-back goes ahead of
  // the engine
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fwd_wen[bank] = i_init || (wb_wen && (s1_addr[0] == 1'(bank)))
          || (eng_wen && (eng_waddr[0] == 1'(bank)));
    end
    if (i_init) begin
      fwd_waddr = i_init_addr;
      fwd_wdata = '0;
    end else if (wb_wen) begin
      fwd_waddr = s1_addr[WORD_ADDR_W-1:1];
      fwd_wdata = wb_wdata;
    end else begin
      fwd_waddr = eng_waddr[WORD_ADDR_W-1:1];
      fwd_wdata = eng_wdata;
    end
  end

  // A read of the row being written returns undefined data, so the reader
  // takes the written word, kept for one cycle, instead.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      clash_nxt[bank] = fwd_ren[bank] && fwd_wen[bank] && (fwd_raddr[bank] == fwd_waddr);
      read_word[bank] = clash_r[bank] ? written_r : fwd_rdata[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clash_r <= '0;
    end else begin
      clash_r <= clash_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    written_r <= fwd_wdata;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    tio_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(WORD_W)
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

  tio_remap #(
    .WORD_ADDR_W(WORD_ADDR_W),
    .ENTRY_W    (ENTRY_W),
    .WORD_W     (WORD_W),
    .ENTRY_POS_W(ENTRY_POS_W),
    .NUM_BANKS  (NUM_BANKS)
  ) u_remap (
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
    .i_mark_space  (mark_space_r),
    .o_ctl_req     (ctl_req),
    .o_ctl_word    (ctl_word),
    .i_ctl_grant   (ctl_grant),
    .i_fwd_rdata   (read_word),
    .o_bubble      (bubble),
    .o_fwd_wen     (eng_wen),
    .o_fwd_waddr   (eng_waddr),
    .o_fwd_wdata   (eng_wdata),
    .i_wb_wen      (wb_wen),
    .i_wb_word     (s1_addr),
    .i_wb_pos      (s1_pos),
    .o_window      (window),
    .o_window_hit  (window_hit),
    .o_window_call (window_call),
    .o_call_map    (call_map),
    .o_call_slot   (call_slot),
    .o_call_kset   (call_kset),
    .o_call_fresh  (call_fresh),
    .o_mark_valid  (mark_valid),
    .o_mark        (mark)
  );

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r      <= 1'b0;
      mark_space_r <= 1'b0;
      s1_valid_r   <= 1'b0;
    end else begin
      swept_r      <= swept_r || i_init;
      mark_space_r <= i_space_ok;
      s1_valid_r   <= accept;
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
  assign s1_addr  = s1_instr_r[INSTR_W-1:ENTRY_POS_W];
  assign s1_word  = read_word[s1_addr[0]];
  assign s1_pos   = s1_instr_r[ENTRY_POS_W-1:0];
  assign s1_entry = s1_word[s1_pos*ENTRY_W+:ENTRY_W];

  // Between the boundary and the landing of the writes the memory still holds
  // the old mapping, so the call is applied here. The call's instrument takes
  // the call's entry, with the fresh bit from the engine, until its own word
  // is written. The only other entry that changes is the old occupant of the
  // call's slot, which is the one entry that still names that slot.
  always_comb begin
    s1_mapped = s1_entry[ENTRY_VALID_BIT];
    s1_fresh  = s1_entry[ENTRY_FRESH_BIT];
    s1_slot   = s1_entry[ENTRY_SLOT_LSB+:SLOT_W];
    s1_kset   = s1_entry[ENTRY_KSET_LSB+:KSET_W];
    if (window_call) begin
      s1_mapped = call_map;
      s1_fresh  = call_fresh;
      s1_slot   = call_slot;
      s1_kset   = call_kset;
    end else if (window && !window_hit && call_map && (s1_slot == call_slot)) begin
      s1_mapped = 1'b0;
    end
    s1_mapped = s1_mapped && s1_valid_r;
    s1_fresh  = s1_fresh && s1_mapped;
  end

  // Fresh write-back
  assign wb_wen = s1_fresh && !window_call;

  always_comb begin
    wb_wdata = s1_word;
    wb_wdata[s1_pos*ENTRY_W+ENTRY_FRESH_BIT] = 1'b0;
  end

  // Unmapped event, registered to keep the map lookup local
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= 1'b0;
    end else begin
      dropped_r <= s1_valid_r && !s1_mapped;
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
  assign o_unmapped_inc = dropped_r;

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

  // Write-backs and collisions
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wb_wen && eng_wen));
  a_wb_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !wb_wen && !eng_wen);
  a_wb_clash_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_wen && accept && (in_word == s1_addr) |-> clash_nxt[s1_addr[0]]);
  a_call_entry_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_call |-> window && window_hit);
`endif

endmodule
