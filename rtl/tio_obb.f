rtl/obb/tio_obb_pkg.sv
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_macro.sv
rtl/ram/tio_ram_1rw.sv
rtl/ram/tio_ram_1rw_tiles.sv
rtl/ram/tio_ram_1r1w.sv
rtl/obb/tio_obb_ingress.sv
rtl/obb/tio_obb_bank.sv
rtl/obb/tio_obb_clear_list.sv
rtl/obb/tio_obb_orders.sv
rtl/obb/tio_obb_levels_pkg.sv
rtl/obb/tio_obb_row_update.sv
rtl/obb/tio_obb_levels.sv
rtl/obb/tio_obb_egress.sv
rtl/obb/tio_obb_counters.sv
rtl/obb/tio_obb_csr.sv
rtl/obb/tio_obb.sv
