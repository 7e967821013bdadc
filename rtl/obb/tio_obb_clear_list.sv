// Clear list and sweep position of the order table. A CLEAR steps its
// instrument's epoch and puts the instrument here with the epochs that became
// stale, and ways of a stale epoch count as dead. The sweep walks the bucket
// pairs while the list is not empty, and an entry leaves once the sweep has
// been round every pair after the entry's latest CLEAR.
module tio_obb_clear_list
  import tio_obb_pkg::*;
#(
  parameter  int unsigned BUCKETS     = NUM_BUCKETS,
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // CLEAR permission for the instrument at the head of the ingress, with the
  // CLEAR of i_busy_instr in flight while i_clear_busy is high. A CLEAR slot
  // (i_clear_start) always carries i_clear_instr.
  input  instr_t i_clear_instr,
  input  logic   i_clear_start,
  input  logic   i_clear_busy,
  input  instr_t i_busy_instr,
  output logic   o_clear_ok,

  // CLEAR of i_update_instr, whose epoch was i_update_epoch. The update comes
  // from the CLEAR in flight, so the busy compare finds its entry.
  input logic   i_update,
  input instr_t i_update_instr,
  input epoch_t i_update_epoch,

  // Entries, for the liveness of ways, and the entries that leave at the end
  // of this cycle
  output logic   [CLEAR_LIST_DEPTH-1:0]                   o_entry_valid,
  output logic   [CLEAR_LIST_DEPTH-1:0]                   o_entry_left,
  output instr_t [CLEAR_LIST_DEPTH-1:0]                   o_entry_instr,
  output logic   [CLEAR_LIST_DEPTH-1:0][(1<<EPOCH_W)-1:0] o_entry_stale,

  // Sweep steps
  input  logic                   i_slot_valid,
  input  logic                   i_step,
  output logic                   o_active,
  output logic [BUCKET_BITS-1:0] o_position,
  output logic                   o_sweep_req
);

  localparam int unsigned EPOCHS = 1 << EPOCH_W;
  localparam int unsigned ENTRY_W = $clog2(CLEAR_LIST_DEPTH);
  localparam int unsigned WAIT_SLOTS = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_SLOTS + 1);

  typedef logic [BUCKET_BITS-1:0] position_t;
  typedef logic [EPOCHS-1:0] epoch_mask_t;

  // The stale epochs are kept as a mask. They always form a run of one to
  // three epochs that ends just below the instrument's current epoch.
  typedef struct packed {
    logic        valid;
    instr_t      instr;
    epoch_mask_t stale;
    position_t   position;
  } entry_t;

  entry_t      [CLEAR_LIST_DEPTH-1:0] entry_r;
  entry_t      [CLEAR_LIST_DEPTH-1:0] entry_nxt;
  position_t                          position_r;
  position_t                          position_nxt;
  logic                               step_r;
  logic                               step_judged_r;
  logic        [          WAIT_W-1:0] wait_r;
  logic        [          WAIT_W-1:0] wait_nxt;
  logic                               sweep_req_r;
  logic                               sweep_req_nxt;

  logic        [CLEAR_LIST_DEPTH-1:0] query_hit;
  logic        [CLEAR_LIST_DEPTH-1:0] update_hit;
  logic        [CLEAR_LIST_DEPTH-1:0] at_limit;
  logic        [CLEAR_LIST_DEPTH-1:0] at_limit_after;
  logic        [CLEAR_LIST_DEPTH-1:0] busy_hit;
  logic        [CLEAR_LIST_DEPTH-1:0] busy_hit_r;
  logic        [CLEAR_LIST_DEPTH-1:0] update_new;
  logic        [CLEAR_LIST_DEPTH-1:0] free_mask;
  logic                               two_free;
  logic                               busy_same;
  logic                               busy_takes_entry;
  logic        [CLEAR_LIST_DEPTH-1:0] round_done;
  logic        [CLEAR_LIST_DEPTH-1:0] retire;
  logic        [CLEAR_LIST_DEPTH-1:0] retire_wait_r;
  logic                               list_full;
  logic        [         ENTRY_W-1:0] free_entry;
  epoch_mask_t                        update_epoch;
  logic        [CLEAR_LIST_DEPTH-1:0] update_fits;

  // Entry views. The CLEAR in flight found its entries in its own slot cycle,
  // when it was the instrument asked for, so its hits need no compare of
  // their own. An entry that its predecessor started at the end of that cycle
  // counts as well, and one that has left since does not.
  always_comb begin
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      o_entry_valid[entry] = entry_r[entry].valid;
      o_entry_instr[entry] = entry_r[entry].instr;
      o_entry_stale[entry] = entry_r[entry].stale;
      at_limit[entry] = $countones(entry_r[entry].stale) == 3;
      at_limit_after[entry] = $countones(entry_r[entry].stale) == 2;
      query_hit[entry] = entry_r[entry].valid && entry_r[entry].instr == i_clear_instr;
      busy_hit[entry] = entry_r[entry].valid && busy_hit_r[entry];
      update_hit[entry] = busy_hit[entry];
    end
  end

  assign update_new = (i_update && !(|update_hit) && !list_full) ?
      CLEAR_LIST_DEPTH'(1) << free_entry : '0;

  always_ff @(posedge i_clk) begin
    if (i_clear_start) begin
      busy_hit_r <= query_hit | (busy_same ? update_new : '0);
    end
  end

  assign o_active = |o_entry_valid;
  assign list_full = &o_entry_valid;
  assign o_position = position_r;
  assign o_sweep_req = sweep_req_r;

  // CLEAR permission. The CLEAR in flight is counted as if its update had
  // landed: one more stale epoch for its own instrument, or one entry fewer
  // when it starts an entry.
  assign free_mask = ~o_entry_valid;
  assign two_free = |(free_mask & (free_mask - 1'b1));
  assign busy_same = i_clear_busy && i_busy_instr == i_clear_instr;
  assign busy_takes_entry = i_clear_busy && !(|busy_hit);

  always_comb begin
    if (|query_hit) begin
      o_clear_ok = !(|(query_hit & (busy_same ? at_limit_after : at_limit)));
    end else if (busy_same) begin
      o_clear_ok = 1'b1;
    end else if (busy_takes_entry) begin
      o_clear_ok = two_free;
    end else begin
      o_clear_ok = !list_full;
    end
  end

  // Lowest free entry
  always_comb begin
    free_entry = '0;
    for (int entry = CLEAR_LIST_DEPTH - 1; entry >= 0; entry--) begin
      if (!entry_r[entry].valid) begin
        free_entry = ENTRY_W'(entry);
      end
    end
  end

  // Retire after a full round. The step that read the pair just before an
  // entry's position has judged the last pair of its round in S+2, and the
  // entry leaves after that step's write-back in S+3. A CLEAR of the
  // instrument in S+2 restarts the entry instead. From S+1 to S+2 the
  // position already points past the step's pair.
  always_comb begin
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      round_done[entry] = step_judged_r && entry_r[entry].valid
          && entry_r[entry].position == position_r;
      retire[entry] = retire_wait_r[entry];
    end
  end

  assign o_entry_left = retire;

  // List update
  assign update_epoch = epoch_mask_t'(1) << i_update_epoch;

  always_comb begin
    entry_nxt = entry_r;
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      if (retire[entry]) begin
        entry_nxt[entry].valid = 1'b0;
      end
    end
    if (i_update) begin
      if (|update_hit) begin
        for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
          if (update_hit[entry]) begin
            entry_nxt[entry].valid = 1'b1;
            entry_nxt[entry].stale = entry_r[entry].stale | update_epoch;
            entry_nxt[entry].position = position_r;
          end
        end
      end else if (!list_full) begin
        entry_nxt[free_entry].valid = 1'b1;
        entry_nxt[free_entry].instr = i_update_instr;
        entry_nxt[free_entry].stale = update_epoch;
        entry_nxt[free_entry].position = position_r;
      end
    end
  end

  // Sweep position and request
  always_comb begin
    position_nxt = position_r;
    wait_nxt = wait_r;
    sweep_req_nxt = sweep_req_r;
    if (i_step) begin
      position_nxt = position_r + 1'b1;
      wait_nxt = '0;
      sweep_req_nxt = 1'b0;
    end else if (i_slot_valid && o_active) begin
      if (wait_r < WAIT_W'(WAIT_SLOTS)) begin
        wait_nxt = wait_r + 1'b1;
      end
      if (wait_r >= WAIT_W'(WAIT_SLOTS - 1)) begin
        sweep_req_nxt = 1'b1;
      end
    end else if (!o_active) begin
      wait_nxt = '0;
      sweep_req_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
        entry_r[entry] <= '0;
      end
      position_r <= '0;
      step_r <= 1'b0;
      step_judged_r <= 1'b0;
      retire_wait_r <= '0;
      wait_r <= '0;
      sweep_req_r <= 1'b0;
    end else begin
      entry_r <= entry_nxt;
      position_r <= position_nxt;
      step_r <= i_step;
      step_judged_r <= step_r;
      retire_wait_r <= round_done & ~(i_update ? update_hit : '0);
      wait_r <= wait_nxt;
      sweep_req_r <= sweep_req_nxt;
    end
  end

  // The epoch that a CLEAR steps must follow the entry's stale run
  always_comb begin
    for (int entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin
      update_fits[entry] = !entry_r[entry].stale[i_update_epoch]
          && entry_r[entry].stale[i_update_epoch-1'b1];
    end
  end

  // Assertions
  for (genvar first = 0; first < CLEAR_LIST_DEPTH; first++) begin : g_unique
    for (genvar second = first + 1; second < CLEAR_LIST_DEPTH; second++) begin : g_pair
      a_one_entry_per_instr :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(entry_r[first].valid && entry_r[second].valid
          && entry_r[first].instr == entry_r[second].instr));
    end
  end

  for (genvar entry = 0; entry < CLEAR_LIST_DEPTH; entry++) begin : g_entry
    epoch_mask_t run_starts;
    logic        one_run;

    assign run_starts = entry_r[entry].stale
        & ~{entry_r[entry].stale[EPOCHS-2:0], entry_r[entry].stale[EPOCHS-1]};
    assign one_run = run_starts != 0 && (run_starts & (run_starts - 1'b1)) == 0;

    a_stale_epochs_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_r[entry].valid |-> entry_r[entry].stale != '1 && one_run);
    a_busy_hit_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_busy |-> busy_hit[entry]
        == (entry_r[entry].valid && entry_r[entry].instr == i_busy_instr));
  end

  a_update_was_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update |-> i_clear_busy && i_busy_instr == i_update_instr);
  a_update_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update |-> (|update_hit) || !list_full);
  a_update_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update |-> !(|(update_hit & at_limit)));
  a_update_epoch_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update |-> !(|(update_hit & ~update_fits)));
  a_update_not_with_step_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_update && (step_r || |retire)));
  a_step_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> i_slot_valid && o_active);

endmodule
