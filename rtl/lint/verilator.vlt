`verilator_config

// ============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

// trv_top takes only the stall timeout and trigger enables from each port's
// bundle; every other field reaches the units through cfg_all
lint_off -rule UNUSEDSIGNAL -file "*/trv_top.v" -match "*port_cfg*"
