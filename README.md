# Torrevieja-RC

Torrevieja-RC is a four-port PCI Express 5.0 root complex IP in Verilog-2005,
sized for a RISC-V storage server in front of Gen5 NVMe drives. Four x4 root
ports face data link layer controllers through 512-bit TLP streams. CPU
traffic enters on one AXI4 slave, device DMA leaves on two AXI4 masters
interleaved on 4 KB, and an APB4 block controls it. Everything runs on one
425 MHz clock. The units and their paths are shown below.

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

- Four x4 root ports at Gen5 rate, each with a 512-bit TLP stream in each
  direction and per-port, per-type header and data credits, advertised and
  consumed.
- Inbound parsing and routing with P, NP and Cpl classification, length,
  4 KB, malformed and Requester ID range checks, peer-to-peer forwarding,
  and capture of error and INTx messages.
- PCI Express ordering per port with Relaxed Ordering and ID-Based
  Ordering. Epoch counters hold a read, a completion or an MSI-range write
  until every earlier strongly ordered write has its B response, across
  both masters.
- DMA on two AXI4 512-bit masters interleaved on 4 KB, with the Requester
  ID in AWUSER and ARUSER for the IOMMU.
- DMA writes with 128 outstanding on each master, covering a 300-cycle B
  latency at full rate. MSI and MSI-X pass through as ordered writes.
- DMA reads with 64 outstanding and a 32 KB reorder buffer on each master,
  completions split on the read completion boundary with exact byte count
  and lower address, reads issued by link need so that every port gets
  the R beats its link can take, and a share of each master per port so
  that a slow drive cannot take the reads of the others.
- Outbound memory and configuration requests from one AXI4 512-bit slave,
  with the ECAM window, Type 0 and Type 1 configuration, 32 tags per port,
  reads up to 512 bytes, completion space reserved at issue, multi-completion
  reassembly, UR, CA and poison mapped to SLVERR or all-ones, and a
  programmable completion timeout.
- Per-port containment on surprise link-down, ERR_FATAL, ERR_NONFATAL,
  completion timeout, malformed TLP and transmit stall. The port stops
  sending within 3 cycles, discards what it receives, answers every
  outstanding request exactly once, and is released only by a software
  commit after link-up, while the other three ports keep streaming.
- APB4 registers whose windows, bus ranges, timeouts and enables are
  shadowed and committed atomically per port at a quiesce point while
  traffic runs, error and INTx interrupts as levels, and a C register
  header (`rtl/trv_regs.h`).

## 2 Measured Results

The targets of the requirements and the specification, with the figures
measured against them, are given in the following table. Test figures are
the FIGURE lines of the named top-level tests in the `.ci/run` of main
commit d476a77. The sweep figures come from the read tests of
`make test-sweep` run on the read engine change before the receive credit
change was merged. Read rates are completion beats in percent of the link beat slots
of each port, and every read-rate test also prints the R demand of its mix
(Interface Specification, section 6.4).

| Target | Required | Measured | Result | Measured by |
|---|---|---|---|---|
| Write throughput, four ports of 256-byte writes, 300-cycle out-of-order B | Each W channel at least 90 % busy | 92.5 % on m_axi0 and m_axi1 | met | `make test`: `ib_write:1`, `ib_write_no_ro_relaxed:1` |
| Read throughput, aligned 512-byte reads, 400-cycle latency | At least 90 % of each link | 99.5 to 100.0 % | met | `make test`: `ib_read:1` to `ib_read:4`, `ib_read_rate_aligned_0:1` to `_2:1` |
| Read throughput, unaligned 512-byte reads, mixes within the two R channels | At least 90 % of each link | 95.6 to 100.0 %, and 92.5 to 99.2 % on the five seeds that missed before | met | `make test`: `ib_read_rate_unaligned_0:1` to `_2:1`, `ib_read_rate_unaligned_0` seeds 2002, 2006, 2018 and 2020, `ib_read_rate_unaligned_2:2014` |
| Read throughput, read tests of the seed sweep, seeds 2001 to 2020 | At least 90 % of each link | 300 runs pass, lowest 92.5 % | met | `make test-sweep` (the 15 read tests of `dv/tests/sweep.txt`) |
| Read throughput next to a slow, stuck or half-rate port, or with latency spread over 300 to 520 cycles | At least 90 % of each healthy link | 96.6 to 100.0 % | met | `make test`: `dr08_slow_port_reads:1`, `r5_stuck_port:1`, `r5_half_rate_port:1`, `r7_latency_spread:1` |
| Read throughput around a port contained with reads queued, held by ARREADY or split | At least 90 % of each healthy link, and no AR of a read not begun by cycle 3 | 97.3 to 100.0 %, no late read | met | `make test`: `rd_contain_held_lines:1`, `rd_contain_deep_queue:1`, `r10_contain_ar_held:1`, `r11_contain_split_read:1` |
| Read throughput, unaligned at MPS 512 on four ports | At least 90 % of each link, where the R channels set a ceiling of 86.5 % | 86.3 to 86.7 % | miss | `make test`: `r6_unaligned_mps512:1` |
| Read throughput, unaligned at MPS 512, 512, 512 and 256 | At least 90 % of each link, where the R channels set a ceiling of 89.3 % | 88.4 to 89.9 % | miss | `make test`: `r13_unaligned_mix:1` |
| Read throughput while a port stopped after a fast link waits for containment | At least 90 % of each healthy link | 75.5 to 76.8 % until the containment, 99.99 to 100.02 % after | miss | `make test`: `r5_stuck_after_fast:1` |
| MMIO latency, 4-byte read, AR to first TLP beat | At most 10 cycles | 7 cycles | met | `make test`: `ob_read:1` |
| MMIO latency, last completion beat to R | At most 8 cycles | 7 cycles | met | `make test`: `ob_read:1` |
| Containment, transmit stop | No TLP beat more than 3 cycles after the trigger | 1 cycle, and every trigger kind with and without a TLP in progress checked | met | `make test`: `ctn_target:1`, `ctn_trigger_cycles:1` |
| Containment, 32 outstanding requests answered | Within 100 cycles | 96 cycles | met | `make test`: `ctn_target:1`, `ctn_window_loss:1` |
| Containment, loss of the other ports | Below 5 % | None between equal windows before and after the trigger, 0.1 % in the worst window of 1,000 cycles against a run without the trigger, 0.13 % next to a pulled peer target | met | `make test`: `ctn_target:1`, `ctn_window_loss:1`, `dr07_pulled_peer:1` |
| Credits of TLPs discarded by containment | Every credit back after the commit, but those of TLPs cut while the link goes down | PH 32, PD 272, NPH 32 and NPD 64 on every port after each commit | met | `make test`: `r12_peer_write_contained:1`, `r12_message_before_commit:1` |
| Core clock | 425 MHz at WC | 55.6 ps setup slack before placement, 901,849 cells | met before placement, on older RTL | `make synth`, Torrevieja-RC Synthesis, sections 4 and 5 (units synthesized on commits f1b0478, faf71dd and dfb7d62). The present trv_dmar alone has 666 ps of slack (`make unit-sta`). |
| Coverage of `rtl/` | 90 % of lines and of branches, every cover point | 99.3 % of lines, 98.4 % of branches, 36 of 36 cover points | met | `make coverage` in `.ci/run` on main commit d476a77, Torrevieja-RC Verification and Coverage, section 3 |
| Formal proofs | Pass at 2 ports, 4 tags and 4 AXI transactions, depth stated | 9 of 9 pass, ordering bounded at 10 and 12 cycles and epoch counts at 7, tags and commit by induction | met | `make formal` in `.ci/run` on main commit d476a77, Torrevieja-RC Formal Proofs, section 2 |
| Mutants | 30, at most two waived | 28 killed, 2 waived (M15 and M32, each proved equivalent by eqy) | met | `make mutants-ci` in `.ci/run` on main commit d476a77, and `make mutants-eqy` for the two waivers (Torrevieja-RC Mutants, section 3) |
| Layout | Every run routed, no DRC violation, no negative slack at WC and BC | No run passes with the port clock; trv_fc routes with 15.1 ps of setup and -171.6 ps of hold | miss | `make pnr`, Torrevieja-RC Layout, sections 6 and 7 |
| Netlist from X | Leaves reset with every control output known | Pass on the whole netlist (994,341 cells) | met, on older RTL | `make gls-reset`, Torrevieja-RC Synthesis, section 8.4 (main commit dfb7d62) |
| Netlist top-level test | One top-level test passes on the whole netlist | `bringup:1` and `main_mix:1` pass with trv_ord, trv_obreq and trv_dmar in RTL | partial | `make gls`, Torrevieja-RC Synthesis, section 8.4 (main commit dfb7d62) |

## 3 Build and Test

The test command, which `.ci/run` calls, is:

```
make ci
```

The targets of the Makefile are given in the following table. `make ci`
runs the first six in that order. On a fresh clone with an empty HOME,
`.ci/run` took 23 minutes on 8 cores shared with a layout run (main commit d476a77). The testbench is
built once with coverage counting on, and its runs serve both `make test`
and `make coverage`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at 4 and 2 ports |
| `make elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make test` | Golden image check against cocotbext-pcie, the unit testbenches, then every top-level test of `dv/tests/tests.txt` on its fixed seed with random initial state and assertions on |
| `make formal` | Nine SymbiYosys proofs and four cover runs at reduced sizes |
| `make mutants-ci` | The 30 mutants of `dv/mutants/mutants.tsv`, each on a copy, against the test that kills it |
| `make mutants-eqy` | eqy proofs of the two waived mutants, outside CI |
| `make coverage` | Line and branch coverage of `rtl/` and the cover points of the test plan, read from the runs of `make test` |
| `make test-seed2`, `make test-sweep` | Every top-level test on a second seed, and the seed sweep of `dv/tests/sweep.txt`, outside CI |
| `make model`, `make model-cex` | The Murphi models of the inbound ordering protocol, and the counterexamples under the original rule, outside CI |
| `make synth` | Full-size synthesis for ASAP7, unit by unit, linked and timed as one block |
| `make pnr` | Layout for ASAP7, run by run, one at a time (`PNR_RUNS` selects some) |
| `make gls`, `make gls-reset` | Top-level tests on the stitched netlist, and the netlist started from X in Icarus |

The block holds about one million cells, so `make pnr` lays it out unit by
unit. A unit under 40,000 cells is one run, and a larger unit is laid out
by its sub-modules at full size and once more at a reduced size
(Torrevieja-RC Layout, sections 2 and 3).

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
| `r5_stuck_after_fast` at 75.5 to 76.8 % | A port that passed its share of one master while its link was fast keeps up to 32 reads there when its drive stops, until the transmit stall trigger contains it (Interface Specification, section 7, and Torrevieja-RC Design Review Record, section 4). |
| `r13_unaligned_mix` at 88.4 to 89.9 % on seed 1 and 88.5 to 90.2 % on sweep seeds 2001 to 2004 | Unaligned reads at MPS 512, 512, 512 and 256 ask 2.017 R beats a cycle of two channels that carry 2.0, so the mix has a ceiling of 89.3 % (Interface Specification, section 6.4). |
| `r6_unaligned_mps512` at 86.3 to 86.7 % | The two R channels cap unaligned 512-byte reads at MPS 512 on four ports at 86.5 % (Interface Specification, section 6.4). |
| A port can reach CONTAINED before its link is down | trv_ctn does not wait for `link_up` to fall. If software sets LINK_CTRL.EN again before the link controller has dropped the link, the link may stay up, and the credits that section 4.1 of the Interface Specification lets a cut TLP keep are lost until the next link-down. Found by reading the RTL; no test shows it, because the DLL model drops the link in the cycle after `link_disable` rises. |
| Formal ordering proofs are bounded at 10 cycles and the epoch-count proof at 7 | Deeper runs of the general harness do not finish within the 600 s limit of a proof (Torrevieja-RC Formal Proofs, sections 2 and 6). |
| `make gls` has not run on the whole netlist | Yosys now inlines the cell functions before Verilator, which has not yet been run on the whole netlist. Earlier runs kept trv_ord, trv_obreq and trv_dmar in RTL (Torrevieja-RC Synthesis, section 8). |
| `make synth` figures come from three commits | The units were synthesized on different commits, and the present RTL of trv_tlrx and trv_dmar has not been synthesized whole. trv_dmar alone meets 425 MHz with 666 ps of slack (`make unit-sta`). |
| Every layout run fails hold with the port clock | The port clock carries the smallest and largest insertion delay of all runs (32 and 341 ps) for both corners, and no run can hold its ports over that spread. trv_ctn, trv_obreq_bresp and trv_fc, which passed before, now fail hold by 172 to 193 ps (Torrevieja-RC Layout, sections 2 and 6). |
| trv_regs does not pass layout | With the port clock its hold repair added about 16,000 buffers and left 1,368 endpoints, worst -72.5 ps at BC (Torrevieja-RC Layout, section 6). |
| trv_tlrx_port0 has no finished layout | At 30 % it passed global routing, and detailed routing had not finished when it was recorded (Torrevieja-RC Layout, section 6). |
| `make pnr` passes no run | The three small runs fail hold with the port clock, and the larger runs have not passed or not been run (Torrevieja-RC Layout, sections 6 and 7). |
| The own logic of trv_ord, trv_dmar, trv_obreq and trv_dmaw is not laid out | The reduced flat runs are too large for the build machine, and the hierarchical build with hardened sub-modules is not yet in the flow (Torrevieja-RC Layout, section 4). |
