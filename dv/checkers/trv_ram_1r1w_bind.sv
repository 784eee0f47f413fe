// ============================================================================
// trv_ram_1r1w_bind.sv : binds the RAM wrapper checker
// ============================================================================

bind trv_ram_1r1w trv_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (.*);
