--timescale 1ps/1ps
rtl/obb/tio_obb_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/models/tio_model_regfile.sv
rtl/ram/models/fakeregfile_32x46.sv
rtl/obb/tio_obb_counters.sv
dv/obb/unit/counters/tb_obb_counters.sv
