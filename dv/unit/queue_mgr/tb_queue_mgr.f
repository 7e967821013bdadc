--timescale 1ps/1ps
rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_macro.sv
rtl/ram/tio_ram_1rw.sv
rtl/ram/models/tio_model_regfile.sv
rtl/ram/models/tio_model_sram.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_64x64.sv
rtl/ram/models/fakeregfile_32x46.sv
rtl/ram/models/fakeram_512x8.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram_256x64.sv
rtl/ram/models/fakeram_32x46.sv
rtl/tio_qm_lane.sv
rtl/tio_queue_mgr.sv
dv/unit/queue_mgr/tb_queue_mgr.sv
dv/unit/queue_mgr/qm_props.sv
