.. ===========================================================================
.. trn_verification.rst : training block testbench, plan and results
.. ===========================================================================

=======================================
Owerri PHY training block verification
=======================================

1 Testbench
===========

The top-level tests drive ``ow_trn_top`` at its flat ports from cocotb. The
testbench was written from the interface specification alone. Two models sit
at the DFI ports and an APB master (cocotbext-apb) sits at the register port.
Expected codes come from the model's skews, never from the design.

The testbench files are listed in the table below.

==================================  ===============================================
File                                Contents
==================================  ===============================================
``dv/models/trn_phy.py``            PHY and DDR4 DRAM model, skew sets, expected
                                    codes, a plain Python training loop for the
                                    model's self-check
``dv/models/trn_ctl.py``            DFI controller model with its data scoreboard
``dv/tests/trn_env.py``             clock, reset, APB, register map, run helpers,
                                    interrupt monitor and cycle watchdog
``dv/tests/test_trn_top.py``        DFI path, ownership, abort, reset, registers
``dv/tests/test_trn_read.py``       read-side training against the model
``dv/tests/test_trn_write.py``      write-side training, failure masks over ranks,
                                    training time, refresh, accuracy over skew sets
``dv/tests/test_trn_drift.py``      read and write tracking, drift limits
``dv/tests/test_trn_restore.py``    codes kept by lanes that fail a step
``dv/tests/test_trn_overrides.py``  write DQ overrides and late run codes around
                                    tracking windows
``dv/tests/trn_checks.py``          run helpers and accuracy checks of the write
                                    and drift tests
==================================  ===============================================

The clock is 3,200 ps. Every test has a cycle watchdog, so a hang fails.

2 PHY and DRAM model
====================

2.1 Eyes and delays
-------------------

The model holds four ranks of nine bytes. Each rank and byte has a fly-by,
a round trip and drift ramps, and each bit has a read and a write eye center.
A read samples bit *i* at read DQS code minus its read deskew, and a write at
write DQ code plus its write deskew. A bit sampled outside its eye returns or
stores a random value, and every sample has its own jitter of -1, 0 or +1 tap.
The eye constants are listed in the table below.

=================================  ============================================
Quantity                           Value
=================================  ============================================
read and write eye half width      20 taps at the Vref optimum
half width lost per Vref code      1.5 taps (read Vref per byte, MR6 VrefDQ
                                   per rank)
PHY read Vref after power-up       32
gate window for valid data         within 64 taps of the preamble middle
write data in the right CK         only while the WL code is within 64 taps
                                   of the fly-by
phase flag samplers                half an eye width either side of the
                                   sample point
gate flag samplers                 64 taps either side of the gate
read return                        whole burst 8 cycles after the first read
                                   enable phase
write-leveling sample              ``ceil(tWLO/4) + 1`` cycles after the
                                   strobe
code channel ready                 random, 70 % of cycles, or exactly a set
                                   number of cycles after a code is first
                                   presented
=================================  ============================================

With the samplers at half an eye width, ``phase_early`` is set when the
sample point is left of the eye center and ``phase_late`` when it is right
of it, so votes balance at the center. The gate flags work the same way about
the preamble middle. A code accepted in cycle *a* is applied to data enables
received from cycle *a* + 4, and older ones use the old value. During the
read training tests the model also flags a data enable of a rank within
four cycles of a code of that rank.

2.2 Skew sets
-------------

The random skew sets leave every trained code at least the drift excursion
of the tracking targets (training interface specification, section 11) to
its field ends, as listed in the table below.

=====================  ========================================================
Quantity               Range
=====================  ========================================================
fly-by                 8 to 250 taps, chosen bytes 132 to 250 (over one CK) or
                       392 to 500 (top of the field), phase 6 to 122 taps
                       within the CK
round trip             200 to 1,700 taps (gate code 264 to 1,764)
read eye centers       latest bit 44 to 100, others up to 16 taps earlier
write eye centers      at least 24, inside the eye at write DQ 32 with the
                       mission VrefDQ
read Vref optimum      24 to 38 per byte, or 20, 21, 43, 44 for a far byte
write Vref optimum     mission value 24 plus -6 to +6, within 16 to 30
=====================  ========================================================

A skew set can also mark a byte of a rank dead for write leveling (its
sample is always 0, so it has no transition) or for the gate (its DQS level
is always 1 and its read data is random, so it has no preamble), besides dead
and narrow bits. A test can also narrow every read eye of a byte, narrow
every write eye of a byte at all VrefDQ values but one, and move a byte's
round trip past the end of the gate field.

2.3 DDR4 rules checked
----------------------

The model checks every command it receives against the timings that the test
programs, in CK. The rules are tMRD, tMOD (also after an MPR write), tRCD,
tRP, tRAS, tCCD_S and tCCD_L, tWTR_S and tWTR_L, tRTP, tWR, tRFC, tWLMRD,
tMPRR, tVREFDQE and the read-to-write turnaround. It also checks the modes:
only MRS in write-leveling mode, no REF in write-leveling or MPR mode, no ACT
in MPR mode, MRS only with every bank precharged (MR6 excepted in VrefDQ
training), no VrefDQ change outside VrefDQ training, no MPR exit before the
last MPR read has returned, commands in phase 0 while the block owns the DFI,
data enables at TPHY_WRLAT and TRDDATA_EN after their command, and exactly
one rank driving in write leveling. Refreshes are counted per rank on the
model's own tREFI grid. Because the block's interval timer runs on another
phase, one refresh beyond the eight owed or pulled in is allowed as grid
phase. A test that re-initializes the DRAM with a block reset starts the
count again with nothing owed.

2.4 What the model leaves out
-----------------------------

The model has no ODT, no DQS preamble in normal reads other than the gate
window, no inter-symbol interference (a bit outside its eye is random, not
its neighbour's data), no write leveling per rank outside the leveling rank,
no tCCD or turnaround rules between ranks, no power-down or self refresh, and
no DBI, CRC or parity. MPR pages other than page 0 read as zero, and the
parallel MPR format reads as serial. Read Vref and write VrefDQ change the
eye width only, not its center. The drift ramps are triangles of a fixed
rate per tap and move an eye without changing its width.

3 Controller model
==================

The controller model issues random reads and writes to rows 1 to 4 of every
bank of its ranks, in any phase, as soon as DDR4 timing allows, and compares
every read with its own record of the writes. It refreshes every tREFI with a
programmable postponement. On ``phymstr_req`` it may issue a few more column
commands, precharges every bank, and acks (or refuses, or acks only after the
request was withdrawn). It suspends its refresh schedule from the ack of a
training request to the hand-back and resumes with nothing owed. Through a
tracking window the schedule runs on, and a refresh that falls due while the
block owns the DFI is issued in the cycle after the ack falls. A window is
acked with at most seven refreshes postponed. A request
that falls in the first cycle of its ack or the cycle after is a grant not
taken, and the model then keeps the refreshes it had postponed and can hold
its ack high for a set number of cycles. On demand it
drives one command or write enable while the block owns the DFI. It also runs
ctrlupd requests and answers phyupd requests.

4 Tests
=======

The tests and what they check are listed in the table below. The training
runs in ``trn-top`` use reduced sweeps: N = 2 with vote limit 0, eye sweeps
in 2-tap steps, Vref scans of four points 4 codes apart with their eyes in
4-tap steps, and the coarse step of 32 taps (a coarse step of half a CK can
miss the first write-leveling transition). Every enabled step still runs. The
read tests use the register defaults except N = 4 with vote limit 0.

===================================  ==============================================
Test                                 Checks
===================================  ==============================================
trn_models_self_check                the model trains to its own expected codes
                                     with a Python training loop, and its checker
                                     catches a broken rule
trn_register_reset_access            reset values, unknown and read-only addresses,
                                     reserved bits, START refusals, CODE_DATA wait
                                     states and refusals, override to the PHY,
                                     W1C and irq
trn_irq_status_other_access          a set IRQ_STATUS bit is cleared only by a one
                                     written to it, not by writes of ones to other
                                     registers, IRQ_STATUS reads with PWDATA high
                                     or a W1C of other bits
trn_passthrough_random               every DFI signal, random every cycle, both
                                     directions, one cycle each way
trn_handover_traffic                 controller reads in flight at the grant
                                     return to the controller, no trainer read
                                     reaches it, init, ctrlupd and phyupd pass
                                     through the run, traffic clean afterwards
trn_handover_writes_in_flight        a controller write whose enable comes after
                                     the grant (write latency 60 CK) reaches the
                                     DRAM and reads back after the hand-back
trn_handover_read_in_flight          controller read enables after the grant
                                     (TRDDATA_EN 44 CK) never meet the block's
                                     first read
trn_grant_refused                    NO_GRANT with its interrupt, TRACKABLE kept,
                                     L registers, START and overrides of the rank
                                     refused while BUSY
trn_grant_limit_boundary             an ack in the last counted cycle of
                                     GRANT.LIMIT grants, one a cycle later does not
trn_grant_late_ack                   a late ack grants nothing, the next run works
trn_protocol_command_dropped         a controller ACT during ownership does not
                                     reach the PHY, then a controller write
                                     enable after the write switch is dropped,
                                     PROTO_ERR 1 then 2, IRQ PROTOCOL
trn_abort_wl to                      ABORT in each step: ABORTED, DRAM modes and
trn_abort_wr_vref (7 tests)          banks restored, DFI returned, mission clean
                                     after software reloads the codes
trn_block_reset_traffic              outputs during reset and in the rising
                                     cycle, a command and an APB read in the
                                     first cycle after, registers and master copy
                                     reset, traffic
trn_block_reset_owned                reset while a run owns the DFI: run lost,
                                     request low, the controller's command passes
                                     in the first cycle after
trn_block_reset_one_cycle            one-cycle resets of runs of one rank with
                                     N = 1 and a random set of steps, each in the
                                     first cycle from 1 to 3,000 cycles after the
                                     grant in which the eye unit takes a result,
                                     with the controller, PHY and DRAM
                                     re-initialized with the block: STATE IDLE
                                     and the request low after each, then a run
                                     of every step with the CI sweeps of the
                                     write tests ends DONE with no fail bit,
                                     within the accuracy target, and with clean
                                     mission traffic
trn_abort_before_grant               ABORT with the request waiting: ABORTED, a
                                     later ack grants nothing; START with ABORT
                                     in one write starts nothing
trn_abort_ack_sweep                  ABORT with the ack first high from one cycle
                                     before to three cycles after the write's
                                     access cycle: acks before the cycle of the
                                     abort grant, pay the debt, precharge and
                                     hand back; later acks grant nothing, send no
                                     command and hold off the next request until
                                     they fall; ABORTED in every case
trn_refresh_grant_debt               eight refreshes postponed at the ack
trn_refresh_grant_no_postponed       none postponed with GRANT_DEBT 8
trn_refresh_pull_in                  GRANT_DEBT 0, eight pulled in before a mode
trn_refresh_two_ranks                two ranks, refreshes due inside write
                                     leveling and MPR mode
trn_read_train_1 to _3               gate within 16 taps, every read sample point
                                     within 1 tap, read Vref within 2 steps, read
                                     edges against the model's eyes, no fail bit,
                                     master copy equal to the PHY, mission reads
trn_read_far_vref                    byte 3 under READ_MIN at the default Vref is
                                     trained, not failed
trn_read_dead_bit                    a dead bit is in the RD_EYE mask and nothing
                                     else, FAILED with its interrupt
trn_read_narrow_bit                  a bit of 14 taps at its optimum fails byte 5
                                     in the RD_VREF mask and nothing else
trn_write_train_1 and _2             every step from power-up codes with fly-by
                                     over one CK on bytes 2, 5 and 7 and near the
                                     top of the WL field on byte 8: WL within 1
                                     tap of the fly-by (so the right CK), gate,
                                     every read and write sample point within 1
                                     tap, both Vrefs within 2 steps, no fail bit,
                                     DRAM restored with the trained MR6, mission
                                     reads and writes
trn_write_fail_ranks                 two ranks in one run: a dead WL byte, a dead
                                     gate byte, a dead read bit and a 10-tap write
                                     bit on rank 0, a 10-tap read bit and a dead
                                     write bit on rank 1, each in the mask of the
                                     step the specification names and nothing
                                     else, every other lane trained, STATUS
                                     RUNNING until the end, FAILED with one rise
                                     of irq
trn_train_time                       one rank, every step, register defaults
                                     (N = 8), default tREFI: CYCLES and a count
                                     from START to the interrupt at most 250,000
trn_write_refresh_two_ranks          two ranks, eight refreshes postponed at the
                                     ack, tREFI 2,400 CK so that refreshes fall
                                     due inside both ranks' write leveling, every
                                     step but the Vref scans, accuracy as above
trn_train_accuracy_1 to _3           one random skew set each (fly-by over one CK
                                     on two to four bytes, half the sets with byte
                                     8 at the top of the WL field and a far read
                                     Vref byte), the accuracy target's checks
trn_track_read                       read DQS ramps to +-24 taps and gate ramps to
                                     +-96 taps at 1 tap per 1,000 cycles on every
                                     byte, random traffic, default windows: read
                                     sample points within 2 taps, gate within 16,
                                     no mission read error, no drift flag
trn_track_write                      two ranks trained by WR_EYE, write DQ ramps
                                     of 1 tap per 50,000 cycles, default interval,
                                     traffic: write sample points within 2 taps,
                                     windows at most 96 cycles and 1 % of cycles,
                                     no mission read error, no flag
trn_drift_back_to_back               reads only, READ_THRESHOLD 4, no windows:
                                     between two steps of a byte at least 4 bursts
                                     sampled with the first step's code returned
trn_drift_field_limit                one byte ramps into the end of the read DQS
                                     field, another past READ_LIMIT: both flagged
                                     with IRQ DRIFT, codes held at 127 and at the
                                     trained value minus 32, no other flag,
                                     FLAG_CLEAR clears them
trn_drift_idle_windows               no traffic for 120,000 cycles, read drift of
                                     1 tap per 10,000 cycles, INTERVAL 2,048 and
                                     READ_THRESHOLD 2: the windows' reads keep the
                                     read sample points within 2 taps (with the
                                     defaults two reads per 12,288 cycles follow
                                     far slower drift only)
trn_restore_gate_abort_32,           an override of byte 3's gate code, then a GATE
_64 and _128                         run aborted once the byte has taken coarse
                                     point 32, 64 or 128, then WL and GATE with the
                                     byte's preamble out of reach: GATE fails byte
                                     3 alone, which gets back the point CODE_DATA
                                     read, in the master copy and the PHY
trn_restore_gate_override            as above after a clean WL and GATE run and an
                                     override of 1603: the byte gets back 1603
trn_restore_gate_override_in_flight  overrides of byte 3's gate code to 1500 and
                                     1603 just before START of a GATE run with the
                                     byte out of reach, no grant debt and PULL_IN
                                     1: 1603 reaches the PHY after START and the
                                     failed byte keeps 1603
trn_restore_gate_step_in_flight      rank 0 tracked with GATE_THRESHOLD 1 under
                                     gate ramps of 1 tap per 40 cycles and a PHY
                                     that takes each code 15 cycles after it is
                                     presented, then a GATE run with every byte
                                     out of reach: each byte keeps the last gate
                                     code before the sweep, steps after START
                                     included
trn_restore_rd_vref                  every step, byte 5 with 11-tap read eyes at
                                     its best read Vref (32) and every read Vref
                                     set to 32 by override: the RD_VREF mask holds
                                     byte 5 and no bit, no other mask is set, and
                                     the byte keeps read Vref 32 and the read DQS
                                     code and deskews of RD_EYE (sample points
                                     within 1 tap)
trn_restore_wr_vref and              every step, or every step but WR_EYE, byte 5
_no_eye                              with 11-tap write eyes at every VrefDQ but the
                                     mission value and a scan of odd values:
                                     WR_VREF fails the nine bytes and no bit, no
                                     write code after the scan but a restore, write
                                     codes and edges as before the step
trn_override_in_grant                a PHY that takes each code 15 cycles after it
                                     is presented, 61-tap write eyes, INTERVAL
                                     1,000: overrides presented 2 to 15 cycles
                                     before a window's request are counted in the
                                     window's center, probes at the override -+ 7,
                                     the override decided and kept
trn_override_probe_value             81-tap write eyes, INTERVAL 400: an override
                                     of the present write DQ code plus or minus 7
                                     between two windows is the next window's
                                     center and is kept
trn_override_at_limit                WRITE_LIMIT 2, a 17-tap eye moved to the limit
                                     and followed there, an override of the present
                                     value, then the eye moved two more taps: the
                                     code follows with no drift flag
trn_override_run_end                 a PHY that takes each code 15 cycles after it
                                     is presented, a WR_EYE run whose last write DQ
                                     codes reach the PHY after its hand-back: the
                                     first window probes every byte on both sides
                                     of the code in the PHY and the master copy
trn_override_spaced_in_window        read DQS overrides of bytes 0 and 1 about 32
                                     cycles before a window's request: the second
                                     waits out the spacing and is held until the
                                     window's hand-back
===================================  ==============================================

The write tests use reduced sweeps in CI: N = 4 with vote limit 0 and the
eyes of the Vref scans in 4-tap steps, with the default Vref scans of 16
points and 1-tap final eyes, which takes about half the cycles of the
register defaults (about 89,000 against 175,000 cycles for one rank). The
failure run uses Vref scans of 8 points instead and does not check the Vref
choice. Every enabled step still runs.
``trn_track_read`` runs a quarter of the target's length in CI (100,000
cycles) and ``trn_track_write`` a fifth (120,000 cycles). The list
``dv/lists/full`` holds
the whole runs (400,000 and 600,000 cycles) and the accuracy target over 100
skew sets with the register defaults, run by ``make trn-full``.

The refresh runs use a tREFI of 2,400 CK so that refreshes fall due inside
the write-leveling and MPR modes of a short run. Every training run in the
read and refresh tests is checked against the apply contract of the code
channel.

5 Results
=========

5.1 Runs
--------

The results of sections 5.1 to 5.3 come from one run of
``make test-trn`` (``python3 dv/run.py``, simulator, two at a time on two
cores) on the present RTL, as ``.ci/run`` runs it. All 33 tests of the lists
``trn-top`` and ``trn-read`` passed. Their test times add up to about 217 s,
and the longest test (``trn_block_reset_one_cycle``) took 26 s.
A run of these lists on Verilator (``python3 dv/run.py --sim verilator``)
passed on earlier RTL and was not run again on the present RTL.

The bound checkers are held off at every edge at which ``rst_n`` is sampled
low, also when it rises in the time step of that edge. A value of an earlier
cycle that a checker keeps in a register is either reset with the block or
used only behind a flag that the reset clears, so that none from before a
reset of one cycle reaches a check. At the first edge after such a reset,
``$past`` and the other sampled-value functions still return values from
before it, and every check that uses one there is gated by a signal that the
reset clears.
RD_VREF sweeps the read eye with the read DQS code at each Vref point
(training interface specification, section 8.4), which trn_read_train_1 to _3
and trn_read_far_vref check through the Vref they reach. The first data enable
of a sweep point reaches the PHY no earlier than four cycles after the point's
last code (training interface specification, section 4.1), and the PHY model
checks this in every training run of the read and refresh tests. A CTRL write
with START and ABORT starts nothing (section 5.3 of that specification), which
trn_abort_before_grant checks. START is refused with SWEEP.COARSE_STEP_LOG
above 5 (section 8.1), and the tests keep the coarse step at 32 taps. No test
tries START with a larger coarse step, as the known issues list.

5.2 Figures
-----------

The figures measured by the tests are listed in the table below, each with
the test that measured it (``make test-trn``).

==================================  ==========================================  ===============================
Figure                              Measured                                    Test
==================================  ==========================================  ===============================
pass-through                        2,998 cycles compared, no mismatch, every   trn_passthrough_random
                                    signal random in every cycle
gate                                0 to 1 tap from the preamble middle         trn_read_train_1 to _3
                                    (target 16)
read sample points                  every live bit within 1 tap of its eye      trn_read_train_1 to _3,
                                    center                                      trn_read_far_vref
read Vref                           -1 to 0 codes from the optimum (target      trn_read_train_1 to _3
                                    2 steps of 2 codes)
far read Vref optimum (44)          trained to 42, not failed                   trn_read_far_vref
read edges                          centers within 1 tap and widths within 2    trn_read_train_1 to _3
                                    taps of the model's eyes
read-side run, N = 4                about 63,000 cycles (CYCLES) for GATE,      trn_read_train_1
                                    RD_EYE and RD_VREF
mission reads after training        180 to 196 reads, no error                  trn_read_train_1 to _3
controller reads in flight at the   5 (8 with TRDDATA_EN 44 CK), all returned   trn_handover_traffic,
grant                               to the controller                           trn_handover_read_in_flight
refreshes owed on the model's grid  0 to 9 with eight postponed, -8 to 1 with   trn_refresh_grant_debt,
                                    none postponed or eight pulled in, -6 to 3  trn_refresh_grant_no_postponed,
                                    with two ranks                              trn_refresh_pull_in,
                                                                                trn_refresh_two_ranks
==================================  ==========================================  ===============================

The training time target of 250,000 cycles for every step of one rank and
the accuracy target over 100 skew sets were not measured by these lists.

5.3 Write and tracking lists
----------------------------

Of the 13 tests of the lists ``trn-write`` and ``trn-drift`` 12 passed and
``trn_track_write`` failed (section 5.5). Their test times add up to about
300 s, and the longest test, ``trn_train_time`` (a run with the register
defaults that cannot be shortened), took 45 s.

The figures measured by these lists are listed in the table below, each
with the test that measured it (``make test-trn``).

==================================  ==========================================  ===============================
Figure                              Measured                                    Test
==================================  ==========================================  ===============================
training time, one rank, every      CYCLES 174,986 and 174,991 cycles counted   trn_train_time
step, defaults, N = 8               from START to the interrupt, 82 REF
                                    (target 250,000)
WL after cycle select               within 1 tap of the fly-by on every byte,   trn_write_train_1 and _2,
                                    fly-by over one CK and up to 500 taps       trn_train_accuracy_1 to _3
                                    included
read and write sample points        every live bit within 1 tap                 trn_write_train_1 and _2,
                                                                                trn_train_accuracy_1 to _3
read Vref, write VrefDQ             within 1 code of the optimum, with the CI   trn_train_accuracy_1 to _3,
                                    sweeps and with the defaults                trn_train_time
run with the CI sweeps              about 89,000 cycles (CYCLES)                trn_write_train_1 and _2
mission after training              196 and 209 reads, no error                 trn_write_train_1 and _2
failure masks, two ranks            exactly the lanes of the model's faults,    trn_write_fail_ranks
                                    every other lane within 1 tap, FAILED
                                    after about 121,000 cycles with one irq
                                    rise
refresh inside write leveling       4 intervals begun inside each rank's        trn_write_refresh_two_ranks
                                    leveling, 0 to 9 owed on the model's grid
read tracking, 100,000 cycles       read sample points within 1 tap, gate       trn_track_read
                                    within 2 taps, about 6,200 mission reads,
                                    no error
write tracking, 120,000 cycles      worst write sample point 3 taps in 62 of    trn_track_write
                                    1,086 samples (target 2), windows of 92
                                    cycles (target 96), 0.69 % of the cycles
steps under back-to-back reads      at least 4 (median 10) bursts sampled       trn_drift_back_to_back
                                    with the new code between two steps,
                                    threshold 4, worst sample point 2 taps
drift limits                        codes held at 127 and at trained - 32,      trn_drift_field_limit
                                    DRIFT_FLAG0 0x44, IRQ DRIFT
idle windows                        58 windows, read sample points within 2     trn_drift_idle_windows
                                    taps, INTERVAL 2,048
==================================  ==========================================  ===============================

5.4 Full lists
--------------

``make trn-full`` runs the lists in ``dv/lists/full``. Its figures are listed
in the table below, all from runs on the present design.

==================================  ==========================================  ===============================
Figure                              Measured                                    Test
==================================  ==========================================  ===============================
accuracy, 100 skew sets, register   100 of 100 sets with no miss: WL, gate,     trn_train_accuracy_full_001
defaults                            read and write sample points within 1 tap,  to _100
                                    read Vref within 4 codes (2 steps), write
                                    VrefDQ within 1 code, no mission error,
                                    CYCLES 174,914 to 175,483
read tracking, 400,000 cycles       read sample points within 1 tap, gate       trn_track_read_full
                                    within 2 taps, 24,607 mission reads, no
                                    error, no flag
write tracking, 600,000 cycles      worst write sample point 3 taps in 825 of   trn_track_write_full
                                    5,458 samples (target 2), 48 windows of 92
                                    cycles, 0.735 % of the cycles, no mission
                                    error
==================================  ==========================================  ===============================

5.5 Known failures
------------------

``trn_track_write`` and ``trn_track_write_full`` fail on the write tracking
error. A window moves a byte only when a probe fails, and the probes sit
GUARD taps inside the trained half eye, so the error reaches GUARD plus the
jitter and the per-bit residue of the deskew before it is corrected. With
the default GUARD of 1 tap the write sample points reach 3 taps right after
each tap of drift and stay there until the rank's next window, 24,576
cycles later with two ranks. With a GUARD of 4 taps they reached 4 taps.
