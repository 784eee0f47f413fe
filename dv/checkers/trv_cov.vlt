// ============================================================================
// trv_cov.vlt : coverage limited to the design and its cover points
// ============================================================================
`verilator_config

// Line coverage of the testbench classes moves their random streams, so the
// tests would no longer run the stimulus of the plain build
coverage_off -file "*dv/tb/*"
