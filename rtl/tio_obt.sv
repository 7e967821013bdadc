// Tioga-OBT book-event trigger.
// Level events enter on the stream slave, are mapped to hot slots, applied to
// the shadow book and folded per batch into one job per touched slot. Each job
// is scored by the depth kernel, matched against every core's subscription and
// queued per core, and the arbiter sends one delivery beat per cycle.
module tio_obt
  import tio_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Level events
  input  logic                  i_s_tvalid,
  output logic                  o_s_tready,
  input  logic [TDATA_W-1:0]    i_s_tdata,
  input  logic                  i_s_tlast,

  // Delivery beats
  output logic                  o_m_tvalid,
  input  logic                  i_m_tready,
  output logic [TDATA_W-1:0]    o_m_tdata,
  output logic [CORE_W-1:0]     o_m_tdest,
  output logic                  o_m_tlast,

  // Register bus
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic                  o_pready,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pslverr,

  // Arbiter observation
  output logic [NUM_CORES-1:0]  o_arb_staged,
  output logic [NUM_CORES-1:0]  o_arb_credit,
  output logic [NUM_CORES-1:0]  o_arb_grant,
  output logic                  o_arb_room
);

  // Reset sweep
  logic                   init;
  logic [INIT_ADDR_W-1:0] init_addr;

  // Ingress to shadow and coalescer
  logic   ev_valid;
  event_t ev;
  logic   space_ok;

  // Shadow and coalescer
  logic [NUM_SIDES-1:0] touched;
  logic                 upd_valid;
  upd_t                 upd;

  // Coalescer to kernel and matcher
  logic         job_in_valid;
  kset_t        job_in_kset;
  side_levels_t job_in_bid;
  side_levels_t job_in_ask;
  logic         hdr_valid;
  job_hdr_t     hdr;
  logic         hdr_mark_valid;
  marker_t      hdr_mark;
  logic         d_valid;
  diffs_t       d;

  // Matcher to queue manager
  logic    job_valid;
  job_t    job;
  cores_t  hit;
  logic    mark_valid;
  marker_t mark;

  // Queue manager and egress
  cores_t  staged;
  logic    grant_valid;
  core_t   grant_core;
  logic    rec_valid;
  record_t rec;

  // Configuration and status
  map_call_t                    map_call;
  logic                         map_valid;
  logic                         map_busy;
  logic                         rmap_req;
  slot_t                        rmap_slot;
  logic                         rmap_ack;
  logic                         rmap_valid;
  instr_t                       rmap_instr;
  kset_t                        rmap_kset;
  logic                         kset_wr_valid;
  kset_t                        kset_wr_sel;
  weights_t                     kset_wr_weights;
  mask_t      [NUM_CORES-1:0]   interest;
  jsel_t      [NUM_CORES-1:0]   jsel;
  threshold_t [NUM_CORES-1:0]   threshold;
  prio_t      [NUM_CORES-1:0]   prio_nxt;
  logic                         credit_valid;
  core_t                        credit_core;
  credit_t                      credit_n;
  credit_t    [NUM_CORES-1:0]   credit;
  cores_t                       credit_overflow;
  logic                         sub_req;
  logic                         sub_write;
  slot_t                        sub_slot;
  cores_t                       sub_wdata;
  logic                         sub_ack;
  cores_t                       sub_rdata;
  logic                         unmapped_inc;
  logic                         split_inc;
  cores_t                       drop_inc;
  cores_t                       conflation_inc;
  logic                         mark_free;
  logic                         mark_gap;

  tio_ingress u_ingress (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_tvalid       (i_s_tvalid),
    .o_s_tready       (o_s_tready),
    .i_s_tdata        (i_s_tdata),
    .i_s_tlast        (i_s_tlast),
    .i_init           (init),
    .i_init_addr      (init_addr),
    .i_space_ok       (space_ok),
    .i_map_valid      (map_valid),
    .i_map_call       (map_call),
    .o_map_busy       (map_busy),
    .i_rmap_req       (rmap_req),
    .i_rmap_slot      (rmap_slot),
    .o_rmap_ack       (rmap_ack),
    .o_rmap_valid     (rmap_valid),
    .o_rmap_instr     (rmap_instr),
    .o_rmap_kset      (rmap_kset),
    .o_ev_valid       (ev_valid),
    .o_ev             (ev),
    .o_unmapped_inc   (unmapped_inc)
  );

  tio_shadow u_shadow (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ev_valid  (ev_valid),
    .i_ev        (ev),
    .i_touched   (touched),
    .o_upd_valid (upd_valid),
    .o_upd       (upd)
  );

  tio_coalescer u_coalescer (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ev_valid    (ev_valid),
    .i_ev          (ev),
    .o_touched     (touched),
    .i_upd_valid   (upd_valid),
    .i_upd         (upd),
    .o_space_ok    (space_ok),
    .o_job_valid   (job_in_valid),
    .o_job_kset    (job_in_kset),
    .o_job_bid     (job_in_bid),
    .o_job_ask     (job_in_ask),
    .o_hdr_valid   (hdr_valid),
    .o_hdr         (hdr),
    .o_mark_valid  (hdr_mark_valid),
    .o_mark        (hdr_mark),
    .i_mark_free   (mark_free),
    .i_mark_gap    (mark_gap),
    .o_split_inc   (split_inc)
  );

  tio_kernel u_kernel (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_kset_wr_valid   (kset_wr_valid),
    .i_kset_wr_sel     (kset_wr_sel),
    .i_kset_wr_weights (kset_wr_weights),
    .i_job_valid       (job_in_valid),
    .i_job_kset        (job_in_kset),
    .i_job_bid         (job_in_bid),
    .i_job_ask         (job_in_ask),
    .o_d_valid         (d_valid),
    .o_d               (d)
  );

  tio_matcher u_matcher (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_interest   (interest),
    .i_jsel       (jsel),
    .i_threshold  (threshold),
    .i_hdr_valid  (hdr_valid),
    .i_hdr        (hdr),
    .i_d_valid    (d_valid),
    .i_d          (d),
    .i_mark_valid (hdr_mark_valid),
    .i_mark       (hdr_mark),
    .o_job_valid  (job_valid),
    .o_job        (job),
    .o_hit        (hit),
    .o_mark_valid (mark_valid),
    .o_mark       (mark)
  );

  tio_queue_mgr u_queue_mgr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_init             (init),
    .i_init_addr        (init_addr),
    .i_job_valid        (job_valid),
    .i_job              (job),
    .i_hit              (hit),
    .i_mark_valid       (mark_valid),
    .i_mark             (mark),
    .i_jsel             (jsel),
    .i_sub_req          (sub_req),
    .i_sub_write        (sub_write),
    .i_sub_slot         (sub_slot),
    .i_sub_wdata        (sub_wdata),
    .o_sub_ack          (sub_ack),
    .o_sub_rdata        (sub_rdata),
    .o_staged           (staged),
    .i_grant_valid      (grant_valid),
    .i_grant_core       (grant_core),
    .o_rec_valid        (rec_valid),
    .o_rec              (rec),
    .o_mark_free        (mark_free),
    .o_mark_gap         (mark_gap),
    .o_drop_inc         (drop_inc),
    .o_conflation_inc   (conflation_inc)
  );

  tio_egress u_egress (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_prio_nxt        (prio_nxt),
    .i_credit_valid    (credit_valid),
    .i_credit_core     (credit_core),
    .i_credit_n        (credit_n),
    .o_credit          (credit),
    .o_credit_overflow (credit_overflow),
    .i_staged          (staged),
    .o_grant_valid     (grant_valid),
    .o_grant_core      (grant_core),
    .i_rec_valid       (rec_valid),
    .i_rec             (rec),
    .o_m_tvalid        (o_m_tvalid),
    .i_m_tready        (i_m_tready),
    .o_m_tdata         (o_m_tdata),
    .o_m_tdest         (o_m_tdest),
    .o_m_tlast         (o_m_tlast),
    .o_arb_staged      (o_arb_staged),
    .o_arb_credit      (o_arb_credit),
    .o_arb_grant       (o_arb_grant),
    .o_arb_room        (o_arb_room)
  );

  tio_csr u_csr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_psel             (i_psel),
    .i_penable          (i_penable),
    .i_pwrite           (i_pwrite),
    .i_paddr            (i_paddr),
    .i_pwdata           (i_pwdata),
    .i_pstrb            (i_pstrb),
    .i_pprot            (i_pprot),
    .o_pready           (o_pready),
    .o_prdata           (o_prdata),
    .o_pslverr          (o_pslverr),
    .o_init             (init),
    .o_init_addr        (init_addr),
    .o_map_valid        (map_valid),
    .o_map_call         (map_call),
    .i_map_busy         (map_busy),
    .o_rmap_req         (rmap_req),
    .o_rmap_slot        (rmap_slot),
    .i_rmap_ack         (rmap_ack),
    .i_rmap_valid       (rmap_valid),
    .i_rmap_instr       (rmap_instr),
    .i_rmap_kset        (rmap_kset),
    .o_kset_wr_valid    (kset_wr_valid),
    .o_kset_wr_sel      (kset_wr_sel),
    .o_kset_wr_weights  (kset_wr_weights),
    .o_interest         (interest),
    .o_jsel             (jsel),
    .o_threshold        (threshold),
    .o_prio_nxt         (prio_nxt),
    .o_credit_valid     (credit_valid),
    .o_credit_core      (credit_core),
    .o_credit_n         (credit_n),
    .i_credit           (credit),
    .i_credit_overflow  (credit_overflow),
    .o_sub_req          (sub_req),
    .o_sub_write        (sub_write),
    .o_sub_slot         (sub_slot),
    .o_sub_wdata        (sub_wdata),
    .i_sub_ack          (sub_ack),
    .i_sub_rdata        (sub_rdata),
    .i_unmapped_inc     (unmapped_inc),
    .i_split_inc        (split_inc),
    .i_drop_inc         (drop_inc),
    .i_conflation_inc   (conflation_inc)
  );

endmodule
