# Clock latency of the unit's registers for the port budgets' virtual clock

if {[get_clocks -quiet clk_io] eq ""} {
  error "io_latency.tcl: the constraints have no clk_io clock"
}

set latencies {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival] && abs($arrival) < 1e6} {
    lappend latencies [list $arrival $pin]
  }
}
if {$latencies eq {}} {
  error "io_latency.tcl: no clock arrival at any register"
}

# One value for early and late, so that a path through the unit from port to
# port meets no skew of the unit's own tree
set latencies [lsort -real -index 0 $latencies]
lassign [lindex $latencies [expr {[llength $latencies] / 2}]] median reference
set_clock_latency -source $median [get_clocks clk_io]
puts [format "clk_io latency %.1f at %s, registers from %.1f to %.1f" \
  $median [get_full_name $reference] [lindex $latencies 0 0] [lindex $latencies end 0]]

# Minimum delays between units
#
# The latency above is the WC one and would hold at BC too, where the tree is
# about twice as fast. We move every minimum delay on clk_io to clk at the
# median register's clock pin, which gives the same point at each corner.
if {![info exists ::env(PORT_BUDGETS)] || $::env(PORT_BUDGETS) eq ""} {
  error "io_latency.tcl: PORT_BUDGETS names no budget file"
}
set budgets [open $::env(PORT_BUDGETS)]
set moved 0
foreach line [split [read $budgets] "\n"] {
  if {![regexp {^set_(input|output)_delay -min (\S+) -clock clk_io \[get_ports \{(\S+)\}\]$} \
          $line -> kind value bit]} {
    continue
  }
  set port [get_ports $bit]
  if {$port eq ""} {
    error "io_latency.tcl: no port $bit"
  }
  unset_${kind}_delay -min -clock clk_io $port
  set_${kind}_delay -min $value -clock clk -reference_pin $reference -add_delay $port
  incr moved
}
close $budgets
puts "minimum delays of $moved ports moved to [get_full_name $reference]"
