.. ===========================================================================
.. trn_architecture.rst : training block structure and flows
.. ===========================================================================

===================================
Owerri PHY training architecture
===================================

1 Structure
===========

``ow_trn_top`` is placed between the DDR4 controller's DFI and the PHY's DFI
of the Owerri-MBIST channel. It runs on the DFI clock (300 MHz in the system,
synthesized at 320 MHz like the BIST) with one synchronous reset. Seven units
are connected through SystemVerilog interfaces with modports, and the top
level has flat ports. The units are listed in the table below.

============  ================================================================
Unit          Contents
============  ================================================================
ow_trn_dfi    One register stage each way, the owner mux of the command and
              write-data paths, the PHY-master handshake, the tag queue and
              read routing, protocol checks
ow_trn_cmd    DDR4 commands in phase 0, data enables in any phase, per-rank
              timing counters, write patterns, the tag of each read
ow_trn_seq    Run control, ownership requests, the steps of each rank and
              their sweeps, refresh debt, abort and restore, tracking windows
ow_trn_eye    576-bit compare against regenerated data, write-leveling and
              gate samples, k-of-N vote, edge, center and deskew arithmetic,
              Vref scan trackers
ow_trn_track  Read and gate votes with their epochs, steps, drift limits,
              window probe codes and decisions
ow_trn_codes  Code channel arbiter and output register, master copy of every
              code, eye edges in RAM and fail masks
ow_trn_regs   APB slave, settings, status, interrupt, overrides and result
              access
============  ================================================================

The BIST's library is used unchanged: the elastic buffer and FIFO on every
channel that can stall, the RAM wrapper for the eye edges, and the bound
handshake and queue checkers.

::

   controller DFI ──► ow_trn_dfi ──► PHY DFI
                        ▲    │ returned bursts with tags
           trainer drive│    ▼
   ow_trn_seq ─ops─► ow_trn_cmd    ow_trn_eye ◄── WL samples
      ▲  │  ▲                          │ results
      │  │  └──────── eye control ─────┘
      │  └─ sweep codes ─► ow_trn_codes ──► PHY code channel
      │                      ▲     │ applied codes
      └─ windows ─ ow_trn_track ◄──┘ ◄── read bursts and phase flags
                       │ epochs to ow_trn_dfi, steps to ow_trn_codes
   APB ─► ow_trn_regs ─► settings, run control, overrides, results, irq

2 DFI path and ownership
========================

The DFI has no backpressure, so the DFI path is a plain pipeline. Every
signal passes one register in each direction, and the owner mux sits in front
of the registers that face the PHY. The command path (all phases, with
``cke``, ``odt`` and ``reset_n``) is switched at the hand-over edge. The
write-data path is switched once the controller's last write data has
passed, which the DFI path counts from the controller's last WR, and once
every controller read decoded before the grant has sent its read enables.
The read path is never switched. Read enables of both owners are ORed, and
every burst start pushes an entry into an in-order tag queue of 32 entries
holding the owner, the rank, the read epochs of that rank and the block's
read tag. Each returned burst pops the head, goes to the controller when it
was the controller's, and is presented with its tag and the PHY's sideband
flags to the eye unit and the tracker one cycle after it arrives.

The sequencer asks for the DFI through ``own.request``. The DFI path turns it
into ``phymstr_req`` with the grant-limit counter, takes the grant only while
the request is still up, and hands back after the sequencer has dropped the
request and the controller has dropped its ack. An ack that comes as the
request is refused or aborted is no grant. The controller sees
``phymstr_req`` low within a cycle of its ack and keeps the refreshes it had
postponed. The sequencer raises a new
request only after the previous hand-back has completed. A controller
command or write-data enable that arrives while the block owns the path is
dropped and counted.

3 Commands
==========

The sequencer sends operations (MRS, ACT, PRE, PREA, REF, WR, RD, MPR write
and read, write-leveling pulse, wait) to the command generator, which holds
each until every timer it needs has run out. Timers are per rank, from the
timing registers rounded up to DFI cycles, with a bank rule applied to every
bank of the rank since the block opens one training row at a time. A command
goes out in phase 0 and its data enable follows at the programmed latency in
whatever phase that falls, rotated across the cycle boundary with its data.
Write data is the package's keyed pattern of the seed and the burst's key,
regenerated at the compare, so nothing is stored. ``ops.idle`` tells the
sequencer when no op is held, no data enable is owed and every timer that a
mode-register write or a precharge would need has run out.

4 Training flow
===============

A run trains the selected ranks in ascending order. On the grant every
present rank's grant debt of refreshes is paid at once. Each rank then runs
its enabled steps: write leveling (phase of DQS against CK), gate (middle of
the read preamble in MPR preamble training), read eye with deskew, read
Vref scan, write-leveling cycle select (the whole CK at which the most bits
read back), write eye with deskew, and write Vref scan in VrefDQ training
mode. The two Vref scans end with a final eye sweep at the chosen point, in
which the minimum width is applied.

Every step is a sweep of one code kind. At each point the sequencer writes the
point's code to every byte still in the run through the code channel, waits
the PHY's four-cycle apply time, issues N bursts or pulses, and waits for the
eye unit's vote of all N results before the next point. The eye unit keeps
per-bit failing-result counters, votes each bit per point, tracks the widest
passing run per bit (or the first edge per byte), and at the end of the sweep
gives edges, centers, deskews and widths computed by shifts. A lane that fails
a step gets back the codes that the PHY held before the step, is recorded in
the fail mask of its rank and step and is left out of later sweeps, and the
run goes on. The sequencer copies those codes at the step's start, at the
time that the training interface specification, section 8.4, sets.

Refresh is owed to each rank while the block owns the DFI. The sequencer
keeps a debt per rank from one interval timer, refreshes ranks in normal
mode at point boundaries, pulls in what the DRAM allows before
write-leveling, MPR or VrefDQ training mode (where REF is not allowed), and
splits a long sweep with a mode exit and entry when the debt comes too close
to the limit. The amount it may pull in is bounded by the grant debt,
because the controller may have postponed anything from none to the grant
debt when it acked. Before the hand-back every rank's debt is paid. The DRAM
counts its refresh intervals on its own phase, up to one interval ahead of
the block's timer, so the controller counts one refresh as postponed when it
gets the DFI back.

At the end every changed mode register is written back, the banks are
precharged, owed refreshes are issued, and the DFI is handed back. ABORT
takes the same path from the next op boundary after the reads in flight have
returned.

5 Tracking
==========

Read tracking is passive. For every returned burst of a tracked rank, from
the controller or from a window, the tracker adds the PHY's early and late
flags into a signed counter per rank, byte and code (read DQS, gate). A
counter that reaches its threshold sends a one-tap step through the code
channel. Each rank and byte has a two-bit read epoch, recorded in the tag of
every burst when its enable enters the DFI register stage. The epoch advances
three cycles after the PHY accepts a read DQS or gate code of the byte, so
bursts sampled under the older code carry the older epoch and do not vote,
and the byte counts no votes in between. Read-code overrides are spaced
further apart than the longest read round trip, so an old epoch never wraps
around to the current one. Read tracking follows its target drift only with
mission reads to the rank (one burst per 16 cycles in the target). With the
defaults and two tracked ranks, the two reads of each window follow no more
than about one tap per 197,000 cycles.

Write tracking is active. At a programmed interval the sequencer takes the DFI
for one tracked rank in turn. A due window is taken only in a cycle with no
run busy and the previous hand-back complete, and it requests the DFI three
cycles later. A START accepted in the cycle the window is taken or later
requests the DFI after the window's hand-back or refusal. After the write
switch the sequencer opens the training row, and once the code output register
is empty the tracker latches each byte's write DQ center. Each byte's code is
set a guard inside the left edge of its trained eye and one burst is written
and read back. As soon as that write's data has passed, the code is set a
guard inside the right edge for a second write and read, without waiting for
the first read. The tracker moves each byte by one tap from its latched
center, away from a failing probe. The probe codes do not change the tracker's
current values. The decided codes are written back, the row is closed, and the
DFI is handed back four cycles after the last code transfer. A move or step
that would pass the drift limit or the field end is not sent, and the lane is
flagged and held until software clears the flags.

6 Codes
=======

Sweep and window codes from the sequencer have priority over tracking steps,
which have priority over software overrides. One code a cycle leaves through
an output register that holds it until the PHY takes it, which the PHY does
within 16 cycles. A waiting tracking step carries a value computed from the
code before it, so it is dropped when a sweep code or an override of the
same code is transferred first. The override buffer is held from a window's
request to its hand-back or refusal. The transfer updates the master copy in
the same cycle, and the applied monitor tells the sequencer and the tracker
the code and its source. The master copy and the fail masks are flops
cleared by the reset. The eye edges are held in RAM behind the library's
1R1W wrapper, and a flop per entry makes an entry that was never written
since reset read as zero.

7 Protocol model
================

``model/ow_trn_handover.m`` is a Murphi model of the hand-over, run by
``make model`` outside CI. It has two ranks. Rank 0 carries the
controller's reads, is tracked by one read DQS code with votes and one-vote
steps, and gets the tracking windows. Rank 1 is trained by a run of one
write-leveling or MPR step of two points with one read each. It contains the
controller (reads and writes with their enables owed across the grant,
drain, ack at any time including after a refusal, ack drop, and a command
while the block owns the path), the DFI path's request register, grant-limit
counter, write switch and hand-back, an in-order tag queue of two entries,
the code channel with its output register, three sources and a one-entry
override buffer, the applied monitor and the epoch, the sequencer's run,
window, abort and refusal paths, and the refresh debt with the DRAM's own
count, scaled from a limit of eight to two, for every legal grant debt and
pull-in. The checks are listed in the table below.

=================================================  ===========
Check                                              Kind
=================================================  ===========
the block drives commands only while it owns the   invariant,
command path, and owns it only while it asked      assertion
for it
a controller command is never dropped while the    assertion
controller owns the path, and its write data
never after the write switch
every read returns to its issuer, and a point's    invariant,
read to that point                                 assertion
a vote never comes from a burst sampled before     assertion
its code applied, and a point read never from a
changing code
mission write data is never written with a         assertion
window's code
the two owners' read enables never meet            assertion
the DRAM is never owed or ahead by more than its   invariant,
limit, is owed at most one less inside a mode,     assertion
and the controller resumes with nothing owed
runs and windows end and the controller gets the   liveness
DFI back
=================================================  ===========

Each copy of the model in the table below takes an earlier form of a rule in
place of the specified one and fails the check named there. The specification states
each specified rule, and each trace is a directed case for the top-level
tests.

=================================================  ===========================
Earlier rule in the copy                           Check that fails
=================================================  ===========================
pull in PULL_IN refreshes whatever the grant debt  DRAM ahead by more than its
                                                   limit
restore and hand back without paying the debt      controller resumes with a
                                                   refresh owed
grant on an ack seen while ``phymstr_req`` is      the block owns the path
still high after the request was withdrawn         without asking
a new request made before the previous hand-back   the block owns the path
completed                                          without asking
window probe code sent right after the grant       mission write data with a
                                                   window's code
votes held only while a step is outstanding        vote from a burst sampled
                                                   before its code applied
overrides of a read code back to back              vote from a burst sampled
                                                   before its code applied
write switch ignoring controller read enables      read enables of both owners
still owed                                         meet
=================================================  ===========================

A copy that re-raises the request after a refusal while the refused request is
still up found no fault once the grant needs the request, and the rule is kept
so that the controller never sees a request that nobody wants. A copy that
switches the write path at the grant fails the write-data check, which shows
that check can fail. The margin of one interval inside a mode, left for the
DRAM counting intervals on its own phase, holds with the specified split
point, and the model counts one interval at most from the start of a point to
the end of the mode exit after it.

The model leaves out cycle timing, so the write-latency count, the apply
delay and the PHY's round-trip bound appear only as the order of events they
guarantee. It also leaves out the other steps and more than one mode step a
run, the normal-mode refresh of the other ranks, the phase of the DRAM's own
refresh interval against the block's timer, more than one read a point, the
second probe and the decisions of a window, code values, drift limits and
flags, overrides during a run and overrides of write codes, controller reads
of rank 1, the gate code, protocol-error counting and the reset. It uses three
epoch values, which is a stronger check than the block's four. It explores
3,306,294 states with the liveness check in 44 seconds on eight threads, and
in about two minutes while the machine is loaded (``make model``).
