--timescale 1ps/1ps
rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
-f rtl/ram/models.f
rtl/tio_mult.sv
rtl/tio_kernel_presum.sv
rtl/tio_kernel_core.sv
rtl/tio_kernel.sv
dv/unit/kernel/tb_kernel.sv
