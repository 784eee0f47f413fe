// ============================================================================
// trv_obreq_decode_bind.sv : binds the s_axi decode checker
// ============================================================================

bind trv_obreq_decode trv_obreq_decode_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
