[tasks]
commit
cover

[options]
commit: mode prove
commit: depth 4
cover: mode cover
cover: depth 10
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -I. --top trv_regs_fv trv_regs_fv.sv trv_regs.v trv_regs_port.v trv_obreq_decode.v trv_tlrx_decode.v
prep -top trv_regs_fv
memory_map
opt -fast
splitnets -driver
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt_clean -purge

[files]
trv_regs_fv.sv
../../rtl/trv_defs.vh
../../rtl/trv_obreq_defs.vh
../../rtl/trv_regs.v
../../rtl/trv_regs_port.v
../../rtl/trv_obreq_decode.v
../../rtl/trv_tlrx_decode.v
