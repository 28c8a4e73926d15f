.. ===========================================================================
.. ow_issue.rst : burst issue unit design notes
.. ===========================================================================

======================
ow_issue issue unit
======================

1 Design
========

ow_issue turns the step stream from the map encoder into single-beat AXI
reads and writes. Each step takes one of 64 contexts, which issues the step's
ops in op order. An AR picker and an AW picker each take one ready context a
cycle, round robin, so the ops of many steps overlap. Reads take an ID from a
free list of 128 and writes from a free list of 64. The read tracker holds the
tag of each read ID until R returns, and the write tracker holds the context
and address of each write ID until B returns. Write data is generated after
the pick and leaves through an eager fork as one AW and one W. R and B are
always accepted.

The unit keeps the three ordering rules of the interface specification,
section 10.1. Op order within a step is kept by the context. The pass fence
and the row order are kept at admission, where a step waits at the head of
the input until it may take a context. The unit is split into the modules
listed in the table below.

===================  ========================================================
Module               Contents
===================  ========================================================
ow_issue             input buffer, admission, pick stages, AR queue, read
                     tracker, write tracker, returns, empty and idle flags
ow_issue_ctx         64 contexts, op order, row compare, free context choice
ow_issue_pick        round-robin picker over 64 requests
ow_issue_first       lowest set bit of a request vector, as a balanced tree
ow_issue_ids         ring free list of IDs, reset full
ow_issue_wdata       write credits, data generator, write queue, AW/W fork
===================  ========================================================

The ports of ow_issue are listed in the table below.

=======  =====  =======================  ====================================
Port     Dir    Type                     Description
=======  =====  =======================  ====================================
clk      in     1                        320 MHz clock
rst_n    in     1                        BIST reset, synchronous
cfg      modp.  ow_cfg_if.unit           ``seed`` and ``bg_word`` for the
                                         write data
run      modp.  ow_run_if.issue          ``halt`` in, ``issue_idle`` out
step     modp.  ow_step_if.sink          steps from the map encoder
axi      modp.  ow_bist_axi_if.master    AR, AW, W, R and B to ow_share
ret      modp.  ow_rret_if.source        one read return a cycle, the sink
                                         must keep ready high
werr     modp.  ow_werr_if.source        one pulse for each B that is not
                                         OKAY
=======  =====  =======================  ====================================

2 Admission
===========

Steps enter a two-slot elastic buffer. The step at its head is admitted into
a free context when none of the conditions in the table below holds. It is
checked against registered state only, so admission takes one cycle and never
depends on a pick in the same cycle.

====================  =======================================================
Wait                  Condition
====================  =======================================================
No context            all 64 contexts are busy
Fence                 the step has ``fence`` set and the unit is not empty
Row order             the step has ``row_order`` set and a busy context holds
                      a ``row_order`` step with the same row key
Halt                  ``run.halt`` is set, and the step is dropped instead
====================  =======================================================

The unit is empty when every context is free, both free lists are full, the
AR queue holds nothing picked and the write path holds no credit. Each op in
the unit holds at least one of these from its pick to its response, so the
fence covers a write still waiting in its context after its step's read has
returned, a write in the data generator and a write whose W has not left. The
empty flag is a register. It is cleared in the cycle a step is admitted, so a
fence step behind it is never admitted on stale state.

The row compare checks the head step's 23-bit row key against all 64
contexts in parallel. A row-order step keeps its context until its last
response has returned, so every same-row step still in flight is seen.

A free context with nothing in flight is preferred over a free context that
still waits on responses of its previous step, as described in section 3.

3 Contexts
==========

Each context holds the step as received (``step_t``) and the state listed in
the table below.

===========  ======  ========================================================
Field        Width   Meaning
===========  ======  ========================================================
busy         1       a step occupies the context
next_op      3       index of the next op to issue
reads_out    8       reads issued with this context index and not returned
write_out    1       a write issued with this context index and not returned
===========  ======  ========================================================

The context requests the AR picker when its next op is a read and
``write_out`` is clear. It requests the AW picker when its next op is a write
and both ``reads_out`` and ``write_out`` are zero. A pick advances
``next_op``. Consecutive reads of one step can therefore be in flight
together, a read never passes an earlier write of its step, and a write waits
for every earlier op of its step. An op is read from the step by comparing
its index with each of the six op slots, and an index of 6 or 7 reads as a
zero op. Such an index occurs only past the op count, where the op is not
used.

An ordinary step frees its context in the cycle after its last op is picked.
A row-order step frees it once its last op is picked and ``reads_out`` and
``write_out`` are both zero. ``reads_out`` and ``write_out`` belong to the
context index, not to the step, and are not cleared when a new step is
admitted. The read tracker stores only the context index, so a response of
the previous step in the same context is counted against the new one. The new
step then waits longer than it must, but never too little. Section 2 keeps
this rare by choosing a context with nothing in flight where one exists.

A halt frees every context at once, which drops every op not yet picked. The
counts stay, so responses of ops already picked are still absorbed.

4 Pickers and IDs
=================

The AR and AW pickers are single-cycle round-robin arbiters. Requests above
the last pick are searched first and the rest from index 0, each with a
six-level balanced tree. A picker is enabled only when its channel has a
credit and its free list has an ID, so a pick never stalls. The pick, the ID
pop and the context update happen on the same clock edge.

Read IDs 0 to 127 and write IDs 0 to 63 come from two ring free lists, reset
full with entry *i* holding ID *i*. An ID is popped at the pick and returned
in the cycle after its response arrives, once the tracker has been read.

5 Read path
===========

The cycle after the pick, the picked context's step is read, the read tag is
written to the tracker at the read ID, and the request enters a four-entry AR
queue. The AR credit counts reads from the pick until AR is accepted, so the
queue never overflows. The read tag (``read_tag_t``) fills one 64-bit word of
the tracker, which is one ``fakeregfile_128x64`` behind ``ow_ram_1r1w``.

When R arrives the tracker is read at RID. The R beat waits one register
stage beside the read, and the read return is presented in the next cycle
with ``addr`` = ``{beat_addr, 6'b0}``. In the same cycle the read's context
decrements ``reads_out`` and the ID returns to its list.

6 Write path
============

The cycle after the pick, the picked context's step is read, the write
tracker is written at the write ID, and the write enters ``ow_datagen`` with
the ID and address as its tag. The generator has a fixed latency of
``DATAGEN_LATENCY`` cycles and no stall, so the write credit counts writes
from the pick until the fork takes them from the write queue. The credit loop is
``DATAGEN_LATENCY`` + 3 cycles long, so one write a cycle needs that many
queue entries. The queue has one more, ``DATAGEN_LATENCY`` + 4 (9).

The eager fork offers the queue head on AW and W at once and pops it when
both have taken it. Either channel can lead by one burst. A write whose AW
has been accepted therefore always sends its W, also after a halt. WDATA takes
lanes 0 to 63 of each DDR beat and WUSER lanes 64 to 71, as in the interface
specification, section 2.4.

When B arrives its ID and response are registered. In the next cycle the
write tracker is read, the write's context clears ``write_out``, the ID
returns to its list, and a response other than OKAY is sent on ``werr`` with
the ID, the response and the write's address one cycle later.

7 Halt, reset and idle
======================

``run.halt`` is registered in the unit, because it gates both pickers, so it
takes effect one cycle after it is set. While it is in effect no step is
admitted, steps that arrive are taken and dropped, no pick is made and every
context is freed. Ops picked before the halt complete: reads and writes in
the queues are issued, every write's W is sent, and every response is
awaited. ``run.issue_idle`` is a register. It is set when the unit is empty,
the input buffer holds no step and the last read return and write error have
left.

The BIST soft reset arrives on ``rst_n``. It resets every valid, count,
pointer and context state, and the free lists return to full. Responses of
requests issued before the reset must not reach the unit, which ow_share
ensures.

8 Timing and throughput
=======================

The unit is built for one cycle from register to register at 320 MHz. The
longest paths are the pickers (request logic, the masked and unmasked trees,
the index decode into 64 context enables) and the admission compare (23-bit
compare against 64 contexts, a 64-input OR and the context write enable).
The write queue is split into two slices of 312 bits because synthesis
refuses a flop array above 4,096 bits. The context payload (about 100 bits a
context, 64 contexts) stays in flops, because every context's op list and row
key are read in parallel.
Timing of the unit has not yet been reported by ``make synth``.

The latencies are listed in the table below, from the unit testbench.

============================================  ========
Path                                          Cycles
============================================  ========
step accepted to AR valid                     4
step accepted to AW and W valid               9
R accepted to read return valid               1
B accepted to write error valid               2
============================================  ========

The streaming rates measured by ``make test`` are listed in the table below.
The controller accepts every request, returns reads after 80 cycles and
returns B after 1 to 40 cycles. The target of 0.9 accepted bursts a cycle is
the requirements' streaming target for a sequential March element.
Read-then-write figures count AR and AW together.

==============================================  ========  ===============
Element                                         Target    Measured
==============================================  ========  ===============
sequential read, 2,048 steps                    0.9       1.000
sequential write, 2,048 steps                   0.9       1.000
read then write, row fastest, 1,024 steps       0.9       1.085
read then write, column fastest, 128 steps      0.9       0.017
==============================================  ========  ===============

The column-fastest read-then-write element misses the target, and
``issue_mixed_column`` is a known issue. The row-order rule of the interface
specification, section 10.1, lets a step of such an element issue only after
every earlier step on its row has all its responses. With the column fastest,
consecutive steps share a row, so the element runs one step a read and write
round trip (about 116 cycles). The unit cannot overlap these steps without
breaking the rule, so the rule or the target must change.

9 Verification
==============

The bound checker ``ow_issue_chk`` asserts that R and B ready stay high, that
every R and B carries an outstanding ID, that AR and AW never reuse an
outstanding ID, handshake persistency on the step, AR, AW and W channels,
that AW and W stay within one burst of each other, that no pick is made
during a halt, and that ``issue_idle`` is never set with an ID outstanding.
``ow_issue_chk_ids`` checks each free list's count, pointers and flags and
that no ID is returned to a full list. Immediate assertions in the RTL check
that the AR and write queues never overflow and that a response never finds
its context with nothing in flight.

The cocotb tests run against a controller model in the testbench that
reorders across IDs and between reads and writes, applies random backpressure
on every channel, and injects error responses. The model checks at every AR
and AW that the op is the next one in program order at its address, that the
read or write rule of its step holds, that the fence and row order hold, and
checks every W beat against an independent data generator. Each read return
is checked against the last write to its address in program order, and every
ID and every read must come back exactly once. The tests are listed in the
table below.

======================  =====================================================
Test                    Stimulus
======================  =====================================================
issue_random_ops        eleven passes with random op lists, ranges and
                        backgrounds, all channels throttled, 3% error
                        responses
issue_fence_range       w0, r0 w1 up, r1 w0 down, r0 over eight addresses,
                        AWREADY low for 200 cycles after the last up step
issue_fence_one         the same over a one-address range
issue_row_order         three mixed elements over rows of 16 and 32 columns,
                        one walked in random order
issue_abort_w_owed      halt during a write element with WREADY low and a W
                        owed, steps still arriving after the halt
issue_reset_traffic     reset with reads in flight, a step offered in the
                        first cycle after the reset, then a new March
issue_ids_exhausted     reads, writes and read-then-write steps with
                        responses after 150 to 400 cycles, so every read ID,
                        write ID and context runs out
issue_read_stream       section 8, sequential read element
issue_write_stream      section 8, sequential write element
issue_mixed_stream      section 8, read then write with the row fastest
issue_mixed_column      section 8, read then write with the column fastest
======================  =====================================================

No formal proof of the unit has been run. The tests run on the simulator from
a random start state and on Verilator. Bounded liveness of the admission wait
and of the pickers is not asserted, because both depend on the controller's
response time.
