// ============================================================================
// trv_dmar_bind.sv : checker binding for the read engine
// ============================================================================

bind trv_dmar trv_dmar_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
