==========================================
Torrevieja-RC Layout
==========================================

1 Flow
======

Torrevieja-RC is placed and routed for ASAP7 with the stock OpenROAD flow
scripts, from the same configuration (``syn/config.mk``) and constraint file
(``syn/constraint.sdc``) as synthesis. The block holds about one million
cells, far more than one layout run can take on the build machine, so it is
laid out run by run. A unit of less than 40,000 cells is one run. A larger
unit is built hierarchically, with the flow's support for hardened blocks.
Each of its sub-modules is one run at full size, with the parameters that
its parent instance gives it, and is hardened as a macro. The unit itself
is then one more run, the parent run, which places and routes its own
logic and the wiring between its sub-modules with those macros in place of
the sub-modules (section 4). The run list places and routes every module
that ``trv_top`` instantiates, directly or below, in at least one run.
``trv_top`` itself holds the wiring between the units and four cells, and
is not laid out.

Each run goes through every step of the flow: synthesis, floorplan, macro
placement, power grid, global and detailed placement with repair,
clock tree synthesis, global routing with repair, detailed routing, fill
and the final report. The settings that every run shares are given in the
following table.

======================  ====================================================
Setting                 Value
======================  ====================================================
Platform                ASAP7, RVT cells
Clock                   ``clk``, 2353 ps (425 MHz), 50 ps uncertainty
Port delays             maximum 700 ps and minimum 50 ps on every port but
                        ``clk``, from the port clock ``clk_port``
Port clock latency      62.92 ps to 340.84 ps for setup (WC), 31.99 ps to
                        228.82 ps for hold (BC), section 2
Corners                 WC (SS) and BC (FF), both loaded in every step
Core utilization        40 %, lower for runs with many port bits, 30 % in a
                        parent run, 21 % in the trv_dmaw parent
Aspect ratio            1
Core margin             2 um
Placement density       0.45, and 0.35 in the receive unit runs and the
                        write master run (section 3)
Routing layers          M2 to M7 (platform default), M2 to M5 in a macro run
Power grid              the platform's grid to M6, a grid to M5 in a macro
                        run (``syn/pdn_macro.tcl``)
Pins                    M4 and M5 (platform default)
Macros                  ``fakeregfile_128x64`` with a 2 um halo, and in a
                        parent run the macro runs with a 10 um halo
Hold repair             after clock tree synthesis and after global routing,
                        40 ps above zero, up to one buffer per instance
Threads                 ``NUM_CORES``, from ``JOBS`` of the Makefile
======================  ====================================================

The constraint file is the one described in Torrevieja-RC Synthesis,
section 2. A run puts the same maximum and minimum delays on the ports of
its own module. Paths that cross a run's ports are timed in the block by
``make synth``, not by the layout runs. In a parent run, the paths between
its own logic or ports and its macros are timed against the macros' timing
models. The constraint file holds no timing exception, so a layout run
times every path from ``rst_n``.

2 Port timing
=============

The ports of a run face registers of other units, and the ports of
``trv_top`` face registers of the SoC (Torrevieja-RC Interface
Specification, section 2.1). All of them are clocked by the same balanced
tree as the run's own registers, so a port delay is measured from the clock
at such a register, after the tree's insertion delay. The constraint file
therefore times the ports against a virtual clock, ``clk_port``, with the
period and uncertainty of ``clk``. In layout it carries a source latency
with an early and a late figure, which OpenSTA applies where each is
pessimistic. Setup takes the late figure at the launch of an input and the
early figure at the capture of an output, and hold the reverse. The same
latency applies to the maximum and the minimum port delays, so what hold
gains at an input, setup loses, and the reverse at an output. The timing of
synthesis (``TRV_PRELAYOUT``) sees an ideal clock at every register, and
there ``clk_port`` has no latency either.

The early figure is the smallest and the late figure the largest clock
insertion delay that clock tree synthesis built in the layout runs, as the
following table gives them. The figures are the rising-edge latencies from
``clk`` to the register and macro clock pins, given by
``report_clock_latency`` in OpenROAD on the run's ``4_cts.odb`` with its
``4_cts.sdc``, with propagated clocks and placement parasitics, at each
corner. Clock tree synthesis builds the tree from the placed registers,
not from the port delays, so the runs made with the earlier constraint
file were measured as they are.

=================  ========  =====================================  ===========  ===========  ===========  ===========
Run                Commit    Make target                            WC min (ps)  WC max (ps)  BC min (ps)  BC max (ps)
=================  ========  =====================================  ===========  ===========  ===========  ===========
trv_ctn            2432c17   ``make pnr PNR_RUNS=trv_ctn``          62.92        71.08        31.99        35.41
trv_obreq_bresp    2432c17   ``make pnr PNR_RUNS=trv_obreq_bresp``  64.60        72.69        32.73        36.18
trv_fc             2432c17   ``make pnr PNR_RUNS=trv_fc``           127.81       146.64       68.91        81.24
trv_tlrx_port0     8a36bb0   ``make pnr PNR_RUNS=trv_tlrx_port0``   249.64       340.84       166.54       228.82
=================  ========  =====================================  ===========  ===========  ===========  ===========

The runs of section 6 were measured in the same way by
``make pnr-insertion`` (``syn/insertion.tcl``), as the following table
shows. All but trv_tlrx_port0 lie inside the figures above. The tree of
trv_tlrx_port0 with its present floorplan (section 3), on a core of
18,029 um2, reaches 430.68 ps at WC and 308.37 ps at BC, above the late
figures of the constraint file. By the rule of this section
the late figures must rise to these, and every run must then be laid out
again. Every figure of section 6 was made with the figures above.

=======================  ===========  ===========  ===========  ===========
Run                      WC min (ps)  WC max (ps)  BC min (ps)  BC max (ps)
=======================  ===========  ===========  ===========  ===========
trv_ctn                  72.36        76.95        38.13        40.17
trv_obreq_bresp          73.54        77.96        38.66        40.99
trv_fc                   137.32       165.09       74.82        91.84
trv_obreq_decode_read    103.18       142.43       67.95        101.81
trv_obreq_decode_write   104.10       136.32       66.83        94.88
trv_tlrx_port0           316.35       430.68       209.52       308.37
=======================  ===========  ===========  ===========  ===========

The figures of each corner are therefore 62.92 ps early and 340.84 ps late
at WC, and 31.99 ps early and 228.82 ps late at BC. OpenSTA keeps one set
of constraints for both corners, which the flow loads together in every
step, and ``set_clock_latency`` has no corner option. The corner that binds
is WC for setup and BC for hold, so the constraint file gives the WC figures
as ``-max`` latencies and the BC figures as ``-min`` latencies, and sets the
single analysis type. Under it, setup takes the ``-max`` figures at both
launch and capture and hold the ``-min`` figures, whereas the default
on-chip variation analysis would take the capture latency of setup from the
``-min`` figures and that of hold from the ``-max`` ones. The flow writes
the constraints out after synthesis without the analysis type, so the file
that the flow sources after it reads the constraints of every step
(``LAYER_PARASITICS_FILE``, set to ``syn/layout_rc.tcl``) sources the
platform's parasitics and sets the analysis type again. Setup at BC
therefore sees the WC figures, which are the wider pair, and hold at WC the
BC figures, which give its launch 30.93 ps less than the WC early figure.

The largest figure is that of the receive unit, whose tree reaches 2,770
registers and the clock pins of 8 macros, and the smallest that of
trv_ctn, whose tree reaches 22 registers. A run with a shorter tree than
the receive unit's must hold its outputs for up to the difference, and a
run with a longer tree than trv_ctn's must delay its inputs by up to the
difference. The flow's hold repair after clock tree synthesis and global
routing inserts the buffers for both, and section 6 gives how far it gets.
Two settings of the configuration serve it. The repair stops by default at
a buffer count of 20 % of the instances, which in the smallest runs is
fewer than their ports need, and the flow then ends the run with RSZ-0060.
The flow sources ``syn/hold_repair.tcl`` before both steps
(``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``), which raises the limit to the
instance count. No hold repair follows detailed routing, and the
parasitics extracted after it move a repaired path by up to about 30 ps, so
the repair aims at 40 ps (``HOLD_SLACK_MARGIN``, section 6). Where the hold buffers
outnumber the cells, they do not fit the die of 40 % utilization, so the
three smallest runs are placed at lower utilization (section 3).

A virtual clock's latency given without ``-source`` is network latency,
which OpenSTA drops once the flow propagates all clocks after clock tree
synthesis, so the constraint file gives source latency only. That the
latencies apply as intended was checked with ``report_checks`` on the clock
tree (``4_cts.odb`` with ``4_cts.sdc``, propagated clocks and placement
parasitics) of the trv_ctn run of commit f7957d3, loaded by the flow's own
load step so that the analysis type is set as in every step. The worst path
from an input to a register and from a register to an output was reported
for setup and for hold at both corners. The launch and capture latencies of
these paths are given in the following table.

======  =====  ==================  ===========  ============  ==========
Corner  Check  Path                Launch (ps)  Capture (ps)  Slack (ps)
======  =====  ==================  ===========  ============  ==========
WC      Setup  Input to register   340.84       75.95         1016.52
WC      Setup  Register to output  76.70        62.92         997.83
WC      Hold   Input to register   31.99        72.44         26.29
WC      Hold   Register to output  73.24        228.82        92.47
BC      Setup  Input to register   340.84       39.67         1151.53
BC      Setup  Register to output  39.89        62.92         1347.58
BC      Hold   Input to register   31.99        38.22         24.77
BC      Hold   Register to output  38.47        228.82        -71.96
======  =====  ==================  ===========  ============  ==========

The negative hold slack at the outputs is left to the hold repairs of
clock tree synthesis and global routing, which come after this report.
The constraint files that the flow writes after synthesis and after clock
tree synthesis (``1_synth.sdc``, ``4_cts.sdc``) keep all four latencies.

3 Runs
======

The make variable ``TRV_RUN`` names a run. A run listed in
``syn/pnr_runs.txt`` takes its module, parameters and defines from its
row, and its flow folders are named after the run. Parameters are passed
to the flow as ``VERILOG_TOP_PARAMS`` and defines as ``VERILOG_DEFINES``.
A parent run also lists the runs that it takes as macros (section 4).
The runs are given in the following table, in the order in which
``make pnr`` runs them. Cells are those of synthesis at the run's settings.
The figures of full-size modules are those of Torrevieja-RC Synthesis,
section 4. Those of ``trv_obreq_bresp`` (which synthesis of the whole unit
flattens into its parent) and of the trv_dmaw parent were measured by the
flow's synthesis step at the settings of the table. The cells of a parent
run are those of its own logic, and the macros count as one cell each.
Those of the trv_ord, trv_dmar and trv_obreq parents are the own logic that
Torrevieja-RC Synthesis, section 4, gives for these units (less
``trv_obreq_bresp`` for trv_obreq), because their parent runs have not been
made. The completion unit of trv_dmar (``trv_dmar_cpl``) has 38,770 cells,
so it is one run, which also holds its walker and formatter. It is run once
for each port, because its ``PORT`` parameter sets constants of its logic
and each of the four instances is a macro of its own.

======================  =================  ================================  =======
Run                     Module             Parameters                        Cells
======================  =================  ================================  =======
trv_ctn                 trv_ctn            none                              82
trv_fc                  trv_fc             none                              2,495
trv_obreq_decode_read   trv_obreq_decode   NUM_PORTS = 4, IS_READ = 1        2,324
trv_obreq_decode_write  trv_obreq_decode   NUM_PORTS = 4, IS_READ = 0        2,344
trv_obreq_rresp         trv_obreq_rresp    NUM_PORTS = 4                     5,107
trv_obreq_bresp         trv_obreq_bresp    NUM_PORTS = 4                     299
trv_obreq_pool          trv_obreq_pool     none                              9,881
trv_obreq_tags          trv_obreq_tags     none                              22,499
trv_obreq_rdissue       trv_obreq_rdissue  NUM_PORTS = 4                     26,132
trv_obreq_wr            trv_obreq_wr       NUM_PORTS = 4                     42,424
trv_dmar_issue          trv_dmar_issue     NUM_PORTS = 4                     12,832
trv_dmar_rob            trv_dmar_rob       NUM_PORTS = 4                     20,748
trv_dmar_cpl_port0      trv_dmar_cpl       PORT = 0                          38,770
trv_dmar_cpl_port1      trv_dmar_cpl       PORT = 1                          38,770
trv_dmar_cpl_port2      trv_dmar_cpl       PORT = 2                          38,770
trv_dmar_cpl_port3      trv_dmar_cpl       PORT = 3                          38,770
trv_regs                trv_regs           NUM_PORTS = 4                     22,978
trv_tlrx_port0          trv_tlrx           NUM_PORTS = 4, PORT_ID = 0        24,847
trv_tlrx_port1          trv_tlrx           NUM_PORTS = 4, PORT_ID = 1        24,819
trv_tlrx_port2          trv_tlrx           NUM_PORTS = 4, PORT_ID = 2        24,948
trv_tlrx_port3          trv_tlrx           NUM_PORTS = 4, PORT_ID = 3        24,990
trv_dmaw_master         trv_dmaw_master    NUM_PORTS = 4, OUTSTANDING = 128  26,967
trv_ord_peer            trv_ord_peer       NUM_PORTS = 4                     15,013
trv_ord_tx              trv_ord_tx         NUM_PORTS = 4                     25,024
trv_ord_rx              trv_ord_rx         none                              32,501
trv_dmaw                trv_dmaw           NUM_PORTS = 4                     347
trv_ord                 trv_ord            NUM_PORTS = 4                     2,651
trv_dmar                trv_dmar           NUM_PORTS = 4                     46
trv_obreq               trv_obreq          NUM_PORTS = 4                     3,335
======================  =================  ================================  =======

No run sets a define. The module of every run, and the modules below it,
are placed and routed in that run, except the sub-modules that a parent run
takes as macros. The following table gives, for each module of the
hierarchy, the runs that contain it, all at full size. The shared modules
``trv_fifo``, ``trv_ram_1r1w``, ``trv_rr_arb`` and ``trv_first_set`` are
contained in many runs and are not listed.

=================  ==================================================
Module             Runs
=================  ==================================================
trv_tlrx           trv_tlrx_port0 to trv_tlrx_port3
trv_tlrx_pbuf      trv_tlrx_port0 to trv_tlrx_port3
trv_tlrx_decode    trv_tlrx_port0 to trv_tlrx_port3
trv_fc             trv_fc
trv_ctn            trv_ctn
trv_regs           trv_regs
trv_regs_port      trv_regs
trv_dmar           trv_dmar (parent)
trv_dmar_bank      trv_dmar_rob
trv_dmar_cpl       trv_dmar_cpl_port0 to trv_dmar_cpl_port3
trv_dmar_fmt       trv_dmar_cpl_port0 to trv_dmar_cpl_port3
trv_dmar_freelist  trv_dmar_rob
trv_dmar_issue     trv_dmar_issue
trv_dmar_rob       trv_dmar_rob
trv_dmar_walk      trv_dmar_cpl_port0 to trv_dmar_cpl_port3
trv_dmaw           trv_dmaw (parent)
trv_dmaw_master    trv_dmaw_master
trv_dmaw_track     trv_dmaw_master
trv_obreq          trv_obreq (parent)
trv_obreq_bresp    trv_obreq_bresp
trv_obreq_decode   trv_obreq_decode_read, trv_obreq_decode_write
trv_obreq_idord    trv_obreq_rdissue, trv_obreq_wr
trv_obreq_pool     trv_obreq_pool
trv_obreq_rdissue  trv_obreq_rdissue
trv_obreq_rdpark   trv_obreq_rdissue
trv_obreq_rresp    trv_obreq_rresp
trv_obreq_tags     trv_obreq_tags
trv_obreq_wemit    trv_obreq_wr
trv_obreq_wr       trv_obreq_wr
trv_obreq_wrpark   trv_obreq_wr
trv_obreq_wscan    trv_obreq_wr
trv_ord            trv_ord (parent)
trv_ord_epoch      trv_ord_rx
trv_ord_peer       trv_ord_peer
trv_ord_rx         trv_ord_rx
trv_ord_tx         trv_ord_tx
trv_ord_tx_queue   trv_ord_tx
=================  ==================================================

A run whose module has many port bits for its cells would not find a pin
slot for every port bit on the edge of a die at 40 % utilization. The pin
placer has about ten slots a micrometre of edge on M4 and M5, and these
runs are given a utilization at which the edge has a quarter more slots
than port bits, as the following table shows.

=======================  =========  ===========
Run                      Port bits  Utilization
=======================  =========  ===========
trv_obreq_decode_read    1,492      15 %
trv_obreq_decode_write   1,492      15 %
trv_obreq_rresp          2,889      6 %
trv_dmar_issue           2,434      20 %
trv_dmar_cpl_port0 to 3  4,627      24 %
trv_dmaw_master          3,620      25 %
trv_tlrx_port0 to 3      3,421      30 %
=======================  =========  ===========

The receive unit has slots enough at 40 %, but the wires from its 512-bit
data input pins and the buffers behind them overflow the global router next
to that edge at 40 %, so its runs are placed at 30 %. Its eight packet
buffer macros are placed by ``syn/tlrx_macros.tcl`` as four back-to-back
pairs, one in each quadrant of the core, with the signal pin edges facing
open core. The macro placer had packed them in two blocks whose channels
had signal pins on both sides. The rotation of the receive data fills M2
and M3 above its cells, so these runs are placed at a density of 0.35. With
the three settings, global routing of trv_tlrx_port0 ends with no overflow
and detailed routing with no violation (section 6).

The write master run (``trv_dmaw_master``) routes on M2 to M5 only, because
it is hardened as a macro (section 4). At 30 % utilization and a density of
0.45 its global routing ended with 178 overflows (GRT-0116), all within 11
um of the left edge, where 756 of its port bits are placed, 503 of them
``wr_desc``. Clock tree synthesis and its hold repair had raised the run
from 30,326 cells after placement to 56,216, of which 25,331 are hold
buffers. The strip of 11 um along that edge held 1.7 times the average cell
count for its area, and 5,351 of its 8,448 cells are hold buffers. The run
is therefore placed at 25 % and at a density of 0.35, which gives a die of
125.4 um against 114.9 um and 5,164 pin slots against 4,724.

The completion pool, which holds eight register file macros and is routed
to M5 as a macro run, overflowed M2 and M3 around its macros in global
routing at 40 % (16,909 overflows), so it is placed at 30 %.

4 Hierarchical build
====================

The four units past 40,000 cells (trv_ord, trv_dmar, trv_obreq and
trv_dmaw) are each laid out as one parent run over macros. The parent run
synthesizes, places and routes the unit's own logic and the wiring between
its sub-modules, while every sub-module is an instance of a macro that its
own run has hardened. The macro runs of each parent are given in the
following table with the instances that they stand for. Cells are the
parent's own, as in section 3.

=========  ======  ======================  ===================================
Parent     Cells   Macro run               Instances
=========  ======  ======================  ===================================
trv_dmaw   347     trv_dmaw_master         ``u_master0``, ``u_master1``
trv_ord    2,651   trv_ord_peer            ``g_port[*].u_peer`` (4)
                   trv_ord_tx              ``g_port[*].u_tx`` (4)
                   trv_ord_rx              ``g_port[*].u_rx`` (4)
trv_dmar   46      trv_dmar_issue          ``u_issue``
                   trv_dmar_rob            ``u_rob0``, ``u_rob1``
                   trv_dmar_cpl_port0 to   ``g_cpl[0].u_cpl`` to
                   trv_dmar_cpl_port3      ``g_cpl[3].u_cpl``, one each
trv_obreq  3,335   trv_obreq_decode_read   ``u_ar_decode``
                   trv_obreq_decode_write  ``u_aw_decode``
                   trv_obreq_rresp         ``u_rresp``
                   trv_obreq_bresp         ``u_bresp``
                   trv_obreq_pool          ``g_port[*].u_pool`` (4)
                   trv_obreq_tags          ``g_port[*].u_tags`` (4)
                   trv_obreq_rdissue       ``u_rdissue``
                   trv_obreq_wr            ``u_wr``
=========  ======  ======================  ===================================

Every unit is built at full size. The own logic of each parent is under
4,000 cells, and the largest macro run (``trv_obreq_wr``, 42,424 cells)
stays below ``PNR_MAX_CELLS`` (section 5).

A macro run is the ordinary run of its row, with two settings of its own.
Its routing stops at M5, and its power grid (``syn/pdn_macro.tcl``) ends in
M5 stripes with a ring on M4 and M5. The parent can therefore route over
the macro on M6 and M7, and the parent's M6 straps connect to the macro's
M5 stripes. These are the settings of the flow's own hierarchical designs.
After the final report, the flow's ``generate_abstract`` step writes an
abstract of the macro (``write_abstract_lef``, its pins and the whole area
of the layers it uses as an obstruction) and a timing model for each
corner (``write_timing_model``) from the routed netlist and its extracted
parasitics. The step removes the port clock latency before it writes the
models, so that they hold the macro's own clock tree and logic alone. The
Makefile copies the three views into ``macro.lef``, ``macro_WC.lib`` and
``macro_BC.lib`` of the run's results folder, with the macro named after
the run (``trv_dmaw_master_macro``, for example) and each library after its
corner. In the model of trv_dmaw_master, every setup check at an input
carries the macro's own clock tree delay (240.09 ps in the WC model).

The views are written once the macro run has its final GDS, whether or not
the run passes, so a parent can be laid out over a macro that fails its own
checks. ``syn/pnr_report.py`` then fails on the macro run, which it reports
with every parent selected.

The parent run reads the abstracts as additional LEF files and the timing
models as the additional libraries of their corners (``syn/parent.mk``).
Its synthesis reads the module of every macro run as a black box, so that
each instance keeps the parameters that the parent gives it. At the end of
the flow's canonicalization step, ``syn/macro_cells.tcl`` binds every
instance to the macro of the run whose row has the instance's module and
parameters, and drops the parameters. An instance that no row matches, a
macro run that matches no instance, and an instance that two runs match
stop synthesis. The two decoders of trv_obreq and the four completion units
of trv_dmar therefore each get the macro that was hardened with their own
parameters.

The macros are placed by the flow's macro placer, with a halo of 10 um at
30 % utilization, except in the trv_dmaw parent. Every macro has pins on
all four edges, about eight a micrometre, and the wires from its M4 pins
must leave it beside it. With a
halo of 2 um at 40 % utilization, the global placement of the trv_dmaw
parent ended with a weighted routing congestion of 1.58, above its target,
and the wider halo does not fit two macros of trv_dmaw_master side by side
on the die of 40 %.

In the trv_dmaw parent, the macro placer put both masters in one column
against the west edge of the die of 30 %, 12 um from it and 20 um apart,
and global routing overflowed over the macros and in the strip beside them
(section 6.1). Both masters read every bit of ``pb_rd_data`` (2,048 bits),
and the pins of these bits lie on all four edges of the macro, 867 of them
on the east edge. The parent run therefore places the two macros itself
(``syn/dmaw_macros.tcl``, ``MACRO_PLACEMENT_TCL``). ``u_master0`` is placed
in R0 and ``u_master1`` mirrored (MY), side by side and centred in the core,
so that their east edges face each other across a channel of 70 um and
each shared bit on that edge crosses it straight. The die is made at 21 %
utilization, which leaves about 35 um beside each macro for the wires of
the west edges, where the ``wr_desc`` pins lie. The flow's macro placer
then finds no macro left to place.

The parent's power grid is the platform's grid for
designs with hardened blocks, with M5 and M6 straps over the core and a connection from M6 to
the M5 stripes of every macro. The merged layout of the parent keeps the
macros as empty cells (``GDS_ALLOW_EMPTY``), as in the flow's own
hierarchical designs, because the parent reads their abstracts only.

The flow's ``BLOCKS`` variable, which hardens sub-modules for a parent in
the same way, is not used. It names a macro by its module and writes the
macro run into a folder named after the parent, so one module could stand
for one macro only, and it reads a single typical timing model where both
corners are loaded here. The configuration sets the same flow variables
that ``BLOCKS`` would set, from the macro runs of the run table.

The parent runs replace the flat runs of these units at reduced size.
Those of trv_ord, trv_dmar and trv_obreq, of 122,518 to 155,334 cells,
could not be started on the build machine. That of trv_dmaw, with 32
writes outstanding a master, left the write tracking tables at a quarter
of their size.

5 Running the flow
==================

``make pnr`` runs every run of the table one after another, never two at
once, because a run of 40,000 cells takes most of the build machine's
memory. ``PNR_RUNS`` selects some of them, for example
``make pnr PNR_RUNS="trv_ctn trv_fc" JOBS=2``. A run is the stock flow
command, which leaves the flow's folders ``logs``, ``reports``,
``results`` and ``objects`` under ``asap7/<run>/base`` in
``build/pnr``:

::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk TRV_RUN=<run> WORK_HOME=build/pnr

A run whose final GDS is newer than the RTL files of its unit, the shared
modules and headers, the configuration, the constraint file, the macro power
grid and its own row of the run table (the cell count aside) is not run
again. Otherwise its folders are removed and it starts from synthesis. A
parent run also depends on ``syn/parent.mk``, ``syn/macro_cells.tcl``,
``syn/dmaw_macros.tcl`` and the abstract of each of its macro runs. The
abstract depends on the macro run's final GDS, so ``make pnr
PNR_RUNS=trv_dmaw`` first brings ``trv_dmaw_master`` up to date, then writes
its views with the flow's ``generate_abstract`` target, and only then runs
the parent. A macro run that is up to date is reused, and one that fails
leaves its parent unstarted. Every run is tried even when another fails, and
the report script then runs on all runs selected.

``make pnr`` does not start a run whose cells in the run table exceed
``PNR_MAX_CELLS`` (60,000 by default, which takes about 18 GB), and the run
then fails as missing.

``syn/pnr_report.py`` prints one row per run and fails when a run, log,
report or report section is missing, when a figure cannot be parsed, or
when a run has an unrouted net, a router DRC violation or a negative setup
or hold slack. A parent run is reported with its macro runs ahead of it,
whether they were selected or not. The script also fails when the views of
a macro run are missing or do not name the macro, and when the parent's
netlist has no instance of one of its macros. For a run that stopped before the final report, it also
names the step that the run stopped in, with the error code of its log, and
the worst setup and hold slack and the cells of the last step whose metrics
give them. The figures and the files they are read from are given in
the following table. Folders are those of the run.

=======================  =====================================================
Figure                   Source
=======================  =====================================================
Synthesized cells        ``reports/synth_stat.txt``, total of the design
                         hierarchy
Cells, macros            ``logs/6_report.json``, final instance counts (cells
                         include tap cells, clock tree and repair buffers,
                         but no fill cells)
Core area                ``logs/6_report.json``, final core area
Utilization              ``logs/6_report.json``, final instance area over
                         the core area, macros included
Unrouted nets            ``logs/5_2_route.log``. The detailed routing step
                         stops with an error when a net is unrouted, and
                         prints the design area only after that check.
Router DRC violations    ``logs/5_2_route.log``, last violation count, which
                         must equal the count in ``logs/5_2_route.json`` and
                         the entries of ``reports/5_route_drc.rpt``
Hold buffers             ``results/6_final.v``, instances that the hold
                         repair names ``hold<n>``. The repair's own count
                         (RSZ-0032) falls short of the buffers that it
                         leaves in the netlist.
Setup slack              ``reports/6_finish.rpt``, worst path of
                         ``report_checks -path_delay max``, with its corner
Hold slack               ``reports/6_finish.rpt``, worst path of
                         ``report_checks -path_delay min``, with its corner
Corners                  ``reports/6_finish.rpt``, power section, which must
                         name both WC and BC
Time, memory             ``Elapsed time`` and ``Peak memory`` of every step
                         log, summed and maximized, with the abstract step
                         of a macro run
Macro views              ``macro.lef``, ``macro_WC.lib`` and
                         ``macro_BC.lib`` of a macro run's results, which
                         must name the macro ``<run>_macro``
Macro instances          ``reports/synth_stat.txt`` of a parent run, which
                         must count cells of every macro of its row
=======================  =====================================================

The final report of the flow times both corners together and gives the
worst setup path and the worst hold path over both, each with the corner it
was found at. It gives one path for each path group, that is for each
capturing clock (``clk`` and ``clk_port``), and the script takes the worst
of them. Setup slack at BC and hold slack at WC are therefore not
given on their own. They are no lower than the worst figure over both
corners, so a run that has no negative slack over both corners has none at
either.

6 Results
=========

The runs of this section were made on the present RTL (that of
commit a4e20f2), with the configuration and constraint file of commit
0d8dd41, by ``make pnr`` in a copy of the repository, two or three runs at
a time on the eight cores of the build machine. The figures printed by
``syn/pnr_report.py`` for the runs that pass are given in the following
table. Slacks are in ps at 425 MHz, the minutes are the sum of the flow's
step times, and the memory is the peak of any step.

=======================  ==========  =====  =========  ========  ===  ===========  ==========  =======  ===========
Run                      Synthesis   Cells  Core       Unrouted  DRC  Setup (ps)   Hold (ps)   Minutes  Memory (GB)
                         cells              (um2)
=======================  ==========  =====  =========  ========  ===  ===========  ==========  =======  ===========
trv_ctn                  82          528    130.4      0         0    96.67 WC     27.29 BC    2.1      1.1
trv_obreq_bresp          299         854    224.5      0         0    22.67 WC     20.90 BC    3.1      1.1
trv_obreq_decode_read    2,301       5,403  1,920.3    0         0    29.49 WC     17.56 BC    24.7     4.8
trv_obreq_decode_write   2,261       5,361  1,875.6    0         0    27.45 WC     13.76 BC    20.2     2.5
=======================  ==========  =====  =========  ========  ===  ===========  ==========  =======  ===========

Most cells that the flow adds are hold buffers. They delay the inputs of a
run, which the port clock launches as early as 31.99 ps after the edge at
BC, to the run's registers, and the paths from the run's registers to its
outputs, which the port clock captures as late as 228.82 ps after the edge.
The worst setup path of every run goes from an input to an output through
logic that is not registered at the module boundary (``trig_fatal`` to
``tx_stop`` in trv_ctn, ``bq_valid`` to ``bq_pop`` in trv_obreq_bresp,
``cfg_all`` to ``out_cmd`` in the decoders), so it carries both port delays
and the whole spread of the port clock.

The hold repair of global routing aims 40 ps above zero, because the hold
slack of a path moves by up to about 30 ps between the estimate of global
routing and the parasitics extracted after detailed routing, where no
repair follows. With a 20 ps aim, trv_obreq_decode_read ended at -0.32 ps
on ``s2_too_large_reg`` to ``out_cmd[12]``, and it passes with 40 ps.

trv_fc misses hold in both of its runs, as the following table shows. Its
outputs ``tx_ok_np``, ``tx_ok_cpl`` and ``tx_stop`` are driven both by its
registers and, through logic, by its inputs. A register path to such an
output needs about 100 ps of hold delay, while the input path to the same
output leaves less than 30 ps of setup slack, so the repair cannot add the
delay on the shared part. With the 40 ps aim, the repair of global routing
stopped with RSZ-0064 (not all hold checks repaired within the margin) at
32 ps above zero, and the extracted parasitics took that path to -27.39 ps.

==========  ========  ======  ===  ========  ==========  ===========  ============================================
Hold aim    Commit    Cells   DRC  Unrouted  Setup (ps)  Hold (ps)    Worst hold path
==========  ========  ======  ===  ========  ==========  ===========  ============================================
20 ps       53d06f1   3,783   0    0         27.68 WC    -2.25 BC     ``g_class[1].data_room_reg`` to ``tx_ok_np``
40 ps       1408fe0   4,256   0    0         22.84 WC    -27.39 BC    ``g_class[1].hdr_ok_reg`` to ``tx_ok_np``
==========  ========  ======  ===  ========  ==========  ===========  ============================================

trv_tlrx_port0 routes with every net routed and no router DRC violation,
but misses setup and hold, as the following table shows. It was made with
the configuration of commit 53d06f1, whose hold repair aims at 20 ps. Its
detailed routing was stopped once by the machine's memory limit while
another run routed, and the run went on from its global routing result
with the stock flow command of section 5 (``NUM_CORES=4``), so its minutes
leave out the 22 minutes of the stopped routing. The worst
setup path runs from the input ``pb_peer_rd_line`` to the output
``pb_peer_rd_next`` through logic alone, so it carries both port delays and
the whole port clock spread across the die. The worst hold path runs from
a register of ``ibd`` to the output of the same name.

=======================  ==========  ======  ======  =========  ========  ===  ===========  ===========  =======  ===========
Run                      Synthesis   Cells   Macros  Core       Unrouted  DRC  Setup (ps)   Hold (ps)    Minutes  Memory (GB)
                         cells                       (um2)
=======================  ==========  ======  ======  =========  ========  ===  ===========  ===========  =======  ===========
trv_tlrx_port0           24,847      44,123  8       18,028.7   0         0    -64.84 WC    -13.20 BC    99.8     13.8
=======================  ==========  ======  ======  =========  ========  ===  ===========  ===========  =======  ===========

trv_obreq_rresp routes every net with no router DRC violation and meets
hold, but misses setup, as the following table shows. Its worst setup path
runs from the input ``pool_rd_data`` to the output ``s_axi_rdata`` through
logic alone, across a die of 6 % utilization that its
2,889 port bits need (section 3), so it carries both port delays and the
whole port clock spread. It has had one run.

=======================  ==========  ======  =========  ========  ===  ===========  ==========  =======  ===========
Run                      Synthesis   Cells   Core       Unrouted  DRC  Setup (ps)   Hold (ps)   Minutes  Memory (GB)
                         cells               (um2)
=======================  ==========  ======  =========  ========  ===  ===========  ==========  =======  ===========
trv_obreq_rresp          5,256       18,131  8,407.4    0         0    -25.92 WC    11.26 BC    54.5     7.3
=======================  ==========  ======  =========  ========  ===  ===========  ==========  =======  ===========

trv_obreq_pool failed in both of its runs. At 40 % its global routing,
with routing to M5 as a macro run, overflowed M2 and M3 around its eight
register file macros (16,909 overflows, GRT-0116). At 30 %, 1,704 endpoints
missed hold after clock tree synthesis, the worst at -206.20 ps at the data
input ``wdata_in`` of a register file macro, whose hold time is 50 ps. The
repair inserted 10,641 hold buffers into a run of 10,715 placed cells, and
the detailed placement that follows it found no site for 10 of them
(DPL-0036), which ends the run.

trv_regs was laid out twice with the port clock and stopped in its hold
repair both times, so it has no routed figures. Its clock tree reaches
3,853 registers with an insertion delay of 229.59 ps to 264.37 ps at WC and
149.79 ps to 178.15 ps at BC. Its inputs therefore need up to about 100 ps
of hold delay at BC, and its outputs, launched 149.79 ps to 178.15 ps after
the edge and captured 228.82 ps after it, about 50 ps. On commit a109b5e,
with one latency pair for both corners, the repair after clock tree
synthesis raised the cells from 24,477 to 40,833 and stopped with RSZ-0066,
leaving 1,368 endpoints at BC, the worst at -72.53 ps, and the run was
stopped in global routing. On commit 5fac25f, with the latencies of each
corner, the repair after clock tree synthesis stopped with RSZ-0060 (its
buffer limit) after 4,980 hold buffers, with 3,022 endpoints left and the
worst at -110.16 ps (``intx_level_reg``). The endpoints are the registers
that take the unit's inputs (``err_hdr_reg``, ``err_status_reg``,
``shadow_reg``, ``req_wdata_reg``, ``intx_level_reg``) and the outputs of
the port configuration (``cfg_all``, 1,240 bits, ``link_enable``,
``ecam_base``). Each path needs its own delay, because each input and each
output bit ends at its own pin, so the repair needs thousands of buffers.
No change of the RTL removes them, since the unit's own tree is longer
than the early port clock figure and shorter than the late one.

6.1 Hierarchical build of trv_dmaw
----------------------------------

The trv_dmaw parent and its macro run were laid out by
``make pnr PNR_RUNS="trv_dmaw_master trv_dmaw" JOBS=3``, with ``NUM_CORES``
of 3, one run at a time, on the shared build machine. Each run was made at
most twice, and a run changed between the two only in the settings named
below. The figures printed by ``syn/pnr_report.py`` for the runs that
reached the final report are given in the following table, with the same
units as above. The core is in um2 and the utilization in percent.

=================  ========  ==========  ======  ========  ====  ========  ===  ===========  ==========  =======  =======  ===========
Run                Commit    Synthesis   Cells   Core      Util  Unrouted  DRC  Setup (ps)   Hold (ps)   Hold     Minutes  Memory (GB)
                             cells                                                                       buffers
=================  ========  ==========  ======  ========  ====  ========  ===  ===========  ==========  =======  =======  ===========
trv_dmaw_master    8302958   26,973      56,772  14,716.4  40.3  0         0    43.56 WC     -23.76 BC   25,711   76.5     13.9
=================  ========  ==========  ======  ========  ====  ========  ===  ===========  ==========  =======  =======  ===========

The first trv_dmaw_master run, on commit 83d5eaf at 30 % utilization and a
density of 0.45, stopped in global routing with GRT-0116 (section 3). After
clock tree synthesis it had 56,216 cells, 6.45 ps of setup slack and
20.03 ps of hold slack, and its steps took 22.3 minutes. The second run, at
25 % and 0.35, routed every net without a DRC violation after five passes
of the detailed router, and met setup with 43.56 ps. It fails hold by
23.76 ps at BC, on the path from the register ``u_awq.mem[0][28]`` through
one gate and the output buffer to the port ``m_axi_awaddr[7]``, and the
final report counts 707 hold violations. The hold repair of global routing
had left the run with 20.00 ps of hold slack and none violated. The path
has no hold buffer. Its launch clock reaches the register 170.03 ps after
the clock edge at BC with the parasitics that global routing estimates,
and 129.52 ps after it with the parasitics extracted from the routed
layout, while the port clock captures the output at 228.82 ps in both. Over
both corners, the rising clock insertion delay of the run is 163.99 ps to
287.30 ps on the estimated parasitics and 126.98 ps to 240.09 ps on the
extracted ones. The slack of this output fell by 43.76 ps after the last
hold repair, 40.51 ps of it in the launch clock, which is more than twice
the margin of the repair (``HOLD_SLACK_MARGIN``, section 2). The peak
memory of 13.9 GB is that of detailed routing.

Hold buffers make up 25,711 of the 56,772 cells. The hold repair reported
(RSZ-0032) 1,587 buffers after clock tree synthesis and 255 after global
routing. The hold buffer count given above for trv_regs (4,980) has the form of
these messages and may fall short in the same way.

The first trv_dmaw parent run, over these views, was made on the
configuration of commit 8302958, with the macros placed by the flow's macro
placer at 30 % utilization (section 4). Its synthesis bound ``u_master0``
and ``u_master1`` to ``trv_dmaw_master_macro`` and kept 347 cells of its own
logic, and its die is 328.1 um wide. Global routing ended its fifth pass
over the congestion with at least 70,820 tracks of overflow in the 20,000
gcells that its report lists, nearly all over the macros, where only M6 and
M7 are left, and in the 12 um strip between the macros and the west edge.
The run was stopped there, in its sixth pass. ``syn/pnr_report.py`` gives
it as stopped in global routing with, after clock tree synthesis,
-1,204.23 ps of setup slack, 22.13 ps of hold slack and 17,459 cells, in
19.7 minutes of steps and 1.7 GB.

The second parent run, on commit efd4c12, places the macros side by side
across a channel of 70 um on a die of 391.3 um (section 4). Clock tree
synthesis and its hold repair raised the run from 18,933 cells after
placement to 43,726, of which 24,780 are hold buffers. After clock tree
synthesis it had -811.79 ps of setup slack on 160 endpoints and -550.18 ps
of hold slack on 1,158. The worst hold path runs from ``rst_n`` to the one
register of the parent's own logic (``tie_reg``), whose clock the tree
delays through a chain of 17 buffers (``delaybuf``) to 621.83 ps at WC. The
hold repair stopped with RSZ-0064 (not all violations repaired within the
margin). Global routing ended with no overflow after 14 passes over the
congestion, which had been 5,012 tracks after five, nearly all over the
macros. Its setup repair ended at -1,083.11 ps on 178 endpoints, and its
hold repair found 1,726 endpoints that violate hold. The run was stopped in
that repair after 130 iterations, at -556.86 ps, so it has no routed
figures. ``syn/pnr_report.py`` gives it as stopped in global routing with
the figures of clock tree synthesis above, in 80.6 minutes of steps and 2.6
GB.

Setup fails by far in both parent runs, and the paths that fail start at
``rst_n``. A write master gates its handshake outputs (``want``,
``wr_ready``, ``free_valid`` and the AXI valid outputs) with ``rst_n``, so
the port has a combinational path to them, and in the trv_dmaw_master run
``rst_n`` is buffered to the reset logic of its registers. The timing model
gives 427.50 ps from ``rst_n`` to ``want`` of one master and 565.00 ps from
``other_want`` to ``pick`` of the other, whose picks the parent compares to
cancel a port that both masters picked (``pick_cancel``). The path from
``rst_n`` through ``want`` of one master and ``pick`` of the other, back to
``pick_cancel``, therefore carries the input delay of 700 ps at the
parent's port, both macro paths and the setup time of ``pick_cancel``.
Timed on the floorplan of the first parent run, with ideal clocks, it has
-671.86 ps of slack, and the 10 endpoints that fail setup all start at
``rst_n``. The worst path that starts at a register, which also runs
through both masters, has 487.36 ps, and the worst from another input
38.41 ps. Each macro run times its part of the path between two port
delays, while the parent puts the parts and the reset's input delay into
one cycle. A repair of the layout flow cannot shorten the macros' own
paths, so setup in the parent is a matter of the RTL or of the reset's port
delay. These paths also leave the hold repair no setup slack to delay
``rst_n``.

7 What was run
==============

The runs of the following table were made in a copy of the repository on
the present RTL, one make command per row. A run made with a
configuration older than that of commit 0d8dd41 differs from it only in the
hold aim (20 ps before commit 1408fe0).

=================================================================  ========  ===============================================
Make target                                                        Commit    Result
=================================================================  ========  ===============================================
``make pnr PNR_RUNS="trv_ctn trv_obreq_bresp" JOBS=2``             0d8dd41   both pass
``make pnr PNR_RUNS=trv_obreq_decode_read JOBS=2``                 0d8dd41   passes (second run, the first at 53d06f1
                                                                               ended at -0.32 ps of hold)
``make pnr PNR_RUNS=trv_obreq_decode_write JOBS=3``                0d8dd41   passes
``make pnr PNR_RUNS=trv_fc JOBS=3``                                53d06f1   hold -2.25 ps
``make pnr PNR_RUNS=trv_fc JOBS=2``                                1408fe0   hold -27.39 ps
``make pnr PNR_RUNS=trv_tlrx_port0 JOBS=3``                        53d06f1   routed, setup -64.84 ps, hold -13.20 ps
``make pnr PNR_RUNS=trv_obreq_rresp JOBS=4``                       aaed1dd   routed, setup -25.92 ps
``make pnr PNR_RUNS=trv_obreq_pool JOBS=2``                        0d8dd41   global routing overflow at 40 %
``make pnr PNR_RUNS=trv_obreq_pool JOBS=4``                        aaed1dd   placement failed after hold repair at 30 %
``make pnr PNR_RUNS=trv_regs JOBS=4``                              a109b5e   stopped in global routing, hold not repaired
``make pnr PNR_RUNS=trv_regs JOBS=4``                              5fac25f   stopped in clock tree synthesis, RSZ-0060
``make pnr-insertion PNR_RUNS=...`` on the six runs above          0d8dd41   clock insertion delays of section 2
=================================================================  ========  ===============================================

The trv_dmaw runs of section 6.1 were made in another copy of the
repository by the commands of the following table, one after another, with
the hold aim of 20 ps of their commits. They took 22.9 minutes, 1 hour 38
minutes and 1 hour 22 minutes of wall time, and the last two were stopped
in global routing of the parent.

===============================================================  ========  ===========================================
Make target                                                      Commit    Result
===============================================================  ========  ===========================================
``make pnr PNR_RUNS="trv_dmaw_master trv_dmaw" JOBS=3``          83d5eaf   trv_dmaw_master stopped in global routing
``make pnr PNR_RUNS="trv_dmaw_master trv_dmaw" JOBS=3``          8302958   trv_dmaw_master routed, fails hold, parent
                                                                           stopped in global routing
``make pnr PNR_RUNS="trv_dmaw_master trv_dmaw" JOBS=3``          efd4c12   parent only, macro run up to date, parent
                                                                           stopped in global routing
===============================================================  ========  ===========================================

No other run of the table has been laid out to the end on the present
RTL, so ``make pnr`` over the whole table fails. The reduced flat runs of
trv_ord, trv_dmar and trv_obreq have left the table.
