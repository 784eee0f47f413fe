// ============================================================================
// trv_top_reset_bind.sv : binds the block output reset checker
// ============================================================================

bind trv_top trv_top_reset_chk #(.NUM_PORTS(NUM_PORTS)) u_reset_chk (.*);
