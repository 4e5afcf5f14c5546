=========================================
Largs-DMC ordering and scheduler models
=========================================

Two Murphi models fix the ordering and scheduling rules of the block before the
scheduler RTL is final. ``model/lx_order.m`` models the ordering protocol as
messages between the ports, the scheduler queue, the DRAM and the reorder
buffers. ``model/lx_sched_pipe.m`` models the scheduler pipeline cycle by
cycle, with its tables, its three stages and the bank stage. Both are checked
exhaustively by rumur at the smallest sizes at which requests collide. The rules they check are those of the Largs-DMC interface specification
(sections 3.5 and 5), with the decisions and changes listed in sections 6 and 7
below.

1. Running the models
=====================

``make model`` translates each model to C with rumur, compiles it with
``gcc -O2 -mcx16`` and runs it. Build products and one log per model are
written to ``build/model``. The target fails on any failed property, assertion,
error statement or deadlock, and prints the log, which holds the
counterexample trace. It needs the Debian package ``rumur`` and fails with a
message naming it when the tool is missing. It runs outside CI.

2. Ordering protocol model
==========================

2.1 Agents and messages
-----------------------

Each port has an AXI master, a reorder buffer, a write buffer and the B
order. The queue admits one chunk per step, and a column command may issue in
the same step as an admission. Commands reach the DRAM in issue order, and read
data is delivered to the reorder slot that the command names. Every receiver
checks the state of the slot a message names, and a message in any other state
is an error. The messages are listed below.

.. table:: Messages of the ordering model

   =====================  ====================  =====================================
   Message                From, to              Expected receiver state
   =====================  ====================  =====================================
   AR                     master, port          A free reorder slot
   AW with data           master, port          A free write-buffer slot, a B place
   Read chunk             port, queue           Reorder slot requesting
   Write chunk            port, queue           Write slot pending, oldest of the port
   Write command          queue, DRAM           Write slot queued (read and freed)
   Read command           queue, DRAM           Reorder slot waiting
   Read data              DRAM, port            Reorder slot waiting
   R                      port, master          Slot done, no older slot of its ID
   B                      port, master          Oldest B place, its chunk queued
   =====================  ====================  =====================================

2.2 Rules modelled
------------------

* An entry depends on every older valid entry whose block matches, where
  either is a write. An entry with a live dependency never issues, and a
  dependency clears when the older entry issues its column command.
* The admission compare is made against the queue as it was at the start of
  the step. The entry issuing in the same step is left out, and the column of
  the new entry is cleared.
* The scheduler may issue any entry without a live dependency, so the model
  covers every ranking and mode choice.
* A write's slot is read and freed at its column command. A write whose
  strobes are all clear takes a slot at AW, frees it at once, issues nothing
  and keeps its place in B order.
* Writes of one port enter the queue in AW order. B is sent in AW order once
  the chunk is queued.
* R returns a slot whose data is in when no older slot of the same ID is
  outstanding.

2.3 Sizes
---------

The model is run at the sizes below.

.. table:: Ordering model sizes

   ==================================  =======
   Parameter                           Value
   ==================================  =======
   Ports                               2
   IDs per port                        1
   Blocks (one bank)                   2
   Data values                         2
   Queue entries                       3
   Reorder slots per port              2
   Write-buffer slots per port         1
   B places per port                   2
   Commands in flight to the DRAM      1
   Open transactions, both ports       4
   ==================================  =======

A write counts as two open transactions while it is queued and its B has not
been sent, so three to four transactions are live at once. The queue can be
full with a fourth request waiting.

2.4 Left out
------------

A burst is one chunk, so splitting, 32-byte halves, masked writes and bursts
that return before all their chunks are issued are not modelled. A port has one
ID in ``make model``, so reads of different IDs are not reordered there.
DECERR, missing read data, reset, the stop of admission for a change, refresh
and the mode and rank rules are left out. The model was also run once with two
IDs per port and four open transactions. It explored 1,431,470 states in 154
seconds, most of them spent on the liveness property, and found no error.
That size was not kept because it comes close to the five-minute limit on a
smaller machine.

3. Scheduler pipeline model
===========================

3.1 Cycle
---------

One rule is one controller cycle. Every stage reads the registered state and
all registers are written at the end of the cycle. The stages are these:

* Bank stage. From its registered candidate and its open row a bank proposes a
  column command, PRE or ACT. The slot arbiter issues one four-CK command
  (column commands before ACT, then the older candidate) and one PRE a cycle.
  A bank whose four-CK command has lost the slot twice while not held takes
  the pass turn, and the holder issues first until its four-CK command issues
  or is withdrawn. A bank whose four-CK command issues in the cycle it would
  take the turn takes none. A column command retires its entry, clears its
  dependency column and frees the candidate register.
* Select stage. A candidate is kept while its bank is closed or open on its
  row, until its column command, unless the oldest ready entry over the age
  cap is of the other direction. Otherwise the
  registered winner of a bank becomes its candidate if the winner is still
  valid and not in flight. The candidate is marked in flight, and a candidate
  it replaces without issuing is released. Otherwise the bank keeps its
  candidate.
* Rank stage. Per bank, the eligible entry of highest rank wins, the older on
  a tie, and is registered. Eligible entries are valid, have no live
  dependency and are in the current direction, or are of an urgent port, over
  the age cap, or waited on by a queued entry of the other direction. Entries
  in flight take part. While the oldest ready entry over the age cap is of one
  direction, only entries of that direction are eligible. The rank keys are
  urgent port, over the age cap and row hit against the registered open row,
  and row hit is not compared between entries over the age cap. A waited-on entry of the other direction takes the
  registered rank of the previous cycle of the entries waiting on it when that
  is higher.
* Mode. The mode turns to write when a write is ready and the oldest ready
  entry over the age cap is a write, a port's write buffer is full, or no
  entry over the cap is a read and queued writes reach the high watermark or
  no read is ready. It turns to read when a read is ready and no write is
  ready, or when no write buffer is full and either the oldest ready entry
  over the cap is a read or no entry over the cap is a write and queued writes
  are at or below the low watermark. Ready means valid with no live
  dependency, in flight or not.
* Admission. A chunk, if offered, takes a free entry. Its dependency row is the
  compare with every valid entry except the one issuing in this cycle, its age
  row marks every such entry older, and its column is cleared.

The tables of the model are listed below.

.. table:: Scheduler model state

   ===================  =========================  =====================================
   Table                Size                       Contents
   ===================  =========================  =====================================
   Valid and fields     per entry                  Read or write, bank, block, port
   Age matrix           entries x entries          Entry i admitted before entry j
   Dependency matrix    entries x entries          Entry j waits for entry i
   Wait counter         per entry, 0 to age cap    Saturating, cleared at admission
   In-flight mark       per entry                  Entry is its bank's candidate
   Registered rank      per entry                  Rank keys of the previous cycle
   Winner               per bank                   Rank stage output
   Candidate            per bank                   Select stage output with its fields
   Open row             per bank                   Row or closed
   Mode                 1 bit                      Read or write
   Pass count           per bank, 0 to 2           Four-CK slots lost since the last win
   Pass turn            1 bit and a bank           Bank that issues first
   ===================  =========================  =====================================

Each cycle the environment chooses one offered chunk or none, and at most one
of an urgent port or a held bank. A held bank issues nothing that cycle, which
stands for its timing counters and refresh.

3.2 Sizes
---------

The model is run at the sizes below.

.. table:: Scheduler model sizes

   ==================================  =======
   Parameter                           Value
   ==================================  =======
   Queue entries                       3
   Banks                               2
   Blocks (rows) per bank              2
   Ports                               2
   Age cap                             3 cycles
   High watermark                      2 writes
   Low watermark                       1 write
   Write-buffer slots per port         1
   Pass limit                          2 slots
   ==================================  =======

The block's pass limit is 4 lost slots. The model uses 2 to keep its state
count down. A port's write buffer counts as full when its slot holds a
queued write. A queue of four entries with two ports did not finish in 15 minutes (more than
12 million states) and was cut to three. With three entries one
read-modify-write pair and a second write to its block fill the queue, which
is the smallest form of the case of plan review finding R2.

3.3 Left out
------------

The admission arbiter and the QoS level are not modelled (every chunk can be
offered in any cycle, and every port has one QoS level). Timing counters are
replaced by holds, and every command otherwise takes one cycle. The
read-write turnaround of the channel is left out, so the model cannot show
why a candidate of the other direction is not kept (decision 7). Idle and
early row closing, refresh, the change sequencer and reset are left out. Rows
close only for a candidate that misses. Data, slots and the reorder buffer are
covered by the ordering model.

4. Properties
=============

The properties checked are listed below. An assertion is checked in the rule
that reaches it, an invariant in every state and a liveness property from
every state.

.. table:: Checked properties

   ========================================================  ============  =============
   Property                                                  Model         Form
   ========================================================  ============  =============
   A read returns the newest write admitted before it        order         assertion
   Per-ID read order                                         order         assertion
   Each waiting reorder slot owned exactly once              order         invariant
   Each queued write-buffer slot owned exactly once          order         invariant
   Each pending write-buffer slot has one B place            order         invariant
   No dependency on a freed entry                            both          invariant
   Every message meets a state that expects it               order         error
   Every accepted transaction can complete                   order         liveness
   No state whose every successor is itself                  both          deadlock
   Issue order equals admission order for overlapping        pipe          assertion
   pairs holding a write
   No double issue, and the issued fields are the entry's    pipe          assertion
   Age matrix orders the valid entries                       pipe          invariant
   In flight exactly while the bank's candidate              pipe          invariant
   A candidate names a valid entry of its bank               pipe          invariant
   The oldest entry issues within 8 cycles of passing the    pipe          invariant
   age cap, counted from the last cycle with an urgent port
   or a held bank
   A bank with a candidate issues a column command within    pipe          invariant
   16 cycles, not counting the cycles in which it is held
   The mode is never read for two cycles while a port's      pipe          invariant
   write buffer is full and one of its writes is ready
   ========================================================  ============  =============

The bound on the oldest entry covers deadlock and livelock in the scheduler
model. The oldest entry never waits on another entry and passes the age cap
three cycles after its admission, so a queue that stops draining breaks the
bound. This is stronger than a drain liveness property and replaces it there.
The bound on each bank also counts the cycles with an urgent port, so it
catches a bank that urgency stops, which the bound on the oldest entry leaves
out.

5. Results
==========

The results below were measured on an eight-core machine shared with other
jobs. The order model and the first and last pipeline runs are
``make model`` runs. The others were built from the same source by rumur
with two threads and the bank bound given. The last pipeline run also used two
threads, on a machine loaded well past its eight cores, and its model has the
rule that a bank whose command issues in the cycle it would take the pass turn
takes none.

.. table:: Model check results

   =================================  ===========  ============  ========  ================
   Model                              States       Rules fired   Time      Result
   =================================  ===========  ============  ========  ================
   lx_order                           442,171      2,120,756     57 s      No error
   lx_sched_pipe, no turn, bound 8    777,322      7,441,221     416 s     Bank bound fails
   lx_sched_pipe, turn with column    1,302,957    13,877,596    2,298 s   Bank bound fails
   hold, bound 12
   lx_sched_pipe, turn, bound 12      1,151,435    12,221,451    509 s     Bank bound fails
   lx_sched_pipe, turn, bound 16      1,226,391    13,258,355    1,195 s   No error
   =================================  ===========  ============  ========  ================

Each model was also run once on a copy with one rule removed, to show that the
properties catch a fault. The copies are not kept. The faults and the property
that failed are listed below.

.. table:: Planted faults

   =======================================================  ===========  ===========================================
   Fault                                                    Model        Failed property
   =======================================================  ===========  ===========================================
   Issuing entry kept in the admission compare (R3)         order        No dependency on a freed entry
   No dependency of a read on an older write                order        DRAM read sees the newest write
   B of a zero-strobe write waits for a queued chunk        order        Message not expected (chunk offered)
   R returns a slot ahead of older slots of its ID          order        Per-ID read order
   DRAM executes only while a write is outstanding          order        Deadlock
   Issuing entry kept in the admission compare (R3)         pipe         No dependency on a freed entry
   Select stage ignores the in-flight mark                  pipe         No double issue (with the two invariants
                                                                         on in-flight marks removed, which fail
                                                                         first otherwise)
   Mode rules of the first plan, with no hazard or          pipe         Oldest entry within the bound (deadlock)
   over-cap candidates in the other mode and turns only
   at the watermarks (R2)
   A full write buffer does not turn the mode (R1)          pipe         Mode read while a write buffer is full
   No dependency of a read on an older write                pipe         Issue order equals admission order
   Row hit compared between entries over the age cap        pipe         Oldest entry within the bound (livelock)
   No kept candidate, so any winner replaces the candidate  pipe         A bank with a candidate issues within the
                                                                         bound (toggled urgency, section 7.2)
   =======================================================  ===========  ===========================================

6. Decisions for the specification
==================================

The models needed the decisions below, which the specification must state.

1. The admission compare uses the queue state at the start of the cycle. The
   entry whose column command issues in that cycle is left out, the new
   entry's dependency column is cleared, and an entry freed in a cycle is not
   allocated in the same cycle.
2. A dependency clears at the end of the cycle in which the older entry issues
   its column command, so the waiting entry is ready the next cycle.
3. The queue order of two chunks decides the data a read returns. B is sent
   only after every command of the burst is queued, so a read accepted after a
   B returns that write's data or newer.
4. A write's write-buffer slot is owned by the write until its column command
   issues and the buffer is read. A zero-strobe write takes a slot at AW and
   frees it at once but keeps its place in B order, so the number of AWs a port
   accepts must be limited by its B order tracking, not by its slots.
5. Writes of one port enter the queue in AW order.
6. The reorder buffer returns a slot when its data is in and no older slot of
   the same ID is outstanding. Read data is written to the slot that the
   command names, in command order.
7. A candidate is kept while its bank is closed or open on its row, until its
   column command, whatever the winner (section 7.2). While the oldest ready
   entry over the age cap is of the other direction, the candidate is not
   kept, because its column command needs a turnaround gap that a stream of
   that entry's direction on the other banks may never leave, and a kept one
   would block the entry's bank for as long. Releasing every candidate of the
   other direction instead brings back the stall of section 7.2 with a write
   of the urgent port in read mode. Releasing only for the aged entry brings
   it back with an urgent read beside an aged write in one bank, so only the
   aged entry's direction is eligible while it holds the mode. An entry is
   marked in flight when it becomes its bank's candidate. The mark is cleared when
   another winner replaces the candidate without a column command, and goes
   with the entry when it retires. The select stage never loads a winner that
   is in flight or no longer valid, and then keeps the bank's candidate.
8. Entries in flight take part in ranking, so a candidate that misses the open
   row is replaced only by an entry that outranks it in the current cycle.
9. Row hit is not a rank key between entries over the age cap (section 7.1).
   Neither is the QoS level, so entries over the cap issue oldest first. The
   model has no QoS level and does not check the second rule.
10. A waited-on entry of the other direction takes the highest previous-cycle
    registered rank of the entries waiting on it when that is above its own.
    A new entry's registered rank is zero for its first cycle.
11. Ready means valid with no live dependency, whether or not in flight. A mode
    turn needs a ready entry in the new direction. A full write buffer turns
    the mode to write and holds write mode below the low watermark. A full
    write buffer whose writes all wait on reads leaves the mode as it is, and
    those reads are candidates in either mode. Otherwise the oldest ready
    entry over the age cap sets the mode until it issues.
12. A port's write buffer is full when every slot holds a write not yet
    issued. Whether a write not yet admitted counts must be stated.
13. The slot arbiter issues column commands before ACT and, within one class,
    the older candidate first. A bank whose four-CK command has lost the slot
    a set number of times while it could issue takes the pass turn, one bank
    at a time, and the holder issues first (section 7.6).
14. The bound on the oldest entry holds while no port is urgent, and a port
    held urgent can delay every other port without bound. The bound on each
    bank holds under any pattern of urgency (section 7.2).

7. Counterexamples
==================

Each case below can be run as a directed scheduler test on one bank, with no
further traffic, unless it states otherwise. Rows 0 and 1 are two blocks of different rows
in that bank.

7.1 Livelock of entries over the age cap (rule changed)
-------------------------------------------------------

:Stimulus: Write W1 to a block in row 1, then read R2 and write W3 to one
   block in row 0 (a read-modify-write pair). All three pass the age cap in
   write mode.
:Expected: W1, R2 and W3 issue in that order within the progress bound.
:Seen: With row hit compared between entries over the cap, R2 is a candidate
   because W3 waits on it, and it inherits W3's rank of the previous cycle.
   Each row change reaches the ranks a cycle after the candidate that caused
   it, so the candidate alternates between W1 and R2. The bank repeats PRE,
   ACT row 0, PRE, ACT row 1 every four cycles and issues no column command.
:Rule: Changed as in decision 9, after which the model passes.

7.2 Urgency toggled every cycle stops a bank (rule changed)
-----------------------------------------------------------

:Stimulus: Read A of port 1 to row 1, then read B of port 0 to row 0, both
   over the age cap. ``urgent_i`` of port 0 is set in every second cycle.
:Expected: A and B issue within a bound.
:Seen: The winner alternates between A and B with the urgency, and the bank
   alternates ACT row 1 and PRE. No column command issues while the toggling
   goes on.
:Rule: Changed as in decision 7. Without the kept candidate the model fails
   the bound on each bank in three reads to one bank, two of port 1 to rows
   1 and 0 and one of port 0 to row 1, with port 0 urgent in every second
   cycle. With it the model passes.

7.3 Worst case of the progress bound
------------------------------------

:Stimulus: On bank 1 the candidate of an urgent port is kept on a closed bank
   when the oldest entry, a read to another row, passes the age cap. Bank 0
   has a column command ready in the same cycles.
:Expected: The oldest entry issues within the bound.
:Seen: The kept candidate is activated and issues first. The oldest entry
   then needs the select, PRE, an ACT lost to bank 0's column command, ACT and
   its column command, and passes a bound of 5. Before the kept candidate the
   same case took 5 cycles, and with a mode rule that returned to read at the
   low watermark even with a full write buffer it took 6.
:Rule: Not changed. The bound was raised to 8. The model's bound is not the
   block's, which grows with the queue depth and the banks.

7.5 Worst case of the bound on each bank
----------------------------------------

:Stimulus: Bank 0 has a kept candidate on a closed bank while bank 1, after
   two held cycles, activates and issues two candidates of its own.
:Expected: Bank 0 issues a column command within the bound.
:Seen: Its ACT loses the four-CK slot to bank 1's commands, which go first
   as column commands or as older candidates, and a bound of 5 fails.
:Rule: Not changed. The bound was raised to 8, and later to 16 (section 7.6).

7.6 Bank bound with the aged direction hold (rule changed)
----------------------------------------------------------

:Stimulus: Bank 0 has a kept candidate on a closed bank. Bank 0 is held in
   two of every four cycles, and a new read to bank 1 is admitted, presented
   and issued in each gap.
:Expected: Bank 0 issues a column command within the bound.
:Seen: In every cycle in which bank 0 is not held, its ACT loses the four-CK
   slot to bank 1's column command, and the bound fails at 8, 12 and 16.
:Rule: Changed as in decision 13.

The trace was checked against the slot arbiter of the bank unit. A hold in
the model stands for a bank's timing counters. The counters that recur
without a command of the bank itself are tRRD and tFAW, which every bank
shares, so in the block the gaps are made by ACTs of other banks. Column
commands come at most every second cycle (tCCD), and after each one the
round-robin pointer of the slot arbiter, which column and ACT winners share,
stands just past the bank of that column command. An ACT of any bank
between that bank and bank 0 in turn order then wins the tie with bank 0's
ACT. A stream of column commands to bank 1 and of misses to banks 2 to 7 can
therefore keep bank 0's ACT losing for as long as the streams last. The case
was found by reading the arbiter, and the bank unit case ``pass_turn``
(testbench document, section 4.10) later built it in simulation. The slot
arbiter was changed as in decision 13, and the model environment was
left as it was.

Before the change, ``make model`` failed the bank bound at 8 on a second
trace, which the pass turn does not shorten. A kept write of bank 0 on a
closed bank is released when an older read of bank 1 over the age cap takes
the mode. A read of bank 0 replaces it, and that read is released in turn,
after its row has opened, when the write becomes the oldest entry over the
cap. Bank 0 opens a row three times before its column command, and the
count reaches 9. The case cannot repeat without end, because every change
of direction needs an entry over the age cap to issue.

A first form of the turn also held back the other bank's column commands of
the other direction while the holder showed a column command, so that no
turnaround gap could be pushed out. The model failed the bank bound at 10
and at 12 with it. The holder's bank was held in every cycle, and the other
bank's column command waited for as long. In the block a holder's wait is
bounded by its own timing, but the rule was dropped, because the turnaround
case is already bounded by the aged direction hold of decision 11.

With the turn as kept, the model fails a bound of 12 in a trace in which
bank 0 loses the slot twice before each of two turns, and passes a bound of
16, which is now the bank bound of the model.

7.4 Full write buffer with every write waiting on a read
--------------------------------------------------------

:Stimulus: Port 1 queues read R to block A, then write W to block A, which
   fills its write buffer.
:Expected: The mode stays read until R issues, then turns to write.
:Seen: The first form of the full-buffer property failed here, because W
   cannot issue before R and a turn to write would not help.
:Rule: Not changed. The property now requires a ready write of the full port,
   and decision 11 states the outcome.
