// ============================================================================
// trv_tlrx_decode_bind.sv : binds the receive decode checker
// ============================================================================

bind trv_tlrx_decode trv_tlrx_decode_chk u_chk (.*);
