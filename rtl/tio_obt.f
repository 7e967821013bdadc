rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_macro.sv
rtl/ram/tio_ram_1rw.sv
rtl/tio_ingress.sv
rtl/tio_remap.sv
rtl/tio_shadow.sv
rtl/tio_coalescer.sv
rtl/tio_coalescer_drain.sv
rtl/tio_kernel.sv
rtl/tio_kernel_presum.sv
rtl/tio_kernel_core.sv
rtl/tio_mult.sv
rtl/tio_matcher.sv
rtl/tio_qm_lane.sv
rtl/tio_queue_mgr.sv
rtl/tio_egress.sv
rtl/tio_counters.sv
rtl/tio_csr.sv
rtl/tio_obt.sv
