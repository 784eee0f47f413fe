==========================================
Torrevieja-RC Interface Specification
==========================================

1 Design
========

Torrevieja-RC is a PCI Express 5.0 root complex with four x4 root ports. Each
root port faces a data link layer controller (DLL) through a 512-bit TLP
stream in each direction. CPU requests enter on one AXI4 slave (``s_axi``),
device DMA leaves on two AXI4 masters (``m_axi0``, ``m_axi1``) interleaved on
4 KB, and software controls the block through an APB4 slave. Every port is
synchronous to ``clk`` (425 MHz). ``rst_n`` is a synchronous active-low reset.

This document states what is seen at the ports. It is the specification the
reference model and the tests are written from. The internal structure is
described in the Torrevieja-RC Microarchitecture document and the inbound
ordering implementation in the Torrevieja-RC Ordering Engine document.

2 Ports
=======

Per-port signals are packed vectors, port 0 in the least significant
position. ``P`` is the number of ports (4). The ports are listed in the
following table.

================== ====== ============= ==================================================
Signal             Dir    Width         Description
================== ====== ============= ==================================================
clk                in     1             Core clock
rst_n              in     1             Synchronous reset, active low
s_rx_valid         in     P             Receive beat valid
s_rx_ready         out    P             Receive beat accepted
s_rx_sop           in     P             First beat of a TLP
s_rx_eop           in     P             Last beat of a TLP
s_rx_data          in     512 P         Receive beat
s_rx_last_dw       in     4 P           Index of the last valid DW on the eop beat
m_tx_valid         out    P             Transmit beat valid
m_tx_ready         in     P             Transmit beat accepted
m_tx_sop           out    P             First beat of a TLP
m_tx_eop           out    P             Last beat of a TLP
m_tx_data          out    512 P         Transmit beat
m_tx_last_dw       out    4 P           Index of the last valid DW on the eop beat
m_tx_nullify       out    P             On the eop beat: discard this TLP
rxfc_ph_inc        out    8 P           Posted header credits freed this cycle
rxfc_pd_inc        out    12 P          Posted data credits freed this cycle
rxfc_nph_inc       out    8 P           Non-posted header credits freed this cycle
rxfc_npd_inc       out    12 P          Non-posted data credits freed this cycle
txfc_ph_limit      in     8 P           Link partner posted header credit limit
txfc_pd_limit      in     12 P          Link partner posted data credit limit
txfc_nph_limit     in     8 P           Non-posted header credit limit
txfc_npd_limit     in     12 P          Non-posted data credit limit
txfc_cplh_limit    in     8 P           Completion header credit limit
txfc_cpld_limit    in     12 P          Completion data credit limit
txfc_inf           in     6 P           Infinite flags: PH, PD, NPH, NPD, CPLH, CPLD (bit 0 to 5)
link_up            in     P             Data link layer up
link_disable       out    P             Hold the link down
s_axi_*            slave  AXI4          CPU requests and ECAM, 512-bit data, 48-bit address, 8-bit ID
m_axi0_*           master AXI4          DMA to memory, 512-bit data, 64-bit address, 6-bit ID, 16-bit user
m_axi1_*           master AXI4          As m_axi0
s_apb_*            slave  APB4          Control, 16-bit address, 32-bit data
irq_err            out    P             Error interrupt level per port
irq_intx           out    4 P           INTA to INTD levels per port (bit 4p is INTA of port p)
================== ====== ============= ==================================================

The AXI4 channels carry the usual signals (``awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``,
``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``,
``bready``, and the same for reads). ``s_axi`` also has ``awlock`` and ``arlock``,
and the masters have ``awuser`` and ``aruser`` instead. Region, QoS and
``wuser`` are not used.

2.1 Port timing
---------------

Every port but ``clk`` is timed against ``clk`` at the register of the SoC
that launches or captures it, not against ``clk`` at the block's own pin. The
SoC clocks these registers from the same balanced tree as the block, so their
clock arrives after an insertion delay that lies between the smallest and
the largest insertion delay of the block's registers at the same corner.
For setup the block is timed at the slow corner with the largest of these at
a launching register and the smallest at a capturing register, and for hold
at the fast corner with the reverse. The port delays are given in the
following table, in ps from the clock edge at that register.

===================  ==========  ==========
Ports                Max (ps)    Min (ps)
===================  ==========  ==========
Inputs, ``rst_n``    700         50
Outputs              700         50
===================  ==========  ==========

An input delay is the time from the clock edge at the launching register to
the change at the block's pin. An output delay is the time that the SoC
needs from the block's pin to its capturing register. An output launched by
a clock edge therefore settles 700 ps before the next edge at the capturing
register, and does not change earlier than 50 ps before the launching edge
there.

3 TLP Streams
=============

3.1 Format
----------

A beat moves when valid and ready are both high. A TLP starts in DW 0 of its
sop beat and occupies consecutive DWs. DW i of a beat is ``data[32i+31:32i]``.
A header DW holds its value as the PCI Express Base Specification writes it
(bit 31 is bit 7 of header byte 0). The payload follows the header directly,
with no padding, and the payload byte at bus address A sits in byte lane
``A mod 4`` of its DW. On the eop beat ``last_dw`` is the index of the last DW
of the TLP, and DWs above it are don't care. A TLP of one beat has sop and
eop together. This is the layout cocotbext-pcie gives when its TLP byte image
is cut into 64-byte beats. TLP prefixes and ECRC are not carried (TD must be
0).

3.2 Receive
-----------

``s_rx_ready`` is high whenever the block can take a beat. It is low in reset
and may be low for any number of cycles. The block does not require a gap
between TLPs and takes one beat per cycle at most. Once the DLL presents a
beat, it must hold every ``s_rx`` signal of that beat unchanged until the beat
is taken, the don't-care DWs above ``s_rx_last_dw`` included.

3.3 Transmit
------------

Once a TLP has started, the block presents its next beat in every cycle
until eop, so ``m_tx_valid`` stays high from sop to eop while ``m_tx_ready`` is
low. A TLP is only ended early by containment (section 11). It then ends
with a beat carrying ``m_tx_eop`` and ``m_tx_nullify``, and the DLL must
discard the whole TLP. ``m_tx_nullify`` is low on every other beat. From the
cycle in which containment stops the port's transmit, a presented beat that
has not been taken is withdrawn (``m_tx_valid`` falls) when its TLP has not
started, and is replaced by the nullified eop beat when it has. While
``link_disable`` is high the DLL must take every beat presented to it and
discard it, because its link is held down. A DLL that had stopped taking
beats therefore releases the nullified eop beat of a contained port.

4 Flow Control
==============

4.1 Receive credits
-------------------

The block advertises credits by increments. In the first cycle after
``link_up`` rises it returns the full advertisement in one increment, given
in the following table, and afterwards it returns credits as the block frees
them. The DLL's credits allocated for a class are the sum of the increments
since ``link_up`` rose. Completion credits are infinite, and the DLL advertises
them as such.

========= ============ ===========================================
Class     Advertised   Backed by
========= ============ ===========================================
PH        32           Posted descriptors
PD        272          128-line posted buffer, up to two lines lost per TLP
NPH       32           Non-posted queue
NPD       64           Non-posted data, discarded after the header
CPLH      infinite     Completion space reserved at request issue
CPLD      infinite     As CPLH
========= ============ ===========================================

A TLP returns the credits it took, whatever its outcome. A posted TLP's
credits (one PH, and PD equal to its length field in DW divided by 4 and
rounded up) return after the TLP has been disposed of. A write to memory is
disposed of when its last line has been read from the posted buffer for the
W channel, which can be before its AW or last W handshake on ``m_axi``. A
peer write is disposed of when it has been copied to the peer port, and a
dropped TLP when it is dropped. A non-posted TLP's credits (one NPH,
and NPD, for a TLP with data, counted the same way) return when it leaves
the non-posted queue. A malformed non-posted TLP also passes through that
queue, without any other effect, so its credits return behind those of the
non-posted TLPs received before it. A prefixed TLP is counted in the class
of the header that follows its prefix.

The two exceptions are the following.

* A TLP whose Fmt and Type name no class, such as one with Fmt 101, 110 or
  111, returns no credits.
* A TLP that a port receives or discards while its ``link_disable`` is
  high, from a trigger until its link is down, need not return its
  credits, because the advertisement starts again at the next link-up.

Every other TLP discarded by containment returns its credits at its
disposal, as a dropped TLP does. This holds for a TLP received after
LINK_CTRL.EN is set and before the commit that makes the port RUNNING (a
message sent by the drive right after link-up, for example), and for a
peer write toward a port that is not RUNNING, whose credits belong to the
port that received it.

All increments are zero while ``link_up`` is low. A receiver that checks the
block (the DLL model) must flag any TLP the DLL sends beyond its credits as
an error of the DLL.

4.2 Transmit credits
--------------------

``txfc_*_limit`` are the link partner's credit limits, modulo 256 for headers
and 4096 for data, as UpdateFC carries them. A set ``txfc_inf`` bit marks a
class as infinite. The block counts credits consumed per class from the rise
of ``link_up`` and starts a TLP only when ``(limit - consumed - needed) mod 2^N``
is at most ``2^(N-1)`` for both header and data (N is 8 or 12). A TLP without
data needs no data credit.

5 Links
=======

``link_disable`` is high in reset and while the port is contained or
containing with its link enable bit clear. Bring-up and recovery are one
sequence:

1. Program the port's shadow registers (section 12).
2. Set LINK_CTRL.EN of the port. ``link_disable`` falls.
3. Wait for ``link_up``.
4. Commit the port. The port enters RUNNING.

A commit while ``link_up`` is low leaves a contained port contained. ``link_up``
falling while the port is RUNNING is a surprise link-down (section 11).
Transmit credit counters restart at every rise of ``link_up``.

6 Inbound Requests
==================

6.1 Routing
-----------

Each received TLP is checked completely (section 6.2) before it is acted on.
It is then routed as given in the following table. The Requester ID of a
port is bus 0, device equal to the port number, function 0.

============================================= ===============================================
TLP                                           Outcome
============================================= ===============================================
MWr to memory                                 Written through m_axi (address bit 12 picks the master)
MWr inside the port's MSI window              Written through m_axi after every earlier write (section 8)
MWr inside the receiving port's own memory    Dropped and logged (UNSUP_REQ)
or prefetchable window
MWr inside another port's memory or           Copied to that port's transmit stream when peer-to-peer
prefetchable window                           is enabled on the receiving port and the target port is
                                              running, otherwise dropped and logged (P2P_DROP)
MWr while the port's Bus Master Enable is     Dropped and logged (UNSUP_REQ)
clear
MRd while the port's Bus Master Enable is     Answered with a UR completion, no memory access,
clear                                         logged (UNSUP_REQ)
MRd (3 DW or 4 DW)                            Read through m_axi, answered with CplD (section 6.4)
MRd with length 1 and first byte enables 0    Zero-length read: answered with one CplD of one DW, byte count 1, no
                                              memory access, after every earlier write
Cpl, CplD for an outstanding tag of the port  Ends the outbound request (section 10)
Cpl, CplD otherwise                           Dropped, logged as unexpected (UNEXP_CPL)
ERR_COR, ERR_NONFATAL, ERR_FATAL              Source ID logged, the two uncorrectable kinds trigger containment
                                              when enabled
Assert_INTx, Deassert_INTx                    INTx level of the port changes after every earlier write
PM_PME                                        Logged (PME)
Other messages                                Dropped and counted (MSG_OTHER)
I/O, configuration, atomic, locked read,      Posted: dropped and logged (UNSUP_REQ). Non-posted: answered
vendor and other request types                with a UR completion, no memory access, logged (UNSUP_REQ)
============================================= ===============================================

A memory write is routed by the first rule that applies in this order:
the checks of section 6.2, Bus Master Enable, the MSI window, the receiving
port's own windows, the other ports' windows, and memory. A read that passes
the checks is answered with a UR completion when Bus Master Enable is clear,
and also when it hits any port's window, because it is then a peer-to-peer
non-posted request. Both cases are logged (UNSUP_REQ).

Bus Master Enable is bit 2 of the command register in the port's root port
header (section 12.3) and is taken from the active set, so it changes at a
commit. It covers memory requests only. Messages, including INTx and the
error messages, and completions are handled the same way whatever its
value. MSI and MSI-X writes are memory writes and are dropped while it is
clear.

Windows are inclusive ranges. The memory window is
``[MEM_BASE << 20, (MEM_LIMIT << 20) | 0xFFFFF]`` in the 32-bit space, the
prefetchable window is the same on 64-bit addresses, and the MSI window is
``[MSI_BASE << 12, (MSI_LIMIT << 12) | 0xFFF]``. A window whose base is above
its limit is closed.

6.2 Checks
----------

A TLP that fails a check is dropped whole, its credits are returned, and the
event is logged with the TLP's header in the first-error header log. The
checks are given in the following table in priority order.

====================================================== ==================== ==============
Check                                                  Event                Containment
====================================================== ==================== ==============
Fmt/Type not defined, TD set, prefix present           MALFORMED            malformed
Header and payload length against the beats received   MALFORMED            malformed
Payload larger than the port's maximum payload size    MALFORMED            malformed
Request crosses a 4 KB boundary                        MALFORMED            malformed
Byte enables invalid (LBE zero with length above 1,    MALFORMED            malformed
LBE non-zero with length 1, non-contiguous FBE or LBE
with length 2 and above when contiguous is required)
Requester ID bus outside secondary to subordinate      BUS_RANGE            none
Poisoned (EP set) memory write or message with data    POISONED             none
====================================================== ==================== ==============

A TLP logs the event of the first check it fails and no other event. The
bus range check applies to requests and messages alike, so a poisoned MWr or
MsgD from outside the range logs BUS_RANGE alone, and an unsupported request
from outside the range logs BUS_RANGE, not UNSUP_REQ. A non-posted request
that fails the bus range check is answered with a UR completion.

Every non-posted request with data (IOWr, CfgWr and the atomics) is
unsupported. Inside the bus range such a request is logged as UNSUP_REQ and
answered with a UR completion whether or not EP is set, and POISONED is not
logged for it. A poisoned CplD is not dropped here. It ends its request with
the error response (section 10).

6.3 Posted writes to memory
---------------------------

A posted write becomes one AXI write burst on the master chosen by address
bit 12. A write never crosses 4 KB, so it never spans both masters. The AW
and W fields are given in the following table.

========== =====================================================================
Field      Value
========== =====================================================================
AWID       Port number
AWADDR     TLP address with bits 5:0 cleared
AWLEN      Number of 64-byte blocks the payload touches, minus one
AWSIZE     6 (64 bytes)
AWBURST    INCR
AWCACHE    4'b0011 (normal, non-cacheable, bufferable)
AWPROT     3'b000
AWUSER     Requester ID of the TLP
WDATA      Payload in address lanes (byte at address A in lane A mod 64)
WSTRB      Bytes written: the payload range, less the bytes that FBE and LBE clear
========== =====================================================================

A BRESP other than OKAY is logged (BRESP_ERR). A posted write has no
completion, so nothing else happens.

6.4 Reads and completions
-------------------------

A read of up to 512 bytes becomes one AXI read burst (ARSIZE 6, INCR,
ARADDR with bits 5:0 cleared, ARLEN blocks touched minus one). A longer read
is split into bursts of at most 512 bytes. ARID is chosen by the block and has
no meaning outside it. ARUSER is the Requester ID, ARCACHE 4'b0011 and ARPROT
3'b000.

Completions of one request return in address order. Completions of
different requests of a port return in the order in which their data is
complete, the oldest first among those ready, so the order between requests
is free. A read whose memory latency is long therefore delays only its own
completions. Each completion carries at most the port's maximum
payload size and ends on a read completion boundary (RCB, 64 or 128 bytes
per port) unless it is the last. The block sends the largest completion
these rules allow. Header fields follow the PCI Express Base Specification.
The Completer ID is the port's Requester ID, the Requester ID, tag, TC and
attributes (RO, IDO, NS) are the request's, status is SC, byte count is the
number of bytes still to be returned including this completion, and lower
address is the address of the first enabled byte of this completion (bits
6:0).

Reads of the four ports share the two R channels by link need. A port
whose completions already fill its link gives its turn to issue a read to a
port whose completions fall short of its link, so the R channels are
divided in proportion to what each link can take, not equally between
ports.

The read rate is bounded by the two R channels, which bring one 64-byte
beat a cycle each. A read of 512 bytes that starts inside a 64-byte block
needs 9 R beats, and its completions need 9, 10 or 12 link beats at MPS
512, 256 or 128, depending on the start offset. The R demand of a port at
90 % of its link beat slots is therefore 0.9 / 1.73 beats a cycle times
its R beats per link beat, and the demand of a mix of ports is the sum over
the ports. The demand of each MPS for unaligned 512-byte reads, with start
offsets spread evenly over 4 to 60 bytes into a block, is given in the
following table. Aligned 512-byte reads need 8 R beats for at least 9 link
beats at every MPS and RCB, so no mix of aligned reads exceeds 1.85 beats a
cycle.

======= ====================== ================ ========================
MPS     Link beats a read      R beats a read   R demand at 90 %
======= ====================== ================ ========================
512     9                      9                0.520 beats a cycle
256     10.27 (10 or 11)       9                0.456 beats a cycle
128     12.27 (12 or 13)       9                0.382 beats a cycle
======= ====================== ================ ========================

The read target applies to every mix whose demand is at most 2.0 beats a
cycle. A mix above it cannot reach the target on every port. Shared in
proportion to link need, every port would reach 90 % times 2.0 divided by
the demand, the ceiling of the mix. Once the channels are full, the block
no longer divides them exactly by need, so some ports run below the ceiling
and others above it. The unaligned mixes above 2.0 are given in the
following table. Every other mix of MPS 128, 256 and 512 stays within the
two channels.

=========================== ============== ==================
MPS of the four ports       R demand       Ceiling
=========================== ============== ==================
512, 512, 512, 512          2.081          86.5 %
512, 512, 512, 256          2.017          89.3 %
=========================== ============== ==================

Unaligned 512-byte reads in which every read of a port goes to the other
master than the read before it, each at a random DW offset in its 4 KB page,
were measured over 12 seeds. About one read in 16 of this traffic starts on
a 64-byte block and needs only 8 R beats, so its demand and ceiling differ
from those of the evenly spread offsets above. The rates, in link beat
slots, are given in the following table.

=========================== ============== ============== ==============
MPS of the four ports       R demand       Ceiling        Measured
=========================== ============== ============== ==============
512, 512, 512, 512          about 2.07     87.1 to 87.3 % 86.5 to 87.7 %
512, 512, 512, 256          1.997 to 2.004 89.8 to 90.0 % 88.9 to 91.6 %
=========================== ============== ============== ==============

In the second mix the MPS 256 port runs at 90.7 to 91.6 % and the MPS 512
ports at 88.9 to 90.1 %. On two seeds this mix asks no more than the two
channels carry (2.000 and 1.997 beats a cycle), and ports still miss the
target, at 89.1 to 89.7 % and at 89.7 and 89.9 %.

Unaligned 512-byte reads at the evenly spread offsets above, each in one
of the first seven 512-byte blocks of a new 4 KB page on the other master
than the read before it, were measured over 32 seeds at RCB 64, over 9,000
cycles after 2,500 cycles of warm-up. Every read of this traffic needs 9 R
beats. The data of a read is ready 400 cycles after its AR, and the memory
returns the ready reads either in the AR order of each master or in random
order (whenever R is free, one ready read at random, the oldest of its
ARID, with its beats back to back). The rates of the lowest and the highest
port over the 32 seeds are given in the following table.

=========================== ============== ================ ================ ================
MPS of the four ports       R demand       Ceiling          AR order         Random order
=========================== ============== ================ ================ ================
512, 512, 512, 512          2.081          86.5 %           86.15 to 86.85 % 85.60 to 87.25 %
512, 512, 512, 256          2.016 to 2.018 89.22 to 89.29 % 88.48 to 90.67 % 88.00 to 91.00 %
=========================== ============== ================ ================ ================

In the second mix the MPS 512 ports run at 88.48 to 89.17 % and the MPS 256
port at 90.21 to 90.67 % in AR order. In random order the MPS 512 ports run
at 88.00 to 89.61 % and the MPS 256 port at 89.73 to 91.00 %.

An RRESP of SLVERR ends the request with a completion with status CA for the
remaining bytes, and DECERR with status UR. Data already sent stays valid.
Both are logged (RRESP_ERR). A UR completion for an unsupported request has
byte count 4 and lower address 0.

6.5 Messages and interrupts
---------------------------

The Requester ID of ERR_COR, ERR_NONFATAL and ERR_FATAL is kept as the error
source ID. Assert_INTx sets and Deassert_INTx clears the port's INTx level,
and ``irq_intx`` shows each level that is enabled. MSI and MSI-X are ordinary
memory writes and need no support beyond the MSI window ordering rule.

7 Memory Masters
================

Both masters follow AXI4. The block keeps at most 128 writes and 64 reads
outstanding per master. A read holds its reorder lines and its place among
the reads of its master from its acceptance until its data has left the
reorder buffer. The limits on what the root ports hold are given in the
following table.

=================================== ====== ======
Holder                              Reads  Lines
=================================== ====== ======
All ports, one master               64     512
One port, one master (its share)    18     144
One port, both masters together     32     288
=================================== ====== ======

A port whose link is not slow and which holds no read of the other master
may exceed its share of a master, up to its total. A port's link is slow when
the port's transmit queue takes fewer than 128 completion beats in a window
of 256 cycles in which completion data is offered to it. The queue stages up
to 32 completion beats, so once its staging is full it takes them at the
rate of the link. A port is also slow from reset, while it is not running,
and until the end of its first window. A port whose drive is slow or has
stopped taking completions therefore leaves 46 reads and 368 lines of each
master to the other three ports, while a port whose reads all go to one
master can keep 32 of them in flight there. A link that stops after it was
fast keeps what its port holds, up to 32 reads and 288 lines of one master,
until its completions leave or the transmit stall trigger contains the port
(section 11).

The other three ports then have 32 reads of that master. A 512-byte read
holds its slot for about 430 cycles at a 400-cycle memory latency, and a
port at 90 % of its link completes one aligned read every 9 x 1.73 / 0.9 =
17.3 cycles. Three such ports keep about 3 x 430 / 17.3 = 75 reads in
flight, 37 on each master when their reads are spread evenly, more than the
32 left to them. Their rate then depends on how their reads use the two
masters. The rates measured at a 400-cycle memory latency, in link beat
slots, are given in the following table.

=================================================== ======= ================
512-byte reads of the three ports                   Seeds   Rate
=================================================== ======= ================
Aligned, each port changes master every eight       2       75.5 to 76.8 %
reads, in phase with the others
Every read to the other master than the read        12      66.9 to 69.5 %
before it, at a random DW offset in its 4 KB page
=================================================== ======= ================

In the second case every second read of a port needs one of the 32 reads
of the held master, so the other master carries no more of their reads than
the held one. The loss lasts until the transmit stall trigger contains the
stopped port, after the stall timeout that software sets (STALL_TIMEOUT).

The block relies on one property of the SoC interconnect: writes with the
same AWID on one master are observed in memory in the order they were
issued (ordered write observation). B responses of one AWID return in order,
and B responses of different AWIDs and R data of different ARIDs may return
in any order. Each master must accept W beats before their AW and must not
make AW wait for W, or W for AW.

8 Inbound Ordering
==================

The block keeps the PCI Express ordering rules for each port's inbound
traffic. A write is complete when its B response has been received, or for a
peer write when the peer port's transmit queue has taken it. A barrier is a
TLP that is released only after earlier writes of its port are complete. The
rules are given in the following table. Only the later TLP's RO and IDO
attributes relax them.

===================================================== =================================================
Later TLP                                             Released after
===================================================== =================================================
Read (including zero-length)                          Every earlier write of the port
Completion, MSI-window write, INTx message            Every earlier write of the port
Write without RO                                      Every earlier write of the port to another
                                                      destination (earlier writes to its own
                                                      destination are issued ahead of it with the
                                                      same AWID)
Any of the above with IDO                             Only earlier writes with the same Requester ID stream
                                                      (RID bits 1:0), the Completer ID for a completion
Write, completion or MSI-window write with RO         Nothing
===================================================== =================================================

Destinations are master 0, master 1 and each peer port. A run of writes
without RO or IDO to one master therefore waits for the other destinations
only at its first write, and the rest of the run follows it without a
further wait. In relaxed mode (per port) the destination rule is dropped and
a write without RO waits for nothing. A read or any non-posted TLP never
delays a posted TLP. Traffic of different ports is not ordered.

The outcomes where two requests meet on one address are the following.

* Two writes of one port to one address are written in arrival order when
  neither has RO, or when both go to one master (same AWID). A later RO
  write to another destination may be observed first, which only happens to
  one address through aliasing and is allowed by PCI Express.
* A read of one port returns the data of every earlier write of that port
  to the same address, because the read is a barrier.
* Writes and reads of different ports to one address are not ordered. The
  order is free.
* A zero-length read is answered only after every earlier write of its port
  is complete, so it works as a flush.

9 Outbound Requests
===================

9.1 Decode
----------

Each address channel of s_axi takes up to two requests in three cycles.
Each s_axi request is decoded by its start address as given in the
following table. The ECAM window is the 256 MB at ``ECAM_BASE << 28``, with
bus in address bits 27:20, device in 19:15, function in 14:12 and the register
DW in 11:2. A port's memory and prefetchable windows decode only while the
Memory Space Enable bit of its active header is set.

===================================================== ===========================================
Address                                               Outcome
===================================================== ===========================================
ECAM, bus 0, device below P, function 0               Root port type-1 header (section 12.3)
ECAM, bus 0, other device or function                 Reads all-ones, writes OKAY, no TLP
ECAM, bus equal to a port's secondary bus, device 0   Type 0 configuration request to that port
ECAM, bus equal to a port's secondary bus, device >0  Reads all-ones, writes OKAY, no TLP
ECAM, bus above secondary and up to subordinate       Type 1 configuration request to that port
ECAM, bus claimed by no port                          Reads all-ones, writes OKAY, no TLP
Memory or prefetchable window, memory space enabled   Memory request to that port
Memory or prefetchable window, memory space disabled  DECERR, no TLP
Anything else                                         DECERR
===================================================== ===========================================

When windows of two ports overlap, or bus ranges do, the lowest port
claims the request. A request to a port that is not RUNNING sends no TLP
and is answered locally with the port's error response (all-ones for
configuration reads, OKAY for configuration writes). No latency bound is
given for a request answered locally. This covers the outcomes of the table
that send no TLP, the root port header included, the requests of section
9.2 and those to a port that is not RUNNING. Such an answer is given after
the earlier responses of its ID (section 9.3), in its turn on R or B among
the other answers.

9.2 Requests
------------

Outbound TLPs carry the port's Requester ID, TC 0, attributes 0 and a
3-DW header below 4 GB, 4 DW above. The tag is ``{generation, index}`` with 32
indexes per port (index in bits 4:0, generation in bits 7:5). A write
becomes one or more MWr TLPs, split at the port's maximum payload size and
wherever the strobes of a beat can't be expressed with first and last byte
enables. Bytes without a strobe are not written. Its B response (OKAY) is
given once every TLP of the write is in the transmit queue, and a write with
no strobe set sends no TLP and is answered OKAY. A read becomes one MRd of
the bytes it spans. A configuration read or write becomes a CfgRd or CfgWr
of one DW, and a configuration write is answered when its completion
returns. An ECAM access must not be wider than one DW. When a single-beat
ECAM access is wider, only the DW at its start address is read or written.

The requests in the following list are answered locally with no TLP:

* reads longer than 512 bytes, and reads of more than 64 beats (SLVERR)
* WRAP and FIXED bursts, and bursts with AxSIZE above 6 (SLVERR)
* ECAM accesses of more than one beat (SLVERR)

These cases are checked before the decode of section 9.1 and take
precedence over every outcome of that section, so a read over 512 bytes that
hits no window gets SLVERR, not DECERR.

9.3 Response order
------------------

Responses with one AXI ID return in request order (R per ARID, B per AWID),
and responses with different IDs may return in any order. This holds for the
TLPs as well. Two requests with different IDs to one address, even two
identical configuration reads, can be sent to the port in either order, and
each is answered from the completion of its own TLP. The order is free.

For each ID and channel the block knows where the responses still owed will
come from: a port, the local answers, or on the write channel the posted
write answers. A request from another source than its ID's owed responses,
or whose ID already has a parked request, must wait. So must a read to a
running port that has no room for it, and a read to a port at which an
earlier parked read waits for room, and a configuration write to a
running port that has no free tag. A port has room for a read while one of
its 32 tags is free and the read fits in what is left of the port's
completion space (64 lines of 64 bytes, one for each 64-byte block a read
spans) and of its R beat budget (64 beats, one for each R beat of the read).
Both are reserved when a read is issued to the port and returned when its
tag is freed. The outcome of a request that must wait is given in the
following table.

==================================================== ==========================================
Request that must wait                               Outcome
==================================================== ==========================================
Read of any kind, root port header reads included    Parked in the read side queue
Configuration write to a port, or root port header   W beat taken at once, parked with its
write                                                data in the write side queue
Write answered locally                               W beats taken at once, parked with its
                                                     response in the write side queue
Posted write to a running port                       TLPs sent at once, only its B is held in
                                                     the write side queue
==================================================== ==========================================

Each side queue holds 16 requests. Its room is divided among five wait
classes, one for each port and one for the other destinations (the local
answers and, on the write channel, the posted B responses). A request that
parks counts against exactly one class, decided by the first of the
following that applies:

1. When its ID already has parked requests, the class of those requests.
2. When its ID still owes responses from a port other than its own
   destination, the class of that port.
3. When it is a read or a configuration write to a running port, the class
   of its own port.
4. Otherwise, the class of the other destinations.

Each class keeps 2 entries of its own, and the other 6 are shared. A
request that parks takes an own entry of its class while the class counts
fewer than 2, and a shared one otherwise, and it parks only while it finds
that entry free. Up to 8 requests can therefore count against one class,
while every other class keeps its own 2. A read always counts against a
port, so at most 14 reads park in the read side queue. A parked request
frees its entry in the cycle after it leaves the side queue, and a request
that parks can take it from the second cycle after. A held posted write joins the youngest entry of its ID when
that entry holds held posted writes and fewer than 63 of them, and then
takes no room. Requests of other IDs pass the parked ones, and a parked
write does not hold the W channel.

A request that must wait without the room to park holds its address
channel until it can park or no longer has to wait. One more read is taken
into the decoder behind such a read. Such a write is taken on AW, with one
more write behind it, and ``s_axi_wready`` stays low until it can park or
be issued, so the write channels are held from that write on. A held
posted write that can join no entry and has no room to park waits in the
same way. One drive that hangs with its link up therefore holds an address
channel for the other ports only from the ninth request on that channel
that waits on it, and then until a parked request of the hung port leaves,
which is when the containment flush or the completion timeout answers a
request of the port. Without containment on a timeout, a timed-out tag is
not reused for one further period (section 10), so a read that waits for
room can wait up to two and a half periods. A request sent to a hung port
whose ID also owes responses from another port counts against that other
port (rule 2), and keeps its entry there while it waits for room at the
hung port. Up to 8 such requests can therefore fill the class of a healthy
port, and a request of that class then holds its address channel until the
hung port frees room. A second hung drive has its own 2 entries once the first takes the
shared ones.

At most 32 posted writes can wait for their TLPs to be queued. A posted
write that is not held also keeps its place among the 32 until its B is
given. A held posted write leaves them once its TLPs are queued and waits
for its B in its side queue entry, so up to 1,008 held posted writes (16
entries of 63) can wait for their B. A further posted write beyond the 32
waits in the decoder and holds the W channel in the same way.

A parked request leaves once every earlier response of its ID has been
given, or once those still owed come from its own destination, and a read to
a running port leaves only while the port also has room for it. A
configuration write to a running port leaves only while the port has a free
tag. Its
destination is its port for a read or configuration write to a running
port, and the block itself for every request answered locally, root port
header accesses included. It is then issued as if it had just arrived, so a
request to a port that has stopped running by then sends no TLP and is
answered locally (section 9.1). A root port header write reaches the header
only when it leaves the side queue. Parked requests of one ID leave in
request order. A parked read to a running port also waits while an earlier
parked read to the same port, free to leave by its ID, waits for room, so
the reads that wait for room at one port leave in request order. A port
that holds requests unanswered, such as a drive that
has hung with its link up, therefore delays only the IDs that have responses
owed by that port and the requests sent to it, until the completion
timeout or the containment flush answers, within the 8 requests per side
queue that can wait on one port.

9.4 Transmit order
------------------

Each port's transmit stream keeps three classes. A non-posted request or a
completion is not sent before every posted TLP queued for that port before
it, except a completion with RO. Posted TLPs and completions pass a
non-posted request that waits for credits. A write followed on s_axi by a
read to the same device, with the read issued after the write's B response,
is therefore seen by the device in that order.

10 Outbound Completions
=======================

A read is answered when its last completion has been received and every
earlier write of that port is complete (completions obey section 8). Each
port answers its reads in the order in which they were sent to it, so a
read whose last completion has been received also waits for every earlier
read of its port, whatever their IDs. R data
is in address lanes, one beat per 64-byte block of the AXI transfer. Each
completion must carry the byte count still owed and the lower address
(bits 6:0) of the next byte owed, which for a configuration request are 4
and 0.

When nothing else is in flight, the first R beat of a read is valid 8
cycles after the eop beat of its last completion is accepted on ``s_rx``.
The beats of one read are given in consecutive cycles while
``s_axi_rready`` is high, and no beat of another read comes between them,
with one exception. The error answers of a containment flush (section 11)
take R after at most three further beats of an answer in progress, and a
read of another port or of the local answers that has begun resumes after
them, so its beats can interleave with theirs as AXI4 allows for different
IDs. A read whose answer was decided at its last completion before its
port was contained keeps that answer, and its remaining beats follow with
their data. An ID owes a read response until the handshake of the RLAST
beat of its last read.

A completion arrives in the cycle in which its eop beat is accepted on
``s_rx``. Its tag is checked then, and a completion whose tag is not
expected at that point is unexpected. A tag is expected from the cycle in
which its request is queued toward the port, which can be before its TLP
is sent. Each port has room for every
completion that can arrive while the completer splits each read only at a
read completion boundary (64 or 128 bytes), so completions then never hold
``s_rx_ready`` for lack of space. A completer that splits more finely can
hold ``s_rx_ready`` low until the completions already taken are released,
and no TLP is lost.

The port's error response (ERR_MODE) decides how an error is answered: SLVERR
(mode 0), or all-ones data with OKAY (mode 1). Configuration reads always get
all-ones data with OKAY on an error, and configuration writes OKAY. The mode
is the one in the port's active set when the answer is decided. For a
request that holds a tag this is the release of the completion that ends
it, the timeout or the containment flush. For a request answered locally it
is the cycle in which the request leaves the decoder, or the read side queue
for a parked read. A write parked with its answer keeps the answer decided
when it left the decoder. The error cases are given in the following table.

==================================== =============================================================
Case                                 Answer
==================================== =============================================================
Completion status UR, CA or CRS      Error response at that completion, CPL_ERR logged
Byte count or lower address wrong    Error response at that completion, CPL_ERR logged
Poisoned CplD                        Error response at the release of the last completion,
                                     POISONED logged
Completion timeout                   Error response, CPL_TIMEOUT logged, containment when enabled
Port contained with the read pending Error response
==================================== =============================================================

A completion with status UR, CA or CRS, or with a wrong byte count or lower
address, ends its request, and later completions for it are unexpected. A
poisoned completion does not, and the completions that follow it for the same
read are taken and counted as usual, not as unexpected. The tag stops being
expected when the completion that ends its request arrives, so a completion
for it that arrives later is unexpected, even while the read still waits
for earlier writes. The read is answered once, when its last completion is
released.

Every tag is answered exactly once. The completion timer runs from the cycle
the request's TLP is queued toward the port to the cycle in which the eop beat of its last
completion is accepted on ``s_rx``, with the period in COMPLETION_TIMEOUT. It
is counted in quarter periods, so a request times out between one and one
and a quarter periods after it is queued, and the timeout is seen
(containment cycle 0) in the cycle the timer expires. When the eop beat of
the last completion is accepted in that cycle, the completion wins and the
read is answered from it. A configuration write is queued no earlier than
the handshake of its W beat, so a late W beat never times it out. A
completion for a tag that has been answered is
dropped, and a timed-out tag is not reused for one further timeout period.
Its generation changes at each reuse, so a late completion is unexpected.

11 Containment
==============

Each port is in one of three states, given in the following table.

============ =================================================== ============================================
State        Entered on                                          Behaviour
============ =================================================== ============================================
CONTAINED    Reset, or the end of a containment                  No traffic, link held down until enabled
RUNNING      Commit while ``link_up`` is high                    Normal traffic
CONTAINING   A trigger while RUNNING                             Transmit stopped, receive discarded, link
                                                                 disabled, everything owed answered
============ =================================================== ============================================

The triggers are surprise link-down (always enabled), ERR_FATAL,
ERR_NONFATAL, completion timeout, malformed TLP and transmit stall, each with
its enable bit. A transmit stall is a transmit class head that has waited to be
sent, for credits or for ``m_tx_ready``, longer than the port's stall
timeout. A disabled trigger is still
logged. Entry to CONTAINING clears LINK_CTRL.EN.

The trigger cycle, counted as cycle 0, is the cycle in which the cause is
seen at the pins or timers. For an error message or a malformed TLP it is
the cycle in which its eop beat is accepted on ``s_rx``, for surprise
link-down the first cycle with ``link_up`` low, and for a completion timeout
or a transmit stall the cycle in which the timer expires. After cycle 3 no
beat is accepted on ``m_tx`` except the nullified eop beat that ends a TLP
in progress, which is held until the DLL takes it. Receive beats from cycle
3 on are discarded. A TLP whose eop beat is accepted in cycle 0 or earlier
is processed, and one that ends in cycle 1 or 2 is either processed or
dropped whole.

Processed TLPs keep their normal outcome, except that completions toward the
port are dropped. A completion whose tag was expected when its eop beat was
accepted is not logged as unexpected, even when it is processed after the
trigger. Every outbound request that holds a tag of the port is answered
with the port's error response within 100 cycles of cycle 0, while
``s_axi_rready`` and ``s_axi_bready`` are high and no other port is
answering a containment of its own, and these answers take priority on R
and B. A request is answered by the last beat of its R answer or by its B. This includes a read whose last
completion has been received and waits for earlier writes. The B of a
configuration write whose W beat has not yet been taken waits for its W
handshake, as AXI requires. Requests queued toward the port are dropped and
answered the same way. A request parked in a side queue, or held in the
decoder while its wait class has no room, is not covered by the bound. It is
answered when it leaves them (section 9.3).

Reads of the port already issued on m_axi finish there and their
completions are dropped. A read of the port that has not begun to issue by
cycle 3 is dropped, owing nothing, and presents no AR.
A read that has begun to issue presents every AR of its split, each held
until ARREADY as AXI requires, and its data is dropped as it returns. Its
ARID is not reused until that data has returned. One read at a time is split
into ARs, and each master queues up to two ARs, so at most five reads of the
port present an AR for the first time after cycle 3.

While the port is not RUNNING, a request to it that leaves the decoder
sends no TLP and is answered locally (section 9.1), and peer writes toward
it are dropped as accepted. After a trigger the port is no longer RUNNING
from cycle 3 for an error message or a malformed TLP, from cycle 2 for a
completion timeout or a transmit stall, and from cycle 1 for a surprise
link-down. The port's INTx levels are cleared on entry to CONTAINING and
again on entry to CONTAINED, and INTx messages released while the port is
not RUNNING change nothing. The port reaches CONTAINED when
nothing is owed, its buffers are empty and ``link_up`` has been low for a
cycle, so processed posted writes of the port have left its buffer by then,
and a LINK_CTRL.EN set again after CONTAINED always finds the link down and
brings it up with a new credit advertisement. A DLL that keeps ``link_up``
high while ``link_disable`` is high leaves the port in CONTAINING. A write whose data has left the buffer
can still complete its AW and W handshakes on m_axi after the port reads
CONTAINED. The other ports keep running.

12 Registers
============

12.1 Shadow registers and commit
--------------------------------

Windows, bus ranges, the MSI window, timeouts, maximum payload size, read
completion boundary, error response mode, relaxed mode, peer-to-peer and
trigger enables are shadow registers. Writes, by APB or by ECAM, change the
shadow copy only. A commit of a port copies its whole shadow set to the
active set at one clock edge, at a point where no routing decision is part
way through, so every TLP and every s_axi request is routed entirely under
the old or entirely under the new set. Requests routed before the commit
keep their routing. The MWr TLPs of an s_axi write are split with the
maximum payload size in force when the write is decoded. The completions of
a received read are split with the maximum payload size and read completion
boundary in force when the read leaves the port's non-posted queue, and a
commit while they are being sent does not change them. While a commit is
pending no s_axi request is accepted (``s_axi_arready`` and ``s_axi_awready`` are low), whatever the ports are
doing. The active set changes at the end of the second cycle after the one
in which the APB write to COMMIT completes, or earlier, and COMMIT reads back
the ports still pending.

12.2 Register map
-----------------

.. include:: registers.rst

13 Reset
========

There is one clock domain and one reset. While ``rst_n`` is low, from its
first cycle, every ready, valid and credit output is low (``s_apb_pready``
and ``s_apb_pslverr`` included), ``link_disable`` is high, ``irq_err`` and
``irq_intx`` are low, and no transfer is accepted or issued. Every port
leaves reset CONTAINED with its link enable clear, so a link never stays up
across a reset. An access on any interface in the first cycle after
``rst_n`` rises is handled normally.
