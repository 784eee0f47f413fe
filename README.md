# Torrevieja-RC

Torrevieja-RC is a four-port PCI Express 5.0 root complex IP in Verilog-2005,
sized for a RISC-V storage server in front of Gen5 NVMe drives. Four x4 root
ports face data link layer controllers through 512-bit TLP streams. CPU
traffic enters on one AXI4 slave, device DMA leaves on two AXI4 masters
interleaved on 4 KB, and an APB4 block controls it. The block has one clock
(`clk`, specified at 425 MHz) and one synchronous reset. The units and their
paths are shown below.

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

## 1 Features

- Four x4 root ports, each with a 512-bit TLP stream in each direction and
  per-port, per-type header and data credits, advertised and consumed.
- Inbound parsing and routing with P, NP and Cpl classification, length,
  4 KB, malformed and Requester ID bus range checks, peer-to-peer
  forwarding when enabled, and capture of error and INTx messages.
- PCI Express ordering per port with Relaxed Ordering and ID-Based
  Ordering. Posted traffic always passes blocked non-posted traffic. Epoch
  counters hold a read, a completion or an MSI-range write until every
  earlier strongly ordered write has its B response, even when the
  responses return out of order across both masters. A write without RO
  to another master than the write before it waits in the same way,
  unless the port is in relaxed mode.
- DMA writes on two AXI4 512-bit masters interleaved on 4 KB, with 128
  outstanding on each master and the Requester ID in AWUSER and ARUSER for
  the IOMMU. MSI and MSI-X pass through as ordered memory writes.
- DMA reads with 64 outstanding and a 32 KB reorder buffer on each master,
  and completions split on the read completion boundary with exact byte
  count and lower address. The two R channels are shared between the ports
  by link need, and a port whose link is slow holds at most 18 reads and
  144 lines of each master.
- Outbound memory and configuration requests from one AXI4 512-bit slave,
  with the ECAM window, Type 0 and Type 1 configuration, 32 tags per port,
  reads up to 512 bytes, completion space reserved at issue, multi-completion
  reassembly, UR, CA and poison mapped to SLVERR or all-ones, and a
  programmable completion timeout.
- Per-port containment on surprise link-down, ERR_FATAL, ERR_NONFATAL,
  completion timeout, malformed TLP and transmit stall. The port stops
  sending within 3 cycles, discards what it receives, answers every
  outstanding request exactly once, and is released only by a software
  commit after link-up, while the other ports keep running. A drive that
  hangs with its link up delays only the IDs that it owes and the requests
  sent to it. Up to 8 requests on each address channel park while they
  wait on it, whatever their destination and ID. The ninth holds that
  channel until the drive's timeout or containment lets one of them leave.
- Proprietary APB4 registers whose windows, bus ranges, timeouts and
  enables are shadowed and committed atomically per port at a quiesce point
  while traffic runs, root port type-1 headers reached through ECAM, error
  and INTx interrupts as levels, and a C register header (`rtl/trv_regs.h`).

## 2 Measured Results

The targets of the block and the figures measured against them are given in
the following table. The Required column states each target, and the Stated
in column names the Torrevieja-RC document and section that also states it
or its ceiling (none where only this table states it). The figures of
`make test`, `make formal`, `make mutants-ci`, `make coverage` and the CI
time come from one `.ci/run` of main commit 0c67946, and the test figures
are the FIGURE lines that the named tests printed. In that run `make test`
passed the six unit testbench runs and 128 of the 140 top-level runs, the
other twelve being the known failures of section 4. The read rates over 32
seeds come from `make test-sweep` on main commit de61fec. The RTL of the
read path that they measure has changed since only in its round-robin
arbiters, which an eqy proof, not kept in the repository, found equal to the
earlier ones. The other
figures come from the runs that the cited sections describe. Read rates are completion beats in
percent of the link beat slots of each port, and every read-rate test also
prints the R demand of its mix.

| Target | Stated in | Required | Measured | Result | Measured by |
|---|---|---|---|---|---|
| Write throughput, four ports of 256-byte writes with RO at link rate, 300-cycle out-of-order B | none | Each W channel at least 90 % busy | 92.5 % on m_axi0 and m_axi1 | met | `make test`: `ib_write:1` |
| The same writes without RO, port in relaxed mode | none | Each W channel at least 90 % busy | 92.5 % on m_axi0 and m_axi1 | met | `make test`: `ib_write_no_ro_relaxed:1` |
| The same writes without RO, default mode | none | Each W channel at least 90 % busy | 2.1 to 2.4 % when every write changes master, 26.1 to 30.4 % when the master changes every 4 KB, each change waiting for a B (Interface Specification, section 8) | miss | `make test`: `ib_write_no_ro_default:1` |
| Read throughput, aligned 512-byte reads, 400-cycle latency, every MPS and RCB | Interface Specification, section 6.4 | At least 90 % of each link | 99.4 to 100.0 % | met | `make test`: `ib_read:1` to `ib_read:4`, `ib_read_rate_aligned_0:1` to `_2:1` |
| Read throughput, unaligned 512-byte reads, mixes within the two R channels | Interface Specification, section 6.4 | At least 90 % of each link | 95.6 to 100.0 % on seed 1, 92.5 to 99.2 % on the five further seeds of the test list | met | `make test`: `ib_read_rate_unaligned_0:1` to `_2:1`, `ib_read_rate_unaligned_0` seeds 2002, 2006, 2018 and 2020, `ib_read_rate_unaligned_2:2014` |
| Read throughput, unaligned 512-byte reads at MPS 512 on four ports | Interface Specification, section 6.4 | At least 90 % of each link, where the R channels set a ceiling of 86.5 % | 86.3 to 86.7 %, 86.15 to 86.85 % over 32 seeds with every read changing master at the evenly spread offsets and read data in the AR order of each master, 85.60 to 87.25 % with read data in random order, and 86.5 to 87.7 % with every read changing master at a random DW offset (ceiling 87.1 to 87.3 % of that traffic) | miss | `make test`: `r6_unaligned_mps512:1`, `r6_unaligned_mps512_spread:1`, `r6_unaligned_mps512_spread_ooo:1`, `r6_unaligned_mps512_alt:1`; seeds 1001 and 3001 to 3030 of both spread tests and 1001 and 3001 to 3010 of the alt test by `make test-seed2` and `make test-sweep` |
| Read throughput, unaligned 512-byte reads at MPS 512, 512, 512 and 256 | Interface Specification, section 6.4 | At least 90 % of each link, where the R channels set a ceiling of 89.3 % | 88.4 to 89.9 %, 88.48 to 90.67 % over 32 seeds with every read changing master at the evenly spread offsets and read data in the AR order of each master (MPS 512 ports 88.48 to 89.17 %), 88.00 to 91.00 % with read data in random order (MPS 512 ports 88.00 to 89.61 %), and 88.9 to 91.6 % with every read changing master at a random DW offset | miss | `make test`: `r13_unaligned_mix:1`, `r13_unaligned_mix_spread:1`, `r13_unaligned_mix_spread_ooo:1`, `r13_unaligned_mix_alt:1`; seeds 1001 and 3001 to 3030 of both spread tests and 1001 and 3001 to 3010 of the alt test by `make test-seed2` and `make test-sweep` |
| Read throughput beside a slow, stopped or half-rate port, or with latency spread over 300 to 520 cycles | Interface Specification, section 7 | At least 90 % of each healthy link | 96.6 to 100.0 % | met | `make test`: `dr08_slow_port_reads:1`, `r5_stuck_port:1`, `r5_half_rate_port:1`, `r7_latency_spread:1` |
| Read throughput beside a port that stops after its link was fast, until the stall trigger contains it | Interface Specification, section 7 | At least 90 % of each healthy link | 75.5 to 76.8 % with reads in phase on the two masters, 66.9 to 69.5 % with every read changing master | miss | `make test`: `r5_stuck_after_fast:1`, `r5_stuck_after_fast_alt:1`, and seeds 1001 and 3001 to 3010 of the second |
| Read throughput beside a port contained with reads queued, held by ARREADY or split | Interface Specification, section 11 | At least 90 % of each healthy link | 97.3 to 100.0 % | met | `make test`: `rd_contain_held_lines:1`, `rd_contain_deep_queue:1`, `r10_contain_ar_held:1`, `r11_contain_split_read:1` |
| Reads of a contained port that present their first AR after cycle 3 | Interface Specification, section 11 | At most 5 | 0 to 1 | met | `make test`: `rd_contain_deep_queue:1`, `r10_contain_ar_held:1`, `r11_contain_split_read:1` |
| MMIO latency, 4-byte read, AR to first TLP beat | none | At most 10 cycles | 7 cycles | met | `make test`: `ob_read:1` |
| MMIO latency, 4-byte read, last completion beat to R | Interface Specification, section 10 | At most 8 cycles | 8 cycles | met | `make test`: `ob_read:1` |
| Containment, transmit stop | Interface Specification, section 11 | No TLP beat after cycle 3 of the trigger but the nullified eop | Last beat in cycle 1, and every trigger kind with and without a TLP in progress passes | met | `make test`: `ctn_target:1`, `ctn_trigger_cycles:1` |
| Containment, 32 outstanding requests answered | Interface Specification, section 11 | Within 100 cycles of the trigger, one port at a time | 66 cycles with R free at the trigger, 36 cycles behind a 64-beat or 256-beat answer already on R, 68 and 70 cycles for 31 one-beat reads and one of 33 beats, 24 to 79 cycles for a port contained 5 to 60 cycles after another | met | `make test`: `ctn_target:1`, `ctn_flush_behind_long_r:1`, `ctn_flush_behind_long_r_narrow:1`, `ctn_multi_beat_flush:1`, `ctn_paused_port_contained:1` |
| Re-enable after containment with a late link-down | Interface Specification, section 11 | CONTAINED only once `link_up` is low, full transmit credit windows after recovery | No CONTAINED read with the link up, posted and non-posted windows 4 of 4 | met | `make test`: `ctn_reenable_link_late:1` |
| Containment, throughput loss of the other ports | none | Below 5 % | At most 0.13 % | met | `make test`: `ctn_target:1`, `ctn_window_loss:1`, `dr07_pulled_peer:1` |
| Core clock, full-size block synthesized and timed | Interface Specification, section 1, and Torrevieja-RC Synthesis, section 5 | 425 MHz with no negative setup slack at WC | +46.1 ps of setup slack at WC before placement on main commit ed75ca2 (1,045,040 cells), from the block input `txfc_cpld_limit[44]` through the credit check of trv_fc into the transmit queue of trv_ord, 35 cells. The worst path between unit registers has +126.2 ps, and `make unit-sta STA_RUN=trv_obreq` gives +158.1 ps on the same commit | met | `make synth`, `make unit-sta` (Torrevieja-RC Synthesis, sections 4, 5 and 7) |
| Hold, full-size block before layout | Torrevieja-RC Synthesis, section 6 | No negative hold slack at BC | -48.7 ps at BC, from a register of trv_ord straight to the write address of a register file macro, -48.6 ps from registers of trv_tlrx to macro data inputs, and -42.1 ps from `s_axi_wdata` to the write buffer macro, with ideal clocks, on main commit ed75ca2 | miss | `make synth` (Torrevieja-RC Synthesis, sections 6 and 7) |
| Layout, every run | Torrevieja-RC Layout, section 5 | Every net routed, no router DRC violation, no negative setup slack at WC or hold slack at BC, minimum and maximum delays on every port | With the present port clock figures (62.92 ps to 469.49 ps at WC, 31.99 ps to 342.30 ps at BC), trv_obreq_decode_read and trv_obreq_decode_write (main commit f4bdb28) route with no DRC violation and miss hold by 105.10 ps and 112.84 ps from `out_ready` to `in_ready`. trv_obreq_wr (main commit e6f9213) was stopped in global routing with 11,904 overflows. trv_obreq_tags (main commit d93a596) gave -71.15 ps of setup and -106.52 ps of hold after global routing and was still in detailed routing when these figures were taken. trv_tlrx_port0 (main commit fa98e4b, late figures 459.37 ps and 333.04 ps) routes with no DRC violation and misses setup by 229.43 ps and hold by 178.35 ps, with 29 transition limit violations. The runs of earlier commits with lower figures miss hold on paths from an input to an output (Torrevieja-RC Layout, section 6), and the other runs of the table have not been laid out with the present figures | miss | `make pnr` (Torrevieja-RC Layout, sections 6 and 7) |
| Gate-level bringup and top-level test | Torrevieja-RC Synthesis, section 8.2 | One top-level test passes on the synthesized netlist | `bringup:1` and `main_mix:1` pass on the whole netlist of main commit ed75ca2 (1,045,040 cells, every unit in gates), 57 min 36 s from an empty gate-level build folder on a shared machine, 5.30 GB peak | met | `make gls` (Torrevieja-RC Synthesis, section 8.4) |
| Gate-level reset from X | Torrevieja-RC Synthesis, section 8.3 | Every control output at its reset value from the first edge in reset and known after it, in Icarus | All 25 control outputs at their reset values over 8 cycles in reset and known for 200 after, on the whole netlist of main commit ed75ca2 (1,045,040 cells, every unit in gates), 3 min 17 s to compile at 9.72 GB and 4 min 12 s to run | met | `make gls-reset` (Torrevieja-RC Synthesis, section 8.4) |
| Coverage of `rtl/` | Torrevieja-RC Verification and Coverage, section 2 | 90 % of lines and of branches, every cover point hit or excluded with a reason | 99.0 % of lines, 98.9 % of branches, 37 cover points hit, 6 bins excluded | met | `make coverage` (Torrevieja-RC Verification and Coverage, section 3) |
| Formal proofs | Torrevieja-RC Formal Proofs, section 1 | Pass at 2 ports, 4 tags and 4 AXI transactions outstanding, bounded depth stated | 9 of 9 pass with their 4 cover runs, ordering bounded at 10 and 12 cycles and epoch counts at 7, tags and commit by induction | met | `make formal` (Torrevieja-RC Formal Proofs, section 2) |
| Mutants | Torrevieja-RC Mutants, section 1 | 30 one-line faults, half in control logic, each killed, at most two waived as equivalent | 28 killed, M15 and M32 waived, each proved equivalent by eqy on the present RTL | met | `make mutants-ci` and `make mutants-eqy` (Torrevieja-RC Mutants, sections 2 and 3) |
| Murphi models of inbound ordering | Torrevieja-RC Ordering Engine, section 6 | Each model finishes within 5 minutes | 128 s and 180 s | met | `make model` |
| CI time | none | `make ci` within half an hour | 46 min 32 s on a fresh clone of main commit 0c67946 with an empty HOME, with `JOBS=3`, `MUTANT_JOBS=3` and `TEST_JOBS=4`, on 8 cores shared with one layout run of 4 threads: 134 test runs pass with 12 known failures, formal passes, 30 of 30 mutants killed or waived (the mutants took 21 min 19 s), line 99.0 % and branch 98.9 % | miss | `.ci/run` |

The top-level tests were also run on second seeds, and the tests of the
sweep list on further seeds, outside CI. Their results, the commits they
ran on and the choice of seeds are given in Torrevieja-RC Verification and
Coverage, sections 6 and 7.

## 3 Build and Test

The test command, which `.ci/run` calls, is:

```
make ci
```

The targets of the Makefile are given in the following table. `make ci`
runs the first six in that order. The testbench is built once with
coverage counting on, and its runs serve both `make test` and
`make coverage`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at 4 and 2 ports |
| `make elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make test` | Golden image check against cocotbext-pcie, the unit testbenches, then every top-level test of `dv/tests/tests.txt` on its fixed seed with random initial state and assertions on |
| `make formal` | Nine SymbiYosys proofs and four cover runs at reduced sizes |
| `make mutants-ci` | The 30 mutants of `dv/mutants/mutants.tsv`, each on a copy, against the test that kills it |
| `make coverage` | Line and branch coverage of `rtl/` and the cover points of the test plan, read from the runs of `make test` |
| `make mutants-eqy` | eqy proofs of the two waived mutants, outside CI |
| `make test-seed2`, `make test-sweep` | Every top-level test on a second seed, and the seed sweep of `dv/tests/sweep.txt`, outside CI |
| `make model`, `make model-cex` | The Murphi models of the inbound ordering protocol, and the counterexamples under the original rule, outside CI |
| `make synth` | Full-size synthesis for ASAP7, unit by unit, linked and timed as one block |
| `make pnr`, `make pnr-insertion` | Layout for ASAP7, run by run, one at a time (`PNR_RUNS` selects some), and the clock insertion delay of each run laid out |
| `make gls`, `make gls-reset` | Top-level tests on the stitched netlist, and the netlist started from X in Icarus |

The block holds about one million cells, so `make pnr` lays it out unit by
unit. A unit under 40,000 cells is one run. Each sub-module of a larger
unit is one run at full size, hardened as a macro, and the unit is placed
and routed as a parent run over those macros (Torrevieja-RC Layout,
sections 1 and 4). `make pnr-insertion` reports the clock insertion delay
of each run, from which the port clock of the constraint file is set.

The repository holds the folders of the following table.

| Folder | Content |
|---|---|
| `rtl/` | RTL, `trv_top.f` file list, `trv_defs.vh` shared definitions, `trv_regs.h` register header |
| `dv/tb/`, `dv/unit/` | Top-level testbench with its models, reference model and tests, and the unit testbenches of trv_ord, trv_tlrx and trv_obreq |
| `dv/checkers/` | Bound SystemVerilog checkers and cover points |
| `dv/formal/`, `dv/murphi/` | SymbiYosys harnesses and Murphi models |
| `dv/mutants/`, `dv/gls/` | Mutant table and scripts, gate-level models and reset testbench |
| `dv/tests/` | Test list, known failures, sweep list, golden TLP images generated with cocotbext-pcie |
| `doc/` | Interface specification, registers, microarchitecture, ordering, formal proofs, verification and coverage, mutants, synthesis, layout, design review |
| `syn/` | OpenROAD flow configuration, SDC, layout run table, timing and report scripts |

## 4 Known Issues

The missed targets, failing tests, features not yet built and weaknesses
found by review are given in the following table. The failing tests are
also listed in `dv/tests/known_failures.txt`.

| Item | Reason |
|---|---|
| `r5_stuck_after_fast` at 75.5 to 76.8 %, and `r5_stuck_after_fast_alt` at 66.9 to 69.5 % over 12 seeds | A port that passed its share of one master while its link was fast keeps up to 32 reads there when its drive stops, until the transmit stall trigger contains it. When every read of each port changes master, every second read of the other ports needs one of the 32 slots of that master that are left, so they fall lower (Interface Specification, section 7, and Torrevieja-RC Design Review Record, section 4). |
| `r13_unaligned_mix` at 88.4 to 89.9 % on seed 1 and 88.5 to 90.2 % on sweep seeds 2001 to 2004, `r13_unaligned_mix_spread` at 88.48 to 90.67 % and `r13_unaligned_mix_spread_ooo` at 88.00 to 91.00 % over 32 seeds, and `r13_unaligned_mix_alt` at 88.9 to 91.6 % over 12 seeds | Unaligned reads at MPS 512, 512, 512 and 256 ask 2.017 R beats a cycle of two channels that carry 2.0, so the mix has a ceiling of 89.3 % (Interface Specification, section 6.4). With every read changing master at a random DW offset the mix asks 1.997 to 2.004 beats a cycle, and seeds 1001 and 3009 miss 90 % on some ports at a demand of 2.000 and 1.997, within the two channels. |
| `r6_unaligned_mps512` at 86.3 to 86.7 %, `r6_unaligned_mps512_spread` at 86.15 to 86.85 % and `r6_unaligned_mps512_spread_ooo` at 85.60 to 87.25 % over 32 seeds, and `r6_unaligned_mps512_alt` at 86.5 to 87.7 % over 12 seeds | The two R channels cap unaligned 512-byte reads at MPS 512 on four ports at 86.5 % (Interface Specification, section 6.4), and at 87.1 to 87.3 % for reads at random DW offsets. Figures of 85.8 % (this case) and 87.7 % (the mix above) reported with alternating masters were not reproduced with DW offsets in these runs, At the evenly spread offsets, read data in random order takes this case down to 85.60 % and the mix to 88.00 %, and in the AR order of each master to 86.15 % and 88.48 %. A read latency spread over 400 to 600 cycles gives lower rates than the fixed 400 cycles of these tests. |
| `ib_write_no_ro_default` at 2.1 to 2.4 % W busy when every write changes master and 26.1 to 30.4 % when the master changes every 4 KB | In the default mode a strongly ordered write to the other master than the write before it waits for the B responses of the earlier writes (Interface Specification, section 8). The 90 % target is met with RO (`ib_write`) and with the port in relaxed mode (`ib_write_no_ro_relaxed`), where the SoC keeps the order of the two masters. |
| A parked configuration write can wait behind reads for a tag | A read can take a tag freed in the cycle before a parked configuration write claims it, so with a steady stream of reads to its port the write waits for a later tag, with no bound. `ob_cfgwr_busy_port` sends one into a stream of reads that keeps every tag of its port busy and measures 165 cycles from AW to B (Torrevieja-RC Design Review Record, section 9, R30). |
| Containment answers of several ports at once | The flush answers of ports contained together share one R channel. With the links of all four ports down in one cycle and 32 one-beat reads owed by each, the last answers of ports 0 to 3 come 129 to 132 cycles after the trigger (`ctn_four_ports_at_once`), and two ports with 64 R beats owed each need 128 cycles of R, against the 100 cycles of the requirements (Interface Specification, section 11, and Torrevieja-RC Design Review Record, section 10, R33). |
| Requests waiting on a hung port can fill a healthy port's class | A request sent to a hung port whose ID owes a healthy port counts against the healthy port's class and keeps that entry while it waits for room at the hung port (Interface Specification, section 9.3). With 8 such requests parked, a request of that class holds its address channel until the healthy port answers its ID. `probe_hung_owed_then_full` measures the read channel held until that answer, 55 cycles after issue, and 109 cycles from issue to the slowest answer of the other IDs. |
| A drive that holds one read delays the later reads of its port | Each port answers its reads in the order sent to it, so a read whose completion has arrived waits for every earlier read of the port, whatever their IDs, until that read is answered or times out (Interface Specification, section 10). Found by a probe, no test. |
| CI time over half an hour | `.ci/run` of main commit 0c67946 took 46 min 32 s on 8 cores beside one layout run of 4 threads, against the aim of half an hour, where the run of main commit 41fa0d2 took 14 min 46 s in the same way. The mutants took 21 min 19 s of it, and the six unit testbench builds, two of them new, run one after another. No run on an idle machine has been timed. |
| Pool room returned before the lines are read | A read's lines return to its port's room when its tag is retired and are freed as its R beats are issued, so with RREADY held low in an answer, completions of new reads can wait for lines and hold `s_rx_ready` (Torrevieja-RC Design Review Record, section 10, R34). No test covers it. |
| Order checks of `r3_parked_local` that cannot fail | The test compares the response cycles of the parked requests of one ID, which the CPU model matches to requests in ID order, so these comparisons hold by construction. The order of the three reads is still checked by their expected answers (error, header data and all-ones), which differ, but of the three writes only the DECERR of the decode miss differs from the others, so a swap of the first two B responses would pass. |
| Unit timing of the trv_obreq_rdissue run | `make unit-sta STA_RUN=trv_obreq_rdissue` on commit 3db165d misses setup at WC by 234.3 ps from `port_beats` to `alloc_valid`, a path from an input to an output under the 700 ps budgets of the run's own ports. In the trv_obreq unit both ends are registers of the tag table, and the path has 601.7 ps of slack there. From the decoded request to `cmd_ready` the run has 201.8 ps of slack, and the trv_obreq_wr run 337.2 ps. |
| TLPs with two prefixes get no class | The receive decode looks one header deep behind a prefix, so a TLP with two prefixes is malformed and returns no credits. Interface Specification, section 4.1, does not cover the case (found by review, no test). |
| Formal ordering proofs are bounded at 10 cycles and the epoch-count proof at 7 | Deeper runs of the general harness do not finish within the 600 s limit of a proof (Torrevieja-RC Formal Proofs, sections 2 and 6). |
| Hold at BC before layout, -48.7 ps | A register or port wired to a register file macro's data input with no cell between misses the macro's 50 ps hold time and the 50 ps clock uncertainty, with ideal clocks and no hold repair. Layout adds both, and the whole block has not been timed after layout (Torrevieja-RC Synthesis, section 6). |
| Layout runs not passed | With the present port clock figures, a path from an input to an output must take at least 260.31 ps at BC, and the repair aims 40 ps above that, within 496.43 ps of setup budget at WC. A hold buffer adds about twice as much delay at WC as at BC, so no run with such a path closes: the two decoder runs miss hold by 105.10 ps and 112.84 ps (`out_ready` to `in_ready`), and trv_tlrx_port0 misses setup by 229.43 ps (`ibd_ready` to `cpl_arrive_desc[170]`) and hold by 178.35 ps (`pb_rd_en` to `pb_peer_rd_grant`). The runs of earlier commits, with lower late figures, miss hold in the same way (trv_ctn, trv_obreq_bresp, trv_fc, trv_obreq_rresp, trv_obreq_tags). trv_obreq_wr, run once, stopped in global routing with 11,904 overflows at 40 % utilization on M2 to M5. Such paths are in 22 of the 29 runs, and a register stage does not fit on all of them, because the 8 cycles from the last completion to R and the containment cycles of Interface Specification, sections 10 and 11, have no cycle to spare. A port clock with a smaller spread needs a block clock tree balanced to the units, which no run here builds. The runs not named here have not been laid out with the present figures, because a run of 20,000 to 45,000 cells takes one to three hours on the build machine (Torrevieja-RC Layout, sections 6 and 7) |
| The trv_dmaw parent has not been laid out on the present RTL | Its macro run routes and misses hold by 3.09 ps (above). The parent run over its views was stopped in global placement to leave the machine to shorter runs, with no figures. The path from `rst_n` through both write masters that failed setup in the earlier parent runs is not in the present RTL, and the worst path from `rst_n` in the block timing has 773.4 ps of slack (Torrevieja-RC Layout, section 6.1) |
| Port clock figures and the tree of trv_tlrx_port0 | The late figures of the constraint file (469.49 ps at WC and 342.30 ps at BC) are those of the clock tree of trv_tlrx_port0 in its run of main commit fa98e4b, which was made with the figures before them (459.37 ps and 333.04 ps). Each of its three runs has grown the tree above the figures that it was made with, and no run of trv_tlrx_port0 with the present figures has been made (Torrevieja-RC Layout, section 2). |
