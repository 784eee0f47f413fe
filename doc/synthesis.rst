==========================================
Torrevieja-RC Synthesis
==========================================

1 Flow
======

Torrevieja-RC is synthesized for ASAP7 with the stock OpenROAD flow scripts
and timed as one block at 425 MHz. The block is built bottom-up, because the
flattened ``trv_top`` does not map in ABC within hours. Each distinct unit
is synthesized once at full size, with the parameters that ``trv_top``
gives it, and keeps its sub-modules so that area is reported per
sub-module. ``trv_top`` is then synthesized with its units as black boxes,
the unit netlists are linked under it, and OpenSTA times the linked block.
Paths between units are therefore timed through the top's own wiring.

The receive unit trv_tlrx is synthesized once per port, because its
``PORT_ID`` parameter selects the port's own configuration and peer windows
in the decoder. trv_fc and trv_ctn have no parameter that differs between
ports, so one netlist of each serves all four instances. The other units
occur once.

Every run uses the one configuration ``syn/config.mk`` and the one
constraint file ``syn/constraint.sdc``. The make variable ``TRV_RUN`` names
a run and its folder under ``$(BUILD)/syn``, and a run named
``trv_tlrx_port<n>`` synthesizes trv_tlrx with ``PORT_ID`` set to n.
``make synth`` runs the flow's synthesis step for every run of
``SYN_RUNS`` (``SYN_JOBS`` of them at once), links the block with
``syn/link.tcl`` in Yosys, times it with ``syn/sta.tcl`` in OpenSTA and
prints the area and timing tables with ``syn/report.py``. The report fails
when a run did not finish, when a statistics file, timing report or report
section is missing, when a unit is linked as a black box, or when the linked
block does not hold exactly the cells of the unit netlists. The flow
settings are given in the following table.

=====================  ======================================================
Setting                Value
=====================  ======================================================
HDL frontend           slang, with ``TRV_ASAP7_MACROS`` defined
Synthesis arguments    ``-noabc`` (cells are still mapped by ABC at the end)
Adder map              none
Memory limit           4,096 bits per inferred array
Hierarchy              kept in a unit, sub-modules below 1,000 NAND2
                       equivalents flattened into their parent (platform
                       default)
Top                    units as black boxes (``SYNTH_BLACKBOXES``)
Liberty corners        WC (SS) for setup, BC (FF) for hold
Macros                 ``fakeregfile_128x64`` LEF and Liberty
Temporary files        ``TMPDIR=/tmp``
=====================  ======================================================

In the link, each unit netlist is flattened into one module, the four
receive unit netlists are renamed after their port, and the parameters that
the black boxes of the top kept are removed, because OpenSTA reads none. The
block keeps one level of hierarchy, so every pin of a path names its unit
instance.

2 Constraints
=============

The clock ``clk`` has a period of 2353 ps and 50 ps of uncertainty. Every
port of the block carries its own maximum and minimum delay, given in the
following table. A unit run reads the same file, of which synthesis uses
only the clock period (as the delay target of ABC).

===================  =========  =========
Ports                Max (ps)   Min (ps)
===================  =========  =========
Data inputs          700        50
``rst_n``            700        50
Outputs              700        50
===================  =========  =========

The constraint file holds one timing exception. Paths from ``rst_n`` to
registers are not timed, because before placement the reset is one
unbuffered net to every register and its delay would hide the data paths.
Paths from ``rst_n`` to outputs, such as ``link_disable``, stay timed.

The netlist is timed as it leaves synthesis, before floorplan. The clock is
ideal, no wire parasitics exist because nothing is placed, and no buffer is
inserted or cell resized. Setup is checked at WC and hold at BC. Because
high fanout nets are still unbuffered, some single gates show large slews.
The figures are therefore optimistic in wire delay and pessimistic in
fanout. Hold before clock tree synthesis includes the 50 ps uncertainty and
the 50 ps hold time of the register file macros, and negative hold slack on
a register wired straight to a macro or register is left to the flow's
hold fixing after clock tree synthesis.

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
Read reorder buffer bank      trv_dmar   4         256 x 512     16         64
Reorder slot table            trv_dmar   4         576 x 8       5          20
Completion entry ring         trv_dmar   4         64 x 80       2          8
Transmit posted buffer        trv_ord    4         64 x 512      8          32
Transmit completion staging   trv_ord    4         32 x 512      8          32
Inbound descriptor store      trv_ord    4         32 x 192      3          12
Inbound non-posted queue      trv_ord    4         32 x 192      3          12
Write tracking table          trv_dmaw   2         512 x 7       none       none
============================  =========  ========  ============  =========  =============

The five memories of the architecture (posted data buffer, completion pool,
read reorder buffer, transmit posted buffer and transmit completion staging)
and the five smaller tables above 4,096 bits all map to a macro of the
platform, 252 macros in all. The macro counts agree with the synthesized
netlists. The read reorder buffer has two banks per master, each with its
own slot table, and the free lines of a bank are kept in a flip-flop map
with a tree search, not in a RAM. The platform's fakeram macros are
one-port without a write mask and do not fit a 1R1W wrapper, so none is
used. Arrays shallower than 128 words leave part of each macro unused
(seven eighths for the write emit buffer). The platform also has
``fakeregfile_64x64`` and ``fakeregfile_32x46``, which would hold the
64-word and 32-word arrays in less area.

4 Area
======

The figures of this section were printed by ``make synth`` on the RTL of
main commit dfb7d62, with every unit synthesized again. Areas are in
square micrometres from the WC Liberty files, and include the register file
macros. Flip-flop cells are the sequential cells of the library, logic
cells are all other standard cells, and the tie cells that the flow adds
per module are counted as logic. The time is the wall time of the
synthesis step, three runs at a time on a machine shared with a layout run
and several testbench builds.

The runs are listed in the following table. The block holds trv_fc and
trv_ctn four times each, from one netlist, so it has 994,341 cells and
195,381 square micrometres, of which 69,310 are in 252 macros. Against main
commit 1d24174 the block lost 106,234 cells (9.7 %): trv_dmar 64,669,
trv_ord 25,690 and trv_obreq 16,175.

==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======
Run             Cells   Area     FF cells  FF area  Logic cells  Logic area  Macros  Macro area  Minutes
==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======
trv_ord         375058  72853.9  51993     18965.2  322977       29684.2     88      24204.5     62.3
trv_obreq       224151  39111.2  27258     9960.0   196853       18151.2     40      11000.0     60.5
trv_dmar        204439  49884.6  21665     7896.9   182682       16682.5     92      25305.3     18.0
trv_dmaw        54317   7395.7   9337      3403.3   44980        3992.4      0       0.0         11.0
trv_regs        22978   3134.3   3658      1333.3   19320        1801.0      0       0.0         5.8
trv_tlrx_port0  25766   5395.9   2617      953.9    23141        2242.0      8       2200.0      8.5
trv_tlrx_port1  25706   5385.7   2617      953.9    23081        2231.8      8       2200.0      9.2
trv_tlrx_port2  25801   5395.7   2617      953.9    23176        2241.8      8       2200.0      6.7
trv_tlrx_port3  25793   5400.1   2617      953.9    23168        2246.2      8       2200.0      4.4
trv_fc          2495    341.5    286       104.2    2209         237.2       0       0.0         0.4
trv_ctn         87      14.3     21        7.7      66           6.7         0       0.0         0.2
trv_top         4       0.5      0         0.0      4            0.5         0       0.0         0.1
==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======

Each unit that has sub-modules is broken down in one of the tables below,
which follow the instance tree to three levels. Sub-modules under the flow's
keep threshold are counted in their parent, as is the logic of a parent
outside its kept sub-modules (the own logic rows). Copies in a generate loop
share one row, which gives the mean of one copy, and the share is that of all
copies in the unit's area. Dots in the first column show the depth.

The sub-modules of trv_ord are given in the following table.

==================  ======  ================  ======  =======  ==========  ======  =======  =========
Instance            Copies  Module            Cells   FF area  Logic area  Macros  Area     Share (%)
==================  ======  ================  ======  =======  ==========  ======  =======  =========
trv_ord             1       trv_ord           375058  18965.2  29684.2     88      72853.9  100.0
. (own logic)       1                         2651    3.3      299.8       0       303.0    0.4
. g_port[*].u_peer  4       trv_ord_peer      15013   632.4    1212.7      0       1845.1   10.1
. . (own logic)     1                         10487   253.0    908.7       0       1161.6   6.4
. . u_out           1       trv_fifo          4526    379.4    304.0       0       683.4    3.8
. g_port[*].u_rx    4       trv_ord_rx        45694   2216.7   3684.0      6       7551.8   41.5
. . (own logic)     1                         32238   1780.0   2446.6      0       4226.6   23.2
. . u_epoch         1       trv_ord_epoch     13446   436.7    1237.2      0       1673.9   9.2
. . u_np_ram        1       trv_ram_1r1w      5       0.0      0.1         3       825.7    4.5
. . u_store         1       trv_ram_1r1w      5       0.0      0.1         3       825.7    4.5
. g_port[*].u_tx    4       trv_ord_tx        32395   1891.4   2449.4      16      8740.8   48.0
. . (own logic)     1                         4511    248.6    350.5       0       599.1    3.3
. . u_out           1       trv_fifo          7873    569.3    537.4       0       1106.8   6.1
. . u_queue         1       trv_ord_tx_queue  20011   1073.5   1561.4      16      7034.9   38.6
. . . (own logic)   1                         4720    31.3     453.1       0       484.4    2.7
. . . u_c_desc      1       trv_fifo          3800    275.9    288.6       0       564.6    3.1
. . . u_c_ram       1       trv_ram_1r1w      10      0.0      0.1         8       2200.1   12.1
. . . u_np          1       trv_fifo          6393    430.5    456.5       0       886.9    4.9
. . . u_p_desc      1       trv_fifo          5078    335.7    363.1       0       698.8    3.8
. . . u_p_ram       1       trv_ram_1r1w      10      0.0      0.1         8       2200.1   12.1
==================  ======  ================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_dmar are given in the following table. Each reorder
buffer (``u_rob0`` and ``u_rob1``, one per master) holds two banks.

======================================  ======  =================  ======  =======  ==========  ======  =======  =========
Instance                                Copies  Module             Cells   FF area  Logic area  Macros  Area     Share (%)
======================================  ======  =================  ======  =======  ==========  ======  =======  =========
trv_dmar                                1       trv_dmar           204439  7896.9   16682.5     92      49884.6  100.0
. (own logic)                           1                          46      0.0      3.6         0       3.6      0.0
. g_cpl[*].u_cpl                        4       trv_dmar_cpl       38647   1307.5   3196.4      2       5054.2   40.5
. . (own logic)                         1                          9576    158.2    845.8       0       1004.0   8.1
. . u_entries                           1       trv_ram_1r1w       4       0.0      0.1         2       550.5    4.4
. . u_fmt                               1       trv_dmar_fmt       11270   360.5    1023.6      0       1384.1   11.1
. . u_walk                              1       trv_dmar_walk      17798   788.8    1326.9      0       2115.7   17.0
. u_issue                               1       trv_dmar_issue     8461    456.7    713.0       0       1169.8   2.3
. u_rob0                                1       trv_dmar_rob       20833   1105.2   1630.4      42      14287.5  28.6
. . (own logic)                         1                          16357   909.8    1259.3      0       2169.1   4.3
. . g_bank[*].u_bank.g_row[*].u_buffer  4       trv_ram_1r1w       9       0.0      0.0         8       2200.0   17.6
. . g_bank[*].u_bank.u_freelist         2       trv_dmar_freelist  2128    96.6     177.1       0       273.7    1.1
. . . (own logic)                       1                          1546    96.6     125.1       0       221.7    0.9
. . . u_lowest                          1       trv_first_set      582     0.0      52.0        0       52.0     0.2
. . g_bank[*].u_bank.u_table            2       trv_ram_1r1w       92      1.1      8.4         5       1385.4   5.6
. u_rob1                                1       trv_dmar_rob       20511   1105.2   1549.8      42      14206.9  28.5
. . (own logic)                         1                          16035   909.8    1178.8      0       2088.6   4.2
. . g_bank[*].u_bank.g_row[*].u_buffer  4       trv_ram_1r1w       9       0.0      0.0         8       2200.0   17.6
. . g_bank[*].u_bank.u_freelist         2       trv_dmar_freelist  2128    96.6     177.1       0       273.7    1.1
. . . (own logic)                       1                          1546    96.6     125.1       0       221.7    0.9
. . . u_lowest                          1       trv_first_set      582     0.0      52.0        0       52.0     0.2
. . g_bank[*].u_bank.u_table            2       trv_ram_1r1w       92      1.1      8.4         5       1385.4   5.6
======================================  ======  =================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_obreq are given in the following table.

==================  ======  =================  ======  =======  ==========  ======  =======  =========
Instance            Copies  Module             Cells   FF area  Logic area  Macros  Area     Share (%)
==================  ======  =================  ======  =======  ==========  ======  =======  =========
trv_obreq           1       trv_obreq          224151  9960.0   18151.2     40      39111.2  100.0
. (own logic)       1                          3574    180.8    260.1       0       440.9    1.1
. g_port[*].u_pool  4       trv_obreq_pool     9771    395.5    799.8       8       3395.3   34.7
. . (own logic)     1                          9761    395.5    799.8       0       1195.2   12.2
. . u_ram           1       trv_ram_1r1w       10      0.0      0.1         8       2200.1   22.5
. g_port[*].u_tags  4       trv_obreq_tags     22374   1170.0   1731.7      0       2901.7   29.7
. u_ar_decode       1       trv_obreq_decode   2201    67.8     210.4       0       278.2    0.7
. u_aw_decode       1       trv_obreq_decode   2344    67.4     226.0       0       293.4    0.8
. u_rdissue         1       trv_obreq_rdissue  32768   1355.1   2764.5      0       4119.6   10.5
. . (own logic)     1                          4709    153.1    369.4       0       522.5    1.3
. . u_order         1       trv_obreq_idord    17474   1030.0   1453.6      0       2483.6   6.4
. . u_park          1       trv_obreq_rdpark   10585   172.0    941.5       0       1113.5   2.8
. u_rresp           1       trv_obreq_rresp    5125    52.5     439.1       0       491.6    1.3
. u_wr              1       trv_obreq_wr       49561   1974.4   4124.9      8       8299.3   21.2
. . (own logic)     1                          7888    296.0    609.4       0       905.3    2.3
. . u_emit          1       trv_obreq_wemit    11156   419.5    925.0       8       3544.6   9.1
. . . (own logic)   1                          11146   419.5    924.9       0       1344.5   3.4
. . . u_buffer      1       trv_ram_1r1w       10      0.0      0.1         8       2200.1   5.6
. . u_order         1       trv_obreq_idord    18089   1030.0   1472.0      0       2502.0   6.4
. . u_park          1       trv_obreq_wrpark   10224   134.9    931.6       0       1066.5   2.7
. . u_scan          1       trv_obreq_wscan    2204    94.0     186.8       0       280.9    0.7
==================  ======  =================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_dmaw are given in the following table. The write
tracking table (``trv_dmaw_track``) is in flip-flops.

===============  ======  ===============  =====  =======  ==========  ======  ======  =========
Instance         Copies  Module           Cells  FF area  Logic area  Macros  Area    Share (%)
===============  ======  ===============  =====  =======  ==========  ======  ======  =========
trv_dmaw         1       trv_dmaw         54317  3403.3   3992.4      0       7395.7  100.0
. (own logic)    1                        345    0.4      33.0        0       33.3    0.5
. u_master0      1       trv_dmaw_master  26967  1701.5   1984.7      0       3686.2  49.8
. . (own logic)  1                        8006   333.5    606.2       0       939.8   12.7
. . u_beatq      1       trv_fifo         8765   633.9    601.2       0       1235.1  16.7
. . u_track      1       trv_dmaw_track   10196  734.1    777.2       0       1511.3  20.4
. u_master1      1       trv_dmaw_master  27005  1701.5   1974.7      0       3676.2  49.7
. . (own logic)  1                        8009   333.5    607.0       0       940.5   12.7
. . u_beatq      1       trv_fifo         8765   633.9    601.2       0       1235.1  16.7
. . u_track      1       trv_dmaw_track   10231  734.1    766.5       0       1500.6  20.3
===============  ======  ===============  =====  =======  ==========  ======  ======  =========

The sub-modules of trv_tlrx on port 0 are given in the following table. The
other ports differ by less than 1 % in cells.

===============  ======  ===============  =====  =======  ==========  ======  ======  =========
Instance         Copies  Module           Cells  FF area  Logic area  Macros  Area    Share (%)
===============  ======  ===============  =====  =======  ==========  ======  ======  =========
trv_tlrx         1       trv_tlrx         25766  953.9    2242.0      8       5395.9  100.0
. (own logic)    1                        11684  515.4    961.3       0       1476.7  27.4
. u_decode       1       trv_tlrx_decode  4822   101.3    468.7       0       570.0   10.6
. u_pbuf         1       trv_tlrx_pbuf    9260   337.2    812.0       8       3349.2  62.1
. . (own logic)  1                        9251   337.2    812.0       0       1149.2  21.3
. . u_ram        1       trv_ram_1r1w     9      0.0      0.0         8       2200.0  40.8
===============  ======  ===============  =====  =======  ==========  ======  ======  =========

The sub-modules of trv_regs are given in the following table.

==================  ======  =============  =====  =======  ==========  ======  ======  =========
Instance            Copies  Module         Cells  FF area  Logic area  Macros  Area    Share (%)
==================  ======  =============  =====  =======  ==========  ======  ======  =========
trv_regs            1       trv_regs       22978  1333.3   1801.0      0       3134.3  100.0
. (own logic)       1                      1132   51.8     85.9        0       137.7   4.4
. g_port[*].u_port  4       trv_regs_port  5461   320.4    428.8       0       749.2   95.6
==================  ======  =============  =====  =======  ==========  ======  ======  =========

5 Block timing
==============

The figures of this section were printed by ``make synth`` on the RTL of
main commit dfb7d62, with the runs of section 4. OpenSTA linked all 994,341
cells of the unit netlists under ``trv_top`` and timed them at WC for setup
and BC for hold. Slacks are in ps at 425 MHz, and the depth counts the
cells on the path. The block misses 425 MHz at WC by 54.5 ps, on two paths
from the read address decoder of trv_obreq to the address channel ready
outputs. Every path that ends at a register meets 425 MHz. The worst hold
slack at BC is -52.0 ps, on a register wired straight to a macro input,
which the hold fixing after clock tree synthesis repairs.

The worst setup path into each unit is given in the following table, with
the units it passes through (port stands for a port of the block). The four
copies of trv_tlrx, trv_fc and trv_ctn are timed each, and the worst copy
is shown. Register names are given without the cell suffix that
synthesis adds.

=========  =============  ============  =====  ==================================================  =============================
Unit       Setup WC (ps)  Hold BC (ps)  Depth  Worst setup path                                    Units on the way
=========  =============  ============  =====  ==================================================  =============================
trv_ord    108.5          -52.0         33     ``txfc_cpld_limit`` to ``u_tx.u_queue.c_used_reg``  port, trv_fc, trv_ord
trv_obreq  114.6          -50.0         45     trv_ord ``cpl_rd_reg`` to ``u_pool.next_reg``       trv_ord, trv_obreq
trv_fc     218.5          -3.0          30     ``txfc_cpld_limit`` to ``data_room_reg``            port, trv_fc, trv_ord, trv_fc
trv_regs   276.3          -1.8          42     trv_ord ``cpl_rd_reg`` to ``err_hdr_reg``           trv_ord, trv_obreq, trv_regs
trv_tlrx   453.0          -48.6         35     ``ibd`` to ``u_pbuf.next_reg``                      trv_tlrx, trv_ord, trv_tlrx
trv_ctn    747.3          0.1           32     trv_ord ``cpl_rd_reg`` to ``cause_reg``             trv_ord, trv_obreq, trv_ctn
trv_dmar   822.9          -48.6         31     ``u_rob1`` to ``u_freelist.head_line``              trv_dmar
trv_dmaw   919.0          0.2           15     ``m_axi1_bid`` to ``u_master1.outstanding_reg``     port, trv_dmaw
=========  =============  ============  =====  ==================================================  =============================

A path between units is one that passes through two units or more. The
worst of them are given in the following table. None of the 1,868 paths
between units among the 200 worst endpoints of each unit misses 425 MHz at
WC. The worst start at the transmit credit limits of the block and pass the
credit check of trv_fc into the transmit queue of trv_ord, as before, and
the next start at ``cpl_rd_reg`` of trv_ord and end in the
completion pool of trv_obreq.

==========  =====  =====================================  =============================================  =============================
Slack (ps)  Depth  Start                                  End                                            Units on the way
==========  =====  =====================================  =============================================  =============================
108.5       33     ``txfc_cpld_limit``                    trv_ord ``g_port[0].u_tx.u_queue.c_used_reg``  port, trv_fc, trv_ord
114.6       45     trv_ord ``g_port[3].u_rx.cpl_rd_reg``  trv_obreq ``g_port[0].u_pool.next_reg``        trv_ord, trv_obreq
140.6       45     trv_ord ``g_port[1].u_rx.cpl_rd_reg``  trv_obreq ``g_port[0].u_pool.free_count_reg``  trv_ord, trv_obreq
218.5       30     ``txfc_cpld_limit``                    trv_fc ``g_class[2].data_room_reg``            port, trv_fc, trv_ord, trv_fc
276.3       42     trv_ord ``g_port[1].u_rx.cpl_rd_reg``  trv_regs ``g_port[0].u_port.err_hdr_reg``      trv_ord, trv_obreq, trv_regs
==========  =====  =====================================  =============================================  =============================

The trigger to transmit stop chain of every port passes, as the following
table shows. The path runs from the ``trig_malformed`` register of
trv_tlrx through ``stop_now`` and ``tx_stop`` of trv_ctn into the transmit
queue of trv_ord. The worst path through ``tx_stop`` from any trigger
starts at the trigger enables in trv_regs and has the same slack within
1 ps.

====  ==========  =====
Port  Slack (ps)  Depth
====  ==========  =====
0     1086.9      24
1     1100.4      24
2     1100.4      24
3     1100.4      24
====  ==========  =====

The worst paths at the block's own ports, which carry the delays of
section 2, are given in the following table.

==========  =====  ====================================  =============================================  ==================
Slack (ps)  Depth  Start                                 End                                            Units on the way
==========  =====  ====================================  =============================================  ==================
-54.5       38     trv_obreq ``u_ar_decode.s2_len_reg``  ``s_axi_awready``                              trv_obreq
-10.3       37     trv_obreq ``u_ar_decode.s2_len_reg``  ``s_axi_arready``                              trv_obreq
108.5       33     ``txfc_cpld_limit``                   trv_ord ``g_port[0].u_tx.u_queue.c_used_reg``  trv_fc, trv_ord
372.1       14     ``rst_n``                             ``s_axi_wready``                               trv_ord, trv_obreq
==========  =====  ====================================  =============================================  ==================

6 Paths that miss 425 MHz
=========================

The paths below miss 425 MHz at WC in the block on main commit dfb7d62.

trv_obreq, ``u_ar_decode.s2_len_reg`` to ``s_axi_awready`` (-54.5 ps) and ``s_axi_arready`` (-10.3 ps)
  Both address channel ready outputs depend in the same cycle on the
  length held in the second stage of the read address decoder, 38 and 37
  cells to the block output with its 700 ps output delay. The paths of
  main commit 1d24174 from the ID search of the write park (-862.3 ps and
  -776.9 ps) are gone, because the address ready now comes from held
  counts and the take of the cycle only. The logic on the way was not
  printed by this run, because the report keeps the path's end points
  and depth only.

The round trip from ``rst_n`` through trv_ord to ``s_axi_wready`` (-768.0 ps
on main commit 1d24174) now passes with 372.1 ps, because the request skid
of trv_ord_tx gives ``txr_ready`` from a flop. The path from the write
park's ID search to the order table of trv_obreq (-380.1 ps) now passes.

7 What was run
==============

The first ``make synth`` ran on main commit 30a57e4 and the second on main
commit 1d24174, with the results of that commit kept in the history of this
document. The third, whose figures are given in sections 4 and 5, ran on
main commit dfb7d62 with every unit synthesized again, three at a time.
The largest run, trv_ord, took 62 minutes and less than 1 GB. Linking the
block took 4 minutes, and timing it about 12 minutes with 6.5 GB. It fails,
as it must, on the miss of 425 MHz by 54.5 ps.

Floorplan, placement and routing are not part of ``make synth``, so no
figure of sections 4 and 5 includes wire delay, buffering, resizing or a
clock tree. Hierarchical synthesis maps each kept sub-module on its own, so
a path that crosses a sub-module boundary is not optimized across it, and
its slack is pessimistic against a flat mapping. A path between units is
found among the 200 worst endpoints of each unit, so a path between units
that is hidden at its endpoint behind a worse path inside the unit is not
listed.
