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
ow_seq            Run state machine, drain detection, ports
ow_seq_fetch      Instruction fetch, checks, loop control, pass register
ow_seq_loop       Loop stack of four levels
ow_seq_emit       Step register, element walk control, hammer and pause
ow_seq_walk       Five-field address walker
ow_seq_pkg        Pass descriptor type and the drain window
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
run        ow_run_if.seq       run start, active and halt out, idle flags in
step       ow_step_if.source   steps to the address map
=========  ==================  ===============================================

2 Normal operation
==================

2.1 Fetch
---------

The program counter drives ``prog.rd_addr`` straight from a flop. An
instruction takes two cycles on the fetch side: one to read and one to
decode, check and act. All checks of an instruction are made in the decode
cycle from ``prog.rd_data`` and the configuration. ELEMENT, HAMMER, PAUSE,
END and every program error produce a pass descriptor in the pass register,
and LOOP only pushes the loop stack. The fetch side stalls in the decode
cycle while the pass register is full and the emit side does not take it, so
the fetch side is always one pass ahead of the emit side.

A descriptor carries its kind, the instruction index, the loop iteration,
the error code, the selected range and the instruction word.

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
cycles.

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
then counts its cycles. The next step carries ``fence``.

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
             is high. Online and diagnostic, to ACTIVE after one cycle
ACTIVE       ABORT to ABORTING. END or a program error taken by the emit side
             to STOPPING
STOPPING     ABORT to ABORTING. Drained to DONE, or to PROG_ERROR after an
             error
ABORTING     drained to ABORTED
DONE         START to WAIT_DRAIN
ABORTED      START to WAIT_DRAIN
PROG_ERROR   START to WAIT_DRAIN
FATAL        reset only
===========  ================================================================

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
halt           ABORTING, FATAL
ev_done        first cycle of DONE or ABORTED
ev_prog_error  first cycle of PROG_ERROR
ev_fatal       first cycle of FATAL
=============  =================================================

ERROR and ERROR_INDEX are set when the emit side takes the error descriptor,
after every earlier step has been taken, and hold until the next START.

3.2 Drain detection
-------------------

The engine counts as drained in a cycle in which ``issue_idle`` is high,
``cmp_busy`` and ``fmap_busy`` are low, no step is presented and no step was
taken in the two cycles before. STOPPING, ABORTING and PAUSE use the same
test. The two-cycle window follows from the latency of the stages between
the sequencer and issue, listed in the table below for a step taken by the
address map in cycle *t*.

=====  ==============================================================
Cycle  Where the step is
=====  ==============================================================
t      accepted by the address map buffer (``ow_eb``)
t+1    valid at the address map output, taken by the issue buffer when
       its registered ``in_ready`` is high
t+2    ``head_valid`` high in issue
t+3    ``issue_idle`` low, because it is ``drained && !head_valid``
       registered one cycle late
=====  ==============================================================

When the issue buffer cannot take the step in cycle *t*\ +1, its skid slot is
full, so ``head_valid`` is already high and ``issue_idle`` is low by cycle
*t*\ +2. Conversely, ``issue_idle`` high in cycle *c* means that the issue
buffer was empty in cycle *c*\ -1, which needs the address map output to
have been empty in cycle *c*\ -2. A step can then only be in either buffer
in cycle *c* if it was taken in cycle *c*\ -2 or *c*\ -1, and those are
the cycles that the window covers.

A read return leaves issue in the cycle in which its ID is given back, and
the free list shows the ID one cycle later. ``issue_idle`` is one further
cycle late, while the return sits in the address map's decoder register in
the cycle after it leaves issue, where compare already counts it in
``cmp_busy``. Compare holds ``cmp_busy`` until its result is taken by the
failure map, whose input register sets ``fmap_busy``. No cycle is therefore
left uncovered between issue, the decoder, compare and the failure map.

The argument depends on the address map buffer and the issue input buffer
being ``ow_eb`` stages and on ``issue_idle`` being registered once. A change
to either unit must keep the window of ``STEP_HIDDEN_CYCLES`` in
``ow_seq_pkg`` in step. An ``addr_busy`` flag from the address map in
``ow_run_if`` would remove the address map from the argument, but the issue
stages would still need the same window.

3.3 Abort and fatal errors
--------------------------

Outside ACTIVE the emit side loads no descriptor and stops walking. A step
already presented stays valid until it is taken, so the step channel keeps
persistency. Issue takes and drops it while ``halt`` is high.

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
      as both first and last rank, first row at or above the window's
      first row and last row at or below its last row
====  =====================================================================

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
cycle of read latency and gives every other input a port. The tests in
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
drain_follows_issue            ``issue_idle`` low only three cycles after each
                               step, DONE two cycles after issue goes idle,
                               PAUSE counted from the last op
fatal_stops_at_once            fatal in mid-run, START ignored after it
diagnostic_loop                repeats and iterations, opcode and window errors
step_rate                      one step a cycle in a pass, at most two cycles
                               between passes
reset_mid_run                  reset in mid-element, START in the first cycle
                               after it
abort_while_waiting            ABORT in WAIT_DRAIN and in STOPPING
random_programs                25 random programs with loops, hammer, pause and
                               an occasional broken instruction
=============================  =================================================

The step comparison covers the ops up to ``op_count``. The specification
defines the ops of an element but not the step fields, so ops past the count
being zero is a rule of this design. It is checked by ``a_step_element`` and
not by the model comparison.

The two-cycle bound of drain_follows_issue comes from section 3.2 and not
from the specification, which gives no drain latency.

The bound checker ``ow_seq_chk`` holds the assertions in the table below.

===================  ======================================================
Assertion            Check
===================  ======================================================
u_step, u_pass       persistency of the step channel and of the pass
                     register, outside the START that flushes it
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
===================  ======================================================
