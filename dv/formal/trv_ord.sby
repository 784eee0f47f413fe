[tasks]
order
progress
counts
cover

[options]
order: mode bmc
order: depth 14
progress: mode bmc
progress: depth 14
counts: mode bmc
counts: depth 12
cover: mode cover
cover: depth 14
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
order: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
cover: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
progress: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G NP_BLOCKED=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
counts: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G COUNTS=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
prep -top trv_ord_fv
memory_map
opt -fast
splitnets -driver
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt_clean -purge

[files]
trv_ord_fv.sv
trv_ord_tx_free.sv
../../rtl/trv_defs.vh
../../rtl/trv_ord.v
../../rtl/trv_ord_rx.v
../../rtl/trv_ord_epoch.v
../../rtl/trv_ord_peer.v
../../rtl/trv_fifo.v
../../rtl/trv_rr_arb.v
../../rtl/trv_ram_1r1w.v
