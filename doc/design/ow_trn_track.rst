.. ===========================================================================
.. ow_trn_track.rst : drift tracker design notes
.. ===========================================================================

==========================
ow_trn_track drift tracker
==========================

1 Design
========

ow_trn_track keeps the read DQS and gate codes of every tracked rank centered
from the PHY's phase and gate flags, and decides the write DQ moves of the
tracking windows. Each rank and byte has a signed vote counter for the read
DQS code and one for the gate code, and a two-bit read epoch shared by both.
A counter that reaches its threshold sends a one-tap step on the step
channel. The unit takes one returned burst every cycle, and the counter
update of the nine bytes and two codes of the burst's rank is one pipeline
stage. The unit is split into the modules listed in the table below.

======================  =====================================================
Module                  Contents
======================  =====================================================
ow_trn_track            votes, counters, epochs, read and gate current and
                        trained values, step checks and step channel
ow_trn_track_window     write DQ centers and trained values, probes, window
                        decisions, write drift and collapse flags
======================  =====================================================

The ports are listed in the table below.

==========  =====  =========================  =================================
Port        Dir    Type                       Description
==========  =====  =========================  =================================
clk         in     1                          DFI clock
rst_n       in     1                          block reset, synchronous
cfg         modp.  ow_trn_cfg_if.unit         tracking settings, PRESENT
reads       modp.  ow_trn_read_if.sink        returned bursts with tags, flags
step        modp.  ow_trn_code_if.source      one-tap steps, priority 2
applied     modp.  ow_trn_applied_if.monitor  codes accepted by the PHY, their
                                              source, output register waiting
epochs      modp.  ow_trn_epoch_if.source     read epochs of every rank, byte
window      modp.  ow_trn_window_if.track     window phase, latched probes,
                                              decisions
stat        modp.  ow_trn_stat_if.track       flags, events, FLAG_CLEAR
trackable   in     4                          trained or loaded ranks
training    in     4                          ranks of the run in progress
load        in     4                          RANKS.LOAD pulses
==========  =====  =========================  =================================

2 Votes
=======

A rank is tracked while TRACK_EN is set and the rank is present, trackable,
not training and not locked. The counters of a rank that is not tracked are
cleared in every cycle. A burst on ``reads`` in cycle *t* is registered with
its per-byte increments and judged in cycle *t* + 1. A byte votes when the
burst is a controller read or a READ_PROBE read of a tracked rank, the tag's
epoch of the byte equals the byte's epoch in cycle *t* + 1, the lane (rank,
byte and code) is not held, no lane of the byte is busy, and no code of the
byte was transferred from another source in the two cycles before. A byte
therefore counts neither code from a crossing of one of its lanes until the
step's epoch advance. A flag pair with both flags set is
no vote. A threshold of 0 turns off the code's votes. A change of either
threshold clears every counter, so that a counter never lies outside its
threshold.

In the same stage the crossing lanes are checked against their field and
drift limit, from the lane's current and trained values. A passing lane gets
a step request and becomes busy. A failing lane is held and its drift flag
set. Either way the counter clears. Doing the check beside the add keeps the
whole decision in one cycle, so a lane never counts in the cycle after its
crossing. The stage holds a 4-to-1 rank select, a 10-bit add and compare and
a 13-bit limit compare per lane, in parallel.

3 Steps and epochs
==================

Requests are served round robin into the step output register, and the
step value is the lane's current value plus or minus one at that time.
Requests of a rank that is not tracked are withdrawn in every cycle, and
such a lane's busy bit clears with its request, so the lane votes again once
the rank is tracked. They are also masked from the round robin in the cycle
the rank stops being tracked. A step already in the output register still
goes out, and the sequencer's copy of the master copy waits for it. The mask
adds one AND gate ahead of the 72-lane round robin, from flops. The
applied monitor is registered once (stage A1) and again (stage A2). The
epoch of a byte advances at the edge that ends cycle *a* + 2 for every read
DQS or gate code accepted in cycle *a*, so the epoch port shows the new
epoch from cycle *a* + 3, as the DFI path requires. Votes of the byte are
dropped in A1 and A2, and from *a* + 3 the epoch compare drops every older
burst. A lane therefore sends exactly one step per threshold crossing,
whatever the code channel's and PHY's delays.

The applied monitor gives the source of every code. A step's transfer
clears the lane's busy bit with the advance. A read DQS or gate code of
another source clears the lane's counter and drops a request not yet
offered. The code channel drops a step of a lane that it takes in the cycle
another source's code of the lane is accepted or in the next one, or that
waits then, so the overtaken step never reaches the PHY, and its lane's
busy bit clears with the other code's advance. Outside training a code of
another source becomes the lane's trained value.

Current values follow every accepted code of the three tracked kinds. When a
rank's training ends, the rank turns trackable or software writes its LOAD
bit, its current values become the trained values and its counters clear.

4 Windows
=========

The center and probe outputs are latched once per window, in the first cycle
in which ``window.opened`` is set and the waiting flag of the applied
monitor, registered with the codes, shows that no code waited in the code
output register in the cycle before, and the offered flag of the monitor,
registered the same way, shows that no write DQ override of the window's
rank was offered to the code channel in that cycle. Every code transferred
before the latch has then reached the centers. The second condition is
needed because an override offered before the window's request stays
offered while the code channel refuses it, and a tracking step that waits
behind a read DQS override of its lane can hold it off until the output
register has run empty. The wait is bounded, because no override is newly
offered during a window and the steps that can go ahead of the offered one
come only from requests already raised and from reads in flight at the
grant. ``window.latched`` is set from the next cycle until
``window.opened`` falls, and the sequencer sends no probe before it.
``byte_ok`` is registered from ``window.rank`` in every cycle. For each
byte, ``offset = max(half - GUARD, 1)``, where *half* is the byte's
``trained_half`` from the rank's last training, or WRITE_MIN/2 when none was
given since reset, and the probes are the center minus and plus the offset,
clipped to 0 and 127. ``byte_ok`` is set for a tracked rank and a byte with
neither a write drift flag nor a collapse bit. On ``window.result`` every
byte that is not held is decided from its latched center: left fails
only, +1; right fails only, −1; both fail, center kept and COLLAPSE set. A
byte the window did not probe is skipped by the eye and passes both
probes, so it keeps its center, and a change of TRACK_EN or CODE_LOCK during a window acts
after it. A move past the field or further than WRITE_LIMIT from the trained
value sets the write drift flag instead. ``decided`` and the new centers are
registered in the same edge.

During training every write DQ code sets the byte's center. Outside
training the sweep codes of the window's rank while its centers are latched,
which are the probes and the decided values, change neither the center nor
the trained value. Every other write DQ code outside training sets both, an
override whatever its value and a run's code that the PHY takes after
TRAINING has cleared, so the two follow the master copy.

5 Flags and interrupts
======================

DRIFT_FLAG bits are the held lanes (read, gate) and the write drift flags.
``drift_event`` pulses in the cycle after a read or gate lane is newly held,
or in the cycle after a window decision newly sets a write flag, and
``collapse_event`` likewise for COLLAPSE. ``flag_clear`` of a rank clears
its flags, which releases the held lanes.

6 Limits
========

- The epoch has four values. Four transfers of one byte's read codes within
  one read round trip let one older burst vote.

7 Verification
==============

The bound checker ow_trn_track_chk asserts persistency of the step channel,
step codes inside their field, at most one outstanding step per lane, that
a counter moves or a lane turns busy only after a burst of matching epoch,
counters inside their thresholds and probes on both sides of their center.
It also asserts that a window's centers are latched only two cycles after a
cycle with no code waiting in the output register and no write DQ override
of the rank offered, that the latched centers and probes do not change until
the window ends, and that no write DQ override of the window's rank is
transferred in the latch cycle or while they are latched.
The unit testbench (list trn-track) runs the tests below against a Python
model of votes, epochs, steps, limits and windows, with a PHY that applies
each code four cycles after its acceptance and a code channel that takes
steps after a random delay.

=======================  =====================================================
Test                     Stimulus
=======================  =====================================================
trn_track_epoch_filter   back-to-back bursts of four ranks, thresholds 2,
                         random step delays, exactly one step per crossing
trn_track_drift_limit    field ends and drift limits of both codes, held
                         lanes, FLAG_CLEAR
trn_track_override       drifting centers with overrides during tracking
trn_track_lock           locked, untrackable and training ranks, sweep and
                         probe reads, TRACK_EN and lock toggles, threshold 0
trn_track_window         probes, decisions, collapse, write drift limit,
                         overrides equal to a probe or the center, overrides
                         still waiting when the window opens
trn_track_late_dq        an override transferred 1 to 11 cycles after the
                         window opens is in the latched center and probes,
                         and with WRITE_LIMIT 1 the design moves one tap
                         from the last override and flags the next move
trn_track_dq_value       overrides of the center plus or minus the probe
                         offset, and of the center at the drift limit
trn_track_late_run_dq    write DQ codes of a run that the PHY takes after
                         TRAINING clears, before RANKS.LOAD, after the rank
                         turns trackable and while a window opens
trn_track_untracked      requests of 17 or 18 lanes behind a slow code
                         channel when the rank is locked, trained or TRACK_EN
                         clears: at most one step after it, steps again once
                         tracked
=======================  =====================================================

Three rows of the training block's mutant table lie in this unit (the
reset of the threshold copies, the read DQS update of the current value and
the window's drift bound), and ``make mutants`` runs them against the tests
named there. No other broken copy of the unit is kept, and the results of
earlier ones are not recorded. The top-level test
trn_override_refused_at_request was run against the unit without the
offered flag in the latch condition, and trn_track_late_dq against a copy
whose write DQ overrides do not set the trained value. Both failed.
