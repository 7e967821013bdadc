# Order-book builder at 256 instruments and 256 buckets a bank. Each harness
# is read with assertions ignored and hands its checks to a *_check.sv top.
# The scheduler and the egress close by induction, the order table and the
# level book are checked to a depth.
[tasks]
sched_prove sched prove
egress_prove egress kind
orders_bmc orders bmc
levels_bmc levels bmc

[options]
prove: mode prove
kind: mode prove
bmc: mode bmc
egress_prove: depth 2
orders_bmc: depth 19
levels_bmc: depth 16
multiclock off

[engines]
prove: abc pdr
kind: smtbmc bitwuzla
bmc: abc bmc3

[script]
sched: read_slang --ignore-assertions -DSYNTHESIS -DOBB_FORMAL --top obb_sched_formal tio_obb_pkg.sv tio_obb_ingress.sv obb_sched_props.sv sched_formal.sv
sched: read_slang -DSYNTHESIS -DOBB_FORMAL --top obb_sched_check tio_obb_pkg.sv sched_check.sv
sched: prep -top obb_sched_check
egress: read_slang --ignore-assertions -DSYNTHESIS -DOBB_FORMAL --top obb_egress_formal tio_obb_pkg.sv egress_ram.sv tio_obb_egress.sv obb_egress_props.sv egress_formal.sv
egress: read_slang -DSYNTHESIS -DOBB_FORMAL --top obb_egress_check tio_obb_pkg.sv egress_check.sv
egress: prep -top obb_egress_check
orders: read_slang --ignore-assertions -DSYNTHESIS -DOBB_FORMAL --top obb_orders_formal tio_obb_pkg.sv tio_ram_free.sv tio_obb_bank.sv tio_obb_clear_list.sv tio_obb_orders.sv orders_props.sv orders_formal.sv
orders: read_slang -DSYNTHESIS -DOBB_FORMAL --top obb_orders_check tio_obb_pkg.sv orders_check.sv
orders: prep -top obb_orders_check
levels: read_slang --ignore-assertions -DSYNTHESIS -DOBB_FORMAL --top obb_levels_formal tio_obb_pkg.sv tio_obb_levels_pkg.sv tio_ram_free.sv tio_obb_row_update.sv tio_obb_levels.sv levels_props.sv levels_formal.sv
levels: read_slang -DSYNTHESIS -DOBB_FORMAL --top obb_levels_check tio_obb_pkg.sv tio_obb_levels_pkg.sv levels_check.sv
levels: prep -top obb_levels_check
memory_map
# Indexed reads out of range and undriven stand-in data become free values
techmap t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/obb/tio_obb_pkg.sv
rtl/obb/tio_obb_levels_pkg.sv
rtl/obb/tio_obb_ingress.sv
rtl/obb/tio_obb_egress.sv
rtl/obb/tio_obb_bank.sv
rtl/obb/tio_obb_clear_list.sv
rtl/obb/tio_obb_orders.sv
rtl/obb/tio_obb_row_update.sv
rtl/obb/tio_obb_levels.sv
dv/obb/tb/obb_sched_props.sv
dv/obb/tb/obb_egress_props.sv
dv/obb/unit/orders/orders_props.sv
dv/obb/unit/levels/levels_props.sv
formal/obb/tio_ram_free.sv
formal/obb/sched_formal.sv
formal/obb/sched_check.sv
formal/obb/egress_ram.sv
formal/obb/egress_formal.sv
formal/obb/egress_check.sv
formal/obb/orders_formal.sv
formal/obb/orders_check.sv
formal/obb/levels_formal.sv
formal/obb/levels_check.sv
