# Clock latency of the unit's registers for the port budgets' virtual clock

if {[get_clocks -quiet clk_io] eq ""} {
  error "io_latency.tcl: the constraints have no clk_io clock"
}

set latencies {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival] && abs($arrival) < 1e6} {
    lappend latencies $arrival
  }
}
if {$latencies eq {}} {
  error "io_latency.tcl: no clock arrival at any register"
}

# One value for early and late, so that a path through the unit from port to
# port meets no skew of the unit's own tree
set latencies [lsort -real $latencies]
set median [lindex $latencies [expr {[llength $latencies] / 2}]]
set_clock_latency -source $median [get_clocks clk_io]
puts [format "clk_io latency %.1f, registers from %.1f to %.1f" \
  $median [lindex $latencies 0] [lindex $latencies end]]
