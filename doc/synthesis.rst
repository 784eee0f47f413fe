==========================================
Torrevieja-RC Synthesis
==========================================

1 Flow
======

Torrevieja-RC is synthesized for ASAP7 with the stock OpenROAD flow scripts
and timed at 425 MHz. The full-size block does not map as one flat module
(ABC ran for more than an hour on the flattened ``trv_top``), so synthesis is
done unit by unit, at the parameters with which ``trv_top`` instantiates each
unit, and then once more for ``trv_top`` with its hierarchy kept. Every run
uses the one configuration ``syn/config.mk`` and the one constraint file
``syn/constraint.sdc``. The make variable ``TRV_UNIT`` names the top module
of a run and its folder under ``$(BUILD)/syn``.

``make synth`` runs every module in ``SYN_UNITS`` in turn. For each one it
runs the flow's ``synth`` step, then ``syn/sta.tcl`` in OpenROAD on the
synthesized netlist, and at the end ``syn/report.sh`` prints one table of the
figures. The report fails when a unit's statistics, timing report or any of
its figures is missing. The flow settings are given in the following table.

=====================  ======================================================
Setting                Value
=====================  ======================================================
HDL frontend           slang, with ``TRV_ASAP7_MACROS`` defined
Synthesis arguments    ``-noabc`` (cells are still mapped by ABC at the end)
Adder map              none
Memory limit           4,096 bits per inferred array
Hierarchy              flat for a unit, kept for ``trv_top``
Liberty corners        WC (SS) for setup, BC (FF) for hold
Macros                 ``fakeregfile_128x64`` LEF and Liberty
Temporary files        ``TMPDIR=/tmp``
=====================  ======================================================

2 Constraints and timing method
===============================

The clock ``clk`` has a period of 2353 ps and 50 ps of uncertainty. Every
data port carries an input or output delay of 700 ps maximum and 50 ps
minimum. Paths from ``rst_n`` to registers are not timed, because before
placement the reset is one unbuffered net to every register and would hide
the data paths. A unit run places the same delays on the unit's own ports.

The netlist is timed as it leaves synthesis, before floorplan. The clock is
ideal, no wire parasitics exist because nothing is placed, and no buffer is
inserted or cell resized. Setup is checked at WC and hold at BC. Because high
fanout nets are still unbuffered, a few single gates show slews over 1 ns
(for example the write address of the reorder buffer RAM in trv_dmar). The
figures are therefore optimistic in wire delay and pessimistic in fanout.

Hold before clock tree synthesis includes the 50 ps uncertainty and the 50 ps
hold time of the register file macros. The negative hold figures below come
from register outputs wired straight to a macro or register input, and they
are repaired by the flow's hold fixing after clock tree synthesis. They are
not sign-off figures.

Most unit boundaries are not registered, as the port-to-port paths in
section 5 show. A unit run leaves each side of such a boundary 1603 ps, so a
path that crosses two units can pass in both unit runs and still miss the
clock in the block. Those paths are timed only in the hierarchical
``trv_top`` run.

3 Memories
==========

Every array of more than 4,096 bits is tiled by ``trv_ram_1r1w`` onto
``fakeregfile_128x64`` macros (1R1W, 128 words of 64 bits), in rows of 128
words and columns of 64 bits. Smaller arrays stay in flip-flops. The arrays
of the block and their macros are listed in the following table.

============================  =========  ========  ============  =========  =============
Memory                        Unit       Count     Words x bits  Macros     Macros in all
                                                                 each
============================  =========  ========  ============  =========  =============
Posted data buffer            trv_tlrx   4         128 x 512     8          32
Completion pool               trv_obreq  4         64 x 512      8          32
Write emit buffer             trv_obreq  1         16 x 512      8          8
Read reorder buffer           trv_dmar   2         512 x 512     32         64
Reorder slot table            trv_dmar   2         576 x 9       5          10
Reorder line free list        trv_dmar   2         512 x 9       4          8
Transmit posted buffer        trv_ord    4         64 x 512      8          32
Transmit completion staging   trv_ord    4         32 x 512      8          32
Inbound descriptor store      trv_ord    4         32 x 192      3          12
Inbound non-posted queue      trv_ord    4         32 x 192      3          12
Write tracking table          trv_dmaw   2         128 x 7       none       none
============================  =========  ========  ============  =========  =============

The five memories of the architecture (posted data buffer, completion pool,
read reorder buffer, transmit posted buffer and transmit completion staging)
and the five smaller tables above 4,096 bits all map to a macro of the
platform. The macro counts agree with the synthesized netlists. The
platform's fakeram macros are one-port without a write mask and do not fit a
1R1W wrapper, so none is used. Arrays shallower than 128 words leave part of
each macro unused (seven eighths for the write emit buffer). The platform
also has ``fakeregfile_64x64`` and ``fakeregfile_32x46``, which would hold
the 64-word and 32-word arrays in less area.

4 Results
=========

The figures in the following table were printed by ``make synth``. Slacks
are in ps at 425 MHz, setup at WC and hold at BC before clock tree synthesis.
Cells include the macros. The synthesis time is the wall time of the Yosys
step on the shared build machine. The RTL column gives the main-branch commit
whose RTL was synthesized. The RTL of trv_fc, trv_regs, trv_dmaw, trv_dmar
and trv_obreq did not change between the two commits (``trv_defs.vh`` changed
only in a form that is equal at the full-size widths). The RTL of trv_ord has
changed since its run (the transmit queues moved into ``trv_ord_tx_queue``),
and it was not synthesized again because its flat run takes more than an
hour.

=========  =========  =======  ======  =======  =======  ==========  =======
Unit       In         Cells    Macros  Setup    Hold     Synthesis   RTL
           trv_top                     WC (ps)  BC (ps)  time (min)
=========  =========  =======  ======  =======  =======  ==========  =======
trv_tlrx   4          27529    8       443.8    -51.9    5.5         315d148
trv_ord    1          390473   88      106.8    -50.0    66          7dda00a
trv_dmaw   1          72481    0       582.6    0.9      14          7dda00a
trv_dmar   1          265869   82      503.4    -42.5    31          7dda00a
trv_obreq  1          159637   40      47.5     -50.0    41          7dda00a
trv_fc     4          1810     0       347.7    1.1      0.4         7dda00a
trv_ctn    4          87       0       781.2    0.5      0.6         315d148
trv_regs   1          22472    0       570.2    -2.1     3.8         7dda00a
=========  =========  =======  ======  =======  =======  ==========  =======

No unit has a setup path that fails at 425 MHz. trv_obreq passes by only 47.5
ps, on a path from its release input to its timeout trigger output, and
trv_ord by 106.8 ps, on a path from ``txr_port`` to ``txr_ready`` (the
outbound request stream of trv_obreq entering a transmit queue). The negative
hold slacks are register-to-macro and register-to-register paths of one or
two cells, which are fixed after clock tree synthesis (see section 2).

5 Worst paths
=============

The three worst setup paths of each unit at WC are listed in the following
table, bits of one bus counted once, and then the worst path from register to
register. A path that starts or ends at a port carries the 700 ps port delay.
The depth counts the cells between the start and end points. Register names
are given without the cell suffix that synthesis adds.

=========  ==========  =====  ================================  ===================================
Unit       Slack (ps)  Depth  Start point                       End point
=========  ==========  =====  ================================  ===================================
trv_tlrx   443.8       12     tag_gen[23]                       s_rx_ready
           444.8       11     tag_gen[58]                       cpl_wr_valid
           447.8       12     pb_peer_rd_line[0]                pb_peer_rd_next[6]
           1248.5      21     u_decode.tlp_tag[0]/Q             cpl_wr_data[505]/D
trv_ord    106.8       18     txr_port[1]                       txr_ready
           195.0       20     rst_n                             rel_desc[100]
           238.2       14     rst_n                             intx_valid[0]
           561.3       23     _658995_/Q                        g_port[1].u_tx.eng_line_reg[3]/D
trv_dmaw   582.6       8      rst_n                             dw_free_valid[1]
           616.1       7      rst_n                             dw_free_pd[10]
           616.3       7      rst_n                             dw_free_head[10]
           1462.2      15     u_master1.u_wq.count[0]/Q         u_master0.u_wq.mem[1][11]/D
trv_dmar   503.4       9      rst_n                             txc_valid[0]
           520.5       8      rst_n                             m_axi0_arvalid
           526.6       8      rst_n                             m_axi1_arvalid
           721.3       6      u_rob1.u_freelist.fresh_reg[7]/Q  u_rob1.u_buffer.u_macro/waddr_in[0]
trv_obreq  47.5        19     rel_desc[99]                      trig_cto[2]
           173.5       18     port_running[2]                   s_axi_arready
           175.4       17     port_running[2]                   s_axi_awready
           873.9       23     u_wr.u_scan.pos_reg[2]/Q          u_wr.u_scan.beats_left_reg[0]/D
trv_fc     347.7       11     tx_need_cpld[1]                   tx_ok_cpl
           379.5       12     txfc_npd_limit[4]                 tx_ok_np
           393.3       11     txfc_pd_limit[0]                  tx_ok_p
           1550.4      13     g_class[2].data_used_reg[1]/Q     g_stall[2].wait_reg[18]/D
trv_ctn    781.2       3      trig_malformed                    tx_stop
           797.7       3      rst_n                             link_disable
           1393.5      5      trig_malformed                    cause[0]/D
           1994.3      6      state[0]/Q                        cause[0]/D
trv_regs   570.2       7      quiesce_rx[1]                     commit[0]
           689.9       5      rst_n                             irq_err[3]
           689.9       5      rst_n                             s_apb_pready
           1575.7      13     req_addr_reg[8]/Q                 g_port[2].u_port.shadow_reg[137]/D
=========  ==========  =====  ================================  ===================================

6 Paths to improve
==================

No unit path fails at 425 MHz before placement. The paths below cross unit
boundaries or drive high fanout, so they are expected to lose most of their
slack after placement or in the block, and the following changes are
proposed to the unit designers.

trv_obreq (``rtl/trv_obreq_tags.v``)
  ``trig_cto`` is ``timeout_fire``, which compares ``rel_index`` from
  ``rel_desc`` (trv_ord) and ``arrival_index`` with ``expired_index``, the
  result of a 32-tag priority search over ``alloc_reg``, ``answered_reg``,
  ``age_reg`` and ``queued_reg``. The path is 19 cells and leaves trv_obreq
  for trv_ctn, which turns it into ``tx_stop``. Registering the search
  (``expired_found_reg`` and ``expired_index_reg``, from the next state of
  those registers) leaves a 5-bit compare on the path. The registered tag
  must be checked again against its own ``answered_reg`` and ``queued_reg``
  bits, because a completion can arrive in the cycle the search is
  registered, and a timeout can then fire one cycle later than today.

trv_fc (``rtl/trv_fc.v``)
  ``tx_ok_p``, ``tx_ok_np`` and ``tx_ok_cpl`` are computed from
  ``tx_need_*`` through two chained 12-bit subtractions
  (``data_limit - data_used_reg - data_need``) and a compare, 11 to 12 cells
  and about 555 ps. The inputs come from the transmit queue heads of trv_ord
  and the outputs return to its scheduler in the same cycle. A register
  ``data_room_reg`` per class, loaded with ``data_limit - data_used_next``,
  leaves one subtraction and the compare on the path. The header check can
  be registered in the same way, because it does not depend on the request.

trv_tlrx (``rtl/trv_tlrx.v``)
  ``s_rx_ready`` depends on ``s1_stall``, which contains ``produce_desc``.
  That term holds the completion tag check (``tag_gen`` indexed by
  ``cpl_tag_index`` and compared with the TLP's generation), and
  ``out_busy`` holds ``ibd_ready`` from trv_ord. The path from the tag table
  of trv_obreq through trv_tlrx to the link's ready is 12 cells. Stalling on
  ``final_cand && out_busy`` without ``produce_desc`` removes the tag check
  from the ready cone, at the cost of one stall cycle for a TLP that makes no
  descriptor while the output register is full.

trv_dmar (``rtl/trv_dmar_freelist.v``)
  The reorder buffer write address ``head_line`` is a multiplexer on
  ``fresh_avail`` (a 10-bit compare of ``fresh_reg``) and drives the address
  pins of 32 macros without a register, so a single gate carries 185 fF and
  a 2.6 ns slew before placement. A registered ``head_line_reg``, loaded from
  the next state of ``fresh_reg`` and ``prefetch_reg``, and one copy per
  macro row of ``u_buffer`` take the compare and the fanout off the path.

trv_ctn (``rtl/trv_ctn.v``)
  ``tx_stop`` follows ``trig_malformed`` and the other triggers through 3
  cells, so the chain from the malformed checks of trv_tlrx through trv_ctn
  to the transmit gate of trv_ord is one cycle. Its timing is known only
  from the hierarchical ``trv_top`` run.

7 Limits of these results
=========================

The hierarchical ``trv_top`` run did not finish. Slang gives every instance
its own module, so ABC maps each per-port instance separately, and after 90
minutes on the shared machine 65 modules had been mapped (trv_dmar, trv_dmaw,
trv_fc and trv_obreq), with most of trv_ord, trv_regs and trv_tlrx still to
come. The paths that cross units are therefore not yet timed. A
hierarchical run of trv_ord at the newer commit was stopped unfinished for
the same reason. Floorplan, placement and routing were not run, so no figure
includes wire delay, buffering or a clock tree.

