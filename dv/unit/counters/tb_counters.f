--timescale 1ps/1ps
rtl/tio_pkg.sv
rtl/ram/tio_ram_1r1w.sv
rtl/ram/models/tio_model_regfile.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_64x64.sv
rtl/ram/models/fakeregfile_32x46.sv
rtl/tio_counters.sv
dv/unit/counters/tb_counters.sv
