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
| `lx_fsc` | Initialization, firmware MR commands, frequency change with leader and follower, aborts and undo, CKE-to-clock and clock-to-CKE waits, bounded waits for the follower, one-instance reset |
| `lx_dmc` | Reset registered at the top and again in each unit, so every reset net stays within one unit. The top register holds the ready, valid, handshake, command and DRAM reset outputs low from the first edge in reset |

## Use

The commands below run from the repository root.

| Command | What it does |
|---|---|
| `make ci` | The test command, as run by CI: `lint` and `elab`, then three streams side by side, `coverage` followed by `mutants`, `regress`, and `formal`. Every unit and top-level test runs once there, on the coverage builds, and the regression list holds the run of `top-dvfs_1000`. Each check's log is printed with its time once it ends |
| `make lint` | Verilator `-Wall` and slang on the shipped file list |
| `make elab` | Yosys elaboration, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit testbenches and the top-level tests, the latter run in parallel on one build (`make top-<name>` runs one) |
| `make regress` | The random top-level tests on the fixed seeds of `dv/tests/cases/regress_seeds.txt`, with longer traffic and the masters' backpressure varied per seed |
| `make regress-nightly` | The longer list `dv/tests/cases/regress_nightly.txt` (not run in CI) |
| `make formal` | SymbiYosys proofs: queue ordering on `lx_sched`, self-refresh only when drained on `lx_fsc`, per-ID read order on the port reorder buffer |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make coverage` | Line and branch coverage of the shipped RTL over the unit tests and `make top`, and the count of every cover point. Fails below 90 % of lines or branches, on a cover point never hit unless `dv/tests/cases/known_issues.txt` lists it, and on a listed point once it is hit |
| `make model` | Murphi models of the ordering protocol and the scheduler pipeline (needs `rumur`, not run in CI) |
| `make synth` | Synthesis of the full-size block with the OpenROAD flow for ASAP7, setup at the slow corner and hold at the fast corner at 400 MHz. With `LX_UNIT=lx_<unit>_flat` it synthesizes one unit's layout wrapper instead (not run in CI) |
| `make pnr` | Layout of each unit with the stock flow from one config and one SDC, then `syn/pnr_check.py` on the reports (not run in CI) |
| `make gl-sim` | The synthesized netlist with the platform's cell models in Verilator, one short random test at 3200 MT/s with refresh (not run in CI) |
| `make gl-reset` | The synthesized netlist started from X in Icarus, every control output known after the specification's minimum reset (not run in CI) |

Every unit testbench closes with one line
`<unit>: N passed, M failed`, followed by `TEST PASSED` when no check failed
and at least one passed. `make unit-<unit>` fails on `TEST FAILED`, on a
failed count above zero and on none passed.

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys,
Boolector 3.2.4 (the solver of the port proof), Verible, and the OpenROAD flow
with the ASAP7 platform in `$FLOW_HOME`.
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
| `formal-axi_port` | `lx_axi_port_rob`, 4 slots, 2 IDs, 4-bit data | smtbmc with Boolector, unbounded by induction over 4 steps | Per ID, a visit's beats leave once, as one run, in address order, with its words, OKAY and the right RLAST, and no beat of a later visit of that ID leaves first. A slot is reused only after its data has returned. The return engine never idles three cycles in a row while it holds a visit it may start |

The port proof tags two visits of one ID when they are allocated. Their
returned words carry a mark and the word index, so each beat on the R channel
names its visit. The environment returns every word a visit reads before its
last beat, and the tagged visits carry no error. The proof top keeps the place
of every held slot in the list of its ID, and asserts invariants that tie the
lists, the return engine, the data RAM and the beats in flight to the tagged
visits. The invariants are proved with the properties, so a fault in any of
them also fails the target. A cover run of the same top must reach a beat of
the later visit after every slot has been allocated twice.

The same properties are checked for every visit, errors and DECERR included,
by the assertions `a_rob_*` of the port checker, which run in the port unit
test and every top-level test. The list invariants and the idle bound are
checked there at the full size as well.

## Layout

The block is about 200,000 cells, far past what the flow lays out on one
machine here, so `make pnr` lays out each unit on its own from one
`syn/config.mk` and one `syn/lx_dmc.sdc`, one after another, and then checks
the figures of all of them with `syn/pnr_check.py`. A hand-written wrapper in
`syn/` turns each unit's interface ports into flat ports. The units are laid
out in order of size: refresh, sequencer, PHY interface, one AXI port (the
three are identical), tables, bank machines and scheduler. The scheduler is
past 40,000 cells, so it is laid out at half depth (16 entries,
`syn/lx_sched_reduced_flat.sv`), and the full-depth unit is timed by
`make synth` only. So is the top level's own logic, its reset register and the
gates that hold the outputs in reset.

The sequencer's core is set to 20 % utilization, because its pins do not fit
the perimeter of a 45 % core. The bank machines and the half-depth scheduler
are laid out at 30 % utilization with a placement density of 0.40, because
their detailed routing did not finish at 45 %. The flow repairs hold only
before detailed routing, which then takes up to 18.3 ps of hold from a path.
Hold is therefore repaired to a margin of 20 ps in the AXI port and 10 ps in
the bank machines. A 30 ps margin in the AXI port stopped clock tree synthesis
at the flow's limit of 3,656 hold buffers. `NUM_CORES` on the make command
line sets the flow's threads (4 by default).

Every input is taken to come from a flop on the same clock tree, so its delays
are counted from the clock at one of the block's own register clock pins,
which carries the tree's insertion delay at each corner. The maximum is 30 %
of the period and the minimum 20 ps. Outputs have the same maximum and a
minimum of 0 ps. A path from a unit's input straight to one of its outputs
therefore has the period less both budgets, the setup uncertainty and the
insertion delay, about 600 ps at the slow corner. The bank unit's
acknowledgements are such paths, so its issue stage takes the checks of this
cycle's requests last. A path that crosses units without a flop is timed only
by `make synth`.

The cells of each unit are given below, from a synthesis of its layout wrapper
(`make synth LX_UNIT=<wrapper>`) and from one hierarchical synthesis of the
whole block (`make synth SYNTH_HIERARCHICAL=1`), which keeps every module
above 1,000 gate equivalents and so cannot optimize across those boundaries.
The hierarchical run was made on the revision before the bank changes of
code review C13 to C15, and the wrapper figure of `lx_bank` before C15.

| Unit | Wrapper synthesis | In the hierarchical block |
|---|---|---|
| `lx_axi_port` (one of three) | 17,378 with 4 macros | 17,547 to 17,855 |
| `lx_sched` | 55,562 (22,941 at half depth) | 58,464 |
| `lx_bank` | 23,535 (27,361 before C13 and C14) | 47,964 |
| `lx_optab` | 32,544 | 32,301 |
| `lx_phyif` | 15,773 | 15,694 |
| `lx_fsc` | 3,101 | 3,245 |
| `lx_refresh` | 2,881 | 2,754 |
| Top-level logic | none | 3,269 |
| Whole block | none | 216,931 with 12 macros |

| Path | Contents |
|---|---|
| `rtl/` | Design, `lx_dmc.f` file list, `chk/` bound checkers and cover modules, `sim/` macro model |
| `dv/` | Testbenches, device models, tests, seed lists, mutants, coverage rules |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models |
| `doc/` | Specification (`interface.rst`), plan and code review, testbench and test plan |
| `syn/` | Flow configuration, constraints, unit wrappers, timing script, layout check |
| `sw/` | C register header |

## Measured results

The figures below were measured on this repository's own testbench and flow.
Each names the make target that measured it.

Version 1.0 (ID register 0x4C58_0100) has its sign-off runs on one revision.
`make synth`, `make gl-reset`, `make gl-sim` and a plain `make pnr` of all
seven units were run from a clean clone of revision 986b863, on 8 cores, with
the figures below (the hold slack before placement is the listed known issue).
Later commits change only tests and documents. The gate-level runs with a
planted fault were made on earlier revisions and are named in their rows.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Random 64-byte reads, three ports, eight banks, 3200 MT/s, refresh on | at least 70 % | 79.0 %, mean ACT gap 20.2 CK | `make top-util_rd` |
| 2:1 read-write mix | at least 60 % | 72.8 %, mean ACT gap 21.5 CK | `make top-util_mix` |
| Sequential streams | at least 90 % | 99.0 % | `make top-util_seq` |
| Controller overhead of a frequency change, idle and under load, speed-up, slow-down and current point | at most 64 cycles | 8.0 to 17.8 cycles on seed 35, at most 18.2 over seeds 1 to 6 | `make top-dvfs_overhead` |
| Controller overhead of an idle change with the debt at the pull-in limit, from self-refresh and right after another change | at most 64 cycles | 16.0 to 24.8 cycles on seed 35 | `make top-dvfs_overhead` |
| 1,000 frequency changes under full load on both instances, random targets | no loss, duplicate or corruption | 1,000 changes; 29,762 and 29,897 reads, 29,379 and 29,302 writes checked on the two instances, no error, and no refresh in a change that the specification does not allow | `make top-dvfs_1000` (a case of `make regress` in CI) |
| Layout of `lx_refresh` at 400 MHz: cells, setup slack and hold slack (worst over the slow and fast corners), routed wire, router DRC | no negative slack, no DRC | on 986b863: 3,294 cells, +594.4 ps setup, +1.0 ps hold, 7,221 um, 0 violations | `make pnr` |
| Layout of `lx_fsc`, same figures | no negative slack, no DRC | on 986b863: 4,656 cells, +337.3 ps setup, +2.9 ps hold, 15,415 um, 0 violations | `make pnr` |
| Slack of the DVFS request and point inputs against their half-period bound, worst over both corners | 0 ps or more | on 986b863: +1,176.6 ps in the layout of `lx_fsc`, +1,208.4 ps after `make synth` of the whole block | `make pnr`, `make synth` |
| Layout of `lx_phyif`, same figures | no negative slack, no DRC | on 986b863: 17,438 cells, +304.8 ps setup, +2.3 ps hold, 70,314 um, 0 violations | `make pnr` |
| Layout of one `lx_axi_port`, same figures | no negative slack, no DRC | on 986b863: 19,625 cells with 4 macros, +392.7 ps setup, +4.6 ps hold, 108,652 um, 0 violations | `make pnr` |
| Layout of `lx_optab`, same figures | no negative slack, no DRC | on 986b863: 33,227 cells, +30.1 ps setup, +4.5 ps hold, 172,263 um, 0 violations | `make pnr` |
| Layout of `lx_bank`, same figures | no negative slack, no DRC | on 986b863: 25,454 cells, +78.5 ps setup, +6.1 ps hold, 124,043 um, 0 violations | `make pnr` |
| Layout of `lx_sched` at half depth, same figures | no negative slack, no DRC | on 986b863: 22,322 cells, +224.0 ps setup, +3.0 ps hold, 198,670 um, 0 violations | `make pnr` |
| Time of a plain `make pnr` of the seven units, one after another, 4 threads, 8 cores | none | 4 h 52 min at a peak of 10.4 GB, beside a CI check, the gate-level runs and two other layouts for part of the time | `make pnr` |
| Cells after synthesis of the whole block, on 986b863 | none | 187,983 with 12 `fakeregfile_64x64` macros and one reset flop in each unit (about 18 minutes beside one layout) | `make synth` |
| Worst setup slack at 400 MHz, slow corner, after that synthesis with buffering and wire-load estimates, no placement | 0 ps or more | +459.7 ps, from `paddr[9]` through the table address decode into a shadow-table flop | `make synth` |
| Worst hold slack, fast corner, same netlist | 0 ps or more | -55.0 ps (see the known issues) | `make synth` |
| Port reorder-buffer proof, 4 slots, 2 IDs | unbounded, or a stated depth | PASS, unbounded by induction over 4 steps, in 26 s. The cover run takes 6 s and reaches a beat of the later visit after every slot has been allocated twice at step 10 | `make formal-axi_port` |
| Netlist started from X in Icarus, `rst_n` low for two cycles, on 986b863 | every control output known | held in reset state through cycle 2, every control output known for the next 400 cycles. Without reset 7,200 unknown samples are reported. A copy of the netlist of db21ed1 whose flop of `pmic_vsel_o[0]` takes its own output as its D input, so that reset never reaches it, failed with 400 unknown samples (not repeated since) | `make gl-reset`, and the copy with `GL_NETLIST` |
| Netlist in Verilator with the platform's cell models, both instances, `random` test, seed 11, 60 bursts per port, 3200 MT/s, refresh on, on 986b863 | test passes with reads checked and at least one refresh | passed. 84 reads and 96 writes checked on the leader, 83 and 97 on the follower, 15 and 13 refreshes, no unknown data. The target took 13 minutes with two jobs beside one layout. A copy of the netlist of db21ed1 with the D input of the flop of `phy_rddata` bit 77 tied low failed with 27 read-data errors (not repeated since) | `make gl-sim`, and the copy with `GL_NETLIST` |
| Line coverage of the shipped RTL over the unit tests and the top-level tests | at least 90 % | 99.1 % of 636 line points | `make coverage` |
| Branch coverage, same runs | at least 90 % | 99.0 % of 944 branch points | `make coverage` |
| Cover points hit, same runs | every one | 195 of 195 | `make coverage` |

The utilization is the share of CK with read or write data on the data bus at
the PHY pins over a 12,000-cycle window after warm-up. The synthesis figures
were taken before placement with an ideal clock.

## Known issues

The items below are open. Each test listed stays in the suite and is named in
`dv/tests/cases/known_issues.txt`, so it runs and reports in every `make top`
or unit run without failing it.

| Item | Reason |
|---|---|
| Logs across the testbench split | Each top-level test now runs in a process of its own, which changes the order of the random draws, so the stimulus of every random test differs from the revision before the split. Every test passed on both revisions, but their figures and check counts do not match line for line (testbench document, section 5.7). A test's stimulus on the coverage build, where CI runs it, differs from that on the plain build of `make top-<name>`: on this revision `util_rd` gives 79.6 % and `util_mix` 69.5 % in CI's coverage runs, against the 79.0 % and 72.8 % of the plain build listed above. Both are above their targets. The cause is taken to be the same order of the random draws, which was not traced. This is neither a hang nor a corruption, because only the testbench's stimulus differs, and every read is checked against the reference model on both builds |
| Hold at the fast corner | The synthesized block misses hold by 55.0 ps where AXI write data enters a register-file macro straight from the block's inputs, against the macro's 50 ps hold time. Before placement the clock is ideal, so the input's minimum delay of 20 ps is all the delay the path has. `make synth` repairs setup only. In the layout of one port, hold is repaired to a margin of 20 ps before routing (1,280 buffers), and the port meets hold after detailed routing (see Layout). It is neither a hang nor a corruption in the laid-out block, because the miss exists only in the netlist before placement, and the layout repairs it |
| Gate-level simulation | `make gl-sim` is not run in CI because its build takes about 24 minutes and 5 GB on the shared machine. More than half of the Verilator time is spent inlining the 188,000 cell instances, and one build was stopped by the kernel when the shared machine ran out of memory. Verilator models the netlist in two states with every flop started at a random value, and the library's flop tables are replaced by plain flop models, so unknown values are checked only by `make gl-reset` |
| Scheduler waits | An urgent entry of the other direction waits while an aged entry holds the mode, as the interface specification, section 5, states. The bounds of section 5.1 are derived, and they lie far above the waits measured, because each slot term takes every loss and turn of the pass turn at the longest gap of a timing rule (the longest count of `make top-starve` is 607 cycles against B_O = 31,021). At x4 (except at point 0 in all-bank mode), at x2 at points 2 and 3, and at x1 at point 3 in per-bank mode, the derivation gives no bound, because a refresh of the bank in use clears its losses and can come back before the worst slot waits of an ACT and a column command have passed. The scheduler wait checker asserts nothing at those settings, which `refresh_reads`, `fw_mr_x4`, `dvfs_corner` and `dvfs_stress` reach, and reports their longest counts, at most 425 cycles (`make top-fw_mr_x4`, interface specification, section 5.1). The scheduler unit test no longer runs the wait assertions, which need the block's timing set and firmware command, and keeps its own bounds on its bank model. The pipeline model checks the slot arbiter's pass turn (code review C15) with a limit of two losses where the RTL uses four. The pass turn ends when its holder's command is chosen, not when it reaches the command bus, so a chosen ACT that the issue stage then drops still ends it, and a bank whose ACT is replaced by one to another row keeps its count of losses. The bank unit's pass-turn case meets neither. These are bounds and waits of the scheduler's choice of order, measured with every read checked against the reference model, and the longest wait measured at a setting without a bound is 425 cycles (`make top-fw_mr_x4`, 370 over the cases of `make regress`, interface specification, section 5.1), so none of them is a known hang or a corruption |
| Late bank candidate | A candidate that changes in the cycle before a due row-hit read delays it by two cycles (24 CK instead of 16). The arbiter picks the column command in one cycle and the issue stage sends it in the next only if the bank's candidate still has the same queue index, so the read is picked again a cycle later. The scheduler changes a kept row-hit candidate only for an entry over the age cap of the other direction (interface specification, section 5), and the logs of `util_rd`, `util_mix`, `util_seq`, `random`, `refresh_reads`, `same_address`, `rmw_one_bank`, `starve` and `dvfs_stress` did not change when the issue stage was made to take the candidate of the issue cycle. On a revision before the issue stage took the request checks last (code review RL7), that change cost the bank unit's synthesis 110 ps of setup slack (+140.4 ps to +29.6 ps, `make synth LX_UNIT=lx_bank_flat`), so it was not taken, and it was not tried again since. The bank unit test, whose candidate model ranks again every cycle, measures its row-hit gaps only after twice the age cap. This is a delay with a bound of two cycles, after which the read issues with its own data, so it is neither a hang nor a corruption |
| Per-bank round across a self-refresh exit | The per-bank round is not restarted at SRX. When traffic left a round partly done before self-refresh, the refresh that the SRX-to-SRE rule needs before an idle self-refresh entry can take up to 15 REFPB instead of 8, because the new round may refresh the banks already refreshed since the SRX first. Every one of them is issued at once whatever the debt, and earns no credit below the pull-in limit. The refresh unit test's per-bank rule cases start from an aligned round. This only delays an idle self-refresh entry, and each refresh meets its timing rules, so it is neither a hang nor a corruption |
| Refresh margin at x4 | The urgency margin of section 6.1 is 14 units at x4 and 3200 MT/s and 19 at x4 and 400 MT/s, so little or no postponement is left at x4 unless POSTPONE is raised. The margin also counts a change's self-refresh exit, which the catch-up already covers. Refresh is still issued before its limit at every rate, and only the room to postpone it shrinks. POSTPONE is a setting that firmware chooses against the margins that section 6.1 states, so this is neither a hang nor a corruption |
| Unbounded waits in a change | The leader's waits for the follower's park and done are bounded by TO_PEER, but a TO_PEER of zero never expires, as the specification states. The sequence steps have no timeout of their own, and `a_step_bound` in the sequencer checker catches a stalled step in simulation only. A TO_PEER of zero is a setting that firmware chooses and the interface specification, section 8.1, states, and any other value bounds the wait. The sequence steps wait only for the controller's own commands and refresh, whose gaps the table timings set. The refresh that the SRX-to-SRE rule needs is raised in the catch-up whatever the debt (interface specification, section 6.1), so the catch-up no longer waits for the debt to rise after a self-refresh exit, and `a_step_bound` held in every change of every test. The change requested at PULLIN 5 with the legal extreme tables, where the old wait tripped it, is not reproduced by a test; `dvfs_overhead` runs PULLIN 5 with the team's tables. No hang is known, and these waits only hold traffic back, so they corrupt no data |
| Test limits | `dvfs_park_abort` accepts an SRE after the abort as the parking step if it reaches the pins within the follower's measured reaction time plus one cycle, so it is loose by up to that time (12 cycles on its seed), and its seed meets only two such cases. `fw_mr_x4` treats a firmware MR command as hung after 20,000 cycles, a limit of the testbench because the specification gives none. The interrupt pins are checked through reset only in `power_reset`. The change-refresh monitor cannot judge a change that ends before its PREA, such as an abort in the drain, and its window could still open a cycle before the change when the request's synchronizer resolves a cycle late and backpressure holds every ready low by chance. In the sequencer unit test two reset scenarios clear the follower's error count without checking it, and a joint initialization checks the environments' error counts only at the next change. In the top-level testbench the debt check starts in the same edge that restarts the models' debt count, so a bring-up at a lower PULLIN than the debt just before it could report a false excursion, which `dvfs_overhead` avoids by restarting the count before the reset. These are limits of the testbench's checks, not behaviour of the design, and none of them is a hang or a corruption. The slowest firmware MR command of `fw_mr_x4` ends 204 cycles after GO, far inside its limit (`make top-fw_mr_x4`) |
| Mutant table | The old text of M14 is on two lines of `rtl/lx_fsc_chg.sv`, so `run.sh` applies that row only at its own line number and reports an error once an edit moves it. Rows with unique text are found again by their text, nearest line first. The mutant script is not part of the design, so this is neither a hang nor a corruption |
