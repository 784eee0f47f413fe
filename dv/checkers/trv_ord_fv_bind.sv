// ============================================================================
// trv_ord_fv_bind.sv : binding of the ordering and progress twin
// ============================================================================

bind trv_ord_rx trv_ord_fv_chk u_fv_chk (
    .*,
    .epoch_uncovered(u_epoch.uncovered_reg)
);
