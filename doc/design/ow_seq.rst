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
ow_seq_pkg        Pass descriptor type and the drain margin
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
since that pass. A hammer pass counts as a pass without writes, and a HAMMER
with a pair count of 0 emits nothing and leaves the fence state alone. Every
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

The engine counts as drained when ``issue_idle`` has been high, and
``cmp_busy`` and ``fmap_busy`` low, for 8 cycles in a row in which no step was
presented. The idle flags do not show a step held in the address map's
buffer or a read return in its decoder register, and the margin covers both.
It assumes that issue drops ``issue_idle`` within 6 cycles of taking a step
from the address map. STOPPING, ABORTING and PAUSE use the same detection.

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

A LOOP fails with code 3 when its count is 0, its last index is not above its
own, four levels are already open, or an open loop ends before its last
index. An opcode above 4 fails with code 1. Running past index 63 fails with
code 1 at index 63. HAMMER and PAUSE have no checks. In diagnostic mode an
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
walk_every_order               three fast axes, both orders, all fields varying,
                               one-address range
walk_random_ranges             random ranges, orders, backgrounds and op lists
walk_full_small_geometry       whole range of a small geometry
loops_nested                   two to four levels, shared last index, 2,100
                               iterations
fence_and_row_order            fence and row order across reads, writes, hammer
                               and pause
hammer_and_pause               hammer rows, pause held by a busy issue
program_errors                 every code 1 to 5 and its index
abort_mid_element              abort under backpressure, then a new run
offline_start_waits_for_drain  WAIT_DRAIN until ``mission_drained``
stopping_waits_for_idle        STOPPING held by issue, compare and failure map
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

The bound checker ``ow_seq_chk`` asserts persistency of the step channel and
of the pass register (outside the START that flushes it), that a new step
appears only in ACTIVE, that busy, run_active and halt follow the state, that
every event enters its state, that FATAL holds, that a presented step clears
the drain detection, and the form of hammer steps.
