# ============================================================================
# M15.eqy : peer copy loop bound against the original
# ============================================================================

# Run from a folder holding gold/ (the RTL) and gate/ (its mutated copy).
# NUM_PORTS is that of u_peer in trv_ord, which takes it from trv_top.
[gold]
read_slang -I gold -y gold --top trv_ord_peer -G NUM_PORTS=4 gold/trv_ord_peer.v
prep -top trv_ord_peer

[gate]
read_slang -I gate -y gate --top trv_ord_peer -G NUM_PORTS=4 gate/trv_ord_peer.v
prep -top trv_ord_peer

# All matched nets go into one partition, far faster than one partition a net
[collect *]
group *

[strategy sat]
use sat
depth 1
