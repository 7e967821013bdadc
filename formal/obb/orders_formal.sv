// Proof harness of the order table at 256 instruments and 256 buckets a bank
module obb_orders_formal
  import tio_obb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 256,
  parameter int unsigned BUCKETS     = 256
) (
  input  logic            clk,
  input  slot_t           f_slot,
  input  instr_t          f_clear_instr,
  input  order_id_t       f_id,
  output logic            o_active,
  output logic      [4:0] o_checks,
  output logic            o_assumes
);

  localparam int unsigned INIT_DEPTH = (INSTRUMENTS > BUCKETS) ? INSTRUMENTS : BUCKETS;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_DEPTH);
  // Slots use four instruments, which share the first epoch word
  localparam int unsigned USED_INSTRUMENTS = 4;
  localparam int unsigned EPOCH_WORDS = 1;

  // Reset, a sweep of the used epoch word and of the two followed buckets, a
  // pause, then one slot every second cycle. Other buckets read as free
  // values, so they need no sweep.
  localparam int unsigned SWEEP_CYCLES = EPOCH_WORDS + NUM_BANKS;
  localparam int unsigned RUN_CYCLE = SWEEP_CYCLES + 3;

  logic [            5:0] cycle_r = '0;
  logic                   phase_r = 1'b0;
  logic                   rst_n;
  logic                   init_valid;
  logic                   run;
  logic [INIT_ADDR_W-1:0] init_addr;

  assign rst_n = cycle_r != '0;
  assign init_valid = rst_n && 32'(cycle_r) <= SWEEP_CYCLES;
  assign run = 32'(cycle_r) >= RUN_CYCLE;

  always_ff @(posedge clk) begin
    if (32'(cycle_r) < RUN_CYCLE) begin
      cycle_r <= cycle_r + 1'b1;
    end
    phase_r <= run && !phase_r;
  end

  always_comb begin
    init_addr = INIT_ADDR_W'(cycle_r - 1'b1);
    if (32'(cycle_r) == EPOCH_WORDS + 1) begin
      init_addr = INIT_ADDR_W'(dut.u_orders_props.watch_bucket[0]);
    end else if (32'(cycle_r) == EPOCH_WORDS + 2) begin
      init_addr = INIT_ADDR_W'(dut.u_orders_props.watch_bucket[1]);
    end
  end

  // Design
  logic                                 slot_valid;
  logic                                 clear_ok;
  logic                                 sweep_req;
  logic                                 op_valid;
  op_t                                  op;
  logic                                 order_done;
  order_info_t                          order_info;
  logic        [NUM_ORDER_COUNTERS-1:0] count;

  assign slot_valid = run && !phase_r;

  tio_obb_orders #(
    .INSTRUMENTS(INSTRUMENTS),
    .BUCKETS    (BUCKETS),
    .INIT_DEPTH (INIT_DEPTH)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_slot_valid (slot_valid),
    .i_slot       (f_slot),
    .i_init_valid (init_valid),
    .i_init_addr  (init_addr),
    .i_flush      (1'b0),
    .i_clear_instr(f_clear_instr),
    .o_clear_ok   (clear_ok),
    .o_sweep_req  (sweep_req),
    .o_op_valid   (op_valid),
    .o_op         (op),
    .o_order_done (order_done),
    .o_order_info (order_info),
    .o_count      (count)
  );

  // The followed id is a free value that keeps its first value, and the
  // memories keep the words of its two buckets. Slots carry a simple
  // one-to-one mix of their id in place of the Feistel rounds, so that the
  // solver need not work those out. The table only compares mixes, so any
  // mix that is one to one in each bank behaves the same.
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);
  localparam int unsigned FOLD_PIECES = (ORDER_ID_W + BUCKET_BITS - 1) / BUCKET_BITS;
  localparam order_id_t MIX_KEY = 64'h5A3C_96E1_0F87_2D4B;

  typedef logic [BUCKET_BITS-1:0] bucket_index_t;

  function automatic order_mix_t simple_mix(input order_id_t id);
    order_mix_t mixed;
    mixed[0] = id;
    mixed[1] = {id[31:0], id[63:32]} ^ MIX_KEY;
    return mixed;
  endfunction

  function automatic bucket_index_t fold(input order_id_t value);
    logic [FOLD_PIECES*BUCKET_BITS-1:0] padded;
    bucket_index_t folded;
    padded = (FOLD_PIECES * BUCKET_BITS)'(value);
    folded = '0;
    for (int piece = 0; piece < FOLD_PIECES; piece++) begin
      folded ^= padded[piece*BUCKET_BITS+:BUCKET_BITS];
    end
    return folded;
  endfunction

  order_id_t     fixed_id_r;
  order_mix_t    fixed_mix;
  bucket_index_t fixed_bucket  [NUM_BANKS];
  logic          fixed_id_kept;
  logic          mix_legal;

  assign dut.u_orders_props.fixed_id = f_id;
  assign fixed_mix = simple_mix(f_id);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_fixed
    assign fixed_bucket[bank] = fold(fixed_mix[bank]);
    assign dut.u_orders_props.fixed_bucket[bank] = fixed_bucket[bank];
    assign dut.u_orders_props.fixed_tag[bank] = fixed_mix[bank][ORDER_ID_W-1:BUCKET_BITS];
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_track
    assign dut.g_bank[bank].u_bank.u_valid.tracked_index = fixed_bucket[bank];
    assign dut.g_bank[bank].u_bank.u_keys.tracked_index  = fixed_bucket[bank];
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      assign dut.g_bank[bank].u_bank.g_way[way].u_payload.tracked_index = fixed_bucket[bank];
    end
  end

  always_ff @(posedge clk) begin
    fixed_id_r <= f_id;
  end

  assign fixed_id_kept = !rst_n || f_id == fixed_id_r;
  assign mix_legal = f_slot.order_mix == simple_mix(f_slot.order_id);

  // Slots as the ingress makes them. A MODIFY slot is followed by its MOVE
  // slot with the same fields, a CLEAR only starts while the table allows
  // it, and instruments, prices, quantities and SEQ are kept small.
  slot_t prev_slot_r;
  logic  prev_modify_r = 1'b0;
  logic  slot_legal;

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      prev_slot_r   <= f_slot;
      prev_modify_r <= f_slot.kind == SLOT_MODIFY;
    end
  end

  always_comb begin
    slot_legal = f_slot.kind <= SLOT_CLOSE && 32'(f_slot.instr) < USED_INSTRUMENTS
        && f_slot.seq == '0 && f_slot.price < price_t'(4) && f_slot.qty < qty_t'(4);
    if (f_slot.kind inside {SLOT_ADD, SLOT_MODIFY, SLOT_MOVE, SLOT_REDUCE} && f_slot.qty == '0) begin
      slot_legal = 1'b0;
    end
    if (f_slot.kind == SLOT_CLEAR && !(clear_ok && f_clear_instr == f_slot.instr)) begin
      slot_legal = 1'b0;
    end
    if (prev_modify_r != (f_slot.kind == SLOT_MOVE)) begin
      slot_legal = 1'b0;
    end
    if (prev_modify_r && (f_slot.order_id != prev_slot_r.order_id
        || f_slot.instr != prev_slot_r.instr || f_slot.price != prev_slot_r.price
        || f_slot.qty != prev_slot_r.qty || f_slot.side != prev_slot_r.side)) begin
      slot_legal = 1'b0;
    end
    if (f_slot.kind == SLOT_MODIFY && f_slot.op_last) begin
      slot_legal = 1'b0;
    end
  end

  // A bucket that the proof does not follow reads as anything, but never
  // with a live way of the reading slot's own id. Otherwise an id could be
  // found in both banks at once, which the order table never allows and the
  // followed buckets prove.
  logic [NUM_BANKS-1:0] other_read_r;
  logic                 other_reads_legal;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_other
    always_ff @(posedge clk) begin
      other_read_r[bank] <= slot_valid && dut.g_bank[bank].u_bank.i_read
          && dut.g_bank[bank].u_bank.i_read_bucket != fixed_bucket[bank];
    end
  end

  assign other_reads_legal = !(other_read_r[0] && dut.read_match_any[0] != '0)
      && !(other_read_r[1] && dut.read_match_any[1] != '0);

  // The followed buckets must be the ones that the table reads for the id,
  // or the properties would look at the wrong words
  logic followed_buckets;

  assign followed_buckets = !(slot_valid && f_slot.order_id == f_id)
      || (dut.slot_bucket[0] == fixed_bucket[0] && dut.slot_bucket[1] == fixed_bucket[1]);

  assign o_active = dut.u_orders_props.active;
  assign o_checks = {
    followed_buckets,
    dut.u_orders_props.ok_clear_no_revive,
    dut.u_orders_props.ok_one_live_way,
    dut.u_orders_props.ok_dead_no_match,
    dut.u_orders_props.ok_live_found
  };
  assign o_assumes = fixed_id_kept && mix_legal && other_reads_legal && (!slot_valid || slot_legal);

endmodule
