--timescale 1ps/1ps
rtl/obb/tio_obb_pkg.sv
rtl/obb/tio_obb_levels_pkg.sv
-f rtl/ram/models.f
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_macro.sv
rtl/ram/tio_ram_1rw_tiles.sv
rtl/obb/tio_obb_row_update.sv
rtl/obb/tio_obb_levels.sv
dv/obb/unit/levels/levels_props.sv
dv/obb/unit/levels/tb_levels.sv
