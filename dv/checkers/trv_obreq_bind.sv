// ============================================================================
// trv_obreq_bind.sv : binds the outbound request checker
// ============================================================================

bind trv_obreq trv_obreq_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
