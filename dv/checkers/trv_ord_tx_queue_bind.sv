// ============================================================================
// trv_ord_tx_queue_bind.sv : binds the transmit class queue checker
// ============================================================================

bind trv_ord_tx_queue trv_ord_tx_queue_chk u_chk (.*);
