// ============================================================================
// trv_tlrx_decode_fv_bind.sv : binding of the receive routing twin
// ============================================================================

bind trv_tlrx_decode trv_tlrx_decode_fv_chk u_fv_chk (.*);
