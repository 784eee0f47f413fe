# ============================================================================
# tlrx_macros.tcl : packet buffer macro placement of trv_tlrx
# ============================================================================

# The eight register file macros are placed as four back-to-back pairs, one
# in each quadrant of the core. A macro has every signal pin on one long
# edge, and the pairs turn these edges away from each other, so that every
# pin faces open core and no two macros face each other across a channel.

source [file join [file dirname [info script]] macro_grid.tcl]

# Macros in tile order
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if { [llength $macros] != 8 } {
  error "tlrx_macros.tcl: expected 8 packet buffer macros, found [llength $macros]"
}

set master       [[$block findInst [lindex $macros 0]] getMaster]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Pair centres, bottom row first
set centres {}
foreach fraction_y {0.25 0.75} {
  foreach fraction_x {0.25 0.75} {
    lappend centres [list [expr {$core_llx + $fraction_x * $core_width}] \
                          [expr {$core_lly + $fraction_y * $core_height}]]
  }
}

# Pins of R0 face west and those of MY face east
set index 0
foreach centre $centres {
  lassign $centre centre_x centre_y
  set y [macro_snap [expr {$centre_y - $macro_height / 2.0}] $row_height]
  set x_west [macro_snap [expr {$centre_x - $macro_width}] $site_width]
  set x_east [macro_snap [expr {$x_west + $macro_width}] 0.001]

  place_macro -macro_name [lindex $macros $index] -location [list $x_west $y] -orientation R0
  place_macro -macro_name [lindex $macros [expr {$index + 1}]] -location [list $x_east $y] -orientation MY
  incr index 2
}
