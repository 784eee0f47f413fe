// ============================================================================
// trv_dmaw_bind.sv : checker binding for trv_dmaw
// ============================================================================

bind trv_dmaw trv_dmaw_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .OUTSTANDING(OUTSTANDING)
) u_chk (.*);
