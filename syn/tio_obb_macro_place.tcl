# Macro columns of the level book, in the order of the row's bits
#
# Columns, channels and pin edges are those of macro_place.tcl, so that
# core_size.tcl sizes the core as for every other unit. Only the order
# differs. Each row tile holds the whole row, and every bit of the row
# register reads and writes the same bit of both tiles, so we stack the two
# macros of a 32-bit slice together and lay the slices out by bit number, up
# the first column and down the next. In name order the tiles ended up on
# opposite sides of the core and global routing did not converge.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 16.0
set row_gap 8.0

# Slice first, then tile, with numbers compared as numbers
proc slice_key {name} {
  set name [string map {\\ ""} $name]
  if {[regexp {^(.*)g_(?:tile|row)\[([0-9]+)\][./]g_col\[([0-9]+)\](.*)$} $name -> head tile col tail]} {
    return [format "%s%05d.%05d%s" $head $col $tile $tail]
  }
  return $name
}

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$master getHeight] [slice_key [$inst getName]] $inst]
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

# Every second column runs top down. Its macros are all of one kind, so they
# swap places without moving the slots.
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
    set insts [lreverse $insts]
    set column {}
    foreach inst $insts y $slots {
      if {$inst ne ""} {
        lappend column [list $inst $y]
      }
    }
  }
  lappend snaked $column
  incr index
}
set columns $snaked

# Pin edges go 20 nm past an M5 track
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
puts "Placed [llength $macros] macros in [llength $columns] columns, in bit order"
