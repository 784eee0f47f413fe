# Torrevieja-RC

Torrevieja-RC is a four-port PCI Express 5.0 root complex IP in Verilog-2005,
sized for a RISC-V storage server in front of Gen5 NVMe drives. Four x4 root
ports face data link layer controllers through 512-bit TLP streams. CPU
traffic enters on one AXI4 slave, device DMA leaves on two AXI4 masters
interleaved on 4 KB, and an APB4 block controls it. Everything runs on one
425 MHz clock.

```
 DLL rx[p] --> trv_tlrx[p] --+--> trv_ord inbound (P, NP, Cpl queues, epochs)
                             |        | P ---------> trv_dmaw ---> m_axi0/1 AW W B
                             |        | P (peer) --> trv_ord transmit[q]
                             |        | NP --------> trv_dmar ---> m_axi0/1 AR R
                             |        | Cpl release -> trv_obreq
                             +--> Cpl data --------> trv_obreq completion pool[p]
 s_axi ----------------------------------------------> trv_obreq
 trv_obreq (MWr, MRd, CfgRd, CfgWr) --+
 trv_dmar (CplD, Cpl) ----------------+--> trv_ord transmit[p] --(trv_fc credits)--> DLL tx[p]
 trv_ctn[p] controls tlrx[p], ord, obreq and dmar for its port.  trv_regs feeds all units.
 APB ----> trv_regs (shadow and active windows, root port headers, logs, interrupts)
```

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, `trv_top.f` file list, `trv_defs.vh` shared definitions, `trv_regs.h` register header |
| `dv/tb/` | Top-level testbench: DLL, AXI memory, CPU and APB models, reference model, scoreboard, tests |
| `dv/unit/` | Unit testbenches of trv_ord, trv_tlrx and trv_obreq |
| `dv/checkers/` | Bound SystemVerilog checkers, with the concurrent twins of the proved properties |
| `dv/gls/` | Gate-level simulation: register file macro model, reset testbench of the netlist |
| `dv/formal/` | SymbiYosys harnesses and proof runner |
| `dv/murphi/` | Murphi models of the inbound ordering protocol |
| `dv/mutants/` | Mutant table and scripts (deliberate test bugs, applied to copies) |
| `dv/tests/` | Test list, known failures, golden TLP images generated with cocotbext-pcie |
| `doc/` | Interface specification, registers, microarchitecture, ordering, formal proofs, coverage, synthesis, layout, design review |
| `syn/` | OpenROAD flow configuration, SDC, layout run table, timing and report scripts |

## Use

The test command, which `.ci/run` calls, is:

```
make ci
```

It runs, in this order:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at 4 and 2 ports |
| `make elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make test` | Golden image check against cocotbext-pcie, the unit testbenches, then every top-level test of `dv/tests/tests.txt` on its fixed seed with random initial state and assertions on |
| `make formal` | Nine SymbiYosys proofs and four cover runs in parallel at reduced sizes |
| `make mutants-ci` | The 30 mutants of the table, each on a copy, against the test that kills it |
| `make coverage` | Line and branch coverage of `rtl/` and the test plan's cover points, read from the runs of `make test`, against 90 % of lines and branches and every cover point hit |

On a fresh clone with an empty HOME, `.ci/run` took 19 minutes on 8 cores
(mutants 9 minutes of it).
The testbench is built once with coverage counting on, and its runs serve
both `make test` and `make coverage`.

Outside CI, `make test-seed2` runs every top-level test once more with its seed raised by
1000. Before the read share rule of the Interface Specification, section 7,
took its present form, 86 of 88 runs passed, the two failures being
`dr08_slow_port_reads` and `r6_unaligned_mps512`. The whole second-seed run
has not been repeated since. Of it, `ib_read`, the three unaligned
`ib_read_rate` tests, `dr08_slow_port_reads`, `r5_stuck_port`,
`r5_half_rate_port` and `r7_latency_spread` were run on seed 1001 with the
present rule and pass, the lowest read rate among them being 93.8 % of link
beat slots.

`ctn_random` draws its victim port and trigger kind from the seed. Its seeds
in `dv/tests/tests.txt` were chosen so that every trigger kind fires at least
once and every port is the victim at least once, as the following table of
the first line each run prints shows.

| Seed | Port | Trigger |
|---|---|---|
| 1 | 0 | surprise link-down |
| 2 | 3 | malformed TLP |
| 3 | 0 | transmit stall |
| 4 | 2 | transmit stall |
| 5 | 3 | surprise link-down |
| 6 | 1 | ERR_NONFATAL |
| 8 | 0 | completion timeout |
| 11 | 3 | ERR_FATAL |
| 22 | 1 | transmit stall |

`make test-sweep`, also outside CI, runs the tests of `dv/tests/sweep.txt`
on seeds from 2001 up, which no other test target used before the sweep.
The seed sets the random initial state of the design and the contents of
idle buses in every test, and in most tests also the traffic, the timing of
the memory and the completer, and the backpressure. The four random traffic
tests (`main_mix`, `main_mix_errors`, `commit_random` and `ctn_random`) run
on seeds 2001 to 2032 and every other test of the suite on seeds 2001 to
2004, 364 runs in all. `dr08_slow_port_reads` and `r6_unaligned_mps512` are
left out, because they missed a rate target on every seed when the list was
made (`dr08_slow_port_reads` passes since the present read share rule). The seeds were
taken in order and fixed before the first run. Over its 32 seeds
`ctn_random` fires every trigger kind and makes every port the victim at
least once (ERR_FATAL 12 runs, ERR_NONFATAL 6, completion timeout 5,
transmit stall 4, malformed TLP 3, surprise link-down 2). A hang fails its
run through the cycle watchdog of the testbench, and a run still going
after 900 s is stopped and fails.

The sweep gave the results in the following table, with `TEST_JOBS=2` on a
shared 8-core machine unless stated, and the build of the testbench included
in the time. The first two runs were made before the read share rule of the
Interface Specification, section 7, and the area changes of trv_ord and
trv_obreq, and the third on this commit. The failure that stays is
`ib_read_rate_unaligned_0` seed 2002, with the same figures in all three.

| Sweep | Runs | Passed | Failed | Time |
|---|---|---|---|---|
| First run | 364 | 361 | 3 | 36 min |
| After the two testbench fixes below | 364 | 363 | 1, listed as known | 27 min |
| On this commit, with `TEST_JOBS=5` | 364 | 363 | 1, listed as known | 10 min |

The three failures of the first run and their causes are given in the
following table.

| Run | Cause | Outcome |
|---|---|---|
| `ctn_random` seed 2032 | Testbench. The requests still queued at the release were registered with the scoreboard only after the commit was seen done, so a configuration read taken just after the commit reached the port unexpected. | Fixed. They are registered while the commit is pending, when `s_axi` takes no request. |
| `dr03_long_credit_run` seed 2001 | Checker. `a_trig_nonfatal` required the trigger and the event of an error message in one cycle, but trv_tlrx raises the trigger ahead of the event while its line stage waits (149 cycles here). | Fixed. Each trigger is paired with one event in the same or a later cycle. |
| `ib_read_rate_unaligned_0` seed 2002 | Design. Port 1 reaches 89.6 % of its link beat slots. | Added to `dv/tests/tests.txt` and to the known issues. |

Further seeds were run once outside the list, before the read share rule, with `dv/scripts/run_tests.sh`
and `TEST_JOBS=2`, as given in the following table. The four failures are
misses of the read rate of the same kind as seed 2002, and they are in
`dv/tests/tests.txt` and the known issues as well.

| Tests | Seeds | Runs | Passed | Failed | Time |
|---|---|---|---|---|---|
| The four random traffic tests | 2033 to 2064 | 128 | 128 | 0 | 12 min |
| `ib_read`, `reset_mid_traffic`, the four `cpl_` tests, `ob_read`, `ob_write`, `ib_write`, `dr03_long_credit_run`, `ctn_each_trigger`, `ctn_linkdown_split_read`, `r7_latency_spread`, `ib_read_rate_unaligned_1` | 2005 to 2012 | 112 | 112 | 0 | 4 min |
| `ib_read_rate_unaligned_0` and `ib_read_rate_unaligned_2` | 2005 to 2020 | 32 | 28 | 4 | 1 min |

`make formal` runs nine SymbiYosys proofs and four cover runs in parallel at
two ports, four tags, four epochs and four writes outstanding per master,
all passing in about 2.5 minutes on 8 cores. No read, completion, MSI or
INTx is released before the writes it waits for, and no write before the
earlier writes of its port to other destinations (bounded at 10 cycles,
which reach a full epoch ring at cycle 6 and four writes outstanding at
cycle 9). A write let go behind a barrier write to its own destination is
first offered at cycle 11, and a second proof checks that offer at depth 12
with one port, posted traffic of one stream and no IDO. A queue head whose
writes are complete is offered within 6 cycles while reads are blocked
(bounded at 12). The traffic includes the drop of a malformed non-posted
request. Every tag is answered at most once and freed only when answered
with no completion queued, proved by 8-step induction. A commit switches the
active set whole, no s_axi request is decoded across a commit, and a
received TLP's routing is held from its sop, proved by 4-step induction.
`doc/formal.rst` gives each property, its assumptions and its run time.

`make coverage` reads the coverage data that the runs of `make test` write.
On this commit it measured 99.1 % of the line points and 98.4 % of the
branch points of `rtl/` (target 90 % each), with no line excluded, and every
cover point of the test plan was hit. Six trigger bins that no containment
state allows are excluded with their reasons, and the seven runs of the
known failures, which stop before their data is written, are named as
skipped.
`doc/coverage.rst` gives the method, the cover points and the exclusions.

The Murphi models (`make model`) explore 2.26 million states (message level)
and 3.01 million states (epoch pipeline) with no error, in about 2 and 3
minutes. They were not run again on this commit.

`make mutants-ci` runs all 30 rows of the mutant table (deliberate test
bugs, each applied to a copy): 27 are killed and three (M02, M15 and M32)
are waived as equivalent, with their reasons in `dv/mutants/waived.txt`.
M05 and M20 left the table with their lines, and M32 and M33 were drawn in
their classes.

`make synth` gives the full-size figure of the block bottom-up. Each unit
is synthesized once at full size for ASAP7 with its sub-modules kept
(trv_tlrx once per port), `trv_top` is synthesized with its units as black
boxes, the unit netlists are linked under it, and OpenSTA times the linked
block at WC for setup and BC for hold, with a maximum and a minimum delay on
every port. Paths between units are timed through the top's own wiring. On
this RTL the block has 901,849 cells and 177,174 square micrometres (62,711
in 228 register file macros), and meets 425 MHz at WC before placement with
55.6 ps of setup slack. Every path between units meets it, and the trigger
to transmit stop chain has 1.06 ns of slack. Of the units, trv_ord,
trv_obreq and trv_dmar were synthesized on this RTL and the others on main
commit dfb7d62, whose RTL for them is the same, and the block was linked
and timed by the steps of `make synth`. `doc/synthesis.rst` gives the area
per unit and sub-module, the slacks, the worst paths and the history of the
misses.

`make pnr` lays the block out for ASAP7 with the stock OpenROAD flow, from
the same `syn/config.mk` and `syn/constraint.sdc` as `make synth`, one run
after another (`PNR_RUNS` selects some). Units of less than 40,000 cells are
laid out whole. trv_ord, trv_dmar, trv_obreq and trv_dmaw are laid out by
their sub-modules at full size, each with the parameters that its parent
instance gives it, and once more at a reduced size, so that every module of
the hierarchy is placed and routed in some run. Each run must end with every
net routed, no router DRC violation and no negative setup or hold slack at
WC and BC, which `syn/pnr_report.py` checks. The runs are listed in
`syn/pnr_runs.txt` and in the following table, with the cells of their
synthesis (Torrevieja-RC Synthesis, section 4, and measured by the flow's
synthesis step for the reduced sizes and `trv_obreq_bresp`).

| Run | Module | Parameters and defines | Cells |
|---|---|---|---|
| `trv_ctn` | trv_ctn | none | 87 |
| `trv_fc` | trv_fc | none | 2,495 |
| `trv_obreq_decode_read` | trv_obreq_decode | NUM_PORTS = 4, IS_READ = 1 | 2,324 |
| `trv_obreq_decode_write` | trv_obreq_decode | NUM_PORTS = 4, IS_READ = 0 | 2,344 |
| `trv_obreq_rresp` | trv_obreq_rresp | NUM_PORTS = 4 | 5,107 |
| `trv_obreq_bresp` | trv_obreq_bresp | NUM_PORTS = 4 | 299 |
| `trv_obreq_pool` | trv_obreq_pool | none | 9,881 |
| `trv_obreq_tags` | trv_obreq_tags | none | 22,499 |
| `trv_obreq_rdissue` | trv_obreq_rdissue | NUM_PORTS = 4 | 26,132 |
| `trv_obreq_wr` | trv_obreq_wr | NUM_PORTS = 4 | 42,424 |
| `trv_dmar_issue` | trv_dmar_issue | NUM_PORTS = 4 | 10,173 |
| `trv_dmar_rob` | trv_dmar_rob | NUM_PORTS = 4 | 20,536 |
| `trv_dmar_cpl_port0` | trv_dmar_cpl | PORT = 0 | 38,909 |
| `trv_regs` | trv_regs | NUM_PORTS = 4 | 22,978 |
| `trv_tlrx_port0` | trv_tlrx | NUM_PORTS = 4, PORT_ID = 0 | 25,766 |
| `trv_tlrx_port1` | trv_tlrx | NUM_PORTS = 4, PORT_ID = 1 | 25,706 |
| `trv_tlrx_port2` | trv_tlrx | NUM_PORTS = 4, PORT_ID = 2 | 25,801 |
| `trv_tlrx_port3` | trv_tlrx | NUM_PORTS = 4, PORT_ID = 3 | 25,793 |
| `trv_dmaw_master` | trv_dmaw_master | NUM_PORTS = 4, OUTSTANDING = 128 | 26,967 |
| `trv_ord_peer` | trv_ord_peer | NUM_PORTS = 4 | 15,013 |
| `trv_ord_tx` | trv_ord_tx | NUM_PORTS = 4 | 25,024 |
| `trv_ord_rx` | trv_ord_rx | none | 32,501 |
| `trv_dmaw_reduced` | trv_dmaw | NUM_PORTS = 4, OUTSTANDING = 32 | 39,489 |
| `trv_ord_reduced` | trv_ord | NUM_PORTS = 2, TRV_EPOCH_W = 2 | 155,334 |
| `trv_dmar_reduced` | trv_dmar | NUM_PORTS = 2 | 122,518 |
| `trv_obreq_reduced` | trv_obreq | NUM_PORTS = 2, TRV_TAG_IDX_W = 2 | 122,785 |

The reduced sizes are 32 writes outstanding a master for trv_dmaw, and the
two ports, four epochs and four tags a port of the formal proofs for the
other three, the smallest that the RTL's parameters and defines allow. Only
trv_dmaw comes under 40,000 cells that way. `make pnr` starts no run of more
than `PNR_MAX_CELLS` cells (60,000, about 18 GB), so the reduced trv_ord,
trv_dmar and trv_obreq fail as not run on this machine.

`make pnr JOBS=2` laid out the five runs under 5,000 cells: trv_ctn,
trv_fc, both trv_obreq_decode runs and trv_obreq_bresp. All five route with
no DRC violation and meet 425 MHz at both corners, with 277 to 662 ps of
setup slack at WC and 0.36 to 1.77 ps of hold slack at BC, in 3 to 34
minutes of flow time each on the loaded machine. The constraint file now
also times the paths from `rst_n` to registers in layout, and trv_ctn,
trv_obreq_bresp and trv_fc passed again with it. The first runs of
trv_tlrx_port0 and trv_regs, at 40 % utilization, stopped in global routing
and in the hold repair after clock tree synthesis, as the known issues
give. `doc/layout.rst` (Torrevieja-RC Layout) gives the flow, the runs, the
reduced sizes, every figure and which report gives it.

`make gls-reset` starts the stitched netlist of `make synth` (main commit
dfb7d62, 994,341 cells) from X in Icarus, holds `rst_n` low for 8 cycles and
checks every control output against the reset values of the Interface
Specification, section 13, and for 200 cycles after reset. It passes, in
4 minutes with 3.4 GB after a compile of 2.5 minutes with 9.3 GB. `make gls`
builds the top-level testbench on the netlist and runs `bringup:1` and
`main_mix:1`, which pass, but only with trv_ord, trv_obreq and trv_dmar
taken from the RTL (`GLS_RTL_UNITS`), because Verilator did not build their
netlists within the 12 GiB limit and in reasonable time. Both targets stay
outside CI. `doc/synthesis.rst`, section 8, gives the models and the runs.

## Known issues

Each line below is a missed target, a failing test, a feature not yet built
or exercised, or a weakness found by review, with its reason. The failing
tests are also listed in `dv/tests/known_failures.txt`.

| Item | Reason |
|---|---|
| `r5_stuck_after_fast` at 73.6 to 79.6 %: a drive that stops after its link was fast keeps up to 32 reads and 288 lines of one master | A port whose link keeps up and whose reads all go to one master may hold its whole total there (Interface Specification, section 7). If its drive then stops taking completions, what it holds is freed only when the transmit stall trigger contains the port, and the other ports of that master have 32 reads until then. A drive that is slow or stopped from the start keeps to 18 reads and 144 lines of each master. In `r5_stuck_after_fast` (seed 1, run with `dv/scripts/run_tests.sh` as `make test` runs it), port 0 reaches 32 reads outstanding on m_axi0 after its link stops (36 issued and not answered at the pins, up to four of them in the transmit staging), and ports 1 to 3, reading in phase on both masters, take 73.6, 79.6 and 74.0 % of their link beat slots for the 6,004 cycles until the containment (stall timeout 6,000 cycles), and 99.99 to 100.02 % after it. The test holds ports 1 to 3 to the read target in that window, as `r5_stuck_port` does for a port stuck from the start, so it fails and is listed in `dv/tests/known_failures.txt`. |
| Unaligned read rate at 86.8 to 89.6 % on one or two ports (`ib_read_rate_unaligned_0` seeds 2002, 2006, 2018 and 2020, `ib_read_rate_unaligned_2` seed 2014) | Found by the seed sweep. On seed 2002 ports 0 to 3 (MPS 128, 256, 512, 512) reach 99.4, 89.6, 91.1 and 92.6 % of link beat slots, and the two R channels are 98 % busy, which would carry 90 % on every port. On seed 2018 two ports miss while the R channels are 95 % busy, and on `ib_read_rate_unaligned_2` seed 2014 only one port reads at MPS 512. The miss lies in how the R channels are shared between ports, not in their capacity. |
| `r6_unaligned_mps512` at 86.3 to 86.7 % | A miss at the boundary: the two R channels cap unaligned 512-byte reads at MPS 512 on four ports at 86.5 % of link beat slots (Interface Specification, section 6.4). |
| Three waived mutants against the limit of two | M32, drawn when M05 and M20 left with their lines, resets a register whose value is read only under a flag that reset clears, so no test can kill it. M02, M15 and M32 are equivalent by the reasons given, not by an eqy or mcy proof. |
| A contained port keeps issuing its queued reads to the masters | Reads taken from the non-posted queue before the trigger are processed (Interface Specification, section 11), and 16 to 17 reads a master were issued after the trigger in `rd_contain_held_lines`. They cost memory bandwidth but no rate of the other ports. |
| Credits of a TLP cut or discarded by containment are not returned | The advertisement restarts at the next link-up (Interface Specification, section 4.1). |
| Formal ordering proofs are bounded at 10 cycles and the epoch-count proof at 7 | Deeper runs of the general harness do not finish within the 600 s limit. The offer of a write let go behind a barrier write (cycle 11) is proved at depth 12 only for one port with posted traffic of one stream, without IDO and in the default mode. |
| `make gls` runs on part of the netlist | The top-level tests ran on 190,693 of the 994,341 cells of the stitched netlist. trv_ord, trv_obreq and trv_dmar stayed in RTL, because Verilator had not built the netlist of trv_dmar alone after 26 minutes (4.7 GB), and trv_ord is 1.4 times its size. `make gls-reset` runs the whole netlist. |
| trv_regs does not pass layout | Its first run stopped in the hold repair after clock tree synthesis (RSZ-0060): -216.4 ps on 2,059 register endpoints before the repair, -103.3 ps after 4,985 hold buffers. The start points were not examined. A likely cause is the minimum input delay of 50 ps, taken from the clock at the port while the registers see the clock after the tree's insertion delay. Modelling the insertion delay of the launching unit in the port delays would ease a constraint and is not done. |
| trv_tlrx_port0 did not route at 40 % utilization | Its first run met setup after clock tree synthesis and stopped in global routing with 74 overflows next to the `s_rx_data` pin edge. The trv_tlrx runs are now placed at 30 %. |
| `make pnr` has passed only the runs under 5,000 cells | The 21 runs of more than 5,000 cells have not passed or not been run, so `make pnr` over the whole table fails. |
| The own logic of trv_ord, trv_dmar and trv_obreq is not laid out | At two ports, four epochs and four tags a port, the smallest sizes that the RTL's parameters and defines allow, these units keep 155,334, 122,518 and 122,785 cells, above the 60,000 that the build machine can lay out. The transmit queues of trv_ord, the completion units of trv_dmar and the two ID order tables of trv_obreq (40,548 cells) are sized by constants, and trv_ord and trv_dmar do not elaborate with one port. trv_obreq at one port was not tried. Every sub-module of the three has a run at full size. |
