# ============================================================================
# pdn_macro.tcl : power grid of a run hardened as a macro
# ============================================================================

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Standard cell grid
# ----------------------------------------------------------------------------
# The grid stops at M5, so that the parent run can strap it from M6 and
# route over the macro on M6 and M7.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring    -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
add_pdn_stripe  -grid {top} -layer {M1} -width {0.018} -pitch {0.54}  -offset {0} -followpins
add_pdn_stripe  -grid {top} -layer {M2} -width {0.018} -pitch {0.54}  -offset {0} -followpins
add_pdn_stripe  -grid {top} -layer {M5} -width {0.12}  -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# ----------------------------------------------------------------------------
# Register file macros
# ----------------------------------------------------------------------------
define_pdn_grid -name {ram_grid} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_grid} -layers {M4 M5}
