# PIN-LIMITED DIE
# A unit with wide buses can have more pins than the perimeter of a core at
# CORE_UTILIZATION holds. The utilization is then lowered until the die edge
# has room for every pin at the placer's spacing of two tracks, plus a fifth
# for the corners and for routing access to the pins.
set pin_spacing_tracks 2
set pin_edge_margin 1.2

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDefUnits]

set pin_count [llength [$block getBTerms]]
set pin_pitch 0
foreach layer_name $::env(FY_PIN_LAYERS) {
  set pitch [expr {double([[$tech findLayer $layer_name] getPitch]) / $dbu}]
  set pin_pitch [expr {max($pin_pitch, $pitch)}]
}

set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

set core_margin [lindex [env_var_or_empty CORE_MARGIN] 0]
if {$core_margin eq ""} {
  set core_margin 1.0
}
set perimeter [expr {$pin_count * $pin_spacing_tracks * $pin_pitch * $pin_edge_margin}]
set core_side [expr {$perimeter / 4.0 - 2.0 * $core_margin}]
set utilization [expr {100.0 * $cell_area / ($core_side * $core_side)}]

puts [format "pins %d, pin pitch %.3f um, cell area %.1f um^2, die edge for pins %.1f um" \
  $pin_count $pin_pitch $cell_area [expr {$perimeter / 4.0}]]
if {[env_var_exists_and_non_empty CORE_UTILIZATION] && $utilization < $::env(CORE_UTILIZATION)} {
  puts [format "core utilization lowered from %s to %.1f for the pins" \
    $::env(CORE_UTILIZATION) $utilization]
  set ::env(CORE_UTILIZATION) [format "%.1f" $utilization]
}
