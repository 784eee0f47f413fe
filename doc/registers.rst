12.2.1 Access
~~~~~~~~~~~~~

The register block is an APB4 slave with a 16-bit byte address and 32-bit
registers. It holds a global block at 0x0000 and one block per port at
``0x1000 + 0x400 * p``. Address bits 1:0 are ignored and ``s_apb_pprot`` is not
checked. Every access takes one wait state, so ``s_apb_pready`` is low in the
first cycle of the access phase and high in the second. A write takes effect
at the clock edge that ends the first access cycle, so the new value is seen
by the rest of the block from the cycle in which ``s_apb_pready`` is high.
``s_apb_pready`` stays low while ``rst_n`` is low.

``s_apb_pslverr`` is asserted, and the access has no effect, for an address
that no register occupies (a port block above the last port included) and
for a write to a read-only register. Reads of an unmapped address return 0.
Reserved bits read as 0 and ignore writes. Writes honour ``s_apb_pstrb`` in
every register except the counters, which any write clears.

The type-1 headers of the root ports (section 12.3) share the shadow
registers with APB. ECAM and APB writes are applied one at a time in the
order they reach the register block. An ECAM access that reaches it during
an APB access phase waits until that APB access has ended.

Reset values in the register tables are hexadecimal. The access types used
in them are given below.

====== ===========================================================
Type   Behaviour
====== ===========================================================
RW     Read and write
RO     Read only, a write is answered with ``s_apb_pslverr``
W1C    Read, and a written 1 clears the bit
RC     Read, and any write clears the register
====== ===========================================================

12.2.2 Global registers
~~~~~~~~~~~~~~~~~~~~~~~

The global registers are listed in the following table.

======= ============ ====== ============ ============ ==================================================
Offset  Register     Bits   Field        Type, reset  Description
======= ============ ====== ============ ============ ==================================================
0x0000  BLOCK_ID     31:0   ID           RO 54525643  Block identifier ("TRVC")
0x0004  VERSION      7:0    PORTS        RO 4         Number of root ports
\       \            23:16  MINOR        RO 0         Minor version
\       \            31:24  MAJOR        RO 1         Major version
0x0010  ECAM_BASE    19:0   BASE         RW 0         s_axi address bits 47:28 of the ECAM window
0x0014  COMMIT       3:0    PORTS        RW 0         Write 1 to request a commit of port p (bit p),
                                                      read returns the ports still pending
0x0020  IRQ_STATUS   3:0    ERR          RO 0         ``irq_err``, bit p for port p
\       \            31:16  INTX         RO 0         ``irq_intx``, bit 16 + 4p + pin
======= ============ ====== ============ ============ ==================================================

ECAM_BASE is not a shadow register and applies from the cycle after the
write. A write of 0 to a COMMIT bit has no effect.

12.2.3 Port configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration of each port is held in a shadow set and an active set.
The shadow registers are read and written at the offsets in the following
table, and the active copy of each is read at the same offset plus 0x100 (RO).
Offsets are relative to the port block. Window registers hold address bits
right aligned, as the window formulas of section 6.1 use them. The reset
values close every window.

======= ==================== ====== ============ ============= ================================================
Offset  Register             Bits   Field        Type, reset   Description
======= ==================== ====== ============ ============= ================================================
0x000   BUS                  7:0    SEC          RW 0          Secondary bus number
\       \                    15:8   SUB          RW 0          Subordinate bus number
0x004   MEM_BASE             11:0   MEM_BASE     RW FFF        Memory window base, address bits 31:20
0x008   MEM_LIMIT            11:0   MEM_LIMIT    RW 0          Memory window limit, address bits 31:20
0x00C   PREF_BASE_LO         31:0   PREF_BASE    RW FFFFFFFF   Prefetchable base, address bits 51:20
0x010   PREF_BASE_HI         11:0   PREF_BASE    RW FFF        Prefetchable base, address bits 63:52
0x014   PREF_LIMIT_LO        31:0   PREF_LIMIT   RW 0          Prefetchable limit, address bits 51:20
0x018   PREF_LIMIT_HI        11:0   PREF_LIMIT   RW 0          Prefetchable limit, address bits 63:52
0x01C   MSI_BASE_LO          31:0   MSI_BASE     RW FFFFFFFF   MSI window base, address bits 43:12
0x020   MSI_BASE_HI          19:0   MSI_BASE     RW FFFFF      MSI window base, address bits 63:44
0x024   MSI_LIMIT_LO         31:0   MSI_LIMIT    RW 0          MSI window limit, address bits 43:12
0x028   MSI_LIMIT_HI         19:0   MSI_LIMIT    RW 0          MSI window limit, address bits 63:44
0x02C   COMPLETION_TIMEOUT   31:0   CYCLES       RW 00100000   Completion timeout in ``clk`` cycles
0x030   STALL_TIMEOUT        31:0   CYCLES       RW 00100000   Longest wait of a transmit class head for
                                                               credits or ``m_tx_ready``, in ``clk`` cycles
                                                               (0 disables the transmit stall)
0x034   PORT_CTRL            2:0    MPS          RW 0          Maximum payload size (0 = 128, 1 = 256,
                                                               2 = 512 bytes)
\       \                    4      RCB          RW 0          Read completion boundary (0 = 64, 1 = 128 bytes)
\       \                    8      ERR_MODE     RW 0          Error response (0 = SLVERR, 1 = all-ones with
                                                               OKAY)
\       \                    9      RELAXED      RW 0          Relaxed ordering mode
\       \                    10     P2P_EN       RW 0          Peer-to-peer enable
\       \                    16     MEM_EN       RW 0          Memory space enable
\       \                    17     BME          RW 0          Bus master enable
0x038   TRIG_EN              0      FATAL        RW 0          ERR_FATAL trigger enable
\       \                    1      NONFATAL     RW 0          ERR_NONFATAL trigger enable
\       \                    2      CTO          RW 0          Completion timeout trigger enable
\       \                    3      MALFORMED    RW 0          Malformed TLP trigger enable
\       \                    4      TXSTALL      RW 0          Transmit stall trigger enable
======= ==================== ====== ============ ============= ================================================

A write of 3 to 7 to PORT_CTRL.MPS, by APB or ECAM, stores 2. The active set reaches the rest
of the block only through a commit (section 12.2.5).

A COMPLETION_TIMEOUT below 8, 0 included, makes each quarter period one
cycle long, so every request times out as soon as it is queued unless its
last completion arrives within a few cycles. The timeout is seen no earlier
than the fifth cycle after the request is queued. It is seen in that cycle
unless the eop beat of its last completion is accepted in that cycle or
earlier, or another tag of the port expires with it.

12.2.4 Port control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The direct registers of each port take effect without a commit. They are
listed in the following table, with offsets relative to the port block.

======= ============== ====== ============ ============ ===================================================
Offset  Register       Bits   Field        Type, reset  Description
======= ============== ====== ============ ============ ===================================================
0x200   LINK_CTRL      0      EN           RW 0         Link enable, cleared on entry to CONTAINING
0x204   LINK_STATUS    0      UP           RO 0         ``link_up`` of the port
\       \              5:4    STATE        RO 0         0 = CONTAINED, 1 = RUNNING, 2 = CONTAINING
\       \              13:8   CAUSE        RO 0         Triggers that started the last containment, in
                                                        TRIG_EN order, bit 13 for surprise link-down
0x208   ERR_STATUS     16:0   (events)     W1C 0        One bit per event (section 12.2.6)
0x20C   ERR_INT_EN     16:0   (events)     RW 0         Interrupt enable per ERR_STATUS bit
0x210   ERR_HDR0       31:0   DW           RO 0         First error header log, header DW 0
0x214   ERR_HDR1       31:0   DW           RO 0         Header DW 1
0x218   ERR_HDR2       31:0   DW           RO 0         Header DW 2
0x21C   ERR_HDR3       31:0   DW           RO 0         Header DW 3
0x220   ERR_SRC_ID     15:0   COR          RO 0         Requester ID of the last ERR_COR
\       \              31:16  UNCOR        RO 0         Requester ID of the last ERR_NONFATAL or ERR_FATAL
0x224   CNT_UNEXP_CPL  15:0   COUNT        RC 0         Unexpected completions, saturating
0x228   CNT_MSG_OTHER  15:0   COUNT        RC 0         Other messages dropped, saturating
0x22C   CNT_MALFORMED  15:0   COUNT        RC 0         Malformed TLPs, saturating
0x230   INTX_STATUS    3:0    LEVEL        RO 0         INTA to INTD levels (bit 0 is INTA)
0x234   INTX_INT_EN    3:0    EN           RW 0         Interrupt enable per INTx level
======= ============== ====== ============ ============ ===================================================

CAUSE holds every enabled trigger (and surprise link-down) seen in the
cycle the port left RUNNING, and keeps it until the port next enters RUNNING.

12.2.5 Commit
~~~~~~~~~~~~~

A write of a port mask to COMMIT sets those bits of the pending mask, and
``commit_pending`` is high while any bit is set. In the first cycle in which
``commit_pending``, every ``quiesce_rx`` bit and ``quiesce_ob`` are high, every
pending port receives one ``commit`` pulse, its shadow set is copied to its
active set at the end of that cycle, and its COMMIT bit clears. Software
polls COMMIT until the bits it wrote read 0. A commit of a port that is
CONTAINED while its ``link_up`` is high also moves it to RUNNING.

12.2.6 Error logging and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ERR_STATUS bit is set by the event given in the following table. A set
bit stays set until software writes 1 to it.

==== ============= ===================================================================
Bit  Name          Set by
==== ============= ===================================================================
0    MALFORMED     Malformed TLP received
1    UNSUP_REQ     Unsupported request received
2    UNEXP_CPL     Unexpected completion received
3    POISONED      Poisoned TLP received
4    BUS_RANGE     Requester ID outside the secondary to subordinate range
5    P2P_DROP      Peer-to-peer write dropped
6    MSG_OTHER     Other message dropped
7    PME           PM_PME message received
8    ERR_COR       ERR_COR message received
9    ERR_NONFATAL  ERR_NONFATAL message received
10   ERR_FATAL     ERR_FATAL message received
11   CPL_TIMEOUT   Outbound completion timeout
12   BRESP_ERR     Error response on a memory master B channel
13   RRESP_ERR     Error response on a memory master R channel
14   TX_STALL      Transmit stall (section 11), whether or not its trigger is enabled
15   CPL_ERR       Outbound completion with status UR, CA or CRS
16   CONTAIN       Port entered CONTAINING
==== ============= ===================================================================

The header log (ERR_HDR0 to ERR_HDR3) is written in the cycle in which
ERR_STATUS turns from zero to non-zero, with the header of the received TLP
that caused bits 0 to 10. It holds the first four DWs of that TLP as
received, so a TLP with a prefix is logged with the prefix in ERR_HDR0.
ERR_HDR3 reads 0 for a TLP with a 3-DW header and no prefix. The log is zero
when only bits 11 to 16 are set in that cycle. It is then frozen until
ERR_STATUS reads zero again. ERR_SRC_ID and the counters are not cleared by
a write to ERR_STATUS. Each counter counts its event (UNEXP_CPL, MSG_OTHER
or MALFORMED) and stops at 0xFFFF.

The events of a received TLP reach ERR_STATUS, the header log, ERR_SRC_ID and
the counters when the TLP is processed. No bound is given from its eop beat
to that cycle, unlike its containment trigger, which is taken from the eop
beat (section 11).

``irq_err[p]`` is high while any bit of ERR_STATUS AND ERR_INT_EN of port p is
set, from the cycle after the event. The INTx levels of a port change when
``intx_valid`` is high (Assert_INTx sets the level of its pin, Deassert_INTx
clears it) and only while the port is RUNNING. They are cleared at the end
of the first cycle in which the port is not RUNNING, and stay clear until it
runs again. ``irq_intx[4p+pin]`` is the level AND its INTX_INT_EN bit.

12.2.7 Simultaneous updates
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where software and hardware change one register in the same cycle the
outcome is given in the following table.

============================================== ============================================
Case                                           Outcome
============================================== ============================================
Write of 1 to an ERR_STATUS bit, event sets it The bit stays set
Write to a counter, its event in that cycle    The counter reads 1
Write of 1 to LINK_CTRL.EN, entry to           EN is cleared
CONTAINING
Shadow write in the cycle of its port commit   The active set takes the value before the
                                               write, the shadow takes the write
Write to COMMIT in the cycle of a commit pulse Bits written stay pending for the next commit
Assert_INTx in the cycle of entry to           The level stays clear
CONTAINING
ERR_STATUS cleared to zero, new event in the   The header log is written again
same cycle
============================================== ============================================

12.3 Root port headers
----------------------

12.3.1 Layout
~~~~~~~~~~~~~

ECAM bus 0, device p (p below 4), function 0 reads and writes the type-1
header of root port p. Fields that name a register are the shadow register
of that port, so a write by ECAM is seen by APB and needs a commit like an
APB write. Writes to read-only fields are ignored, and configuration space
above 0x73 reads 0. The integrator sets the Vendor ID and Device ID through
the parameters ``VENDOR_ID`` (default 0x1234) and ``DEVICE_ID`` (default
0x5250) of ``trv_regs``. The header contents are given in the following table.

======= ========= ============================ ================================================
Offset  Bits      Field                        Value
======= ========= ============================ ================================================
0x00    15:0      Vendor ID                    ``VENDOR_ID``
\       31:16     Device ID                    ``DEVICE_ID``
0x04    1         Memory Space Enable          PORT_CTRL.MEM_EN (RW)
\       2         Bus Master Enable            PORT_CTRL.BME (RW)
\       20        Capabilities List            1
0x08    7:0       Revision ID                  0x00
\       31:8      Class Code                   0x060400
0x0C    23:16     Header Type                  0x01
0x18    7:0       Primary Bus Number           0
\       15:8      Secondary Bus Number         BUS.SEC (RW)
\       23:16     Subordinate Bus Number       BUS.SUB (RW)
0x20    15:4      Memory Base                  MEM_BASE (RW)
\       31:20     Memory Limit                 MEM_LIMIT (RW)
0x24    3:0       Prefetchable Base type       0x1 (64-bit)
\       15:4      Prefetchable Memory Base     PREF_BASE bits 11:0 (RW)
\       19:16     Prefetchable Limit type      0x1 (64-bit)
\       31:20     Prefetchable Memory Limit    PREF_LIMIT bits 11:0 (RW)
0x28    31:0      Prefetchable Base Upper 32   PREF_BASE bits 43:12 (RW)
0x2C    31:0      Prefetchable Limit Upper 32  PREF_LIMIT bits 43:12 (RW)
0x34    7:0       Capabilities Pointer         0x40
0x3C    7:0       Interrupt Line               RW, reset 0, no effect on the block
0x40    31:0      PCI Express Capability       0x00420010 (ID 0x10, no next, version 2,
                                               root port)
0x44    31:0      Device Capabilities          0x00008002 (512-byte payload, role-based
                                               error reporting)
0x48    7:5       Max Payload Size             PORT_CTRL.MPS (RW)
\       14:12     Max Read Request Size        2
0x4C    31:0      Link Capabilities            0x00100045 + (p << 24) (32 GT/s, x4, link
                                               active reporting, port number p)
0x50    3         Read Completion Boundary     PORT_CTRL.RCB (RW)
\       19:16     Current Link Speed           5
\       25:20     Negotiated Link Width        4
\       29        Data Link Layer Link Active  ``link_up``
0x6C    31:0      Link Capabilities 2          0x0000003E (2.5 to 32 GT/s)
0x70    3:0       Target Link Speed            5
======= ========= ============================ ================================================

Every other bit of the first 0x74 bytes reads 0. Requests for a device
number of 4 or more, which trv_obreq answers itself, read all-ones and ignore
writes if they reach the register block.

12.3.2 Comparison with cocotbext-pcie
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header follows the type-1 layout of the ``Bridge`` and ``RootPort`` classes
of cocotbext-pcie 0.2.16. The header DWs at 0x00 to 0x0C, 0x18, 0x20 to 0x2C
and 0x34 read the same values in both when the Vendor ID, Device ID, command
bits, bus numbers and windows are programmed alike (Device ID is 0x0002 in
the model by default). The fields that differ are given in the following
table.

=============================================== ==========================================
Field                                           Difference
=============================================== ==========================================
Capability list                                 The model has a power management
                                                capability at 0x40 and its PCI Express
                                                capability at 0x48. Here the PCI Express
                                                capability is at 0x40 and is the only one.
PCI Express Capabilities register               Same value (version 2, root port)
Device Capabilities                             512-byte payload here, 4096 bytes and
                                                endpoint latencies in the model
Device Control                                  Relaxed Ordering and No Snoop enables read
                                                0 here and 1 in the model
Link Capabilities, Link Status, Link            Speed, width and link active filled here,
Capabilities 2, Link Control 2                  zero in the model
Primary Bus Number                              Read-only 0 here, writable in the model
I/O Base and Limit (0x1C, 0x30)                 0 here (no I/O window), 32-bit I/O in the
                                                model
Command I/O, parity and SERR bits, Bridge       Read-only 0 here, writable in the model
Control
Root Capabilities CRS Software Visibility       0 here, 1 in the model
=============================================== ==========================================
