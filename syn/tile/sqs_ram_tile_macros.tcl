# The one macro of the tile stands R0 against the east edge of the core,
# centered in height, so its pin edge faces west into the rows that hold the
# registers of the wrapper.

# A via dropped onto the M4 pin stubs comes too close to the ends of the
# macro's own M4 rails, and the router drops one wherever an M5 track crosses
# the pins. The pin edge is therefore put 0.016 um east of an M5 track, on the
# grid of the columns of the in-flight table, and the macro stands on a
# multiple of the M4 track pitch, which puts its pins on tracks.
set edge_grid 0.144
set edge_phase 0.028
set track_y 0.048

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}
if {[llength $macros] != 1} {
  error "the tile holds [llength $macros] macros, its floorplan is made for one"
}

set inst [lindex $macros 0]
set master [$inst getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# rounded down and up, so the macro stays inside the core
set x [expr {$edge_phase + floor(($core_right - $macro_width - $edge_phase) / $edge_grid) * $edge_grid}]
set y [expr {$core_y + ($core_height - $macro_height) / 2}]
set y [expr {round($y / $track_y) * $track_y}]
if {$x < $core_x || $y < $core_y || $y + $macro_height > $core_y + $core_height} {
  error "[$master getName] does not fit the core"
}

place_macro -macro_name [$inst getName] -location [list [format %.3f $x] [format %.3f $y]] -orientation R0 -exact
