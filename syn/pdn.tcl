# power grid of a unit with register-file macros

# supply nets
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# M5 strap pairs
set strap_width 0.12
set strap_spacing 0.072
set strap_pitch 5.4
set pair_width [expr {2 * $strap_width + $strap_spacing}]

# The signal pins of a macro lie on M4 along one edge, 0.024 um from the
# ends of its own M4 rails, so a via or a strap near that edge takes the only
# way in. The M5 pairs are therefore placed from the macros: the nearest pair
# runs 1 um inside the easternmost pin edge, which leaves 4 um of the channel
# in front of those pins free of straps and of their vias down to the rails.
# Every other macro must keep at least 0.5 um and 3.5 um.
set inside_target 1.0
set inside_clearance 0.5
set channel_clearance 3.5

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {double([[$block getCoreArea] xMin]) / $dbu}]

# pin edge of each macro: x, +1 when the pins face east, and name
set edges {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] + [$pin xMax] < [$box xMin] + [$box xMax]} {
      lappend edges [list [expr {double([$box xMin]) / $dbu}] -1 [$inst getName]]
    } else {
      lappend edges [list [expr {double([$box xMax]) / $dbu}] 1 [$inst getName]]
    }
    break
  }
}

proc wrap {value pitch} {
  return [expr {$value - $pitch * floor($value / $pitch)}]
}

# offset of the first strap centre, set by the easternmost pin edge and
# checked on every other one
set m5_offset 0.3
if {[llength $edges] > 0} {
  lassign [lindex [lsort -real -decreasing -index 0 $edges] 0] edge side
  if {$side < 0} {
    set pair_start [expr {$edge + $inside_target}]
  } else {
    set pair_start [expr {$edge - $inside_target - $pair_width}]
  }
  set m5_offset [wrap [expr {$pair_start + $strap_width / 2 - $core_x}] $strap_pitch]
  set pair_start [expr {$core_x + $m5_offset - $strap_width / 2}]
  foreach pin_edge $edges {
    lassign $pin_edge edge side name
    set inward [wrap [expr {-$side * ($pair_start - $edge) - ($side > 0 ? $pair_width : 0)}] $strap_pitch]
    set outward [expr {$strap_pitch - $pair_width - $inward}]
    if {$inward < $inside_clearance || $outward < $channel_clearance} {
      error [format "M5 pairs %.3f um inside and %.3f um outside the pin edge of %s" $inward $outward $name]
    }
  }
}

# core grid
define_pdn_grid -name core -voltage_domains CORE -pins M6
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width $strap_width -spacing $strap_spacing -pitch $strap_pitch \
  -offset [format %.3f $m5_offset]
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# macros, reached from the M5 pairs that cross them
define_pdn_grid -name macros -macro -default -voltage_domains CORE -halo {2 2 2 2}
add_pdn_connect -grid macros -layers {M4 M5}
