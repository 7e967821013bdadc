// Event counters of the builder's register unit. Each counter keeps a small
// pre-count in flops and its full count in a register-file row. Every cycle
// one counter is flushed: its row is read, its pre-count is taken and
// cleared, and the sum is written back in the next cycle. Flushes go round
// robin, except that a register read takes the slot of its own counter, so
// the sum it returns is the exact count before the read's cycle.
module tio_obb_counters
  import tio_obb_pkg::*;
#(
  parameter int unsigned INDEX_W = $clog2(NUM_COUNTERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Counter events
  input logic [NUM_COUNTERS-1:0] i_count,

  // Register read, answered in the next cycle
  input  logic                  i_read,
  input  logic [   INDEX_W-1:0] i_read_sel,
  output logic [APB_DATA_W-1:0] o_read_data
);

  // Flush spacing
  //
  // Reads come at most every READ_GAP cycles, and each one holds the round
  // robin for a cycle, so a round takes at most ROUND_GAP cycles. A read that
  // merges with the flush in flight carries that flush one cycle further,
  // hence FLUSH_GAP. Every counter may count once a cycle.
  localparam int unsigned READ_GAP = 2;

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
  localparam int unsigned PRE_W = $clog2(FLUSH_GAP + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PRE_W-1:0] pre_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  localparam index_t LAST_INDEX = index_t'(NUM_COUNTERS - 1);

  pre_t   [NUM_COUNTERS-1:0] pre_count_r;
  logic   [NUM_COUNTERS-1:0] written_r;

  logic                      flush;
  index_t                    flush_sel;
  logic                      merge;
  pre_t                      selected_pre;
  logic                      selected_written;
  pre_t                      flush_pre;
  index_t                    next_r;

  logic                      f1_flush_r;
  index_t                    f1_sel_r;
  pre_t                      f1_pre_r;
  logic                      f1_written_r;
  data_t                     sum;

  logic                      ram_wen;
  data_t                     ram_rdata;

  // Flush select
  //
  // A read of the counter whose flush is in flight cancels that flush's
  // write and takes its pre-count along, because the row read in this cycle
  // would miss the write landing at its end.
  assign flush = i_rst_n;
  assign flush_sel = i_read ? i_read_sel : next_r;
  assign merge = i_read && f1_flush_r && (i_read_sel == f1_sel_r);
  assign flush_pre = selected_pre + (merge ? f1_pre_r : '0);

  always_comb begin
    selected_pre = '0;
    selected_written = 1'b0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (flush_sel == index_t'(i)) begin
        selected_pre = pre_count_r[i];
        selected_written = written_r[i];
      end
    end
  end

  // A read of the pointer's own counter stands for its turn, so the round
  // robin never picks the counter flushed in the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (!i_read || (i_read_sel == next_r)) begin
      next_r <= (next_r == LAST_INDEX) ? '0 : next_r + index_t'(1);
    end
  end

  // Pre-counts
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_pre
    logic clear;

    assign clear = flush && (flush_sel == index_t'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pre_count_r[i] <= '0;
      end else begin
        pre_count_r[i] <= (clear ? '0 : pre_count_r[i]) + pre_t'(i_count[i]);
      end
    end
  end

  // Rows written since reset. An unwritten row reads as 0, so the counters
  // need no sweep after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (ram_wen) begin
      written_r[f1_sel_r] <= 1'b1;
    end
  end

  // Flush stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_flush_r <= 1'b0;
    end else begin
      f1_flush_r <= flush;
    end
  end

  always_ff @(posedge i_clk) begin
    f1_sel_r     <= flush_sel;
    f1_pre_r     <= flush_pre;
    f1_written_r <= selected_written;
  end

  assign sum = (f1_written_r ? ram_rdata : '0) + data_t'(f1_pre_r);
  assign o_read_data = sum;

  // Counter memory
  assign ram_wen = i_rst_n && f1_flush_r && !merge;

  tio_ram_1r1w #(
    .DEPTH    (NUM_COUNTERS),
    .WIDTH    (APB_DATA_W),
    .USE_MACRO(1'b1)
  ) u_counts (
    .i_clk  (i_clk),
    .i_ren  (flush),
    .i_raddr(flush_sel),
    .o_rdata(ram_rdata),
    .i_wen  (ram_wen),
    .i_waddr(f1_sel_r),
    .i_wdata(sum)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [PRE_W:0] merge_sum;

  assign merge_sum = (PRE_W + 1)'(selected_pre) + (PRE_W + 1)'(f1_pre_r);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_room
    a_pre_count_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_count[i] && !g_pre[i].clear && (pre_count_r[i] == '1)));
  end

  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |=> !i_read [* (READ_GAP - 1)]);

  a_read_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> i_read_sel <= LAST_INDEX);

  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge |-> !merge_sum[PRE_W] && (merge_sum <= (PRE_W + 1)'(FLUSH_GAP)));

  a_round_robin_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && !i_read && f1_flush_r |-> next_r != f1_sel_r);

  a_no_read_of_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && ram_wen |-> flush_sel != f1_sel_r);

  c_counter_read_at_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge);
`endif

endmodule
