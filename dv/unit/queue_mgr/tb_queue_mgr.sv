// Unit testbench of the queue manager against a model of the per-core record rules
module tb_queue_mgr;
  timeunit 1ps; timeprecision 1ps;

  import tio_pkg::*;

  localparam time CLK_HALF_PERIOD = 1280ps;
  localparam int unsigned HIST = 16;
  localparam int unsigned POOL = 48;
  localparam int unsigned DEFAULT_CYCLES = 30000;
  localparam int unsigned MIN_CHECKED = 3000;
  localparam int unsigned MAX_ERRORS = 100;
  localparam int unsigned STAGE_BOUND = 200;
  localparam int unsigned SUB_BOUND = 3;
  localparam int unsigned MARK_CREDITS = 2;
  localparam int unsigned HOLD_JOBS = 40;
  localparam int unsigned HEAD_JOBS = 300;
  localparam int unsigned FIRST_INSTR = 100;
  localparam int DISCARD_SLOT = 8;

  // Grant modes of the stand-in arbiter
  localparam int unsigned MODE_FAST = 0;
  localparam int unsigned MODE_SLOW = 1;
  localparam int unsigned MODE_HELD = 2;

  typedef enum int {
    LOC_NONE,
    LOC_QUEUED,
    LOC_STAGED
  } loc_e;

  // Record state of one core and slot. Hidden is set when levels were folded
  // in while the core was not subscribed.
  typedef struct {
    logic [31:0] mask;
    bit          resync;
    bit          conflated;
    loc_e        loc;
    bit          hidden;
  } state_t;

  // A queue place, live or left behind by a marker
  typedef struct {
    int slot;
    bit live;
  } place_t;

  typedef struct {
    bit     valid;
    int     slot;
    instr_t instr;
    seq_t   seq;
    mask_t  mask;
    diffs_t d;
    cores_t hit;
    cores_t sub;
  } job_rec_t;

  typedef struct {
    bit     write;
    int     slot;
    cores_t data;
  } sub_op_t;

  // DUT ports
  logic                              clk;
  logic                              rst_n;
  logic                              init;
  logic            [INIT_ADDR_W-1:0] init_addr;
  logic                              job_valid;
  job_t                              job;
  cores_t                            hit;
  logic                              mark_valid;
  marker_t                           mark;
  jsel_t           [  NUM_CORES-1:0] jsel;
  logic                              sub_req;
  logic                              sub_write;
  slot_t                             sub_slot;
  cores_t                            sub_wdata;
  logic                              sub_ack;
  cores_t                            sub_rdata;
  cores_t                            staged;
  logic                              grant_valid;
  core_t                             grant_core;
  logic                              rec_valid;
  record_t                           rec;
  cores_t                            drop_inc;
  cores_t                            conflation_inc;
  logic                              mark_free;
  logic                              mark_gap;
  count_t          [  NUM_CORES-1:0] drop_count;
  count_t          [  NUM_CORES-1:0] conflation_count;

  // Cycle history, indexed by cycle modulo HIST
  int                                cyc;
  job_rec_t                          job_at                [     HIST];
  bit                                mark_at_valid         [     HIST];
  marker_t                           mark_at               [     HIST];
  bit                                grant_at_valid        [     HIST];
  int                                grant_at_core         [     HIST];
  jsel_t                             grant_at_jsel         [     HIST];
  cores_t                            staged_at             [     HIST];
  bit                                rec_at_valid          [     HIST];
  record_t                           rec_at                [     HIST];

  // Model
  state_t                            st                    [NUM_CORES] [NUM_SLOTS];
  place_t                            places                [NUM_CORES] [        $];
  int                                staged_slot_m         [NUM_CORES];
  bit                                expect_direct         [NUM_CORES];
  int                                waiting               [NUM_CORES];
  instr_t                            slot_instr_m          [NUM_SLOTS];
  seq_t                              slot_seq_m            [NUM_SLOTS];
  diffs_t                            slot_d_m              [NUM_SLOTS];
  longint unsigned                   drops_m               [NUM_CORES];
  longint unsigned                   conflations_m         [NUM_CORES];
  mask_t                             changed               [NUM_CORES] [NUM_SLOTS];
  seq_t                              last_seq              [NUM_CORES] [int];
  bit                                model_on;
  int                                model_start;

  // Stimulus state
  instr_t                            slot_instr            [NUM_SLOTS];
  bit                                slot_mapped           [NUM_SLOTS];
  cores_t                            tb_sub                [NUM_SLOTS];
  int unsigned                       grant_mode            [NUM_CORES];
  bit                                auto_grant;
  seq_t                              next_seq;
  instr_t                            next_instr;
  int                                last_job_cyc;
  int                                last_mark_cyc;
  int unsigned                       mark_sent;
  int unsigned                       mark_freed;
  int                                last_free_cyc;
  int                                gap_at                [        $];
  sub_op_t                           sub_queue             [        $];
  sub_op_t                           sub_active;
  bit                                sub_busy;
  int                                sub_start;
  int unsigned                       seed;
  int unsigned                       sub_done;
  int unsigned                       random_cycles;

  // Results
  int unsigned                       errors;
  int unsigned                       checked;
  int unsigned                       cov_grant_job_same;
  int unsigned                       cov_conflate_staged;
  int unsigned                       cov_drop;
  int unsigned                       cov_mark_job_same;
  int unsigned                       cov_dead_place_drop;
  int unsigned                       cov_dead_pop;
  int unsigned                       cov_hidden_delivered;
  int unsigned                       cov_sub_under_drops;
  int unsigned                       cov_mark_override;
  int unsigned                       cov_latency           [        2];
  int unsigned                       cov_reset_full;
  int unsigned                       cov_sub_in_sweep;
  int unsigned                       cov_drop_bypass;
  int unsigned                       cov_mark_back_to_back;
  int unsigned                       cov_mark_behind_drops;
  int unsigned                       cov_reset_all_full;
  int unsigned                       cov_job_stage;
  int unsigned                       cov_mark_gap;
  int unsigned                       cov_head_stream;
  int unsigned                       cov_stage_discard;
  int unsigned                       cov_stage_discard_spec;

  tio_queue_mgr dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_init          (init),
    .i_init_addr     (init_addr),
    .i_job_valid     (job_valid),
    .i_job           (job),
    .i_hit           (hit),
    .i_mark_valid    (mark_valid),
    .i_mark          (mark),
    .i_jsel          (jsel),
    .i_sub_req       (sub_req),
    .i_sub_write     (sub_write),
    .i_sub_slot      (sub_slot),
    .i_sub_wdata     (sub_wdata),
    .o_sub_ack       (sub_ack),
    .o_sub_rdata     (sub_rdata),
    .o_staged        (staged),
    .i_grant_valid   (grant_valid),
    .i_grant_core    (grant_core),
    .o_rec_valid     (rec_valid),
    .o_rec           (rec),
    .o_mark_free     (mark_free),
    .o_mark_gap      (mark_gap),
    .o_drop_inc      (drop_inc),
    .o_conflation_inc(conflation_inc)
  );

  // Counters of the register unit, rebuilt from the events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count       <= '0;
      conflation_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        drop_count[c]       <= drop_count[c] + count_t'(drop_inc[c]);
        conflation_count[c] <= conflation_count[c] + count_t'(conflation_inc[c]);
      end
    end
  end

  // Marker credits come back with o_mark_free
  always @(posedge clk) begin
    if (rst_n && mark_free) begin
      mark_freed++;
      last_free_cyc = cyc;
      if (mark_freed > mark_sent) begin
        error("marker bank entry freed without a marker");
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #CLK_HALF_PERIOD clk = ~clk;
  end

  // Internal events that only the design can show
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_lane[c].u_lane.head_drop_r && !dut.g_lane[c].u_lane.drop_live) begin
          cov_dead_pop++;
        end
        if (dut.g_lane[c].u_lane.head_pop_r && !dut.g_lane[c].u_lane.stage_load) begin
          cov_dead_pop++;
        end
        if (dut.g_lane[c].u_lane.i_dec_valid && dut.g_lane[c].u_lane.job_mark_hit) begin
          cov_mark_override++;
        end
        if (dut.g_lane[c].u_lane.job_stage) begin
          cov_job_stage++;
        end
        if (dut.g_lane[c].u_lane.drop_write && dut.g_lane[c].u_lane.i_job_read
            && dut.g_lane[c].u_lane.i_job_read_slot == dut.g_lane[c].u_lane.pop_slot_r) begin
          cov_drop_bypass++;
        end
      end
    end
  end

  // A broken design can report in every cycle for a long time, so the test
  // stops after MAX_ERRORS reports
  function automatic void error(input string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cyc, text);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "TEST FAILED, stopped after %0d errors", errors);
    end
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < unsigned'(percent);
  endfunction

  function automatic diff_t pick_d(input diffs_t d, input jsel_t j);
    return (int'(j) < NUM_OUTPUTS) ? d[j] : d[0];
  endfunction

  // Model
  function automatic void model_reset();
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        st[c][s] = '{mask: '0, resync: 0, conflated: 0, loc: LOC_NONE, hidden: 0};
        changed[c][s] = '0;
      end
      places[c].delete();
      staged_slot_m[c] = -1;
      expect_direct[c] = 0;
      waiting[c] = 0;
      drops_m[c] = 0;
      conflations_m[c] = 0;
      last_seq[c].delete();
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_instr_m[s] = '0;
      slot_seq_m[s] = '0;
      slot_d_m[s] = '0;
    end
  endfunction

  // Places left by markers leave the queue once they reach its head
  function automatic void trim(input int c);
    while (places[c].size() > 0 && !places[c][0].live) begin
      void'(places[c].pop_front());
    end
  endfunction

  function automatic void model_grant(input int c, input jsel_t j, input bit out_valid,
                                      input record_t out);
    int s;
    record_t want;
    s = staged_slot_m[c];
    if (s < 0) begin
      error($sformatf("grant of core %0d, which has no staged record in the model", c));
      return;
    end
    want.core = core_t'(c);
    want.instr = slot_instr_m[s];
    want.seq = slot_seq_m[s];
    want.mask = st[c][s].mask;
    want.d = pick_d(slot_d_m[s], j);
    want.conflated = st[c][s].conflated;
    want.resync = st[c][s].resync;
    if (!out_valid) begin
      error($sformatf("no record one cycle after the grant of core %0d", c));
    end else if (out !== want) begin
      error($sformatf(
            "core %0d slot %0d: got instr %0h seq %0d mask %h d %0d c%0d r%0d, want instr %0h seq %0d mask %h d %0d c%0d r%0d",
            c,
            s,
            out.instr,
            out.seq,
            out.mask,
            $signed(
              out.d
            ),
            out.conflated,
            out.resync,
            want.instr,
            want.seq,
            want.mask,
            $signed(
              want.d
            ),
            want.conflated,
            want.resync
            ));
    end else begin
      checked++;
    end

    // Properties that hold whatever the model says
    if (out_valid) begin
      if (out.resync && out.mask != '1) begin
        error($sformatf("core %0d resync record without an all-ones mask", c));
      end
      if (!out.resync && ((changed[c][s] & ~out.mask) != '0)) begin
        error($sformatf("core %0d slot %0d lost levels %h", c, s, changed[c][s] & ~out.mask));
      end
      if (last_seq[c].exists(int'(out.instr)) && out.seq <= last_seq[c][int'(out.instr)]) begin
        error($sformatf(
              "core %0d instr %0h seq %0d after %0d",
              c,
              out.instr,
              out.seq,
              last_seq[c][int'(out.instr)]
              ));
      end
      last_seq[c][int'(out.instr)] = out.seq;
    end
    if (st[c][s].hidden) begin
      cov_hidden_delivered++;
    end
    changed[c][s] = '0;
    st[c][s] = '{mask: '0, resync: 0, conflated: 0, loc: LOC_NONE, hidden: 0};
    staged_slot_m[c] = -1;
  endfunction

  function automatic void model_mark_slot(input int s, input bit enter);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (staged_slot_m[c] == s) begin
        staged_slot_m[c] = -1;
      end
      if (st[c][s].loc == LOC_QUEUED) begin
        for (int i = 0; i < places[c].size(); i++) begin
          if (places[c][i].live && places[c][i].slot == s) begin
            places[c][i].live = 0;
          end
        end
      end
      st[c][s] = '{
        mask: enter ? '1 : '0,
        resync: enter,
        conflated: 0,
        loc: LOC_NONE,
        hidden: 0
      };
      changed[c][s] = '0;
      trim(c);
    end
  endfunction

  function automatic void model_stage(input int c);
    place_t head;
    head = places[c].pop_front();
    staged_slot_m[c] = head.slot;
    st[c][head.slot].loc = LOC_STAGED;
    trim(c);
  endfunction

  function automatic void model_job(input job_rec_t j, input bit same_grant);
    int s;
    s = j.slot;
    slot_instr_m[s] = j.instr;
    slot_seq_m[s] = j.seq;
    slot_d_m[s] = j.d;
    for (int c = 0; c < NUM_CORES; c++) begin
      changed[c][s] |= j.mask;
      if (st[c][s].loc != LOC_NONE) begin
        if (st[c][s].loc == LOC_STAGED) begin
          cov_conflate_staged++;
        end
        st[c][s].mask |= j.mask;
        st[c][s].conflated = 1;
        conflations_m[c]++;
      end else begin
        st[c][s].mask |= j.mask;
        if (!j.sub[c] && j.mask != '0) begin
          st[c][s].hidden = 1;
        end
        if (j.sub[c] && (j.hit[c] || st[c][s].resync)) begin
          if (places[c].size() == RING_DEPTH) begin
            place_t victim;
            bit dead_inside;
            dead_inside = 0;
            for (int i = 0; i < places[c].size(); i++) begin
              if (!places[c][i].live) begin
                dead_inside = 1;
              end
            end
            if (dead_inside) begin
              cov_dead_place_drop++;
            end
            victim = places[c].pop_front();
            st[c][victim.slot] = '{
              mask: '1,
              resync: 1,
              conflated: 0,
              loc: LOC_NONE,
              hidden: 0
            };
            drops_m[c]++;
            cov_drop++;
            trim(c);
          end
          places[c].push_back('{slot: s, live: 1});
          st[c][s].loc = LOC_QUEUED;
        end
      end
    end
    if (same_grant) begin
      cov_grant_job_same++;
    end
  endfunction

  // A staging taken in a job's commit cycle is hidden when the marker of the
  // next cycle discards it before o_staged rises. The job still found the
  // head's place free, so the model takes the head for staging here and lets
  // that marker clear it. A job on the head slot pops the head itself.
  function automatic bit hidden_stage(input int c, input int k);
    int h;
    int h1;
    int h2;
    int head;
    h = k % HIST;
    h1 = (k + 1) % HIST;
    h2 = (k + 2) % HIST;
    if (!job_at[h].valid || !mark_at_valid[h1] || staged_slot_m[c] >= 0 || places[c].size() == 0
        || staged_at[h1][c] || staged_at[h2][c]) begin
      return 0;
    end
    head = places[c][0].slot;
    if (job_at[h].slot == head) begin
      return 0;
    end
    return (mark_at[h1].enter_valid && int'(mark_at[h1].enter_slot) == head)
        || (mark_at[h1].leave_valid && int'(mark_at[h1].leave_slot) == head);
  endfunction

  // One cycle of the model, once the staged flags two cycles later are known.
  // Order within a cycle: grant, marker, staging, job. A marker of the next
  // cycle comes after this cycle's job.
  function automatic void model_cycle(input int k);
    int h;
    int h1;
    int h2;
    bit popped[NUM_CORES];
    bit same_grant;
    h = k % HIST;
    h1 = (k + 1) % HIST;
    h2 = (k + 2) % HIST;
    same_grant = 0;

    if (grant_at_valid[h]) begin
      int c;
      c = grant_at_core[h];
      if (job_at[h].valid && staged_slot_m[c] == job_at[h].slot) begin
        same_grant = 1;
      end
      model_grant(c, grant_at_jsel[h], rec_at_valid[h1], rec_at[h1]);
    end else if (rec_at_valid[h1]) begin
      error("record without a grant");
    end

    if (mark_at_valid[h]) begin
      if (mark_at[h].leave_valid) begin
        model_mark_slot(int'(mark_at[h].leave_slot), 1'b0);
      end
      if (mark_at[h].enter_valid) begin
        model_mark_slot(int'(mark_at[h].enter_slot), 1'b1);
      end
      if (job_at[h].valid && ((mark_at[h].enter_valid && int'(mark_at[h].enter_slot) == job_at[h].slot)
          || (mark_at[h].leave_valid && int'(mark_at[h].leave_slot) == job_at[h].slot))) begin
        cov_mark_job_same++;
      end
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      popped[c] = 0;
      if (!staged_at[h1][c] && staged_at[h2][c]) begin
        if (staged_slot_m[c] >= 0) begin
          error($sformatf("core %0d staged a record while one was staged", c));
        end else if (places[c].size() > 0) begin
          model_stage(c);
          popped[c] = 1;
        end else begin
          expect_direct[c] = 1;
        end
      end else if (hidden_stage(c, k)) begin
        model_stage(c);
        popped[c] = 1;
        cov_stage_discard++;
      end
    end

    if (job_at[h].valid) begin
      model_job(job_at[h], same_grant);
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      if (expect_direct[c] && !popped[c] && !(!staged_at[h1][c] && staged_at[h2][c])) begin
        expect_direct[c] = 0;
        if (places[c].size() == 1 && staged_slot_m[c] < 0) begin
          model_stage(c);
        end else begin
          error($sformatf("core %0d staged a record that no job made", c));
        end
      end
      if ((staged_slot_m[c] >= 0) != (staged_at[h1][c] || popped[c]) && !expect_direct[c]) begin
        error($sformatf("core %0d staged flag %0b, model %0d", c, staged_at[h1][c], staged_slot_m[c]
              ));
        staged_slot_m[c] = staged_at[h1][c] ? staged_slot_m[c] : -1;
      end
      if (staged_slot_m[c] < 0 && places[c].size() > 0) begin
        waiting[c]++;
        if (waiting[c] == STAGE_BOUND) begin
          error($sformatf("core %0d holds records but staged none for %0d cycles", c, STAGE_BOUND));
        end
      end else begin
        waiting[c] = 0;
      end
    end
  endfunction

  // Stand-in arbiter
  function automatic void arbitrate();
    int candidates[$];
    if (!auto_grant || grant_valid) begin
      return;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (staged[c]) begin
        case (grant_mode[c])
          MODE_FAST: if (chance(90)) candidates.push_back(c);
          MODE_SLOW: if (chance(3)) candidates.push_back(c);
          default:   ;
        endcase
      end
    end
    if (candidates.size() > 0) begin
      grant_valid = 1'b1;
      grant_core  = core_t'(candidates[$urandom%candidates.size()]);
    end
  endfunction

  // Register side of the subscription memory
  function automatic void sub_drive();
    if (!sub_busy && sub_queue.size() > 0) begin
      sub_active = sub_queue.pop_front();
      sub_busy   = 1;
      sub_start  = cyc;
    end
    sub_req   = sub_busy;
    sub_write = sub_active.write;
    sub_slot  = slot_t'(sub_active.slot);
    sub_wdata = sub_active.data;
  endfunction

  function automatic void sub_observe();
    // An access waits out the sweep, so its time counts from the sweep's end
    if (init) begin
      sub_start = cyc;
    end
    if (!sub_busy || !sub_ack) begin
      if (sub_ack) begin
        error("subscription acknowledge without a request");
      end
      if (sub_busy && !init && cyc - sub_start > int'(SUB_BOUND) + 2) begin
        error("subscription access waits too long");
        sub_busy = 0;
      end
      return;
    end
    if (!init && cyc - sub_start > int'(SUB_BOUND)) begin
      error($sformatf("subscription access took %0d cycles", cyc - sub_start));
    end
    if (sub_active.write) begin
      tb_sub[sub_active.slot] = sub_active.data;
    end else if (sub_rdata !== tb_sub[sub_active.slot]) begin
      error($sformatf(
            "SUB %0d read %h, want %h", sub_active.slot, sub_rdata, tb_sub[sub_active.slot]));
    end
    sub_busy = 0;
    sub_done++;
  endfunction

  // The job stream keeps clear the cycles of each gap that the queue manager
  // asks for, as the drain does
  function automatic bit gap_blocked(input int at);
    foreach (gap_at[i]) begin
      if (at >= gap_at[i] + int'(MARK_GAP_DELAY)
          && at < gap_at[i] + int'(MARK_GAP_DELAY + MARK_GAP_CYCLES)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // One clock cycle. A job that falls into a gap waits, together with a
  // marker of its cycle, so that the two keep their order.
  // The cycle is stepped from one place only, and pairs of cycles are stepped
  // in a loop, because Verilator copies the whole cycle into every call.
  task automatic step();
    bit      held;
    job_t    held_job;
    cores_t  held_hit;
    logic    held_mark_valid;
    marker_t held_mark;
    forever begin
      held = job_valid && gap_blocked(cyc);
      if (held) begin
        held_job        = job;
        held_hit        = hit;
        held_mark_valid = mark_valid;
        held_mark       = mark;
        job_valid       = 1'b0;
        mark_valid      = 1'b0;
        mark            = '0;
      end
      step_cycle();
      if (!held) begin
        break;
      end
      job_valid  = 1'b1;
      job        = held_job;
      hit        = held_hit;
      mark_valid = held_mark_valid;
      mark       = held_mark;
    end
  endtask

  // The inputs set for this cycle are sampled, the outputs of the next one are
  // read and the model catches up.
  task automatic step_cycle();
    int h;
    arbitrate();
    sub_drive();
    h = cyc % HIST;
    grant_at_valid[h] = grant_valid && rst_n;
    grant_at_core[h] = int'(grant_core);
    grant_at_jsel[h] = jsel[grant_core];
    job_at[(cyc+1)%HIST] = '{
      valid: 0,
      slot: 0,
      instr: '0,
      seq: '0,
      mask: '0,
      d: '0,
      hit: '0,
      sub: '0
    };
    if (job_valid) begin
      job_at[(cyc+1)%HIST] = '{
        valid: 1,
        slot: int'(job.hdr.slot),
        instr: job.hdr.instr,
        seq: job.hdr.seq,
        mask: job.hdr.mask,
        d: job.diffs,
        hit: hit,
        sub: tb_sub[job.hdr.slot]
      };
      last_job_cyc = cyc;
    end
    mark_at_valid[(cyc+1)%HIST] = mark_valid;
    mark_at[(cyc+1)%HIST] = mark;
    if (mark_valid) begin
      if (last_mark_cyc == cyc - 1) begin
        cov_mark_back_to_back++;
      end
      last_mark_cyc = cyc;
    end
    @(posedge clk);
    #1;
    cyc++;
    h = cyc % HIST;
    staged_at[h] = staged;
    rec_at_valid[h] = rec_valid;
    rec_at[h] = rec;
    job_valid = 1'b0;
    mark_valid = 1'b0;
    mark = '0;
    grant_valid = 1'b0;
    if (rst_n && mark_gap) begin
      gap_at.push_back(cyc);
      cov_mark_gap++;
    end
    while (gap_at.size() > 0 && gap_at[0] + int'(MARK_GAP_DELAY + MARK_GAP_CYCLES) < cyc) begin
      void'(gap_at.pop_front());
    end
    if (rst_n) begin
      sub_observe();
    end
    if (model_on && cyc >= model_start + 2) begin
      model_cycle(cyc - 2);
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step();
  endtask

  // Stimulus helpers
  function automatic void set_job(input int s, input mask_t m, input cores_t hits);
    job_valid = 1'b1;
    job.hdr.slot = slot_t'(s);
    job.hdr.instr = slot_instr[s];
    job.hdr.seq = next_seq;
    job.hdr.mask = m;
    for (int j = 0; j < NUM_OUTPUTS; j++) begin
      job.diffs[j] = $urandom;
    end
    hit = hits;
    next_seq += seq_t'(urange(1, 3));
  endfunction

  task automatic send_job(input int s, input mask_t m, input cores_t hits);
    set_job(s, m, hits);
    repeat (2) step();
  endtask

  function automatic int mark_credits();
    return int'(MARK_CREDITS) - int'(mark_sent - mark_freed);
  endfunction

  // Enter and leave markers, with the mapping the jobs use
  function automatic void set_mark(input int enter_slot, input int leave_slot);
    if (mark_credits() <= 0) begin
      error("marker sent without a credit");
    end
    mark_sent++;
    mark_valid = 1'b1;
    mark = '0;
    if (enter_slot >= 0) begin
      mark.enter_valid = 1'b1;
      mark.enter_slot = slot_t'(enter_slot);
      slot_instr[enter_slot] = next_instr;
      slot_mapped[enter_slot] = 1;
      next_instr++;
    end
    if (leave_slot >= 0) begin
      mark.leave_valid = 1'b1;
      mark.leave_slot  = slot_t'(leave_slot);
      if (enter_slot >= 0) begin
        slot_instr[enter_slot] = slot_instr[leave_slot];
        next_instr--;
      end
      slot_mapped[leave_slot] = 0;
    end
  endfunction

  task automatic wait_credit();
    while (mark_credits() <= 0) begin
      step();
    end
  endtask

  task automatic sub_access(input bit write, input int s, input cores_t data);
    sub_queue.push_back('{write: write, slot: s, data: data});
  endtask

  task automatic sub_wait();
    while (sub_busy || sub_queue.size() > 0) begin
      step();
    end
  endtask

  task automatic subscribe(input int s, input cores_t cores);
    sub_access(1'b1, s, cores);
    sub_wait();
  endtask

  function automatic bit model_empty();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (staged_slot_m[c] >= 0 || places[c].size() > 0 || staged[c]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Grant everything until the queues are empty. Four cycles, the cycles until
  // the model is empty and six more go through one call of step.
  task automatic drain();
    int guard;
    int tail;
    for (int c = 0; c < NUM_CORES; c++) begin
      grant_mode[c] = MODE_FAST;
    end
    guard = 0;
    tail  = -1;
    while (tail < 6) begin
      if (guard >= 4 && tail < 0 && (model_empty() || guard >= 20004)) begin
        tail = 0;
      end
      if (tail >= 0) begin
        tail++;
      end
      step();
      guard++;
    end
    if (!model_empty()) begin
      error("queues did not drain");
    end
  endtask

  task automatic check_counters();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (drop_count[c] !== count_t'(drops_m[c])) begin
        error($sformatf("core %0d DROPS %0d, want %0d", c, drop_count[c], drops_m[c]));
      end
      if (conflation_count[c] !== count_t'(conflations_m[c])) begin
        error($sformatf(
              "core %0d CONFLATIONS %0d, want %0d", c, conflation_count[c], conflations_m[c]));
      end
    end
  endtask

  // Reset, sweep and a fresh model. A subscription access is left waiting
  // through the sweep when asked.
  task automatic reset_and_sweep(input bit access_in_sweep);
    rst_n = 1'b0;
    model_on = 0;
    sub_queue.delete();
    sub_busy = 0;
    idle(3);
    mark_sent = 0;
    mark_freed = 0;
    rst_n = 1'b1;
    init = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tb_sub[s] = '0;
    end
    model_reset();
    model_on = 1;
    model_start = cyc;
    if (access_in_sweep) begin
      sub_access(1'b0, 3, '0);
    end
    for (int row = 0; row < INIT_ROWS; row++) begin
      init_addr = INIT_ADDR_W'(row);
      if (row == 1 && access_in_sweep && sub_busy) begin
        cov_sub_in_sweep++;
      end
      step();
      if (sub_ack) begin
        error("subscription access completed during the sweep");
      end
    end
    init = 1'b0;
    init_addr = '0;
    sub_wait();
  endtask

  task automatic map_pool();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_mapped[s] = 0;
    end
    for (int s = 0; s < POOL; s++) begin
      slot_instr[s]  = instr_t'(FIRST_INSTR + s);
      slot_mapped[s] = 1;
      sub_access(1'b1, s, cores_t'($urandom) | cores_t'($urandom));
    end
    sub_wait();
  endtask

  // Directed cases
  task automatic case_grant_and_job();
    int s;
    s = 60;
    slot_instr[s] = next_instr++;
    subscribe(s, 8'h01);
    grant_mode[0] = MODE_HELD;
    send_job(s, 32'h1, 8'hff);
    idle(2);
    // Job on the staged record while it waits
    send_job(s, 32'h2, 8'hff);
    idle(2);
    // Job commit and grant of the same slot in one cycle
    set_job(s, 32'h4, 8'hff);
    step();
    grant_valid = 1'b1;
    grant_core  = 0;
    step();
    idle(4);
    send_job(s, 32'h8, 8'h00);
    grant_mode[0] = MODE_FAST;
    idle(8);
  endtask

  task automatic case_latency();
    int s;
    s = 61;
    slot_instr[s] = next_instr++;
    subscribe(s, 8'h80);
    grant_mode[7] = MODE_HELD;
    for (int parity = 0; parity < 2; parity++) begin
      int start;
      if ((cyc % 2) != parity) begin
        step();
      end
      start = cyc;
      set_job(s, 32'h10, 8'h80);
      repeat (2) step();
      if (!staged[7]) begin
        error("idle core not staged two cycles after its job");
      end else begin
        cov_latency[start%2]++;
      end
      grant_valid = 1'b1;
      grant_core  = 7;
      step();
      idle(3);
    end
    grant_mode[7] = MODE_FAST;
  endtask

  task automatic case_drops();
    grant_mode[1] = MODE_HELD;
    for (int s = 64; s < 104; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, 8'h02);
    end
    sub_wait();
    for (int s = 64; s < 104; s++) begin
      send_job(s, 32'(1 << (s % 32)), 8'h02);
    end
    // Conflations on queued records, then more drops
    for (int s = 90; s < 104; s++) begin
      send_job(s, 32'h8000_0000, 8'h02);
    end
    for (int s = 64; s < 70; s++) begin
      send_job(s, 32'h1, 8'h02);
    end
    grant_mode[1] = MODE_FAST;
    drain();
  endtask

  task automatic case_mark_with_job();
    int s;
    s = 110;
    slot_instr[s] = next_instr++;
    slot_mapped[s] = 1;
    subscribe(s, 8'h04);
    grant_mode[2] = MODE_HELD;
    send_job(s, 32'h3, 8'h04);
    wait_credit();
    // Enter marker and the new instrument's first job in one cycle
    set_mark(s, -1);
    set_job(s, 32'h4, 8'h00);
    repeat (2) step();
    idle(4);
    grant_mode[2] = MODE_FAST;
    drain();
  endtask

  task automatic case_dead_place();
    grant_mode[3] = MODE_HELD;
    for (int s = 120; s < 170; s++) begin
      slot_instr[s]  = next_instr++;
      slot_mapped[s] = 1;
      sub_access(1'b1, s, 8'h08);
    end
    sub_wait();
    for (int s = 120; s < 153; s++) begin
      send_job(s, 32'h1, 8'h08);
    end
    // Remap slot 130 while it waits in the middle of a full queue, then queue it again
    wait_credit();
    set_mark(-1, 130);
    step();
    wait_credit();
    set_mark(130, -1);
    step();
    idle(4);
    send_job(130, 32'h2, 8'h08);
    for (int s = 153; s < 170; s++) begin
      send_job(s, 32'h4, 8'h08);
    end
    grant_mode[3] = MODE_FAST;
    drain();
  endtask

  task automatic case_resubscribe();
    int s;
    s = 180;
    slot_instr[s] = next_instr++;
    subscribe(s, 8'h10);
    grant_mode[4] = MODE_FAST;
    send_job(s, 32'h1, 8'h10);
    idle(6);
    subscribe(s, 8'h00);
    send_job(s, 32'h2, 8'h10);
    send_job(s, 32'h4, 8'h10);
    subscribe(s, 8'h10);
    send_job(s, 32'h8, 8'h10);
    idle(8);
  endtask

  task automatic case_sub_under_drops();
    int unsigned done_before;
    grant_mode[5] = MODE_HELD;
    for (int s = 200; s < 262; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, 8'h20);
    end
    sub_wait();
    done_before = sub_done;
    for (int round = 0; round < 6; round++) begin
      for (int s = 200; s < 262; s++) begin
        if (!sub_busy && sub_queue.size() == 0) begin
          sub_access(chance(50), urange(300, 320), cores_t'($urandom));
        end
        set_job(s, 32'h1, 8'h20);
        step();
        if (!sub_busy && sub_queue.size() == 0) begin
          sub_access(chance(50), urange(300, 320), cores_t'($urandom));
        end
        step();
      end
    end
    sub_wait();
    if (drops_m[5] > 100) begin
      cov_sub_under_drops = sub_done - done_before;
    end
    grant_mode[5] = MODE_FAST;
    drain();
  endtask

  task automatic case_mark_after_drop();
    grant_mode[6] = MODE_HELD;
    for (int s = 270; s < 306; s++) begin
      slot_instr[s]  = next_instr++;
      slot_mapped[s] = 1;
      sub_access(1'b1, s, 8'h40);
    end
    sub_wait();
    for (int s = 270; s < 303; s++) begin
      send_job(s, 32'h1, 8'h40);
    end
    // The marker shares its cycle with a job that drops, and the new
    // instrument's first job follows two cycles later.
    wait_credit();
    set_mark(280, 290);
    set_job(303, 32'h2, 8'h40);
    repeat (2) step();
    send_job(280, 32'h4, 8'h00);
    send_job(304, 32'h8, 8'h40);
    idle(4);
    grant_mode[6] = MODE_FAST;
    drain();
  endtask

  // Markers whenever a credit is free, so often back to back, while every
  // core restages at full rate
  task automatic case_mark_burst();
    for (int c = 0; c < NUM_CORES; c++) begin
      grant_mode[c] = MODE_FAST;
    end
    for (int n = 0; n < 600; n++) begin
      if (n % 2 == 0) begin
        int s;
        s = urange(0, POOL - 1);
        if (slot_mapped[s]) begin
          set_job(s, 32'(1) << urange(0, 31), 8'hff);
        end
      end
      if (mark_credits() > 0 && chance(70)) begin
        int enter_slot;
        int leave_slot;
        enter_slot = urange(0, POOL - 1);
        leave_slot = urange(0, POOL - 1);
        if (chance(50) && slot_mapped[leave_slot] && leave_slot != enter_slot) begin
          set_mark(enter_slot, leave_slot);
        end else begin
          set_mark(enter_slot, -1);
        end
      end
      step();
    end
    drain();
  endtask

  // A drop, then a job on the dropped slot that arrives in the cycle of the
  // drop's row write
  task automatic case_drop_then_victim();
    grant_mode[1] = MODE_HELD;
    for (int s = 330; s < 366; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, 8'h02);
    end
    sub_wait();
    // Slot 330 is staged and 331 to 362 fill the queue
    for (int s = 330; s < 363; s++) begin
      send_job(s, 32'h1, 8'h02);
    end
    send_job(363, 32'h2, 8'h02);
    send_job(331, 32'h4, 8'h02);
    send_job(364, 32'h8, 8'h00);
    send_job(332, 32'h10, 8'h00);
    grant_mode[1] = MODE_FAST;
    drain();
  endtask

  // A core without credit drops on every job at full rate, so its lane has no
  // free write. Two markers wait there until each asks for a gap in the job
  // stream, and both bank entries must be free before the stream ends.
  task automatic case_marker_behind_drops();
    int s;
    int freed_before;
    int gaps_before;
    grant_mode[5] = MODE_HELD;
    for (s = 380; s < 480; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, 8'h20);
    end
    for (s = 493; s < 495; s++) begin
      slot_instr[s]  = next_instr++;
      slot_mapped[s] = 1;
    end
    sub_wait();
    wait_credit();
    idle(4);
    for (s = 380; s < 413; s++) begin
      send_job(s, 32'h1, 8'h20);
    end
    if (mark_credits() != int'(MARK_CREDITS)) begin
      error("marker credits not back before the dropping jobs");
    end

    // Two moves, each an enter and a leave item
    freed_before = int'(mark_freed);
    gaps_before  = int'(cov_mark_gap);
    for (int n = 0; n < int'(HOLD_JOBS); n++) begin
      if (n == 2) begin
        set_mark(490, 493);
      end
      if (n == 5) begin
        set_mark(491, 494);
      end
      set_job(s, 32'h2, 8'h20);
      s++;
      repeat (2) step();
    end
    if (int'(mark_freed) - freed_before != 2) begin
      error($sformatf("%0d of two markers applied while the core dropped on every job",
                      int'(mark_freed) - freed_before));
    end else if (int'(cov_mark_gap) > gaps_before) begin
      cov_mark_behind_drops++;
    end
    set_mark(492, -1);
    for (int n = 0; n < 10; n++) begin
      send_job(s, 32'h4, 8'h20);
      s++;
    end
    grant_mode[5] = MODE_FAST;
    drain();
  endtask

  // Jobs on the head slot of a core at full rate. The core is held first, so
  // that the slot waits at the head, and then granted. Each job must stage
  // the record that it folds into, or the core gets no record while the
  // stream lasts.
  task automatic case_head_stream();
    int unsigned stages_before;
    grant_mode[3] = MODE_HELD;
    for (int s = 500; s < 502; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, 8'h08);
    end
    sub_wait();
    send_job(501, 32'h1, 8'h08);
    send_job(500, 32'h2, 8'h08);
    stages_before = cov_job_stage;
    for (int n = 0; n < int'(HEAD_JOBS); n++) begin
      if (n == 10) begin
        grant_mode[3] = MODE_FAST;
      end
      set_job(500, 32'(1) << (n % 32), 8'h08);
      repeat (2) step();
    end
    if (cov_job_stage > stages_before) begin
      cov_head_stream++;
    end
    drain();
  endtask

  // Core 0 held with a full queue, then a job that needs a place, a grant and
  // an enter marker on the head slot. Offsets are input cycles from the job,
  // so a marker at offset 1 follows the job and one at offset 0 comes before
  // it. DROPS must match the model at every point.
  task automatic case_stage_discard(input int grant_offset, input int mark_offset);
    longint unsigned drops_before;
    int unsigned hidden_before;
    grant_mode[0] = MODE_HELD;
    for (int s = DISCARD_SLOT; s < DISCARD_SLOT + 33; s++) begin
      send_job(s, 32'h1, 8'h01);
    end
    idle(6);
    wait_credit();
    drops_before  = drops_m[0];
    hidden_before = cov_stage_discard;
    for (int t = -1; t < 8; t++) begin
      if (t == 0) begin
        set_job(DISCARD_SLOT + 33, 32'h2, 8'h01);
      end
      if (t == grant_offset) begin
        grant_valid = 1'b1;
        grant_core  = 0;
      end
      if (t == mark_offset) begin
        set_mark(DISCARD_SLOT + 1, -1);
      end
      step();
    end
    idle(4);
    check_counters();

    // The grant in the job's commit cycle and the marker right after the job
    if (grant_offset == 1 && mark_offset == 1) begin
      if (drops_m[0] != drops_before || cov_stage_discard == hidden_before) begin
        error("model dropped or took no staging for a marker after a job in the grant cycle");
      end else begin
        cov_stage_discard_spec++;
      end
    end
    grant_mode[0] = MODE_FAST;
    drain();
  endtask

  // The instrument counter steps on a line of its own, because Verilator
  // 5.052 stops with an internal error on next_instr++ in this task
  task automatic case_stage_discard_sweep();
    for (int s = DISCARD_SLOT; s < DISCARD_SLOT + 34; s++) begin
      slot_instr[s]  = next_instr;
      slot_mapped[s] = 1;
      next_instr++;
      sub_access(1'b1, s, 8'h01);
    end
    sub_wait();
    for (int grant = -1; grant < 3; grant++) begin
      for (int marker = -1; marker < 5; marker++) begin
        case_stage_discard(grant, marker);
      end
    end
    check_counters();
  endtask

  // Reset while every core has a staged record and a full queue
  task automatic case_reset_all_full();
    bit full;
    for (int c = 0; c < NUM_CORES; c++) begin
      grant_mode[c] = MODE_HELD;
    end
    for (int s = 400; s < 434; s++) begin
      slot_instr[s] = next_instr++;
      sub_access(1'b1, s, '1);
    end
    sub_wait();
    for (int s = 400; s < 434; s++) begin
      send_job(s, 32'h1, '1);
    end
    idle(4);
    full = 1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (places[c].size() != RING_DEPTH || staged_slot_m[c] < 0) begin
        full = 0;
      end
    end
    check_counters();
    reset_and_sweep(1'b0);
    for (int c = 0; c < NUM_CORES; c++) begin
      grant_mode[c] = MODE_FAST;
      if (staged[c]) begin
        error($sformatf("core %0d staged after the reset", c));
      end
    end
    // The queues start empty, so a job reaches an idle core at once
    subscribe(400, '1);
    set_job(400, 32'h8, '1);
    repeat (2) step();
    if (staged != '1) begin
      error("idle cores not staged two cycles after the first job after the reset");
    end else if (full) begin
      cov_reset_all_full++;
    end
    drain();
  endtask

  // Random traffic over the pool with remaps and subscription changes
  task automatic random_traffic(input int cycles, input int reset_at);
    for (int n = 0; n < cycles; n++) begin
      if (n % 3000 == 0) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          int roll;
          roll = urange(0, 9);
          grant_mode[c] = (roll < 4) ? MODE_FAST : (roll < 7) ? MODE_SLOW : MODE_HELD;
        end
      end
      if (n % 500 == 0) begin
        jsel[urange(0, NUM_CORES-1)] = jsel_t'(urange(0, NUM_OUTPUTS - 1));
      end
      // One core is held and subscribed to the whole pool ahead of the reset,
      // so that its queue is full when the reset comes
      if (n == reset_at - 3000) begin
        for (int s = 0; s < POOL; s++) begin
          sub_access(1'b1, s, tb_sub[s] | cores_t'(1));
        end
      end
      if (n >= reset_at - 3000 && reset_at >= 0) begin
        grant_mode[0] = MODE_HELD;
      end
      if (n >= reset_at && reset_at >= 0 && (places[0].size() == RING_DEPTH || n >= reset_at + 5000))
          begin
        if (places[0].size() == RING_DEPTH) begin
          cov_reset_full++;
        end
        reset_and_sweep(1'b1);
        map_pool();
        reset_at = -1;
      end

      if (cyc - last_job_cyc >= 2 && chance(85)) begin
        int s;
        mask_t m;
        cores_t hits;
        s = urange(0, POOL - 1);
        if (slot_mapped[s]) begin
          m = '0;
          repeat (urange(1, 4)) m[urange(0, 31)] = 1'b1;
          hits = cores_t'($urandom) & cores_t'($urandom);
          if (reset_at >= 0 && n >= reset_at - 3000) begin
            hits[0] = 1'b1;
          end
          set_job(s, m, hits);
        end
      end

      if (mark_credits() > 0 && (chance(1) || (last_mark_cyc == cyc - 1 && chance(30)))) begin
        int enter_slot;
        int leave_slot;
        int kind;
        int mapped;
        mapped = 0;
        for (int s = 0; s < POOL; s++) begin
          mapped += int'(slot_mapped[s]);
        end
        // Unmap only while most of the pool is mapped
        kind = (mapped > int'(POOL) - 6) ? urange(0, 2) : 0;
        enter_slot = urange(0, POOL - 1);
        leave_slot = urange(0, POOL - 1);
        if (kind == 0) begin
          set_mark(enter_slot, -1);
        end else if (kind == 1 && slot_mapped[leave_slot] && leave_slot != enter_slot) begin
          set_mark(enter_slot, leave_slot);
        end else if (slot_mapped[leave_slot]) begin
          set_mark(-1, leave_slot);
        end
      end

      if (!sub_busy && sub_queue.size() == 0 && chance(2)) begin
        int s;
        s = urange(0, POOL - 1);
        if (chance(70)) begin
          sub_access(1'b1, s, tb_sub[s] ^ (cores_t'(1) << urange(0, NUM_CORES - 1)));
        end else begin
          sub_access(1'b0, s, '0);
        end
      end

      step();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", random_cycles)) begin
      random_cycles = DEFAULT_CYCLES;
    end
    errors = 0;
    checked = 0;
    cyc = 0;
    last_job_cyc = -10;
    last_mark_cyc = -10;
    last_free_cyc = -10;
    mark_sent = 0;
    mark_freed = 0;
    next_seq = 48'd1000;
    next_instr = instr_t'(2000);
    auto_grant = 1;
    rst_n = 1'b0;
    init = 1'b0;
    init_addr = '0;
    job_valid = 1'b0;
    job = '0;
    hit = '0;
    mark_valid = 1'b0;
    mark = '0;
    sub_req = 1'b0;
    sub_write = 1'b0;
    sub_slot = '0;
    sub_wdata = '0;
    sub_busy = 0;
    sub_done = 0;
    grant_valid = 1'b0;
    grant_core = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      jsel[c] = jsel_t'(c % NUM_OUTPUTS);
      grant_mode[c] = MODE_FAST;
    end
    for (int i = 0; i < HIST; i++) begin
      grant_at_valid[i] = 0;
      mark_at_valid[i] = 0;
      rec_at_valid[i] = 0;
      staged_at[i] = '0;
      job_at[i].valid = 0;
    end
    model_reset();

    reset_and_sweep(1'b1);

    case_latency();
    case_grant_and_job();
    case_drops();
    case_mark_with_job();
    case_dead_place();
    case_resubscribe();
    case_sub_under_drops();
    case_mark_after_drop();
    case_drop_then_victim();
    case_marker_behind_drops();
    case_head_stream();
    case_stage_discard_sweep();
    drain();
    case_reset_all_full();
    drain();
    check_counters();

    map_pool();
    case_mark_burst();
    random_traffic(random_cycles, random_cycles / 2);
    drain();
    check_counters();

    $display("records %0d, grant with job %0d, conflations into staged %0d, drops %0d", checked,
             cov_grant_job_same, cov_conflate_staged, cov_drop);
    $display("marker with job %0d, drops past a dead place %0d, dead pops %0d", cov_mark_job_same,
             cov_dead_place_drop, cov_dead_pop);
    $display("hidden levels delivered %0d, accesses under drops %0d, marker overrides %0d",
             cov_hidden_delivered, cov_sub_under_drops, cov_mark_override);
    $display("latency checks %0d/%0d, reset with a full queue %0d, access in sweep %0d",
             cov_latency[0], cov_latency[1], cov_reset_full, cov_sub_in_sweep);
    $display("job on a drop write %0d, markers back to back %0d, markers behind drops %0d",
             cov_drop_bypass, cov_mark_back_to_back, cov_mark_behind_drops);
    $display("reset with every queue full %0d, marker credits %0d sent %0d returned",
             cov_reset_all_full, mark_sent, mark_freed);
    $display("head records staged by their job %0d, head stream %0d, marker gaps %0d",
             cov_job_stage, cov_head_stream, cov_mark_gap);
    $display("stagings discarded after their job %0d, in the grant cycle %0d", cov_stage_discard,
             cov_stage_discard_spec);

    if (cov_grant_job_same == 0 || cov_conflate_staged == 0 || cov_drop == 0
        || cov_mark_job_same == 0 || cov_dead_place_drop == 0 || cov_dead_pop == 0
        || cov_hidden_delivered == 0 || cov_sub_under_drops < 50 || cov_mark_override == 0
        || cov_latency[0] == 0 || cov_latency[1] == 0 || cov_reset_full == 0
        || cov_sub_in_sweep == 0 || cov_drop_bypass == 0 || cov_mark_back_to_back == 0
        || cov_mark_behind_drops == 0 || cov_reset_all_full == 0 || cov_head_stream == 0
        || cov_stage_discard_spec == 0) begin
      error("a directed case did not reach its cycle");
    end
    if (mark_freed != mark_sent) begin
      error($sformatf("%0d markers sent, %0d bank entries freed", mark_sent, mark_freed));
    end
    if (checked < MIN_CHECKED) begin
      error($sformatf("only %0d records checked, at least %0d needed", checked, MIN_CHECKED));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
