// ============================================================================
// trv_regs_bind.sv : binds the register block checker
// ============================================================================

bind trv_regs trv_regs_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
