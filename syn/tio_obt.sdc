# Tioga-OBT timing constraints, in picoseconds

set clock_period 2560

# Block ports, both bounds on clk at the unit's clock pin
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Ports between units
#
# Each unit is laid out alone, so a path from a register of one unit to a
# register of another is timed in two halves. At every boundary the output
# delay of the driving unit plus the input delay of each receiving unit must
# be at least the clock period plus boundary_margin. The margin holds the wire
# and repeaters between the two units (60 ps) and the skew between the clocks
# of their registers (40 ps). A path through a unit from one boundary to
# another gets the time left between its two budgets.
#
# The maximum delays refer to clk_io, which stands for the clock at the
# registers of the other units. We assume the block's clock tree brings that
# clock to every unit's registers at one time, within the 40 ps skew, so once
# a unit's tree is built the layout gives clk_io the median clock latency of
# the unit's registers (io_latency.tcl).
#
# The minimum delays between units refer to clk_io as well. The output of a
# driving unit may change no sooner than minus boundary_output_min after its
# registers' clock edge, and a receiving unit must accept data that changes
# boundary_input_min after its own edge. Because the two units' registers may
# be clocked up to boundary_skew apart, the two figures must add up to at most
# minus boundary_skew at every boundary. We set both to -20 ps. The driver
# keeps its outputs until 20 ps after its edge, which the clock-to-output of a
# flop gives at BC (about 36 ps), and the receiver accepts data from 20 ps
# before its edge, which is the driver's 20 ps less the skew.
#
# This corrects the hold model to match the maximum delays and does not relax
# the clock. Earlier the minimum delays counted from clk at the unit's clock
# pin, which said that the other unit launched data a whole tree latency
# (about 450 ps in the queue manager) before this unit's registers were
# clocked, and the layout padded every input by that much.
#
# The latency of a virtual clock is one figure at every corner, while the
# tree's latency at BC is about half of that at WC. After the tree is built,
# the layout moves these minimum delays onto clk at the median register's
# clock pin (io_latency.tcl), which is where clk_io stands at each corner, so
# that BC hold does not see the WC latency.
set boundary_margin 100
set boundary_skew 40
set boundary_input_min -20
set boundary_output_min -20

create_clock -name clk -period $clock_period [get_ports i_clk]

# The budget file of a unit, written by make pnr from the whole block's
# synthesis, names every port of the unit. Without one the block's own
# figures hold on every port.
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
