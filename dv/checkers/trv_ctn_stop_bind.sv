// ============================================================================
// trv_ctn_stop_bind.sv : binds the containment stop checker
// ============================================================================

bind trv_top trv_ctn_stop_chk #(.NUM_PORTS(NUM_PORTS)) u_ctn_stop_chk (.*);
