--timescale 1ps/1ps
rtl/obb/tio_obb_pkg.sv
rtl/ram/tio_ram_pkg.sv
rtl/ram/tio_ram_macro.sv
rtl/ram/tio_ram_1rw.sv
rtl/ram/tio_ram_1rw_tiles.sv
-f rtl/ram/models.f
rtl/obb/tio_obb_bank.sv
rtl/obb/tio_obb_clear_list.sv
rtl/obb/tio_obb_orders.sv
dv/obb/unit/orders/orders_props.sv
dv/obb/unit/orders/tb_orders_core.sv
dv/obb/unit/orders/tb_orders.sv
