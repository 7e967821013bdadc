# Macro columns with routing channels beside their pin edges
#
# Every register-file and SRAM macro of the platform has all its signal pins
# on its left edge in M4. The flow's own placer packs the macros with only
# their halos between them, and the router then fails in those channels. We
# stack the macros in columns instead, each with a 16 um channel on its pin
# side:
#
#   channel [R0] channel [R0] channel [R0] ... cells
#
# Mirrored (MY) columns would share a channel two by two, but a third of
# them left hundreds of spacing faults at their pins, where the power
# straps run close to the pin edge. A channel narrower than 14 um gets no
# tap cells, hence 16.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 16.0

# Over a macro only M6 runs horizontally, so macros in a column are 8 um
# apart to let wires cross the columns on M2 and M4 as well.
set row_gap 8.0

# Tallest first, so that columns are even. Within a memory, the rows of one
# column tile go together, because their outputs meet in one read multiplexer.
proc column_key {name} {
  set name [string map {\\ ""} $name]
  if {[regexp {^(.*)g_row\[([0-9]+)\]\.g_col\[([0-9]+)\](.*)$} $name -> head row col tail]} {
    return [format "%s%04d.%04d%s" $head $col $row $tail]
  }
  return $name
}

# A caller that sets macro_order to "bits" before sourcing this script gets
# the macros of each 32-bit slice of a tiled memory together, the slices in
# bit order, and every second column running top down (see the level book's
# placement script)
proc slice_key {name} {
  set name [string map {\\ ""} $name]
  if {[regexp {^(.*)g_(?:tile|row)\[([0-9]+)\][./]g_col\[([0-9]+)\](.*)$} $name -> head tile col tail]} {
    return [format "%s%05d.%05d%s" $head $col $tile $tail]
  }
  return $name
}

set bit_order [expr {[info exists macro_order] && $macro_order eq "bits"}]

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    if {$bit_order} {
      set key [slice_key [$inst getName]]
    } else {
      set key [column_key [$inst getName]]
    }
    lappend macros [list [$master getHeight] $key $inst]
  }
}
set macros [lsort -index 1 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# Fill columns from the bottom of the core, one kind of macro to a column
set columns {}
set column {}
set kind ""
set top [expr {$core_y0 + $halo_y}]
foreach entry $macros {
  set inst [lindex $entry 2]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  set full [expr {$top + $height + $halo_y > $core_y1}]
  if {$column ne {} && ($full || [[$inst getMaster] getName] ne $kind)} {
    lappend columns $column
    set column {}
    set top [expr {$core_y0 + $halo_y}]
  }
  if {$top + $height + $halo_y > $core_y1} {
    error "macro [$inst getName] is taller than the core"
  }
  lappend column [list $inst $top]
  set kind [[$inst getMaster] getName]
  set top [expr {$top + $height + $row_gap}]
}
if {$column ne {}} {
  lappend columns $column
}

# In bit order every second column runs top down. Its macros are all of one
# kind, so they swap places without moving the slots.
if {$bit_order} {
  set snaked {}
  set index 0
  foreach column $columns {
    if {$index % 2 == 1} {
      set slots {}
      set insts {}
      foreach item $column {
        lappend slots [lindex $item 1]
        lappend insts [lindex $item 0]
      }
      set column {}
      foreach inst [lreverse $insts] y $slots {
        lappend column [list $inst $y]
      }
    }
    lappend snaked $column
    incr index
  }
  set columns $snaked
}

# Pin edges go 20 nm past an M5 track, as in the columns that routed clean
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
foreach column $columns {
  set width 0.0
  foreach item $column {
    set width [expr {max($width, [[[lindex $item 0] getMaster] getWidth] / double($dbu))}]
  }
  set x [snap_pin_edge $x]
  if {$x + $width + $halo_x > $core_x1} {
    error "macro columns need more than the core width of [expr {$core_x1 - $core_x0}] um"
  }
  foreach item $column {
    lassign $item inst y
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  }
  set x [expr {$x + $width + $channel}]
}
puts "Placed [llength $macros] macros in [llength $columns] columns"
