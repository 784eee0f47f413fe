// ============================================================================
// trv_ord_bind.sv : checker binding for trv_ord
// ============================================================================

bind trv_ord trv_ord_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
bind trv_ord_tx trv_ord_tx_chk u_chk (.*);
bind trv_ord_rx trv_ord_rx_chk u_chk (.*);
bind trv_ord_peer trv_ord_peer_chk u_chk (.*);
