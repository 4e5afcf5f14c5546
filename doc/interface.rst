=====================================
Largs-DMC interface specification
=====================================

Largs-DMC (``lx_dmc``) is a single-channel LPDDR4X controller for one x16
channel with eight banks and one rank. The controller clock ``clk`` runs at a
quarter of the DRAM clock CK, so one controller cycle carries four CK, eight
data beats and 128 bits. Three AXI4 slave ports feed a 32-entry reordering
scheduler, and eight bank machines place decoded commands in four phase slots a
cycle on a command-level PHY interface. Four operating points are stored, and
a frequency change sequencer moves the channel between them with a handshake to
the PMIC and the clock controller. Two instances on one chip are joined by a
peer port.

This document states what is seen at the ports and registers. Any behaviour not
stated here is free, and a testbench must accept every outcome it allows.

1. Clocking and reset
=====================

1.1 Clock
---------

The block has one clock domain, ``clk``. The clock controller changes the
frequency of ``clk`` only while the channel is parked in self-refresh
power-down during a frequency change (section 9). The operating points run
``clk`` at the frequencies below.

.. table:: Operating point clocks used by the tests

   =====  ==========  ============  ========
   Point  Data rate   ``clk``       tCK
   =====  ==========  ============  ========
   0      3200 MT/s   400 MHz       625 ps
   1      1600 MT/s   200 MHz       1250 ps
   2      800 MT/s    100 MHz       2500 ps
   3      400 MT/s    50 MHz        5000 ps
   =====  ==========  ============  ========

The assignment of points to frequencies is the firmware's choice. The
controller only compares the tCK fields of two tables to tell a speed-up from
a slow-down.

1.2 Reset
---------

``rst_n`` is synchronous and active low, and must be held low for at least two
cycles. It is registered at the top of the block and again in each unit, so
the block reaches its reset state over three edges and leaves it two edges
after ``rst_n`` is sampled high. Below, edge 0 is the first rising edge of
``clk`` that samples ``rst_n`` high, and cycle n is the cycle that ends at
edge n. Cycle 0 is thus the first cycle in which ``rst_n`` is high.

From the cycle after the first edge that samples ``rst_n`` low up to and
including cycle 2, every ready and valid output is low (``sN_awready``,
``sN_wready``, ``sN_arready``, ``sN_bvalid``, ``sN_rvalid``, ``pready``), every
handshake output is low (``dvfs_ack_o``, ``pmic_req_o``, ``clkc_req_o`` and
every peer output), ``phy_dram_reset_n`` is low, every PHY command slot carries
NOP and ``phy_wrdata_en`` and ``phy_dly_req`` are low. No AXI or APB transfer
completes in that time, so the inputs are ignored. The interrupt outputs
follow two cycles later and are low up to and including cycle 2. The remaining
outputs carry no meaning in reset.

A reset in mid-operation, including mid-change, returns every unit to this
state, and every transaction in flight is lost. The PMIC and the clock
controller are outside the block and are not reset by it. The system must
restore the boot voltage and the boot clock before ``rst_n`` is released, and
firmware must initialize with the point that matches them (section 8).

A reset of one instance of a pair while the other keeps running is
described in section 9.6.

The first transfers after reset fall in the cycles below.

.. table:: First transfers after reset

   ====================================  =========================================
   Transfer                              Earliest cycle
   ====================================  =========================================
   APB setup phase that is served        Cycle 2, completing at edge 4
   AXI address accepted                  The first cycle after ``INIT_DONE`` rises
   ====================================  =========================================

An APB transfer whose setup phase comes before cycle 2 is never answered, so
PSEL must stay low until then. The AXI ports accept nothing until
initialization has finished (``STATE.INIT_DONE``, section 9.1), and an address
presented in the first cycle after ``INIT_DONE`` rises is accepted normally.

2. Ports
========

The top-level ports are listed below, grouped. Widths refer to the constants
of ``lx_pkg``. ``sN`` stands for ``s0``, ``s1`` and ``s2``.

.. table:: Top-level ports

   ==========================  ====  =====  =========================================
   Signal                      Dir   Width  Meaning
   ==========================  ====  =====  =========================================
   ``clk``                     in    1      Controller clock
   ``rst_n``                   in    1      Synchronous reset, active low
   ``sN_aw*``, ``sN_w*``,      \-    \-     AXI4 write channels. ID 4, address 32,
   ``sN_b*``                                data 128, strobe 16 bits. AWLOCK is one
                                            bit. No region or user signals
   ``sN_ar*``, ``sN_r*``       \-    \-     AXI4 read channels, as above
   ``urgent_i``                in    3      Urgency of each port, synchronous
   ``paddr``                   in    12     APB4 address
   ``psel``, ``penable``,      in    1      APB4 control
   ``pwrite``
   ``pwdata``, ``pstrb``,      in    \-     APB4 write data (32), strobes (4),
   ``pprot``                                protection (3)
   ``prdata``                  out   32     APB4 read data
   ``pready``, ``pslverr``     out   1      APB4 response
   ``irq_event_o``             out   1      Level, masked sticky event bits
   ``irq_error_o``             out   1      Level, masked sticky error bits
   ``dvfs_req_i``              in    1      Change request, asynchronous
   ``dvfs_point_i``            in    2      Target point, stable while requested
   ``dvfs_ack_o``              out   1      Change acknowledge
   ``dvfs_status_o``           out   6      Result [1:0] and cause [5:2], valid
                                            while ``dvfs_ack_o`` is high
   ``pmic_req_o``              out   1      PMIC request, four-phase
   ``pmic_vsel_o``             out   8      PMIC voltage code, stable with request
   ``pmic_ack_i``,             in    1      PMIC answer, asynchronous
   ``pmic_nack_i``
   ``clkc_req_o``              out   1      Clock-controller request, four-phase
   ``clkc_sel_o``              out   8      Clock select code, stable with request
   ``clkc_ack_i``,             in    1      Clock-controller answer, asynchronous
   ``clkc_nack_i``
   ``role_i``                  in    2      0 standalone, 1 leader, 2 follower.
                                            Static after reset
   ``peer_*_o``, ``peer_*_i``  \-    \-     Peer port (section 9.5)
   ``phy_cmd*``                out   \-     Command slots (section 4)
   ``phy_wrdata*``             out   \-     Write data (section 4.4)
   ``phy_rddata*``             in    \-     Read data (section 4.5)
   ``phy_dram_reset_n``        out   1      DRAM reset pin, active low
   ``phy_dly_*``               \-    \-     Delay-code register port (section 4.6)
   ==========================  ====  =====  =========================================

The PMIC, clock-controller and DVFS inputs pass two-flop synchronizers. The peer
port is synchronous because both instances share ``clk`` and ``rst_n``.

3. AXI ports
============

3.1 Address map
---------------

Each port serves the whole channel. The channel-local byte address is the AXI
address. Bytes at or beyond the capacity, 2^(ROW_W + 14) bytes (1 GiB with the
default ``ROW_W`` of 16), get DECERR. The ``ADDRMAP`` register selects the
field order. The map must only be changed while no transaction is
outstanding.

.. table:: Address fields

   ===============  =========================  =========================
   Field            Row-bank-column (BRC = 0)  Bank-row-column (BRC = 1)
   ===============  =========================  =========================
   Byte in column   [0]                        [0]
   Column (words)   [10:1]                     [10:1]
   Bank             [13:11]                    [ROW_W+13:ROW_W+11]
   Row              [ROW_W+13:14]              [ROW_W+10:11]
   ===============  =========================  =========================

With ``ADDRMAP.BANK_XOR`` set, the bank used is the field above XOR the three
lowest row bits. A column is one 16-bit word. Byte address bit 0 selects the
lane (0 is DQ[7:0]).

3.2 Bursts and chunks
---------------------

INCR, WRAP and FIXED bursts of every AXI4 length and every size up to 16 bytes
are supported. Narrow transfers use the byte lanes the AXI rules give. Each
burst is cut into aligned 64-byte blocks. FIXED bursts are cut beat by beat,
and their beats are queued in beat order. The DRAM access made for a block is
called a chunk.

* Read: if the burst's bytes in the block touch both 32-byte halves, the chunk
  is a BL32 read of the block. Otherwise it is a BL16 read of the touched half.
* Write: the chunk's strobes decide. A block with every strobe set is one BL32
  write. Otherwise each half with every strobe set is a BL16 write, a half with
  some strobes set is a BL16 masked write, and a half with none issues nothing.

Exclusive accesses (AxLOCK = 1) are performed as normal accesses and answered
OKAY, which tells the master that the exclusive access failed. AxCACHE, AxPROT
and AxQOS are ignored. Priority comes from ``urgent_i`` and the ``QOS``
register.

3.3 Write channel
-----------------

Each port has a write buffer of 16 blocks. AW is accepted when the port has
admission (initialized and no change in progress) and its skid buffer has
room. WREADY is asserted only for data of an accepted AW, in AW order, and
can be asserted from the cycle in which that AW is accepted. B is
returned in AW order once every beat of the burst has been received and every
command it makes (possibly none) has entered the scheduler queue. BRESP is
OKAY, or DECERR for a burst with any byte beyond the capacity, which makes no
DRAM access. Data of an AW accepted before a change began is always accepted
and written, even after AWREADY has dropped for the change.

3.4 Read channel
----------------

Each port has a reorder buffer of 16 blocks. A read burst takes its blocks in
arrival order. R returns each ID in AR order and never interleaves the beats of
one burst with another. Bursts of different IDs may return in any order. RRESP
is OKAY, DECERR for a burst with any byte beyond the capacity (data zero, no
DRAM access), or SLVERR for the beats of a chunk whose data was missing (data
zero). RLAST marks the last beat of each burst. A burst may start returning
before all its chunks have been issued, so RVALID may drop inside a burst.

3.5 Ordering
------------

The outcome where accesses meet on one address is given below.

.. table:: Ordering outcomes

   ==================================================  ==========================================
   Case                                                Outcome
   ==================================================  ==========================================
   Read after write, same bytes, any ports             The read returns the newest write whose
                                                       last command entered the queue before the
                                                       read's chunk entered it
   Write after write, same bytes, any ports            The DRAM ends holding the one queued last
   Write and read whose queue entry order is open      Either outcome is allowed
   (accepted in the same cycles on two ports)
   Two bursts of one port and one ID                   Returned in AR order (reads) and B in AW
                                                       order
   Reads of different IDs or different ports           Any return order
   Zero-strobe write                                   B returned, no DRAM access, no effect
   ==================================================  ==========================================

A chunk enters the queue after it is accepted at the port, so a testbench may
take the queue order of two overlapping accesses from different ports only
where their time windows do not overlap: a write whose B has been seen is
ordered before every read accepted after that B, and a read whose last beat
has been seen is ordered before every write accepted after it. Where the
windows overlap, the read may return either value and later reads must be
consistent with one queue order.

4. PHY command interface
========================

4.1 Slots and CK time
---------------------

Every cycle carries four phase slots, one per CK. A command in slot p of the
cycle c in which it is presented starts at CK 4c + p. The PHY adds the same
command delay to every slot, which the timing rules do not see. Each slot has
the fields below. An empty slot carries NOP (0).

.. table:: Command slot fields, per phase slot

   ======================  =====  ===============================================
   Signal                  Width  Meaning
   ======================  =====  ===============================================
   ``phy_cmd``             4      Command code (table below)
   ``phy_cmd_bank``        3      Bank of ACT, RD, WR, PRE and REFpb
   ``phy_cmd_addr``        16     Row of ACT, column of RD and WR (word address)
   ``phy_cmd_bl32``        1      BL32 when set, BL16 when clear (RD, WR)
   ``phy_cmd_masked``      1      Masked write (WR only)
   ``phy_cmd_mr_addr``     8      Mode register address (MRW, MRR)
   ``phy_cmd_mr_data``     8      Mode register value (MRW)
   ======================  =====  ===============================================

The command codes and the CA time each holds are listed below.

.. table:: Commands

   ====  =======  =======  ===============================================
   Code  Name     CA CK    Meaning
   ====  =======  =======  ===============================================
   0     NOP      0        No command
   1     ACT      4        Activate a row
   2     RD       4        Read, BL16 or BL32
   3     WR       4        Write or masked write, BL16 or BL32
   4     PRE      2        Precharge one bank
   5     PREA     2        Precharge all banks
   6     REFPB    2        Per-bank refresh
   7     REFAB    2        All-bank refresh
   8     MRW      4        Mode register write
   9     MRR      4        Mode register read
   10    SRE      2        Self-refresh entry
   11    SRX      2        Self-refresh exit
   12    PDE      2        Power-down entry (CKE low)
   13    PDX      2        Power-down exit (CKE high)
   ====  =======  =======  ===============================================

A command holds the CA bus from its start for its CA time and may run into the
next cycle. CA times of two commands never overlap. A RD or WR column address
is aligned to its burst (BL16: column bits [3:0] zero, BL32: [4:0] zero). A
masked write is BL16.

4.2 Timing rules
----------------

Every command meets the rules below against every earlier command, with times
measured in CK between command starts. BL is 16 or 32. All values come from the
active timing set of section 7 and are in CK unless stated.

.. table:: Command timing rules

   ================================  ======================================  ================
   From                              To                                      Minimum gap
   ================================  ======================================  ================
   ACT bank b                        RD or WR bank b                         tRCD
   ACT bank b                        PRE bank b, PREA                        tRAS
   ACT                               ACT other bank, REFPB other bank        tRRD
   Any four ACT                      the fifth ACT after the first           tFAW
   PRE bank b                        ACT or REFPB bank b                     tRPpb
   PREA                              ACT, REFAB, REFPB, SRE, MRW, MRR        tRPab
   PRE bank b                        REFAB, SRE, MRW, MRR                    tRPpb
   PRE or PREA                       PRE or PREA                             tPPD
   RD (BL)                           RD or WR                                tCCD x BL/16
   WR (BL)                           WR                                      tCCD x BL/16
   WR masked                         WR masked                               tCCDMW
   RD (BL)                           WR                                      RL + BL/2 + tRTW - WL
   WR (BL)                           RD                                      WL + BL/2 + tWTR
   RD (BL) bank b                    PRE bank b, PREA                        BL/2 + tRTP - 8
   WR (BL) bank b                    PRE bank b, PREA                        WL + BL/2 + tWR
   REFPB bank b                      any command to bank b, and every        tRFCpb
                                     all-bank command
   REFPB                             ACT other bank                          tRRD
   REFPB                             REFPB                                   tPBR2PBR
   REFAB                             any command                             tRFCab
   MRW                               any command                             tMRW
   MRW changing the operating        any command                             tFC
   select
   MRR                               any command                             tMRR
   SRE                               SRX                                     tSR
   SRX                               any command but PDE                     tXSR
   PDE                               PDX                                     tCKE
   PDX                               any command                             tXP
   ================================  ======================================  ================

The states below also bind.

* ACT needs its bank closed. RD, WR and PRE need the bank open (PRE of a closed
  bank is not issued). REFPB needs its bank closed. REFAB, MRW, MRR and SRE
  need every bank closed.
* In power-down only PDX is issued. In self-refresh only PDE and SRX are
  issued, and in self-refresh power-down only PDX.
* No command is issued while ``phy_dram_reset_n`` is low, except that the
  first command after initialization's reset release is PDX.
* The data bus is never driven by a read and a write at once, which the
  turnaround rules above ensure. An MRR counts as a BL16 RD in every data-bus
  and turnaround rule.
* A MRW writes, and a MRR reads, the set point named by the write select of
  the descriptor register (section 8.4).
* RL and WL are from 4 to 60 CK.
* Between a SRX and the next SRE there is at least one REFAB, or one REFPB to
  each of the eight banks. The first SRE after reset needs no refresh, because
  the DRAM is reset with the controller and initialized again (section 9.1).

4.3 Refresh debt
----------------

Refresh is counted in per-bank units. One REFPB pays one unit and one REFAB
pays eight. While initialized and not in self-refresh, one unit is added every
tREFI / 8 cycles, scaled by the rate multiplier of ``REFCTL.RATE``, so the
interval is tREFI >> (3 + log2 of the multiplier) cycles, with tREFI in cycles
from the active table. The debt never exceeds ``REFCTL.POSTPONE`` units and
never falls below minus ``REFCTL.PULLIN`` units. Each refresh issued sets the
debt to max(debt - cost, min(debt, -PULLIN)), so it pays its cost but earns no
credit below the pull-in limit. Refresh turns urgent below the postpone limit,
at the level given in section 6.1. POSTPONE plus PULLIN must be at least 24
units and POSTPONE at least 16. After INIT START a REFCTL write must not lower
POSTPONE or PULLIN, while RATE can be changed at any time. The interval timer
restarts at the SRX command and at the load step of a change, and the partial
interval is dropped at self-refresh entry. The debt is carried unchanged across
self-refresh and across a change. The debt counting starts at zero when
initialization finishes.

4.4 Write data
--------------

Each phase of ``phy_wrdata`` carries one CK of data, two 16-bit beats, the
first in bits [15:0]. ``phy_wrdata_mask`` has one bit per byte and beat (bit 0
beat 0 lane 0, bit 1 beat 0 lane 1, bit 2 beat 1 lane 0, bit 3 beat 1 lane 1),
and a set bit means the byte is not written. A WR in slot p of cycle c takes
its data from cycle c + 2 + (p + WL) div 4, phase (p + WL) mod 4, for BL/2
consecutive phases with ``phy_wrdata_en`` set. ``phy_wrdata_en`` is never set
on any other phase. Mask bits are zero for a WR whose masked flag is clear.
Word k of a burst (k from 0) is in phase k div 2, beat k mod 2, and is written
to column address + k. An AXI data beat of 16 bytes is the four phases
{3, 2, 1, 0} of one cycle, phase 0 lowest.

4.5 Read data
-------------

A RD in slot p of cycle c returns its data on ``phy_rddata`` from cycle
c + PHY_RL + (p + RL) div 4, phase (p + RL) mod 4, for BL/2 consecutive phases
with ``phy_rddata_valid`` set, in the same layout as write data. PHY_RL is the
active table's PHY read latency in cycles. MRR data returns the same way as a
BL16 read, and the mode register value is bits [7:0] of its first phase.

Data returns in command order. The controller packs valid phases in order and
does not depend on their exact cycle. A burst that has not completed by
``RD_WINDOW`` (8) cycles after its nominal last phase is missing. Its chunk is
answered SLVERR with zero data, ``IRQ_STATUS.RD_MISSING`` is set, and the
controller then expects the next burst. A valid phase with no read outstanding
is dropped and sets ``IRQ_STATUS.RD_UNEXPECTED``.

4.6 Delay-code port
-------------------

Eight delay codes of eight bits sit in the PHY, indexed lane x 4 + kind (kind
0 CA, 1 write DQ, 2 read DQ, 3 read gate). ``phy_dly_req`` is held with
``phy_dly_we``, ``phy_dly_idx`` and ``phy_dly_wdata`` stable until the PHY
raises ``phy_dly_ack`` for one cycle, with ``phy_dly_rdata`` valid in that cycle
for a read. The next request can follow in the cycle after the acknowledge,
with ``phy_dly_req`` still high. The codes of the active point are written at initialization and at
the load step of every change, the CA codes (indices 0 and 4) first and the
others in index order. A PHY whose codes are not those of the point whose
clock runs returns corrupted read data.

5. Scheduling
=============

The scheduler holds up to 32 chunks. The choices below are the block's, and a
testbench measures them only through the bounds stated.

* Admission takes one chunk a cycle from the six requesters (a read and a
  write requester per port), urgent ports first and round robin otherwise.
* Two chunks whose 64-byte blocks match, one of them a write, issue their
  column commands in queue order. Other chunks may be reordered freely.
* Candidates rank by urgent port, wait over ``QUEUE.AGE_CAP`` cycles, row hit,
  the port's ``QOS`` level and age.
* Reads and writes are batched. The queue turns to writes when queued writes
  reach ``QUEUE.WM_HIGH``, when a port's write buffer is full or when no read
  can issue, and back to reads when writes fall to ``QUEUE.WM_LOW`` or no write
  can issue. Entries of an urgent port, entries over the age cap and entries
  that an entry of the other direction waits for issue in either mode. The
  oldest entry over the age cap that can issue turns the queue to its own
  direction and holds it there until it issues. Meanwhile only entries of
  that direction are candidates, those of urgent ports included. A full write
  buffer still turns the queue to writes first, but its writes become
  candidates only once no older read over the age cap can issue, so a read
  over the cap never waits for a write buffer that the masters keep full.
* Open-page policy closes a row after ``PAGE.IDLE_CLOSE`` idle cycles (0 never
  closes on idle), or early when the bank's best candidate misses and no queued
  entry hits the open row.
* A bank's candidate is kept while the bank is closed or open on the
  candidate's row, until its column command, unless the oldest entry over the
  age cap that can issue is of the other direction. A candidate that is not
  kept is replaced when another entry outranks it.
* A bank whose ACT or column command has lost the command slot four times
  while it could issue takes a turn ahead of the other banks, one bank at a
  time, until that command issues or is withdrawn. Such a bank loses the slot
  again only while another such bank has not issued its command, and in the
  cycle after its own fourth loss or after the command of another such bank,
  while the turn is handed over.
* Every queued chunk issues within a bound set by the age cap, the queue depth,
  the slot arbiter and refresh (section 5.1), while no port is urgent and no
  firmware MR command is in progress, at the settings where section 5.1 gives
  one. A port held
  urgent can delay the other ports without bound. Urgency that changes
  every cycle, or in any other pattern, cannot stall a bank, because a kept
  candidate is replaced only for an entry over the age cap.
* Row hit and the ``QOS`` level are not rank keys between entries over the age
  cap, which issue oldest first.

5.1 Wait bounds
---------------

The bounds below count the cycles in which the case holds, no queued chunk is
of an urgent port and no firmware MR command is in progress (MR_BUSY set).
Refresh, power-state exits and changes are counted. Urgency and firmware
commands come from outside the block without limit, so their cycles are left
out, and each such interval that ends while a case holds adds the break term of
its row to the bound. A change stops admission and drains the queue before it
issues its PREA, so no chunk is queued through the precharge, the catch-up, the
pre-stage, the PMIC and clock handshakes or the load, and the count never
includes them, whatever TO_HS and the PMIC and clock controller allow. A change
aborted in the drain resumes at once with its queue, after at most TO_DRAIN
cycles in which the queue issues as usual. The scheduler wait checker enforces
the bounds in every top-level test wherever the settings give one, with the
terms computed from the active timing set and the registers.

.. table:: Scheduling bounds

   =========================================================  =======================  ==========
   Case                                                       Bound, cycles            Break term
   =========================================================  =======================  ==========
   A bank shows a candidate and issues no column command      ``QUEUE.AGE_CAP`` + B_O  E_O
   The oldest entry of a bank is over the age cap             B_O                      E_O
   A read is the oldest ready entry over the age cap while a  B_R                      E_R
   port's write buffer is full
   =========================================================  =======================  ==========

The bounds follow from the chain below. Every wait counter starts at admission
and advances every cycle, so whenever an entry is over the age cap the oldest
entry of the queue is too, and it waits for no other entry. That entry holds
the mode in its direction, outranks every other eligible entry of its bank and
issues after at most one kept candidate of its bank and its own PRE, ACT and
column command. The watermarks and the full write buffer do not act while it
holds the mode, and they act below the age cap only, inside the
``QUEUE.AGE_CAP`` term of the first row. That term covers the time the oldest
entry of the bank takes to reach the cap, counted from the bank's first
candidate after its last column command. An entry over the cap then waits for
at most QDEPTH - 1 = 31 older entries, which take their turn as the oldest entry
one after another, each in the worst case on a bank that must be precharged and
opened. A candidate chosen while an older entry holds the mode is never kept
ahead of a later oldest entry of its bank, so kept candidates are met at most
once in each bank, and again after each break.

Each four-CK command can lose the command slot four times and then wait for
one turn of each of the other seven banks (section 5), and each loss or turn
can leave the gap of one timing rule before the command can issue again. A
refresh of the bank withdraws its command and clears its losses, so a refresh
that meets the bank in use costs the refresh, the ACT and the column command
again. A per-bank refresh reaches a bank once in each round of eight units,
and urgent refresh runs at most M + 2 units ahead of the refresh interval I of
section 4.3, so a wait meets one such refresh per round, at most 2 +
ceil((M + 2) / 8) more, and in per-bank mode one more for each entry on the
chain, because each entry may be on the bank that the round reaches next. The
hits that grow with the wait are taken out of a round of 8 x I cycles, which
leaves D for the chain. Every REFPB also delays an ACT of another bank by
tRRD, and the debt bounds the REFPBs beyond the interval to POSTPONE + PULLIN
+ 2.

The terms are listed below, in cycles. g(x) = ceil((x + 3) / 4) is the longest
time a gap of x CK takes from a command in any slot. Timings are those of the
active set, BL32 is assumed for every burst, and M is the urgency margin of
section 6.1. The last column gives each term at point 0 of the testbench's
tables at x1 in per-bank mode.

.. table:: Terms of the wait bounds

   ====  ==========================  ================================================  =======
   Term  Meaning                     Cycles                                            Point 0
   ====  ==========================  ================================================  =======
   S_A   Slot wait of an ACT         12 x (1 + g(max(tRRD, tFAW - 3 x tRRD)))          72
   S_C   Slot wait of a column       12 x (1 + g(max(2 x tCCD, tCCDMW)))               120
         command
   S_P   Slot wait of a PRE          8 x (1 + g(tPPD))                                 24
   T_O   Oldest entry: select, PRE,  6 + g(max(tRAS - tRCD, WL + 16 + tWR,             265
         ACT and column command      tRTP + 8)) + 2 + S_P + g(tRPpb) + 2 + S_A
                                     + g(max(tRCD, WL + 16 + tWTR,
                                     RL + 16 + tRTW - WL)) + 2 + S_C
   T_K   Kept candidate, ACT and     g(tRPpb) + 2 + S_A + g(tRCD) + 2 + S_C            212
         column command
   T_R   Refresh of the bank in      g(max(tRAS, WL + 16 + tWR)) + 2                   349
         use, then its ACT and       + max(g(max(tRPpb, tPBR2PBR)) + g(tRFCpb),
         column command again        g(tRPab) + g(tRFCab)) + 2 + S_A + S_C
                                     + g(tRCD) + 4
   T_W   Self-refresh exit or the    g(tXSR + 5 x tMRW + tFC) + 8                      244
         end of a change
   R     tRRD of a REFPB on an ACT   g(tRRD) in per-bank mode, 0 in all-bank mode      5
         of another bank
   H_O   Refresh hits on the oldest  2 + ceil((M + 2) / 8), plus 32 in per-bank mode   35
         entry of a bank
   H_R   Refresh hits on a read      2 + ceil((M + 2) / 8), plus 1 in per-bank mode    4
         beside a full buffer
   D     Share of a refresh round    8 x I - T_R - 8 x R                               1,171
         left to the chain
   ====  ==========================  ================================================  =======

The bounds and break terms are given below. With D of zero or less these rules
give no bound.

.. table:: Bounds from the terms

   ====  ================================================================================  ======
   Term  Cycles                                                                            Point 0
   ====  ================================================================================  ======
   B_O   (32 x T_O + 8 x T_K + H_O x T_R + T_W + (POSTPONE + PULLIN + 2) x R) x 8 x I / D  31,021
   B_R   (T_O + T_K + H_R x T_R + T_W + (POSTPONE + PULLIN + 2) x R) x 8 x I / D           3,687
   E_O   (T_O + 8 x T_K) x 8 x I / D                                                       2,613
   E_R   (T_O + T_K) x 8 x I / D                                                           636
   ====  ================================================================================  ======

The bounds at the points of the testbench's tables, with POSTPONE and PULLIN
at their reset values of 64, are listed below for every rate multiplier. The
first row of the bounds table adds ``QUEUE.AGE_CAP`` to B_O. A dash marks a
setting where D is zero or less. With the reset values of REFCTL (x1,
per-bank) the largest bound is B_O = 37,822 cycles at point 2, and point 3
has none.

.. table:: B_O at the testbench's points, cycles

   =====  ========  ======  ======  =========  ======  =======
   Point  Refresh   x0.25   x0.5    x1         x2      x4
   =====  ========  ======  ======  =========  ======  =======
   0      Per-bank  24,834  26,602  31,021     47,391  \-
   0      All-bank  12,147  12,912  14,772     21,474  129,639
   1      Per-bank  19,973  22,139  28,349     66,827  \-
   1      All-bank  10,533  11,557  14,383     29,329  \-
   2      Per-bank  18,402  22,154  37,822     \-      \-
   2      All-bank  10,204  12,082  19,294     \-      \-
   3      Per-bank  20,493  32,599  \-         \-      \-
   3      All-bank  11,480  17,219  1,661,568  \-      \-
   =====  ========  ======  ======  =========  ======  =======

.. table:: B_R at the testbench's points, cycles

   =====  ========  ======  ======  =======  ======  ======
   Point  Refresh   x0.25   x0.5    x1       x2      x4
   =====  ========  ======  ======  =======  ======  ======
   0      Per-bank  2,951   3,162   3,687    6,249   \-
   0      All-bank  1,873   1,991   2,278    3,848   23,227
   1      Per-bank  2,137   2,368   3,033    7,970   \-
   1      All-bank  1,418   1,556   1,936    4,597   \-
   2      Per-bank  1,806   2,174   3,711    \-      \-
   2      All-bank  1,244   1,473   2,352    \-      \-
   3      Per-bank  1,974   3,140   \-       \-      \-
   3      All-bank  1,322   1,982   191,232  \-      \-
   =====  ========  ======  ======  =======  ======  ======

The slot terms dominate. Twelve slot waits of a masked write at tCCDMW come to
120 cycles at every point, while a refresh round shrinks with the clock and
the rate multiplier. At x4 (except at point 0 in all-bank mode), at x2 at
points 2 and 3, and at x1 at point 3 in per-bank mode, a refresh can therefore
meet the bank in use again before the chain's ACT and column command have won
the slot, and the rules above give no bound. The largest waits measured at
those settings, for the three rows in order, were 260, 425 and 5 cycles in
``fw_mr_x4`` (seed 50, x4 in per-bank mode at point 0), 181, 133 and 0 in
``refresh_reads`` (seed 17, the same settings), 260, 156 and 0 in
``dvfs_corner`` (seed 34) and 147, 60 and 0 in ``dvfs_stress`` (seed 36), each
from ``make top-<name>``. Over the 56 cases of ``make regress`` the largest
waits at those settings were 260 cycles (first row, ``dvfs_stress`` seed 36),
370 cycles (second row, ``fw_mr_x4`` seed 204) and 55 cycles (third row,
``fw_mr_x4`` seed 201), and at settings with a bound 317 cycles against 31,277
(``dvfs_stress`` seed 36), 689 against 31,021 (``starve`` seed 132) and 108
against 3,687 (``starve`` seed 133).

6. Refresh and power states
===========================

In per-bank mode (``REFCTL.ALL_BANK`` clear) the controller issues REFPB,
choosing banks with no queued work first, and covers every bank once per round
of eight. In all-bank mode it issues REFAB. It postpones refresh while traffic
needs the banks and pulls refresh in while the channel is idle, within the
levels of section 6.1. While a change or a firmware MR command is in progress
only urgent refresh is issued, apart from the catch-up of a change. A change
is in progress from the cycle in which it stops admission. A refresh raised
before that cycle and not urgent in it is dropped, and its debt is left to the
catch-up or to the refresh that follows the change or command. A refresh that
the bank machines took before that cycle is still issued, and it reaches the
PHY port no later than the cycle after it.
A refresh raised during a change is REFAB, also in per-bank mode, because at
four times the rate a stream of urgent REFPB can follow faster than tRFCpb and
hold off every all-bank command of the change.

6.1 Refresh levels
------------------

A refresh is raised when the debt of section 4.3 is at or above the level that
applies, as listed below. R is the cost of one refresh in the current mode (1
unit per-bank, 8 all-bank) and M is the urgency margin defined after the table.

.. table:: Refresh levels

   =======  =================================  ==================================================
   Level    Debt at or above                   Raised
   =======  =================================  ==================================================
   Pull-in  R - PULLIN                         While the channel is idle and no idle entry is due
   Spare    R                                  Per-bank while a bank of the round has no queued
                                               work, all-bank while the queue is empty
   Due      max(POSTPONE - M - 1, R - PULLIN)  In power-down and once an idle entry is due
   Urgent   max(POSTPONE - M, R - PULLIN)      Always, ahead of every other command
   Rule     Any                                In the catch-up of a change and once an idle
                                               self-refresh entry is due, until the rule of
                                               section 4.2 is met
   =======  =================================  ==================================================

A refresh already raised turns urgent when the debt reaches the urgent level.
It is issued even if the channel stops being idle, except as section 6 states
for a change or a firmware MR command.
The margin M covers the longest command sequence that can stand before an
urgent refresh, so that the debt never passes POSTPONE. S is the sum in CK of
max(tRFCab, tRFCpb, tPBR2PBR), tRAS, tRPab, WL, tWR, tCKE, tXP, tXSR, tFC,
tMRW and tMRR of the active timing set. L is (S + 67) / 4 cycles, rounded down,
and M is min(127, L / 2\ :sup:`k` + 2) with the quotient rounded down, where
2\ :sup:`k` is the largest power of two not above the refresh interval in
cycles. Under sustained load on every bank the debt therefore peaks at the
urgent level, not at POSTPONE. Because M grows with the rate multiplier (with
a typical 3200 MT/s timing set and tREFI 3.904 us it is 5 at x1 and 14 at x4),
POSTPONE must be set well above M for refresh to be postponed at the higher
rates.

6.2 Idle power states
---------------------

The channel is idle while the queue is empty, no read or write is in flight,
no AXI address is presented and no firmware command or change is in progress.
After ``PDCTL.PD_IDLE`` idle cycles (0 disables) the channel enters power-down
(PDE). With ``SRCTL.SR_EN`` set, after ``SRCTL.SR_IDLE`` idle cycles it enters
self-refresh (SRE), leaving power-down first. Both entries go through the slot
arbiter at the lowest priority. Once an entry is due, pull-in stops, so PDE
follows the idle time by a few cycles and at most one refresh in progress.
Before SRE the controller issues the refresh that the rule of section 4.2
requires, without waiting for the debt to rise.

The entry requests follow idleness by one cycle, so a PDE or SRE can still be
issued as an AXI address arrives. The channel is then woken at once. The events that end an idle state are listed below.

.. table:: Wake events

   =====================================  ==========  ============
   Event                                  Power-down  Self-refresh
   =====================================  ==========  ============
   AXI address request                    PDX         SRX
   Refresh at the due level               PDX         None
   Refresh that self-refresh entry needs  PDX         None
   Firmware MR command                    PDX         SRX
   Change request                         PDX         SRX
   =====================================  ==========  ============

7. Operating point tables
=========================

Four shadow tables are written over APB. The active set used by the datapath
and the PHY's delay codes are loaded from a shadow table at initialization and
at the load step of a change. A shadow edit takes effect at the next load, so a
change to the current point applies it. A table holds the fields below, each
in its own 32-bit register, value in the low bits.

.. table:: Table fields (offset from the table base)

   ======  ===========  =====  =================================================
   Offset  Name         Bits   Meaning
   ======  ===========  =====  =================================================
   0x00    T_RCD        12     tRCD, CK
   0x04    T_RP_PB      12     tRPpb, CK
   0x08    T_RP_AB      12     tRPab, CK
   0x0C    T_RAS        12     tRAS, CK
   0x10    T_RRD        12     tRRD, CK
   0x14    T_FAW        12     tFAW, CK
   0x18    T_PPD        12     tPPD, CK
   0x1C    T_CCD        12     tCCD of BL16, CK
   0x20    T_CCDMW      12     Masked write to masked write, CK
   0x24    T_WTR        12     tWTR, CK
   0x28    T_RTW        12     Read to write extra gap, CK
   0x2C    T_RTP        12     tRTP, CK (at least 8)
   0x30    T_WR         12     tWR, CK
   0x34    T_RFC_PB     12     tRFCpb, CK
   0x38    T_RFC_AB     12     tRFCab, CK
   0x3C    T_PBR2PBR    12     REFPB to REFPB, CK
   0x40    T_MRW        12     MRW to any command, CK
   0x44    T_MRR        12     MRR to any command, CK
   0x48    T_XP         12     Power-down exit, CK
   0x4C    T_CKE        12     Minimum power-down time, CK
   0x50    T_SR         12     Minimum self-refresh time, CK
   0x54    T_XSR        12     Self-refresh exit, CK
   0x58    T_FC         12     Set-point switch to next command, CK
   0x5C    RL           12     Read latency, CK
   0x60    WL           12     Write latency, CK
   0x64    PHY_RL       4      PHY read latency, cycles
   0x68    T_REFI       16     Refresh interval, cycles
   0x6C    TCK_PS       16     tCK, ps
   0x70    PMIC_CODE    8      PMIC voltage code
   0x74    CLK_SEL      8      Clock-controller select code
   0x78    MR_COUNT     5, 3   Pre-stage count [4:0] (0 to 16), switch count
                               [10:8] (0 to 4)
   0x7C    T_CKELCK     12     CKE low to a clock change, CK (section 9.2)
   0x80    PRE_MR0..15  16     Pre-stage pairs, address [7:0], value [15:8]
   0xC0    SW_MR0..3    16     Switch pairs, address [7:0], value [15:8]
   0xD0    T_CKCKEH     12     Stable clock to CKE high, CK (section 9.2)
   0xE0    DLY0..7      8      Delay codes, index lane x 4 + kind
   ======  ===========  =====  =================================================

8. Registers
============

8.1 Access
----------

APB4 transfers complete with exactly one wait state. A read or write of an
address not listed (including an address not aligned to four bytes and every
address from 0x800 up), or a write of a table that is the target of a change in
progress, completes with PSLVERR and has no effect. A write of a read-only
register is ignored without an error. PSTRB is honoured per byte. Reserved bits
read as zero. Table n is at 0x400 + 0x100 x n. A list count above its maximum
is taken as the maximum and reads back as written. The timeouts TO_DRAIN, TO_HS
and TO_PEER and the initialization times reset to zero, and a timeout of zero
never expires.

8.2 Global registers
--------------------

The global registers are listed below.

.. table:: Global registers

   ======  =================  ====  ====================================================
   Offset  Name               Type  Fields
   ======  =================  ====  ====================================================
   0x000   ID                 RO    [31:16] 0x4C58 (the letters LX), [15:8] major
                                    version (1), [7:0] minor version (0). Reads
                                    0x4C58_0100 for release 1.0
   0x004   INIT               RW    [1:0] BOOT_POINT, [8] START (write 1, reads 0)
   0x008   STATE              RO    [0] INIT_DONE, [1] CHANGE_BUSY, [3:2] POINT,
                                    [4] FSP_OP, [5] FSP_WR, [7:6] POWER (0 active,
                                    1 power-down, 2 self-refresh, 3 both),
                                    [8] FATAL, [9] MR_BUSY, [10] INIT_BUSY,
                                    [12:11] ROLE
   0x00C   ADDRMAP            RW    [0] BRC, [1] BANK_XOR
   0x010   QUEUE              RW    [5:0] WM_HIGH (reset 24), [13:8] WM_LOW
                                    (reset 8), [25:16] AGE_CAP cycles (reset 256)
   0x014   QOS                RW    [1:0], [3:2], [5:4] level of port 0, 1, 2
   0x018   PAGE               RW    [15:0] IDLE_CLOSE cycles (reset 64)
   0x01C   REFCTL             RW    [0] ALL_BANK, [3:1] RATE (0 x0.25, 1 x0.5,
                                    2 x1 (reset), 3 x2, 4 x4, other x4),
                                    [14:8] POSTPONE units (reset 64),
                                    [22:16] PULLIN units (reset 64)
   0x020   PDCTL              RW    [15:0] PD_IDLE cycles (reset 0, disabled)
   0x024   SRCTL              RW    [23:0] SR_IDLE cycles, [31] SR_EN
   0x028   INIT_T1            RW    [15:0] reset low time, cycles
   0x02C   INIT_T3            RW    [15:0] reset release to the boot set load, cycles
   0x030   INIT_T5            RW    [15:0] PDX to first MRW, cycles
   0x034   SPDESC             RW    [7:0] MR address, [10:8] write-select bit,
                                    [14:12] operating-select bit (reset 13, 6, 7)
   0x038   MRCMD              RW    [7:0] address, [15:8] value, [16] READ,
                                    [31] GO (write 1). Reads [31] as busy
   0x03C   MRRDATA            RO    [7:0] value of the last MRR
   0x040   DLYCMD             RW    [2:0] index, [15:8] value, [16] WRITE,
                                    [31] GO (write 1). Reads [31] as busy
   0x044   DLYDATA            RO    [7:0] code read by the last DLYCMD read
   0x048   TO_DRAIN           RW    [19:0] drain timeout, cycles
   0x04C   TO_HS              RW    [19:0] PMIC and clock handshake timeout,
                                    cycles
   0x050   TO_PEER            RW    [19:0] peer timeout, cycles
   0x054   DVFS               RO    [1:0] last target, [3:2] last result,
                                    [7:4] last cause
   0x058   IRQ_STATUS         W1C   Sticky status bits (table below)
   0x05C   IRQ_EVENT_MASK     RW    Enable of event bits [7:0]
   0x060   IRQ_ERROR_MASK     RW    Enable of error bits [31:8], every bit writable
   0x064   CNT_CHANGE         RO    Completed changes
   0x068   CNT_ABORT          RO    Aborted changes
   0x06C   CNT_REFRESH        RO    Refresh commands issued
   0x070   CNT_RDERR          RO    Missing read bursts, and cycles with unexpected
                                    read data
   ======  =================  ====  ====================================================

The sticky status bits are listed below. ``irq_event_o`` is the OR of the
event bits [7:0] with their masks, and ``irq_error_o`` that of the error bits
[31:8].

.. table:: IRQ_STATUS bits

   ===  ===============  =========================================================
   Bit  Name             Set when
   ===  ===============  =========================================================
   0    INIT_DONE        Initialization finished
   1    MR_DONE          A firmware MR command finished
   2    CHG_DONE         A change finished
   3    CHG_ABORT        A change was aborted
   8    DECERR           A port started a burst that gets DECERR, before its
                         response
   9    RD_MISSING       Read data was missing
   10   RD_UNEXPECTED    Read data arrived with no read outstanding
   11   APB_ERR          An APB transfer got PSLVERR
   12   DVFS_REJECT      A change request was rejected
   13   PMIC_NACK        Abort cause
   14   PMIC_TIMEOUT     Abort cause
   15   CLK_NACK         Abort cause
   16   CLK_TIMEOUT      Abort cause
   17   DRAIN_TIMEOUT    Abort cause
   18   PEER_TIMEOUT     Abort cause
   19   FATAL            A failure while undoing an abort
   20   DONE_LATE        No follower done within TO_PEER after go
   ===  ===============  =========================================================

8.3 Firmware commands
---------------------

A write of MRCMD with GO set issues one MRW or MRR. It waits for a change in
progress to finish and wakes the channel from power-down or self-refresh. The
controller precharges every bank before it. When the command has been issued
(MRW) or its data has returned (MRR, into MRRDATA), MR_BUSY clears and MR_DONE
is set. A GO while busy is ignored. A write of DLYCMD with GO set reads or
writes one PHY delay code. Its result is in DLYDATA when busy clears. A
DLYCMD access and a load of the delay codes are served one at a time. The load
waits for an access in flight and goes ahead of a waiting one, so a code that
DLYCMD writes before the load has finished can be overwritten by it.

8.4 Set-point descriptor
------------------------

Mode-register values are opaque to the controller except for the register
named by SPDESC, whose write-select and operating-select bits the controller
owns. It keeps the last value written to that register, before replacement.
Every MRW to that address, from a list or from firmware, has the two select
bits replaced as listed below.

.. table:: Select bits written to the descriptor register

   =============================================  ============  ================
   Write                                          Write select  Operating select
   =============================================  ============  ================
   Initialization                                 0             0
   Pre-stage and switch-list writes of a change   New set       Old set
   Final descriptor write of a change             New set       New set
   Write-back after an aborted pre-stage          Active set    Active set
   Firmware MRW                                   Active set    Active set
   =============================================  ============  ================

9. Initialization and frequency change
======================================

9.1 Initialization
------------------

Firmware writes the tables and the global registers, then INIT with START set
and the boot point. The controller holds ``phy_dram_reset_n`` low for INIT_T1
cycles, releases it, waits INIT_T3 cycles and loads the boot point's timing set
and delay codes. It then issues PDX, waits INIT_T5 cycles and writes with set
point 0: the descriptor register with both selects 0, the boot point's
pre-stage list, its switch list, and the descriptor register again. Every gap
from the PDX on is timed with the boot set. INIT_DONE is set, and the AXI ports
and refresh open, one cycle before that last write reaches the PHY port. START
while initialized or initializing is ignored. Initialization does not talk to
the PMIC or the clock controller.

9.2 Change sequence
-------------------

A request names a target point. A standalone or leader instance takes it from
``dvfs_req_i`` after any firmware MR command in progress has finished. Each
instance then runs these steps.

1. Stop admission. AWREADY and ARREADY are low from cycle r + 4, where r is
   the first cycle with ``dvfs_req_i`` high (r + 5 when its synchronizer
   resolves a cycle late). On a follower that has resumed from its last change
   they are low from cycle q + 1, where q is the first cycle with ``peer_req``
   high. A firmware MR command in progress delays this until it has finished.
   Accepted AWs still take their data. A channel in power-down or self-refresh
   leaves it.
2. Drain. The queue empties, every read returns and all write data has left for
   the PHY. From the start of the change to its end only urgent refresh is
   issued, apart from the catch-up of step 3.
3. Precharge all, then REFAB until the debt is at most
   max(POSTPONE - max(8, M + 1), 7 - PULLIN), where M is the urgency margin of
   section 6.1, and at least once where the rule of section 4.2 requires a
   refresh before the SRE of step 5.
4. Pre-stage: the descriptor register with the write select on the inactive
   set, then the target's pre-stage list into the inactive set.
5. SRE, then PDE. A follower reports parked.
6. The leader, once both are parked, raises the voltage and then changes the
   clock for a speed-up, or changes the clock and then lowers the voltage for a
   slow-down. A change to the current point skips both. It then sends go or
   abort. The first PMIC request can rise in the cycle in which the PDE of
   step 5 is presented on a standalone instance, and in the cycle after it on
   a leader.
7. After go: load the target's timing set, start writing its delay codes
   (section 4.6) and restart the refresh interval with the debt carried. PDX
   then waits tCKE and SRX tSR of the new set from the load, besides their
   gaps from PDE and SRE.
8. Once the CA codes of both lanes are written: PDX, SRX, the target's switch
   list and the descriptor register with both selects on the new set, then
   wait tFC. The other six codes are written meanwhile.
9. Resume admission once all eight codes are written. The follower reports
   done, and the leader acknowledges the request with result done.

The DRAM needs settling time on both sides of a clock change, which the
instance that talks to the clock controller keeps. A PDE issued in slot p of
cycle c allows a clock request, of the change or of an undo, from cycle
c + ceil((p + T_CKELCK) / 4) on. A follower raises park no earlier than the
cycle after its PDE, so a leader takes the follower's PDE as issued in slot 3
of the cycle before the first cycle in which it sees park, and waits for both
PDEs. After each clock acknowledge, of the change or of an undo, the instance
issues no PDX and sends neither go nor abort, and raises no further clock
request, before cycle a + ceil(T_CKCKEH / 4), where a is the first cycle in
which ``clkc_ack_i`` is sampled high. The clock controller must have the new
clock stable when it raises its acknowledge. T_CKELCK is taken from the table
of the point whose clock runs before the request and T_CKCKEH from that of the
point whose clock runs after the acknowledge, and both count CK of that clock.
The old point's fields are captured at the start of a change, like its tCK.
The PHY delays CKE with the command slots, so firmware adds the PHY's command
delay to T_CKELCK. A follower that leaves its park on the fall of
``peer_req`` (section 9.6) waits T_CKCKEH of its own point before its PDX.

A target whose tCK is smaller than the current point's is a speed-up, and
every other target is handled as a slow-down. The old point's tCK, PMIC code and
clock select are taken at the start of the change and used for any undo.

Go is the commit point. After go no handshake is undone. The leader looks for
park only from its own PDE on, and a park that has fallen by then is not seen.
It waits for the follower's park for at most TO_PEER cycles from its own PDE,
and for the follower's done for at most TO_PEER cycles from the cycle in which
it raises go on ``peer_cmd_o``. A park or done seen in the cycle in which its
wait expires is in time. If the wait for done expires first, the leader
completes the change as done with cause 0, sets CHG_DONE and DONE_LATE, counts
it in CNT_CHANGE, and ignores a done that arrives later. DONE_LATE is an error
bit, so it raises ``irq_error_o`` when IRQ_ERROR_MASK enables it. After an
abort the leader waits up to TO_PEER cycles, counted from its own resumption,
for the follower's done and then finishes. A TO_PEER of zero never expires, so
the leader then waits without limit.

Both roles reset the tag to 0, and the leader toggles it when it raises
``peer_req`` for a change. A follower that is initialized and not fatal starts
a change when ``peer_req`` is high with the command at none and it has seen
``peer_req`` low, while initialized, in some cycle since it last started a
change or was reset. It remembers such a low sample while it is busy. So a
follower never joins a change that was in progress when it was reset or
initialized, and it catches a new change that begins while it is still
finishing the last one. It takes the tag of the change it starts. Until it
has seen go, it aborts with cause 9 on abort, on a tag change or when
``peer_req`` falls. After go it ignores all three until it has resumed. Its
own drain timeout aborts it with cause 5 and reports the cause to the leader by
never parking. An abort that reaches a follower before it parks is taken once
the sequence command in progress, and at most one more, have been issued. A
pending SRE is withdrawn instead, because it may wait on the drain flags.

9.3 Aborts
----------

A nack or timeout of the PMIC or the clock controller, a drain timeout, or a
peer timeout while waiting for the follower to park aborts the change. The
completed handshakes are undone in reverse order. A handshake whose acknowledge
arrives after its timeout, within a second timeout after the request was
withdrawn, counts as completed and is undone too. The DRAM leaves self-refresh
at the old point, no switch list is written, and the request is acknowledged
with result aborted and the cause. The descriptor register is rewritten only
after pre-staging has begun. A change aborted after its pre-stage descriptor
write writes the descriptor register again with both selects on the active set.
Admission resumes, and a standalone instance acknowledges the request, one
cycle before that write-back reaches the PHY port.
A change aborted earlier (in the drain, the precharge or the refresh catch-up)
writes no mode register and resumes admission at once, with its queue still
holding any work it had not drained.

A nack or a timeout while undoing is fatal: both instances stay in
self-refresh with admission stopped and FATAL set until reset. A fatal change is acknowledged with result aborted and cause 10, sets
CHG_ABORT and FATAL, clears CHANGE_BUSY and holds firmware MR commands until
reset. The leader keeps ``peer_req`` high with the command at fatal.

A request while uninitialized, to a follower, or while fatal is acknowledged
at once with result rejected and cause 7 (uninitialized), 8 (follower) or 10
(fatal), checked in the order follower, fatal, uninitialized. If a firmware MR
command and a change request arrive in the same cycle, the MR command goes
first.

9.4 Handshakes
--------------

The DVFS, PMIC and clock-controller handshakes are four-phase. The requester
raises req with its data stable. The answer is ack or nack, held until req
falls, then released. A nack, or a request withdrawn before any answer, leaves
the device unchanged. ``dvfs_status_o`` holds result [1:0] (1 done, 2 aborted,
3 rejected) and cause [5:2] while ``dvfs_ack_o`` is high.

.. table:: Abort causes

   =====  ==============
   Cause  Meaning
   =====  ==============
   0      None
   1      PMIC nack
   2      PMIC timeout
   3      Clock nack
   4      Clock timeout
   5      Drain timeout
   6      Peer timeout
   7      Uninitialized
   8      Follower
   9      Leader abort
   10     Fatal
   =====  ==============

9.5 Peer port
-------------

The peer port joins a leader's outputs to a follower's inputs and the reverse.
The leader drives req, point, tag and cmd. The follower drives park and done
and drives on its ``peer_tag_o`` the tag of its current or last change. Park
and done fall in the cycle in which the follower starts a change. Done is
raised only while ``peer_req`` is high with the tag of the follower's change,
and it falls in the cycle after ``peer_req`` falls or the tag changes. A park
or done is matched only with the leader's current tag.

.. table:: Peer signals

   ================  ========  =================================================
   Signal            Driver    Meaning
   ================  ========  =================================================
   ``peer_req``      Leader    A change is in progress (level)
   ``peer_point``    Leader    Target point
   ``peer_tag``      Both      Change tag (leader) or its echo (follower)
   ``peer_cmd``      Leader    0 none, 1 go, 2 abort, 3 fatal (level)
   ``peer_park``     Follower  Parked in self-refresh power-down (level)
   ``peer_done``     Follower  Resumed (level, until req falls)
   ================  ========  =================================================

A parked follower has no timeout of its own and waits for go, abort or fatal.

9.6 Reset of one instance
-------------------------

The two instances of a pair can be reset one at a time. The instance that is
reset behaves as in section 1.2, and its peer outputs are low from the cycle
after its first low sample of ``rst_n``. The other instance sees this as
``peer_req`` low (its leader was reset) or as park and done low (its follower
was reset). The instance not reset never hangs on it, given a non-zero
TO_PEER, and keeps every transaction it has accepted. Its outcome depends on
the step of the change it is in, as listed below.

.. table:: Reset of one instance during a change

   =======================  ==================  ===============================================
   Instance reset           Step of the other   Outcome on the other instance
   =======================  ==================  ===============================================
   Follower                 No change           None
   Follower                 Before the leader   The follower never parks. The leader aborts
                            has seen park       with cause 6 when TO_PEER expires in its wait
                                                for the park, and finishes after a further
                                                TO_PEER without done
   Follower                 After the leader    The leader runs its handshakes as usual and,
                            has seen park       if it sends go, completes the change with
                                                DONE_LATE when TO_PEER expires after go
   Leader                   No change           None
   Leader                   Steps 1 to 5, or    The follower aborts with cause 9 and resumes
                            step 6 before the   at the old point, after T_CKCKEH if it had
                            first handshake     parked
                            request
   Leader                   From the first      Not allowed (see below)
                            handshake request
                            to go or abort
   Leader                   After go            The follower completes the change and resumes
                                                at the new point
   Either                   Fatal               The other instance stays fatal until its own
                                                reset
   =======================  ==================  ===============================================

The clock and the voltage are shared by the pair. From the leader's first PMIC
or clock request until it sends go or abort, only a reset of both instances
together is allowed, because a follower cannot tell which handshakes had
completed. The tables of the two instances must hold the same values. After a
reset of one instance, the clock that runs at the time stands for the boot
clock of section 1.2, and firmware initializes the reset instance with the
point of that clock. It initializes a reset follower only once the leader
shows no change in progress (STATE.CHANGE_BUSY low), and the follower then
joins the next change that starts.
