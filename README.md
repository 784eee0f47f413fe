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
| `dv/tb/` | Top-level testbench: DLL, AXI memory, CPU and APB models, reference model, scoreboard |
| `dv/unit/` | Unit testbenches of trv_ord and trv_obreq |
| `dv/checkers/` | Bound SystemVerilog checkers |
| `dv/murphi/` | Murphi models of the inbound ordering protocol |
| `dv/mutants/` | Mutant table and scripts (deliberate test bugs, applied to copies) |
| `dv/tests/` | Test list, known failures, generated golden TLP images |
| `doc/` | Interface specification, registers, microarchitecture, ordering, design review |
| `syn/` | OpenROAD flow configuration, SDC and report script |

## Use

The test command, which `.ci/run` calls, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang at 4 and 2 ports), `make elab`
(Yosys finds no latch, loop, undriven or multiply driven net), `make test`
(golden image check against cocotbext-pcie, then every top-level test on its
fixed seed with assertions on) and `make mutants-ci`. `make model` runs the
Murphi models and `make synth` the synthesis flow, both outside CI.

## Features

The features in the following table are in the RTL and are exercised at the
top level by `make test`.

| Area | Works |
|---|---|
| Inbound writes | MWr from all four ports to both masters, payload stored in address lanes, AWID = port, AWUSER = Requester ID, exact WSTRB, B into the epoch counters |
| Inbound reads | MRd of 4 to 512 bytes, aligned and unaligned, one AR per read, 64 AR slots and a 512-line reorder buffer per master, CplD split on MPS and RCB with exact byte count and lower address, zero-length read as a flush |
| Inbound ordering | Posted, non-posted and completion queues per port, one posted queue per destination, 32-epoch rings with four Requester ID streams, the barrier table with the per-destination rule, MSI window and INTx barriers, peer doorbell ordering, full-ring hold |
| Outbound | s_axi decode of ECAM and windows, MWr, MRd, CfgRd and CfgWr TLPs, 32 tags per port with generation, completion pool with reservation, RCB 64 and 128 reassembly, completion timeout with the completion winning a tie, late completions dropped after tag reuse, unclaimed configuration space answered locally, ECAM bus 0 root port headers |
| Flow control | Receive credits advertised at link-up and returned at disposal, transmit credits per class |
| Containment | Every trigger with its enable, surprise link-down in a split read, flush answers, release by enable, `link_up` and commit, reset in mid-traffic |
| Registers | APB register block, shadow and active sets committed while traffic runs, error status and logs, INTx levels |
| Verification | Transaction-level reference model, DLL, AXI memory, CPU and APB models, golden TLP images from cocotbext-pcie replayed with `$readmemh`, bound checkers on every unit, FIFO and RAM wrapper, Murphi models of the ordering protocol, unit testbenches of trv_ord and trv_obreq, mutants of trv_ord and trv_obreq |

## Measured results

The figures in the following table were measured by `make test` on seed 1
with random initial state (each test prints its figures as `FIGURE` lines).

| Figure | Test | Measured | Target |
|---|---|---|---|
| W channel busy, master 0 and master 1, 256-byte writes from four ports, 300-cycle B latency, RO set | `ib_write` | 91.2 % and 92.4 % | at least 90 % |
| Completions per port, 512-byte reads, 400-cycle read latency | `ib_read` | 97.5, 90.8, 70.0, 84.4 % of link rate | at least 90 % |
| 4-byte MMIO read, AR to first TLP beat | `ob_read` | 7 cycles | at most 10 |
| 4-byte MMIO read, last completion beat to R | `ob_read` | 7 cycles | at most 8 |
| Containment, trigger to the last TLP beat on the port | `ctn_target` | 5 cycles | at most 3 |
| Containment, 32 outstanding reads answered | `ctn_target` | 96 cycles | at most 100 |
| Surprise link-down in a split read, read answered | `ctn_linkdown_split_read` | 11 cycles | at most 100 |
| Unclaimed configuration read, AR to R | `bus_scan_empty_bay` | 5 cycles | none |

The Murphi models (`make model`) explore 2.26 million states (message level)
and 3.01 million states (epoch pipeline) with no error, in about 2 and 3
minutes. `make formal` runs six SymbiYosys proofs, all passing in about 13 minutes.
At two ports and four writes outstanding per master, no read, completion,
MSI or INTx is released before the earlier writes it waits for. Posted
writes progress within 6 cycles while non-posted traffic is blocked. These
two properties are bounded at 10 cycles. At 32 tags, every tag is answered
at most once and freed only when answered with no completion queued, bounded
at 15 cycles. A commit changes the active set only as a whole, which is
proved by 4-step induction. `doc/formal.rst` gives each property with its
assumptions.

The mutant table holds 30 one-line faults across the units. `make
mutants-ci` runs the 17 of trv_ord and trv_obreq against their unit
testbenches: 15 are killed, and the other two are waived as equivalent with
their reasons in `dv/mutants/waived.txt`.

## Known issues

Each line below is a missed target, a failing test, a feature not yet built
or exercised, or a weakness found by review, with its reason.

| Item | Reason |
|---|---|
| `ctn_target` fails: port 1 transmits until 5 cycles after the ERR_FATAL eop beat, against 3 | The message is parsed, then the trigger is registered in trv_ctn and again in trv_ord, which adds two cycles to the path. |
| `cpl_poison_split` fails: a poisoned completion of a split read is answered at once | trv_obreq answers at the poisoned completion instead of at the release of the last one, so the later completions of that read are dropped as unexpected and counted. |
| Read rate of ports 2 and 3 is 70 % and 84 % of link rate (`ib_read`) | Below the 90 % target. trv_dmar forms a completion only when all its lines have arrived, and the slower ports fall behind in the share of slots and lines. |
| Other ports' throughput during containment | `ctn_target` prints a loss of 0 %, but its window starts while traffic is still ramping up, so the figure is not yet meaningful. |
| Write rate with RO clear, default and relaxed mode | Not yet measured. |
| Design review findings 7 (pulled peer target), 8 (slow port) and second-review cases R3 and R4 | Not yet covered by a test. The fixes for R3 and R4 are specified and R4 is built in trv_regs. |
| With some seeds of random initial state, `trv_obreq_chk` sees a valid in the first reset cycles | Seen with seed 2 only. trv_obreq does not gate every output valid with the reset. |
| Malformed non-posted TLPs do not return their non-posted credits | trv_tlrx has no non-posted credit return path. The credits come back at the next link-up. |
| Bus master enable and memory space enable are not enforced | The bits are stored and read back only. |
| Mutants of trv_tlrx, trv_dmaw, trv_dmar, trv_fc, trv_ctn and trv_regs are not run in CI | These units have no unit testbench yet, and their top-level tests are not complete. |
| Formal proofs and coverage are not part of CI | The proofs take about 13 minutes and are bounded at 10 cycles for trv_ord, so the 32-epoch ring is never full in them. The tag proof runs at 32 tags because the tag count is not a build option. Coverage is not yet measured. |
| Synthesis at 425 MHz (`make synth`) | Not yet run to completion. |
