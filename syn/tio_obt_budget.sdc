# Tioga-OBT constraints for the synthesis that sets the unit port budgets

source [file join [file dirname [info script]] tio_obt_synth.sdc]

# Buffer the large fan-outs in the netlist itself, since the port times are
# read off the netlist, and an unbuffered net of 50 loads would count as a
# nanosecond and more.
set_max_fanout 16 [current_design]
