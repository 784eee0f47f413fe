// ============================================================================
// trv_tlrx_bind.sv : binds the trv_tlrx checker
// ============================================================================

bind trv_tlrx trv_tlrx_chk #(
    .NUM_PORTS(NUM_PORTS),
    .PORT_ID  (PORT_ID)
) u_chk (.*);
