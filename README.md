# Largs-DMC

Largs-DMC is a single-channel LPDDR4X memory controller for one x16 channel at
up to 3200 MT/s. Three 128-bit AXI4 ports feed a 32-entry reordering scheduler,
eight bank machines place decoded commands in four phase slots a cycle on a
command-level PHY interface, and a frequency change sequencer moves the channel
between four stored operating points in a handshake with the PMIC and the clock
controller. The controller clock runs at a quarter of the DRAM clock, 400 MHz
at the top point on ASAP7.

```
 AXI s0 ─► lx_axi_port ─┐ chunks        candidates            commands, 4 slots
 AXI s1 ─► lx_axi_port ─┼─────► lx_sched ─────────► lx_bank ─────────────► lx_phyif ──► PHY
 AXI s2 ─► lx_axi_port ─┘     32 entries  open rows  8 machines  write data ◄─ ports
            ▲ write buffer, reorder buffer           retire ◄─  slot arbiter  read data ─► ports
            │                                                       ▲
 APB ─► lx_optab (tables, registers, irq) ─ active set ─► all   lx_refresh (refresh, power-down, self-refresh)
 DVFS, PMIC, clock controller, peer ◄─► lx_fsc (init, MR commands, frequency change)
```

## Features

The features below are in the RTL.

| Unit | Features |
|---|---|
| `lx_axi_port` | AXI4 slave, 16 IDs, INCR, WRAP and FIXED bursts, narrow transfers, row-bank-column or bank-row-column map with bank XOR, 32- and 64-byte chunks, 16-slot write buffer with strobe evaluation, 16-slot reorder buffer with per-ID order, DECERR beyond capacity |
| `lx_sched` | 32-entry queue, age and dependency matrices, age cap, read and write batching by watermarks, per-port QoS and urgency, rank and select stages |
| `lx_bank` | Eight bank machines, open page with idle close, per-bank and channel timing counters in CK, four-activate window, slot arbiter with one four-CK and one two-CK command a cycle |
| `lx_phyif` | Write data alignment to WL and phase, masks, read tag FIFO with window, missing and unexpected data handling, delay-code port |
| `lx_refresh` | Per-bank and all-bank refresh with postpone and pull-in limits and a rate multiplier, idle power-down and self-refresh |
| `lx_optab` | APB4 registers, four operating-point tables, active set, status and interrupts |
| `lx_fsc` | Initialization, firmware MR commands, frequency change with leader and follower, aborts and undo |

## Use

The commands below run from the repository root.

| Command | What it does |
|---|---|
| `make ci` | The test command, as run by CI: `lint`, `elab`, `test`, `top-dvfs_1000`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on the shipped file list |
| `make elab` | Yosys elaboration, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit testbenches and the top-level tests (`make top-<name>` runs one) |
| `make coverage` | Line and branch coverage of the shipped RTL over the unit tests and `make top`, and the count of every cover point. Fails below 90 % of lines or branches or on a cover point never hit |
| `make formal` | SymbiYosys proofs: queue ordering on `lx_sched`, self-refresh only when drained on `lx_fsc`, per-ID read order on the port reorder buffer |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make model` | Murphi models of the ordering protocol and the scheduler pipeline (needs `rumur`, not run in CI) |
| `make synth` | Synthesis with the OpenROAD flow for ASAP7 and slow-corner timing at 400 MHz (not run in CI) |

Every unit testbench closes with one line `<unit>: N passed, M failed`,
followed by `TEST PASSED` when no check failed and at least one passed, and by
`TEST FAILED` otherwise. `make unit-<unit>` fails on any result but the first.

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys,
Verible, and the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`.
`.ci/run` installs Debian's packages for any of make, g++, python3, Verilator,
Yosys and Icarus that the machine lacks, and stops when a tool with no Debian
package is missing.

## Proofs

The proofs of `make formal` are listed below. A target fails on any result
but PASS.

| Target | Design and size | Engine | Property |
|---|---|---|---|
| `formal-sched` | `lx_sched`, 4 entries, 2 banks | abc pdr, unbounded | An entry issues only with no older overlapping entry ahead of it, and a candidate matches its admitted chunk |
| `formal-fsc` | `lx_fsc` | abc pdr, unbounded | Self-refresh entry is requested only with admission stopped and every drain flag clear |
| `formal-axi_port` | `lx_axi_port_rob`, 4 slots, 2 IDs, 4-bit data | abc bmc3, bounded to 12 cycles from reset | Per ID, a visit's beats leave once, as one run, in address order, with its words, OKAY and the right RLAST, and no beat of a later visit of that ID leaves first. A slot is reused only after its data has returned |

The port proof tags two visits of one ID when they are allocated. Their
returned words carry a mark and the word index, so each beat on the R channel
names its visit. The environment returns every word a visit reads before its
last beat, and the tagged visits carry no error. The bound covers the first
few visits only, because abc pdr did not close the proof in 25 minutes and
each cycle past 12 costs several more minutes. The same properties are checked
for every visit, errors and DECERR included, by the assertions `a_rob_*` of
the port checker, which run in the port unit test and every top-level test.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Design, `lx_dmc.f` file list, `chk/` bound checkers, `sim/` macro model |
| `dv/` | Testbenches, device models, tests, mutants |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models |
| `doc/` | Specification (`interface.rst`), plan review, test plan |
| `syn/` | Flow configuration, constraints, timing script |
| `sw/` | C register header |

## Measured results

The figures below were measured on this repository's own testbench and flow.
Each names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Random 64-byte reads, three ports, eight banks, 3200 MT/s, refresh on | at least 70 % | 79.3 %, mean ACT gap 20.2 CK | `make top-util_rd` |
| 2:1 read-write mix | at least 60 % | 65.8 %, mean ACT gap 22.8 CK | `make top-util_mix` |
| Sequential streams | at least 90 % | 99.0 % | `make top-util_seq` |
| Controller overhead of a frequency change, idle and under load, speed-up, slow-down and current point | at most 64 cycles | 31.8 to 71.5 cycles; the idle slow-down (71.0 and 71.5) misses | `make top-dvfs_overhead` |
| 1,000 frequency changes under full load on both instances, random targets | no loss, duplicate or corruption | 1,000 changes, 59,493 reads and 58,591 writes checked, no error | `make top-dvfs_1000` |
| Worst setup slack at 400 MHz, slow corner, after synthesis with buffering and wire-load estimates (no placement) | 0 ps or more | +498 ps, about 188,000 cells and 12 `fakeregfile_64x64` macros | `make synth` |

The utilization is the share of CK with read or write data on the data bus at
the PHY pins over a 12,000-cycle window after warm-up.

## Known issues

The items below are open. Each test listed stays in the suite.

| Item | Reason |
|---|---|
| Layout (`make pnr`) | Not run. The design is about 188,000 cells, above the size that the flow routes here in reasonable time, and no reduced-size configuration exists yet |
| Hold timing and the fast corner | Not checked. `make synth` reports setup at the slow corner only |
| Coverage target (`make coverage`) | Built but not yet run to completion, so the 90 % line and branch figures and the cover points are not yet shown to be met. Only the refresh and bank unit runs have been measured (see the testbench document, Coverage) |
| `dvfs_overhead` fails | The idle slow-down from point 0 to point 1 costs 71.0 and 71.5 cycles of controller overhead against the 64-cycle target. The other five cases are 31.8 to 63 cycles. The delay-code load costs about two cycles a code through the PHY interface register, and the rest of the excess is not yet broken down |
| `dvfs_corner` fails (hang) | In the case with refresh at four times the rate, the leader aborts the change on its peer timeout before the follower has parked. The follower then never resumes admission, and the testbench watchdog ends the test with 36 bursts pending on the follower. The follower's handling of an abort that arrives before it parks is suspected and not yet analysed further |
| `dvfs_refresh_limit` fails | The test does not bring the refresh debt to the postpone limit under load (it peaks at 8 of 16 units) before it requests the change, so the case of the requirement is not yet reached |
| Power-state tests at the top level | Idle power-down and self-refresh with bursty traffic, changes requested in idle power states, and firmware MR commands in power states are tested in the refresh and fsc unit testbenches only |
| Port reorder-buffer proof is shallow | `formal-axi_port` is bounded to 12 cycles from reset, which reaches the first few visits only. An unbounded proof needs invariants of the per-ID slot lists as helper assertions |
| Urgency toggled every cycle | A port whose `urgent_i` changes every cycle can stall a bank whose candidates alternate with it. Found by the scheduler pipeline model, no directed test yet |
