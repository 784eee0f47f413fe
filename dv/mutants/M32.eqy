# ============================================================================
# M32.eqy : park pick reset value against the original
# ============================================================================

# Run from a folder holding gold/ (the RTL) and gate/ (its mutated copy).
# NUM_PORTS is that of u_obreq in trv_top, passed on to u_wr and u_park.
#
# The proof is made at trv_obreq. The park's request fields and the B ID
# that trv_obreq_wr passes on follow the pick in every cycle, so they show
# the reset value while their valid is low, and only trv_obreq_bresp, which
# loads the ID under a grant, hides it at a port. The other sub-modules are
# the same in both copies and are left as black boxes: their outputs are
# shared free inputs and their inputs are compared.
[gold]
read_slang --keep-hierarchy -I gold -y gold --top trv_obreq -G NUM_PORTS=4 gold/trv_obreq.v
blackbox trv_fifo* trv_obreq_decode* trv_obreq_idord* trv_obreq_pool* trv_obreq_rdissue* trv_obreq_rdpark* trv_obreq_rresp* trv_obreq_tags* trv_obreq_wemit* trv_obreq_wscan* trv_ram_1r1w*
hierarchy -top trv_obreq
prep -top trv_obreq
flatten
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -I gate -y gate --top trv_obreq -G NUM_PORTS=4 gate/trv_obreq.v
blackbox trv_fifo* trv_obreq_decode* trv_obreq_idord* trv_obreq_pool* trv_obreq_rdissue* trv_obreq_rdpark* trv_obreq_rresp* trv_obreq_tags* trv_obreq_wemit* trv_obreq_wscan* trv_ram_1r1w*
hierarchy -top trv_obreq
prep -top trv_obreq
flatten
memory_map
opt_clean

# The pick, the turn flag and every net that reads the pick before a valid
# or a grant gates it stay inside the partitions, so the solver sees both
# registers leave reset together
[match *]
gold-nomatch u_wr.u_park.pick_reg
gate-nomatch u_wr.u_park.pick_reg
gold-nomatch u_wr.u_park.turn_reg
gate-nomatch u_wr.u_park.turn_reg
gold-nomatch u_wr.u_park.pick
gate-nomatch u_wr.u_park.pick
gold-nomatch u_wr.u_park.pick_free
gate-nomatch u_wr.u_park.pick_free
gold-nomatch u_wr.u_park.remove
gate-nomatch u_wr.u_park.remove
gold-nomatch u_wr.u_park.run_last
gate-nomatch u_wr.u_park.run_last
gold-nomatch u_wr.u_park.pick_older
gate-nomatch u_wr.u_park.pick_older
gold-nomatch u_wr.u_park.pick_dest
gate-nomatch u_wr.u_park.pick_dest
gold-nomatch u_wr.u_park.pick_entry_free
gate-nomatch u_wr.u_park.pick_entry_free
gold-nomatch u_wr.u_park.pick_bit
gate-nomatch u_wr.u_park.pick_bit
gold-nomatch u_wr.u_park.u_room.pop*
gate-nomatch u_wr.u_park.u_room.pop*
gold-nomatch u_wr.u_park.cfg_*
gate-nomatch u_wr.u_park.cfg_*
gold-nomatch u_wr.u_park.b_*
gate-nomatch u_wr.u_park.b_*
gold-nomatch u_wr.side_*
gate-nomatch u_wr.side_*
gold-nomatch u_wr.run_b_*
gate-nomatch u_wr.run_b_*
gold-nomatch run_b_*
gate-nomatch run_b_*
gold-nomatch u_bresp.run_*
gate-nomatch u_bresp.run_*
gold-nomatch u_bresp.request
gate-nomatch u_bresp.request
gold-nomatch u_bresp.ready_sources
gate-nomatch u_bresp.ready_sources
gold-nomatch u_bresp.grant
gate-nomatch u_bresp.grant
gold-nomatch u_bresp.grant_index
gate-nomatch u_bresp.grant_index
gold-nomatch u_bresp.load
gate-nomatch u_bresp.load
gold-nomatch u_bresp.u_arb.request
gate-nomatch u_bresp.u_arb.request
gold-nomatch u_bresp.u_arb.grant
gate-nomatch u_bresp.u_arb.grant
gold-nomatch u_bresp.u_arb.masked_request
gate-nomatch u_bresp.u_arb.masked_request
gold-nomatch u_bresp.u_arb.masked_grant
gate-nomatch u_bresp.u_arb.masked_grant
gold-nomatch u_bresp.u_arb.plain_grant
gate-nomatch u_bresp.u_arb.plain_grant
gold-nomatch u_bresp.u_arb.above_grant
gate-nomatch u_bresp.u_arb.above_grant
gold-nomatch u_bresp.u_arb.masked_seen
gate-nomatch u_bresp.u_arb.masked_seen
gold-nomatch u_bresp.u_arb.plain_seen
gate-nomatch u_bresp.u_arb.plain_seen
gold-nomatch u_bresp.u_arb.grant_seen
gate-nomatch u_bresp.u_arb.grant_seen

# SAT induction settles the partitions cut at matched registers, and PDR,
# which needs no depth, the ones that hold the pick and the turn flag
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
