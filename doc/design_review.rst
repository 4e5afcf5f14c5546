=====================
Largs-DMC plan review
=====================

1. Method
=========

The plan of the block was read by reviewers who had not written it and had only
the requirements and the plan. They worked concrete cases through it, such as
operations meeting on one state, full queues, and errors or resets in
mid-operation, and recomputed its budgets. Each fault they could show is listed
below with its failing case, its severity, the fix now in the specification,
the test or run that covers it and its state. A second reading of the plan
raised the cases of section 3, and the release review those of section 6.

A finding is Closed when the test or run that covers it exists and passes on
the release revision. An Open finding gives the reason in its state.

2. First review
===============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 5 31 8 27 19 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - R1
     - One port fills its write buffer while two ports keep reads queued and the queued writes stay below the high watermark, so the writer hangs
     - Serious
     - Entries over the age cap issue in either mode, and a full write buffer turns the mode to write
     - ``starve`` top test, R1 cases of the scheduler unit test, Murphi pipeline model
     - Closed
   * - R2
     - Writes that depend on older reads reach the high watermark, no write is eligible and no read is a candidate
     - Serious
     - A read that a queued write depends on issues in either mode, and the mode turns when its direction has no eligible entry
     - ``rmw_one_bank`` top test, R2 case of the scheduler unit test, Murphi pipeline model
     - Closed
   * - R3
     - A read admitted to block A in the cycle that the write to A issues depends on a freed entry
     - Serious
     - The compare leaves out the entry issuing in that cycle, and the new entry's column is cleared
     - ``same_cycle`` top test, R3 case of the scheduler unit test, queue ordering proof
     - Closed
   * - R4
     - Two PRE 2 CK apart in one cycle break tPPD, a REFPB and an ACT 2 CK apart break tRRD
     - Serious
     - A tPPD counter, and the second command of a cycle is checked against the first by the same rules
     - ``refresh_reads`` top test with the channel model's pair checks, bank unit test
     - Closed
   * - R5
     - A write with no strobes set issues no command and never gets its B, blocking every later B
     - Serious
     - B is sent when every beat is in and every command it makes, possibly none, is queued
     - ``strobes`` top test, port unit test
     - Closed
   * - R6
     - A change or firmware command in idle power-down or self-refresh issues PREA with CKE low
     - Serious
     - Sequence and firmware commands wake the channel first, and idle entry is blocked meanwhile
     - ``fw_mr``, ``power_mr`` and ``power_change`` top tests, fsc unit case ``speed-up from self-refresh``. ``power_mr`` issues firmware commands and ``power_change`` requests changes, each in idle power-down and in idle self-refresh
     - Closed
   * - R7
     - After an edit of the current point's shadow table, an abort reloads the edited timings
     - Serious
     - Loading comes after every handshake has succeeded, so an abort never reloads
     - ``dvfs_abort`` and ``dvfs_edit_abort`` top tests
     - Closed
   * - R8
     - The follower times out on its own during a long PMIC ramp and resumes under a clock change
     - Serious
     - A parked follower waits only for go, abort or fatal, and every change carries a tag
     - ``dvfs_abort``, ``dvfs_peer`` and ``dvfs_fatal`` top tests, fsc unit test
     - Closed
   * - R9
     - Refresh debt passes its limit around a change
     - Serious
     - Refresh at its limit outranks sequence commands, and REFAB brings the debt to the limit less eight
     - ``dvfs_refresh_limit`` (each change requested at the urgent level of interface specification section 6.1, at x1 and x4, with the catch-up REFAB counted), ``dvfs_corner``
     - Closed
   * - R10
     - The rank stage did a 32-way rank and select in one 2.5 ns cycle
     - Serious
     - Separate rank and select stages
     - ``make synth`` on the release revision, figures in the README
     - Closed
   * - R11
     - The slot-arbiter loop could not close in one cycle
     - Serious
     - One four-CK and one two-CK command a cycle, with allowed flags computed a cycle ahead
     - ``make synth`` on the release revision, figures in the README
     - Closed
   * - R12
     - The overhead figure rested on a drain exclusion that the testbench could not observe
     - Serious
     - Overhead measured at the ports from the later of the request and the last drained data beat
     - ``dvfs_overhead`` top test (see code review C19)
     - Closed
   * - R13
     - Six 64 x 128 arrays as flops would be about 100,000 cells
     - Serious
     - Two 64 x 64 register-file macros per array through ``lx_ram_1r1w``
     - ``make synth`` on the release revision, figures in the README, and the RAM model in every simulation
     - Closed
   * - R14
     - The BL16 random-stream limit was stated as 80 %
     - Minor
     - Corrected to 50 %
     - None needed
     - Closed

3. Second reading
=================

The cases below were raised on the plan by reading it. Each was settled in the
specification as stated.

.. list-table:: Second reading cases
   :header-rows: 1
   :widths: 5 31 8 27 19 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - S1
     - A follower's done arrives after the peer timeout once both instances run the new point, and the undo returns the clock under live traffic
     - Serious
     - Go is the commit point. A late done sets DONE_LATE and the change completes
     - fsc unit test (late done)
     - Closed
   * - S2
     - An acknowledge that crosses the handshake timeout leaves the voltage or clock changed but recorded as unchanged
     - Serious
     - After withdrawing, the synchronized acknowledge is watched for a second timeout. If it rises, the handshake is undone as a completed one
     - fsc unit cases ``late clock ack`` and ``late PMIC ack``
     - Closed
   * - S3
     - Self-refresh is entered again with no refresh since the last exit
     - Serious
     - One REFAB or a full REFPB round between every SRX and the next SRE, checked by the channel model
     - Channel model rule, refresh unit test
     - Closed
   * - S4
     - After a reset the boot point need not match the clock and voltage that still run
     - Serious
     - The system restores the boot voltage and clock before reset ends. Firmware boots with that point
     - Clock and PMIC models return to boot values at reset in the ``reset`` top test
     - Closed
   * - S5
     - After an abort that followed pre-staging, firmware MR writes go to the inactive set point
     - Serious
     - The abort writes the descriptor register with both selects on the active set
     - fsc unit test, whose aborts after pre-staging (``clock nack`` and ``abort in pre-stage list``, for example) expect the descriptor write with both selects on the active set
     - Closed

4. Code review
==============

A reading of the RTL, the testbenches and the layout reports raised the cases
below. Each was reproduced by a test or a run before it was fixed, unless its
row says otherwise.

.. list-table:: Code review findings
   :header-rows: 1
   :widths: 5 31 8 27 19 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - C1
     - A leader abort that reaches the follower in precharge, pre-stage, SRE or PDE is ignored until the pending command is answered, and an SRE held back for an undrained channel is never answered
     - Serious
     - The follower takes an abort in every step before the park, once the command in progress is answered, and withdraws a pending SRE
     - fsc unit test (abort in each follower step, queue full), ``dvfs_park_abort`` top test
     - Closed
   * - C2
     - An abort that reaches the follower before pre-staging still rewrites the set-point descriptor while its queue keeps opening banks
     - Serious
     - The descriptor is written back only when pre-staging had begun. An earlier abort resumes admission with no mode-register write
     - Assertion ``a_desc_after_prestage`` in the sequencer checker, fsc unit test, ``dvfs_park_abort`` top test
     - Closed
   * - C3
     - A port whose urgency changes every cycle stalls a bank whose candidates alternate with it
     - Serious
     - The select stage keeps a bank's candidate while its bank is closed or open on its row, until its column command, and entries over the age cap are ranked by age alone
     - ``urgency_toggle`` top test (worst read 842 cycles against 3,296), scheduler unit cases, assertion ``a_bank_progress`` in the scheduler wait checker
     - Closed
   * - C4
     - The rows R6 and R10 and the second-reading rows of this document did not render
     - Minor
     - Tables rewritten
     - docutils with warnings as errors
     - Closed
   * - C5
     - Unit testbenches closed with a pass line only, so a testbench that checked nothing passed
     - Minor
     - Every unit testbench closes with its counts of checks passed and failed, and ``make unit-<unit>`` fails on none passed
     - ``make unit``
     - Closed
   * - C6
     - ``dvfs_corner`` (seed 34) hangs in its last change at four times the refresh rate in per-bank mode. Both instances stay in the precharge step with admission stopped until the testbench watchdog ends the test
     - Serious
     - During a change the debt sits at the urgent level and an urgent REFPB follows every tREFI/32, which is shorter than tRFCpb, so PREA, REFAB, MRW and SRE never find a free slot. Refresh is now all-bank while the sequencer blocks
     - ``dvfs_corner`` top test, assertion ``a_step_bound`` in the sequencer checker
     - Closed
   * - C7
     - With ``PD_IDLE`` set, idle pull-in refresh kept power-down and self-refresh off until the debt reached the pull-in limit, so no PDE followed 2,000 idle cycles with ``PD_IDLE`` 40
     - Serious
     - Pull-in stops once an idle entry is due. Only due refresh and the refresh that self-refresh entry needs are raised, as in power-down
     - Refresh unit test (entry-due checks), ``power_bursty``, ``power_wake``, ``power_mr`` and ``power_change`` top tests
     - Closed
   * - C8
     - The power-down and self-refresh requests ran from the ports' request and busy flags through the bank unit's issue logic into the sequencer's command register with no flop, missing setup by 238.7 ps at the slow corner
     - Serious
     - The entry requests are registered. An entry that races new work or a refresh is woken at once
     - Assertion ``a_race_wake`` and cover point ``c_entry_raced`` in the refresh checker, refresh unit test, ``make synth``
     - Closed
   * - C9
     - The specification did not give the debt at which refresh turns urgent, so a change requested at the postpone limit could not be set up at the pins
     - Moderate
     - Interface specification section 6.1 gives the pull-in, spare, due and urgent levels and the urgency margin
     - Refresh unit test (urgency-level checks), ``dvfs_refresh_limit`` and ``power_refresh_limits`` top tests
     - Closed
   * - C10
     - ``rst_n`` reached every flop unregistered, while the layout constraints time it as an input, so the full-size block could not meet it
     - Serious
     - ``rst_n`` is registered at the top and again at each unit's top, still synchronous. The top flop holds the ready, valid, handshake, command and DRAM reset outputs low from the first edge in reset. Checkers arm after two low samples of their unit's reset, and the AXI stability rules excuse a valid dropped by the master's own reset
     - ``reset``, ``dvfs_reset_steps`` and ``dvfs_corner`` top tests, the testbench's reset-output monitor, ``make gl-reset``, ``make synth``
     - Closed
   * - C11
     - A delay-code request withdrawn by the controller's reset was counted as a protocol violation by the channel model
     - Minor
     - The model accepts a request withdrawn while ``rst_n`` is low or at the first sample after it, and still flags any other withdrawal
     - Channel model unit test, ``dvfs_reset_steps`` top test
     - Closed
   * - C12
     - With C3's kept candidate, ``refresh_reads`` (seeds 17 and 143) left a read open while 64 newer reads of its port were accepted. An aged write kept as a bank's candidate in read mode never found a turnaround gap in the read stream of the other banks, so it blocked its bank
     - Serious
     - The oldest ready entry over the age cap turns the mode to its direction and holds it until it issues, a full write buffer still first. While it holds, only entries of its direction are eligible, and a kept candidate of the other direction is released
     - Scheduler unit cases (a lone write and a lone read beside a stream with no turnaround gap), assertion ``a_bank_oldest``, ``refresh_reads`` top test and its regression seeds
     - Closed
   * - C13
     - The bank unit was larger than its function needs. Each of the 32 per-bank timing counters decoded its own gap sources, phase thresholds and held count, although at most one bank of a group loads in a cycle, and all 52 counters were 14 bits wide, although 19 of the 28 gaps are one 12-bit timing field
     - Minor
     - The counters of a group (PRE and REFPB to ACT, tRCD, tRAS and column to PRE of each bank, the four tFAW slots) share one source select, one set of phase thresholds and one held count. Counters of one field are 12 bits, tSR and tCKE 13 bits for their restart, and sums keep 14 bits. ``lx_bank`` synthesizes to 23,535 cells instead of 27,361 together with C14
     - Bank unit test, whose log matches the earlier revision's in every CK figure. The ``util_rd``, ``util_mix``, ``util_seq``, ``refresh_reads``, ``random``, ``dvfs_stress``, ``power_bursty`` and ``fw_mr`` top tests, whose logs match the earlier revision's line for line, and the command traces of ``util_rd`` and ``util_mix``, which match CK for CK
     - Closed
   * - C14
     - The slot arbiter registered the proposals of all eight banks for the issue stage, which reads only the winner's, and compared the candidate index of every bank
     - Minor
     - The arbiter registers the winning proposal only, reset to zero, and the issue stage checks one candidate index
     - As C13
     - Closed
   * - C15
     - The slot arbiter puts column commands before ACTs and breaks ties with a round-robin pointer that column winners also move. A stream of column commands to one bank and of misses to the banks after it in turn can keep another bank's ACT losing without bound. The scheduler pipeline model failed its bank bound on the two-bank form of this case (model document, section 7.6). The case was found by reading the arbiter, and the bank unit case ``pass_turn`` later built it. There, with the turn removed, a bank's ACT lost the slot 64 times and waited 259 cycles. The first form of the turn was also granted to a bank whose ACT won in the same cycle, and the turn then stayed with that bank's column command, so the case saw ten ACTs lose five to eight times with no other bank waiting
     - Serious
     - A bank whose four-CK command has lost the slot four times while it could issue takes a pass turn, one bank at a time, and issues ahead of the other banks. No turn goes to a bank whose command wins in the cycle it is found, and the specification states the one-cycle hand-over. The pipeline model has the same turn, with a limit of two
     - ``make model`` (bank bound of 16 cycles), bank unit case ``pass_turn`` (no loss past the bound in 24 rounds, 2,354 with the turn removed), bank unit test (random reads at 3200 MT/s, 89.5 % against 90.8 % with the first form of the turn and 91.0 % before any), assertion ``a_bank_progress``. With the turn, ``util_rd`` gives 79.0 %, ``util_mix`` 72.8 % and ``util_seq`` 99.0 %, and these three, ``random`` and ``starve`` print the same lines as with the first form
     - Closed
   * - C16
     - The specification let a full write buffer hold the mode against the oldest read over the age cap, so masters that keep a write buffer full could hold that read back. The RTL already made only the aged entry's direction eligible, but no test or check bounded the read's wait
     - Moderate
     - The specification states that the writes of a full buffer become candidates only once no older read over the age cap can issue, and gives the bound. The full buffer still turns the mode first, so its writes go as soon as that read has issued
     - Assertion ``a_aged_read_beside_full_buffer`` in the scheduler wait checker, scheduler unit cases (an aged read beside a write buffer kept full, three cases)
     - Closed
   * - C17
     - The first layout of one AXI port stopped in clock tree synthesis when hold repair reached the flow's buffer limit at 3,657 buffers. The port's write data enters the register-file macros straight from the unit's inputs, and the constraints launched every input at a fixed 100 ps on an ideal clock, while the placed tree reached the macros after 181 ps at the fast corner and later still at the slow corner. Every such input was 135 ps short of the macro's 50 ps hold time at the fast corner and 201 ps at the slow one
     - Moderate
     - Input delays are taken from the clock at one of the block's own register clock pins, so the launch carries the tree's insertion delay at each corner, as a flop on the same tree would. The minimum delay of 20 ps lies below the fastest flop's clock-to-output time at the fast corner. The same change tightens setup on every input path by the insertion delay
     - ``make pnr``, second layout of the port. Hold was repaired with 720 buffers before routing, against 3,657 without reaching zero in the first layout. After detailed routing that layout still missed hold by 18.3 ps at the fast corner. A third layout, whose hold repair aims at a margin of 20 ps (``syn/config.mk``), inserted 1,280 buffers and meets hold after detailed routing with +4.6 ps at the fast corner and +392.7 ps of setup slack
     - Closed
   * - C18
     - A standalone instance raises its first PMIC or clock request in the cycle it issues PDE. The specification gives no gap between PDE and a clock change, so a clock controller that answers within a cycle could change the clock as CKE falls. Found by ``dvfs_standalone_abort``
     - Moderate
     - The T_CKELCK wait of interface specification section 9.2, in the sequencer (row F1). The channel model checks tCKELCK and tCKCKEH at every clock change
     - As F1
     - Closed

   * - C19
     - ``dvfs_overhead`` (seed 35) gave 65.0 and 65.5 cycles for the idle slow-down from point 0 to point 1, against 64. After go the sequencer waited for all eight delay codes, which take two cycles each at the PHY port, and the counter clear that followed the load held every command in the bank unit for four more cycles, so PDX reached the pins 26 cycles after go
     - Serious
     - The counters are cleared one cycle after the load request, once the new set is active, so the hold-off runs during the code writes. The CA codes of both lanes are written first, and PDX follows them while the six data-lane codes are written. Admission resumes only once all eight are in. The interface specification, sections 4.6 and 9.2, states the order. PDX now reaches the pins nine cycles after go
     - ``dvfs_overhead`` top test, 48.0 and 48.5 cycles for that case and at most 48.5 over seeds 1 to 12. Assertions ``a_cmd_after_ca`` and ``a_resume_after_codes`` in the sequencer checker, and the fsc unit test's model, which flags a command before the CA codes or a resume before the last code. Both fired in the fsc unit test with either wait removed from the sequencer. The register unit test checks the load order and the CA pulse
     - Closed
   * - C20
     - The idle figures of ``dvfs_overhead`` count the PREA's wait for tRFCpb of a pull-in REFPB that was issued before the request, because the channel trace starts at the request and the first traced command gets no gap. On seed 35, 31 and 33 cycles pass from the request to the PREA, against about nine without that REFPB. Depending on where the request falls in the pull-in stream, the wait reaches 56 cycles at point 0. Found with ``+TRACE`` while the steps of a change were timed (testbench document, section 4.2)
     - Moderate
     - The channel trace of the measurement starts 64 cycles before the request, more than tRFCpb at any point, so the gap from a REFPB before the window is taken out by the rule already stated for tRFCpb (testbench document, section 4.2)
     - ``dvfs_overhead``, idle figures 9.0 to 16.8 cycles on seed 35 and at most 17.5 for every case over seeds 1 to 6
     - Closed
   * - C21
     - A pull-in REFPB whose request was raised before a change starts was still issued after the change's PREA, against the rule of interface specification section 9.2 that only urgent refresh and the catch-up are issued from the start of a change. It held the catch-up REFAB back by tRFCpb. Found in the trace of ``dvfs_overhead``
     - Minor
     - In the first cycle in which the sequencer blocks, the refresh unit withdraws a request that is neither urgent nor a catch-up REFAB, and the bank unit issues a refresh only while its request still stands, as it already did for sequence and power-state commands. A refusal in the bank unit alone would have left the request standing, and the catch-up, which ends only with no request standing, would never have raised its REFAB. Interface specification section 6 states what happens to such a refresh
     - Refresh unit test (a pull-in REFPB raised zero to three cycles before a change, in the cycle the change starts and before a firmware command), bank unit test (a REFPB withdrawn after each lead up to its ack, one of them in the cycle its slot would be taken), assertions ``a_withdrawn_when_blocked`` and ``a_blocked_issue`` in the refresh checker and ``a_refpb_acked`` in the bank checker. Both refresh assertions fired in the refresh unit test on a copy of the refresh unit without the withdrawal, and in ``dvfs_overhead`` (three non-urgent REFPB on each instance on seed 35), and the bank unit test failed on a copy of the bank unit without the liveness term. ``dvfs_basic``, ``dvfs_overhead``, ``dvfs_refresh_limit``, ``dvfs_corner``, ``dvfs_stress``, ``refresh_reads``, ``power_refresh_limits`` and ``dvfs_reset_one`` pass. The change-refresh monitor of the testbench (testbench document, section 4.11), written from the specification alone, failed 15 change tests before this fix and that of C23, with pull-in and spare REFPB both in the drain and after the PREA. With both fixes it reports none. It allows a refresh that the bank machines took before the change started and that reaches the PHY port in the change's first two cycles, which interface specification section 6 now states
     - Closed
   * - C22
     - In the flat synthesis of the block, Yosys merged the reset flops of the nine unit instances, which all sample ``top_rst_n``, into one flop of the sequencer. That flop drove the reset of every unit, against the reset tree of C10
     - Moderate
     - Each unit's reset register carries the ``keep`` attribute on its ``always_ff``, which opt_merge honours. A ``keep`` on the ``rst_n`` variable keeps only the net and does not stop the merge
     - ``make synth``, whose netlist holds one ``rst_n`` flop in each of ``u_port0``, ``u_port1``, ``u_port2``, ``u_sched``, ``u_bank``, ``u_phyif``, ``u_refresh``, ``u_optab`` and ``u_fsc``, each fed by ``top_rst_n``. It has 187,835 cells, +446.2 ps of setup slack and -55.0 ps of hold slack, against 187,929 cells, +445.7 ps and -55.0 ps with the merged flop
     - Closed
   * - C23
     - The refresh unit and the refresh checker started from no refresh seen since self-refresh exit, so the first SRE after every reset waited for a REFAB, although reset leaves no SRX behind it. In the first change after reset this REFAB held the pre-stage back by tRFCab (448 CK at point 0). Found on ``dvfs_basic`` (seed 31), where each instance issued it after the change's PREA at a debt of 3 and 4
     - Minor
     - Both start with the rule met after reset. The reset of one instance of a pair also resets that instance's DRAM, so the same holds there. Interface specification section 4.2 states that the first SRE after reset needs no refresh
     - Refresh unit test, whose model also starts with the rule met. On a copy with the old reset value in the refresh unit and its checker, the test failed with 21 refreshes raised below the due level while an idle entry was due, and mutant M05 is still killed. In ``dvfs_basic`` (seed 31) both instances now go from the first change's PREA to its first MRW with no REFAB. The ``dvfs_overhead`` figures are unchanged. The bank and fsc unit tests and the ``dvfs_basic``, ``dvfs_abort``, ``dvfs_overhead``, ``dvfs_reset_steps``, ``dvfs_reset_one``, ``dvfs_stress``, ``power_bursty``, ``power_wake``, ``power_reset``, ``power_refresh_limits`` and ``reset`` top tests pass
     - Closed
   * - C24
     - Scheduler bounds rested on an assumed slack. The bounds of interface specification section 5 were the age cap plus 1,024 cycles and 2,048 cycles, which no one had derived, and the scheduler checker counted firmware MR commands, which firmware can repeat without limit, as waiting. Derived from the rules, the bounds are 14,000 to 38,000 cycles at x1 at points 0 to 2, and the rules give none at x4 (except at point 0 in all-bank mode), at x2 at points 2 and 3 and at x1 at point 3 in per-bank mode, because a refresh of the bank in use clears its pass-turn losses and can return before the worst slot waits of an ACT and a column command have passed
     - Moderate
     - Interface specification section 5.1 derives the bounds from the age cap, the queue depth, the pass turn, the timing rules, refresh and the end of a change, leaves out the cycles of urgent ports and firmware commands with a break term for each interval, and states where no bound follows. The wait assertions moved from the scheduler checker to ``lx_sched_wait_chk``, bound to the block, which computes the bounds from the active timing set and the registers and reports the longest waits of every test
     - Assertions ``a_bank_progress``, ``a_bank_oldest`` and ``a_aged_read_beside_full_buffer`` of the scheduler wait checker in every top-level test. ``starve`` gives the longest wait of an oldest entry over the age cap, 607 cycles against 31,021, and 685 on regression seed 131. On copies of the checker with B_R set to 10 cycles, with B_O set to 300 cycles and with B_O left out of the first row, ``starve`` failed ``a_aged_read_beside_full_buffer`` and ``a_bank_oldest`` and ``random`` failed ``a_bank_progress`` (testbench document, section 4.12)
     - Closed where a bound follows. Open at the settings where the rules give none (interface specification, section 5.1)

5. Review of the clock waits and the reset of one instance
==========================================================

The specification of the clock waits, the bounded done wait, the follower
start rule and the reset of one instance was reviewed in the same way before it
was built. Each fault below was fixed in the text of interface specification
section 9. The sequencer unit cases are named as they are announced in the log
of the sequencer testbench.

.. list-table:: Clock wait and one-instance reset findings
   :header-rows: 1
   :widths: 5 31 8 27 19 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - F1
     - A PDE in slot 3 and a T_CKELCK counted in whole cycles from the PDE's cycle let the clock change 3 CK early, and the PHY's command delay on CKE was not counted
     - Serious
     - A PDE in slot p of cycle c allows a clock request from cycle c + ceil((p + T_CKELCK) / 4). A leader takes the follower's PDE as issued in slot 3 of the cycle before it first sees park, and firmware adds the PHY's command delay to T_CKELCK (section 9.2). The sequencer does not see the slot of its own PDE and takes slot 3
     - Unit cases ``fast clock speed-up 3 to 1``, ``fast clock slow-down 1 to 3``, ``standalone fast clock slow-down 0 to 3`` and ``standalone fast clock speed-up 3 to 1``, the bound checked in every unit change, assertion ``a_clk_after_ckelck``, ``dvfs_fast_clock``
     - Closed
   * - F2
     - A follower after go still aborted when ``peer_req`` fell, for example when the leader completed with DONE_LATE while the follower was still loading codes. Its DRAM would leave self-refresh at the old point on the new clock
     - Serious
     - After go the follower ignores abort, a tag change and a fall of ``peer_req`` until it has resumed (section 9.2)
     - Unit cases ``late done`` and ``new change while the follower finishes the last``, assertion ``a_follower_commits``, ``dvfs_reset_one``
     - Closed
   * - F3
     - When done falls and which tag the follower echoes were undefined, so a stale done of change A could be matched at the go of change B
     - Serious
     - The follower drives the tag of its current or last change. Park and done fall when it starts a change, and done is high only while ``peer_req`` is high with the tag of its change (section 9.5)
     - Unit case ``new change while the follower finishes the last``, assertions ``a_follower_tag``, ``a_follower_start_quiet`` and ``a_follower_done_tag``
     - Closed
   * - F4
     - The reset value and the toggle of the tag were unstated, and the start rule looked only at the cycle before, so a follower still finishing change A missed change B
     - Serious
     - Both roles reset the tag to 0 and the leader toggles it when it raises ``peer_req``. A follower starts on a low sample of ``peer_req`` seen since its last start or reset, which it remembers while busy (section 9.2)
     - Unit case ``new change while the follower finishes the last``, assertions ``a_follower_start`` and ``a_leader_tag_toggle``
     - Closed
   * - F5
     - A leader reset during its handshakes had no safe order for the system, because the follower cannot tell which handshakes had completed
     - Serious
     - From the leader's first PMIC or clock request until go or abort, only a reset of both instances is allowed (section 9.6)
     - Unit case ``leader reset with the follower parked`` for the allowed reset, ``dvfs_reset_one``
     - Closed
   * - F6
     - A follower that was not initialized could start a change
     - Moderate
     - A follower starts a change only while initialized and not fatal, and only low samples of ``peer_req`` taken while initialized count (section 9.2)
     - Unit case ``follower initialized while peer_req is high``, assertion ``a_follower_start``
     - Closed
   * - F7
     - Several waits and outcomes could not be tested exactly: the sample point of the clock acknowledge, whether the undo acknowledge holds the abort, the start of the done count, a done in the expiry cycle, the start of the park wait and the status after DONE_LATE
     - Moderate
     - T_CKCKEH counts from the first cycle in which ``clkc_ack_i`` is sampled high and holds PDX, go, abort and a further clock request after every acknowledge, of an undo too. The park wait counts from the PDE and the done wait from the cycle in which go is raised. A done in the expiry cycle is in time, and a change completed without done is done with cause 0, sets CHG_DONE and DONE_LATE and is counted in CNT_CHANGE (section 9.2)
     - Unit cases ``done in the expiry cycle``, ``done one cycle after the expiry``, ``no done until the leader has finished``, ``follower reset before its park``, ``fast clock abort after the clock change 1 to 3``, ``late clock ack on the slow-down 1 to 2`` and ``standalone abort after the clock change 1 to 3``, assertions ``a_clk_after_ckckeh``, ``a_peer_after_ckckeh``, ``a_pdx_after_ckckeh``, ``a_done_wait_bound`` and ``a_done_late``, ``dvfs_fast_clock``
     - Closed
   * - F8
     - The old point's fields were not captured, the tables of the two instances could differ, the boot clock rule of section 1.2 conflicted with a reset of one instance, and a follower reset in step 6 could be initialized while the clock was still changing
     - Moderate
     - The old point's T_CKELCK and T_CKCKEH are captured at the start of a change like its tCK. The tables of both instances must match. After a reset of one instance the running clock stands for the boot clock, and a reset follower is initialized only once the leader shows CHANGE_BUSY low (sections 9.2 and 9.6)
     - Unit cases ``leader reset with the follower parked``, ``follower reset before its park`` and ``follower reset after go``, each followed by a change of the pair, the abort-after-clock-change cases, ``dvfs_reset_one``
     - Closed

6. Release review
=================

The release revision was read against the project's rules for the RTL and for
the sign-off runs. The findings are listed below.

.. list-table:: Release review findings
   :header-rows: 1
   :widths: 5 31 8 27 19 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - RL1
     - The sequencer's change module held about 760 lines of logic, past the split point of about 600
     - Minor
     - The leader and follower port, the clock waits and the change result moved into modules of their own (``lx_fsc_peer``, ``lx_fsc_clock`` and ``lx_fsc_result``)
     - A miter of ``lx_fsc`` before and after the split, both with every register starting at zero, checked by Yosys ``sat`` for six cycles with no difference. An unbounded proof of the same miter with abc pdr did not finish in 45 minutes, and eqy did not finish its partitions in 20 minutes. The fsc unit test (2,058 passed, 0 failed, as before) and ``formal-fsc`` PASS. The four sequencer mutants moved to their new lines
     - Closed
   * - RL2
     - Sign-off figures named different revisions, and two units had been laid out before RTL changes
     - Minor
     - Every unit layout, ``make synth``, ``make gl-sim`` and ``make gl-reset`` run on one release revision
     - ``make pnr``, ``make synth``, ``make gl-sim`` and ``make gl-reset`` (figures in the README)
     - Closed. ``make synth``, ``make gl-reset``, ``make gl-sim`` and a plain ``make pnr`` of all seven units ran on revision 986b863, which holds RL3 to RL7
   * - RL3
     - The change module's step struct carried the clock acknowledge into the clock waits, whose ready flag goes back into the change module. Verilator saw a loop through the two structs (UNOPTFLAT), and the coverage build of the fsc unit test issued a second PREA and repeated MRWs in four follower aborts, while the plain build passed
     - Moderate
     - The acknowledge leaves the change module on a port of its own. The logic is unchanged
     - fsc unit test on the coverage build (2,013 passed, 0 failed, 5 failures before) and on the plain build, ``formal-fsc`` PASS, and the CI check of ``make coverage``
     - Closed
   * - RL4
     - A change requested while the channel idles in self-refresh with the debt at its pull-in limit, or right after another change, waited up to eight refresh intervals for the debt to rise before the catch-up REFAB that the SRX-to-SRE rule needs (1,463 cycles of overhead from self-refresh at 3200 MT/s, against 64). The refresh before an idle self-refresh entry after an SRX waited the same way
     - Serious
     - The refresh that the rule still needs is raised whatever the debt, in the catch-up and once an idle self-refresh entry is due, and a refresh pulled in past the limit earns no credit (interface specification, sections 4.3, 6.1 and 9.2)
     - Four cases of ``dvfs_overhead`` at the pull-in limit (16.0 to 24.8 cycles, 200.5 to 1,463.8 before), the rule refresh cases of the refresh unit test and ``a_rule_refresh`` in the refresh checker, all failing on the revision before the fix
     - Closed
   * - RL5
     - Initialization issued PDX while the active set still held its reset value, so tXP from the PDX was timed as zero. With T_XP 400 CK in the boot table and INIT_T5 0 the first MRW came 120 CK after the PDX
     - Serious
     - The boot set and delay codes are loaded before the PDX, so every gap from it on is timed by the boot set (interface specification, section 9.1)
     - ``init_txp`` top-level test and the channel model's check of the boot table as written, the initialization order checks of the sequencer unit test and ``a_init_cmd_after_load``, all failing on the revision before the fix
     - Closed
   * - RL6
     - The DVFS request and point inputs had a bare false path. The point is taken a cycle after the synchronized request, so a point bit that placement made later than the request by more than a period could start a change to a wrong point
     - Moderate
     - A half-period maximum delay from the port without clock latency on both inputs, and no hold check. The PMIC and clock-controller answers stay false paths
     - ``make synth`` and the sequencer's layout report the slack of these inputs per corner, and ``syn/pnr_check.py`` fails a unit whose report is missing or negative
     - Closed
   * - RL7
     - The layout of the bank machines missed setup by 4.1 ps at the slow corner, from the sequencer's command inputs through the check that the request still stands, the state checks and the clash decision to ``cmd_ack``. A path from a unit's input to its output has the period less both port budgets, the setup uncertainty and the clock insertion delay
     - Moderate
     - The issue stage forms its state checks and both outcomes of each clash without this cycle's requests and candidates, and the request checks choose last. Each bank's candidate is compared with the chosen entry before the winner's comparison is taken. The behaviour is unchanged
     - A Yosys equivalence proof of ``lx_bank_flat`` before and after (a copy with the candidate's valid bit left out is not proven), the bank unit test and ``make top`` as before, and ``make pnr`` of the bank machines (figures in the README)
     - Closed
