--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/obb/tb
+incdir+dv/common
-f rtl/tio_obt.f
-f rtl/tio_obb.f
-f rtl/ram/models.f
dv/tb/tio_tb_ctl_if.sv
dv/tb/tio_tb_apb_if.sv
dv/tb/tio_tb_axis_if.sv
dv/common/tio_apb_pkg.sv
dv/tb/tio_tb_pkg.sv
dv/obb/tb/tio_obb_tb_ctl_if.sv
dv/obb/tb/tio_obb_tb_apb_if.sv
dv/obb/tb/tio_obb_tb_msg_if.sv
dv/obb/tb/tio_obb_tb_event_if.sv
dv/obb/tb/tio_obb_tb_pkg.sv
dv/obb/tb/tio_obb_tb_tests.sv
dv/obb/chain/tio_chain_pkg.sv
dv/obb/chain/tb_chain.sv
dv/obb/model/tio_obb_model.c
dv/obb/model/tio_obb_model_book.c
dv/model/tio_arb_model.c
dv/obb/chain/tio_chain_model.c
