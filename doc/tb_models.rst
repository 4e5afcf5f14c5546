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

The channel model's training features, for the training engine, sit in
``lx_chan_train``, which the channel model instantiates as ``u_train``. Its
functions are called as ``u_chan.u_train.<function>``. With its eyes off, the
default, the channel model behaves as it did before the engine existed.

1. Channel model
================

``lx_chan_model`` stands for the PHY and one LPDDR4X x16 channel of eight banks.
It decodes the four command slots of every cycle, checks each command, stores
write data, returns read and MRR data, holds the mode registers of both set
points and the eight PHY delay codes, and tracks refresh debt. It also runs
the training engine's MPC and CBT commands, the DQS oscillator and a data eye
per delay code that drifts over time (sections 1.11 to 1.13).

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
   ``trn_grant``           in   Window grant (``trn_grant_o``). The commands of a
                                cycle sampled with it high are the engine's. Low
                                when left unconnected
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
caught.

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

With the eyes off, read data, MRR data and every engine burst included, is
inverted whenever the eight loaded codes differ from the running point's
codes. With the eyes on, the rules of section 1.11 apply instead.

1.7 Refresh debt
----------------

``start_refresh`` starts the debt at zero and must be called when ``INIT_DONE``
is seen. One unit is added every tREFI >> (3 + log2 of the rate multiplier)
cycles, with tREFI in cycles of the running point, except in self-refresh. A
REFPB pays one unit and a REFAB eight. The interval timer is cleared at SRE and
at SRX, so the partial interval at entry is dropped and the debt is carried
unchanged through self-refresh and self-refresh power-down. ``set_refresh`` gives the rate code, the postpone and pull-in limits
and a slack. The slack (1 unit by default) allows for the phase difference
between the model's timer and the controller's. A debt above the postpone limit
plus the slack, or below minus the pull-in limit minus the slack, is reported
once per excursion. A reset of the DRAM stops the count.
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

1.11 Eyes and drift
-------------------

Each delay-code index of each point has an eye, a centre and a half-width in
codes. A loaded code c is inside when centre + drift - half-width <= c <=
centre + drift + half-width, with the eye of the running point. The eyes are
judged once per command, with the codes loaded at the command. They are
switched on with ``set_eyes(1)``.

The default eyes are listed below as centre and half-width. Each lies inside
codes 8 to 247, so 8 codes of drift stay in the code range, and the team's
initial CA and read DQ codes (section 2.2) lie inside their eyes, because the
entry to command-bus training and the read gate sweep run on them.
``set_eye(point, index, centre, half_width)`` changes one.

.. table:: Default eyes

   =====  =======  =======  =======  =======  =======  =======  =======  =======
   Point  0 CA     1 WDQ    2 RDQ    3 Gate   4 CA     5 WDQ    6 RDQ    7 Gate
   =====  =======  =======  =======  =======  =======  =======  =======  =======
   0      27, 8    34, 6    30, 6    43, 5    41, 8    44, 6    58, 6    55, 5
   1      91, 10   98, 8    94, 8    107, 7   105, 10  108, 8   122, 8   119, 7
   2      155, 12  162, 10  158, 10  171, 9   169, 12  172, 10  186, 10  183, 9
   3      219, 14  226, 12  222, 12  235, 11  233, 14  233, 12  235, 12  236, 11
   =====  =======  =======  =======  =======  =======  =======  =======  =======

The drift is a number of codes that follows a profile over simulated time. It
is the same at every point, so a long stay at one point leaves the eyes of
the others moved by the drift of that time. It moves the write DQ, read DQ
and read gate eyes by the drift times a scale per kind (1 by default), and
never the CA eyes. A profile is a list of segments, each a length in ns and a
rate in codes per us, a rate of zero holding the drift. After the last
segment the drift holds, or the list starts again with repeat set. The
largest drift of the model is a triangle from 0 up to +8 codes, down to -8
and back to 0 at 0.005 codes per us, a period of 6.4 ms, repeated.

A code outside its eye corrupts what its kind carries, as listed below.

.. table:: Effect of a code outside its eye

   ==========  ==================================================================
   Kind        Effect
   ==========  ==================================================================
   CA          A command with the CA code of either lane outside is misdecoded
               and has no effect. The write data of a misdecoded WR or write
               FIFO is taken and dropped. A CBT is still decoded, and each lane
               echoes its pattern inverted when its own CA code is outside. PDE
               and PDX drive CKE and are not judged
   Write DQ    The lane's bytes are stored inverted, in the array or the FIFO
   Read DQ     The lane's bytes are returned inverted
   Read gate   Below the eye the lane's data is lost. n codes above it, the
               lane arrives first + (n - 1) / step phases late, with first 1
               and step 4 by default. In a phase that holds only the other
               lane's data the lane reads zero, and with both lanes lost no
               phase is valid
   ==========  ==================================================================

The read DQ and gate codes act on RD, MRR, read DQ calibration and read FIFO.
A CBT echo is not gated, because the DRAM drives it without a strobe.

Every transfer that meets a code outside its eye is reported as a violation
naming the command, the kind, the lane, the code and the eye, and is counted
in ``error_count`` and per kind in ``eye_error_count(kind)``. Only the
engine's own MPC and CBT, sampled with ``trn_grant`` high, meet such a code
with no report. The engine's MRW and MRR are judged like the controller's.

The functions of ``lx_chan_train`` are listed below. Settings take effect at
once.

.. table:: Training functions

   ======================================  ==================================================
   Function                                Purpose
   ======================================  ==================================================
   ``set_eyes(on)``                        Eyes on or off
   ``set_eye(point, index, centre, hw)``   One eye, hw its half-width
   ``drift_clear(value)``                  Start a new profile now, at value (0 by default)
   ``drift_segment(length_ns, rate)``      Append a segment, rate in codes per us
   ``drift_repeat(on)``                    Repeat the segments after the last
   ``drift_largest()``                     Load the largest drift of the model
   ``set_drift_scale(kind, scale)``        Drift factor of write DQ, read DQ or read gate
   ``drift_at(ps)``, ``drift_now()``       Drift at a time or now
   ``centre_now(point, index)``            Centre of an eye with the drift of now
   ``set_gate_late(first, step)``          Phases late of a gate code above its eye
   ``set_osc(point, lane, base, slope)``   Oscillator count at zero drift, and counts
                                           per code of write drift
   ``eye_error_count(kind)``,              Transfers met by a code outside its eye, of
   ``clear_eye_errors()``                  one kind or all with -1, and their restart
   ======================================  ==================================================

1.12 Training commands
----------------------

MPC and CBT are decoded as the interface specification gives them in section
10.8, with the DRAM's encodings of section 2.3. The MPC functions are listed
below.

.. table:: MPC functions of the model

   =========================  =======  =====================================================
   Function                   Operand  Effect
   =========================  =======  =====================================================
   Read DQ calibration        0x43     BL16 burst as a RD. Beat b of lane l is 0xFF when
                                       bit b of MR40:MR32 is set and 0x00 otherwise, XOR
                                       MR15 for lane 0 or MR20 for lane 1, from the set
                                       named by the write select
   Write FIFO                 0x47     BL16 write data as a WR, stored as the FIFO's one
                                       entry
   Read FIFO                  0x41     BL16 burst as a RD of the FIFO's entry
   Oscillator start           0x4B     Starts the DQS oscillator (section 1.13)
   =========================  =======  =====================================================

Command-bus training is entered by an MRW of the descriptor register, sampled
with ``trn_grant`` high, whose value has a bit of ``CBT_SET_BITS`` (0x01)
set, and left by any other MRW of the descriptor register. Only the engine
enters it, because firmware tests write the descriptor with any value. A CBT
in training is answered like an MRR. Its first phase holds the pattern in
bits [5:0] of each lane's byte, and every other bit of the burst is high. A
reset of the DRAM ends training and clears the FIFO and the oscillator.

The checks added for the engine's commands are listed below. Each is a
violation like those of section 1.3.

.. table:: Checks of the training commands

   ====================  ================================================================
   Check                 Rule
   ====================  ================================================================
   Grant                 No MPC or CBT with ``trn_grant`` low, and nothing but MRW, MRR,
                         MPC and CBT with it high
   Training              In training only CBT and MRW of the descriptor register, and CBT
                         only in training
   Fields                An MPC operand that selects a function, every other MPC field
                         zero, and every CBT field but pattern bits [5:0] zero
   Bank state            MPC and CBT with every bank closed
   Timing                The rules of the interface specification, section 10.8, with
                         T_MPC, T_CBT and T_OSC converted like every other rule. Read DQ
                         calibration, read FIFO and CBT count as a BL16 RD and write FIFO
                         as a BL16 WR in every data-bus and turnaround rule, against every
                         command. An MRR counts as a BL16 RD against them
   ====================  ================================================================

1.13 DQS oscillator
-------------------

An MPC oscillator start runs the oscillator for T_OSC, and a start while it
runs starts it again. From the first start after a DRAM reset, an MRR of
``OSC_LSB_ADDR`` (18) or ``OSC_MSB_ADDR`` (19) returns the low or the high
byte of each lane's count in that lane's byte of the first beat. Before it,
both read as mode registers.

The count of lane l is base + slope x write drift, rounded and limited to 0 to
65535, where the write drift is the drift at the end of the run times the
write DQ scale. The bases of the point that ran at the start are listed
below, and the slope is -16 counts per code at every point, so an engine
gain of 1/16 (``GAIN`` -1 with ``SHIFT`` 4) turns a count back into codes.

.. table:: Oscillator counts at zero drift

   =====  ======  ======
   Point  Lane 0  Lane 1
   =====  ======  ======
   0      1200    1232
   1      1000    1024
   2      800     816
   3      600     608
   =====  ======  ======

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

2.3 Training
------------

The DRAM's own encodings for training are listed below. Firmware loads them
into the engine's ``MPC`` and ``MODE`` registers and the DRAM's pattern
registers.

.. table:: Training encodings

   ==================  =====================================================
   Name                Value
   ==================  =====================================================
   ``MPC_OP_RDC``      0x43, read DQ calibration
   ``MPC_OP_WFF``      0x47, write FIFO
   ``MPC_OP_RFF``      0x41, read FIFO
   ``MPC_OP_OSC``      0x4B, oscillator start
   ``OSC_LSB_ADDR``    18, low byte of the oscillator count
   ``OSC_MSB_ADDR``    19, high byte of the oscillator count
   ``CBT_SET_BITS``    0x01, command-bus training bit of the descriptor
   ``RDC_PAT_ADDR``    32 and 40, calibration levels of beats 0 to 7 and 8 to 15
   ``RDC_INV_ADDR``    15 and 20, inversion masks of lanes 0 and 1
   ==================  =====================================================

The engine's timings beyond the controller's follow the rule of section 2.1
and are listed below. ``trn_tim_reg`` returns their register values.

.. table:: Engine timings

   ======  =====  ====  ==========  ==========  =========  =========
   Timing  ns     nCK   3200 MT/s   1600 MT/s   800 MT/s   400 MT/s
   ======  =====  ====  ==========  ==========  =========  =========
   T_MPC   10     8     16          8           8          8
   T_CBT   5      8     8           8           8          8
   T_OSC   0      512   512         512         512        512
   ======  =====  ====  ==========  ==========  =========  =========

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
* With the eyes off, only read data is corrupted by wrong delay codes, and
  write data is stored as received. With them on, an eye is judged once per
  command and not per beat, and its edges are sharp.
* Commands are timed at the pins. The PHY command delay shows only in the
  write-data lead and in T_CKELCK.
* The CA encoding, ODT, ZQ calibration, write levelling and VREF are not
  modelled, and no rule outside the command timing, clock-change and training
  rules is checked. The FIFO holds one entry, and the DQS oscillator has no
  stop command.
* MRR is not checked against the controller's RD and WR by the turnaround
  rules, only against the engine's bursts, because the bank rules around an
  MRR always give a larger gap.
* CK are counted in 32 bits, which covers about 1.3 s of simulated time at
  3200 MT/s.
