// APB4 register unit and reset sweep.
// An access is decoded in its setup cycle, so the response of every register
// held in flops is ready in the first access cycle with no wait state. The
// counters and the kernel set weights are kept in small memories here and read
// in the setup cycle, so they answer one cycle later. SUB and RMAP reach
// memories in other units through request and acknowledge pairs, and the access
// waits for the acknowledge. After reset the unit walks o_init_addr over the
// 512 rows that the other units clear.
module tio_csr
  import tio_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [           3:0] i_pstrb,
  input  logic [           2:0] i_pprot,
  output logic                  o_pready,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pslverr,

  // Reset sweep
  output logic                   o_init,
  output logic [INIT_ADDR_W-1:0] o_init_addr,

  // Map calls and reverse map reads
  output logic      o_map_valid,
  output map_call_t o_map_call,
  input  logic      i_map_busy,
  output logic      o_rmap_req,
  output slot_t     o_rmap_slot,
  input  logic      i_rmap_ack,
  input  logic      i_rmap_valid,
  input  instr_t    i_rmap_instr,
  input  kset_t     i_rmap_kset,

  // Kernel sets
  output logic     o_kset_wr_valid,
  output kset_t    o_kset_wr_sel,
  output weights_t o_kset_wr_weights,

  // Per-core configuration and credits
  output mask_t      [NUM_CORES-1:0] o_interest,
  output jsel_t      [NUM_CORES-1:0] o_jsel,
  output threshold_t [NUM_CORES-1:0] o_threshold,
  output prio_t      [NUM_CORES-1:0] o_prio_nxt,
  output logic                       o_credit_valid,
  output core_t                      o_credit_core,
  output credit_t                    o_credit_n,
  input  credit_t    [NUM_CORES-1:0] i_credit,
  input  cores_t                     i_credit_overflow,

  // Subscriptions
  output logic   o_sub_req,
  output logic   o_sub_write,
  output slot_t  o_sub_slot,
  output cores_t o_sub_wdata,
  input  logic   i_sub_ack,
  input  cores_t i_sub_rdata,

  // Counter events
  input logic   i_unmapped_inc,
  input logic   i_split_inc,
  input cores_t i_drop_inc,
  input cores_t i_conflation_inc
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned WORD_LSB = $clog2(WORD_BYTES);
  localparam logic [WORD_BYTES-1:0] FULL_STROBE = '1;

  // Windows
  localparam int unsigned KSET_FIELDS = 3;
  localparam int unsigned KSET_FIELD_W = $clog2(KSET_STRIDE / WORD_BYTES);
  localparam int unsigned CORE_FIELDS = 6;
  localparam int unsigned CORE_FIELD_W = $clog2(CORE_STRIDE / WORD_BYTES);
  localparam int unsigned KSET_LSB = $clog2(KSET_STRIDE);
  localparam int unsigned CORE_LSB = $clog2(CORE_STRIDE);
  localparam addr_t KSET_END = addr_t'(32'(KSET_BASE) + NUM_KSETS * KSET_STRIDE);
  localparam addr_t CORE_END = addr_t'(32'(CORE_BASE) + NUM_CORES * CORE_STRIDE);
  localparam addr_t SUB_END = addr_t'(32'(SUB_BASE) + NUM_SLOTS * WORD_BYTES);
  localparam addr_t RMAP_END = addr_t'(32'(RMAP_BASE) + NUM_SLOTS * WORD_BYTES);

  // Core register fields, by word within a core's window
  localparam int unsigned FIELD_INTEREST = 32'(CORE_INTEREST) >> WORD_LSB;
  localparam int unsigned FIELD_CFG = 32'(CORE_CFG) >> WORD_LSB;
  localparam int unsigned FIELD_THRESHOLD = 32'(CORE_THRESHOLD) >> WORD_LSB;
  localparam int unsigned FIELD_CREDIT = 32'(CORE_CREDIT) >> WORD_LSB;
  localparam int unsigned FIELD_DROPS = 32'(CORE_DROPS) >> WORD_LSB;
  localparam int unsigned FIELD_CONFLATIONS = 32'(CORE_CONFLATIONS) >> WORD_LSB;

  // Register field positions
  localparam int unsigned STATUS_INIT_BIT = 0;
  localparam int unsigned STATUS_MAP_BUSY_BIT = 1;
  localparam int unsigned MAP_INSTR_LSB = 0;
  localparam int unsigned MAP_SLOT_LSB = 16;
  localparam int unsigned MAP_KSET_LSB = 28;
  localparam int unsigned MAP_MAP_BIT = 31;
  localparam int unsigned WEIGHT_LO_LSB = 0;
  localparam int unsigned WEIGHT_HI_LSB = 16;
  localparam int unsigned CFG_J_LSB = 0;
  localparam int unsigned CFG_PRIO_LSB = 4;
  localparam int unsigned RMAP_INSTR_LSB = 0;
  localparam int unsigned RMAP_KSET_LSB = 16;
  localparam int unsigned RMAP_VALID_BIT = 31;
  localparam jsel_t J_MAX = jsel_t'(NUM_OUTPUTS - 1);

  localparam int unsigned COUNTER_W = $clog2(NUM_COUNTERS);

  // Kernel set memory, two rows a set. The low row holds W0, W1 and W4, the
  // high row W2 and W3, so each register reads one row.
  localparam int unsigned KSET_ROWS = 2 * NUM_KSETS;
  localparam int unsigned KSET_ROW_W = 3 * WEIGHT_W;
  localparam int unsigned KSET_ROW_ADDR_W = $clog2(KSET_ROWS);
  localparam int unsigned KSET_HIGH_LSB = 2 * WEIGHT_W;

  typedef logic [KSET_FIELD_W-1:0] kset_field_t;
  typedef logic [CORE_FIELD_W-1:0] core_field_t;
  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [KSET_ROW_W-1:0] kset_row_t;
  typedef logic [KSET_ROW_ADDR_W-1:0] kset_row_addr_t;

  // Address decode
  // The same decode serves the read mux in the setup cycle and the write
  // enables in the completing cycle, as APB holds the address in between.
  logic        aligned;
  logic        sel_id;
  logic        sel_status;
  logic        sel_error;
  logic        sel_unmapped;
  logic        sel_splits;
  logic        sel_map_cmd;
  logic        sel_kw01;
  logic        sel_kw23;
  logic        sel_kw4;
  logic        sel_kcmd;
  logic        sel_kset;
  logic        sel_core;
  logic        sel_sub;
  logic        sel_rmap;
  kset_t       kset_index;
  kset_field_t kset_field;
  core_t       core_index;
  core_field_t core_field;
  slot_t       slot_index;
  logic        sel_counter;
  counter_t    counter_index;
  logic        defined;
  logic        writable;

  always_comb begin
    addr_t kset_offset;
    addr_t core_offset;
    addr_t sub_offset;
    addr_t rmap_offset;

    aligned = (i_paddr[WORD_LSB-1:0] == '0);
    sel_id = (i_paddr == REG_ID);
    sel_status = (i_paddr == REG_STATUS);
    sel_error = (i_paddr == REG_ERROR);
    sel_unmapped = (i_paddr == REG_UNMAPPED);
    sel_splits = (i_paddr == REG_SPLITS);
    sel_map_cmd = (i_paddr == REG_MAP_CMD);
    sel_kw01 = (i_paddr == REG_KW01);
    sel_kw23 = (i_paddr == REG_KW23);
    sel_kw4 = (i_paddr == REG_KW4);
    sel_kcmd = (i_paddr == REG_KCMD);

    kset_offset = i_paddr - KSET_BASE;
    kset_index = kset_t'(kset_offset >> KSET_LSB);
    kset_field = kset_field_t'(kset_offset >> WORD_LSB);
    sel_kset = (i_paddr >= KSET_BASE) && (i_paddr < KSET_END)
      && (kset_field < kset_field_t'(KSET_FIELDS));

    core_offset = i_paddr - CORE_BASE;
    core_index = core_t'(core_offset >> CORE_LSB);
    core_field = core_field_t'(core_offset >> WORD_LSB);
    sel_core = (i_paddr >= CORE_BASE) && (i_paddr < CORE_END)
      && (core_field < core_field_t'(CORE_FIELDS));

    sub_offset = i_paddr - SUB_BASE;
    rmap_offset = i_paddr - RMAP_BASE;
    sel_sub = (i_paddr >= SUB_BASE) && (i_paddr < SUB_END);
    sel_rmap = (i_paddr >= RMAP_BASE) && (i_paddr < RMAP_END);
    slot_index = sel_sub ? slot_t'(sub_offset >> WORD_LSB) : slot_t'(rmap_offset >> WORD_LSB);

    sel_counter = sel_unmapped || sel_splits || (sel_core
      && ((core_field == core_field_t'(FIELD_DROPS))
      || (core_field == core_field_t'(FIELD_CONFLATIONS))));
    if (sel_splits) begin
      counter_index = counter_t'(COUNTER_SPLITS);
    end else if (sel_core && (core_field == core_field_t'(FIELD_DROPS))) begin
      counter_index = counter_t'(COUNTER_DROPS) + counter_t'(core_index);
    end else if (sel_core) begin
      counter_index = counter_t'(COUNTER_CONFLATIONS) + counter_t'(core_index);
    end else begin
      counter_index = counter_t'(COUNTER_UNMAPPED);
    end

    defined = aligned && (sel_id || sel_status || sel_error || sel_unmapped || sel_splits
      || sel_map_cmd || sel_kw01 || sel_kw23 || sel_kw4 || sel_kcmd || sel_kset || sel_core
      || sel_sub || sel_rmap);
    writable = sel_error || sel_map_cmd || sel_kw01 || sel_kw23 || sel_kw4 || sel_kcmd
      || (sel_core && (core_field <= core_field_t'(FIELD_CREDIT))) || sel_sub;
  end

  // Register state
  logic                         init_r;
  logic       [INIT_ADDR_W-1:0] init_addr_r;
  logic                         map_sent_r;
  cores_t                       error_r;
  map_call_t                    map_cmd_r;
  weights_t                     staged_weights_r;
  kset_t                        kcmd_r;
  logic       [  NUM_KSETS-1:0] kset_written_r;
  mask_t      [  NUM_CORES-1:0] interest_r;
  jsel_t      [  NUM_CORES-1:0] jsel_r;
  prio_t      [  NUM_CORES-1:0] prio_r;
  prio_t      [  NUM_CORES-1:0] prio_nxt;
  threshold_t [  NUM_CORES-1:0] threshold_r;

  logic                         map_busy;

  // A call counts as busy in the cycle after it too, because the ingress may
  // show its own busy flag one cycle late.
  assign map_busy = i_map_busy || map_sent_r || init_r;

  // Read mux
  data_t read_data;

  // Counters and kernel sets read zero here, their data comes a cycle later.
  always_comb begin
    data_t core_word;

    core_word = '0;
    unique case (core_field)
      core_field_t'(FIELD_INTEREST): begin
        core_word = interest_r[core_index];
      end
      core_field_t'(FIELD_CFG): begin
        core_word[CFG_J_LSB+:J_W] = jsel_r[core_index];
        core_word[CFG_PRIO_LSB+:PRIO_W] = prio_r[core_index];
      end
      core_field_t'(FIELD_THRESHOLD): begin
        core_word = threshold_r[core_index];
      end
      core_field_t'(FIELD_CREDIT): begin
        core_word[CREDIT_W-1:0] = i_credit[core_index];
      end
      default: begin
        core_word = '0;
      end
    endcase

    read_data = '0;
    if (sel_id) begin
      read_data = ID_VALUE;
    end
    if (sel_status) begin
      read_data[STATUS_INIT_BIT] = init_r;
      read_data[STATUS_MAP_BUSY_BIT] = map_busy;
    end
    if (sel_error) begin
      read_data[NUM_CORES-1:0] = error_r;
    end
    if (sel_map_cmd) begin
      read_data[MAP_INSTR_LSB+:INSTR_W] = map_cmd_r.instr;
      read_data[MAP_SLOT_LSB+:SLOT_W] = map_cmd_r.slot;
      read_data[MAP_KSET_LSB+:KSET_W] = map_cmd_r.kset;
      read_data[MAP_MAP_BIT] = map_cmd_r.map;
    end
    if (sel_kw01) begin
      read_data[WEIGHT_LO_LSB+:WEIGHT_W] = staged_weights_r[0];
      read_data[WEIGHT_HI_LSB+:WEIGHT_W] = staged_weights_r[1];
    end
    if (sel_kw23) begin
      read_data[WEIGHT_LO_LSB+:WEIGHT_W] = staged_weights_r[2];
      read_data[WEIGHT_HI_LSB+:WEIGHT_W] = staged_weights_r[3];
    end
    if (sel_kw4) begin
      read_data[WEIGHT_LO_LSB+:WEIGHT_W] = staged_weights_r[4];
    end
    if (sel_kcmd) begin
      read_data[KSET_W-1:0] = kcmd_r;
    end
    if (sel_core) begin
      read_data = core_word;
    end
  end

  // Access checks
  logic write_error;
  logic access_error;
  logic memory_access;
  logic late_read;

  assign write_error = !writable || (i_pstrb != FULL_STROBE)
    || (sel_core && (core_field == core_field_t'(FIELD_CFG))
        && (i_pwdata[CFG_J_LSB+:J_W] > J_MAX))
    || (sel_map_cmd && map_busy);
  assign access_error = !defined || (i_pwrite && write_error);
  assign memory_access = (sel_sub || sel_rmap) && !access_error;
  assign late_read = (sel_counter || sel_kset) && !i_pwrite && !access_error;

  // Transfer control
  // A transfer is decoded in the first cycle that PSEL is seen without one in
  // progress. That is the setup cycle, unless setup fell inside reset.
  logic active_r;
  logic pready_r;
  logic pslverr_r;
  data_t prdata_r;
  logic mem_pending_r;
  logic late_read_r;
  logic write_ok_r;
  logic credit_valid_r;
  core_t credit_core_r;
  credit_t credit_n_r;

  logic decode;
  logic done;
  logic write_fire;
  logic sub_done;
  logic rmap_done;
  data_t late_data;

  assign decode = i_psel && !active_r;
  assign done = i_psel && i_penable && pready_r;
  assign write_fire = done && write_ok_r;
  assign o_sub_req = mem_pending_r && sel_sub && !init_r && i_rst_n;
  assign o_rmap_req = mem_pending_r && !sel_sub && !init_r && i_rst_n;
  assign sub_done = o_sub_req && i_sub_ack;
  assign rmap_done = o_rmap_req && i_rmap_ack;

  // Counters
  logic   counter_read;
  logic   counter_valid;
  count_t counter_data;

  assign counter_read = decode && sel_counter && late_read && i_rst_n;

  tio_counters #(
    .INDEX_W(COUNTER_W)
  ) u_counters (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_init          (o_init),
    .i_init_addr     (o_init_addr),
    .i_unmapped_inc  (i_unmapped_inc),
    .i_split_inc     (i_split_inc),
    .i_drop_inc      (i_drop_inc),
    .i_conflation_inc(i_conflation_inc),
    .i_read          (counter_read),
    .i_read_sel      (counter_index),
    .o_read_valid    (counter_valid),
    .o_read_data     (counter_data)
  );

  // Kernel set memory
  //
  // A KCMD write puts the low row in its decode cycle and the high row in its
  // completing cycle, from the staged weights, which no other write can change
  // in between. The next transfer starts after both, so a KSET read in its
  // setup cycle never meets a write. A set that was never loaded reads zero.
  logic           kset_wen;
  kset_row_addr_t kset_waddr;
  kset_row_t      kset_wdata;
  logic           kset_ren;
  kset_row_addr_t kset_raddr;
  kset_row_t      kset_rdata;
  data_t          kset_word;

  assign kset_wen = i_rst_n
    && ((decode && sel_kcmd && i_pwrite && !access_error) || o_kset_wr_valid);
  assign kset_waddr = {o_kset_wr_sel, o_kset_wr_valid};

  always_comb begin
    kset_wdata = '0;
    if (o_kset_wr_valid) begin
      kset_wdata[0+:WEIGHT_W] = staged_weights_r[2];
      kset_wdata[WEIGHT_W+:WEIGHT_W] = staged_weights_r[3];
    end else begin
      kset_wdata[0+:WEIGHT_W] = staged_weights_r[0];
      kset_wdata[WEIGHT_W+:WEIGHT_W] = staged_weights_r[1];
      kset_wdata[KSET_HIGH_LSB+:WEIGHT_W] = staged_weights_r[4];
    end
  end

  assign kset_ren   = decode && sel_kset && late_read && i_rst_n;
  assign kset_raddr = {kset_index, kset_field == kset_field_t'(1)};

  tio_ram_1r1w #(
    .DEPTH    (KSET_ROWS),
    .WIDTH    (KSET_ROW_W),
    .USE_MACRO(1'b1)
  ) u_ksets (
    .i_clk  (i_clk),
    .i_ren  (kset_ren),
    .i_raddr(kset_raddr),
    .o_rdata(kset_rdata),
    .i_wen  (kset_wen),
    .i_waddr(kset_waddr),
    .i_wdata(kset_wdata)
  );

  // APB holds the address, so the decode still names the register a cycle on.
  always_comb begin
    kset_word = '0;
    if (kset_field == kset_field_t'(2)) begin
      kset_word[WEIGHT_LO_LSB+:WEIGHT_W] = kset_rdata[KSET_HIGH_LSB+:WEIGHT_W];
    end else begin
      kset_word[WEIGHT_LO_LSB+:WEIGHT_W] = kset_rdata[0+:WEIGHT_W];
      kset_word[WEIGHT_HI_LSB+:WEIGHT_W] = kset_rdata[WEIGHT_W+:WEIGHT_W];
    end
    if (!kset_written_r[kset_index]) begin
      kset_word = '0;
    end
  end

  assign late_data = sel_kset ? kset_word : counter_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r <= '0;
      mem_pending_r <= 1'b0;
      late_read_r <= 1'b0;
      write_ok_r <= 1'b0;
    end else begin
      if (decode) begin
        active_r <= 1'b1;
        pready_r <= !memory_access && !late_read;
        pslverr_r <= access_error;
        prdata_r <= (access_error || i_pwrite) ? '0 : read_data;
        mem_pending_r <= memory_access;
        late_read_r <= late_read;
        write_ok_r <= i_pwrite && !access_error && !memory_access;
      end else if (late_read_r) begin
        late_read_r <= 1'b0;
        pready_r <= 1'b1;
        prdata_r <= late_data;
      end else if (sub_done || rmap_done) begin
        mem_pending_r <= 1'b0;
        pready_r <= 1'b1;
        prdata_r <= '0;
        if (sub_done && !i_pwrite) begin
          prdata_r[NUM_CORES-1:0] <= i_sub_rdata;
        end
        if (rmap_done) begin
          prdata_r[RMAP_INSTR_LSB+:INSTR_W] <= i_rmap_instr;
          prdata_r[RMAP_KSET_LSB+:KSET_W] <= i_rmap_kset;
          prdata_r[RMAP_VALID_BIT] <= i_rmap_valid;
        end
      end else if (done || (!i_psel && !mem_pending_r)) begin
        active_r   <= 1'b0;
        pready_r   <= 1'b0;
        pslverr_r  <= 1'b0;
        write_ok_r <= 1'b0;
      end
    end
  end

  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && o_pready;
  assign o_prdata = prdata_r;

  // APB holds the address and data until the access completes, so the
  // requests take them straight from the bus.
  assign o_sub_write = i_pwrite;
  assign o_sub_slot = slot_index;
  assign o_sub_wdata = i_pwdata[NUM_CORES-1:0];
  assign o_rmap_slot = slot_index;

  // Command pulses, in the completing cycle
  // Map calls and credits leave in the cycle the write completes, so a read
  // that follows at once sees MAP_BUSY set and the new credit count.
  //
  // The credit is decoded in the setup cycle and leaves from registers,
  // because the egress turns it into an overflow flag that comes back to the
  // error register in the same cycle. A credit write has no wait state, so
  // it always completes in the cycle after its decode.
  core_field_t write_field;

  assign write_field = write_fire && sel_core ? core_field : core_field_t'(CORE_FIELDS);
  assign o_map_valid = write_fire && sel_map_cmd;
  assign o_map_call.map = i_pwdata[MAP_MAP_BIT];
  assign o_map_call.instr = i_pwdata[MAP_INSTR_LSB+:INSTR_W];
  assign o_map_call.slot = i_pwdata[MAP_SLOT_LSB+:SLOT_W];
  assign o_map_call.kset = i_pwdata[MAP_KSET_LSB+:KSET_W];
  assign o_kset_wr_valid = write_fire && sel_kcmd;
  assign o_kset_wr_sel = i_pwdata[KSET_W-1:0];
  assign o_kset_wr_weights = staged_weights_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_valid_r <= 1'b0;
    end else begin
      credit_valid_r <= decode && i_pwrite && !access_error && sel_core
          && (core_field == core_field_t'(FIELD_CREDIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode) begin
      credit_core_r <= core_index;
      credit_n_r    <= i_pwdata[CREDIT_W-1:0];
    end
  end

  assign o_credit_valid = credit_valid_r;
  assign o_credit_core = credit_core_r;
  assign o_credit_n = credit_n_r;

  // Priorities of the next cycle
  //
  // A CFG write is decoded in its setup cycle as well, and completes in the
  // cycle after, because it has no wait state. The egress registers its
  // effective levels from the priorities that hold in the next cycle, which
  // then come from flops alone.
  logic  prio_write_r;
  core_t prio_core_r;
  prio_t prio_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_write_r <= 1'b0;
    end else begin
      prio_write_r <= decode && i_pwrite && !access_error && sel_core
          && (core_field == core_field_t'(FIELD_CFG));
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode) begin
      prio_core_r  <= core_index;
      prio_value_r <= i_pwdata[CFG_PRIO_LSB+:PRIO_W];
    end
  end

  always_comb begin
    prio_nxt = prio_r;
    if (prio_write_r) begin
      prio_nxt[prio_core_r] = prio_value_r;
    end
  end

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_sent_r <= 1'b0;
      error_r <= '0;
      map_cmd_r <= '0;
      staged_weights_r <= '0;
      kcmd_r <= '0;
      kset_written_r <= '0;
      interest_r <= '0;
      jsel_r <= '0;
      prio_r <= '0;
      threshold_r <= '0;
    end else begin
      map_sent_r <= o_map_valid;

      // A new overflow wins over a clear in the same cycle, so none is lost.
      if (write_fire && sel_error) begin
        error_r <= (error_r & ~i_pwdata[NUM_CORES-1:0]) | i_credit_overflow;
      end else begin
        error_r <= error_r | i_credit_overflow;
      end

      if (o_map_valid) begin
        map_cmd_r <= o_map_call;
      end

      if (write_fire && sel_kw01) begin
        staged_weights_r[0] <= i_pwdata[WEIGHT_LO_LSB+:WEIGHT_W];
        staged_weights_r[1] <= i_pwdata[WEIGHT_HI_LSB+:WEIGHT_W];
      end
      if (write_fire && sel_kw23) begin
        staged_weights_r[2] <= i_pwdata[WEIGHT_LO_LSB+:WEIGHT_W];
        staged_weights_r[3] <= i_pwdata[WEIGHT_HI_LSB+:WEIGHT_W];
      end
      if (write_fire && sel_kw4) begin
        staged_weights_r[4] <= i_pwdata[WEIGHT_LO_LSB+:WEIGHT_W];
      end
      if (o_kset_wr_valid) begin
        kcmd_r <= o_kset_wr_sel;
        kset_written_r[o_kset_wr_sel] <= 1'b1;
      end

      if (write_field == core_field_t'(FIELD_INTEREST)) begin
        interest_r[core_index] <= i_pwdata;
      end
      if (write_field == core_field_t'(FIELD_CFG)) begin
        jsel_r[core_index] <= i_pwdata[CFG_J_LSB+:J_W];
      end
      prio_r <= prio_nxt;
      if (write_field == core_field_t'(FIELD_THRESHOLD)) begin
        threshold_r[core_index] <= i_pwdata;
      end
    end
  end

  assign o_interest = interest_r;
  assign o_jsel = jsel_r;
  assign o_prio_nxt = prio_nxt;
  assign o_threshold = threshold_r;

  // Reset sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_ADDR_W'(INIT_ROWS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init = init_r && i_rst_n;
  assign o_init_addr = init_addr_r;

  // PPROT carries no meaning for this block.
  logic unused_pprot;

  assign unused_pprot = ^i_pprot;

  // Assertions
`ifndef SYNTHESIS
  a_apb_enable_in_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  a_apb_held_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
    i_paddr
  ) && $stable(
    i_pwrite
  ) && $stable(
    i_pwdata
  ) && $stable(
    i_pstrb
  ));

  a_apb_access_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && o_pready |=> !i_penable);

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_sub_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sub_req && !i_sub_ack |=> o_sub_req && $stable(
    o_sub_write
  ) && $stable(
    o_sub_slot
  ) && $stable(
    o_sub_wdata
  ));

  a_sub_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sub_ack |-> o_sub_req);

  a_rmap_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rmap_req && !i_rmap_ack |=> o_rmap_req && $stable(
    o_rmap_slot
  ));

  a_rmap_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmap_ack |-> o_rmap_req);

  a_memory_waits_for_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init |-> !o_sub_req && !o_rmap_req);

  a_sweep_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init && (o_init_addr != '1) |=> o_init && (o_init_addr == $past(
    o_init_addr
  ) + 1'b1));

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_jsel_check
    a_jsel_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_jsel[c] <= J_MAX);
  end

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {o_map_valid, o_kset_wr_valid, o_credit_valid}
  ));

  a_credit_on_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_credit_valid |-> (write_field == core_field_t'(FIELD_CREDIT)));

  a_credit_write_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_field == core_field_t'(FIELD_CREDIT)) |-> o_credit_valid);

  a_prio_on_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prio_write_r |-> (write_field == core_field_t'(FIELD_CFG)) && (core_index == prio_core_r));

  a_prio_write_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_field == core_field_t'(FIELD_CFG)) |-> prio_write_r);

  a_counter_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_read_r && sel_counter |-> counter_valid);

  a_counter_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counter_valid |-> late_read_r);

  a_kset_read_apart_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(kset_ren && kset_wen));

  a_kset_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kset_wen && !o_kset_wr_valid |=> o_kset_wr_valid);

  a_map_call_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_map_valid |-> !map_busy);
`endif

endmodule
