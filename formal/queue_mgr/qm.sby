# Queue manager at two cores and four slots. With four queue places and four
# slots a queue only fills with places that markers left behind, so the ring2
# tasks use two places to reach drops of live records. The prove tasks keep
# the properties that the engine closes within their time limit, and the bmc
# tasks check all of them from reset.
[tasks]
ring2_prove ring2 prove
ring4_prove ring4 prove
ring2_bmc ring2 bmc
ring4_bmc ring4 bmc
grant_all grant bmc
cover ring2

[options]
prove: mode prove
bmc: mode bmc
ring2_bmc: depth 40
ring4_bmc: depth 32
grant_all: depth 64
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
grant: read_slang -DSYNTHESIS -DQM_FORMAL -DQM_GRANT_ALL --top qm_formal -G RING=2 tio_pkg.sv tio_ram_1r1w.sv tio_ram_pkg.sv tio_ram_1rw.sv tio_qm_lane.sv tio_queue_mgr.sv qm_props.sv qm_formal.sv
ring2: read_slang -DSYNTHESIS -DQM_FORMAL --top qm_formal -G RING=2 tio_pkg.sv tio_ram_1r1w.sv tio_ram_pkg.sv tio_ram_1rw.sv tio_qm_lane.sv tio_queue_mgr.sv qm_props.sv qm_formal.sv
ring4: read_slang -DSYNTHESIS -DQM_FORMAL --top qm_formal -G RING=4 tio_pkg.sv tio_ram_1r1w.sv tio_ram_pkg.sv tio_ram_1rw.sv tio_qm_lane.sv tio_queue_mgr.sv qm_props.sv qm_formal.sv
prep -top qm_formal
memory_map
opt -fast
# grant_all checks only progress, with held records counted
grant: chformal -remove t:$check c:*p_record_progress %d
prove: chformal -remove t:$check c:*p_one_pending c:*p_row_resync c:*p_staged_resync c:*p_resync_mask c:*p_record_after_grant c:*p_record_seq c:*h_* %u %u %u %u %u %u %d

[files]
rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_1rw.sv
rtl/tio_qm_lane.sv
rtl/tio_queue_mgr.sv
dv/unit/queue_mgr/qm_props.sv
formal/queue_mgr/qm_formal.sv
