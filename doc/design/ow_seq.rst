.. ===========================================================================
.. ow_seq.rst : program sequencer and run control
.. ===========================================================================

=====================
Owerri-MBIST ow_seq
=====================

1 Design
========

ow_seq runs the program of the interface specification (sections 6 and 7)
and turns it into a stream of steps, one step for each address of an element
pass. It is split into a fetch side, which reads and checks instructions and
keeps the loop stack, and an emit side, which walks addresses and presents
steps. The two meet at a one-entry pass register. The run state machine sits
in ``ow_seq`` itself. The modules are listed in the table below.

================  ==========================================================
Module            Function
================  ==========================================================
ow_seq            Run state machine, drain decision, window-change stop
ow_seq_fetch      Instruction fetch, checks, loop control, pass register
ow_seq_loop       Loop stack of four levels
ow_seq_emit       Step register, element walk control, hammer and pause,
                  windows in use
ow_seq_walk       Five-field address walker
ow_seq_pkg        Pass descriptor type and the window check
================  ==========================================================

The ports are fixed by the top level and are listed in the table below.

=========  ==================  ===============================================
Port       Type                Use
=========  ==================  ===============================================
clk        logic               320 MHz clock
rst_n      logic               BIST reset (block reset or soft reset)
cfg        ow_cfg_if.unit      mode, DIAG index, geometry, ranges, windows
prog       ow_prog_if.seq      program store read, one cycle latency
ctl        ow_seq_ctl_if.seq   START and ABORT in, state, error and events out
run        ow_run_if.seq       run start, active, halt, engine idle and
                               windows busy out, idle flags, drain and fatal
                               in
step       ow_step_if.source   steps to the address map
=========  ==================  ===============================================

2 Normal operation
==================

2.1 Fetch
---------

The fetch side is cleared by ``run_start`` and begins to read in the first
cycle of ACTIVE, so the first instruction is checked against the windows
that are active once a drain at START has ended. The program counter drives
``prog.rd_addr`` straight from a flop. An instruction takes two cycles on the fetch side: one to read and one to
decode, check and act. All checks of an instruction are made in the decode
cycle from ``prog.rd_data`` and the configuration. ELEMENT, HAMMER, PAUSE,
END and every program error produce a pass descriptor in the pass register,
and LOOP only pushes the loop stack. The fetch side stalls in the decode
cycle while the pass register is full and the emit side does not take it, so
the fetch side is always one pass ahead of the emit side.

A descriptor carries its kind, the instruction index, the loop iteration,
the error code, the selected range, the mask of active windows that hold the
range (``hits``) and the instruction word. The mask is computed in every mode,
and an element or hammer fails with code 5 when it is empty in online and
diagnostic mode.

Because the fetch side runs one pass ahead, a commit can change the windows
between the check of a pass and its start. The ``cfg.window_commit`` pulse
announces a set that is active from the next cycle. A descriptor in the pass
register after the pulse, including one decoded in the cycle of the pulse,
is withdrawn for the next cycle and its mask is computed again from the new
set. In online and diagnostic mode an element or hammer whose mask becomes
empty is turned into a code 5 error at its index, and a code 5 error whose
mask is no longer empty is turned back into its element or hammer, after
which the fetch side leaves its halt and goes on as after the pass. A
descriptor taken in the cycle of the pulse keeps its old mask (section 3.4).

2.2 Loops
---------

Each loop level holds the first and last instruction of its body, the count
less one and a 16-bit iteration counter. After a pass whose index equals the
last instruction of the innermost loop, the fetch side either starts the next
iteration at the body's first instruction, in the same cycle, or pops the
level. A pop takes one further cycle for each outer level that ends at the
same instruction. The iteration field of a step is the low 11 bits of the
innermost level's counter, or zero outside any loop.

2.3 Address walk
----------------

ow_seq_walk holds a start value, a stop value and a current value for each of
the five fields. In the up order the start is the range's first value and the
stop its last. In the down order the two are swapped and every field counts
down, so the sequence is the up order read backwards. A field moves when
every faster field is at its stop value, and then goes back to its start if
it is at its own stop. The nesting is selected by the fast axis as listed in
the table below.

=========  =====================================
Fast axis  Fields, fastest first
=========  =====================================
0          column, bank group, bank, row, rank
1          row, column, bank group, bank, rank
2          bank group, bank, column, row, rank
3          as 0
=========  =====================================

The compares and the carry chain are made from flops, so the path is a 17-bit
equality, five AND gates, a 17-bit increment or decrement and a multiplexer.

2.4 Steps
---------

The step register presents one step a cycle while ``step.ready`` is high. Its
fields are set when a pass is loaded, and only the address and the fence bit
change within a pass. ``step.addr`` is left zero for the address map to fill.
The fields are listed in the table below.

==============  ==============================================================
Field           Value
==============  ==============================================================
phys            walk address, or hammer row with column 0
ops, op_count   the element's ops, with ops past the count cleared
background      the element's background, codes 5 to 7 sent as solid
element         instruction index
iteration       innermost loop iteration, or the repeat in diagnostic mode
fence           first step of a pass, see 2.5, and every hammer step
row_order       the element has both reads and writes
==============  ==============================================================

The emit side takes a new descriptor only once the last step of the previous
pass has been taken, so one idle cycle separates two passes when the fetch
side is ahead. A program of one-address elements runs at one step every two
cycles. An element or hammer descriptor is not taken while ``run.drain_busy``
is high, nor in the cycle of a pulse that announces a new window, because the
share unit shows that drain only from the next cycle. One at a fenced
boundary whose mask leaves out a window marked by an earlier pass is not
taken until ``engine_idle`` is high (section 3.4).

2.5 Fences
----------

The first step of an element pass carries ``fence`` when the element has a
write, when the last pass that emitted steps had a write, or when a PAUSE ran
since that pass. A hammer pass counts as a pass without writes. Two of these
rules are choices of this design and go beyond the specification: the fence
after a PAUSE, and a HAMMER with a pair count of 0, which emits nothing and
leaves the fence state alone. Every
pass boundary of the specification starts a new descriptor, including a loop
iteration and a diagnostic repeat, so the rule is applied at each of them.
The fence state is cleared by START.

2.6 Hammer and pause
--------------------

A HAMMER with pair count *n* emits 2 *n* steps, row A first. Each step has
one read op, background 7 (not compared), column 0 and ``fence`` set, so
issue holds each one until the previous has returned.

A PAUSE emits nothing. It waits until the engine is drained (section 3.2) and
then counts its cycles. The next step carries ``fence``. A PAUSE after a pass
with a write, or before an element with one, releases the windows in use
(section 3.4).

3 Run control
=============

3.1 States
----------

The run states and their exits are listed in the table below. ``run_start``
is high for the first cycle of WAIT_DRAIN.

===========  ================================================================
State        Exit
===========  ================================================================
IDLE         START to WAIT_DRAIN
WAIT_DRAIN   ABORT to ABORTING. Offline, to ACTIVE once ``mission_drained``
             is high. Online and diagnostic, to ACTIVE once ``drain_busy``
             is low
ACTIVE       ABORT to ABORTING. A window change, END or a program error
             taken by the emit side to STOPPING
STOPPING     ABORT to ABORTING. Drained to DONE, or to PROG_ERROR after an
             error
ABORTING     drained to ABORTED
DONE         START to WAIT_DRAIN
ABORTED      START to WAIT_DRAIN
PROG_ERROR   START to WAIT_DRAIN
FATAL        reset only
===========  ================================================================

A window change (section 3.4) in ACTIVE moves to STOPPING like a program
error, with ERROR 9 and ERROR_INDEX the running instruction, and ``halt`` is
high in that STOPPING, so issue drops the ops it has not issued. ABORT takes
priority over a window change, and a window change over a program error or
END taken in the same cycle.

``run.fatal`` moves every state other than FATAL to FATAL in the next cycle,
also when no run is in progress, and ERROR takes ``run.fatal_code`` with
ERROR_INDEX zero. START is ignored in FATAL. ABORT in a state that is not
busy is ignored. ABORT in STOPPING after a program error ends in ABORTED with
the error code kept.

The outputs are decoded from the state as listed in the table below.

=============  =================================================
Output         High in
=============  =================================================
busy           WAIT_DRAIN, ACTIVE, ABORTING, STOPPING
run_active     ACTIVE, ABORTING, STOPPING
halt           ABORTING, FATAL, STOPPING after a window change
engine_idle    no step in the step register, ``addr_idle`` and
               ``issue_idle`` high
ev_done        first cycle of DONE or ABORTED
ev_prog_error  first cycle of PROG_ERROR
ev_fatal       first cycle of FATAL
=============  =================================================

ERROR and ERROR_INDEX are set when the emit side takes the error descriptor,
after every earlier step has been taken, and hold until the next START.

3.2 Drain detection
-------------------

Each stage between the sequencer and the controller reports its own
contents, so the sequencer needs no knowledge of their latency. The flags
are listed in the table below.

===============  ==============  ===========================================
Flag             Source          Low while
===============  ==============  ===========================================
``step.valid``   ow_seq          a step is in the step register
``addr_idle``    ow_addr         a step is in the address map buffer, which
                                 is the output valid of its ``ow_eb``
``issue_idle``   ow_issue        a context, ID, write data credit or AR
                                 entry is in use or a step is in the input
                                 buffer, registered once
===============  ==============  ===========================================

``issue_idle`` is registered, so it also goes low in the cycle after a step
is taken into the issue input buffer, before ``head_valid`` can show it. A
step in transit is therefore always seen by one flag. It is in the step
register in the cycle of its handshake with the address map, in the address
map buffer from the next cycle until its handshake with issue, and seen by
``issue_idle`` from the cycle after that.

``engine_idle`` is the AND of the three, driven on ``run.engine_idle`` for
the share unit, which releases held windows with it. The engine is drained
when ``engine_idle`` is high, ``cmp_busy`` and ``fmap_busy`` are low and the
emit side is idle. STOPPING and ABORTING use this decision, and PAUSE uses it
without the emit side. All inputs are flops or an AND of flops.

A read return leaves issue in the cycle in which its ID is given back, and
``issue_idle`` is low until the free list shows the ID. The return is in the
address map's decoder register in the next cycle, where compare counts it in
``cmp_busy``, and compare holds ``cmp_busy`` until the failure map's input
register sets ``fmap_busy``. No cycle is left uncovered between issue, the
decoder, compare and the failure map.

3.3 Abort and fatal errors
--------------------------

Outside ACTIVE the emit side loads no descriptor and stops walking. A step
already presented stays valid until it is taken, so the step channel keeps
persistency. Issue takes and drops it while ``halt`` is high.

3.4 Windows in use
------------------

The emit side keeps a mask of the windows in use. When an element or hammer
starts, its ``hits`` are added to the mask, or replace it at a fenced
boundary. A boundary is fenced when the starting element has a write or the
last pass that emitted steps had one. The fence of hammer steps and the fence
after a PAUSE (section 2.5) keep the order of ops only and leave the mask
alone. A pass at a fenced boundary whose ``hits`` leave out a marked window
waits for ``engine_idle`` before it starts, so the replaced windows are
released only once every op of the earlier passes has its response. When the
old mask lies within the new ``hits`` the fence is left to issue and the pass
starts at once, so a run inside one window keeps its rate. The mask is
cleared at START and in every state other than ACTIVE, STOPPING and ABORTING,
which is the end of the run and the end of an abort.

A PAUSE is a fenced boundary as well when the last pass that emitted steps
had a write or the descriptor waiting on the pass channel is an element with
a write. The mask is then cleared in the first cycle of the wait or count
with ``engine_idle`` high and, for the second case, the descriptor valid.
The fetch side loads the PAUSE's successor as soon as the PAUSE is taken. It
passes over LOOP instructions in two cycles each and unwinds one loop level
per cycle, so the descriptor is valid at the latest 14 cycles after the
PAUSE is taken (four loops left and four entered), which is within the first
13 cycles of its count. Of two PAUSE instructions in a row only the second
sees the element, so a read-only pass before them keeps its windows through
the first.

The mask is driven to the share unit as ``run.windows_busy``, which tells it
which old window versions are still needed. It is a register that follows the
mask from the cycle after each start while the state is ACTIVE, STOPPING or
ABORTING. When the run leaves these states the emit side clears its own mask,
but ``run.windows_busy`` keeps its value until ``engine_idle`` is high and is
cleared in the next cycle. A run that ends in DONE, ABORTED or PROG_ERROR is
drained already, so the bits fall one cycle after the end. In FATAL, ops and
IDs can remain, and the bits stay until they are gone or a reset clears them.
A bit therefore falls only in the cycle after ``engine_idle`` was high, at a
fenced start that leaves the window, in a fenced PAUSE or after the run, so
every op in the sequencer, the address map, issue and the share unit's BIST
stage, and every response still owed, belongs to a window in the mask. The
window-change stop below uses the combinational mask, not this register.

In ACTIVE a ``cfg.window_commit`` pulse whose ``cfg.window_changed`` meets
the mask stops the run (section 3.1). The mask used here includes the
windows of an element or hammer that starts in the cycle of the pulse,
because that start was checked against the old set. Such a start is only
possible when the pulse announces no new window. ERROR_INDEX is the index
of the pass started in that cycle, or else of the last element, hammer or
pause started.

4 Program checks
================

Each instruction is checked in its decode cycle. An ELEMENT is checked in the
order of the table below, and the first failing check gives the code.

====  =====================================================================
Code  Check
====  =====================================================================
2     op count 0 or above 6
4     for each field, first above last or last above the geometry
5     online or diagnostic mode, and no valid window with the range's rank
      as both first and last rank and both the first and the last row
      from the window's first to its last row
====  =====================================================================

The code 5 check is made again for a descriptor held at a commit pulse
(section 2.1).

A HAMMER is checked in the same way. It fails with code 4 when its rank,
bank group or bank is above the geometry or either row is above the last
row, and in online and diagnostic mode with code 5 when no valid window has
its rank and holds both rows. A HAMMER with a pair count of 0 is checked
too. A LOOP fails with code 3 when its count is 0, its last index is not
above its own, four levels are already open, or an open loop ends before its
last index. An opcode above 4 fails with code 1. Running past index 63 fails
with code 1 at index 63. PAUSE has no checks. In diagnostic mode an
instruction at DIAG that is not an ELEMENT fails with code 1 at DIAG, and the
element is checked again at each repeat.

5 Verification
==============

The testbench ``dv/tb/ow_seq_tb.sv`` holds a 64-word program store with one
cycle of read latency, places ow_addr between the sequencer and the step
ports under the reset map of the specification, and gives every other input
a port, ``issue_idle`` among them. The tests in
``dv/tests/test_seq.py`` compare every step field with the reference model
``dv/models/walk_model.py``, which was written from the interface
specification sections 6 and 10.1. The step output sees random backpressure.
The tests are listed in the table below and run under ``make test``.

=============================  =================================================
Test                           Scope
=============================  =================================================
walk_every_order               fast axis codes 0 to 3, both orders, all fields
                               varying, one-address range
walk_random_ranges             random ranges, orders, backgrounds and op lists
walk_full_small_geometry       whole range of a small geometry
loops_nested                   two to four levels, shared last index, 2,100
                               iterations
fence_and_row_order            fence and row order across reads, writes, hammer
                               and pause
hammer_and_pause               hammer rows, pause held by a busy issue
program_errors                 every code 1 to 5 and its index, hammer range
                               and window checks
abort_mid_element              abort under backpressure, then a new run
offline_start_waits_for_drain  WAIT_DRAIN until ``mission_drained``
stopping_waits_for_idle        STOPPING held by issue, compare and failure map
drain_follows_issue            ``issue_idle`` low from the cycle after each
                               step leaves the address map, DONE within two
                               cycles after issue goes idle, PAUSE counted
                               from the last op
fatal_stops_at_once            fatal in mid-run, START ignored after it
diagnostic_loop                repeats and iterations, opcode and window errors
step_rate                      one step a cycle in a pass, at most two cycles
                               between passes
reset_mid_run                  reset in mid-element, START in the first cycle
                               after it
abort_while_waiting            ABORT in WAIT_DRAIN and in STOPPING
random_programs                25 random programs with loops, hammer, pause and
                               an occasional broken instruction
window_change_stop             ERROR 9 at the running instruction with
                               ``halt``, no stop for a window not in use
window_change_same_cycle       a start in the cycle of a pulse that removes
                               its window gives ERROR 9, no start in the
                               cycle of a pulse with a new window
window_added_before_start      a code 5 element turned back by a commit that
                               adds its window before it is reached
window_recheck_before_start    a held descriptor checked again: still inside,
                               moved to another window, or ERROR 5
start_held_by_drain            STATE 1 while a drain runs after START, no
                               element or hammer started during a drain
diagnostic_windows             repeats fenced only with a write, a change of
                               another window ignored, ERROR 9 at DIAG
drain_sees_address_map         STOPPING held while a step sits in the address
                               map buffer and issue is idle
windows_busy_marks             ``windows_busy`` set from the cycle after each
                               start, widened by unfenced elements, replaced
                               at a fenced start, held in STOPPING while issue
                               is busy, cleared after DONE
windows_busy_kept_to_idle      ``windows_busy`` kept after ABORT, a
                               window-change stop and a fatal error until the
                               engine is empty, cleared by a reset in FATAL
                               and in mid-element
window_use_ends_at_pause       a PAUSE after a write clears the mask and
                               ``windows_busy``, so a later commit that widens
                               the window runs on and one that shrinks it
                               gives ERROR 5 at the next element, ERROR 9 in
                               a second PAUSE after a read-only element
offline_window_change          a commit that changes the window of the running
                               element in offline mode leaves the run going
window_use_read_only_boundary  a hammer, and an element after a PAUSE, that
                               follow a read-only element in another window
                               keep that window in use, ERROR 9 at the later
                               pass
window_use_pause_before_write  a PAUSE after a read-only element and before a
                               writing one clears the mask and
                               ``windows_busy``, so a commit that widens the
                               window runs on and one that shrinks it gives
                               ERROR 5 at the writing element, ERROR 9 in the
                               first of two PAUSE instructions
window_use_pause_after_loops   behind four loops left at a PAUSE and four
                               entered after it, the writing element is
                               reached and the mask cleared within the first
                               16 counted cycles (the count start is taken
                               from the next step, one cycle early)
=============================  =================================================

The step comparison covers the ops up to ``op_count``. The specification
defines the ops of an element but not the step fields, so ops past the count
being zero is a rule of this design. It is checked by ``a_step_element`` and
not by the model comparison.

The bound of drain_follows_issue comes from section 3.2 and not from the
specification, which gives no drain latency. The same-cycle rule of
window_change_same_cycle, the recheck of window_recheck_before_start and
the timing of ``windows_busy`` are rules of this design. The expected masks
of the windows_busy tests are computed in the test from the windows and
ranges.
The ow_addr tests in ``dv/tests/test_addr.py`` include idle_flag, which
compares ``addr_idle`` with a count of the steps held under backpressure.

The bound checker ``ow_seq_chk`` holds the assertions in the table below.

===================  ======================================================
Assertion            Check
===================  ======================================================
u_step, u_pass       persistency of the step channel and of the pass
                     register, outside the START that flushes it and the
                     recheck after a commit pulse
a_step_only_active   a new step appears only in ACTIVE
a_step_ops           op count 1 to 6
a_hammer_step        hammer steps are single fenced reads of column 0
a_step_instruction   every step carries the index and iteration of the
                     pass taken for it
a_step_element       op count, ops, background, row order and a walk
                     address inside the range of the element
a_step_hammer        hammer steps on the rank, bank group, bank and rows of
                     their instruction
a_pass_fence         the first step of a pass carries fence when it or the
                     pass before it writes
a_state_move         STATE moves only along the exits of section 3.1 or to
                     FATAL
a_state_start,       WAIT_DRAIN entered only after START, ABORTING only
a_state_abort,       after ABORT and FATAL only after a fatal error
a_state_fatal
a_ev_*               every event enters its state
a_fatal_sticky       FATAL holds until reset
a_abort_idle         ABORT while not busy changes nothing
a_config_stable      mode, DIAG, geometry and ranges stable while busy
a_no_start_in_drain  no element or hammer taken while ``drain_busy``
a_fenced_drained     a fenced start that releases windows only with
                     ``engine_idle``
a_engine_idle        ``engine_idle`` only with every stage empty
a_wait_drain         no move to ACTIVE from WAIT_DRAIN during a drain
a_end_drained        DONE, ABORTED and PROG_ERROR entered only when drained
a_window_stop        a commit that changes a window in use in ACTIVE,
                     online or diagnostic, leads to STOPPING with ERROR 9
                     and ``halt``
a_window_stop_halts  ``halt`` throughout STOPPING after a window change
a_pause_released     no window in use once a PAUSE after a write, or with
                     a writing element waiting behind it, has the engine
                     empty
a_in_use_released    no window in use after the run
a_in_use_marked      a started pass marks its ``hits``
a_busy_step          online and diagnostic, the ``hits`` of the pass of a
                     step are busy in the cycle after the step leaves
a_busy_in_run        ``windows_busy`` equals the registered mask while the
                     run stays in ACTIVE, STOPPING or ABORTING
a_busy_rise          a bit rises only in the cycle after such a state
a_busy_fall          a bit falls only in the cycle after ``engine_idle``
a_busy_cleared       after the run, ``engine_idle`` clears every bit in the
                     next cycle
===================  ======================================================

The bound checker ``ow_addr_chk`` also holds a_idle_after_take,
a_idle_empty and a_busy_holds_step, which tie ``addr_idle`` to the step
buffer.
