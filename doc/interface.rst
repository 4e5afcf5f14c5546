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
   ``trn_*``                   \-    \-     Training engine hooks (section 10.2)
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
burst is cut into aligned 64-byte blocks. FIXED bursts are cut beat by beat.
The DRAM access made for a block is called a chunk.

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
room. WREADY is asserted only for data of an accepted AW, in AW order. B is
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
never falls below minus ``REFCTL.PULLIN`` units. Refresh turns urgent below
the postpone limit, at the level given in section 6.1. POSTPONE plus PULLIN
must be at least 24 units and POSTPONE at least 16. The interval timer restarts at
self-refresh exit and at the load step of a change, and the partial interval is
dropped at self-refresh entry. The debt is carried unchanged across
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
* Every queued chunk issues within a bound set by the age cap, the queue depth
  and the refresh and change activity, while no port is urgent. A port held
  urgent can delay the other ports without bound. Urgency that changes
  every cycle, or in any other pattern, cannot stall a bank, because a kept
  candidate is replaced only for an entry over the age cap.
* Row hit and the ``QOS`` level are not rank keys between entries over the age
  cap, which issue oldest first.

The bounds below count the cycles in which the case holds and no queued
chunk is of an urgent port, with refresh and the change sequence included.
The scheduler's checker enforces them in every test.

.. table:: Scheduling bounds

   =========================================================  ========================
   Case                                                       Bound, cycles
   =========================================================  ========================
   A bank shows a candidate and issues no column command      ``QUEUE.AGE_CAP`` + 1,024
   The oldest entry of a bank is over the age cap             2,048
   A read is the oldest ready entry over the age cap while a  2,048
   port's write buffer is full
   =========================================================  ========================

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
   =======  =================================  ==================================================

A refresh already raised turns urgent when the debt reaches the urgent level.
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
Before SRE the controller issues the refreshes that the rule of section 4.2
requires, as far as the pull-in limit allows, so SRE after a self-refresh exit
can wait for the debt to rise.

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
   Window request (section 10.4)          PDX         SRX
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
is taken as the maximum. The timeouts TO_DRAIN, TO_HS and TO_PEER and the
initialization times reset to zero, and a timeout of zero never expires.

8.2 Global registers
--------------------

The global registers are listed below.

.. table:: Global registers

   ======  =================  ====  ====================================================
   Offset  Name               Type  Fields
   ======  =================  ====  ====================================================
   0x000   ID                 RO    0x4C58_0100
   0x004   INIT               RW    [1:0] BOOT_POINT, [8] START (write 1, reads 0)
   0x008   STATE              RO    [0] INIT_DONE, [1] CHANGE_BUSY, [3:2] POINT,
                                    [4] FSP_OP, [5] FSP_WR, [7:6] POWER (0 active,
                                    1 power-down, 2 self-refresh, 3 both),
                                    [8] FATAL, [9] MR_BUSY, [10] INIT_BUSY,
                                    [12:11] ROLE, [13] TRN_GRANT (section 10.4)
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
   0x02C   INIT_T3            RW    [15:0] reset release to PDX, cycles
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
   0x060   IRQ_ERROR_MASK     RW    Enable of error bits [31:8]
   0x064   CNT_CHANGE         RO    Completed changes
   0x068   CNT_ABORT          RO    Aborted changes
   0x06C   CNT_REFRESH        RO    Refresh commands issued
   0x070   CNT_RDERR          RO    Missing and unexpected read bursts
   0x074   TRNCTL             RW    [0] WIN_EN, [1] POST_EN (section 10.4)
   0x078   TRN_LONGEST        RW    [15:0] longest window, cycles (reset 256)
   0x07C   TRN_RELEASE        RW    [15:0] revoke-to-release limit, cycles
                                    (reset 64)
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
   8    DECERR           An AXI burst got DECERR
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
   21   TRN_TIMEOUT      The channel was taken back from the training engine
   ===  ===============  =========================================================

8.3 Firmware commands
---------------------

A write of MRCMD with GO set issues one MRW or MRR. It waits for a change in
progress to finish and wakes the channel from power-down or self-refresh. The
controller precharges every bank before it. When the command has been issued
(MRW) or its data has returned (MRR, into MRRDATA), MR_BUSY clears and MR_DONE
is set. A GO while busy is ignored. A write of DLYCMD with GO set reads or
writes one PHY delay code. Its result is in DLYDATA when busy clears.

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
cycles, releases it, waits INIT_T3 cycles, issues PDX, waits INIT_T5 cycles,
loads the boot point's timing set and delay codes, and writes with set point 0:
the descriptor register with both selects 0, the boot point's pre-stage list,
its switch list, and the descriptor register again. It then sets INIT_DONE and
opens the AXI ports and refresh. START while initialized or initializing is
ignored. Initialization does not talk to the PMIC or the clock controller.

9.2 Change sequence
-------------------

A request names a target point. A standalone or leader instance takes it from
``dvfs_req_i`` after any firmware MR command in progress has finished. Each
instance then runs these steps.

1. Stop admission. AWREADY and ARREADY drop. Accepted AWs still take their
   data. A channel in power-down or self-refresh leaves it.
2. Drain. The queue empties, every read returns and all write data has left for
   the PHY. From the start of the change to its end only urgent refresh is
   issued, apart from the catch-up of step 3.
3. Precharge all, then REFAB until the debt is at most POSTPONE - 8.
4. Pre-stage: the descriptor register with the write select on the inactive
   set, then the target's pre-stage list into the inactive set.
5. SRE (after a refresh if section 4.2 requires one), then PDE. A follower
   reports parked.
6. The leader, once both are parked, raises the voltage and then changes the
   clock for a speed-up, or changes the clock and then lowers the voltage for a
   slow-down. A change to the current point skips both. It then sends go or
   abort.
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

Go is the commit point. After go no handshake is undone. The leader waits for
the follower's park for at most TO_PEER cycles from its own PDE, and for the
follower's done for at most TO_PEER cycles from the cycle in which it raises
go on ``peer_cmd_o``. A done seen in the cycle in which the timeout expires is
in time. If the wait for done expires first, the leader completes the change
as done with cause 0, sets CHG_DONE and DONE_LATE, counts it in CNT_CHANGE,
and ignores a done that arrives later. DONE_LATE is an error bit, so it raises
``irq_error_o`` when IRQ_ERROR_MASK enables it. After an abort the leader waits
up to TO_PEER for the follower's done and then finishes. A TO_PEER of zero
never expires, so the leader then waits without limit.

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
the sequence command in progress has been issued. A pending SRE is withdrawn
instead, because it may wait on the drain flags.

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

10. Training engine
===================

The training and drift-tracking engine (``lx_trn``) sits between the
controller and the PHY, one per channel, on the controller's ``clk``. It fills
the delay codes of the active point's table (CA, write DQ, read DQ and read
gate of each byte lane, the eight codes of section 4.6) and keeps them centred
while temperature and voltage drift. It takes the channel from the controller
for short windows, issues its own training commands, sweeps the PHY's delay
codes and writes its results into the controller's shadow table of the active
point. Between windows the controller runs traffic as before, and the PHY
then always holds the codes of that table.

The engine trains only the point whose clock runs. Firmware trains each point
at boot by changing to it and starting a run. Write levelling, VREF training
and DQS codes are outside the engine. CA codes are trained in a run and never
tracked, because the DRAM's CA timing is taken not to drift.

10.1 Placement
--------------

The engine's PHY switch passes the controller's ``phy_*`` signals to the PHY
on its controller side and drives the PHY on its PHY side. The grant from the
controller selects the side, as listed below.

.. table:: PHY switch

   ===============================  ===========================  ===========================
   Signals                          Grant low                    Grant high
   ===============================  ===========================  ===========================
   Command slots, write data,       From the controller, with    From the engine
   masks and enables                no register
   Read data and valid              To the controller, with no   To the engine. The
                                    register                     controller sees no valid
                                                                 phase
   ``phy_dram_reset_n``             From the controller          From the controller
   Delay-code port                  See section 10.4.5           From the engine
   ===============================  ===========================  ===========================

10.2 Ports
----------

The engine's ports are listed below. Widths refer to the constants of
``lx_pkg``. Each ``ctl_phy_*`` port has the width of the ``lx_dmc`` port of
the same name without the prefix and the opposite direction, and each
``phy_*`` port has the width and direction of the ``lx_dmc`` port of the same
name.

.. table:: Engine ports

   ==========================  ====  =====  =========================================
   Signal                      Dir   Width  Meaning
   ==========================  ====  =====  =========================================
   ``clk``                     in    1      Controller clock
   ``rst_n``                   in    1      Synchronous reset, active low
   ``ctl_phy_cmd*``,           in    \-     Command slots and write data from the
   ``ctl_phy_wrdata*``                      controller
   ``ctl_phy_rddata``,         out   \-     Read data to the controller
   ``ctl_phy_rddata_valid``
   ``ctl_phy_dram_reset_n``    in    1      DRAM reset from the controller
   ``ctl_phy_dly_req``,        in    \-     Delay-code request of the controller
   ``ctl_phy_dly_we``,
   ``ctl_phy_dly_idx``,
   ``ctl_phy_dly_wdata``
   ``ctl_phy_dly_ack``,        out   \-     Delay-code answer to the controller
   ``ctl_phy_dly_rdata``
   ``phy_*``                   \-    \-     PHY interface, as on ``lx_dmc``
   ``trn_req_o``               out   1      Window request (level)
   ``trn_grant_i``             in    1      Window grant (level), the switch select
   ``trn_revoke_i``            in    1      Release requested (level)
   ``trn_tab_valid_o``         out   1      Table write valid
   ``trn_tab_ready_i``         in    1      Table write ready
   ``trn_tab_idx_o``           out   3      Delay-code index, lane x 4 + kind
   ``trn_tab_code_o``          out   8      Delay code
   ``trn_point_i``             in    2      Active point
   ``trn_change_i``            in    1      Change pulse (section 10.5)
   ``trn_desc_addr_i``         in    8      Descriptor register address
   ``trn_desc_value_i``        in    8      Value last sent to the descriptor
                                            register
   ``psel``, ``penable``,      in    1      APB4 control
   ``pwrite``
   ``paddr``                   in    12     APB4 address
   ``pwdata``, ``pstrb``       in    \-     APB4 write data (32), strobes (4)
   ``prdata``                  out   32     APB4 read data
   ``pready``, ``pslverr``     out   1      APB4 response
   ``irq_o``                   out   1      Level, masked sticky status bits
   ==========================  ====  =====  =========================================

The controller's hooks are listed below. Each is joined to the engine port of
the same name with the other suffix.

.. table:: Controller hooks

   ======================  ====  =====  ===================================================
   Signal                  Dir   Width  Meaning
   ======================  ====  =====  ===================================================
   ``trn_req_i``           in    1      Window request
   ``trn_grant_o``         out   1      Window grant, registered
   ``trn_revoke_o``        out   1      Release requested, registered
   ``trn_tab_valid_i``     in    1      Table write valid
   ``trn_tab_ready_o``     out   1      Table write ready, high exactly while the grant
                                        is high
   ``trn_tab_idx_i``       in    3      Delay-code index
   ``trn_tab_code_i``      in    8      Delay code
   ``trn_point_o``         out   2      Active point (``STATE.POINT``)
   ``trn_change_o``        out   1      One-cycle pulse (section 10.5)
   ``trn_desc_addr_o``     out   8      ``SPDESC.ADDR``
   ``trn_desc_value_o``    out   8      Value of the last MRW that the controller issued
                                        to the descriptor register, select bits
                                        included, and zero from reset until the first
   ======================  ====  =====  ===================================================

10.3 Reset
----------

The engine's ``rst_n`` follows the rules of section 1.2. From the cycle after
the first edge that samples it low up to and including cycle 2,
``trn_req_o``, ``trn_tab_valid_o`` and ``pready`` are low, and the engine's
side of the switch carries NOP in every slot with its write enables and its
delay-code request low. ``irq_o`` is low up to and including cycle 2. The
first APB setup phase that is served is in cycle 2. The controller side of
the switch passes through in reset whenever the grant is low, so a reset of
the engine alone never stops the controller's traffic.

The controller holds ``trn_grant_o``, ``trn_revoke_o`` and
``trn_tab_ready_o`` low in its own reset, like its other handshake outputs.
After a reset it grants only once it has sampled ``trn_req_i`` low.

10.4 Window handshake
---------------------

10.4.1 Grant
~~~~~~~~~~~~

The controller grants a window when every condition below holds.

* ``TRNCTL.WIN_EN`` is set, or the window is a post-change window (section
  10.5) with ``TRNCTL.POST_EN`` set.
* ``STATE.INIT_DONE`` is set and ``STATE.FATAL`` is clear.
* ``trn_req_i`` is high, and the controller has sampled it low in some cycle
  since the last grant fell or since reset.
* No change is in progress or waiting, and no firmware MR or DLYCMD command
  is in progress or waiting. A change waits while a standalone or leader
  instance has a synchronized ``dvfs_req_i`` not yet taken, or while a
  follower sees a ``peer_req`` that would start a change (section 9.2).

While these hold, the controller prepares the channel. It stops issuing from
the queue (admission goes on and backpressures as usual), lets every issued
burst finish its data at the PHY pins and every read return, leaves
power-down or self-refresh, precharges every open bank, and issues refresh
until the debt is at most the grant level of section 10.4.2. The grant then
rises in a cycle c in which every rule of section 4.2 from the controller's
commands allows any command at CK 4c and no delay-code request of the
controller is pending. The DRAM is then idle with CKE high and every bank
closed. If a condition fails during the preparation, the controller returns
to its normal work with no grant.

A window request is a wake event of section 6.2, and no idle entry is started
while the conditions hold.

10.4.2 Refresh levels of a window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two allowances in refresh units are derived from the registers, with U the
urgent level and 2\ :sup:`k` the power of two of section 6.1, and shifts in
place of division.

* The release allowance Ar is ((``TRN_RELEASE`` + 32) >> k) + 1, for the
  release limit and the code reload that follows.
* The window allowance Aw is (``TRN_LONGEST`` >> k) + 2.

The grant level is max(U - Ar - Aw, R - PULLIN - 1), and the revoke level is
U - Ar. At most floor(T / 2\ :sup:`k`) + 1 units accrue in T cycles, so a
window granted at the grant level is never revoked for refresh before its
longest-window count, at any rate and in post-change windows too, and the
debt is at most U when the controller resumes after a release or take-back.
This holds when U - Ar - Aw is at least R - PULLIN - 1, which firmware
ensures through POSTPONE and PULLIN. With the default registers, a typical
3200 MT/s timing set and tREFI 3.904 us, the grant level is 54 units at x1
and 36 at x4.

10.4.3 Window
~~~~~~~~~~~~~

While the grant is high the controller issues no command and no refresh, and
its debt grows. Admission goes on, firmware MR and DLYCMD commands wait, and
no idle entry is started. ``STATE.TRN_GRANT`` follows the grant.

The engine owns the command slots, the write data, the read data and the
delay-code port. It issues only MRW, MRR, MPC and CBT and never opens a bank.
It applies the read window rule of section 4.5 to its own reads, with RL and
PHY_RL of its own table: a burst whose phases are not all in by
``RD_WINDOW`` cycles after its nominal last phase fails its code, and the
engine then discards read phases until that deadline has passed before it
changes a code or releases. A missing or late burst therefore fails one code
and never stalls a sweep.

10.4.4 Release
~~~~~~~~~~~~~~

The engine releases by lowering ``trn_req_o``. It does so only when every
condition below holds in the first cycle in which ``trn_req_o`` is low.

* Every read it issued is in or past its deadline.
* The write data of every MPC write-FIFO has been sent.
* The DRAM is out of command-bus training.
* Every timing rule from its own commands allows any command at the first CK
  of that cycle.
* No delay-code request of the engine is pending and ``trn_tab_valid_o`` is
  low.

The grant falls in the cycle after the first cycle in which the controller
samples ``trn_req_i`` low, and the revoke falls with it. Let g be the first
cycle with the grant low. The controller then writes delay codes from the
shadow table of the active point and issues one MRW, in the order below.

1. The CA codes of indices 0 and 4, in that order.
2. An MRW of the descriptor register with the value in ``trn_desc_value_o``,
   no earlier than cycle g + 6. This takes the DRAM out of command-bus
   training, should a take-back or an engine reset have left it there.
3. The codes of indices 1, 2, 3, 5, 6 and 7, in index order.

The MRW of step 2 is the controller's first command after the window. Other
commands that carry no data may follow it at once. RD, WR and MRR follow only
once all eight codes are written, and no earlier than cycle g + 12, so no
read phase of the engine can be taken for the controller's data. Cycle g + 6
lies at least 24 CK after the engine's last command, so the engine's table
values of tMRW, tMRR, T_MPC and T_CBT must be at most 24 CK.

A firmware edit of the active point's delay codes therefore reaches the PHY
at the end of the next window as well as at the next load. The PHY holds the
table's codes whenever controller traffic runs, whatever the engine left in
it, so a swept code never meets controller traffic.

10.4.5 Revoke and take-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller raises ``trn_revoke_o`` in the cycle after any of the causes
below, and holds it until the grant falls.

.. table:: Revoke causes

   ==========================================  =====================================
   Cause                                       Seen in the cycle
   ==========================================  =====================================
   Debt at or above the revoke level           The debt reaches the level
   A change waits (section 10.4.1)             The request would be taken with no
                                               window
   A firmware MR command waits                 The write of MRCMD with GO completes
   The window has lasted ``TRN_LONGEST``       g0 + ``TRN_LONGEST`` - 1, where g0
   cycles                                      is the first cycle of the grant
   The enable of the window is cleared         The write of TRNCTL completes
   ==========================================  =====================================

The engine handles every revoke as a fast release. It issues nothing more
except what leaves the DRAM idle: in command-bus training it writes back the
CA codes it held at the window's start and issues the exit MRW. It then
releases as soon as the conditions of section 10.4.4 hold. The position of
its run is kept, and the code in progress is done again from its first
operation in the next window.

If ``trn_req_i`` is still high in cycle r + ``TRN_RELEASE``, where r is the
first cycle of the revoke, the controller takes the channel back. The grant
falls in the next cycle, which switches the command slots and the write and
read data at once, and the controller sets ``IRQ_STATUS.TRN_TIMEOUT``. A
``TRN_RELEASE`` of zero never expires. The controller then writes the codes
and the descriptor register as after a release, and grants again only once it
has sampled ``trn_req_i`` low.

The delay-code port belongs to the engine in every cycle with the grant high.
After the grant falls it stays with the engine while the engine's request is
high, up to and including the cycle of its acknowledge, and passes to the
controller in the cycle after. While the port is the engine's,
``ctl_phy_dly_ack`` is low, so a controller request is held and no
acknowledge reaches the wrong side. The engine raises no new delay-code
request once it has sampled the grant low.

The engine takes a fall of the grant while ``trn_req_o`` is high as a
take-back, also without a revoke (a controller reset). It issues nothing
more, completes a pending delay-code request, lowers ``trn_req_o`` and
``trn_tab_valid_o``, ends a run with result TAKEN, counts ``CNT_TAKEN`` and
sets ``IRQ_STATUS.TAKEN``, and ``TAKEN_CBT`` as well when the DRAM was in
command-bus training.

10.5 Post-change window
-----------------------

``trn_change_o`` pulses for one cycle when a change issues its final
descriptor write, with the new point already in ``trn_point_o``, and in the
cycle in which an aborted change resumes admission. ``trn_point_o`` changes
only at the load step of a change.

With ``TRNCTL.POST_EN`` set, a change that went through go offers the engine
one window between the end of its tFC wait and its resume. The controller
samples ``trn_req_i`` in the last cycle of the tFC wait. If it is high and has
been sampled low since the last grant fell, the controller pays refresh down
to the grant level (an exception to the urgent-only rule of section 6) and
grants. In that window the revoke causes are the refresh level, the longest
window and a clear of ``POST_EN``, because no change or firmware command can
wait during a change. After the release the controller writes the codes and
the descriptor register as in section 10.4.4, and it resumes admission
(step 9 of section 9.2) in the cycle after the grant falls, with its data
commands held as that section gives. If ``trn_req_i`` is low in that cycle, the change
resumes with no window. The engine raises ``trn_req_o`` in the cycle after a
pulse whenever tracking is enabled, so a tFC wait of 3 cycles or more always
finds the request.

A follower reports done only after its own post-change window, so firmware
sets ``TO_PEER`` above ``TRN_LONGEST`` + ``TRN_RELEASE`` + 64 cycles, or the
leader completes with DONE_LATE. Each instance of a pair runs its own
post-change window, and the leader's runs before it waits for the follower's
done.

10.6 Table-write port
---------------------

The engine holds ``trn_tab_idx_o`` and ``trn_tab_code_o`` stable while
``trn_tab_valid_o`` is high, until the cycle in which ``trn_tab_ready_i`` is
also high. In that cycle the code is written into field DLY of that index in
the shadow table of the point in ``trn_point_o``, and an APB read issued after
it returns the new code. Ready is low whenever the grant is low, so only the
active point's table is written, and only in a window. The engine writes a
result at the end of each kind of a run and at each tracking step, always
inside the window that produced it.

If an APB write of the same DLY field completes in the cycle of an engine
write, the engine's code is kept and the APB transfer completes without
error. An APB write of that field in any other cycle takes effect as usual,
and the later of the two writes holds.

10.7 Descriptor value in training
---------------------------------

The engine enters command-bus training with an MRW to ``trn_desc_addr_i`` of
``trn_desc_value_i`` OR ``MODE.CBT_SET`` and leaves it with an MRW of
``trn_desc_value_i`` unchanged. The controller issues no MRW while the grant
is high, so the value is the same at entry and exit. The engine changes no
bit that ``CBT_SET`` leaves clear, so the write-select and operating-select
bits stay as the controller last sent them. Firmware keeps the two select bit
positions of ``SPDESC`` clear in ``CBT_SET``, and the engine does not check
this.

10.8 Training commands
----------------------

Two command codes are issued only by the engine. MPC (code 14) carries its
operand in ``phy_cmd_mr_data`` and holds the CA bus for 4 CK. CBT (code 15)
carries a CA pattern in ``phy_cmd_addr`` bits [5:0] and holds the CA bus for
2 CK. Every other field of both is zero. The operand selects the MPC function
through the engine's ``MPC`` register, as listed below. The engine invents no
JEDEC encoding: the operands, the count-register addresses and the training
bits are register values that firmware loads.

.. table:: MPC functions

   ========================  ===========  ===============================================
   Function                  Operand      Data
   ========================  ===========  ===============================================
   Read DQ calibration       ``MPC.RDC``  BL16 read burst as RD (section 4.5)
   Write FIFO                ``MPC.WFF``  BL16 write data as WR (section 4.4), masks zero
   Read FIFO                 ``MPC.RFF``  BL16 read burst of the data last written
   Oscillator start          ``MPC.OSC``  None
   ========================  ===========  ===============================================

A CBT is answered with a burst in the shape of an MRR (section 4.5). Each
lane's echo of the pattern is in bits [5:0] of that lane's byte of the first
beat (bits [5:0] for lane 0, [13:8] for lane 1), and the other bits carry no
meaning. An MRR of an oscillator count register returns each lane's value in
that lane's byte of the first beat, so lane 0 is in bits [7:0] as section 4.5
gives for the controller.

The read DQ calibration data is 16 beats per lane. Beat b of lane l is 0xFF
when bit b of ``RDC_PAT`` is set and 0x00 when clear, XOR the lane's byte of
``RDC_INV``. Firmware loads the DRAM's pattern registers to match, for example
with the engine's MR list.

Read DQ calibration, read FIFO and CBT count as a BL16 RD, and write FIFO as
a BL16 WR, in every data-bus and turnaround rule of section 4.2. The rules below
bind as well. T_MPC, T_CBT and T_OSC are fields of the engine's table, and the
other names are those of section 4.2.

.. table:: Timing rules of the training commands

   ================================  ======================================  ================
   From                              To                                      Minimum gap
   ================================  ======================================  ================
   MPC, every function               MRW, CBT, MPC oscillator start, and     T_MPC
                                     every command that carries no data
   MPC oscillator start              MRR                                     T_OSC
   MPC oscillator start              MPC with data                           T_MPC
   CBT                               CBT, MRW                                T_CBT
   MRW                               MPC, CBT                                tMRW
   MRR                               MPC, CBT                                tMRR
   ================================  ======================================  ================

The states below also bind.

* MPC and CBT need every bank closed.
* Command-bus training starts with an MRW to the descriptor register whose
  value has a bit of ``CBT_SET`` set and ends with an MRW to it whose value
  has none. In training only CBT and MRW to the descriptor register are
  issued, and CBT is issued only in training.
* The oscillator counts for T_OSC after its start, and a start while it runs
  starts it again. Commands other than the count read may follow a start at
  the gaps above.
* CA codes take effect on the next command, so the engine writes the CA codes
  it held at entry back into the PHY before the exit MRW.

The engine takes RL, WL, PHY_RL, tCCD, tWTR, tRTW, tMRW and tMRR from its own
table of the point in ``trn_point_i``, which firmware loads with the values of
the controller's table of that point.

10.9 Registers
--------------

10.9.1 Access
~~~~~~~~~~~~~

The engine's APB4 slave has the rules of section 8.1. Every address not
listed below, including every address from 0x500 up, completes with PSLVERR
and no effect and sets ``IRQ_STATUS.APB_ERR``. A register written while a run
or a tracking pass is active is used from the engine's next read of it, and
the outcome of the sweep in progress is then free. The counters are 32 bits
and wrap.

10.9.2 Engine registers
~~~~~~~~~~~~~~~~~~~~~~~

The engine's registers are listed below. Index n of RESULT and FAIL is the
delay-code index, lane x 4 + kind.

.. table:: Engine registers

   ==============  ============  ====  ======================================================
   Offset          Name          Type  Fields
   ==============  ============  ====  ======================================================
   0x000           ID            RO    0x4C54_0100
   0x004           CTRL          RW    [0] START (write 1, reads 0), [1] STOP (write 1,
                                       reads 0), [4] TRACK_EN, [12:8] PROC_EN (bit 8 CA,
                                       9 read gate, 10 read DQ, 11 write DQ, 12 oscillator
                                       baseline, reset 0x1F)
   0x008           STATUS        RO    [0] RUN_BUSY, [1] REQ, [2] GRANT, [3] CBT (DRAM in
                                       command-bus training), [6:4] PROC (0 CA, 1 read
                                       gate, 2 read DQ, 3 write DQ, 4 oscillator baseline,
                                       5 tracking, 7 none), [9:8] POINT, [14:12] RESULT of
                                       the last run, [23:16] CODE of lane 0 in the sweep
   0x00C           FAIL          RO    [7:0] bit n set when code n found no passing code in
                                       the last run, [15:8] bit n set when the last
                                       tracking step of code n found none
   0x010 + 4k      SWEEP0..3     RW    Sweep of kind k: [7:0] FIRST (reset 0), [15:8] LAST
                                       (reset 255), [19:16] STEP (reset 1, 0 taken as 1)
   0x020           REPEAT        RW    [3:0] REPEATS per code (reset 4), [11:8] PASSES
                                       needed per code (reset 4). Zero is taken as 1, and
                                       PASSES above REPEATS as REPEATS
   0x024           INTERVAL      RW    [23:0] tracking interval, cycles (reset 65,536)
   0x028           SPAN          RW    [7:0] tracking span, codes each side (reset 4)
   0x02C           OSC           RW    [15:0] GAIN (signed), [20:16] SHIFT, [30:24] CLAMP
   0x030           MPC           RW    Operands: [7:0] RDC, [15:8] WFF, [23:16] RFF,
                                       [31:24] OSC
   0x034           MODE          RW    [7:0] CBT_SET, [15:8] OSC_LSB and [23:16] OSC_MSB
                                       count-register addresses
   0x038           MR_COUNT      RW    [3:0] entries of the MR list (0 to 8)
   0x03C           SEED          RW    [31:0] write FIFO data seed (reset 1, 0 taken as 1)
   0x040 + 4i      MR0..7        RW    MR list pair: [7:0] address, [15:8] value
   0x060           CBT_PAT       RW    CA patterns 0 to 3 in [5:0], [13:8], [21:16],
                                       [29:24]
   0x064           RDC_PAT       RW    [15:0] read DQ calibration level of beat b in bit b
   0x068           RDC_INV       RW    [7:0] lane 0 and [15:8] lane 1 inversion mask
   0x070           IRQ_STATUS    W1C   Sticky status bits (table below)
   0x074           IRQ_MASK      RW    Enable of each status bit
   0x080           CNT_WINDOW    RO    Windows granted
   0x084           CNT_TRACK     RO    Tracking passes finished
   0x088           CNT_TAKEN     RO    Take-backs
   0x08C           CNT_RDMISS    RO    Engine bursts not whole by their deadline
   0x090           RUN_CYCLES    RO    Cycles from START to the end of the last run
   0x0A0 + 4l      SUM0..1       RO    Running sums of lane l: [9:0] read DQ, [25:16] read
                                       gate, two's complement
   0x100 + 4n      RESULT0..7    RO    Last sweep of code n: [7:0] FIRST, [15:8] LAST,
                                       [23:16] CENTRE, [31:24] WIDTH (codes in the run,
                                       at most 255, 0 when none passed)
   0x120 + 8p +    BASE          RW    Oscillator baseline of point p, lane l: [15:0]
   4l                                  COUNT, [23:16] CODE (write DQ), [31] VALID
   0x140 + 4l      OSC_LAST0..1  RO    Last count of lane l: [15:0] COUNT, [31:24] STEP
                                       (signed)
   0x400 + 0x40p   Table p       RW    Engine table of point p (below)
   ==============  ============  ====  ======================================================

The sticky status bits are listed below. ``irq_o`` is the OR of the bits with
their masks.

.. table:: Engine IRQ_STATUS bits

   ===  ===========  =============================================================
   Bit  Name         Set when
   ===  ===========  =============================================================
   0    RUN_DONE     A run ended, with any result
   1    TRACK_DONE   A tracking pass ended
   8    RUN_FAIL     A run ended with result FAILED
   9    TRACK_FAIL   A tracking step found no passing code on a lane
   10   TAKEN        The channel was taken back from the engine
   11   TAKEN_CBT    It was taken back in command-bus training
   12   CHANGED      A change ended a run
   13   APB_ERR      An APB transfer got PSLVERR
   ===  ===========  =============================================================

The run results in ``STATUS.RESULT`` are listed below.

.. table:: Run results

   =====  =======  ===============================================================
   Value  Name     Meaning
   =====  =======  ===============================================================
   0      NONE     No run since reset
   1      DONE     Every enabled kind found a passing code on both lanes
   2      FAILED   Some kind found no passing code on a lane
   3      CHANGED  A change pulse arrived during the run
   4      STOPPED  Firmware wrote STOP
   5      TAKEN    The channel was taken back during the run
   =====  =======  ===============================================================

Each engine table holds the fields below, each in its own 32-bit register,
value in the low bits. Firmware writes RL to tMRR with the values of the
controller's table of the same point.

.. table:: Engine table fields (offset from the table base)

   ======  =======  =====  ===================================================
   Offset  Name     Bits   Meaning
   ======  =======  =====  ===================================================
   0x00    RL       12     Read latency, CK
   0x04    WL       12     Write latency, CK
   0x08    PHY_RL   4      PHY read latency, cycles
   0x0C    T_CCD    12     tCCD of BL16, CK
   0x10    T_WTR    12     tWTR, CK
   0x14    T_RTW    12     Read to write extra gap, CK
   0x18    T_MRW    12     MRW to any command, CK
   0x1C    T_MRR    12     MRR to any command, CK
   0x20    T_MPC    12     MPC to the commands of section 10.8, CK
   0x24    T_CBT    12     CBT to CBT or MRW, CK
   0x28    T_OSC    16     Oscillator start to count read, CK
   ======  =======  =====  ===================================================

10.9.3 Controller registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller's TRNCTL, TRN_LONGEST and TRN_RELEASE registers, the
``STATE.TRN_GRANT`` bit and the ``IRQ_STATUS.TRN_TIMEOUT`` error bit are listed
in section 8.2. TRNCTL resets to zero, so no window is granted until firmware
enables one.

10.10 Procedures
----------------

10.10.1 Runs
~~~~~~~~~~~~

A write of ``CTRL.START`` while no run is busy starts a run of the point in
``trn_point_i``, and a START while a run is busy is ignored. The run first
writes the MR list (MR0 up to ``MR_COUNT`` entries) with MRW, at the start of
its first window, and then trains the kinds enabled in ``PROC_EN`` in the
order CA, read gate, read DQ, write DQ and oscillator baseline. The engine
requests a window whenever the run has work and keeps each window until the
run ends or a revoke comes. Each later window resumes at the saved position.

A run ends when its last kind is done (result DONE or FAILED), at a change
pulse, also between windows (CHANGED), at a write of ``CTRL.STOP`` (STOPPED),
or at a take-back (TAKEN). A STOP in a window is handled as a revoke. Every
end sets ``RUN_DONE``, and ``RUN_CYCLES`` then holds the cycles from the
START write to the end. Codes already written stay in the table and in the
RESULT registers. ``FAIL[7:0]`` clears at START.

10.10.2 Sweeps
~~~~~~~~~~~~~~

The codes of a sweep of kind k are ``SWEEP``\ k.FIRST, FIRST + STEP and so on
up to LAST, with no wrap past 255. Both lanes take the same code, and each
lane is judged on its own. At each code the engine writes the code of the
kind into the PHY for both lanes and issues ``REPEATS`` operations back to
back at the gaps of its table. The code passes on a lane when at least
``PASSES`` of them pass on it. The next code is written only once every
return of the current code is in or past its deadline.

The result of a lane is the longest run of consecutive passing codes of the
sweep, and the first such run when two are equally long. FIRST and LAST are
its edges, CENTRE is (FIRST + LAST) >> 1 and WIDTH its number of codes. At
the end of the kind, the engine writes CENTRE into the PHY and into the table
for each lane with a passing code. For a lane with none it writes back into
the PHY the code held at the kind's start, leaves the table, and sets the
lane's bit in ``FAIL[7:0]``, and the run will end with FAILED. The RESULT
register of the code is written in both cases.

The pass rule of each kind is listed below. A burst is on time when its first
phase arrives at the nominal cycle and phase of section 4.5, computed with the
engine's table, and its phases follow without a gap. A CBT echo has the
timing of an MRR.

.. table:: Pass rules

   ==========  ============================================  =============================================
   Kind        Operation at each repeat r                    Passes on a lane when
   ==========  ============================================  =============================================
   CA          CBT with pattern r mod 4 of ``CBT_PAT``       The echo is on time and the lane's echo bits
                                                             equal the pattern
   Read gate   MPC read DQ calibration                       The burst is on time and the lane's 16 bytes
                                                             equal the calibration data (section 10.8)
   Read DQ     MPC read DQ calibration                       As for read gate
   Write DQ    MPC write FIFO with 16 beats of new data,     The read-back burst is on time and the lane's
               then MPC read FIFO                            16 bytes equal those written
   ==========  ============================================  =============================================

The CA sweep runs in command-bus training. The engine enters it at the start
of each window of the kind and, before the exit MRW, writes back the CA codes
of both lanes that the PHY held at the window's start. The read gate sweep
runs with the read DQ codes of the table, the read DQ sweep with the read
gate codes of the table or of this run, and the write DQ sweep with both read
codes so set.

The write FIFO data comes from a 32-bit LFSR with the polynomial x^32 + x^22
+ x^2 + x + 1, seeded with ``SEED`` at the start of the run and advanced once
per phase. The data of a phase is the state after its step.

10.10.3 Oscillator baseline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the write DQ codes at their centres, the engine issues MPC oscillator
start, waits T_OSC, and issues MRR of ``MODE.OSC_LSB`` and then of
``MODE.OSC_MSB``. The count of lane l is its MSB byte x 256 plus its LSB
byte. The engine stores into ``BASE`` of the point and lane the count, the
lane's write DQ code in the PHY and VALID, and into ``OSC_LAST`` the count
with a step of zero. A count read whose burst is not on time leaves the
baseline, sets the FAIL bit of the lane's write DQ code and ends the run with
FAILED. BASE is writable, so firmware can save and restore baselines.

10.10.4 Tracking
~~~~~~~~~~~~~~~~

With ``CTRL.TRACK_EN`` set and no run busy, a tracking pass of the active
point starts ``INTERVAL`` cycles after the end of the previous pass or after
TRACK_EN was set, and at once after a change pulse. A pass has three steps in
the order read gate, read DQ, and oscillator with write DQ. Outside a
post-change window each step takes a window of its own and the engine
releases after it. In a post-change window the engine runs the whole pass.
Each step starts by reading the codes of its kind for both lanes from the PHY.
A change pulse ends a pass in progress and starts a new one.

A read gate or read DQ step centres lane l on s = c + D, where c is the code
read from the PHY and D the drift offset of section 10.10.5, limited to the
kind's range. Sweep position i runs from -``SPAN`` to +``SPAN`` in steps of
one, and lane l then takes code s + i. A position outside FIRST to LAST of
the kind is not tested on that lane, and every lane is judged as in a run.
The new code of a lane is the CENTRE of its longest passing run, so a run
that reaches an end of the sweep counts that end as its edge. The engine
writes the new code into the PHY, the table and RESULT. A lane with no
passing code gets c written back into the PHY, its table code is left, its
bit in ``FAIL[15:8]`` is set together with ``IRQ_STATUS.TRACK_FAIL``, and
its running sum is left. A passing step clears its FAIL bit.

The write DQ step runs the oscillator as in section 10.10.3. For each lane
whose baseline of the point is VALID, the step is ((count - COUNT) x GAIN)
>>> SHIFT, taken without overflow and limited to -CLAMP to +CLAMP, and the
new code is CODE + step, limited to 0 to 255. The code is written into the
PHY and the table, and the count and step into ``OSC_LAST``. Because every
step starts from the baseline code, errors do not accumulate. A lane with no
valid baseline keeps its code.

A pass that ends sets ``TRACK_DONE`` and counts ``CNT_TRACK``. With the
default registers each step of a pass fits a window of 256 cycles at
3200 MT/s.

10.10.5 Drift while away
~~~~~~~~~~~~~~~~~~~~~~~~

The engine keeps a running sum per lane for read gate and for read DQ, in
10-bit two's complement that saturates at -512 and 511. Every passing read
gate or read DQ step adds the new code minus s to the sum of its kind and
lane. The engine also keeps a snapshot of the sums per point, each with a
valid bit, and its own point, which it takes from ``trn_point_i`` when it
leaves reset.

At a change pulse that shows a point other than its own, the engine stores
the sums as the snapshot of its old point and takes the new point. The first
read gate step and the first read DQ step of each lane at the new point then
use D = sum - snapshot of the new point, or zero when that snapshot is not
valid. Every later step, and every step after a run of the point, uses zero.
Reset clears the sums and the valid bits.

10.11 Corner cases
------------------

The outcome of each corner case is listed below.

.. table:: Engine corner cases

   ==========================================  ==============================================================
   Case                                        Outcome
   ==========================================  ==============================================================
   A read gate code that loses the burst or    The code fails on the lane. The engine discards read phases
   shifts it late                              until the burst's deadline before it writes the next code or
                                               releases, so no late phase reaches the controller and the
                                               controller sees no RD_MISSING or RD_UNEXPECTED. A burst not
                                               whole by its deadline counts in ``CNT_RDMISS``
   Revoke during command-bus training          The engine issues no further CBT, writes back the CA codes
                                               of the window's start, issues the exit MRW and releases after
                                               tMRW. The next window enters training again and resumes at the
                                               code in progress
   A change request meets a window in any      Revoke, fast release, code reload and descriptor write, then
   procedure                                   the change. A run ends with CHANGED at the change pulse, and a
                                               tracking pass starts again after it
   A return to a point after a long stay       The first read-side steps at the point start from the table
   elsewhere                                   code plus the change of the sums (section 10.10.5)
   Refresh at x4 under full load with windows  Each grant waits for the pay-down to the grant level. No window
   requested                                   is revoked for refresh before ``TRN_LONGEST``, and the debt
                                               never passes POSTPONE
   A change during a full run, between         The run ends with CHANGED at the pulse. The codes it wrote stay
   windows                                     in the old point's table
   Engine reset during a window                ``trn_req_o`` falls and the engine's slots carry NOP from the
                                               cycle after the first low sample, and a pending delay-code
                                               request is withdrawn, which the PHY accepts as in a controller
                                               reset. The controller sees a release, reloads the codes and
                                               writes the descriptor register, which ends command-bus
                                               training. Late read phases of the engine reach the controller
                                               before its first read, and each sets RD_UNEXPECTED. The run is
                                               lost with every engine register
   Controller reset during a window            The grant falls, and the engine takes it as a take-back (section
                                               10.4.5) with result TAKEN. The controller initializes the DRAM
                                               again, and firmware starts a new run after it
   The longest-window count expires            Revoke in cycle g0 + ``TRN_LONGEST``, fast release, and the run
                                               resumes in the next window
   An engine that does not release             Take-back in cycle r + ``TRN_RELEASE`` + 1, TRN_TIMEOUT set,
                                               the delay-code port handed over only after the engine's pending
                                               acknowledge, codes reloaded and the descriptor written, and no
                                               grant until ``trn_req`` has been low. Late read phases of the
                                               engine set RD_UNEXPECTED as in an engine reset
   Take-back during command-bus training       As above. The descriptor write takes the DRAM out of training
                                               after the CA codes are reloaded, so controller traffic is
                                               correct. The engine sets TAKEN_CBT and ends the run with
                                               TAKEN. Firmware starts a new run, CA included, because the CA
                                               sweep of that run is lost
   An APB write of a code the engine writes    The engine's code is kept when both complete in one cycle, and
                                               otherwise the later write holds (section 10.6)
   Tracking at the edge of the eye             The sweep is limited to the kind's range and the run is centred
                                               with the sweep's end as its edge, so the code moves inwards. A
                                               step with no passing code leaves the code and raises TRACK_FAIL
   Post-change windows in both instances       Each instance runs its own window. The leader's wait for done
   while the leader waits for the follower's   runs from go as before, so TO_PEER must cover the follower's
   done                                        window (section 10.5)
   ==========================================  ==============================================================

10.12 Change overhead with the engine
-------------------------------------

The controller's overhead of a change stays at most 64 cycles when a window
is open at the request and when a post-change window is held. It is measured
as in the testbench document, section 4.2, with the additions below.

* The engine's reads in flight at the revoke count as drained work, so the
  window of the measurement starts no earlier than their last data phase at
  the PHY pins.
* The gaps that follow the engine's commands, and the refresh before a
  post-change grant, are taken out by the rules of the channel trace like
  those of the change's own commands.
* The time from the first cycle of a post-change grant to the first cycle
  with ``trn_req`` low is taken out and reported beside the overhead as the
  engine's time.

The budget below holds the allowances of a change, including the two rows
of the engine. A window open at the request replaces the row of the stop and
the drain detection, so the sums are 50 cycles with no window, 60 with a
window open at the request, 54 with a post-change window and 64 with both.

.. table:: Change overhead budget

   ===========================================================  ======
   Step                                                         Cycles
   ===========================================================  ======
   Request synchronizer and accept                              4
   Stop admission and drain detection                           4
   PREA, MR writes, SRE and PDE beyond their timings            8
   Peer park and go                                             4
   PMIC handshake synchronizers                                 6
   Clock handshake synchronizers                                6
   Timing set and eight delay codes                             10
   PDX, SRX and switch list beyond their timings                4
   Resume and status                                            4
   Window open at the request: revoke, fast release with the    14
   exit from command-bus training, grant fall, CA pair and
   descriptor write, in place of the stop and drain row
   Post-change window: grant at the end of tFC and resume       4
   after the release
   ===========================================================  ======
