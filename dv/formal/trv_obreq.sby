[tasks]
tags bmc
cover

[options]
bmc: mode bmc
cover: mode cover
tags: depth 12
cover: depth 10
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. -D TRV_TAG_IDX_W=2 --top trv_obreq_fv trv_obreq_fv.sv trv_obreq_tags.v trv_fifo.v
prep -top trv_obreq_fv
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
trv_obreq_fv.sv
../../rtl/trv_defs.vh
../../rtl/trv_obreq_defs.vh
../../rtl/trv_obreq_tags.v
../../rtl/trv_fifo.v
