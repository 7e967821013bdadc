# Macro columns with routing channels between their pin edges
#
# Every register-file and SRAM macro of the platform has all its signal pins
# on its left edge in M4. The flow's own placer packs the macros with only
# their halos between them, and the router then fails in those channels. We
# stack the macros in columns instead and pair the columns back to back, so
# that every pin edge faces a channel of 16 um:
#
#   channel [R0][MY] channel [R0][MY] channel ... cells
#
# A channel narrower than 14 um gets no tap cells, hence the default of 16.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 16.0

# Tallest first, then by name, so that columns are even
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$master getHeight] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# Fill columns from the bottom of the core
set columns {}
set column {}
set top [expr {$core_y0 + $halo_y}]
foreach entry $macros {
  set inst [lindex $entry 2]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {$column ne {} && $top + $height + $halo_y > $core_y1} {
    lappend columns $column
    set column {}
    set top [expr {$core_y0 + $halo_y}]
  }
  if {$top + $height + $halo_y > $core_y1} {
    error "macro [$inst getName] is taller than the core"
  }
  lappend column [list $inst $top]
  set top [expr {$top + $height + $halo_y}]
}
if {$column ne {}} {
  lappend columns $column
}

# Pin edges go 20 nm past an M5 track, as in the columns that routed clean.
# A mirrored column whose nearest track lay 36 nm inside its pin edge left
# spacing faults at every pin, because the access vias met the macro's own
# power straps.
set tracks [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$tracks getGridX] track_origin track_next
set track_pitch [expr {$track_next - $track_origin}]
set pin_offset [expr {round(0.020 * $dbu)}]

proc snap_pin_edge {edge} {
  upvar dbu dbu track_origin origin track_pitch pitch pin_offset offset
  set edge_dbu [expr {round($edge * $dbu)}]
  set steps [expr {int(ceil(($edge_dbu - $origin - $offset) / double($pitch)))}]
  return [expr {($origin + $offset + $steps * $pitch) / double($dbu)}]
}

# Column widths and their x positions
set x [expr {$core_x0 + $channel}]
set index 0
foreach column $columns {
  set width 0.0
  foreach item $column {
    set width [expr {max($width, [[[lindex $item 0] getMaster] getWidth] / double($dbu))}]
  }

  # Even columns face the channel on their left, odd ones the next channel
  if {$index % 2 == 0} {
    set orientation R0
    set x [snap_pin_edge $x]
  } else {
    set orientation MY
    set x [expr {[snap_pin_edge [expr {$x + $width}]] - $width}]
  }
  if {$x + $width + $halo_x > $core_x1} {
    error "macro columns need more than the core width of [expr {$core_x1 - $core_x0}] um"
  }
  # Pin edges of a mirrored column line up on its right
  foreach item $column {
    lassign $item inst y
    set inst_x $x
    if {$orientation eq "MY"} {
      set inst_x [expr {$x + $width - [[$inst getMaster] getWidth] / double($dbu)}]
    }
    place_macro -macro_name [$inst getName] -location [list $inst_x $y] -orientation $orientation
  }
  if {$index % 2 == 0} {
    set x [expr {$x + $width + $halo_x}]
  } else {
    set x [expr {$x + $width + $channel}]
  }
  incr index
}
puts "Placed [llength $macros] macros in [llength $columns] columns"
