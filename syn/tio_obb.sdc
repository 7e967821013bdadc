# Tioga-OBB timing constraints, in picoseconds

set clock_period 2560

# Block ports, both bounds on clk at the block's clock pin
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Ports between units
#
# The units are laid out one at a time, as in the trigger, so a path between
# two units is timed in two halves. The rules are those of the trigger's
# constraints: at every boundary the output delay of the driver plus the input
# delay of each reader must reach the period plus boundary_margin (60 ps of
# wire and repeaters and 40 ps of skew between the two units' registers), and
# the minimum delays of the two sides must add up to at most minus
# boundary_skew. Both bounds count from the virtual clock clk_io, which the
# layout places at the median clock latency of the unit's registers.
set boundary_margin 100
set boundary_skew 40
set boundary_input_min -20
set boundary_output_min -20

create_clock -name clk -period $clock_period [get_ports i_clk]

# The budget file of a unit, written from the whole block's synthesis, names
# every port of the unit. Without one the block's own figures hold on every
# port, which is the case for the synthesis of the whole block.
if {[info exists ::env(PORT_BUDGETS)] && $::env(PORT_BUDGETS) ne ""} {
  create_clock -name clk_io -period $clock_period
  source $::env(PORT_BUDGETS)
} else {
  set inputs [all_inputs -no_clocks]
  set_input_delay -max $input_delay_max -clock clk $inputs
  set_input_delay -min $input_delay_min -clock clk $inputs
  set_output_delay -max $output_delay_max -clock clk [all_outputs]
  set_output_delay -min $output_delay_min -clock clk [all_outputs]
}
