# Core size for macros and pins

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set utilization [expr {$::env(CORE_UTILIZATION) / 100.0}]

# Sum the cell area and the macro footprints
set cell_area 0.0
set macro_area 0.0
set footprint 0.0
set macro_side 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $width * $height}]
    set footprint [expr {$footprint + ($width + 2 * $halo_x) * ($height + 2 * $halo_y)}]
    set macro_side [expr {max($macro_side, $width + 2 * $halo_x, $height + 2 * $halo_y)}]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
}
set ports [llength [$block getBTerms]]

# Grow the core past the utilization figure when it is too small
# The utilization counts a macro by its own area, so a unit made mostly of
# macros gets a core narrower than a macro with its halo, or one that the
# macro placer cannot fill. It failed with the cells at the placement
# density and the macro footprints taking 94 % of the core (MPL-0040) and
# 75 % (MPL-0003, five register files), so they are given 65 % of it. The
# pin placer keeps two tracks (0.096 um) between pins, so the edge also
# gets 0.12 um for each pin.
set density $::env(PLACE_DENSITY)
set total [expr {$cell_area + $macro_area}]
set core_area [expr {$total / $utilization}]
set needed $core_area
if {$macro_area > 0} {
  set needed [expr {max($needed, ($cell_area / $density + $footprint) / 0.65)}]
}
set side [expr {max(1.25 * $macro_side, 0.03 * $ports)}]
set needed [expr {max($needed, $side * $side)}]
if {$needed > 1.01 * $core_area} {
  set ::env(CORE_UTILIZATION) [format %.1f [expr {100.0 * $total / $needed}]]
  puts [format "floorplan: core of %.0f um2 instead of %.0f um2, utilization %s %%" \
    $needed $core_area $::env(CORE_UTILIZATION)]
} else {
  puts [format "floorplan: core of %.0f um2 at %s %% utilization" $core_area $::env(CORE_UTILIZATION)]
}
