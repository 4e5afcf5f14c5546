=======================
Testbench device models
=======================

The testbench surrounds each ``lx_dmc`` with behavioral models of the devices
outside it: a channel model on the PHY pins, a PMIC model and a clock-controller
model that also generates ``clk``. Their timing values, codes and mode-register
lists come from one package, ``lx_tb_points_pkg``, which the firmware
programming in the tests also reads, so the controller's tables and the models'
expectations cannot drift apart. The models are listed in
``dv/models/models.f`` and need ``rtl/lx_pkg.sv`` ahead of them.

The models never read the controller's registers. Each one checks what it sees
at its pins against its own tables, prints every violation as a line starting
with ``%Error:`` and counts it on its ``error_count`` output. A test must read
the counts at the end and fail when any is non-zero. ``$error`` is not used
because Verilator stops at the first one.

1. Channel model
================

``lx_chan_model`` stands for the PHY and one LPDDR4X x16 channel of eight banks.
It decodes the four command slots of every cycle, checks each command, stores
write data, returns read and MRR data, holds the mode registers of both set
points and the eight PHY delay codes, and tracks refresh debt.

1.1 Ports
---------

The PHY pins carry the names and widths of the ``lx_dmc`` ports, so the model
connects by name. The ports are listed below.

.. table:: Channel model ports

   ======================  ===  =====================================================
   Port                    Dir  Meaning
   ======================  ===  =====================================================
   ``clk``                 in   Controller clock, the same net as the controller's
   ``rst_n``               in   Controller reset, used only by the delay-code port
   ``phy_cmd*``            in   Command slots
   ``phy_wrdata*``         in   Write data, enable and mask
   ``phy_rddata*``         out  Read data and valid
   ``phy_dram_reset_n``    in   DRAM reset pin
   ``clock_ack``           in   Clock-controller acknowledge (``clkc_ack_i``)
   ``phy_dly_*``           \-   Delay-code port, PHY side
   ``error_count``         out  Violations seen so far
   ``refresh_debt``        out  Refresh debt in per-bank units
   ``running_point``       out  Point whose clock period is measured, -1 for none
   ``power_state``         out  Power state as issued (``lx_pwr_e``)
   ``fsp_op``, ``fsp_wr``  out  Operating and write set points
   ======================  ===  =====================================================

The parameters are ``NAME`` (message prefix) and ``ROW_W`` (row address width,
16 by default).

1.2 Time base
-------------

All inputs are sampled at the rising edge that closes their cycle. A command in
slot p of cycle c starts at CK 4c + p. The model measures the period between
rising edges and takes tCK as a quarter of it. The measured period selects the
running point when it is within 1 % of a point's period. Every rule is
converted at each command with the measured tCK as max(ceil(ns / tCK), nCK),
so a controller that runs the timings of one point on the clock of another is
caught. A test can replace one field of one point's table with
``set_timing(point, index, value)`` of ``lx_tb_points_pkg``, and both the
firmware's table writes and the model's checks then use that value.

A gap that spans a clock change is counted in CK of two different clocks. Such
a gap is accepted when it holds either in CK or in elapsed time at the new tCK.
The clock only changes while the channel is parked, so only self-refresh and
power-down gaps are affected.

Nothing is checked until the reset pin has been seen low once, because
Verilator starts the design with random values. While the pin is low, every
command is a violation, and the bank state, the mode registers, the pending
data and the power state are cleared. After the pin rises the channel is in
power-down, and the first command must be PDX.

1.3 Command checks
------------------

Every command is checked against every earlier command with the rules below.
Each check prints the time, the command, the rule, the required gap and the
gap seen.

.. table:: Checks made on each command

   ============================  ===========================================================
   Check                         Rule
   ============================  ===========================================================
   CA bus                        A command starts after the CA time of the one before
   Pair timings                  Every row of the command timing rules, including tPPD,
                                 REFPB to ACT of another bank, the turnarounds, and tFAW
                                 over the last four ACT
   Set-point switch              tFC from an MRW that changes the operating set point to
                                 the next command
   Bank state                    ACT to a closed bank, RD, WR and PRE to an open one,
                                 REFPB to a closed bank, REFAB, MRW, MRR and SRE with every
                                 bank closed
   Power state                   Only PDX in power-down and self-refresh power-down, only
                                 PDE and SRX in self-refresh, no PDX or SRX when active
   Refresh around self-refresh   At least one REFAB, or a REFPB to each bank, between an
                                 SRX and the next SRE
   Column                        Column below 1024 and aligned to the burst, masked writes
                                 BL16 only
   Data bus                      No CK on which a read and a write would both drive DQ
   Reset                         No command while the reset pin is low, PDX first after
                                 its release
   Clock change                  CKE low from a PDE for tCKELCK of the old clock before a
                                 clock change, no acknowledge sampled before the new clock
                                 runs, and tCKCKEH of the new clock from the acknowledge to
                                 the next PDX
   ============================  ===========================================================

The rule that REFPB of bank b keeps away any command to bank b for tRFCpb is
applied to ACT, RD, WR, PRE and REFPB of that bank and to every all-bank command
(PREA, REFAB, SRE, MRW and MRR). PRE of any bank holds REFAB, SRE, MRW and MRR
for tRPpb.

The clock-controller model changes the period only at a rising edge, so the
change instant is the first rising edge of the new period. tCKCKEH is counted
from the start of the first cycle in which ``clock_ack`` is sampled high, as
the controller counts it, and an acknowledge that is sampled before the change
instant is a violation. Both gaps are counted in CK at the pins, and the PHY
command delay that firmware adds to T_CKELCK is not part of the check. A clock
change while CKE is high (active or self-refresh) is also a violation. A
change while the reset pin is low is not checked.

1.4 Write and read data
-----------------------

A WR in slot p of cycle c expects its data from cycle c + 2 + (p + WL) div 4,
phase (p + WL) mod 4, for BL/2 phases. ``phy_wrdata_en`` must be set on exactly
these phases. A set enable on any other phase, a clear enable on an expected
phase and a non-zero mask of an unmasked write are violations. Masked bytes are
not written. Data is stored per 16-bit word, keyed by bank, open row and
column, and words never written read as zero.

A RD in slot p of cycle c returns its data from cycle
c + PHY_RL + (p + RL) div 4, phase (p + RL) mod 4, for BL/2 phases, with RL
and PHY_RL of the running point. The data is taken from the array after every
write whose data reached the DRAM before the read's data, as in the device.
MRR returns like a BL16
read, with the register value in bits [7:0] of the first phase and zero
elsewhere.

1.5 Mode registers
------------------

The model holds 256 registers for each of the two set points. The descriptor
register is named by ``set_spdesc`` (address 13, write select bit 6 and
operating select bit 7 by default). An MRW to it updates both selects, and any
other MRW writes the set that the write select names. MRR reads the same set.

On every ACT, RD and WR the operating set must hold every pre-stage and switch
value of the running point. A mismatch is reported with the point whose value
was found. The check can be turned off with ``set_mr_check(0)``, for example
while a test writes list registers through ``MRCMD``.

1.6 Delay codes
---------------

A delay-code request is acknowledged one to three cycles after ``phy_dly_req``
is first seen high, drawn at random, and the range is set with
``set_dly_delay``. The acknowledge lasts one cycle and carries the read code in
``phy_dly_rdata``. A change of index, direction or write value while the
request waits, or a request withdrawn before its acknowledge, is a violation.
The sample taken in the acknowledge cycle is ignored, so the next request is
taken from the cycle after.

A reset of the controller may withdraw a request at any point, because every
unit returns to its reset state. A request that falls while ``rst_n`` is low,
or at the first sample after ``rst_n`` was low, is therefore dropped without a
violation, and the model prints a note and counts it in ``dly_withdrawn``. No
request is taken while ``rst_n`` is low.

Read data, MRR data included, is inverted whenever the eight loaded codes differ
from the running point's codes.

1.7 Refresh debt
----------------

``start_refresh`` starts the debt at zero and must be called when ``INIT_DONE``
is seen. One unit is added every tREFI >> (3 + log2 of the rate multiplier)
cycles, with tREFI in cycles of the running point, except in self-refresh. A
REFPB costs one unit and a REFAB eight, but a refresh earns no credit below
the pull-in limit, so the debt becomes max(debt - cost, min(debt, -PULLIN)).
The interval timer is cleared at SRE and at SRX, so the partial interval at
entry is dropped and the debt is carried unchanged through self-refresh and
self-refresh power-down. ``set_refresh`` gives the rate code, the postpone and
pull-in limits and a slack. The slack (1 unit by default) allows for the phase
difference between the model's timer and the controller's. A debt above the
postpone limit plus the slack, or below minus the pull-in limit minus the
slack, is reported once per excursion. A refresh that would have taken the
debt below minus the pull-in limit minus the slack by its full cost is
reported, unless the SRX-to-SRE rule of interface specification section 4.2
still needs it (a REFAB, or a REFPB to a bank not yet refreshed since the last
SRX). A reset of the DRAM stops the count.
``clear_debt_extremes`` starts a new record of the highest and lowest debt,
which are read from ``debt_max`` and ``debt_min``.

1.8 Fault injection
-------------------

The functions below change the next read bursts for the error tests. Several
calls queue up.

.. table:: Read faults

   ============================  ==================================================
   Function                      Effect
   ============================  ==================================================
   ``inject_read_missing()``     The next burst returns no data
   ``inject_read_late(cycles)``  The next burst returns ``cycles`` late (10 by
                                 default, two past the read window)
   ``inject_read_stray()``       One valid phase (0xDEADBEEF) in the first cycle
                                 with no read pending in the model
   ============================  ==================================================

A late burst that lands on the phases of a later burst pushes the later phases
back. A test of late data should issue no other read in the window.

1.9 Measurements
----------------

Between ``window_start`` and ``window_stop`` the model counts the CK with a
write phase at ``phy_wrdata_en`` or a read phase at ``phy_rddata_valid`` and
the number and times of ACT commands. ``utilization()`` is the busy CK over all
CK of the window, and ``mean_act_gap_ck()`` and ``mean_act_gap_ns()`` give the
mean gap from the first to the last ACT.

With ``trace_enable(1)`` every command is recorded with its time, CK, fields
and its mandated gap. The mandated gap is how far the earliest legal start,
from every rule and the CA time of the command before, lies after the start of
the command before. ``mandated_gap_ns(start_ns, stop_ns)`` sums it over the
consecutive pairs that both start inside the window. This is the DRAM's share
of a change sequence, REFAB catch-up and tFC included, and the overhead
measurement subtracts it.

The trace also records the settling waits of every clock change in
``settle_log``, with ``settle_size()`` entries. One runs from the last PDE to
the change and the other from the acknowledge to the next PDX, each cut off at
tCKELCK or tCKCKEH.

1.10 Control functions
----------------------

The model is controlled through functions called by hierarchical reference.
Settings take effect at once and may be called at time zero. The remaining
functions are listed below.

.. table:: Other channel model functions

   ====================================  ==============================================
   Function                              Purpose
   ====================================  ==============================================
   ``stop_refresh()``                    Stop the debt count
   ``peek_word``, ``poke_word``          Backdoor access by bank, row and column
   ``peek_dly(index)``                   Loaded delay code
   ``peek_mr(set, addr)``                Mode register of one set point
   ``command_count(cmd)``                Commands of one kind since time zero
   ``power_cycles(state)``,              Cycles spent in a power state and entries
   ``power_entries(state)``              into it since time zero
   ``trace_clear``, ``trace_size``,      Trace access and listing
   ``trace_entry``, ``trace_print``
   ``busy_ck``, ``window_ck``,           Raw figures of the window
   ``act_count``
   ``set_print_limit(n)``                Errors printed before counting silently (50)
   ``set_verbose(1)``                    Print every command and clock change
   ====================================  ==============================================

2. Operating point tables
=========================

``lx_tb_points_pkg`` holds the team's tables for the four points. ``tim_reg``
converts one entry to its register value, ``point_timing`` and ``point_table``
return the ``lx_pkg`` structures, and ``table_word`` returns the 32-bit word of
any table offset that ``table_offset_valid`` accepts.

2.1 Timings
-----------

Each timing has a value in ns and a minimum in nCK, the same at every point
except RL, WL and PHY_RL. The register value is max(ceil(ns / tCK), nCK).
PHY_RL is given in controller cycles, and T_REFI is converted to controller
cycles and rounded down. The values and the resulting register contents are
listed below.

.. table:: Timing table and register values

   ==========  ======  ====  ==========  ==========  =========  =========
   Timing      ns      nCK   3200 MT/s   1600 MT/s   800 MT/s   400 MT/s
   ==========  ======  ====  ==========  ==========  =========  =========
   tRCD        18      4     29          15          8          4
   tRPpb       18      4     29          15          8          4
   tRPab       21      4     34          17          9          5
   tRAS        42      3     68          34          17         9
   tRRD        10      4     16          8           4          4
   tFAW        40      0     64          32          16         8
   tPPD        0       4     4           4           4          4
   tCCD        0       8     8           8           8          8
   tCCDMW      0       32    32          32          32         32
   tWTR        10      8     16          8           8          8
   tRTW        0       2     2           2           2          2
   tRTP        7.5     8     12          8           8          8
   tWR         18      6     29          15          8          6
   tRFCpb      140     0     224         112         56         28
   tRFCab      280     0     448         224         112        56
   tPBR2PBR    90      0     144         72          36         18
   tMRW        10      10    16          10          10         10
   tMRR        0       8     8           8           8          8
   tXP         7.5     5     12          6           5          5
   tCKE        7.5     4     12          6           4          4
   tSR         15      3     24          12          6          3
   tXSR        287.5   2     460         230         115        58
   tFC         250     0     400         200         100        50
   tCKELCK     5       5     8           5           5          5
   tCKCKEH     1.75    3     3           3           3          3
   RL          \-      \-    28          14          10         6
   WL          \-      \-    14          8           6          4
   PHY_RL      \-      \-    3           3           2          2
   tREFI       3904    0     1561        780         390        195
   ==========  ======  ====  ==========  ==========  =========  =========

Firmware writes T_CKELCK as tCKELCK plus the PHY command delay of 8 CK
(``PHY_CMD_DELAY_CK``), which is the lead of two cycles that the channel
model's command path has over its write data (``PHY_CMD_LEAD``). The four
tables therefore hold 16, 13, 13 and 13. T_CKCKEH holds tCKCKEH as listed.

2.2 Codes and mode registers
----------------------------

The codes of each point are listed below. PMIC codes count 10 mV steps, and a
code allows the clock of every point whose code is at or below it.

.. table:: Codes per point

   =====  ==========  =========  ===========  ======================================
   Point  ``clk``     PMIC code  Clock code   Delay codes 0 to 7
   =====  ==========  =========  ===========  ======================================
   0      400 MHz     0x4B       0xA0         18 1D 22 27 2C 31 36 3B
   1      200 MHz     0x46       0xA1         58 5D 62 67 6C 71 76 7B
   2      100 MHz     0x41       0xA2         98 9D A2 A7 AC B1 B6 BB
   3      50 MHz      0x3C       0xA3         D8 DD E2 E7 EC F1 F6 FB
   =====  ==========  =========  ===========  ======================================

Every point has six pre-stage pairs and two switch pairs. Each value differs
between points, so a set point shows which point wrote it. The values are
listed below.

.. table:: Mode-register lists

   ========  =======  ========  ========  ========  ========
   List      Address  Point 0   Point 1   Point 2   Point 3
   ========  =======  ========  ========  ========  ========
   Pre       1        0x56      0x46      0x36      0x26
   Pre       2        0x2D      0x1B      0x12      0x09
   Pre       3        0x31      0x32      0x33      0x34
   Pre       11       0x44      0x33      0x22      0x11
   Pre       12       0x4D      0x4E      0x4F      0x50
   Pre       14       0x5A      0x5B      0x5C      0x5D
   Switch    22       0x06      0x05      0x04      0x03
   Switch    23       0x80      0x40      0x20      0x10
   ========  =======  ========  ========  ========  ========

3. PMIC model
=============

``lx_pmic_model`` answers the four-phase voltage request and drives the
voltage code. Its ports are listed below.

.. table:: PMIC model ports

   ===============  ===  ================================================
   Port             Dir  Meaning
   ===============  ===  ================================================
   ``clk``          in   Clock, for the speed check and the stability check
   ``req``          in   Request (``pmic_req_o``)
   ``vsel``         in   Requested code (``pmic_vsel_o``)
   ``ack``          out  Acknowledge
   ``nack``         out  Negative acknowledge
   ``vcode``        out  Present voltage code
   ``error_count``  out  Violations seen so far
   ===============  ===  ================================================

Each request takes the next planned answer from ``push_answer(kind, delay_ns,
late)``, or the default of ``set_default(kind, delay_ns)`` (ack after 2000 ns)
when none is planned. The answer kinds are ``ANSWER_ACK``, ``ANSWER_NACK`` and
``ANSWER_NONE``. An ack sets ``vcode`` to the requested code. The answer is
held until the request falls and released 5 ns later (``set_release``). A
request withdrawn before its answer gets none and leaves the code unchanged,
unless the plan is marked late. A late answer is given at its delay whatever
the request does. A late ack applies the code, and a late answer that finds
the request low is held for 200 ns (``set_late_hold``). A code that belongs
to no point and a change of ``vsel`` while the request waits are violations.

With the speed check on (the default, ``set_clock_check``), a clock period
shorter than the fastest clock the present code allows is reported once per
excursion. ``set_boot(code)`` sets the boot voltage, which is point 0's code by
default (``BOOT_CODE``). ``busy_ns(start_ns, stop_ns)`` returns the time from
request to answer that falls inside a window, for the overhead measurement.

4. Clock-controller model
=========================

``lx_clkc_model`` generates ``clk`` and answers the four-phase clock request in
the same way as the PMIC model. Its ports are listed below.

.. table:: Clock-controller model ports

   ===============  ===  ================================================
   Port             Dir  Meaning
   ===============  ===  ================================================
   ``clk``          out  Controller clock
   ``req``          in   Request (``clkc_req_o``)
   ``sel``          in   Requested select code (``clkc_sel_o``)
   ``ack``          out  Acknowledge
   ``nack``         out  Negative acknowledge
   ``sel_code``     out  Present select code
   ``error_count``  out  Violations seen so far
   ===============  ===  ================================================

The delay of an answer is the lock time, 500 ns by default. An ack changes the
period, which takes effect at the next rising edge, so every period between
two rising edges belongs to one select code. The acknowledge rises just after
that edge, so the new clock runs for a whole period before the requester
first samples the acknowledge high. A nack is given at
the end of the delay. A code that belongs to no point is reported and answered
with nack. ``set_boot(code)`` sets the clock before reset
is released and takes effect at the next rising edge. The boot clock is
point 0's by default (``BOOT_SEL``). ``busy_ns`` is as in the PMIC model.

5. Limitations
==============

The models leave out the behaviour below.

* Memory contents survive a DRAM reset and refresh is not needed to keep them.
* Every mode-register address has one copy per set point, and MRR reads the set
  named by the write select.
* Only read data is corrupted by wrong delay codes. Write data is stored as
  received.
* Commands are timed at the pins. The PHY command delay shows only in the
  write-data lead and in T_CKELCK.
* The CA encoding, ODT, ZQ calibration and training are not modelled, and no
  rule outside the command timing and clock-change rules is checked.
* CK are counted in 32 bits, which covers about 1.3 s of simulated time at
  3200 MT/s.
