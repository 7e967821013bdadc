# M025: the subscription memory's write data is all ones instead of zero in
# the cycles that carry a job. Run from a folder holding the unchanged copy as
# gold/ and the mutant as gate/. The lanes and the record store are the same
# in both and stay black boxes. The memory macro is the shell of
# fakeram_512x8.sv, which drops the write data outside a write.

[gold]
read_slang -D SYNTHESIS --blackboxed-module tio_qm_lane --blackboxed-module tio_ram_1r1w gold/dv/mutants/proofs/fakeram_512x8.sv gold/rtl/tio_pkg.sv gold/rtl/ram/tio_ram_1rw.sv gold/rtl/ram/tio_ram_1r1w.sv gold/rtl/tio_qm_lane.sv gold/rtl/tio_queue_mgr.sv --top tio_queue_mgr
prep -top tio_queue_mgr
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --blackboxed-module tio_qm_lane --blackboxed-module tio_ram_1r1w gold/dv/mutants/proofs/fakeram_512x8.sv gate/rtl/tio_pkg.sv gate/rtl/ram/tio_ram_1rw.sv gate/rtl/ram/tio_ram_1r1w.sv gate/rtl/tio_qm_lane.sv gate/rtl/tio_queue_mgr.sv --top tio_queue_mgr
prep -top tio_queue_mgr
memory_map
opt_clean

# The write data and the enables that decide whether it is taken are left
# unmatched, so that one partition sees both
[match *]
gold-nomatch sub_wdata
gold-nomatch sub_we
gold-nomatch sub_issue
gold-nomatch sub_en
gold-nomatch u_sub.i_wdata
gold-nomatch u_sub.i_we
gold-nomatch u_sub.i_en
gold-nomatch u_sub.g_macros.wdata
gold-nomatch u_sub.g_macros.g_row*.ce
gold-nomatch *u_macro.wd_in
gold-nomatch *u_macro.ce_in
gold-nomatch *u_macro.we_in

[strategy sat]
use sat
depth 2
