# ============================================================================
# M32.eqy : park pick reset value against the original
# ============================================================================

# Run from a folder holding gold/ (the RTL) and gate/ (its mutated copy).
# NUM_PORTS is that of u_park in trv_obreq_wr, which takes it from trv_top.
[gold]
read_slang -I gold -y gold --top trv_obreq_wrpark -G NUM_PORTS=4 gold/trv_obreq_wrpark.v
prep -top trv_obreq_wrpark
memory_map
opt_clean

[gate]
read_slang -I gate -y gate --top trv_obreq_wrpark -G NUM_PORTS=4 gate/trv_obreq_wrpark.v
prep -top trv_obreq_wrpark
memory_map
opt_clean

# The pick and turn registers and the nets that read the pick stay inside
# the partitions, so the solver sees both registers leave reset together
[match *]
gold-nomatch pick_reg
gate-nomatch pick_reg
gold-nomatch turn_reg
gate-nomatch turn_reg
gold-nomatch pick
gate-nomatch pick
gold-nomatch pick_free
gate-nomatch pick_free
gold-nomatch remove
gate-nomatch remove

# The valid outputs are ports and would cut the removal logic from the
# turn flag, so every partition that reads them takes their logic along
[partition *]
amend cfg_valid
amend b_valid
amend cfg_turn

[strategy sby]
use sby
depth 4
engine smtbmc yices
