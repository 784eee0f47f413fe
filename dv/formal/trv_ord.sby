[tasks]
order_read bmc
order_cpl bmc
order_write bmc
order_late bmc
progress bmc
counts bmc
cover covers
cover_late covers

[options]
bmc: mode bmc
covers: mode cover
order_read: depth 10
order_cpl: depth 10
order_write: depth 10
order_late: depth 12
cover_late: depth 12
progress: depth 12
counts: depth 7
cover: depth 10
vcd_sim on

[engines]
bmc: abc bmc3 -c
covers: smtbmc yices

[script]
order_read: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G PROGRESS=0 -G WATCH=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
order_cpl: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G PROGRESS=0 -G WATCH=6 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
order_write: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G PROGRESS=0 -G WATCH=24 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
order_late: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G PROGRESS=0 -G WATCH=24 -G COVERED=1 -G NARROW=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
progress: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G ORDER=0 -G NP_BLOCKED=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
counts: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G ORDER=0 -G PROGRESS=0 -G COUNTS=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
cover: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G ORDER=0 -G PROGRESS=0 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
cover_late: read_slang -I. -D TRV_EPOCH_W=2 --top trv_ord_fv -G ORDER=0 -G PROGRESS=0 -G WATCH=24 -G COVERED=1 -G NARROW=1 trv_ord_fv.sv trv_ord_tx_free.sv trv_ord.v trv_ord_rx.v trv_ord_epoch.v trv_ord_peer.v trv_fifo.v trv_rr_arb.v trv_ram_1r1w.v
prep -top trv_ord_fv
memory_map
opt -fast
splitnets -driver
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt_clean -purge
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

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
