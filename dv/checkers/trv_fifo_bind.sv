// ============================================================================
// trv_fifo_bind.sv : binds the FIFO checker
// ============================================================================

bind trv_fifo trv_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (.*);
