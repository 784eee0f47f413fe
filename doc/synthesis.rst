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
``syn/link.tcl`` in Yosys into ``$(BUILD)/syn/block.v``, times it with
``syn/sta.tcl`` in OpenSTA and prints the area and timing tables with
``syn/report.py``. The report fails when a run did not finish, when a
statistics file, timing report or report section is missing, when a unit is
linked as a black box, or when the linked block does not hold exactly the
cells of the unit netlists. The flow settings are given in the following
table.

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
Cells left out         the platform's list less the hold buffer cells
                       HB1xp67 to HB4xp67 (Torrevieja-RC Layout, section 2)
Temporary files        ``TMPDIR=/tmp``
=====================  ======================================================

With the hold buffer cells allowed, ABC maps some buffers to HB1xp67, the
smallest buffer of the library (488 of the 5,121 cells of the
trv_obreq_rresp run of the layout, and 73,674 cells of the block in the
run of sections 4 to 7). That run used the present list, and section 8
ran on its netlist.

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

The port delays are taken from a virtual clock ``clk_port`` of the same
period and uncertainty, which stands for the clock at the registers behind
the ports (Torrevieja-RC Interface Specification, section 2.1). In layout it
carries as source latency the smallest and the largest clock insertion
delay that clock tree synthesis gave at each corner in the layout runs
(Torrevieja-RC Layout, section 2). The timing of synthesis sees an ideal
clock at every register, and there the port clock has no latency either.

The constraint file holds no timing exception. ``rst_n`` has the port
delays of the data inputs, and synthesis and layout time every path from it
alike. Inside the block it reaches only the synchronous resets of the
registers and the gates of the block outputs, which sit in trv_top and, for
the APB response and the interrupt levels, in trv_regs (Torrevieja-RC
Microarchitecture, section 2.3), so no path runs from ``rst_n`` through one
unit into another.
Before placement the reset is one unbuffered net to every register, so the
timing of synthesis (the block timing of ``make synth`` and
``make unit-sta``, which set ``TRV_PRELAYOUT``) gives ``rst_n`` an ideal
drive. The layout runs of ``make pnr`` time the reset net as the flow
buffers it.

The netlist is timed as it leaves synthesis, before floorplan. The clock is
ideal, no wire parasitics exist because nothing is placed, and no buffer is
inserted or cell resized. Setup is checked at WC and hold at BC. Because
high fanout nets are still unbuffered, some single gates show large slews.
The figures are therefore optimistic in wire delay and pessimistic in
fanout. Hold is checked with the 50 ps uncertainty and, at a register file
macro, its 50 ps hold time. Hold repair is a step of layout, after clock
tree synthesis, and is not part of ``make synth``.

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
Transmit ring                 trv_ord    4         128 x 512     8          32
Inbound descriptor store      trv_ord    4         32 x 192      3          12
Inbound non-posted queue      trv_ord    4         32 x 192      3          12
Inbound completion queue      trv_ord    4         128 x 73      2          8
Write tracking table          trv_dmaw   2         512 x 7       none       none
============================  =========  ========  ============  =========  =============

The five memories of the architecture and the smaller tables above 4,096
bits map to 228 macros of the platform, and the macro counts agree with the
netlists of section 4. The transmit posted buffer and the transmit completion
staging of the architecture share one transmit ring per port, which also
holds the non-posted request beats (Torrevieja-RC Microarchitecture, section
5.2), with the posted capacity of 64 lines and the completion capacity of 32
lines kept. The read reorder buffer has two banks
per master, each with its own slot table, and the free lines of a bank are
kept in a flip-flop map with a tree search, not in a RAM. The platform's
fakeram macros are one-port without a write mask and do not fit a 1R1W
wrapper, so none is used. Arrays shallower than 128 words leave part of each
macro unused (seven eighths for the write emit buffer). The platform also
has ``fakeregfile_64x64`` and ``fakeregfile_32x46``, which would hold the
64-word and 32-word arrays in less area.

4 Area
======

The figures of this section were printed by ``make synth`` on main commit
ed75ca2, in the run of section 7. Areas are in square micrometres from the
WC Liberty files and include the register file macros. Flip-flop cells are
the sequential cells of the library, and logic cells are all other standard
cells, including the tie cells that the flow adds per module.

The block holds trv_fc and trv_ctn four times each, from one netlist. Its
totals are given in the following table.

=========  =======  ==========
Cells      Count    Area (um2)
=========  =======  ==========
Flip-flop  130983   47749.4
Logic      913829   83646.7
Macro      228      62711.3
Total      1045040  194107.4
=========  =======  ==========

The runs are listed in the following table. The time and the peak memory
are those that the flow logged for the synthesis step of each run, with up
to two runs at a time. The trv_obreq and trv_top runs were made by
``make synth`` on main commit ed75ca2 with ``NUM_CORES=4``. The other runs
were made with ``NUM_CORES=2``, those of trv_ord, trv_dmar and trv_dmaw on
main commit e6f9213 and the rest on main commit 6d06f37 (section 7).

==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======  ==========
Run             Cells   Area     FF cells  FF area  Logic cells  Logic area  Macros  Macro area  Minutes  Peak (GiB)
==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======  ==========
trv_ord         325901  59538.4  43369     15815.7  282468       26116.7     64      17606.0     17.9     0.7
trv_obreq       313936  50798.2  40917     14912.6  272979       24885.6     40      11000.0     28.4     0.6
trv_dmar        212235  50348.1  22030     8029.9   190113       17012.9     92      25305.3     10.7     0.5
trv_dmaw        54488   7379.9   9337      3403.3   45151        3976.6      0       0.0         3.0      0.2
trv_regs        22585   3075.5   3658      1333.3   18927        1742.2      0       0.0         1.1      0.2
trv_tlrx_port0  26233   5372.9   2611      951.7    23614        2221.2      8       2200.0      1.7      0.2
trv_tlrx_port1  26273   5378.7   2611      951.7    23654        2227.0      8       2200.0      2.1      0.2
trv_tlrx_port2  26355   5380.3   2611      951.7    23736        2228.6      8       2200.0      2.4      0.2
trv_tlrx_port3  26527   5397.6   2611      951.7    23908        2245.9      8       2200.0      2.2      0.2
trv_fc          2495    340.4    286       104.2    2209         236.1       0       0.0         0.3      0.2
trv_ctn         78      13.5     21        7.7      57           5.8         0       0.0         0.1      0.2
trv_top         215     22.3     0         0.0      215          22.3        0       0.0         0.1      0.2
==============  ======  =======  ========  =======  ===========  ==========  ======  ==========  =======  ==========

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
trv_ord             1       trv_ord           325901  15815.7  26116.7     64      59538.4  100.0
. (own logic)       1                         1939    3.3      190.2       0       193.4    0.3
. g_port[*].u_peer  4       trv_ord_peer      15006   632.4    1192.9      0       1825.4   12.3
. . (own logic)     1                         10483   253.0    893.4       0       1146.4   7.7
. . u_out           1       trv_fifo          4523    379.4    299.5       0       678.9    4.6
. g_port[*].u_rx    4       trv_ord_rx        40841   1846.7   3346.8      8       7395.0   49.7
. . (own logic)     1                         26894   1410.0   2058.7      0       3468.7   23.3
. . u_cpl_ram       1       trv_ram_1r1w      4       0.0      0.1         2       550.5    3.7
. . u_epoch         1       trv_ord_epoch     13932   436.7    1287.8      0       1724.5   11.6
. . u_np_ram        1       trv_ram_1r1w      5       0.0      0.1         3       825.7    5.5
. . u_store         1       trv_ram_1r1w      5       0.0      0.1         3       825.7    5.5
. g_port[*].u_tx    4       trv_ord_tx        25144   1474.0   1941.8      8       5615.9   37.7
. . (own logic)     1                         2402    201.9    159.6       0       361.5    2.4
. . u_out           1       trv_fifo          7870    569.3    564.6       0       1134.0   7.6
. . u_queue         1       trv_ord_tx_queue  14872   702.8    1217.7      8       4120.4   27.7
. . . (own logic)   1                         5714    91.1     561.6       0       652.7    4.4
. . . u_c_desc      1       trv_fifo          4167    275.9    294.3       0       570.2    3.8
. . . u_p_desc      1       trv_fifo          4982    335.7    361.7       0       697.4    4.7
. . . u_ring_ram    1       trv_ram_1r1w      9       0.0      0.0         8       2200.0   14.8
==================  ======  ================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_dmar are given in the following table. Each reorder
buffer (``u_rob0`` and ``u_rob1``, one per master) holds two banks.

======================================  ======  =================  ======  =======  ==========  ======  =======  =========
Instance                                Copies  Module             Cells   FF area  Logic area  Macros  Area     Share (%)
======================================  ======  =================  ======  =======  ==========  ======  =======  =========
trv_dmar                                1       trv_dmar           212235  8029.9   17012.9     92      50348.1  100.0
. (own logic)                           1                          46      0.0      3.6         0       3.6      0.0
. g_cpl[*].u_cpl                        4       trv_dmar_cpl       39555   1307.5   3205.2      2       5063.1   40.2
. . (own logic)                         1                          9722    158.2    851.4       0       1009.6   8.0
. . u_entries                           1       trv_ram_1r1w       4       0.0      0.1         2       550.5    4.4
. . u_fmt                               1       trv_dmar_fmt       12034   360.5    1059.7      0       1420.2   11.3
. . u_walk                              1       trv_dmar_walk      17796   788.8    1294.1      0       2082.9   16.5
. u_issue                               1       trv_dmar_issue     12807   589.8    1107.6      0       1697.3   3.4
. . (own logic)                         1                          11573   564.6    983.1       0       1547.7   3.1
. . u_share                             1       trv_dmar_share     1234    25.1     124.5       0       149.7    0.3
. u_rob0                                1       trv_dmar_rob       20589   1105.2   1535.4      42      14192.5  28.2
. . (own logic)                         1                          16121   909.8    1169.4      0       2079.2   4.1
. . g_bank[*].u_bank.g_row[*].u_buffer  4       trv_ram_1r1w       9       0.0      0.0         8       2200.0   17.5
. . g_bank[*].u_bank.u_freelist         2       trv_dmar_freelist  2124    96.6     175.3       0       271.9    1.1
. . . (own logic)                       1                          1542    96.6     123.3       0       219.9    0.9
. . . u_lowest                          1       trv_first_set      582     0.0      52.0        0       52.0     0.2
. . g_bank[*].u_bank.u_table            2       trv_ram_1r1w       92      1.1      7.7         5       1384.7   5.5
. u_rob1                                1       trv_dmar_rob       20571   1105.2   1545.3      42      14202.4  28.2
. . (own logic)                         1                          16103   909.8    1179.3      0       2089.1   4.1
. . g_bank[*].u_bank.g_row[*].u_buffer  4       trv_ram_1r1w       9       0.0      0.0         8       2200.0   17.5
. . g_bank[*].u_bank.u_freelist         2       trv_dmar_freelist  2124    96.6     175.3       0       271.9    1.1
. . . (own logic)                       1                          1542    96.6     123.3       0       219.9    0.9
. . . u_lowest                          1       trv_first_set      582     0.0      52.0        0       52.0     0.2
. . g_bank[*].u_bank.u_table            2       trv_ram_1r1w       92      1.1      7.7         5       1384.7   5.5
======================================  ======  =================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_obreq are given in the following table. The
completion pool (trv_obreq_pool) is not kept as a sub-module. Its chain FIFO
(``u_chains``) and its RAM keep their own rows, and the rest of each pool is
counted in the own logic of trv_obreq. The read and write side queues
(``u_park``) each keep the room of their wait classes in a sub-module of
their own (``u_room``).

===========================  ======  ==================  ======  =======  ==========  ======  =======  =========
Instance                     Copies  Module              Cells   FF area  Logic area  Macros  Area     Share (%)
===========================  ======  ==================  ======  =======  ==========  ======  =======  =========
trv_obreq                    1       trv_obreq           313936  14912.6  24885.6     40      50798.2  100.0
. (own logic)                1                           27927   810.6    2399.9      0       3210.5   6.3
. g_port[*].u_pool.u_chains  4       trv_fifo            14277   943.7    982.7       0       1926.4   15.2
. g_port[*].u_pool.u_ram     4       trv_ram_1r1w        10      0.0      0.1         8       2200.1   17.3
. g_port[*].u_tags           4       trv_obreq_tags      27560   1330.1   2150.4      0       3480.5   27.4
. u_ar_decode                1       trv_obreq_decode    2460    67.8     238.8       0       306.6    0.6
. u_aw_decode                1       trv_obreq_decode    2477    67.8     239.2       0       307.0    0.6
. u_rdissue                  1       trv_obreq_rdissue   45589   1946.7   3844.4      0       5791.1   11.4
. . (own logic)              1                           3063    153.1    226.1       0       379.2    0.7
. . u_order                  1       trv_obreq_idord     19354   1030.0   1616.2      0       2646.2   5.2
. . u_park                   1       trv_obreq_rdpark    23172   763.6    2002.1      0       2765.7   5.4
. . . (own logic)            1                           22516   745.0    1943.7      0       2688.7   5.3
. . . u_room                 1       trv_obreq_parkroom  656     18.6     58.4        0       77.0     0.2
. u_rresp                    1       trv_obreq_rresp     9967    468.0    774.7       0       1242.7   2.4
. u_wr                       1       trv_obreq_wr        58130   2456.7   4855.9      8       9512.6   18.7
. . (own logic)              1                           6040    302.9    443.0       0       745.9    1.5
. . u_emit                   1       trv_obreq_wemit     11102   419.5    908.0       8       3527.6   6.9
. . . (own logic)            1                           11092   419.5    908.0       0       1327.5   2.6
. . . u_buffer               1       trv_ram_1r1w        10      0.0      0.1         8       2200.1   4.3
. . u_order                  1       trv_obreq_idord     19354   1030.0   1616.2      0       2646.2   5.2
. . u_park                   1       trv_obreq_wrpark    19432   610.2    1700.0      0       2310.2   4.5
. . . (own logic)            1                           18776   591.6    1641.6      0       2233.2   4.4
. . . u_room                 1       trv_obreq_parkroom  656     18.6     58.4        0       77.0     0.2
. . u_scan                   1       trv_obreq_wscan     2202    94.0     188.7       0       282.7    0.6
===========================  ======  ==================  ======  =======  ==========  ======  =======  =========

The sub-modules of trv_dmaw are given in the following table. The write
tracking table (``trv_dmaw_track``) is in flip-flops.

===============  ======  ===============  =====  =======  ==========  ======  ======  =========
Instance         Copies  Module           Cells  FF area  Logic area  Macros  Area    Share (%)
===============  ======  ===============  =====  =======  ==========  ======  ======  =========
trv_dmaw         1       trv_dmaw         54488  3403.3   3976.6      0       7379.9  100.0
. (own logic)    1                        344    0.4      32.8        0       33.2    0.4
. u_master0      1       trv_dmaw_master  27054  1701.5   1972.2      0       3673.7  49.8
. . (own logic)  1                        8095   333.5    602.8       0       936.3   12.7
. . u_beatq      1       trv_fifo         8764   633.9    612.8       0       1246.6  16.9
. . u_track      1       trv_dmaw_track   10195  734.1    756.7       0       1490.8  20.2
. u_master1      1       trv_dmaw_master  27090  1701.5   1971.5      0       3673.0  49.8
. . (own logic)  1                        8094   333.5    603.5       0       937.0   12.7
. . u_beatq      1       trv_fifo         8764   633.9    612.8       0       1246.6  16.9
. . u_track      1       trv_dmaw_track   10232  734.1    755.2       0       1489.3  20.2
===============  ======  ===============  =====  =======  ==========  ======  ======  =========

The sub-modules of trv_tlrx on port 0 are given in the following table. The
ports differ only in their decoder (``u_decode``), which has 4,632 to 4,926
cells.

===============  ======  ===============  =====  =======  ==========  ======  ======  =========
Instance         Copies  Module           Cells  FF area  Logic area  Macros  Area    Share (%)
===============  ======  ===============  =====  =======  ==========  ======  ======  =========
trv_tlrx         1       trv_tlrx         26233  951.7    2221.2      8       5372.9  100.0
. (own logic)    1                        11441  513.2    922.5       0       1435.7  26.7
. u_decode       1       trv_tlrx_decode  4632   101.3    446.0       0       547.3   10.2
. u_pbuf         1       trv_tlrx_pbuf    10160  337.2    852.7       8       3389.9  63.1
. . (own logic)  1                        10151  337.2    852.7       0       1189.8  22.1
. . u_ram        1       trv_ram_1r1w     9      0.0      0.0         8       2200.0  40.9
===============  ======  ===============  =====  =======  ==========  ======  ======  =========

The sub-modules of trv_regs are given in the following table.

==================  ======  =============  =====  =======  ==========  ======  ======  =========
Instance            Copies  Module         Cells  FF area  Logic area  Macros  Area    Share (%)
==================  ======  =============  =====  =======  ==========  ======  ======  =========
trv_regs            1       trv_regs       22585  1333.3   1742.2      0       3075.5  100.0
. (own logic)       1                      1155   51.8     86.4        0       138.2   4.5
. g_port[*].u_port  4       trv_regs_port  5357   320.4    413.9       0       734.3   95.5
==================  ======  =============  =====  =======  ==========  ======  ======  =========

5 Block timing
==============

The figures of this section were printed by the link and timing steps of
``make synth`` (``syn/link.tcl``, ``syn/sta.tcl`` and ``syn/report.py``) in
the run of section 4, on main commit ed75ca2. OpenSTA linked all 1,045,040
cells and the 17 unit instances under ``trv_top`` and timed them with the
constraints of section 2, at WC for setup and at BC for hold. Slacks are in
ps at 425 MHz, and the depth counts the cells on the path.

The worst slacks of the block are given in the following table against the
targets of the requirements. Setup at WC meets 425 MHz. Hold at BC misses
by 48.7 ps (section 6).

===========  ===========  ==========  ======
Check        Target (ps)  Worst (ps)  Result
===========  ===========  ==========  ======
Setup at WC  0 or more    46.1        met
Hold at BC   0 or more    -48.7       missed
===========  ===========  ==========  ======

The worst setup path starts at the block input ``txfc_cpld_limit[44]`` and
passes through the credit check of trv_fc on port 3 into the transmit queue
of trv_ord (``u_ord/g_port[3].u_tx.u_queue.p_used_reg[4]``), where it ends
after 35 cells. The worst path between unit registers starts at
``u_epoch.cur_reg`` of trv_ord on port 1 and ends, through trv_tlrx of the
same port, in the chain FIFO of the trv_obreq completion pool, with 126.2 ps
of slack.

The worst setup path into each unit is given in the following table, with
the units it passes through (port stands for a port of the block) and the
worst hold slack at an endpoint in the unit. The four copies of trv_tlrx,
trv_fc and trv_ctn are timed each, and the worst copy is shown with its
port. Register names are given without the cell suffix that synthesis adds.

=========  =============  ============  =====  ================================================================  =============================
Unit       Setup WC (ps)  Hold BC (ps)  Depth  Worst setup path                                                  Units on the way
=========  =============  ============  =====  ================================================================  =============================
trv_ord    46.1           -48.7         35     ``txfc_cpld_limit`` to ``u_tx.u_queue.p_used_reg`` (port 3)       port, trv_fc, trv_ord
trv_obreq  126.2          -48.6         32     trv_ord ``u_epoch.cur_reg`` to ``u_pool.u_chains.mem`` (port 1)   trv_ord, trv_tlrx, trv_obreq
trv_tlrx   202.1          -48.6         34     trv_ord ``u_epoch.cur_reg`` to ``u_pbuf.next_reg`` (port 1)       trv_ord, trv_tlrx
trv_fc     216.5          -3.0          30     ``txfc_npd_limit`` to ``data_room_reg`` (port 3)                  port, trv_fc, trv_ord, trv_fc
trv_regs   444.1          -2.1          36     trv_obreq ``u_tags.beat_budget`` to ``shadow_reg``                trv_obreq, trv_regs
trv_dmaw   541.5          -0.4          27     ``u_master1.u_beatq.count`` to ``u_master0.read_line``            trv_dmaw, trv_tlrx, trv_dmaw
trv_dmar   556.0          -48.6         19     ``u_rob0`` slot table macro to ``u_freelist.head_line`` (bank 0)  trv_dmar
trv_ctn    1193.2         -0.4          19     trv_tlrx ``u_decode.tlp_tag`` to ``cause`` (port 3)               trv_tlrx, trv_obreq, trv_ctn
=========  =============  ============  =====  ================================================================  =============================

A path between units is one that passes through two units or more. None of
the 1,866 paths between units among the 200 worst endpoints of each unit
misses 425 MHz at WC. The worst of them are given in the following table.
Four of the five worst run from the transmit credit limits of the block
through the credit check of trv_fc into the transmit queue of trv_ord, and
the worst that starts at a register is the path into trv_obreq above.

==========  =====  =============================================  ===================================================  =============================
Slack (ps)  Depth  Start                                          End                                                  Units on the way
==========  =====  =============================================  ===================================================  =============================
46.1        35     ``txfc_cpld_limit[44]``                        trv_ord ``g_port[3].u_tx.u_queue.p_used_reg[4]``     port, trv_fc, trv_ord
82.5        34     ``txfc_npd_limit[2]``                          trv_ord ``g_port[0].u_tx.u_queue.p_used_reg[4]``     port, trv_fc, trv_ord
126.2       32     trv_ord ``g_port[1].u_rx.u_epoch.cur_reg[2]``  trv_obreq ``g_port[1].u_pool.u_chains.mem[15][13]``  trv_ord, trv_tlrx, trv_obreq
135.7       32     ``txfc_cpld_limit[44]``                        trv_ord ``g_port[3].u_tx.u_queue.c_used_reg[5]``     port, trv_fc, trv_ord
170.6       31     ``txfc_npd_limit[2]``                          trv_ord ``g_port[0].u_tx.u_queue.c_used_reg[5]``     port, trv_fc, trv_ord
202.1       34     trv_ord ``g_port[1].u_rx.u_epoch.cur_reg[2]``  trv_tlrx ``u_pbuf.next_reg[87][0]`` (port 1)         trv_ord, trv_tlrx
216.5       30     ``txfc_npd_limit[38]``                         trv_fc ``g_class[2].data_room_reg[11]`` (port 3)     port, trv_fc, trv_ord, trv_fc
218.8       31     ``txfc_npd_limit[38]``                         trv_fc ``g_class[0].data_used_reg[11]`` (port 3)     port, trv_fc, trv_ord, trv_fc
==========  =====  =============================================  ===================================================  =============================

The trigger to transmit stop chain of every port meets 425 MHz, as the
following table shows. The chain runs from the ``trig_malformed`` register
of trv_tlrx through ``tx_stop`` of trv_ctn into the transmit queue of
trv_ord (``u_tx.u_queue.p_used_reg``). The worst path through ``tx_stop``
from any start begins at the configuration register of the port in trv_regs
(``g_port[n].u_port.cfg``) and ends at the same register of trv_ord.

====  ===================  =====  ==============  =====
Port  trig_malformed (ps)  Depth  Any start (ps)  Depth
====  ===================  =====  ==============  =====
0     1078.5               26     1075.5          26
1     1106.3               26     1103.4          26
2     1106.3               26     1103.3          26
3     1047.3               27     1046.3          27
====  ===================  =====  ==============  =====

The three worst setup paths from the data inputs of the block are the
first, second and fourth paths between units above. The worst setup paths
to the outputs of the block are given in the following table.

==========  =====  =============================================  ====================  ================================
Slack (ps)  Depth  Start                                          End                   Units on the way
==========  =====  =============================================  ====================  ================================
383.3       24     trv_ord ``g_port[3].u_rx.u_epoch.cur_reg[2]``  ``s_rx_ready[3]``     trv_ord, trv_tlrx, trv_top, port
477.5       10     ``s_axi_wvalid``                               ``s_axi_wready``      port, trv_obreq, trv_top, port
542.3       6      ``link_up[3]``                                 ``rxfc_nph_inc[29]``  port, trv_fc, trv_top, port
==========  =====  =============================================  ====================  ================================

``rst_n`` is timed with no exception, with the port delays of the data
inputs, and before placement with an ideal drive (section 2). Its three
worst setup paths are given in the following table. All three end at a
block output of trv_regs, so every path from ``rst_n`` to a register has at
least 783.6 ps of slack.

==========  =====  =========  ================  ====================
Slack (ps)  Depth  Start      End               Units on the way
==========  =====  =========  ================  ====================
695.4       3      ``rst_n``  ``irq_err[3]``    port, trv_regs, port
695.4       3      ``rst_n``  ``irq_intx[0]``   port, trv_regs, port
783.6       2      ``rst_n``  ``s_apb_pready``  port, trv_regs, port
==========  =====  =========  ================  ====================

6 Hold before layout
====================

The block misses hold at BC in the timing of ``make synth``, with a worst
slack of -48.7 ps. Every unit has an endpoint with negative hold slack
(section 5). The timing has an ideal clock at every register and no hold
repair, which is a step of layout and is not part of ``make synth``. The
worst hold paths are given in the following table. The first is the worst
path of the block, which lies inside trv_ord (section 7). The others are
those that the report lists, the three worst hold paths between units and
the worst hold path from a data input.

==========  =====  ========================================  ==========================================================  ===================
Slack (ps)  Depth  Start                                     End                                                         Units on the way
==========  =====  ========================================  ==========================================================  ===================
-48.7       0      trv_ord ``g_port[0].u_rx.cpl_wr_reg[5]``  trv_ord ``g_port[0].u_rx.u_cpl_ram`` macro ``waddr_in[5]``  trv_ord
-48.6       0      trv_tlrx ``cpl_wr_data[0]`` (port 0)      trv_obreq ``g_port[0].u_pool.u_ram`` macro ``wdata_in[0]``  trv_tlrx, trv_obreq
-48.6       0      trv_tlrx ``ibd[0]`` (port 0)              trv_ord ``g_port[0].u_rx.u_np_ram`` macro ``wdata_in[0]``   trv_tlrx, trv_ord
-48.6       0      trv_tlrx ``ibd[0]`` (port 0)              trv_ord ``g_port[0].u_rx.u_store`` macro ``wdata_in[0]``    trv_tlrx, trv_ord
-42.1       0      ``s_axi_wdata[0]``                        trv_obreq ``u_wr.u_emit.u_buffer`` macro ``wdata_in[0]``    port, trv_obreq
==========  =====  ========================================  ==========================================================  ===================

A macro input that is wired straight to a port or a register sees only the
minimum input delay (50 ps) or the clock to output delay of the register,
against the 50 ps hold time of the macro and the 50 ps clock uncertainty.
Such paths give -42.1 ps from a port and -48.6 ps or -48.7 ps from a
register. The worst path of the block runs from the write address register
(``cpl_wr_reg``) of the inbound completion queue of trv_ord to its macro,
with a clock to output delay of 51.3 ps. The worst hold slack is -48.7 ps in
trv_ord and -48.6 ps in each of the other units with register file macros
(trv_obreq, trv_dmar and trv_tlrx). In the other units it is -3.0 ps
(trv_fc), -2.1 ps (trv_regs), -0.4 ps (trv_ctn) and -0.4 ps (trv_dmaw). The
report gives the worst hold slack of each unit, the three worst hold paths
between units and the worst hold path from a data input, and does not count
the endpoints that miss.

7 What was run
==============

The figures of sections 4 to 6 come from one run of ``make synth`` with
``SYN_JOBS=2`` and ``JOBS=4`` in a copy of the repository at main commit
ed75ca2. That run synthesized trv_obreq and trv_top, linked the block and
timed it. The ten other unit netlists were made before it in the same copy
by the flow's synthesis step alone
(``make $(BUILD)/syn/results/asap7/<run>/base/1_2_yosys.v JOBS=2``), one
run after the other, at the commits given in the following table.

===========================================================  ===========  =====================
Runs                                                         Main commit  Made by
===========================================================  ===========  =====================
trv_regs, trv_tlrx_port0 to trv_tlrx_port3, trv_fc, trv_ctn  6d06f37      flow's synthesis step
trv_ord, trv_dmar, trv_dmaw                                  e6f9213      flow's synthesis step
trv_obreq, trv_top                                           ed75ca2      ``make synth``
===========================================================  ===========  =====================

The RTL of every unit at those commits is the RTL of ed75ca2. Between
6d06f37 and ed75ca2 only the files of trv_obreq, ``rtl/trv_obreq_defs.vh``
and the round-robin arbiter ``rtl/trv_rr_arb.v`` changed in ``rtl/``, and
``trv_obreq_defs.vh`` is included only by files of trv_obreq. The netlists
of trv_ord, trv_dmar and trv_dmaw were made again at e6f9213 because these
units contain the arbiter, which changed after 6d06f37. Between e6f9213 and
ed75ca2 only files of trv_obreq changed. The configuration is the same at
all three commits. The constraint file differs between 6d06f37 and ed75ca2
only in the port clock latency figures, which synthesis does not use (it
takes only the clock period), and the timing of ``make synth`` has ideal
clocks (``TRV_PRELAYOUT``). The earlier netlists were therefore kept by
bringing their timestamps forward, not made again.

The report of the run found every run finished, no unit linked as a black
box and exactly the cells of the unit netlists in the linked block. The
steps of the run are given in the following table. The synthesis and link
steps logged their own time and memory, and the time of the timing step is
taken from the times of the files that the run wrote. The whole run was
measured with ``/usr/bin/time -v``, whose peak is that of the largest
single process.

=========================  ===========  ==========
Step                       Wall time    Peak (GiB)
=========================  ===========  ==========
Synthesis of trv_obreq     28 min 21 s  0.64
Synthesis of trv_top       5 s          0.16
Link (``syn/link.tcl``)    3 min 59 s   4.09
Timing (``syn/sta.tcl``)   8 min 10 s   not logged
``make synth``, whole run  40 min 50 s  5.17
=========================  ===========  ==========

The report gives the worst hold slack of each unit but no path for it. The
worst hold path of section 6 was found by timing the linked netlist of the
run again in OpenSTA at BC, with the same libraries and constraints, which
gave the same worst slack of -48.7 ps.

Every synthesis run of the Makefile, within ``make synth`` or by its own
target, sets ``TRV_BLOCK_SYNTH``, under which the configuration ignores the
macros that the layout run table (Torrevieja-RC Layout, sections 3 and 4)
gives trv_ord, trv_dmar, trv_obreq and trv_dmaw. Every unit was therefore
synthesized whole. Every run used the present list of cells left out
(section 1), with the hold buffer cells allowed, and 73,674 of the cells of
the block are HB1xp67. ``make unit-sta`` is not part of ``make synth``,
and no figure of sections 4 to 6 comes from it.

Floorplan, placement and routing are not part of ``make synth``, so no
figure of sections 4 to 6 includes wire delay, buffering, resizing, hold
repair or a clock tree. Hierarchical synthesis maps each kept sub-module on
its own, so a path that crosses a sub-module boundary is not optimized
across it, and its slack is pessimistic against a flat mapping. A path
between units is found among the 200 worst endpoints of each unit, so a
path between units that is hidden at its endpoint behind a worse path
inside the unit is not listed.

8 Gate-level simulation
=======================

The stitched netlist ``$(BUILD)/syn/block.v`` of section 1 is simulated in
two ways, both outside CI. ``make gls`` builds the top-level testbench on
the netlist in Verilator and runs top-level tests on it. ``make gls-reset``
starts the netlist from X in Icarus and checks the control outputs through
reset. The make variable ``GLS_NETLIST`` names the netlist, and both
targets fail when it is missing. ``GLS_RTL_UNITS`` names units that are
taken from their RTL instead of the netlist, for a partial run. Their
modules are then removed from a copy of the netlist, and the receive units
are instantiated from the RTL with their port numbers.

8.1 Models
----------

Verilator does not take the UDP tables of the platform's Verilog cell
models, so ``make gls`` builds its cell models from the RVT Liberty files
at the WC corner, with the cell functions read by Yosys
(``read_liberty -ignore_miss_func``). Icarus uses the platform's RVT
Verilog cell models in place. Delays are zero in both.

Verilator builds a module of expressions far faster than one of cell
instances. ``make gls`` therefore splits the netlist into one file per
module, and Yosys replaces every cell of a module by its function and
flattens the module (``$(BUILD)/gls/inlined/<module>.v``). The register
file macros and the unit instances of ``trv_top`` stay instances. Each unit
is then verilated and compiled alone into a library with a SystemVerilog
wrapper (``--lib-create``), and the testbench is built on ``trv_top`` with
the wrappers and libraries. A build thus needs the memory of the largest
unit, not that of the block. A module file is replaced only when its text
changes, so an unchanged unit keeps its library from an earlier run. In a
partial run the units of ``GLS_RTL_UNITS`` are compiled from their RTL into
the testbench build.

A wrapper evaluates its unit on every input change and at every clock
edge, and applies the outputs of a clock edge as nonblocking updates. A
path from a register of one unit to a register of another therefore
behaves as it does in one model.

The register file macro ``fakeregfile_128x64`` is modeled in
``dv/gls/fakeregfile_128x64.v`` from the pins of its LEF view and the
timing arcs of its Liberty view, as the following table shows. The model
is independent of the behavioural array of ``trv_ram_1r1w``.

===================  =========  =====================================================
Pin                  Direction  Behaviour in the model
===================  =========  =====================================================
``wclk``             in         Write clock, rising edge
``wen_in``           in         Write enable, sampled at the rising edge of ``wclk``
``waddr_in[6:0]``    in         Write word address
``wdata_in[63:0]``   in         Write data
``wmask_in[63:0]``   in         Bit write mask, a bit is written where it is 1
``rclk``             in         Read clock, rising edge
``ren_in``           in         Read enable, sampled at the rising edge of ``rclk``
``raddr_in[6:0]``    in         Read word address
``rdata_out[63:0]``  out        Word read at the last rising edge of ``rclk`` with
                                ``ren_in`` high, held while ``ren_in`` is low
===================  =========  =====================================================

The Liberty view times ``rdata_out`` from the rising edge of ``rclk``, so a
read has a latency of one cycle. It gives no rule for a read and a write of
one word at the same edge. The model returns the old word, as a register
file whose ports both sample before the edge does. An unknown enable or
address corrupts the words it could have written or reads X.

8.2 Top-level test
------------------

``make gls`` builds the top-level testbench of ``dv/tb`` on the netlist.
The bound checkers of ``dv/checkers`` are left out, because they reach
into unit internals that the netlist no longer has. The testbench's own
interface checks, the reference model and the scoreboard stay. Registers
start from random values, as in ``make test``. The units are built one at
a time, every step runs under an address space limit (``GLS_VMEM_KB``,
12 GiB unless given), and the C++ is compiled at ``-O1``. Each step prints its
wall time and peak resident memory.

The tests of ``GLS_TESTS`` run one after the other on one build. The
default list holds two tests. ``bringup:1`` (about 2,100 cycles) reads
the reset values of the identification, link and configuration registers,
brings up the four links and checks the credits advertised. ``main_mix:1`` (about 31,000 cycles) moves data both
ways on all four ports: inbound writes, MSI writes and reads through both
memory masters, INTx messages, and outbound memory writes, memory reads
and configuration reads from the CPU model, with completions split by the
devices and backpressure on every interface. The reference model and the
scoreboard check every transfer. It was chosen because it reaches the
inbound and outbound data paths of every port in one run.

8.3 Reset from X
----------------

``make gls-reset`` compiles the netlist with the testbench
``dv/gls/trv_gls_reset_tb.v`` in Icarus. No register has an initial value,
so every flip-flop and macro word starts at X. The clock runs from the
start, and every input is held at 0, so every valid input is low and every
link is down. ``rst_n`` is low for ``GLS_RESET_CYCLES`` cycles (8) and then
high for ``GLS_AFTER_CYCLES`` cycles (200). The Interface Specification
gives no length of reset, and a synchronous reset takes effect at the
first rising edge.

The control outputs are sampled at every falling edge, from the one after
the first rising edge in reset. In reset each must have the value of the
following table, which section 13 of the Interface Specification gives.
After ``rst_n`` rises each must stay known (0 or 1), with the first sample
half a cycle after the rise, and ``link_disable`` must stay high because
LINK_CTRL.EN is clear (Interface Specification, section 5). Data buses,
and the fields qualified by a valid or by ``s_apb_pready`` (sop, eop,
nullify, last DW index, IDs, responses, ``rlast``, ``wlast``, address and
length fields and ``s_apb_pslverr``), are not checked. The target prints
every output that fails with its first wrong cycle and value.

====================================================================  ========
Outputs                                                               In reset
====================================================================  ========
``s_rx_ready``, ``m_tx_valid``                                        0
``rxfc_ph_inc``, ``rxfc_pd_inc``, ``rxfc_nph_inc``, ``rxfc_npd_inc``  0
``link_disable``                                                      1
``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``                0
``s_axi_bvalid``, ``s_axi_rvalid``                                    0
``m_axi<m>_awvalid``, ``wvalid``, ``arvalid`` (both masters)          0
``m_axi<m>_bready``, ``rready`` (both masters)                        0
``s_apb_pready``                                                      0
``irq_err``, ``irq_intx``                                             0
====================================================================  ========

8.4 What was run
----------------

Both targets ran on the block netlist that ``make synth`` linked on main
commit ed75ca2 (sections 4 and 7), with 1,045,040 cells and 228 register
file macros, whose RTL is that of main. The netlist was the default
``GLS_NETLIST``, and every step ran under the address space limit of
12 GiB (``GLS_VMEM_KB``) on the shared build machine, beside a layout run
and ``.ci/run``, with the following commands in the copy of the
repository that made the netlist.

::

   make gls JOBS=3
   make gls-reset

Wall times and peaks are those that ``/usr/bin/time`` reported. A peak is
the resident memory of the largest single process of the step, so a step
that compiles with ``JOBS=3`` can hold up to three compilers of that size.

``make gls`` ran on the whole netlist, with every unit in gates, from an
empty gate-level build folder, and took 57 min 36 s, at a peak of 5.30 GB.
Its steps are listed in the following table. trv_fc and trv_ctn have one
library each for their four instances, and trv_top is compiled into the
testbench build.

==================  =======  ============  ==========  ============  ==========
Module              Cells    Inlining      Peak (GB)   Library       Peak (GB)
==================  =======  ============  ==========  ============  ==========
trv_ord             325,901  3 min 26 s    5.06        10 min 47 s   3.89
trv_obreq           313,936  4 min 7 s     4.84        9 min 56 s    3.68
trv_dmar            212,235  1 min 42 s    3.33        9 min 6 s     2.57
trv_dmaw            54,488   46 s          0.83        2 min 26 s    0.57
trv_regs            22,585   12 s          0.37        49 s          0.30
trv_tlrx_port0      26,233   16 s          0.47        1 min 10 s    0.38
trv_tlrx_port1      26,273   15 s          0.47        1 min 10 s    0.38
trv_tlrx_port2      26,355   15 s          0.47        1 min 11 s    0.38
trv_tlrx_port3      26,527   16 s          0.47        1 min 8 s     0.38
trv_fc              2,495    2 s           0.07        17 s          0.28
trv_ctn             78       0.3 s         0.05        11 s          0.30
trv_top             215      2 s           0.09
==================  =======  ============  ==========  ============  ==========

The testbench build and the two tests are listed in the following table.

============================  ============  ==========  ======
Step                          Wall time     Peak (GB)   Result
============================  ============  ==========  ======
Testbench build               3 min 32 s    0.42
``bringup:1``                 13 s          0.04        pass
``main_mix:1``                4 min 17 s    0.08        pass
============================  ============  ==========  ======

The tests printed the following lines.

::

   FIGURE bringup.enable_to_link_up               57.00 cycles         (model delay 40)
   FIGURE bringup.commit                           8.00 cycles         (APB write to COMMIT clear)
   TEST bringup PASSED
   FIGURE main_mix.max_writes_out_m0              45.00 writes         (limit 128)
   FIGURE main_mix.max_reads_out_m0               40.00 reads          (limit 64)
   FIGURE main_mix.max_writes_out_m1              35.00 writes         (limit 128)
   FIGURE main_mix.max_reads_out_m1               18.00 reads          (limit 64)
   TEST main_mix PASSED

``make gls-reset`` ran on the whole netlist. The Icarus compile took
3 min 17 s at a peak of 9.72 GB, and the reset run 4 min 12 s at 3.52 GB,
with ``GLS_RESET_CYCLES`` (8) and ``GLS_AFTER_CYCLES`` (200). It printed the
following line.

::

   gls-reset: PASSED, 25 control outputs known and at their reset values over 8 cycles in reset and 200 after

Every block output of the table of section 8.3 is gated with ``rst_n`` where
it leaves the block (Torrevieja-RC Microarchitecture, section 2.3), so it
is known in the first reset cycle, whatever the state registers behind it
hold before the first edge.

Not run: ``make gls`` with tests other than the two of ``GLS_TESTS``.
