// ============================================================================
// trv_obreq_fv_bind.sv : binding of the tag answer twin
// ============================================================================

bind trv_obreq_tags trv_obreq_fv_chk u_fv_chk (.*);
