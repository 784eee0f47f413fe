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
| `dv/formal/` | SymbiYosys harnesses and proof runner |
| `dv/murphi/` | Murphi models of the inbound ordering protocol |
| `dv/mutants/` | Mutant table and scripts (deliberate test bugs, applied to copies) |
| `dv/tests/` | Test list, known failures, golden TLP images generated with cocotbext-pcie |
| `doc/` | Interface specification, registers, microarchitecture, ordering, formal proofs, synthesis, design review |
| `syn/` | OpenROAD flow configuration, SDC, timing and report scripts |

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
| `make formal` | Ten SymbiYosys proofs in parallel at reduced sizes |
| `make mutants-ci` | The 30 mutants of the table, each on a copy, against the test that kills it |

On a fresh clone with an empty HOME, `.ci/run` took 15 minutes on 8 cores.

Outside CI, `make test-seed2` runs every top-level test once more on a second
seed of random initial state, `make model` runs the Murphi models,
`make mutants` runs the whole table, and `make synth` synthesizes the units
and times the linked block.

## Features

The features in the following table are in the RTL and are exercised at the
top level by `make test`.

| Area | Works |
|---|---|
| Inbound checks and routing | Fmt/Type, length against beats, MPS, 4 KB crossing, byte enables with the zero-length read legal, Requester ID bus range, poisoned data, prefixed and TD TLPs malformed, every route of the routing table, peer-to-peer writes, UR for unsupported requests, error, INTx and PM_PME messages, Bus Master Enable |
| Inbound writes | MWr from all four ports to both masters, payload stored in address lanes, AWID = port, AWUSER = Requester ID, exact WSTRB, 128 writes outstanding per master, B into the epoch counters |
| Inbound reads | MRd of 4 to 512 bytes, aligned and unaligned, 64 AR slots and a 512-line reorder buffer per master with per-port limits of 32 slots and 256 lines, CplD split on MPS and RCB with exact byte count and lower address, RRESP errors as CA or UR, zero-length read as a flush |
| Inbound ordering | Posted, non-posted and completion queues per port, one posted queue per destination, 32-epoch rings with four Requester ID streams, the barrier table with the per-destination rule, MSI window and INTx barriers, RO, IDO and relaxed mode, full-ring hold, peer copy |
| Outbound | s_axi decode of ECAM and windows with Memory Space Enable, MWr, MRd, CfgRd and CfgWr TLPs, 32 tags per port with generation, completion pool and R beat reservation, RCB 64 and 128 reassembly with byte count and lower address checked, poisoned split reads answered at the last completion, completion timeout with the completion winning a tie, late completions dropped after tag reuse, unclaimed configuration space answered locally, ECAM bus 0 root port headers, ID order per AXI ID with reads and configuration writes parked in side queues so a hung drive holds only its own IDs |
| Flow control | Receive credits advertised at link-up and returned at disposal, malformed non-posted TLPs included, transmit credits per class with infinite flags |
| Containment | Every trigger with its enable, transmit stopped within 3 cycles with a TLP in progress nullified, receive discarded from cycle 3, flush answers with priority on R and B, INTx levels cleared, release by link enable, `link_up` and commit |
| Registers | APB register block, shadow and active sets committed in a few cycles while traffic runs, error status and logs, counters, INTx levels |
| Verification | Transaction-level reference model, DLL, AXI memory, CPU and APB models, golden TLP images replayed with `$readmemh`, bound checkers on every unit, Murphi models, SymbiYosys proofs with concurrent twins, random traffic with errors and backpressure on several seeds, random containment, 30 mutants |

## Measured results

The figures in the following table were measured by `make test` on seed 1
with random initial state. Each test prints its figures as `FIGURE` lines.

| Figure | Test | Measured | Target |
|---|---|---|---|
| W channel busy, master 0 and master 1, 256-byte writes from four ports, 300-cycle B latency, RO set | `ib_write` | 92.5 % and 92.5 % | at least 90 % |
| The same with RO clear in relaxed mode | `ib_write_no_ro_relaxed` | 92.5 % and 92.5 % | at least 90 % |
| The same with RO clear in the default mode, masters alternating per write | `ib_write_no_ro_default` | 2.1 % and 2.3 % | none, one B latency per change of master |
| The same with RO clear in the default mode, 16 writes per 4 KB page | `ib_write_no_ro_default` | 26.1 % and 29.9 % | none |
| Completions per port, 512-byte reads, 400-cycle read latency, MPS 256/512/512/256 | `ib_read` | 100, 92.5, 92.2, 100 % of link beat slots | at least 90 % |
| The same over three MPS and RCB mixes, aligned and unaligned | `ib_read_rate_*` | 71.7 to 100 %, 14 of 24 port figures below 90 % | at least 90 % |
| 4-byte MMIO read, AR to first TLP beat | `ob_read` | 7 cycles | at most 10 |
| 4-byte MMIO read, last completion beat to R | `ob_read` | 7 cycles | at most 8 |
| Containment, last live transmit beat after the trigger, every trigger kind with a TLP in progress | `ctn_trigger_cycles` | within 3 cycles | at most 3 |
| Containment, 32 outstanding reads answered | `ctn_target` | 96 cycles | at most 100 |
| Containment, throughput change of the other three ports | `ctn_target` | gains of 16 to 38 % | loss below 5 % |
| Pulled peer target, throughput loss of the other ports | `dr07_pulled_peer` | 0, 0 and 0.07 % | below 5 % |
| Slow port 3, read rate of the other ports | `dr08_slow_port_reads` | 97.3, 99.9, 97.3 % | at least 90 % |
| Doorbell TLP latency with a hung drive, mean | `r3_hung_port_ids` | 75.4 cycles against 77.3 without | at most 10 % above |
| Commit under traffic | `commit_random` | 8 cycles | a few cycles |
| Surprise link-down in a split read, read answered | `ctn_linkdown_split_read` | 11 cycles | at most 100 |

`make test-seed2` runs every top-level test once more with its seed raised by
1000: 58 pass, and the six read sweep tests fail as on their CI seed (lowest
port figure 74.0 %), with nothing else failing.

`make formal` runs ten SymbiYosys proofs in parallel at two ports, four
tags, four epochs and four writes outstanding per master, all passing in
under 5 minutes here. No read, completion, MSI or INTx is released before
the writes it waits for, and no write before the earlier writes of its port
to other destinations (bounded at 10 cycles, which reach a full epoch ring
at cycle 6 and four writes outstanding at cycle 9). A queue head whose writes are complete is offered
within 6 cycles while reads are blocked (bounded at 12). Every tag is
answered at most once and freed only when answered with no completion
queued (bounded at 12, all tags allocated at cycle 6). A commit switches the
active set whole, no s_axi request is decoded across a commit, and a
received TLP's routing is held from its sop, proved by 4-step induction.
`doc/formal.rst` gives each property, its assumptions and its run time.

The Murphi models (`make model`) explore 2.26 million states (message level)
and 3.01 million states (epoch pipeline) with no error, in about 2 and 3
minutes.

`make mutants-ci` runs all 30 rows of the mutant table: 28 are killed and two
(M02 and M15) are waived as equivalent, with their reasons in
`dv/mutants/waived.txt`.

`make synth` gives the full-size figure of the block bottom-up. Each unit
is synthesized once at full size for ASAP7 with its sub-modules kept
(trv_tlrx once per port), `trv_top` is synthesized with its units as black
boxes, the unit netlists are linked under it, and OpenSTA times the linked
block of 1,100,575 cells at WC for setup and BC for hold, with a maximum
and a minimum delay on every port. Paths between units are timed through
the top's own wiring. On main commit 1d24174 the block misses 425 MHz at WC
by 862 ps, on paths inside trv_obreq and at its AXI ready outputs, while
every path between units into a unit register meets it and the
trigger to transmit stop chain has 1.1 ns of slack. `doc/synthesis.rst`
gives the area per unit and sub-module, the slacks and the worst paths.

## Known issues

Each line below is a missed target, a failing test, a feature not yet built
or exercised, or a weakness found by review, with its reason. The failing
tests are also listed in `dv/tests/known_failures.txt`.

| Item | Reason |
|---|---|
| Read sweep `ib_read_rate_*` below 90 % on some ports (71.7 to 88 %) | Each master's reorder buffer has one read port, shared round-robin by the four ports' completion walkers. When ports converge on one master the walkers starve, and a read holds its slot and lines past the hold time the pools allow. A second reorder buffer read per master is the proposed change and needs the design review first. |
| Containment loss figure of `ctn_target` is weak | Before the trigger the other ports run below link rate, because they share the masters with the port that is contained. They gain once it stops, and a gain can hide a short stall. |
| Credits of a TLP cut or discarded by containment are not returned | The advertisement restarts at the next link-up (Interface Specification, section 4.1). |
| Root port header accesses and locally answered writes whose ID has responses owed elsewhere wait at the head of their address channel | The side queues do not hold these kinds. |
| The long run that checks the credit totals with dropped posted TLPs is not written | Design review finding 3 is covered by `main_mix` and `np_malformed_credits` only. |
| Formal ordering proofs are bounded at 10 cycles and the epoch-count proof at 7 | A 12-deep ordering run did not finish in the time budget, and the tag proof did not close by induction in 15 minutes. A write without RO let go behind a barrier write to its own destination is first released at step 11, so the proofs show only that it is never released early. The ordering harness drives only MRd and UR non-posted kinds, not the drop kind of a malformed request. |
| The block misses 425 MHz at WC by 862 ps before placement (`make synth`, main 1d24174) | The AW and AR ready outputs of trv_obreq come from the write park's ID search through a port's tag table and the AW decoder (57 cells, -862 ps), the same search ends inside trv_obreq at -380 ps, and `s_axi_wready` makes a round trip through trv_ord (-768 ps), the one path between units that misses. trv_ord, trv_dmar, trv_obreq and trv_dmaw are above 40,000 cells, so `make pnr` must take them at reduced size or by sub-unit. |
| Coverage is not measured | The coverage target joins CI with the closure work. |
