// Event counters of the register unit. Each counter has a small pre-count in
// flops and its full count in a register-file row. Every cycle outside the
// sweep one counter is flushed: its row is read, its pre-count is taken and
// cleared, and the sum is written back in the next cycle. Flushes go round
// robin, except that a register read takes the slot for its own counter, so
// the sum it writes back is the exact count before the read's cycle.
module tio_counters
  import tio_pkg::*;
#(
  parameter int unsigned INDEX_W = $clog2(NUM_COUNTERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Reset sweep
  input logic                   i_init,
  input logic [INIT_ADDR_W-1:0] i_init_addr,

  // Counter events
  input logic   i_unmapped_inc,
  input logic   i_split_inc,
  input cores_t i_drop_inc,
  input cores_t i_conflation_inc,

  // Register read, answered in the next cycle
  input  logic                 i_read,
  input  logic   [INDEX_W-1:0] i_read_sel,
  output logic                 o_read_valid,
  output count_t               o_read_data
);

  // Flush spacing
  //
  // A read may come at most once every READ_GAP cycles, and each one holds
  // the round robin for a cycle. A round of the round robin therefore takes at
  // most ROUND_GAP cycles, the largest gap that NUM_COUNTERS turns plus the
  // reads inside it can fill. A read that merges with the flush in flight
  // moves that flush one cycle later, so FLUSH_GAP, the longest run of cycles
  // whose events one flush can carry, is one more.
  localparam int unsigned READ_GAP = 3;
  localparam int unsigned EVENT_GAP = 2;

  function automatic int unsigned round_gap();
    int unsigned gap;
    gap = NUM_COUNTERS;
    while (gap + 1 <= NUM_COUNTERS + (gap + READ_GAP - 1) / READ_GAP) begin
      gap++;
    end
    return gap;
  endfunction

  localparam int unsigned ROUND_GAP = round_gap();
  localparam int unsigned FLUSH_GAP = ROUND_GAP + 1;

  // Pre-count widths. Unmapped events and splits can come every cycle, drops
  // and conflations every EVENT_GAP cycles.
  localparam int unsigned FAST_PRE_W = $clog2(FLUSH_GAP + 1);
  localparam int unsigned SLOW_PRE_W = $clog2((FLUSH_GAP + EVENT_GAP - 1) / EVENT_GAP + 1);
  localparam int unsigned PRE_W = FAST_PRE_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PRE_W-1:0] pre_t;

  localparam index_t LAST_INDEX = index_t'(NUM_COUNTERS - 1);

  logic   [NUM_COUNTERS-1:0] events;
  pre_t   [NUM_COUNTERS-1:0] pre_count;

  logic                      flush;
  index_t                    flush_sel;
  logic                      merge;
  pre_t                      selected_pre;
  pre_t                      flush_pre;
  index_t                    next_r;

  logic                      f1_flush_r;
  logic                      f1_read_r;
  index_t                    f1_sel_r;
  pre_t                      f1_pre_r;
  count_t                    base;
  count_t                    sum;

  logic                      ram_wen;
  index_t                    ram_waddr;
  count_t                    ram_wdata;
  count_t                    ram_rdata;

  assign events[COUNTER_UNMAPPED] = i_unmapped_inc;
  assign events[COUNTER_SPLITS] = i_split_inc;
  assign events[COUNTER_DROPS+:NUM_CORES] = i_drop_inc;
  assign events[COUNTER_CONFLATIONS+:NUM_CORES] = i_conflation_inc;

  // Flush select
  //
  // A read of the counter whose flush is in flight cancels that flush's write
  // and takes its pre-count along, because the row read in this cycle would
  // otherwise miss the write landing at its end.
  assign flush = i_rst_n && !i_init;
  assign flush_sel = i_read ? i_read_sel : next_r;
  assign merge = i_read && f1_flush_r && (i_read_sel == f1_sel_r);
  assign flush_pre = selected_pre + (merge ? f1_pre_r : '0);

  always_comb begin
    selected_pre = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (flush_sel == index_t'(i)) begin
        selected_pre = pre_count[i];
      end
    end
  end

  // The read of the pointer's own counter stands for its turn, so the round
  // robin never selects the counter that the previous slot flushed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (flush && (!i_read || (i_read_sel == next_r))) begin
      next_r <= (next_r == LAST_INDEX) ? '0 : next_r + 1'b1;
    end
  end

  // Pre-counts
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_pre
    localparam int unsigned WIDTH = (i < COUNTER_DROPS) ? FAST_PRE_W : SLOW_PRE_W;

    logic [WIDTH-1:0] count_r;
    logic             clear;

    assign clear = flush && (flush_sel == index_t'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else begin
        count_r <= (clear ? '0 : count_r) + WIDTH'(events[i]);
      end
    end

    assign pre_count[i] = PRE_W'(count_r);

`ifndef SYNTHESIS
    a_pre_count_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(events[i] && !clear && (count_r == '1)));
`endif
  end

  // Flush stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_flush_r <= 1'b0;
      f1_read_r  <= 1'b0;
    end else begin
      f1_flush_r <= flush;
      f1_read_r  <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    f1_sel_r <= flush_sel;
    f1_pre_r <= flush_pre;
  end

  // A read in the sweep returns the pre-count alone, and the row is not read
  // until the sweep has cleared it.
  assign base = f1_flush_r ? ram_rdata : '0;
  assign sum = base + COUNT_W'(f1_pre_r);

  assign o_read_valid = f1_read_r;
  assign o_read_data = sum;

  // Counter memory
  always_comb begin
    ram_wen   = i_rst_n && f1_flush_r && !merge;
    ram_waddr = f1_sel_r;
    ram_wdata = sum;
    if (i_init) begin
      ram_wen   = i_init_addr < INIT_ADDR_W'(NUM_COUNTERS);
      ram_waddr = index_t'(i_init_addr);
      ram_wdata = '0;
    end
  end

  tio_ram_1r1w #(
    .DEPTH    (NUM_COUNTERS),
    .WIDTH    (COUNT_W),
    .USE_MACRO(1'b1)
  ) u_counts (
    .i_clk  (i_clk),
    .i_ren  (flush),
    .i_raddr(flush_sel),
    .o_rdata(ram_rdata),
    .i_wen  (ram_wen),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [  PRE_W:0] merge_sum;
  logic [COUNT_W:0] wide_sum;

  assign merge_sum = (PRE_W + 1)'(selected_pre) + (PRE_W + 1)'(f1_pre_r);
  assign wide_sum  = (COUNT_W + 1)'(base) + (COUNT_W + 1)'(f1_pre_r);

  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |=> !i_read [* (READ_GAP - 1)]);

  a_read_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> i_read_sel <= LAST_INDEX);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_event_rate
    a_drop_rate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_inc[c] |=> !i_drop_inc[c] [* (EVENT_GAP - 1)]);
    a_conflation_rate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_conflation_inc[c] |=> !i_conflation_inc[c] [* (EVENT_GAP - 1)]);
  end

  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> events == '0);

  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge |-> !merge_sum[PRE_W] && (merge_sum <= (PRE_W + 1)'(FLUSH_GAP)));

  a_round_robin_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && !i_read && f1_flush_r |-> next_r != f1_sel_r);

  a_no_read_of_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && ram_wen |-> flush_sel != ram_waddr);

  a_write_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !f1_flush_r);

  c_counter_read_at_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge);

  c_counter_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) f1_flush_r && wide_sum[COUNT_W]);
`endif

endmodule
