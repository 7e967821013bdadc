--timescale 1ps/1ps
+incdir+dv/obb/tb
+incdir+dv/common
-f rtl/tio_obb.f
-f rtl/ram/models.f
dv/obb/tb/tio_obb_tb_ctl_if.sv
dv/obb/tb/tio_obb_tb_apb_if.sv
dv/obb/tb/tio_obb_tb_msg_if.sv
dv/obb/tb/tio_obb_tb_event_if.sv
dv/common/tio_apb_pkg.sv
dv/obb/tb/tio_obb_tb_pkg.sv
dv/obb/tb/tio_obb_tb_tests.sv
dv/obb/tb/tio_obb_tb_cover.sv
dv/obb/tb/obb_cover_bind.sv
dv/obb/tb/obb_sched_props.sv
dv/obb/tb/obb_egress_props.sv
dv/obb/tb/tb_obb.sv
dv/obb/model/tio_obb_model.c
dv/obb/model/tio_obb_model_book.c
