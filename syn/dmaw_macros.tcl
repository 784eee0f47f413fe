# ============================================================================
# dmaw_macros.tcl : write master macro placement of trv_dmaw
# ============================================================================

# Both masters read every pb_rd_data bit, and the largest group of these
# pins sits on the east edge of the macro. The two macros are therefore placed side by side,
# the second one mirrored, so that their east edges face each other across
# a channel and each shared bit crosses it in a straight line. The west edges
# face open core on either side.

source [file join [file dirname [info script]] macro_grid.tcl]
set channel     70.0

set west [$block findInst u_master0]
set east [$block findInst u_master1]
if { $west == "NULL" || $east == "NULL" } {
  error "dmaw_macros.tcl: u_master0 or u_master1 not found"
}

set master       [$west getMaster]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Pair centred in the core
set centre_x [expr {$core_llx + $core_width / 2.0}]
set y        [macro_snap [expr {$core_lly + ($core_height - $macro_height) / 2.0}] $row_height]
set x_west   [macro_snap [expr {$centre_x - $channel / 2.0 - $macro_width}] $site_width]
set x_east   [macro_snap [expr {$centre_x + $channel / 2.0}] $site_width]

place_macro -macro_name u_master0 -location [list $x_west $y] -orientation R0
place_macro -macro_name u_master1 -location [list $x_east $y] -orientation MY
