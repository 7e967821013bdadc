// Cover points seen at the ports and in the reference model
module tio_tb_cover
  import tio_pkg::*;
  import tio_tb_pkg::*;
(
  input logic               i_clk,
  input logic               i_rst_n,
  input logic               i_s_tvalid,
  input logic               i_s_tready,
  input logic [TDATA_W-1:0] i_s_tdata,
  input logic               i_s_tlast,
  input logic               i_m_tvalid,
  input logic               i_m_tready,
  input logic [TDATA_W-1:0] i_m_tdata,
  input cores_t             i_arb_grant
);
  timeunit 1ps;
  timeprecision 1ps;

  localparam int unsigned LATENCY_LIMIT = tio_tb_test_pkg::LATENCY_TARGET;
  localparam int unsigned FULL_QUEUE = RING_DEPTH + 1;
  localparam int unsigned LAST_LEVEL = NUM_LEVELS - 1;

  typedef struct {
    longint unsigned cycle;
    seq_t            seq;
    instr_t          instr;
  } closing_t;

  logic            accept;
  logic            beat;
  opcode_e         opcode;
  int unsigned     level;
  int unsigned     book_side;
  instr_t          instr;
  seq_t            seq;

  // Port state, set before the first reset cycle so that random initial
  // values cannot count as a reset of a full block
  logic            out_of_reset_r = 1'b0;
  longint unsigned cycle_r = 0;
  logic            batch_open_r = 1'b0;
  bit              insert0_seen[int unsigned];
  bit              update15_seen[int unsigned];
  closing_t        singles[$];

  // Model state
  cores_t          armed_r = '0;
  cores_t          full_r = '0;

  // Hits, each one cycle late
  logic            insert0_update15_r = 1'b0;
  logic            latency_even_r = 1'b0;
  logic            latency_odd_r = 1'b0;
  logic            reset_full_r = 1'b0;

  assign accept    = i_rst_n === 1'b1 && i_s_tvalid === 1'b1 && i_s_tready === 1'b1;
  assign beat      = i_rst_n === 1'b1 && i_m_tvalid === 1'b1 && i_m_tready === 1'b1;
  assign opcode    = opcode_e'(i_s_tdata[EV_OPCODE_LSB+:2]);
  assign level     = int'(i_s_tdata[EV_LEVEL_LSB+:LEVEL_W]);
  assign instr     = i_s_tdata[EV_INSTR_LSB+:INSTR_W];
  assign book_side = 2 * int'(instr) + int'(i_s_tdata[EV_SIDE_BIT]);
  assign seq       = i_s_tdata[EV_SEQ_LSB+:SEQ_W];

  always @(posedge i_clk) begin
    bit          insert0_update15;
    bit          latency_even;
    bit          latency_odd;
    int unsigned pending;

    insert0_update15 = 1'b0;
    latency_even     = 1'b0;
    latency_odd      = 1'b0;

    if (i_rst_n !== 1'b1) begin
      reset_full_r <= out_of_reset_r && batch_open_r && (&full_r);
      out_of_reset_r <= 1'b0;
      cycle_r <= 0;
      batch_open_r <= 1'b0;
      insert0_seen.delete();
      update15_seen.delete();
      singles.delete();
      armed_r <= '0;
      full_r <= '0;
    end else begin
      reset_full_r <= 1'b0;
      out_of_reset_r <= 1'b1;
      cycle_r <= cycle_r + 1;

      // Insert at level 0 and update at level 15 on one book side in a batch
      if (accept) begin
        if (opcode == OP_INSERT && level == 0) begin
          insert0_seen[book_side] = 1'b1;
        end
        if (opcode == OP_UPDATE && level == LAST_LEVEL) begin
          update15_seen[book_side] = 1'b1;
        end
        insert0_update15 = insert0_seen.exists(book_side) && update15_seen.exists(book_side);
        if (i_s_tlast === 1'b1) begin
          insert0_seen.delete();
          update15_seen.delete();
        end
        batch_open_r <= i_s_tlast !== 1'b1;
      end

      // One-event batches and the beat that answers them in time
      while (singles.size() != 0 && cycle_r - singles[0].cycle > LATENCY_LIMIT) begin
        void'(singles.pop_front());
      end
      if (beat) begin
        foreach (singles[index]) begin
          if (singles[index].seq == i_m_tdata[BEAT_SEQ_LSB+:SEQ_W] &&
              singles[index].instr == i_m_tdata[BEAT_INSTR_LSB+:INSTR_W]) begin
            latency_even |= singles[index].cycle % 2 == 0;
            latency_odd  |= singles[index].cycle % 2 == 1;
          end
        end
      end
      if (accept && i_s_tlast === 1'b1 && !batch_open_r) begin
        singles.push_back('{cycle: cycle_r, seq: seq, instr: instr});
      end

      // A core counts as full once the model has 33 records that may be
      // pending for it, with no grant since the model last had none. The
      // count includes records that may have been dropped, so the grant rule
      // keeps a queue that was drained from counting as full.
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        pending = tio_model_pending(core);
        if (i_arb_grant[core] === 1'b1) begin
          armed_r[core] <= 1'b0;
          full_r[core]  <= 1'b0;
        end else begin
          armed_r[core] <= armed_r[core] || pending == 0;
          full_r[core]  <= (armed_r[core] || pending == 0) && pending >= FULL_QUEUE;
        end
      end
    end

    insert0_update15_r <= insert0_update15;
    latency_even_r <= latency_even;
    latency_odd_r <= latency_odd;
  end

  c_insert0_update15_batch : cover property (@(posedge i_clk) insert0_update15_r);

  // Closing handshake in an even or odd cycle after reset, beat within the target
  c_latency_even : cover property (@(posedge i_clk) latency_even_r);
  c_latency_odd : cover property (@(posedge i_clk) latency_odd_r);

  // Reset while a batch is open and every core holds 32 queued records and a staged one
  c_reset_mid_batch_rings_full : cover property (@(posedge i_clk) reset_full_r);

endmodule
