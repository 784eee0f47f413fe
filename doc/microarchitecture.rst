==========================================
Torrevieja-RC Microarchitecture
==========================================

1 Units
=======

Torrevieja-RC runs on one clock (``clk``) with one synchronous active-low
reset (``rst_n``). It is built from eight units. Per-port units are
instantiated once for each root port inside ``trv_top``.

The units and their jobs are listed in the following table.

============ ========== ==============================================================
Unit         Instances  Job
============ ========== ==============================================================
trv_tlrx     per port   Parses and checks the receive stream, routes each TLP, stores
                        posted payload in address lanes, owns the posted buffer
trv_ord      one        Inbound queues with epoch ordering, peer copy, transmit class
                        queues and the transmit scheduler
trv_dmaw     one        Posted writes to the AW, W and B channels of both masters
trv_dmar     one        Reads to the AR and R channels, reorder buffers, completions
trv_obreq    one        s_axi decode, outbound TLPs, tags, completion pool, timeouts
trv_fc       per port   Receive credits advertised and returned, transmit credits
trv_ctn      per port   Containment state machine and link disable
trv_regs     one        APB4 registers, shadow and active copies, root port headers
============ ========== ==============================================================

The shared definitions (field positions, widths, codes) are in
``rtl/trv_defs.vh``. Every field name used below is a macro of that file
without its ``TRV_`` prefix.

2 Conventions
=============

2.1 Streams
-----------

Every TLP stream inside the block uses the DLL stream format of the
interface specification (section 2). A TLP starts in DW 0 of its first
beat, its header is followed directly by its payload, ``last_dw`` on the
eop beat is the index of the last valid DW, and a beat moves when valid and
ready are both high. Valid never depends on ready.

2.2 Descriptors
---------------

The inbound descriptor (``IBD``, 192 bits) carries one TLP from trv_tlrx
through trv_ord to its consumer. Its fields are given in the following
table. Unused fields are zero.

=========== ============================================================
Field       Content
=========== ============================================================
ADDR        Request address (P, NP), zero for completions
LEN         Length field in DW (0 means 1024), of the TLP as received
FBE, LBE    First and last DW byte enables (requests)
RID         Requester ID (requests), Completer ID (completions)
TAG         Tag (requests and completions)
TC          Traffic class
RO, IDO, NS Attribute bits
EP          Poisoned
CLASS       P, NP or CPL
KIND        Posted kind (MEM, MSI, PEER, INTX) or non-posted kind (MRD, UR)
DEST        Posted destination: master number, or peer port with bit 2 set
HEAD, TAIL  First and last posted buffer line of the payload
NLINES      Posted buffer lines used (0 for no payload)
PD          Data credits of the TLP, ceil(LEN/4) for TLPs with data
STATUS      Completion status
BYTECNT     Completion byte count
LOWADDR     Completion lower address
FINAL       Completion whose BYTECNT is at most its payload bytes from
            LOWADDR (4 LEN - LOWADDR[1:0]), so it carries the last bytes
INTX        INTx message: {assert, pin}
EPOCH       Epoch recorded by trv_ord (zero from trv_tlrx)
DATA        The TLP carries a payload
=========== ============================================================

A posted payload is stored in address lanes. Line k of a TLP holds the 64
bytes at ``(ADDR & ~63) + 64k`` in byte lanes ``address mod 64``, so one line
is one W beat of a burst that starts at ``ADDR & ~63``. NLINES is the number
of 64-byte blocks that the payload touches (at most 9 at 512 bytes).

The Requester ID stream of a TLP is ``RID[1:0]``.

2.3 Reset
---------

Every control register takes its reset value at each clock edge with
``rst_n`` low. No handshake or enable inside a unit is gated with ``rst_n``.
A transfer between two units in a reset cycle changes no state that
survives the reset, because every register it updates is reset at the same
edge, and the RAMs and data registers it writes are read only under a valid
flag, count or pointer that is reset.

The block outputs that Interface Specification, section 13 holds in reset
are gated once, where they leave the block, as given in the following table.
The only combinational paths from ``rst_n`` therefore end at a synchronous
reset or at a block output. In the first cycle after ``rst_n`` rises a unit
and the port see the same signal.

=============================================== =========== =================
Outputs                                         In reset    Gate in
=============================================== =========== =================
``s_rx_ready``, ``m_tx_valid``, ``rxfc_*_inc``  low         trv_top
``link_disable``                                high        trv_top
s_axi ``awready``, ``wready``, ``arready``,     low         trv_top
``bvalid``, ``rvalid``
m_axi0 and m_axi1 ``awvalid``, ``wvalid``,      low         trv_top
``bready``, ``arvalid``, ``rready``
``s_apb_pready``, ``s_apb_pslverr``,            low         trv_regs
``irq_err``, ``irq_intx``
=============================================== =========== =================

The outputs of trv_regs keep their gate in the unit, because no unit reads
them.

3 Configuration and commit
==========================

trv_regs drives ``cfg_all``, the concatenation of one ``CFG`` bundle per
port (port 0 in the low bits), from the active copy. A commit of port p
copies its shadow set to its active set at one clock edge, so a unit sees
either the whole old set or the whole new set.

The commit handshake runs as follows.

1. Software requests a commit. trv_regs raises ``commit_pending`` and holds
   it until every requested port has committed.
2. While ``commit_pending`` is high, trv_tlrx (every port) and trv_obreq start
   no new routing or decode decision. Each raises ``quiesce`` when no decision
   made under the current set is still part way through its pipeline. A
   TLP or request that was decided keeps the routing it was given. Neither
   unit may wait for traffic to reach its quiesce point, because trv_tlrx
   holds back received completions while ``commit_pending`` is high.
3. trv_regs pulses ``commit[p]`` when ``commit_pending`` and every
   ``quiesce_rx`` bit and ``quiesce_ob`` are high. The active set changes at
   that edge. ``commit_pending`` falls in the next cycle unless another port
   still waits.

The commit of a port that is contained with its link up also releases it
(trv_ctn sees the same ``commit[p]`` pulse).

4 Inbound path
==============

4.1 trv_tlrx and the posted buffer
----------------------------------

Each port owns a posted buffer of 128 lines of 512 bits behind the RAM
wrapper and a next-line table of 128 entries in flops. Free lines form one
linked list (head, tail, count). A TLP takes consecutive lines from the
head of the free list, so its lines are already linked when it is stored,
and HEAD, TAIL and NLINES describe its chain. A chain returns to the free
list in one cycle by linking the free tail to its head.

The read port of the posted buffer is shared as follows.

* The write engine reads with ``pb_rd_en`` and ``pb_rd_line`` in cycle t.
  ``pb_rd_data`` holds the line in cycle t+1. ``pb_rd_next`` is the next line
  of the chain after ``pb_rd_line`` in cycle t (combinational), so a burst
  reads one line every cycle.
* The peer copy reads with ``pb_peer_rd_en`` and ``pb_peer_rd_line``. It is
  granted (``pb_peer_rd_grant``, combinational) only in cycles in which
  ``pb_rd_en`` is low, and its data appears on ``pb_rd_data`` in the next cycle.

``pb_rd_next`` and ``pb_peer_rd_next`` come from one lookup of the next-line
table at the line being read, so each is valid only in the cycles in which
its own read is made (``pb_rd_en`` high, or ``pb_peer_rd_grant`` high).

A chain is disposed of exactly once, with a one-cycle pulse of
``dw_free_valid`` (write engine, at the read of the last line) or
``pc_free_valid`` (peer copy, at the read of the last line), or by trv_tlrx
itself for messages and dropped TLPs at eop. A disposal returns its lines and
one posted header credit plus PD data credits through ``ret_ph`` and ``ret_pd``
to trv_fc in the same or the next cycle. Up to three disposals can reach one
port in one cycle. A TLP that trv_tlrx drops can claim up to 256 data
credits by its length field, so trv_tlrx returns at most 128 of its own data
credits per cycle and carries the rest into the following cycles. The sum of
the three disposals then always fits the 8 bits of ``ret_pd``.

The header is decoded in the sop cycle, from the sop beat and the active set
of that cycle, and trv_tlrx_decode holds the results until the next sop.
Every result that depends on the configuration is among them: the maximum
payload size check, the bus range check, Bus Master Enable, the MSI and
window hits, the destination, the posted and non-posted kinds and the
events known from the header. Nothing after the sop cycle reads
``cfg_all``. A commit that lands between the sop and the eop of a TLP
therefore leaves that TLP routed entirely under the old set, and the next
TLP is routed entirely under the new one. New sops are also held while
``commit_pending`` is high, so no sop decode shares a cycle with the commit
edge. The bound assertion ``a_route_held`` checks that the held routing
fields change only at a sop. The only other configuration bit on the
inbound path is the relaxed mode, which trv_ord reads once per TLP at
enqueue.

The credit class (posted, non-posted or completion) is decoded from Fmt and
Type together, and every class needs Fmt bit 2 clear. A TLP with Fmt 101,
110 or 111, or with such a Fmt in the header behind its prefix, is
malformed and has no class, so it produces no descriptor and returns no
credit. The events known from the header follow the check order of the
Interface Specification, section 6.2. Each check is gated by the success of
the checks above it, and every routing decision and routing event is gated
by the success of all of them. A TLP therefore raises at most one of
MALFORMED, BUS_RANGE and POISONED, and nothing else with it. The bound
assertions ``a_reserved_fmt_no_class`` and ``a_check_event_alone`` check
these two rules at every sop.

4.2 Descriptor hand-off
-----------------------

trv_tlrx presents a TLP to trv_ord on ``ibd_valid`` only after its eop beat
has passed every check, in receive order, one TLP at a time. A TLP whose
descriptor is not yet taken holds the receive stream. The next TLP to end
waits in the line stage until the descriptor register is taken, whether or
not it makes a descriptor itself, so ``s_rx_ready`` does not depend on the
completion tag check. A TLP without a descriptor that ends while the
register is full therefore waits at least one cycle. Messages, dropped
posted TLPs and events never produce a descriptor, except INTx messages
(posted, kind INTX, no payload). Every non-posted TLP produces one. A
malformed non-posted TLP, and a non-posted TLP of a port that is not
running, gets kind DROP (value 2) and only carries its credits through the
non-posted queue. Its LEN and DATA fields are those of
the header, behind the prefix for a prefixed TLP.

Completions split in two. The payload is written to the port's completion
pool in trv_obreq as it arrives (``cpl_wr_valid``, one address-lane line per
pulse, in order) and the TLP ends with ``cpl_end_valid``. ``cpl_end_ok`` is high
only in the cycle in which trv_ord takes the completion's descriptor
(``ibd_valid && ibd_ready``). A completion that fails a check ends with
``cpl_end_ok`` low and no descriptor, and trv_obreq frees its lines.
``cpl_end_valid`` never shares a cycle with ``cpl_wr_valid``, and trv_ord
releases a completion no earlier than the cycle after its ``cpl_end``. A
completion is expected only when ``tag_pending`` has its tag index set, its
tag generation (``TAG[7:5]``) equals ``tag_gen`` of that index, and its
Requester ID is the port's own ID (bus 0, device equal to the port number,
function 0). An unexpected completion writes nothing to the pool.

The tag is checked at the sop, to decide whether the payload is stored, and
again in the first cycle in which the eop beat sits in the line stage, the
cycle after the beat is accepted on ``s_rx``. The second check decides the
outcome and is held until the TLP ends, so a completion that then waits for
the descriptor register, or for trv_ord behind a full epoch ring, keeps it.
A well-formed completion that passes it arrives at the tag table in that
cycle (``cpl_arrive_valid``, with its fields in ``cpl_arrive_desc``), and
exactly these completions make a descriptor.

4.3 trv_ord inbound
-------------------

trv_ord keeps per-port posted, non-posted and completion queues and the
epoch state described in the ordering specification. Released writes leave on
``wr0``/``wr1`` (per port, per master) with EPOCH filled in, released reads on
``np``, and released completions on ``rel`` in per-port arrival order. Released
INTx messages change the port's INTx level through ``intx_valid`` and ``intx``.
Non-posted credits return on ``ret_nph``/``ret_npd`` when a non-posted TLP
leaves its queue. A peer write is copied line by line into the target port's
transmit posted buffer and is complete for its epoch when the copy is
accepted.

Each release check of trv_ord_rx compares the entry's boundary with the
nearest busy epoch of every stream it waits on. Those distances are found
once per port from ``old`` and the nonzero epoch counts and are shared by
the six queues.

The completion queue has 128 entries, above the 96 completions that the
tags and reserved pool lines of a port allow (Torrevieja-RC Ordering
Engine, section 2.1). It keeps the fields of its entries in a RAM of 128
words, which the RAM wrapper places in two register file macros, and the
release metadata in flip-flops. The RAM reads the entry that will be the
head in the next cycle in every cycle, and an entry written in the cycle in
which it becomes the head is shown from a copy of the last word written, so
a completion can still leave in the cycle after its enqueue.

A DROP entry is not a barrier and is never shown on ``np``. It leaves the
queue by itself once it reaches the output register. Its data credits are
counted from LEN and DATA, because a malformed TLP can claim more than the
6-bit PD field holds. They are returned at most 63 per cycle, and the header
credit goes with the last part.

The epoch ring has ``TRV_EPOCHS`` slots, ``1 << TRV_EPOCH_W``, which is 32 in
the product. The formal proofs build it with ``+define+TRV_EPOCH_W=2`` (four
slots), and the trv_ord unit testbench runs at both sizes (``trv_ord_tb`` and
``trv_ord_tb_e4``). The EPOCH field of the descriptor follows the same
width.

4.4 trv_dmaw
------------

trv_dmaw takes descriptors from ``wr0`` and ``wr1``, issues AW with AWID equal to
the port number and AWUSER equal to RID, and streams W from the port's
posted buffer. It never reads one port's buffer for both masters at once.
When a B arrives it reports ``wcM_valid`` with the port, epoch and stream of
the write (one report per master per cycle). Each master keeps at most
``TRV_WR_OUTSTANDING`` writes outstanding (128). Like the epoch ring, it can
be set smaller with a ``+define+`` for the formal proofs.

B responses with one AWID return in order, so trv_dmaw_track keeps one list
per AWID through a shared table of ``TRV_WR_OUTSTANDING`` entries, each
holding the epoch and stream of a write and the entry of the next write of
its AWID. An AW takes the lowest free entry (a bit per entry and a tree of
pairs) and links it behind the tail of its AWID. A B takes the head of its
AWID, reads the entry's epoch and stream for the report in the next cycle
and frees the entry. One port can therefore hold all 128 writes of a
master.

4.5 trv_dmar
------------

trv_dmar takes released reads from ``np``, issues AR per master (ARID is the
slot number), stores R data in the master's reorder buffer and forms
completions for each port on ``txc`` (header and payload as one TLP stream per
port, ``txc_ro`` on the sop beat). The Completer ID is the port's own ID.
Completions toward a port that is not running are dropped.

The unit is built from the modules in the following table.

================= ==================== ==============================================
Module            Instances            Job
================= ==================== ==============================================
trv_dmar_issue    one                  Descriptor hold per port, reservations, issue
                                       arbiter, AR engine and AR queues
trv_dmar_rob      per master           Slots, R intake, bank choice, slot status
trv_dmar_bank     per master and bank  Line table, 256-line buffer, free list and
                                       read arbiter of one bank
trv_dmar_freelist per bank             Free list of the 256 lines of a bank
trv_dmar_cpl      per port             Entry ring, completion planner
trv_dmar_walk     per port             Line reads of planned completions, four-line
                                       buffer
trv_dmar_fmt      per port             Header queue and beat formatter
================= ==================== ==============================================

4.5.1 Issue and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read is taken by the issue arbiter only when its master has free slots for
every AR of the read and free lines for every 64-byte block it touches, when
the port stays within its share (below), and when the port's entry ring has
room for one entry per AR. The AR engine then emits one AR per cycle, each
of at most 512 bytes, and every AR takes the lowest free slot. A request
without data (UR or a zero-length read) also passes the engine, which writes
one entry for it and no AR, so the entries of a request are always adjacent
in the ring.

The reservation counters of each master are listed in the following table.
Every count is reserved at issue and returned as the data leaves for the
transmit queue, up to two lines and two slots per master in one cycle (one of
each per bank).

=================== ========= ===== ============================================
Counter             Instances Limit Returned
=================== ========= ===== ============================================
Free slots          one       64    At the read of the last line of an AR
Free lines          one       512   At the read of each line
Port slots          per port  18    At the read of the last line of an AR of the
                                    port
Port lines          per port  144   At the read of each line of the port
=================== ========= ===== ============================================

Each port also keeps a total of its slots and lines on both masters, limited
to 32 and 288 and returned like the per-master counts. A port whose link is
fast and which holds no slot of the other master may pass the per-master
limits up to its total. The figures behind these limits are given in the
following table, for 512-byte reads at MPS 512 and a 400-cycle read latency.

================================================= ==============================
Item                                              Figure
================================================= ==============================
Slot hold of a port not held by its link          about 443 cycles (18 slots at
                                                  63.3 % of link beat slots)
Read interval at 90 % of link beat slots          17.3 cycles (9 link beats)
Reads in flight needed at 90 %                    about 26
Port total of slots                               32, four ports fill both
                                                  masters
Port total of lines                               288, 32 unaligned reads
Reads of a master that three ports need in phase  36 to 44
Left to them beside a slow port at its share      46 slots and 368 lines
================================================= ==============================

A port whose reads go to both masters reaches the target within 18 slots of
each, and one whose reads all go to one master needs about 26 there. A plain
share of 18 slots a master held the ports of ``dr08_slow_port_reads``, which
read from one master each, at 63.3 % of their link beat slots (seed 1).
Letting every fast port use its total on either master passed that test but
took port 0 of ``r7_latency_spread`` to 19 reads outstanding on m_axi0,
because with a spread latency the reads of one master stay outstanding while
those of the other complete, so the share of each master is kept while a
port holds reads on both.

The slow flag of each port follows Interface Specification section 7. Each
port counts, in windows of 256 cycles with ``txc_valid`` high, the cycles in
which ``txc_ready`` is high too, and at the end of a window sets its slow
flag when fewer than 128 were. A Gen5 x4 link held by its ready takes 148
beats of a window and a link at half that rate 74, to which a window may add
up to 32 beats that empty staging in the transmit queue takes at once. A
stopped link takes only the staging. The flag changes only at the end of a
window, which is its hysteresis. It is set at reset and while the port is
not running, because a stopped drive cannot be told from a fast one before
its first completion. The counters and the flag are registers, and the share
check adds a zero test and two compares per port to the registered
eligibility, so the issue path keeps its single cycle.

The window and the threshold were chosen from the window counts that the
checker prints under ``+DMAR_STATS``, in runs of ``r5_half_rate_port`` and
``dr08_slow_port_reads`` on seed 1 with ``dv/scripts/run_tests.sh``. They
are given in the following table, window in cycles and threshold in beats.

====== ========= ============================ ==============================
Window Threshold Beats taken in a window      Outcome
====== ========= ============================ ==============================
256    112       half-rate port 113 in its    The half-rate port leaves its
                 first window and 72 to 81    share for one window
                 later, other ports 161 to
                 256
512    224       fast ports 512 while held to The fast ports of
                 their share, 315 to 402 held ``dr08_slow_port_reads`` keep
                 by their links               their share for 57 reads and
                                              reach 82.7 %
256    128       half-rate port 72 to 113,    Neither, with ports 0 to 2 of
                 tenth-rate port 9 to 50,     ``dr08_slow_port_reads`` at
                 other ports 156 to 256       97.4, 99.9 and 97.3 %
====== ========= ============================ ==============================

A port that turns slow, or takes a read on the other master, while it holds
more than its share of a master takes no new read there until it is back
within the share. What it already holds
stays until its data leaves, so a drive that stops after its link was fast
can keep 32 slots of one master until the transmit stall trigger contains
the port.

The arbiter serves eligible ports in two groups. Ports whose completion
stream is held by the transmit queue (``backed_up``) are served only when no
other port is eligible, because they already have data waiting for their
link. Within a group the ports with the most link credit are served first,
round robin among equals (4.5.2).

A port that is held by its link and has 128 or more lines arrived and not yet
read issues no new read (``backed_up`` and the park limit). The held state is set when ``txc_valid`` is high and
``txc_ready`` low, and cleared when the port's planner has no ready entry or
its formatter runs dry. The port limits bound a stopped port, and this hold
stops a slow port earlier, while a port whose data only waits for memory keeps
issuing. Holding at a lower count opens a gap in the port's completions one
memory latency later. A limit of 32 lines, tried with completions in request
order, failed all six tests of the read sweep and ``ib_read`` on seed 1.

A port that is not running takes and drops every read offered on ``np``,
and the read held for it is dropped in the first cycle in which
``port_running`` is low. Neither owes anything. The request to the arbiter is
masked with ``port_running`` itself, because the registered eligibility is a
cycle old, so no read of the port is taken from that cycle on, which is
cycle 3 of a trigger at the latest (section 6). A read already taken stays in
the AR engine until its last AR is queued, each AR stays in its queue until
ARREADY, and the planner discards its data as it returns. The line reads of
the discard return its slots, lines and entries exactly as for a delivered
read, and nothing is returned at the trigger. A read whose first AR is
presented after cycle 3 is therefore the read in the engine or one of the
four entries of the AR queues, at most five reads.

4.5.2 Link credit
~~~~~~~~~~~~~~~~~

The two R channels are shared by link need (Interface Specification, section
6.4) through a credit per port, counted in link beats. The credit gains one
in every cycle in which the port's ``m_tx_ready`` is high while the port is
running, and pays, when a read of the port is taken, the link beats that the
completions of the read will take. The registers are given in the following
table.

============= =================== ===== =========================================
Register      Width               Reset Content
============= =================== ===== =========================================
slot_reg      1 per port          0     ``m_tx_ready`` and ``port_running``, one
                                        cycle old
level_reg     1                   0     Every port that may be granted is in
                                        credit, one cycle old
credit_reg    12 per port, signed 0     Credit, held between -1024 and 255 and
                                        cleared while the port is not running
ahead_reg     1 per pair of ports 1     Credit of one port not below the other's,
                                        one cycle old
hold_beats    10 per port         none  Link beats of the held read
============= =================== ===== =========================================

The link beats of a held read are formed in the three hold stages, beside the
chunk and line counts. The first completion ends at the read completion
boundary at or below the start plus MPS, or at the end of the read. The rest
is full completions of MPS and a last shorter one, and each completion takes
its 3-DW header and payload divided into beats of 16 DWs, rounded up. A
request without data pays one beat.

Among the eligible ports of the group being served, those whose credit is not
below the credit of any other are passed to the round-robin arbiter. The
pairwise order of the credits is registered, so the grant path gains one
AND-OR level of four inputs ahead of the arbiter. The cycle after a take is
never granted, so the order at the next grant already includes the pay of
the last read. The pay and the plain gain are both formed before the grant,
which only selects one of them. In the synthesis of trv_dmar alone (ASAP7, slow
corner, 425 MHz, 700 ps on every input), the worst path through the grant
runs from ``port_running`` to the free slot count and has 676 ps of setup
slack, and the worst path into a credit has 692 ps.

Only the differences between the credits order the ports. While every port
that may be granted has a credit above zero, every credit drops by one in
the next cycle (``level_reg``), which keeps the credits of the competing
ports near zero and away from the limits, where they would tie.

The port with the most credit is the one whose completions fell furthest
behind its link over its last reads. A grant moves it back by the link beats
of its read, and it regains them at the rate of its link, so a port at MPS
128 (12.3 link beats an unaligned read) waits longer for its next turn than a
port at MPS 512 (9 link beats). Issue turns therefore follow link need, and
the R beats of the masters go to each port in proportion to what its link
takes. A port whose drive has stopped gains nothing and falls behind the
others, and a half-rate link gains at half rate.

A split into ports in credit and the others, served in that order, was
rejected. When the two R channels cannot carry every port at its link rate,
every port gains more than it pays, and such a split returns to equal turns
per read once all of them are in credit. For the same reason the common
step is needed. Without it ``r13_unaligned_mix`` (seed 1) ran its MPS 256
port at 95.4 % of link beat slots and two MPS 512 ports at 87.3 %. Ports with
equal credit are served round robin and the served port falls back by its
pay, so ports at the same rate alternate and never lock each other out. A
port with nothing to send keeps ``m_tx_ready`` high and its credit reaches
255, which bounds the lead of a port that starts reading after an idle period
to about 28 reads at MPS 512.

4.5.3 Reorder buffer banks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reorder buffer of each master is two banks of 256 lines of 64 bytes. Each
bank has its own buffer RAM, its own line table (slot x 9 + beat to line, 576
words of 8 bits) and its own free list, so a line is a bank number and an
8-bit index. The free list is a map of 256 bits, one per line, set at reset.
Its head is the lowest free line, found by an eight-level tree over the next
state of the map and registered, and one copy of the head per macro row (two
rows of 128 lines) drives the write address of that row. The search and the
fanout of 16 macros therefore stay off the write path.

R beats are taken one a cycle and written to one bank. The first beat of an
AR goes to the bank opposite the last beat stored on the master, and every
later beat to the bank opposite the previous beat of its AR. When the chosen
bank has no line ready the beat goes to the other bank. Lines are reserved
at issue, so one of the two banks always has a line, and the pool still holds
64 aligned or 56 unaligned reads. The bank of every beat is kept per slot
(9 bits) and passed to the walker with each run.

A slot reports ``done`` with its port and entry when its last beat (RLAST) is
stored. Its error status (first error beat, SLVERR or DECERR) is kept per slot
and read by the planner.

4.5.4 Line reads
~~~~~~~~~~~~~~~~

Each port has one walker, which reads the lines of the runs that its planner
launches, in launch order, into a four-line buffer. Each cycle the walker
requests exactly one bank of one master, the bank of its next line. Each bank
grants one of the four walkers round-robin, so up to two walkers of a master
are granted a cycle, one a bank, and a walker that keeps requesting is
granted within four cycles. A grant reads the line table in the next cycle and
the buffer in the cycle after, and the line is written into the walker's
buffer one cycle later. Beats of one AR alternate banks, so two walkers that
collide on one bank ask for opposite banks from the next cycle on. The line
returns to its bank's free list at the table read, and the slot returns at
the table read of its last line. A discarded run (after an RRESP error) reads
the table only.

4.5.5 Completion order
~~~~~~~~~~~~~~~~~~~~~~

Each port keeps a ring of 64 entries in issue order, one per AR or per
request without data. The request fields sit in a RAM, and the ring keeps
four flags per entry in flops: valid, done, follows (a later AR of a request)
and killed (a later AR of a request ended by an RRESP error). An entry is
ready when it is valid and done, and, if it follows, when the AR before it
(the entry just below) has been planned. An entry without data is done when
it is written.

The planner takes the oldest ready entry counted from the head of the ring.
The choice is registered, so it sees the ready entries of the cycle before,
and the entry being planned is left out of it. Completions of different
requests therefore leave in the order their data is complete, oldest first
among those ready, and the completions of one request leave in address order
because its ARs are planned in order. A read with a long memory latency holds
only its own slot and lines. An entry leaves the ring when it is planned, and
the head moves over planned entries one a cycle. Positions behind a late
entry at the head are reused only after it is planned. A port at MPS 512
issues 0.058 reads a cycle and keeps about 30 in flight, so the 64 positions let
such an entry be about 590 cycles later than the others before issue waits.

The planner reads the entry, then computes each completion of the AR (MPS and
RCB split, length, byte count, lower address) one cycle ahead of its launch.
A launch pushes the header into the formatter's four-entry queue and the line
run into the walker's two-entry queue. An RRESP error launches a CA or UR
header for the remaining bytes instead, and the rest of the AR and the later
ARs of the request are read and discarded. UR completions and zero-length
reads are answered from their entries without a line.

4.5.6 Read rate
~~~~~~~~~~~~~~~

The bound that the architecture sets on the six ``ib_read_rate`` settings is
given in the following table. Each port reads 512-byte reads at 90 % of its
link beat slots (0.52 beats per cycle), and a completion's link beats include
its 3-DW header. Half of the reads of every port go to each master. An
aligned read carries 8 R beats and holds 8 lines, an unaligned read 9 beats
and 9 lines, so a master can hold at most 64 aligned or 56 unaligned reads
(512 lines). The allowed hold is the longest time a read may keep its slot
and lines at that read rate.

============= ========= ================= ============= ============= =========
Settings      Reads     Link beats a read R beats a     Reads a cycle Allowed
                        (ports 0 to 3)    cycle of a    of a master   hold
                                          master                      (cycles)
============= ========= ================= ============= ============= =========
Mix 0         aligned   12, 10, 9, 9      0.84          0.106         607
Mix 1         aligned   10, 9, 12, 12     0.79          0.098         651
Mix 2         aligned   9, 12, 10, 10     0.82          0.103         624
Mix 0         unaligned 12.3, 10.3, 9, 9  0.94          0.104         537
Mix 1         unaligned 10.3, 9, 12.3,    0.87          0.097         580
                        12.3
Mix 2         unaligned 9, 12.3, 10.3,    0.91          0.101         556
                        10.3
============= ========= ================= ============= ============= =========

The mixes set MPS and RCB per port as follows: mix 0 is MPS 128, 256, 512,
512 with RCB 64, 128, 64, 128, mix 1 is MPS 256, 512, 128, 128 with RCB 128,
64, 128, 64, and mix 2 is MPS 512, 128, 256, 256 with RCB 64, 64, 64, 128.
The unaligned figures average the start offsets that the tests draw.

The hold was measured with the checker's counters (``+DMAR_STATS``) on seed 1
in the ``ib_read_rate`` tests, averaged over both masters, and is given in the
following table. It runs from AR to the read of the last line, and every
setting stays below its allowed hold.

============= ========= ======== ======== ========= ========
Settings      Reads     R busy   AR to    AR to     Hold
                        (%)      first R  last R    (cycles)
                                 (cycles) (cycles)
============= ========= ======== ======== ========= ========
Mix 0         aligned   72.7     443      450       555
Mix 1         aligned   72.6     431      438       592
Mix 2         aligned   72.7     433      440       563
Mix 0         unaligned 78.1     480      488       527
Mix 1         unaligned 79.6     449      458       553
Mix 2         unaligned 79.3     459      467       535
============= ========= ======== ======== ========= ========

The completion rates of the six ``ib_read_rate`` tests and of ``ib_read``
(MPS 256, 512, 512, 256 and RCB 64, 128, 64, 128 on ports 0 to 3) are given
in the following table, in percent of the link beat slots of each port, on
seed 1 (as in ``make test``) and seed 1001 (as in ``make test-seed2``). The
aligned sweep draws no random address, so its figures are the same on both
seeds.

============= ========= ==== ====== ====== ====== ======
Settings      Reads     Seed Port 0 Port 1 Port 2 Port 3
============= ========= ==== ====== ====== ====== ======
``ib_read``   aligned   1    100.00 99.52  99.56  100.00
``ib_read``   aligned   1001 100.00 99.56  99.49  100.00
Mix 0         aligned   1    99.99  100.00 99.59  100.02
Mix 1         aligned   1    100.00 100.02 99.99  99.99
Mix 2         aligned   1    100.02 99.99  100.00 100.00
Mix 0         unaligned 1    95.55  97.25  95.82  95.62
Mix 0         unaligned 1001 95.28  90.57  95.78  94.46
Mix 1         unaligned 1    99.30  96.84  99.40  99.32
Mix 1         unaligned 1001 98.49  98.89  99.99  98.58
Mix 2         unaligned 1    96.84  96.07  100.00 97.95
Mix 2         unaligned 1001 96.05  96.29  97.86  96.68
============= ========= ==== ====== ====== ====== ======

The seeds of the sweep that missed the target while the arbiter gave equal
turns per read, and the mix above the two R channels, are given in the
following table with the link credit in place. The mix of
``r13_unaligned_mix`` (MPS 512, 512, 512, 256, unaligned) asks 2.017 R beats
a cycle and has a ceiling of 89.3 % (Interface Specification, section 6.4).

============================ ==== ====== ====== ====== ======
Test                         Seed Port 0 Port 1 Port 2 Port 3
============================ ==== ====== ====== ====== ======
``ib_read_rate_unaligned_0`` 2002 96.01  96.84  95.62  95.10
``ib_read_rate_unaligned_0`` 2006 95.58  96.65  95.52  95.49
``ib_read_rate_unaligned_0`` 2018 96.95  96.61  95.65  95.20
``ib_read_rate_unaligned_0`` 2020 96.32  92.52  95.62  93.92
``ib_read_rate_unaligned_2`` 2014 96.77  97.14  99.19  98.39
``r13_unaligned_mix``        1    89.86  89.14  88.44  89.53
============================ ==== ====== ====== ====== ======

5 Outbound path
===============

5.1 trv_obreq
-------------

trv_obreq decodes s_axi requests and sends each outbound TLP to trv_ord on
the ``txr`` stream (one TLP at a time, ``txr_port`` and ``txr_np`` constant over
the TLP). It owns each port's completion pool (64 lines, linked free list
like the posted buffer), the tag tables and the timers. Released completions
arrive on ``rel``. The pool keeps the line chain of each completion whose
data it holds until the release, at most 128 per port, because trv_ord takes
such a completion (``cpl_end_ok``) only with room in its completion queue of
128 and releases every one it takes. Configuration accesses to ECAM bus 0 go
to trv_regs on ``cfg_req`` (valid and ready), and ``cfg_rsp_data`` is valid, with
``cfg_rsp_valid``, exactly one cycle after the request is taken. Outbound
configuration requests use the 3-DW header, and a non-posted TLP on ``txr`` is
always one beat of at most four DW.

The submodules are listed in the following table.

================== ==============================================================
Module             Job
================== ==============================================================
trv_obreq_decode   Two-stage decode of AR and AW against ECAM and the windows,
                   followed in trv_obreq by a decoded request queue (2 entries)
trv_obreq_rdissue  Read admission, tag request, MRd and CfgRd headers, local
                   answers
trv_obreq_rdpark   Read side queue (16 decoded requests)
trv_obreq_wr       Write admission, posted B queue (32), CfgWr, local answers
trv_obreq_wrpark   Write side queue (16 entries: configuration and root port
                   header writes with their data, writes answered locally with
                   their response, or runs of held posted B responses)
trv_obreq_parkroom Room of each wait class in a side queue
trv_obreq_wscan    Strobe scan of posted bursts into TLP segments
trv_obreq_wemit    Write buffer (16 beats), MWr emitter and the output
                   register of ``txr``, which also takes the read headers
trv_obreq_idord    Per-ID count and destination of owed responses, one per
                   channel
trv_obreq_tags     Per-port tag table, timers, read and configuration write
                   answer order
trv_obreq_pool     Per-port completion pool and line lists
trv_obreq_rresp    R channel, flush answers first
trv_obreq_bresp    B channel, flush answers first
================== ==============================================================

The first decode stage compares the ECAM bus with each port's secondary bus
and with the range above it up to the subordinate bus. In the same cycle it
picks the lowest port that claims the bus by either compare, and only then
chooses between a type 0 request (bus equal to that port's secondary bus,
device 0), an all-ones answer (that secondary bus, another device) and a
type 1 request. A higher port whose secondary bus lies inside a lower port's
range therefore receives no request for a bus of that range. The bound
assertion ``a_cfg_lowest_port`` checks the claim. The second stage holds the
decoded request in flops.

Each decoder is followed by a queue of decoded requests, which the issue
stage reads ahead of the decoder output when it is not empty. The second
decode stage never waits, because a request that the issue stage does not
take moves into the queue. The requests held by the two decode stages and
the queue together are limited to two, so the address channel is held
exactly as if the decoder stalled, and the queue always has room. The
address ready is computed from the held count and ``commit_pending`` only,
never from the issue stage's take in the same cycle, because the admission
checks behind that take are too deep to reach a port of the block. A stream
of requests on one address channel is therefore taken at two in three
cycles. While
``commit_pending`` is high the decoders take nothing new, and ``quiesce_ob``
rises at most two cycles after ``commit_pending`` even when a read waits
for a tag or for a completion that trv_tlrx holds back during the commit.
The queue is bypassed when empty, so it adds no cycle to the MMIO latency.

Each channel keeps, for each of the 256 AXI IDs, a count of responses owed
and their destination. A read port, the local answer queue
and, on the write channel, the posted B queue each answer in request order,
so responses of one ID stay in order as long as all that are owed come from
one destination. A decoded request that would break this is pushed
into its side queue instead of being admitted, whatever its kind. The side
queue picks its oldest entry that is the oldest of its ID and whose
destination matches, registers the pick, and offers that entry in the next
cycle ahead of the decoder, after checking it again. The check is made for
the port of the pick both running and stopped, and ``port_running`` selects
between the two last. The decoder waits in
every cycle in which the side queue has a turn, so the address ready and
the decoder's own admission never depend on the side queue's search. A pop
moves entries, so no turn follows a pop directly. A root port header read
shown to trv_regs keeps its turn until it is taken, and when it came from
the side queue, the side queue keeps its pick (``keep``).

A read to a running port is also parked when the port has no room for it,
that is no free tag, or fewer unreserved pool lines or R beats than the
read needs. The port's tag table gives ``read_free``, ``pool_avail`` and
``beat_budget`` from flops, and the decoded read is compared with them as
the tag table will compare it, so the decoder head moves on to the reads of
other ports. The side queue picks a read to a port only while the port has
room for it. The room is not checked again in the turn, so a turn is lost
when a configuration write takes the last tag in between, and the next pick
passes the read over. An entry that has found its port without room is
marked (``starved_reg``) until it leaves. While a marked entry, or one
without room, is free to leave by its ID, decoded reads to its port are
parked as well (``port_waiting``). The decoder sees a freed tag one cycle
before the side queue's turn, and without this rule a stream of new reads
would take every freed tag while the parked read waits. For this rule the
entries that would be free while their port runs are found from flops, and
the port's room is compared only with the largest block and beat needs among
them, so the room inputs and ``port_running`` reach the admission through one
compare. An entry parked
only for its ID that finds room holds back no decoded read, so it does not
draw the reads behind it to its port through the side queue.

Each side queue entry keeps the wait class that it counts against
(Torrevieja-RC Interface Specification, section 9.3) as a one-hot mask of
five bits, decided at the push from the same lookup and checks that decide
the push. An ID with parked entries gives their class (``check_mask``).
Otherwise the class is the
owed port when it differs from the request's destination, then the
request's own port for a read or configuration write to a running port,
then the other destinations. trv_obreq_parkroom counts the entries of each
class and the shared entries in use, and keeps one room flag per class in
flops (``class_room``). The flag is set while the class holds fewer than 2
entries or a shared entry is free, and a push is ready when the flag of its
class is set. The next state is worked out for a push into each class and
for no push, and the late push only selects one of them at the flops. The
pop and its mask are registered before they reach the counts, so an entry
frees its room one cycle after it leaves. The pop follows the tag search,
the write side turn and the removal, and would otherwise end in the room
flops. A read offered without room is still written into the free slot,
which stays invalid, so only the valid bits and the counts wait for the
ready. Every entry counts against exactly one class, and an entry that has
left is counted for one more cycle, so the 10 own and 6 shared entries bound
the queue at 16. A request without the room to park stays at the head of
the decoded request queue and holds it, so a hung port can fill only its
own entries and the shared ones.

Among the reads that wait for room, the side queue picks a read to a port
only while no older entry to the same port that is free by its ID lacks
room, so a large read is not passed over by smaller reads behind it.

The count table of a channel (trv_obreq_idord) is looked up once a cycle,
one cycle ahead, for the request that the channel offers next. trv_obreq
gives its ID (``next_id``), which is the second queued request when two are
queued, the decoder output behind a queued head, and otherwise the request
in the first decode stage. While a request is offered and not taken, its
own state is kept instead. Either follows the table's updates of the cycle,
so the admission reads the state of its ID from flops (``check_busy``,
``check_dest``). The side queue entries are compared with the same ID one
cycle ahead, and the result follows the push and the pop of the cycle, so
whether the ID is parked (``check_parked``) and its class come from flops as
well. The write side queue keeps the place of the ID's youngest entry
instead of the class, and reads the class, the room and the merge from that
entry. The bound assertions ``a_read_offered_state`` and
``a_write_offered_state`` compare these flops with the table and the
entries. Each side queue entry keeps its own copy of its
ID's state (owed responses or none, and their destination), taken from that
lookup when the entry is pushed and updated in every cycle from the table's
own updates: an admission of the ID sets it, and the response that leaves
the ID with nothing owed (``remove_last``) clears it. The copy is exact,
because no request of a parked ID is admitted except from the side queue
itself. A write that takes its W beats before it parks keeps the same copy
from its admission until the push. The side queue's check and pick
therefore start from flops.

Configuration writes and reads share each port's tag table. A configuration
write claims its port one cycle before it takes a tag there (``wr_claim_reg``),
and reads to that port wait while the claim stands, so neither channel's
admission depends on the other's request in the same cycle. A write needs no
pool lines or R beats, so its tag request is ready on the port's
``write_free`` alone.

A configuration write takes its tag before its CfgWr is queued toward the
port. From the decoder it takes the tag before its W beat, which goes
straight into the CfgWr. From the side queue it takes the tag one cycle or
more before the stored CfgWr enters the emitter. Until trv_obreq_wr queues
the CfgWr (``cfg_queued``), the tag table holds the tag's timer at zero and
keeps the write's answer at the head of the B order (``w_due_reg``,
``w_due_index_reg``). The timer therefore starts in the cycle the CfgWr is
queued, as a read's does in the cycle its header enters the header queue,
and a late W beat cannot time out a request that has not been sent. Only the
flush can answer the tag before then, and B never precedes the last W
handshake, which the bound assertion ``a_b_after_w_last`` checks for every
write of s_axi. Only one write at a time can wait, because trv_obreq_wr
admits nothing while it is in STATE_CONFIG or STATE_STORED.

A configuration write to a running port is also parked, with its W beat,
when the port has no free tag (``write_free`` of the port's tag table, from
flops). The side queue picks such an entry only while its port has a free
tag and checks that again in the turn, so a write that holds the claim of
its port always gets a tag (``a_write_claim_tag``), and neither the write
address channel nor the side queue's turn waits for one. A port whose tags
are all held by a device that does not answer therefore delays only the
IDs with configuration writes parked for it. A read can take a freed tag in
the cycle before the write's claim, and the write then waits for the next
one.

A write that is not posted takes its W beats when it is parked, so the W
channel, which carries no ID, keeps moving for the writes behind it. A
configuration or root port header write keeps its data DW and strobes in
the entry, and a write answered locally keeps only its response. Its wait
class is decided at its admission and kept with the write
(``wait_mask_reg``) until the push, which comes with the last W beat. No
other write is pushed in between, and a pop only frees room, so the room
found at the admission still holds at the push. A parked root port header
write that leaves is shown to trv_regs from a stored state and answered
through the local answer queue, like one that was never parked.

The write side admission reads the room flags of trv_obreq_parkroom
(``class_room``) for each destination code that the order table's lookup
can return, because the lookup comes last. A code that names a port other
than the write's destination gives the flag of that port. Any other code
gives the flag of the write's own port for a configuration write to a
running port, and the flag of the other destinations otherwise. A write
whose ID has parked entries takes their class, whose room
trv_obreq_parkroom gives directly (``check_room``).

A held posted write is admitted into the emitter like any other, but its
entry in the posted B queue is marked. Its run is pushed in the next cycle
from registers (``run_push_reg``), because the admission is too deep to
reach the side queue entries in the same cycle. The side queue then looks
the ID up again from its own entries, and the write joins the youngest
entry of its ID when that is a run of the same ID with room, or starts a
new run in the class decided at the admission. The write is in
STATE_SCAN in that cycle, so no other write is decided before the push. A
run that gave its last B in the cycle of the admission has left by then,
and the write, which took the run's class, takes the entry that the run
frees in that cycle.

When the marked entry reaches the head with its burst finished, it moves
one count to the oldest run of its ID in the write side queue that still
waits for the TLPs of a joined write, instead of answering. The count is
registered on its way (``credit_valid_reg``), so the search for the run
starts from flops. The run cannot leave meanwhile, because the write is
still pending in it. A run answers on B once nothing older of its ID is
owed, and its B beats are not counted for the ID. Bursts finish in write
order (``posted_done``, at most one per cycle), which lets one counter
serve the whole posted B queue.

The tag table follows each read at the arrival of its completions. An
arrival counts the completion in ``queued_reg`` until its release, and
checks its byte count and lower address against the bytes still owed
(``remain_reg``, ``next_addr_reg``). The completion ends the read when its
status is not SC, when either field is wrong, or when it carries the last
bytes, which trv_tlrx marks in FINAL from its header flops. The tag then sets
``arrived_reg``, which stops its timer and clears it from ``tag_pending``, so
a repeated completion is unexpected from the next cycle on.
``ended_error_reg`` keeps whether it ended with an error. A completion that
continues the read has the expected lower address, so the bytes owed and the
next address move by its length alone and are computed from the entry. No
completion of the tag arrives after the one that ended the read, and
completions are released in arrival order, so the read is answered at the
release that leaves ``queued_reg`` at zero with ``arrived_reg`` set. A tag is
retired only with ``queued_reg`` at zero, so every release is for the
generation that its completion arrived for.

The read is answered with the error response, and CPL_ERR logged, when the
completion that ended it had an error. A poisoned completion, or one whose
data was lost from the pool, marks the read, which is answered with the
error response at its last release.

The arrival and the release read the entry of their tag through a decode of
the tag index and an AND-OR over the tags, not through multiplexers on the
index bits, so that the index inputs drive few gates. A release updates the
state of its tag in the cycle it is taken. The link of its chain behind the
tag's tail, the return of the chain of a released completion that is no
longer expected (dead free) and ``ev_cpl_err`` leave the tag table from
flops one cycle later, because the tag state that decides them is picked by
the released tag. The pool therefore writes the next pointer of the link one
cycle later than it receives the chain. The R channel reads the lines of a
tag only after its answer, which comes a cycle after the last release at the
earliest, and then takes one more cycle to register the head, so it never
reads a pointer still to be written (``a_link_before_read``). A dead chain
returns to the free list a cycle later, which the reserved pool lines
already cover, so a contained port whose last holding is such a chain
reaches CONTAINED a cycle later. CPL_ERR is logged a cycle later.

The completion timer of each tag counts quarter periods of
COMPLETION_TIMEOUT while the tag is allocated, unanswered and without
``arrived_reg``, and for a configuration write only once its CfgWr is
queued. The search for an expired tag is registered
(``expired_found_reg``, ``expired_index_reg``, and the same pick one-hot in
``expired_pick_reg``). It takes in a tag that expires at the current tick
and leaves out the tag being tried, so in the usual case the timeout fires
in the cycle in which the tag's age reaches its limit, as an unregistered
search would. The lowest expired tag is found both without and with the
tick, and the tick only chooses between the two. The bytes owed and the next
address of the pick are copied beside it (``expired_remain_reg``,
``expired_next_addr_reg``) as they stand after the arrival of the search
cycle, and ``a_expired_copy`` checks that they equal the entry. The pick is
checked again against its own state in the firing cycle, because an arrival
or the flush may have reached it meanwhile, and a completion that ends the
tag and arrives in the firing cycle still wins. An arrival comes one cycle
after the eop beat is accepted, so the timeout at the pins is the cycle
before ``trig_cto`` rises (section 6). ``trig_cto`` depends on the arrival
inputs through a 5-bit compare of the tag with the pick and equality
compares of the byte count and lower address with the copies, besides the
status and FINAL, and drives only the port. The tag table applies the same
timeout through its own end test of the arrival (``tag_timeout``, checked
against ``trig_cto`` by ``a_timeout_agrees``) to ``answered_reg`` and
``cool_reg``. The age and the answer fields of an expired pick are written
even when a completion wins, because the age of an arrived tag is not used
and every answer writes its fields.

The flush answers every unanswered tag, including one whose last completion
has arrived and waits in trv_ord for earlier writes. Its completions are
still counted as expected and are freed at their release without an
answer.

Read answers leave a port in allocation order through a queue of tag
indexes, and the tag table shows the read behind the head beside the head
(``rq_next_valid``, ``rq_next``). Like every write tag, every read tag
records the read queued after it, and ``rq_second_reg`` holds the read
behind the head. A pop loads it from the record of the read it replaces,
or from the allocated tag when that tag joins a queue left with one entry.
``a_read_order_second`` checks it against the queue.

trv_obreq_rresp takes one answer at a time from the heads of the port
answer queues and the local answer queue, flush answers first, and sends
all its beats before it takes the next, except for a flush. The beats pass
the stages given in the following table.

=============  ===================================================================
Stage          Contents
=============  ===================================================================
Answer         The answer being sent, loaded from the granted queue head or the
               read behind it. It issues one beat a cycle and reads that beat's
               line from the port's pool in the same cycle.
Paused answer  An answer set aside for flush answers, with its beat count, line
               and offset after its last issued beat
Pool output    The issued beat, whose data the pool holds until its next read
Output queue   Two entries of whole beats, data included. The head drives R.
=============  ===================================================================

Every output of the unit comes from a flop. The unit is laid out alone
with port delays on both sides (Torrevieja-RC Layout, section 2), and a
path from an input to an output there has too little setup budget for its
logic and the hold delay that the port clock spread asks of it. A beat is
therefore issued only while the pool output and the output queue together
hold fewer than three beats, counted from flops, so the pool read, the
queue pops and the line frees never depend on ``s_axi_rready``. A beat that
finds the queue full waits at the pool output, and no read of the unit is
issued until it moves. While ``s_axi_rready`` is high a beat is issued,
moved into the queue and taken in every cycle. The first beat of an answer
is on R three cycles after the answer reaches the head of its queue.

An answer is an answer of a flush when it comes from the queue of a port
whose ``flush`` is high. When such an answer waits and the answer being
sent comes from another queue and is not one of a flush, the answer being
sent moves to the paused stage at the end of that cycle, after the beat
that it issues in the cycle, and the flush answer is loaded in its place.
An answer that issues its last beat in that cycle is not paused. It is
popped as usual and the flush answer is loaded through the normal grant, so
no answer is ever paused with no beats left. An answer can be paused before
its first beat when R is held. The paused answer stays at the head of its
queue, so nothing is popped or freed for it, and its queue is left out of
the grant until it is loaded back (``a_r_paused_not_granted``). Only flush
answers are taken while it waits. It is loaded back, exactly where it
stopped, in any cycle in which the answer stage is empty or ends its answer
and no flush answer waits. Its ID differs from
theirs, because an ID owes responses to one source at a time until its last
R beat is taken (Interface Specification, section 9.3). A flush answer is
never paused, and at most one answer is paused at a time.

The flush rises one cycle before its answers are seen at the queue heads,
so the answer being sent issues beats in that cycle and in the cycle in
which it is paused. Beats are issued only while the stages hold fewer than
three, so at most three beats of the paused answer are still in the pool
output and the output queue when it moves, and they leave R ahead of the
first flush answer.

The port of the paused answer can be contained while it waits. Its flush
changes nothing for the paused answer, whose answer was decided at its last
completion, before the trigger, and which ends with its data and its RLAST
in place. The flush answers of that port follow it in the queue and are
taken as soon as it ends. The same holds when the port is contained first,
while its own answer is being sent, and another port is contained later.

In the cycle in which the answer being sent ends, its port offers the read
behind the head instead of the head, which is popped in that cycle. The
answers of one queue therefore follow each other with no cycle between
them, one beat slot each for single-beat answers, while ``rq_pop`` still
comes from flops. A pop in the cycle of the grant would have made
``rq_pop`` depend on ``rq_valid`` within the cycle. Flops pick the head or
the read behind it for each port ahead of the grant multiplexer, so the
grant does not wait for the pick. The pause and the resume are decided
from ``flush_any``, not from the grant, and the paused answer enters the
answer registers behind the grant multiplexer, to keep both off the paths
from ``rq_valid`` and ``pool_rd_data``. Yosys with generic gates gave these
paths a depth of 30 and 6 gates when the pause was added. The resume in the
cycle that ends an answer adds only a term from flops. The offer of the read
behind the head replaces the mask of the current port by a multiplexer that
flops select. Neither has been measured again, and the unit has not been
laid out again since then.

The unit testbench gives the figures in the following table, with
``s_axi_rready`` high, counted in cycles from containment cycle 0 of the
port named. The flush rises in cycle 1 (surprise link-down) unless stated.
In the paused cases port 2 is contained after ten beats of an answer of
port 1, and port 1 is contained the given number of cycles after port 2.

============================================================ ======== ==========
Case                                                         Port     Last RLAST
============================================================ ======== ==========
32 one-beat reads behind a 64 or 256-beat answer             Flushed  36
31 one-beat reads and one of 33 beats                        Flushed  68
31 one-beat reads and one of 33 beats, flush in cycle 3      Flushed  70
64-beat answer paused, port 1 at -6 to 75                    Port 2   36
64-beat answer paused, port 1 at -6 to 75, end of the answer Port 2   85
33-beat answer and 31 reads paused, port 1 at 3 to 75        Port 1   35 to 82
33-beat answer and 31 reads paused, port 1 at -6 and 0       Port 1   91, 85
============================================================ ======== ==========

5.2 Transmit queues and trv_fc
------------------------------

Each port's transmit side is one trv_ord_tx, which contains the class queues
(trv_ord_tx_queue) and the scheduler, beat reader and output FIFO. The
posted and completion queues keep their beats in rings (64 and 32 lines)
with a descriptor FIFO beside each. Every non-posted request is one beat,
which is kept in one of eight slots, and a FIFO beside them holds its
credits and its place behind the posted TLPs. Posted writers (trv_obreq and
the peer ports) take the posted ring one TLP at a time.

The two rings and the non-posted slots share one RAM of 128 lines, at lines
0 to 63 (posted), 64 to 71 (non-posted) and 96 to 127 (completion). The
beat reader reads one class at a time, so only writes can meet. A
non-posted request takes the write port from a posted beat of the same
cycle, which waits for the next. A completion beat goes before the posted
side (a posted beat or a non-posted request), and the posted side that it
held back has the write port in the next cycle, so under contention each
gets at least every other cycle. That turn is a flip-flop, so that
``txc_ready`` does not depend on the posted writer arbitration.

A class is eligible when its head TLP is fully buffered and trv_fc raises
``tx_ok`` for it. trv_ord shows the head of each class on ``tx_head_valid``
(bit 0 posted, bit 1 non-posted, bit 2 completion) and its data credits on
``tx_need_*``, and consumes credits with ``tx_consume_valid`` in the cycle a
TLP is started (one header credit and ``tx_consume_data`` data credits of
``tx_consume_class``).

The shared ``txr`` stream enters each port through a one-entry skid buffer.
``txr_ready`` is the empty flag of the addressed port's buffer, a flip-flop,
so it does not wait on the posted writer arbitration. A beat that the class
queues refuse is held in the buffer and offered again before the port takes
another one, and a beat for a port whose buffer is empty goes straight to
its queues. A refused beat waits in the buffer instead of on the stream,
so beats for the other ports can pass it.

A started TLP is read one beat per cycle into a three-entry output FIFO that
feeds ``m_tx``. The room check counts the beat in the read stage but not the
one leaving on ``m_tx`` in the same cycle, which keeps ``m_tx_ready`` off the
read path, and three entries are the fewest that still stream one beat per
cycle under it. ``tx_stop`` acts on the output stage in the cycle it rises.
From then on only a nullified eop beat is presented, and only while a TLP is
in progress, and every other beat left in the output FIFO is dropped. The
ring lines of a cut TLP are returned at once. ``flush`` or a low ``running``
also drops each class head as it appears and takes every TLP offered to the
port without storing it.

trv_fc keeps, per class, a register of the data room left under the link
partner's limit after the credits consumed up to the present cycle, and a
register of the header check, so ``tx_ok`` depends on ``tx_need_*`` through
one subtraction and a compare. A raised limit is therefore used from the
cycle after it arrives. A class whose limit falls, or that stops being
infinite, is held for one cycle, and so is every class in the first cycle of
``link_up``. With steady limits ``tx_ok`` follows the credit rule of the
Torrevieja-RC Interface Specification, section 4.2, in every cycle, which
the bound assertion ``a_gate_exact`` checks.

trv_fc returns receive credits on the ``rxfc_*_inc`` outputs. In the first
cycle after ``link_up`` rises it emits the full advertisement (32 PH, 272 PD,
32 NPH, 64 NPD) as one increment, and after that every credit freed inside
the block.

trv_fc counts, per class, the consecutive cycles in which the class head is
valid and held, because ``tx_ok`` is low or because the link controller is
not taking the beat presented on ``m_tx`` (``m_tx_valid`` high and
``m_tx_ready`` low). A cycle in which the head is not held starts the count
again, so a link that still takes beats, however slowly, does not trip the
trigger through its ready. The timer expires (cycle 0 of the trigger) in the
cycle in which a head has been held for STALL_TIMEOUT + 1 consecutive
cycles, and ``trig_txstall`` pulses in the next cycle, once per wait. A
STALL_TIMEOUT of 0 disables it.

5.3 Size of trv_ord
-------------------

Most of trv_ord is the per-port epoch counters (128 counters of 9 bits, each
with four update terms), the flip-flop queues of trv_ord_rx and the 512-bit
datapath of the transmit side. The cells of trv_ord are given in the
following table, summed over the four copies of each submodule, for the RTL
of main commit dfb7d62, after the completion words and the non-posted
request beats moved into RAMs (commit 86c7a77), and for this RTL, in which
the transmit rings also share one RAM and the completion queue has 128
entries. They were counted by ``make area``, which runs the Yosys generic
synthesis with the hierarchy kept and no technology mapping, so a cell is a
generic gate or flip-flop and each register file macro counts as one cell.
The counts rank the submodules but are not ASAP7 cells, which ``make synth``
reports (Torrevieja-RC Synthesis, section 4).

================================  ======  =======  =======  =======  ==========  ==========  ==========
Submodule                         Copies  Cells    Cells    Cells    Flip-flops  Flip-flops  Flip-flops
                                          dfb7d62  86c7a77  now      dfb7d62     86c7a77     now
================================  ======  =======  =======  =======  ==========  ==========  ==========
trv_ord_rx, own logic             4       75994    48186    64467    19484       10416       15440
trv_ord_epoch                     4       42644    42592    42592    4792        4792        4792
trv_ord_peer with its FIFO        4       25799    25799    25799    6940        6940        6940
trv_ord_tx, own logic             4       12792    10236    6650     2716        2204        2204
Transmit output FIFO              4       10472    10472    10472    6248        6248        6248
trv_ord_tx_queue, own logic       4       10964    11112    13308    324         348         352
Non-posted FIFO                   4       9016     1336     1336     4724        628         628
Posted descriptor FIFO            4       11322    11344    11170    3684        3684        3684
Completion descriptor FIFO        4       9480     9480     9480     3028        3028        3028
Arbiters, RAM wrappers, top       1 to 4  1967     1975     1943     53          53          53
Total                                     210450   172532   187217   51993       38341       43369
================================  ======  =======  =======  =======  ==========  ==========  ==========

Moving the completion words into a RAM (section 4.3) removes 9,068
flip-flops from trv_ord_rx, net of the copy of the last word written, and
the multiplexers that read them. The non-posted request beats (section 5.2)
remove 4,096 flip-flops from the non-posted FIFO and 512 from trv_ord_tx.
The shared transmit RAM replaces the multiplexer between the two rings in
trv_ord_tx with one on the write data in trv_ord_tx_queue. The register
file macros of trv_ord go from 88 to 96 with the completion words (two per
port) and then to 64 with the shared transmit RAM (eight per port instead
of sixteen). The completion queue of 128 entries adds 5,024 flip-flops to
trv_ord_rx, nearly all of them the release metadata of its further 96
entries, and keeps two macros per port. The small changes in the epoch
counters and the posted descriptor FIFO come from the mapping alone,
because their RTL did not change.

6 Containment
=============

Each trv_ctn drives the control outputs given in the following table. Every
output except ``tx_stop`` comes from a flop. The port ``link_disable`` of the
block is also forced high while ``rst_n`` is low (section 2.3), and
trv_tlrx reads the flop.

============= ==============================================================
Output        Meaning
============= ==============================================================
running       State is RUNNING
tx_stop       Stop starting TLPs and nullify a TLP in progress
rx_discard    State is not RUNNING: drop receive TLPs
flush         State is CONTAINING: answer or drop everything owed
link_disable  Hold the link down
state         CONTAINED, RUNNING or CONTAINING
cause         Trigger that started the last containment (sticky)
trig_seen     Every trigger seen this cycle, enabled or not
contain_event One-cycle pulse on entry to CONTAINING
============= ==============================================================

``tx_stop`` is the OR of its register and an enabled ERR_FATAL,
ERR_NONFATAL, malformed or transmit stall trigger while the port is
RUNNING. These four triggers leave flops, so the transmit stream stops in
the cycle they arrive while the state register follows one cycle later. The
completion timeout comes from the tag search in trv_obreq and link-down from
the ``link_up`` pin, so both take the registered path to keep deep logic and
an input pin off the transmit outputs. trv_tlrx raises its triggers from the
first cycle in which the eop beat sits in its line stage, so a tail line or
a stall never delays them. The resulting cycles, counted from cycle 0 as
the Torrevieja-RC Interface Specification defines it in section 11, are
given in the following table.

===================================== ============== ============ ===============
Trigger                               At trv_ctn     Transmit     Receive
                                                     stopped      discarded
===================================== ============== ============ ===============
ERR_FATAL, ERR_NONFATAL, malformed    2              2            3
Completion timeout                    1              2            2
Transmit stall                        1              1            2
Surprise link-down                    0              1            1
===================================== ============== ============ ===============

While ``rx_discard`` is high, trv_tlrx handles the receive stream in one of
two ways, chosen by ``link_disable`` as given in the following table.

============ ==================================================================
link_disable Receive stream
============ ==================================================================
High         Drained. Every beat is taken and ignored, and no TLP returns
             credits.
Low          Each TLP is parsed and dropped whole at its eop. A posted TLP
             returns its credits at eop and a non-posted TLP gets a DROP
             descriptor. Nothing is stored, logged or triggered.
============ ==================================================================

Parsing with the link enabled covers a TLP that the drive sends after
link-up and before the commit, whose credits would otherwise stay lost
while the link is up. Whether a TLP is dropped is decided at its sop and
held with its header, so a TLP that has begun before the commit is dropped
whole, and the next one is processed. ``link_disable`` rises with
``rx_discard`` on a trigger, so a TLP in progress at cycle 3 is cut by the
drain. trv_tlrx then returns its posted credits at once, and a cut
non-posted TLP returns none, because the advertisement restarts at the next
link-up. A peer write toward a port that is not running is dropped by the
receiving port's trv_tlrx, or by trv_ord_peer when the target stops after
routing, and its credits return to the receiving port at that disposal.

``trv_ctn_stop_chk`` checks the specification's bound at the pins for every
trigger. ``owed_idle`` is the AND of the ``idle`` outputs of trv_tlrx,
trv_ord, trv_dmar and trv_obreq for the port. Each is high when that unit
owes the port nothing and holds none of its buffer lines.
