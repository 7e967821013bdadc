--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/common
-f rtl/tio_obt.f
-f rtl/ram/models.f
dv/tb/tio_tb_ctl_if.sv
dv/tb/tio_tb_apb_if.sv
dv/tb/tio_tb_axis_if.sv
dv/common/tio_apb_pkg.sv
dv/tb/tio_tb_pkg.sv
dv/tb/tio_tb_tests.sv
dv/tb/tio_tb_cover.sv
dv/tb/tb.sv
dv/model/tio_model.c
dv/model/tio_arb_model.c
dv/tb/tio_regs_header.c
