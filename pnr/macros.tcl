# RAM macros in two columns at the left and right core edges, pins inward

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]

# PITCHES
# The pins of fakeregfile_128x64 sit on M4 along one long edge. Each column
# stands on the M4 track grid, and its pin edge lies half-way between two M5
# tracks. With the pins on an M5 track, the router left spacing faults at the
# pins against the macro's own power stripes.
set track 0.048
set track_offset 0.012
set halo 2.0
set first_macro [$block findInst [lindex $macros 0]]
set width [expr {double([[$first_macro getMaster] getWidth]) / $dbu}]
set height [expr {double([[$first_macro getMaster] getHeight]) / $dbu}]
set pin_inset 0.012
set row_pitch [expr {ceil(($height + $halo) / $track) * $track}]
set first_row [expr {ceil(($core_bottom + 0.5) / $track) * $track}]
set rows [expr {int(floor(($core_top - 0.5 - $first_row - $height) / $row_pitch)) + 1}]
if {[llength $macros] > 2 * $rows} {
  error "[llength $macros] macros do not fit in two columns of $rows"
}

# Left column, turned so that its pins face right
set pin_track [expr {ceil(($core_left + 0.5 + $width - $pin_inset - $track_offset) / $track - 0.5)}]
set left_x [expr {($pin_track + 0.5) * $track + $track_offset + $pin_inset - $width}]

# Right column, pins on the left as drawn
set pin_track [expr {floor(($core_right - 0.5 - $width + $pin_inset - $track_offset) / $track - 0.5)}]
set right_x [expr {($pin_track + 0.5) * $track + $track_offset - $pin_inset}]

set index 0
foreach name $macros {
  set row [expr {$index / 2}]
  set y [format %.3f [expr {$first_row + $row * $row_pitch}]]
  if {$index % 2 == 0} {
    place_macro -macro_name $name -location [list [format %.3f $left_x] $y] -orientation MY -exact
  } else {
    place_macro -macro_name $name -location [list [format %.3f $right_x] $y] -orientation R0 -exact
  }
  incr index
}
