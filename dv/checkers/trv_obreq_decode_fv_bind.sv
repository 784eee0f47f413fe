// ============================================================================
// trv_obreq_decode_fv_bind.sv : binding of the decode twin
// ============================================================================

bind trv_obreq_decode trv_obreq_decode_fv_chk #(.NUM_PORTS(NUM_PORTS)) u_fv_chk (.*);
