.. ===========================================================================
.. ow_trn_seq.rst : training sequencer design notes
.. ===========================================================================

===============================
ow_trn_seq training sequencer
===============================

1 Design
========

ow_trn_seq runs the training steps of a run and the write tracking windows.
It owns the DFI only through ``own``, and everything it does to the DRAM and
the PHY leaves it as an op on ``ops`` or a code on ``sweep``. The work is
layered: the run control walks the ranks and steps, the step procedures
decide what each step sweeps and what its results become, the sweep engine
turns a procedure's request into points, mode sequences and refreshes, and
the emitter expands each request into ops and codes, one per cycle. The unit
is split into the modules listed in the table below.

=====================  ======================================================
Module                 Contents
=====================  ======================================================
ow_trn_seq             run state, STATUS fields, CYCLES, events, TRACKABLE,
                       ownership request, multiplexers of the emitter and the
                       eye between runs and windows
ow_trn_seq_run         ranks and steps in order, abort path, debt payment,
                       PREA and drain before the hand-back
ow_trn_seq_step        step procedures, DRAM mode of the rank, sweep
                       settings, result values, fail records
ow_trn_seq_results     bit scan of eye results, edge records, fail verdicts,
                       deskew values, lanes at a step's start, cycle-select
                       candidates
ow_trn_seq_shadow      codes and deskews a failing lane returns to, copied
                       from the master copy at a step's start (inside the
                       results module)
ow_trn_seq_sweep       point loop, mode entry and exit lists, refresh passes,
                       row open and close
ow_trn_seq_refresh     tREFI timer and the refresh debt of every rank
ow_trn_seq_ops         job expansion into ops and codes, apply wait, output
                       buffers
ow_trn_seq_window      interval counter, round robin, window sequence,
                       window statistics
ow_trn_seq_pkg         jobs, services, commands, DRAM modes, mode-register
                       bits
=====================  ======================================================

The ports of ow_trn_seq are listed in the table below. The module header is
the binding one of the block with two ports added, ``applied`` (section 5)
and ``master`` (section 3.2).

=======  =====  =========================  ===================================
Port     Dir    Type                       Description
=======  =====  =========================  ===================================
clk      in     1                          DFI clock
rst_n    in     1                          block reset, synchronous
cfg      modp.  ow_trn_cfg_if.unit         settings from the registers
run      modp.  ow_trn_run_if.seq          START, ABORT, LOAD, status, events
own      modp.  ow_trn_own_if.seq          request, type, grant, refusal
ops      modp.  ow_trn_op_if.source        ops to the command generator
eye      modp.  ow_trn_eye_if.seq          sweep control and results
sweep    modp.  ow_trn_code_if.source      sweep, probe and result codes
record   modp.  ow_trn_record_if.source    edges, fail masks, clear
window   modp.  ow_trn_window_if.seq       phase, probes, decisions, halves
applied  modp.  ow_trn_applied_if.monitor  codes as the PHY takes them
master   modp.  ow_trn_master_if.seq       master copy of one rank's codes
=======  =====  =========================  ===================================

2 Run control
=============

A START takes the rank and step masks, sets BUSY, STATE RUNNING and
TRAINING, clears CYCLES and raises ``own.request`` with type 3 once no window
holds the DFI. CYCLES counts every busy cycle. A refusal ends the run with
NO_GRANT and leaves TRACKABLE as it was. At the grant (``granted`` and
``write_ready``) the ranks of the run leave TRACKABLE and ow_trn_seq_run
starts. It pays the refresh debt, then for every rank in ascending order
sends one command per enabled step to the step procedures, leaves any DRAM
mode at the end of the rank and pulses ``window.trained``. After the last
rank it pays the debt again, issues PREA to every present rank and waits
until ``ops.idle``, the emitter is empty and ``own.reads_pending`` is low in
two cycles in a row. Only then is the request dropped. STATE becomes DONE or
FAILED after ``granted`` falls, and each rank of the run becomes trackable
when it has no fail bit.

ABORT while the request waits for a grant withdraws it in the same cycle.
After a grant it is latched and acts at the next op boundary: the emitter
drops the rest of its job, so the op in progress and at most one op in the
output buffer still go out, the run control waits for the reads in flight,
the step procedures leave the mode in use, and the debt, PREA and drain
follow as at the end of a run. STATE becomes ABORTED and no rank of the run
is trackable.

3 Steps
=======

3.1 Procedures
--------------

Each step is a short program of phases in ow_trn_seq_step. A phase asks the
sweep engine for one service and waits for it, or waits for the eye's
``result_valid`` or ``vref_valid``, or walks the 72 bits of a result. The
services are listed in the table below.

==========  ===============================================================
Service     Action
==========  ===============================================================
SWEEP       ``sweep_begin``, the points, ``sweep_end``
ENTER       pull-in refreshes for WL and MPR modes, then the entry list
EXIT        the exit list of a mode
JOB         one job to the emitter (result codes)
PAY_DEBT    PREA and REF of every present rank that owes refreshes
CLOSE       PREA of every present rank
==========  ===============================================================

The step procedures follow the interface specification, section 8.4. WL and
GATE share one procedure: a coarse sweep, a fine sweep from
``edge - 2^COARSE_STEP_LOG - 2`` for ``2^COARSE_STEP_LOG + 5`` points (the gate
edge is the eye's gate middle less 64), then the codes. The read and write
eyes set every active deskew to 0, sweep, scan the bits and write deskews
and byte codes. The Vref procedures scan the Vref points with eye sweeps of
SCAN_STEP_LOG, then run the eye procedure again with the minimum width
applied. WL_CYCLE writes CODE_WR_DQ = 32 and zero write deskews and sweeps
CODE_WL from the leveled codes in steps of 128 taps, over the candidates
that fit the field for at least one byte (the lowest leveled code sets their
number). A byte's candidate beyond the field is not transferred, and a
result beyond it fails the byte.

The DRAM mode of the rank is kept by the step procedures. A step that needs
another mode leaves the current one first, except that GATE to RD_EYE only
writes MR4 back and stays in MPR mode. Every mode is left at the end of the
rank.

3.2 Failures and restored codes
-------------------------------

A bit scan walks the eye results one bit a cycle in two stages. A bit fails
when it is active and has no passing run, a clipped deskew, or, when the
minimum applies, a width ``right - left + 2^step_log`` below it. Edges are
recorded for found bits only. A byte fails when it has no kept bit. Fail
masks go to ``record`` with the rank and step, and the failed lanes join
the skip masks of the rank.

A lane that fails keeps the codes it had before the step. The code store
gives the sequencer every code of one rank (``master``, the rank of the
run) as a multiplexer over its flops. The copy follows the rule of the
training interface specification, section 8.4. When a step begins, the
shadow waits until the emitter has settled, so every code of the earlier
steps has been taken by the PHY, and until ``master.code_pending`` from the
code store is low. It then copies the rank's codes of the step's byte kind,
its read DQS or write DQ delays and its read or write deskews into
registers. CODE_DATA writes to a rank in training are refused and tracking
leaves such a rank alone, so these are the values the PHY holds, including
those set by an override, a tracking step or an aborted sweep. A phase of a
step waits while the shadow is busy.

The result jobs write the shadow value to a failing lane and the new value
to the others. The final eye of a Vref step takes no new
copy. A byte that fails a Vref scan gets back its read Vref and its read DQS
or write DQ delay, which the scan's eye sweeps moved, and is skipped by the
final eye. A failed write scan fails every unskipped byte, so its final eye
transfers no code. A byte that fails the final read eye also gets back its
read Vref. A WL_CYCLE failure also restores the byte's write DQ delay and
write deskews, and the cycle select starts from the leveled codes in the
copy.

4 Sweeps and refresh
====================

At every point the sweep engine first checks the refresh debt (section 7 of
the specification). Every rank in normal mode that owes a refresh is
refreshed, after the training row is closed when it is open. The rank in
WL, MPR or VrefDQ training mode gets no REF. When its debt reaches the split
level, the training row is closed, the mode is left, the rank is refreshed
back to the pull-in limit and the mode is entered again (for VrefDQ
training, MR6 with A7 = 1 and then A7 = 0 at the current value, and MR6 with
A7 = 1 again). Before a mode entry the rank is pulled in the same way. A new
Vref value inside the training mode pulls in nothing. Then the point's codes, base plus
``k << step_log`` per unskipped byte, go out as one job, the training row is
opened if the point writes, and the data job issues N pulses, N MPR reads,
or N writes and N reads of columns ``8k`` with keys
``{step, point, burst, 0}``. The next point starts when the point's reads
are back at the DFI path (``ops.idle``, no op buffered, ``reads_pending``
low), so no code moves while reads of a point are in flight, and the eye
votes them while the next codes go out. A write-leveling point waits for
its ``point_done``, because samples are not reads. ``sweep_end`` follows the
last ``point_done``.

Refresh passes issue one REF per rank and pass, so the ranks' refresh times
overlap in the command generator, and wait for the emitter to empty before
the next pass so that the debt counts every REF. The pull-in limit
is ``min(PULL_IN, 8 - GRANT_DEBT)`` and the split level
``PULL_IN - limit - 1``.

5 Emitter and apply time
========================

ow_trn_seq_ops takes one job at a time: an op, the data ops of a point, or
the codes of a byte or bit kind with a mask. A job taken while the emitter
is idle gives its first item in the same cycle, and a job taken with the
last item of the previous one starts in the next cycle. Ops and codes leave
through ow_eb buffers, so both channels keep persistency and a point's N
reads or writes go out in N consecutive cycles when the command generator
takes them.

The code channel may hold a code for any time before the PHY takes it, so
the emitter counts its sweep codes that wait in the code output register,
up by every code it hands over and down by every sweep code on ``applied``.
The register is in order and holds two codes, so the last code is
transferred when the count falls from one to zero. The first data op of a
point is offered from the cycle after that transfer. The command generator
takes four cycles from an op to its drive and the DFI path one more, so the
data enable reaches the PHY at least CODE_APPLY_CYCLES after the code.

6 Windows
=========

The window counter counts while INTERVAL is not 0 and some rank is tracked,
and holds when it reaches INTERVAL. A due window is taken in a cycle in
which no run is busy and the sequencer takes no START, so it waits for the
end of a run. It picks the next tracked rank after the last window that ran,
lets the tracker's tracked bytes settle for one cycle and requests the DFI
with type 0, which restarts the counter. A START that the sequencer takes
after the window was taken does not stop the window, and its run requests
the DFI after the window's hand-back or refusal (the training interface
specification, section 9.4). After the grant the window opens the training
row, waits for ``window.latched``, writes the left probes of the tracked bytes, writes and reads back column 0, waits
until the left write's data enables are out (the left read is in the tag
queue, which the command generator allows only after the write data, or the
command generator is idle), writes the right probes, writes and reads back
column 8 and closes the row. The left read may still
be in flight when the right probes are written, because a read does not
depend on the write DQ delay. The eye votes the two reads as a two-point
sweep of one burst each, and its ``point_pass`` of each point gives
``left_pass`` and ``right_pass``. One cycle after ``window.result`` the
decided centers are written, and the request drops when the apply time of
the last code has passed and the reads have returned. A refused window is
counted as skipped, WIN_SKIP is raised when the skips in a row reach a
non-zero SKIP_LIMIT, and the same rank gets the next window.

7 Reset
=======

Reset returns every state machine to idle, clears the debts, skip masks,
shadows, statistics, TRACKABLE and STATE, and empties both output buffers.
A run or window in progress is lost. The request is low in the first cycle
after reset.

8 Checks
========

The bound checker ow_trn_seq_chk holds the assertions listed in the table
below.

=======================  ====================================================
Assertion                Rule
=======================  ====================================================
u_ops_handshake          persistency of the op channel
u_code_handshake         persistency of the sweep code channel
a_op_granted             an op only while ``granted`` and ``write_ready``
a_code_granted           a code only while ``granted`` and ``write_ready``
a_request_held           after a grant, the request falls only after a
                         cycle with no reads pending, ``ops.idle`` and both
                         channels empty
a_request_type           the request type is stable while requesting
a_no_refresh_in_mode     no REF to a rank in write-leveling or MPR mode,
                         tracked from the MRS ops
a_code_reads_returned    no code of a run while reads are pending or owed
a_apply_gap              a data op only when the PHY took the last sweep
                         code two cycles or more before and no code waits
=======================  ====================================================

9 Tests
=======

The unit testbench ow_trn_seq_tb runs the tests of trn-seq.tests with Python
responders written from the interface specification: an op sink with tRFC
per rank, write-to-read and other spacings and a model of each rank's DRAM
modes, open rows and refresh debt; a code channel with two buffered codes and
a PHY that takes them at random; an eye stub that counts N results a point
and gives set results; a grant responder and a tracker stub. Expected codes
are computed from the set results, never read from the design. The tests are
listed in the table below. Each was seen to fail against a deliberately
broken copy of the unit.

==========================  =======================================================
Test                        Stimulus and checks
==========================  =======================================================
trn_seq_one_rank            every step on one rank with the default settings:
                            sweep order, points, bases and every point's codes,
                            final codes, MR6, keys, dense points, CYCLES
trn_seq_two_ranks           two ranks with a dead read bit, a clipped read bit, a
                            narrow write bit and a byte with no cycle candidate,
                            stalling ops, codes and PHY: fail records, restored
                            codes, skips, outputs off during WL, TRACKABLE
trn_seq_refused             a refused grant: NO_GRANT, no op, TRACKABLE kept
trn_seq_abort               ABORT inside a point of each of the seven steps: at
                            most three data ops after it, mode registers restored,
                            PREA, hand-back after the reads, ABORTED
trn_seq_window              two windows and two refused ones: op and code order,
                            keys and columns, decided codes, length, statistics,
                            WIN_SKIP
trn_seq_refresh_split       short tREFI in MPR and WL modes: splits, no REF in a
                            mode, pull-in limit, debt range, at most 2 owed by a
                            rank in normal mode (every test checks the debt and
                            the modes, VrefDQ training included)
trn_seq_reset               reset in the middle of a sweep: idle outputs in the
                            first cycle after it, then a new run ends DONE
trn_seq_restore             a clean run, then one with a dead read bit and a
                            byte with no cycle candidate: the failing lanes get
                            the first run's codes back
trn_seq_restore_master      a gate override and a GATE run aborted in its coarse
                            sweep, then WL and GATE runs with a byte out of reach:
                            the byte returns to the sweep's point and to a later
                            override, and WL_CYCLE alone starts from an overridden
                            leveled code
trn_seq_read_vref_restore   read Vref overrides, a byte failing the read Vref scan
                            and one failing the final eye: Vref and read DQS code
                            of the step's start, the first byte skipped by the
                            final eye
trn_seq_write_vref_restore  a failed write Vref scan, with and without WR_EYE:
                            every byte failed and skipped by the final eye, no
                            write code from the final eye on, write codes of the
                            step's start
trn_seq_read_eye_override   a clean run of RD_EYE and RD_VREF, overrides of byte
                            2's read DQS code and deskews and of bit 45's deskew,
                            then a run in which they have no passing point: the
                            override values kept, the RD_EYE fail record, both
                            lanes skipped and untouched by the later sweeps
trn_seq_write_eye_override  as above for byte 6 and bit 12 in WR_EYE and WR_VREF,
                            with write DQ codes and write deskews
trn_seq_cycle_override      a clean run of WL, WL_CYCLE and WR_EYE, overrides of
                            byte 3's leveled code, write DQ code and write
                            deskews, then WL_CYCLE and WR_EYE with no candidate
                            for the byte: candidates from the overridden code,
                            every override value kept, the byte skipped by WR_EYE
==========================  =======================================================

With the testbench's latencies (an op to its read data 12 cycles, the eye's
``point_done`` 2 cycles after the last result) one rank with every step,
the default settings and N = 8 takes 145,994 cycles, refreshes included, and
a window 75 cycles from the grant to the hand-back (trn_seq_one_rank and
trn_seq_window). The figures of the block are measured at the top level.
