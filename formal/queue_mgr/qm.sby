# Queue manager invariants at two cores and four slots, bounded from reset.
# The ring of four places can only fill with places that markers left behind,
# so a second task uses a ring of two to reach drops of live records.
[tasks]
ring4_prove ring4 prove
ring2_prove ring2 prove
ring2_cover ring2 cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
ring4: read_slang -DSYNTHESIS --top qm_formal -G RING=4 tio_pkg.sv tio_ram_1r1w.sv tio_ram_1rw.sv tio_qm_lane.sv tio_queue_mgr.sv qm_formal.sv
ring2: read_slang -DSYNTHESIS --top qm_formal -G RING=2 tio_pkg.sv tio_ram_1r1w.sv tio_ram_1rw.sv tio_qm_lane.sv tio_queue_mgr.sv qm_formal.sv
prep -top qm_formal
memory_map
opt -fast

[files]
rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/tio_ram_1rw.sv
rtl/tio_qm_lane.sv
rtl/tio_queue_mgr.sv
formal/queue_mgr/qm_formal.sv
