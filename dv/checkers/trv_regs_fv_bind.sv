// ============================================================================
// trv_regs_fv_bind.sv : binding of the commit twins
// ============================================================================

bind trv_regs trv_regs_fv_chk #(.NUM_PORTS(NUM_PORTS)) u_fv_chk (.*);
bind trv_regs_port trv_regs_port_fv_chk u_fv_chk (.*);
