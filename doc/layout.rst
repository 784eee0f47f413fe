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
Port clock latency      62.92 ps to 469.49 ps for setup (WC), 31.99 ps to
                        342.30 ps for hold (BC), section 2
Port drive and load     inputs driven by a BUFx2, 4.0 fF on every output,
                        320 ps transition limit, 92.16 fF on an input
Corners                 WC (SS) and BC (FF), both loaded in every step
Core utilization        40 %, lower for runs with many port bits, for
                        trv_ctn, trv_obreq_bresp and trv_fc, and for
                        trv_obreq_pool (section 3), 30 % in a parent run,
                        21 % in the trv_dmaw parent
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
                        40 ps above zero, with the hold buffer cells
                        HB1xp67 to HB4xp67, a buffer limit of the instance
                        count with up to four restarts, then repeated
                        calls with and without the hold buffer cells
                        (section 2)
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
shows. The tree of trv_tlrx_port0 with its present floorplan (section 3),
on a core of 18,029 um2, is the longest of every run. It reached 430.68 ps
at WC and 308.37 ps at BC at commit 53d06f1, 459.37 ps and 333.04 ps at
commit 15bcfef, and 469.49 ps and 342.30 ps at commit fa98e4b, each in a
run whose constraint file carried the figures of the run before it. The
late figures of the constraint file are those of commit fa98e4b.

=======================  ===========  ===========  ===========  ===========
Run                      WC min (ps)  WC max (ps)  BC min (ps)  BC max (ps)
=======================  ===========  ===========  ===========  ===========
trv_ctn                  72.36        76.95        38.13        40.17
trv_obreq_bresp          73.54        77.96        38.66        40.99
trv_fc                   137.32       165.09       74.82        91.84
trv_obreq_decode_read    103.18       142.43       67.95        101.81
trv_obreq_decode_write   104.10       136.32       66.83        94.88
trv_tlrx_port0 (53d06f1) 316.35       430.68       209.52       308.37
trv_tlrx_port0 (15bcfef) 327.68       459.37       217.76       333.04
trv_tlrx_port0 (fa98e4b) 328.18       469.49       218.93       342.30
=======================  ===========  ===========  ===========  ===========

The figures of each corner are therefore 62.92 ps early and 469.49 ps late
at WC, and 31.99 ps early and 342.30 ps late at BC. OpenSTA keeps one set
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
The configuration serves it in three ways. First, the platform leaves
out every cell of the thin xp sizes, and with them the hold buffer cells
HB1xp67 to HB4xp67. In the fast corner's library, HB4xp67 has about three
times the delay of BUFx2 at a light load for 1.4 times its area, so a port
that must be held for 200 ps takes about a third of the buffers. The
configuration therefore sets ``DONT_USE_CELLS`` to the platform's list less
these four cells. It is set with ``override``, because the platform's
configuration is read after this file and sets the list again. The flow's
port buffers are kept at BUFx2 (``BUFFER_PORTS_ARGS``), where they would
otherwise take a hold buffer. Every step may use the four cells. ABC in
the flow's synthesis step maps some buffers to HB1xp67, and global
placement removes these with every other buffer of synthesis, so in the
runs of section 6 the four cells appear only as hold buffers of the
repair.

Second, the repair stops by default at a buffer count of 20 % of the
instances, which in the smallest runs is fewer than their ports need, and
the flow then ends the run with RSZ-0060. The flow sources
``syn/hold_repair.tcl`` before both steps (``PRE_CTS_TCL``,
``PRE_GLOBAL_ROUTE_TCL``), which raises the limit to the instance count,
the most that the repair takes. A repair that still stops at the limit is
restarted on the repaired design, whose instance count then includes the
buffers of the earlier call, up to four restarts in all.

Third, in the OpenROAD of the build machine (26Q2), the hold repair ends
after the first pass in which it takes back a buffer that broke setup,
because it then clears its count of inserted buffers and sees no progress,
as its debug trace of the repair shows. While the worst hold slack is
below the repair's aim, the same file therefore calls the hold repair
again for as long as a call gains, up to 20 calls with every buffer and
then up to 20 more without the hold buffer cells. HB4xp67 adds about
100 ps at WC and goes on every failing load of a net at once, which a path
from an input to an output, with its 625 ps of setup budget, rarely has
room for, so the last calls repair in the smaller steps of BUFx2. The
repeated calls cost setup slack where they act (section 6).

No hold repair follows detailed routing, and the parasitics extracted after
it take up to about 42 ps off the worst hold slack of a run (trv_dmaw_master,
section 6), while the repair aims at 40 ps (``HOLD_SLACK_MARGIN``). The
runs trv_ctn, trv_obreq_bresp and trv_fc are placed at 10, 15 and 20 %
utilization, which leaves room for hold buffers of several times their
cells (section 3).

A virtual clock's latency given without ``-source`` is network latency,
which OpenSTA drops once the flow propagates all clocks after clock tree
synthesis, so the constraint file gives source latency only. That the
latencies apply as intended was checked with ``report_checks`` on the clock
tree (``4_cts.odb`` with ``4_cts.sdc``, propagated clocks and placement
parasitics) of the trv_ctn run of commit 15bcfef, loaded by the flow's own
load step so that the analysis type is set as in every step. The worst path
from an input to a register and from a register to an output was reported
for setup and for hold at both corners. The launch and capture latencies of
these paths are given in the following table.

======  =====  ==================  ===========  ============  ==========
Corner  Check  Path                Launch (ps)  Capture (ps)  Slack (ps)
======  =====  ==================  ===========  ============  ==========
WC      Setup  Input to register   430.68       78.51         695.72
WC      Setup  Register to output  76.11        62.92         662.45
WC      Hold   Input to register   31.99        74.42         65.56
WC      Hold   Register to output  74.32        308.37        299.70
BC      Setup  Input to register   430.68       40.81         961.30
BC      Setup  Register to output  39.79        62.92         1206.88
BC      Hold   Input to register   31.99        39.01         45.25
BC      Hold   Register to output  38.88        308.37        -18.23
======  =====  ==================  ===========  ============  ==========

The database already holds the hold buffers of the repair after clock tree
synthesis, and the negative hold slack at the outputs is left to the repair
after global routing.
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
flow's synthesis step at the settings of the table, and so was that of
``trv_obreq_pool``. The cells of a parent
run are those of its own logic, and the macros count as one cell each.
Those of the trv_ord, trv_dmar and trv_obreq parents are the own logic that
an earlier synthesis gave for these units (less ``trv_obreq_bresp`` for
trv_obreq), because their parent runs have not been made. The completion
unit of trv_dmar (``trv_dmar_cpl``) has 39,557 cells,
so it is one run, which also holds its walker and formatter. It is run once
for each port, because its ``PORT`` parameter sets constants of its logic
and each of the four instances is a macro of its own.

======================  =================  ================================  =======
Run                     Module             Parameters                        Cells
======================  =================  ================================  =======
trv_ctn                 trv_ctn            none                              78
trv_fc                  trv_fc             none                              2,495
trv_obreq_decode_read   trv_obreq_decode   NUM_PORTS = 4, IS_READ = 1        2,361
trv_obreq_decode_write  trv_obreq_decode   NUM_PORTS = 4, IS_READ = 0        2,193
trv_obreq_rresp         trv_obreq_rresp    NUM_PORTS = 4                     5,141
trv_obreq_bresp         trv_obreq_bresp    NUM_PORTS = 4                     299
trv_obreq_pool          trv_obreq_pool     none                              20,480
trv_obreq_tags          trv_obreq_tags     none                              23,425
trv_obreq_rdissue       trv_obreq_rdissue  NUM_PORTS = 4                     27,699
trv_obreq_wr            trv_obreq_wr       NUM_PORTS = 4                     43,365
trv_dmar_issue          trv_dmar_issue     NUM_PORTS = 4                     12,693
trv_dmar_rob            trv_dmar_rob       NUM_PORTS = 4                     20,517
trv_dmar_cpl_port0      trv_dmar_cpl       PORT = 0                          39,557
trv_dmar_cpl_port1      trv_dmar_cpl       PORT = 1                          39,557
trv_dmar_cpl_port2      trv_dmar_cpl       PORT = 2                          39,557
trv_dmar_cpl_port3      trv_dmar_cpl       PORT = 3                          39,557
trv_regs                trv_regs           NUM_PORTS = 4                     22,586
trv_tlrx_port0          trv_tlrx           NUM_PORTS = 4, PORT_ID = 0        26,760
trv_tlrx_port1          trv_tlrx           NUM_PORTS = 4, PORT_ID = 1        26,802
trv_tlrx_port2          trv_tlrx           NUM_PORTS = 4, PORT_ID = 2        26,881
trv_tlrx_port3          trv_tlrx           NUM_PORTS = 4, PORT_ID = 3        27,053
trv_dmaw_master         trv_dmaw_master    NUM_PORTS = 4, OUTSTANDING = 128  27,017
trv_ord_peer            trv_ord_peer       NUM_PORTS = 4                     15,008
trv_ord_tx              trv_ord_tx         NUM_PORTS = 4                     26,148
trv_ord_rx              trv_ord_rx         none                              40,491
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
and detailed routing with no violation (section 6.2).

The write master run (``trv_dmaw_master``) routes on M2 to M5 only, because
it is hardened as a macro (section 4). In a run with BUFx2 hold buffers
alone, at 30 % utilization and a density of 0.45, its global routing ended
with 178 overflows (GRT-0116), all within 11 um of the left edge, where
756 of its port bits are placed, 503 of them ``wr_desc``. Clock tree
synthesis and its hold repair had raised that run from 30,326 cells after
placement to 56,216, of which 25,331 were hold buffers. The strip of 11 um
along that edge held 1.7 times the average cell count for its area, and
5,351 of its 8,448 cells were hold buffers (section 6.2). The run
is therefore placed at 25 % and at a density of 0.35, which gives a die of
125.4 um against 114.9 um and 5,164 pin slots against 4,724.

The completion pool, which holds eight register file macros and is routed
to M5 as a macro run, overflowed M2 and M3 around its macros in global
routing at 40 % (16,909 overflows), so it is placed at 30 %. The runs
trv_ctn, trv_obreq_bresp and trv_fc, whose hold buffers with BUFx2 alone
outnumbered their cells or came near them, are placed at 10, 15 and 20 %.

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
4,000 cells, and the largest macro run (``trv_obreq_wr``, 43,365 cells)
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

A run whose final GDS is newer than the RTL files of its module and of every
module below it (found in the RTL by ``syn/run_sources.py``), the shared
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

The runs of this section were made by ``make pnr`` in a copy of the
repository, one to three runs at a time on the eight cores of the build
machine, with the flow settings of section 2. The late figures of the port
clock that each run was made with are given in its row (WC and BC, in ps),
and its command in section 7. The figures are those printed by
``syn/pnr_report.py``. Slacks are in ps at 425 MHz, the minutes are the sum
of the flow's step times, and the memory is the peak of any step. No run
has a capacitance limit violation. trv_tlrx_port0 at commit fa98e4b has 29
transition limit violations and trv_obreq_tags 6, and the others none.

=======================  ========  ===============  ==========  ======  =========  ========  ===  ===========  ===========  =======  =======  ===========
Run                      Commit    Late figures     Synthesis   Cells   Core       Unrouted  DRC  Setup (ps)   Hold (ps)    Hold     Minutes  Memory (GB)
                                   (ps)             cells               (um2)                                               buffers
=======================  ========  ===============  ==========  ======  =========  ========  ===  ===========  ===========  =======  =======  ===========
trv_obreq_decode_read    f4bdb28   469.49, 342.30   2,496       4,578   2,042.8    0         0    24.13 WC     -105.10 BC   1,025    15.9     2.5
trv_obreq_decode_write   f4bdb28   469.49, 342.30   2,541       4,600   2,069.8    0         0    44.18 WC     -112.84 BC   1,013    16.0     2.6
trv_tlrx_port0           fa98e4b   459.37, 333.04   26,233      40,808  18,028.7   0         0    -229.43 WC   -178.35 BC   8,881    172.1    13.6
trv_ctn                  15bcfef   430.68, 308.37   78          359     130.4      0         0    67.60 WC     -60.92 BC    163      3.5      1.1
trv_obreq_bresp          15bcfef   430.68, 308.37   284         608     223.7      0         0    20.09 WC     -135.22 BC   112      6.6      1.1
trv_fc                   15bcfef   430.68, 308.37   2,495       3,624   1,688.7    0         0    17.13 WC     -147.74 BC   569      21.0     2.0
trv_obreq_rresp          5779363   430.68, 308.37   n/r         21,103  18,983.6   n/r       n/r  -26.01 WC    -21.37 BC    7,204    113.0    11.0
trv_obreq_tags           0e37e07   430.68, 308.37   22,233      29,189  7,302.5    0         0    -64.09 WC    -72.99 BC    6,363    36.6     9.0
=======================  ========  ===============  ==========  ======  =========  ========  ===  ===========  ===========  =======  =======  ===========

The runs of commits f4bdb28 and fa98e4b hold the present RTL of their
modules, apart from trv_tlrx_port0, whose RTL is unchanged since. The
decoder runs of commit 15bcfef, on the RTL before the decoder resolved its
request in its first stage, gave -60.34 ps and -64.90 ps of hold. The
trv_tlrx_port0 run of commit fa98e4b misses setup from ``ibd_ready`` to
``cpl_arrive_desc[170]`` and hold from ``pb_rd_en`` to
``pb_peer_rd_grant``, both paths from an input to an output, and both
decoder runs miss hold from ``out_ready`` to ``in_ready``.

The trv_obreq_wr run of commit e6f9213, with the present figures, was
stopped by the flow in global routing with congestion (GRT-0116). It has
58,356 cells from synthesis on a core of 23,818.3 um2 at 40 % utilization,
routed on M2 to M5 as a macro run of the trv_obreq parent, and after the
router's 30 extra iterations 11,904 overflows were left, 5,509 of them on
M2 and 4,134 on M3. Its steps took 102.9 minutes at a peak of 1.9 GB. It
was run once.

The trv_obreq_tags run of commit d93a596, which holds the present RTL of
the tag table, with the present figures, was still in detailed routing when
these figures were taken, in the router's third optimization pass with 909
violations left, and has no final figures. It has 27,599 cells from
synthesis. After global routing it gave -71.15 ps of setup slack at WC
(total -427.53 ps) and -106.52 ps of hold slack at BC, at the output
``trig_cto``.

The synthesis cells, unrouted nets and DRC count of the trv_obreq_rresp
run were not kept with its other figures (n/r). Its clock tree reaches
244.58 ps to 337.87 ps at WC and 163.05 ps to 246.83 ps at BC.

Every run of the table routes with no DRC violation and misses hold on a
path from an input to an output: ``trig_fatal`` to ``tx_stop`` in trv_ctn,
``bq_valid[0]`` to ``bq_pop[0]`` in trv_obreq_bresp, ``link_up`` to
``tx_ok_cpl`` in trv_fc, ``out_ready`` to ``in_ready`` in both decoder
runs, ``s_axi_rdata[350]`` to an output in trv_obreq_rresp,
``arrive_desc[133]`` to ``trig_cto`` in trv_obreq_tags and ``pb_rd_en`` to
``pb_peer_rd_grant`` in trv_tlrx_port0. Such a path is launched by the port
clock at its early figure and captured at its late one, so with the
present figures at BC it must take at least 260.31 ps of the 342.30 ps
spread less the two 50 ps port delays and the 50 ps uncertainty (342.30 -
31.99 - 50), and the repair aims 40 ps above that. At WC the same path has
496.43 ps for all its logic and buffers (2353 - 50 - 700 - 700 - 469.49 +
62.92). The delay that a hold buffer adds at WC is about twice what it adds
at BC, so the buffers that give a path its 300 ps at BC take all of its WC
budget, and each run ends with its setup slack spent and its hold unmet.
With the earlier late figures (340.84 ps and 228.82 ps) the same runs
passed (section 6.2). No flow setting closes such a path. It needs a
register stage in the RTL or a port clock model with a smaller spread.

A register stage does not fit every such path. A search of the RTL of each
run for paths from an input to an output, with Yosys on the run's module
and parameters, finds them in 22 of the 29 runs. Several carry the stated
cycle figures that have no cycle to spare: the path from a released
completion to R (``rel_valid`` to ``chain_pop`` in trv_obreq_tags, the
release ready of trv_obreq and the completion events of trv_tlrx) carries
the 8 cycles of Torrevieja-RC Interface Specification, section 10, which
the block meets exactly, and the receive discard and the cycles from which
a contained port is no longer RUNNING are stated to the cycle (section
11). The MMIO figure of 10 cycles from AR to the first TLP beat has 3
cycles spare, for five paths that would each take one. A smaller spread
needs a clock tree of the block balanced to the insertion delays of the
units, which no run of the flow here builds or measures. The misses stand,
and are listed in the README.

The trv_tlrx_port0 run of commit 15bcfef was ended in detailed routing by
the build machine's memory limit, after 2 h 0 min and with 1,900
violations left in the router's second optimization pass. Its global
routing step gave -185.12 ps of setup and -111.01 ps of hold. The run of
commit fa98e4b, with no other run beside it, routed in 172 minutes of step
time at 13.6 GB.

The trv_obreq_rresp and trv_obreq_tags runs also miss setup, on paths from
an input to a register. In trv_obreq_rresp it is ``rq_valid[2]`` to the
read line register of the completion pool (-26.01 ps). In trv_obreq_tags
it is ``arrive_desc[99]`` to ``next_addr_reg[2][3]`` (-64.09 ps, total
negative slack -1,026.48 ps), where hold buffers added for the input take
about 480 ps of the path's 1,428 ps. The path from ``arrive_desc`` to
``trig_cto`` that missed setup by 159.01 ps after global routing at commit
7a16a9b misses hold in this run and is not its worst setup path.

Every output of a run is captured by the port clock as late as 342.30 ps
after the edge at BC, so a path from a register to an output needs about
300 ps of hold delay, which the hold repair adds at each output bit, and
every input of a run whose clock tree is longer than the early figure
needs its own delay as well. The runs of the run table that this section
does not name have not been laid out with the present constraint file
(section 7).

6.1 Hierarchical build of trv_dmaw
----------------------------------

The trv_dmaw parent has no figures on the present RTL. Its run over the
views of the trv_dmaw_master run of section 6 was stopped in global
placement (section 7). A write master
does not gate its handshake outputs with ``rst_n`` (Torrevieja-RC
Microarchitecture, section 2.3), so the path from ``rst_n`` through both
masters to ``pick_cancel``, which failed setup by about 670 ps in the
earlier parent runs, is not in the RTL. The block
timing of ``make synth`` gives 773.4 ps as the worst setup slack of any
path from ``rst_n`` (Torrevieja-RC Synthesis, section 5).

6.2 Earlier runs
----------------

The runs of the following table were made with the earlier late figures of
the port clock, 340.84 ps at WC and 228.82 ps at BC, and the flow settings
of section 2, on the RTL of main commit 3674270. They give a path from an
input to an output 625 ps at WC and ask about 190 ps of it at BC. The
runs at commit 8466a22 lack the repeated hold calls of section 2.

=======================  ========  ==========  ======  =========  ========  ===  ===========  ==========  =======  =======  ===========
Run                      Commit    Synthesis   Cells   Core       Unrouted  DRC  Setup (ps)   Hold (ps)   Hold     Minutes  Memory (GB)
                                   cells               (um2)                                              buffers
=======================  ========  ==========  ======  =========  ========  ===  ===========  ==========  =======  =======  ===========
trv_ctn                  7a16a9b   78          312     130.4      0         0    100.07 WC    30.59 BC    116      3.3      1.1
trv_fc                   7a16a9b   2,495       3,846   1,688.7    0         0    18.87 WC     16.06 BC    853      14.4     1.9
trv_obreq_decode_read    7a16a9b   2,353       4,087   1,917.9    0         0    53.02 WC     18.94 BC    690      16.6     2.1
trv_obreq_decode_write   7a16a9b   2,195       3,957   1,808.4    0         0    31.47 WC     18.56 BC    703      17.1     2.0
trv_obreq_bresp          7a16a9b   284         665     223.7      0         0    22.87 WC     22.37 BC    176      5.6      1.1
trv_obreq_rresp          8466a22   5,121       13,732  7,996.6    0         0    -5.34 WC     -21.19 BC   4,896    42.7     6.1
trv_dmar_issue           7a16a9b   12,526      18,042  8,407.4    0         0    32.59 WC     7.57 BC     4,004    57.3     6.7
trv_ord_peer             7a16a9b   15,023      20,719  4,534.4    0         0    12.90 WC     10.51 BC    4,678    57.5     6.2
trv_dmaw_master          8466a22   27,016      44,691  14,650.9   0         0    14.96 WC     -3.09 BC    13,581   99.0     13.1
=======================  ========  ==========  ======  =========  ========  ===  ===========  ==========  =======  =======  ===========


Of these, trv_ctn, trv_fc, trv_obreq_decode_read, trv_obreq_decode_write,
trv_obreq_bresp, trv_dmar_issue and trv_ord_peer passed. trv_obreq_rresp
missed setup by 5.34 ps and hold by 21.19 ps from ``pool_rd_data`` to
``s_axi_rdata``, an input-to-output path through its read data
multiplexer, which the present RTL has replaced by a register stage
(Torrevieja-RC Microarchitecture, section 5.1). trv_dmaw_master missed hold
by 3.09 ps at ``m_axi_wdata[495]``, where detailed routing took 41.68 ps off
the 38.59 ps that the repair of global routing left. trv_obreq_tags was
stopped in detailed routing with -159.01 ps of setup slack after global
routing, at the output ``trig_cto``, whose path from ``arrive_desc`` the
present RTL has shortened (Torrevieja-RC Microarchitecture, section 5.1).


The runs of section 7 that were made before the constraint file had port
drives and loads were made on earlier RTL, and their figures do not
stand for the block. Three of their findings bear on the runs still to be
made. trv_regs stopped in its hold repair twice, with thousands of
endpoints, because its clock tree is longer than the early port clock
figure at its inputs and shorter than the late one at its outputs, and
each of its 1,240 configuration output bits needs its own delay.
trv_obreq_pool overflowed global routing around its eight register file
macros at 40 % utilization, and at 30 % its hold repair put 10,641 buffers
at the macros' data inputs, whose hold time is 50 ps. trv_tlrx_port0
routed with no DRC violation but missed setup by 64.84 ps on a path from
an input to an output through logic alone (``pb_peer_rd_line`` to
``pb_peer_rd_next``), which carries both port delays and the whole port
clock spread, as the path that trv_obreq_rresp missed above did.

7 What was run
==============

The runs with port drives and loads were made by the commands of the
following table, each in a copy of the repository at the commit given,
one to four at a time. The rows of commit 15bcfef and later have the late
figures of the port clock given in section 6, and the rows before them the
earlier ones (340.84 ps and 228.82 ps). The runs at commits ab6061c to 3674270 had neither the hold
buffer cells nor the repeated repairs of section 2. Their figures are
given in the table and no longer stand for the flow. The copy that ran the
third command of commit 8466a22 was moved to commit 7a16a9b while
trv_obreq_rresp was in detailed routing, after its last hold repair, so
the runs after it in that command were made at 7a16a9b. trv_ctn was also
run once on commit 24d6d3d with a copy of the constraint file that leaves
out the output load, where it passed with 340 hold buffers, 57.34 ps of
setup slack and 29.51 ps of hold slack, and once with one that leaves out
the input driving cell, where it stopped like the present file, after 199
hold buffers.

======================================================================================================================================================  =======  ============================================
Make target                                                                                                                                             Commit   Result
======================================================================================================================================================  =======  ============================================
``make pnr PNR_RUNS="trv_ctn trv_fc" JOBS=4``                                                                                                           ab6061c  trv_ctn stopped in clock tree synthesis at
                                                                                                                                                                 its buffer limit, trv_fc routed, hold -37.69
                                                                                                                                                                 ps
``make pnr PNR_RUNS="trv_ctn trv_dmaw" JOBS=4``                                                                                                         24d6d3d  trv_ctn stopped in clock tree synthesis,
                                                                                                                                                                 trv_dmaw_master stopped in global routing at
                                                                                                                                                                 66,562 cells, the parent not started
``make pnr PNR_RUNS="trv_obreq_bresp trv_obreq_decode_read trv_obreq_decode_write" JOBS=2``                                                             1fc8b79  bresp routed, hold -17.09 ps, decode_read
                                                                                                                                                                 passes, decode_write passes
``make pnr PNR_RUNS="trv_obreq_rresp trv_obreq_tags" JOBS=3``                                                                                           3674270  rresp stopped in global routing at 17,820
                                                                                                                                                                 cells, tags stopped in its floorplan to
                                                                                                                                                                 leave memory to the gate-level runs, no
                                                                                                                                                                 figures
``make pnr PNR_RUNS=trv_dmaw_master JOBS=4``                                                                                                            8466a22  routed, hold -3.09 ps
``make pnr PNR_RUNS=trv_ctn JOBS=2``                                                                                                                    8466a22  passes, hold 6.28 ps
``make pnr PNR_RUNS="trv_ctn trv_obreq_bresp trv_fc trv_obreq_decode_read trv_obreq_decode_write trv_obreq_rresp trv_dmar_issue trv_ord_peer" JOBS=3``  8466a22  trv_ctn up to date, bresp routed, hold
                                                                                                                                                                 -53.02 ps, fc routed, hold -47.12 ps,
                                                                                                                                                                 decode_read and decode_write pass, rresp
                                                                                                                                                                 routed, setup -5.34 ps and hold -21.19 ps,
                                                                                                                                                                 then at 7a16a9b dmar_issue passes, and the
                                                                                                                                                                 command was stopped at the start of
                                                                                                                                                                 trv_ord_peer, which its own command below
                                                                                                                                                                 ran
``make pnr PNR_RUNS="trv_obreq_bresp trv_fc trv_ctn trv_obreq_decode_read trv_obreq_decode_write" JOBS=2``                                              7a16a9b  bresp passes, fc passes, ctn passes,
                                                                                                                                                                 decode_read and decode_write pass with the
                                                                                                                                                                 cells and slacks of their runs at 8466a22
``make pnr PNR_RUNS=trv_dmaw JOBS=4``                                                                                                                   8466a22  macro run up to date, its views written, the
                                                                                                                                                                 parent stopped in global placement after 20
                                                                                                                                                                 minutes to leave the machine to shorter
                                                                                                                                                                 runs, no figures
``make pnr PNR_RUNS=trv_ord_peer JOBS=4``                                                                                                               7a16a9b  passes
``make pnr PNR_RUNS=trv_obreq_tags JOBS=3``                                                                                                             7a16a9b  stopped in detailed routing, setup -159.01
                                                                                                                                                                 ps and hold 40.02 ps after global routing
``make pnr PNR_RUNS=trv_tlrx_port0 JOBS=4``                                                                                                             15bcfef  ended in detailed routing by the memory
                                                                                                                                                                 limit after 2 h 0 min, setup -185.12 ps and
                                                                                                                                                                 hold -111.01 ps after global routing
``make pnr-insertion PNR_RUNS=trv_tlrx_port0 JOBS=2``                                                                                                   15bcfef  327.68 to 459.37 ps at WC, 217.76 to 333.04
                                                                                                                                                                 ps at BC
``make pnr PNR_RUNS="trv_ctn trv_obreq_bresp trv_fc" JOBS=2``                                                                                           15bcfef  all routed, hold -60.92, -135.22 and
                                                                                                                                                                 -147.74 ps
``make pnr PNR_RUNS="trv_obreq_decode_read trv_obreq_decode_write" JOBS=2``                                                                             15bcfef  both routed, hold -60.34 and -64.90 ps
``make pnr PNR_RUNS=trv_obreq_rresp``                                                                                                                   5779363  routed, setup -26.01 ps and hold -21.37 ps
``make pnr PNR_RUNS=trv_obreq_tags JOBS=4``                                                                                                             0e37e07  routed, setup -64.09 ps and hold -72.99 ps,
                                                                                                                                                                 6 transition limit violations
``make pnr PNR_RUNS=trv_tlrx_port0 JOBS=4``                                                                                                             fa98e4b  routed, setup -229.43 ps and hold
                                                                                                                                                                 -178.35 ps, 29 transition limit
                                                                                                                                                                 violations
``make pnr-insertion PNR_RUNS=trv_tlrx_port0 JOBS=2``                                                                                                   fa98e4b  328.18 to 469.49 ps at WC, 218.93 to
                                                                                                                                                                 342.30 ps at BC
``make pnr PNR_RUNS="trv_obreq_decode_read trv_obreq_decode_write" JOBS=3``                                                                             f4bdb28  both routed, hold -105.10 and
                                                                                                                                                                 -112.84 ps
``make pnr PNR_RUNS=trv_obreq_wr JOBS=4``                                                                                                               e6f9213  stopped in global routing with
                                                                                                                                                                 11,904 overflows, no figures
``make pnr PNR_RUNS=trv_obreq_tags JOBS=4``                                                                                                             d93a596  in detailed routing when the figures
                                                                                                                                                                 were taken, setup -71.15 ps and hold
                                                                                                                                                                 -106.52 ps after global routing
======================================================================================================================================================  =======  ============================================

The earlier runs of the following table were made in a copy of the
repository on earlier RTL, with the earlier constraint file, which had no
port drive or load, one make command per row. A run made with a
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

The earlier trv_dmaw runs were made in another copy of the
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

No other run of the table has been laid out on the present RTL, so
``make pnr`` over the whole table fails.
