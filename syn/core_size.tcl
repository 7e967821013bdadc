# Core utilization that leaves room for the macro columns of macro_place.tcl
#
# The configured utilization is lowered in steps of a tenth until the macro
# columns fit across the core and the area beside them holds the standard
# cells at half density. A unit without macros keeps its utilization.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set channel 16.0
set row_gap 8.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set cell_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {[$master isBlock]} {
    lappend macros [list $height $width [$master getName]]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
}

# Width of the columns in a core of the given height, as macro_place.tcl
# stacks them: tallest first, one kind of macro to a column
proc column_width {macros core_height} {
  upvar channel channel row_gap row_gap halo_y halo_y
  set total $channel
  set column_width 0.0
  set top $halo_y
  set kind ""
  foreach macro [lsort -real -decreasing -index 0 $macros] {
    lassign $macro height width name
    if {$height + 2 * $halo_y > $core_height} {
      return -1
    }
    if {$column_width > 0 && ($top + $height + $halo_y > $core_height || $name ne $kind)} {
      set total [expr {$total + $column_width + $channel}]
      set column_width 0.0
      set top $halo_y
    }
    set column_width [expr {max($column_width, $width)}]
    set top [expr {$top + $height + $row_gap}]
    set kind $name
  }
  return [expr {$total + $column_width + $channel}]
}

if {$macros ne {}} {
  set macro_area 0.0
  foreach macro $macros {
    set macro_area [expr {$macro_area + [lindex $macro 0] * [lindex $macro 1]}]
  }
  set aspect $::env(CORE_ASPECT_RATIO)
  set utilization $::env(CORE_UTILIZATION)
  while {1} {
    set core_area [expr {($cell_area + $macro_area) * 100.0 / $utilization}]
    set core_width [expr {sqrt($core_area / $aspect)}]
    set core_height [expr {$core_width * $aspect}]
    set columns [column_width $macros $core_height]
    if {$columns > 0 && $core_width - $columns > 0 &&
        ($core_width - $columns) * $core_height * 0.5 >= $cell_area} {
      break
    }
    set utilization [expr {$utilization * 0.9}]
    if {$utilization < 2} {
      error "core_size.tcl: no utilization leaves room for [llength $macros] macros"
    }
  }
  if {$utilization != $::env(CORE_UTILIZATION)} {
    puts [format "Core utilization %.1f %% in place of %s %%, for the macro columns" \
      $utilization $::env(CORE_UTILIZATION)]
    set ::env(CORE_UTILIZATION) $utilization
  }
}
