# Tioga-OBB constraints for the synthesis that sets the unit port budgets

source [file join [file dirname [info script]] tio_obb_synth.sdc]

# Buffer the large fan-outs in the netlist itself, because the port times are
# read off the netlist
set_max_fanout 16 [current_design]
