# Port times of one unit netlist, for the port budgets (tools/budgets.py)
#
# Words: netlist, unit, clock period in ps, paths (registered or through),
# output file. The libraries arrive in SYNTH_STD_LIBS and SYNTH_MACRO_LIBS.

if {[llength $argv] != 5} {
  puts stderr "usage: gatesyn tools/port_times.tcl NETLIST UNIT PERIOD registered|through OUTPUT"
  exit 1
}
lassign $argv netlist unit period paths output

foreach lib [concat $::env(SYNTH_STD_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $unit

# Every port at the clock edge, so that slack is the period less the time
# the unit spends on the port's worst path
create_clock -name clk -period $period [get_ports i_clk]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk $outputs
set_false_path -from [get_ports i_rst_n]

if {$paths eq "registered"} {
  set_false_path -from $inputs -to $outputs
} elseif {$paths eq "through"} {
  set_false_path -from [all_registers -clock_pins]
  set_false_path -to [all_registers -data_pins]
} else {
  puts stderr "port_times.tcl: paths must be registered or through, not $paths"
  exit 1
}

set file [open $output w]
foreach port [concat $inputs $outputs] {
  puts $file "$paths [get_full_name $port] [get_property $port slack_max]"
}

# Inputs with a path through the unit to each output
if {$paths eq "through"} {
  foreach port $outputs {
    set starts {}
    foreach pin [get_fanin -to $port -startpoints_only] {
      if {[$pin is_top_level_port]} {
        lappend starts [get_full_name $pin]
      }
    }
    if {$starts ne {}} {
      puts $file "inputs [get_full_name $port] $starts"
    }
  }
}
close $file
