# Macros of the in-flight table in columns, one array per column. Every macro
# is turned R0, so its pin edge faces west into a channel of its own and its
# back faces the pins of the next column across a full channel.
set column_arrays {
  {*u_static.*}
  {*u_dyn.u_copy0.*}
  {*u_dyn.u_copy1.*}
  {*u_next.*}
  {*u_prev.*}
  {*u_free.*}
}

# The pins are M4 stubs 0.024 um long at the pin edge, and the macro's own M4
# rails start 0.024 um behind them, so a via dropped onto a pin comes too close
# to a rail. Where an M5 track crossed the pins the router did just that and
# left about 160 violations at each such macro, so every pin edge is put
# 0.016 um east of an M5 track, which leaves the pins between two tracks. The column pitch is a
# multiple of the M3 and M5 track pitches, so that every column sees the same
# tracks, and close to five pitches of the M5 straps of pdn.tcl.
set edge_grid 0.144
set edge_phase 0.028
set column_pitch 27.072
set track_y 0.048

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# macros by column, in name order
set columns [lrepeat [llength $column_arrays] {}]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set name [$inst getName]
  set index -1
  foreach pattern $column_arrays {
    incr index
    if {[string match $pattern $name]} {
      lset columns $index [lsort [concat [lindex $columns $index] [list $name]]]
      break
    }
  }
  if {![string match [lindex $column_arrays $index] $name]} {
    error "macro $name belongs to no column"
  }
}

set master [[$block findInst [lindex $columns 0 0]] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set channel [expr {$column_pitch - $macro_width}]
set last_edge [expr {$channel + ([llength $columns] - 1) * $column_pitch + $macro_width}]
if {$last_edge > $core_width} {
  error "columns of [$master getName] need [format %.1f $last_edge] um, the core is [format %.1f $core_width] um wide"
}

# The macros of a column are spread evenly over the core height. Each one
# stands on a multiple of the M4 track pitch, which puts its R0 pins on tracks.
set column_index 0
foreach names $columns {
  set count [llength $names]
  set gap [expr {($core_height - $count * $macro_height) / ($count + 1)}]
  if {$gap < 2.0} {
    error "column $column_index of $count macros does not fit the core height"
  }
  set x [expr {$core_x + $channel + $column_index * $column_pitch}]
  set x [expr {$edge_phase + round(($x - $edge_phase) / $edge_grid) * $edge_grid}]
  set row 0
  foreach name $names {
    set y [expr {$core_y + $gap + $row * ($macro_height + $gap)}]
    set y [expr {round($y / $track_y) * $track_y}]
    place_macro -macro_name $name -location [list [format %.3f $x] [format %.3f $y]] -orientation R0 -exact
    incr row
  }
  incr column_index
}
