[tasks]
tags
cover

[options]
tags: mode prove
tags: depth 8
cover: mode cover
cover: depth 18
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -I. -D TRV_TAG_IDX_W=2 --top trv_obreq_fv trv_obreq_fv.sv trv_obreq_tags.v trv_fifo.v
prep -top trv_obreq_fv
memory_map
opt -fast
splitnets -driver
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt_clean -purge

[files]
trv_obreq_fv.sv
../../rtl/trv_defs.vh
../../rtl/trv_obreq_defs.vh
../../rtl/trv_obreq_tags.v
../../rtl/trv_fifo.v
