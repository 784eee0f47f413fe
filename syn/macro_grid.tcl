# ============================================================================
# macro_grid.tcl : core extent and placement grid for macro placement
# ============================================================================

set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set core        [$block getCoreArea]
set core_llx    [expr {double([$core xMin]) / $dbu}]
set core_lly    [expr {double([$core yMin]) / $dbu}]
set core_width  [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# Placement grid
set site_width  0.054
set row_height  0.270

proc macro_snap { value pitch } {
  return [format %.3f [expr {round($value / $pitch) * $pitch}]]
}
