.. ===========================================================================
.. architecture.rst : block structure, ordering and budgets
.. ===========================================================================

==========================
Owerri-MBIST architecture
==========================

1 Structure
===========

The block runs on one 320 MHz clock (3.125 ns). Seven units are connected
through SystemVerilog interfaces with modports, and the top level ``ow_top``
has flat ports. The units are listed in the table below.

========  ====================================================================
Unit      Contents
========  ====================================================================
ow_regs   APB slave, control and status, interrupt, program store, windows,
          address map and its check, forwarding of failure-map reads
ow_seq    Program execution, the address walk at one step a cycle, run state
ow_addr   Map encoder for steps, decoder for read returns
ow_issue  Contexts, per-step op order, fences, pickers, ID free lists, read
          and write trackers, write data generation and the AW/W fork
ow_cmp    Expected data regeneration and the 576-bit compare
ow_fmap   Counters, storm summaries, row table and the 256-record log
ow_share  ID prefixing, arbitration, write order, in-flight tracking, local
          error responses, modes, the BIST soft reset and the firewall with
          its own map decoders
========  ====================================================================

The BIST path runs from ow_seq through the ow_addr encoder and ow_issue to
ow_share and the controller. Read data returns through ow_share and ow_issue
(tracker read), the ow_addr decoder, ow_cmp and ow_fmap. The return path never
stalls, so each of its stages accepts one read a cycle.

::

   APB ─► ow_regs ─► configuration, commands and status for every unit

   ow_seq ─step─► ow_addr ─step─► ow_issue ─AR, AW, W─► ow_share ─► controller
                                   │    ▲                 │  ▲  ▲
                     read return ◄─┘    └──── R, B ───────┘  │  │
                         │                                   │  │
                   ow_addr decode ─► ow_cmp ─► ow_fmap       │  │
                                         traffic manager ────┘  │
                                         control CPU ───────────┘

2 Channels and library
======================

Every channel is valid/ready, which is the valid/stop protocol of "Synthesis
of synchronous elastic architectures" (section "The protocol") with stop equal
to not ready. The library provides the three controllers of that reference
and the storage around them, as listed in the table below.

=============  =============================================================
Module         Function
=============  =============================================================
ow_eb          Elastic buffer with two slots on flops, registered valid and
               ready, one token a cycle
ow_fork        Eager fork, each branch takes the token on its own
ow_join        Join, output valid when every input is valid
ow_fifo        Flop FIFO with occupancy
ow_ram_1r1w    1R1W RAM wrapper, fakeregfile_128x64 tiles above 4,096 bits
ow_ram_sp      Single-port RAM wrapper, fakeram7_64x256 or fakeram7_256x256
=============  =============================================================

The reference shows that a buffer on flip-flops needs two slots to hold the
data already sent while a stop travels back, so ow_eb keeps both its ready
and its valid in flops and loses no cycle.

Bound checker modules carry the reference's formal model as concurrent
assertions: persistency on every channel (valid held and data stable while
stopped), the invariant rd ≤ wr ≤ rd + k on every queue, and bounded forward
and backward latency where the unit gives a bound.

3 BIST request path
===================

3.1 Sequencer and walk
----------------------

ow_seq fetches an instruction through a registered read port of the program
store and runs it. An element emits one step a cycle. A step carries the
physical address, the element's ops with their background and invert bits,
the element index, the loop iteration and two ordering bits: ``fence`` on the
first step of a pass where either side of the boundary writes, and
``row_order`` on every step of an element that both reads and writes. The
walk counts five fields between their first and last values, nested as the
fast axis selects. The down order runs every counter from last to first and
is the exact reverse of the up order.

3.2 Ordering rules
------------------

The controller reorders across IDs and AXI orders nothing between reads and
writes, so ow_issue keeps program order per address by three rules.

1. The ops of one step issue in op order. A read waits until every earlier
   write of its step has its B response, a write until every earlier op of
   its step has its response. Consecutive reads of a step may be in flight
   together.
2. A fenced step waits until the unit is empty: every context free, the write
   data pipeline and fork empty and both trackers empty. Counting only issued
   ops is not enough, because a context can still hold an unissued write whose
   read has returned.
3. A ``row_order`` step waits until no earlier ``row_order`` step with the
   same row key ({rank, bank group, bank, row}) holds a context. Such steps
   keep their context until their last response, so a coupling fault between
   columns of one row is seen in program order. Walks with the row fastest
   still overlap steps.

One pass of an element visits each address once, so steps of one pass never
share an address, and rules 1 and 2 give read after write, write after read
and write after write per address.

3.3 Issue
---------

Each step takes one of 64 contexts. An AR picker and an AW picker each take
one ready op a cycle in round-robin order. A read takes one of 128 IDs and a
write one of 64, and an ID returns to its free list with its response. The
read tracker (one ``read_tag_t`` of 64 bits per ID) is a 128 × 64 1R1W RAM,
written at issue and read when R arrives. The write tracker is in flops.

A context is freed when its last op is picked, except for ``row_order``
steps, which are freed by their last response. The in-flight read count and
write flag belong to the context slot and not to the step in it, so a step
admitted to a slot whose previous step still has ops in flight waits for them
as if they were its own. This is conservative and needs no step tag in the
read tracker. A slot with nothing in flight is taken first.

A read-then-write step holds its context for about 90 cycles, so a
sequential read-then-write element at 0.45 steps a cycle needs about 41 of
the 64 contexts. That rate, 0.9 accepted bursts a cycle with reads and
writes together, is the budget for mixed elements. Walked with the column
fastest, such an element stays far below it, because rule 3 of section 3.2
keeps the steps of one row in order.

A picked write reserves a place in the fork before it enters the data
generator, whose fixed latency has no stall. The fork offers AW and W
independently and retires the entry when both have been taken.

3.4 Data and compare
--------------------

One data generator, instanced in ow_issue for write data and in ow_cmp for
expected data, computes the 576-bit burst from the seed, the physical address,
the background and the invert bit. Neither the element index nor the loop
iteration enters the data, so a read regenerates what an earlier element
wrote. The keyed background is four add-rotate-xor rounds on nine 64-bit
lanes, one round a pipeline stage, with no multiplier. ow_cmp delays the
returned data by the generator's latency and computes the fail bits, the DQ
and beat masks and the lane qualifier in pipelined XOR and OR trees.

3.5 Failure map
---------------

ow_fmap processes one compare result a cycle in return order and never
stalls. Lane, row and column storms are summarized in the record of the read
that crosses the threshold, so no read needs more than one record and nothing
is written twice in a cycle. The log is four banks of 64 records, one
fakeram7_64x256 each, selected by the low two bits of the record index.
Records are written in index order, so a bank is written at most every fourth
cycle and a register read of a record finds its bank free within a cycle. A
beat counts toward a lane storm only when at
most two lanes fail in it, so a row fault does not mask every lane. The row
table is a 16-entry CAM on the row key. Back-to-back reads of one lane, row or
column are forwarded in the pipeline, so the result equals processing one read
at a time. Write error responses are counted and the first is captured in
registers, so they never compete with a read for the log.

3.6 Row bitmap and classifier
-----------------------------

The row bitmap is 1,024 words of 64 bits, held in two copies of eight 1R1W
register files each. Each
failing read inside the window sets its bit by read-modify-write at one update
a cycle, with the word of the previous update forwarded. A flop per word
marks it valid since the last START, so START clears the bitmap at once and
no sweep can race the first fail. An update reads the RAM only when its word
already holds data, and a bank row count per bank counts bits that go from 0
to 1. Both copies take every write. The read port of one belongs to the
read-modify-write and that of the other to register reads, so a register
read is served at once under any pattern of fails and no update ever waits.
The second copy costs eight register-file macros.

The classifier reads the log once in index order, one record a cycle where
the log banks are free, and writes each record back with its class. Its rules
read only flops: the masked lanes, a second read port of the column counters,
a second lookup of the row table and the bank row counts.

4 Mission path
==============

4.1 IDs, routing and tracking
-----------------------------

A downstream ID is the source followed by the local ID. ow_share tracks the
BIST by one bit per ID and each mission port by a count per channel and ID. A
response with an unused source or an ID that is not outstanding is dropped,
counted and raised as a fatal error, so no count wraps and no port receives a
response it did not request. W beats follow AW grant order through a
write-order queue of 16 fragments.

4.2 Arbitration
---------------

AR and AW each have an arbiter among the BIST and the two mission ports. The
mission ports share it by weighted round robin with weights of one to four,
their grants interleaved by a small signed balance rather than taken in
turns of a whole weight, so a waiting head has at most one grant of the
other port ahead of it when the weights are equal. The BIST goes first
unless a waiting head blocks it. Each head keeps its own count of counted
cycles and blocks the BIST once that count plus the grants ahead of it
reaches 11. Every grant ahead of a head costs it at most one counted cycle,
either in its own cycle or in a later cycle in which the controller stage
drains the request, so the head is granted by its twelfth counted cycle.
A forwarded head also counts from the cycle after the controller took its
port's previous request, and blocks the BIST once that count plus the
grants ahead plus the requests in the two-slot controller stage reaches 11,
which keeps the bound at the controller port as well. With weights of 4 and 1 the light
port is granted once in twelve grants and the BIST up to seven times, which
an element that uses one slow channel needs. A
PORT_WEIGHT write moves the balance to 1 or 0 on its side of zero, which
never adds a grant ahead of a waiting head. A mission write enters AW arbitration only once its
first W beat is at the port, so a slow W stream on one port cannot fill the
write-order queue ahead of the other port.

4.3 Local error responses
-------------------------

A refused mission request is accepted at once into a local responder, which
counts as its grant. Per port, channel and ID an issue count and a completion
count place the local answer among the ID's responses, and the controller's
next response for that ID is held until the answer has gone. Local R beats
may join a port's R stream at any beat boundary. Joining only between bursts
would deadlock when the controller interleaves bursts of other IDs, because
a held response of the refused ID's successor can sit in front of the open
burst's remaining beats.

4.4 Soft reset
--------------

The BIST soft reset returns ow_seq, ow_issue, ow_cmp and the control state of
ow_fmap to reset together. ow_share takes a BIST write's AW and W in one
cycle through a join, so a BIST in reset never owes a W beat. Responses to
BIST IDs issued before the soft reset are consumed and dropped, and the BIST
port stays not ready until none is outstanding, so new IDs never meet old
ones.

5 Online and diagnostic modes
=============================

5.1 Fragments
-------------

Each mission port cuts its AR and AW heads into fragments of one beat, so a
mission grant carries one beat like a BIST grant and the BIST's part of a
channel's grants is its part of the beats. A controller that holds few
requests open then carries fewer mission beats, because each beat is a
request of its own. The fragment head is a register in front of the arbiters, and the next
fragment's address changes only in bits below 12, so a long burst gives one
fragment a cycle. A write's W credit counts beats that entered the port
against beats claimed by granted fragments, so a fragment becomes eligible
once its first W beat is in the port, whatever the burst type. Each granted
AW fragment pushes its beat count into the port's disposition queue, which
marks ``wlast`` for the controller and pops the write-order queue.

The per-ID tracker of each port and channel keeps one bit per outstanding
fragment, indexed by the ID's issue count, that marks the last fragment of its
burst. The merge reads it at the ID's completion count, so controller beats
of other fragments lose ``rlast`` and their B responses are absorbed into a
per-ID worst-response register. Locally answered fragments carry the same
bit in their responder slot. The per-ID counts therefore count fragments.

5.2 Windows, drain and hold
---------------------------

ow_regs keeps the shadow, pending and active sets. A commit copies the shadow
into the pending set at its write, so later shadow writes never reach it, and
the pending set is taken when ow_share reports no drain and no hold on a
changed window. ow_regs announces it with a one-cycle commit pulse carrying
the masks of changed and new windows, and loads the active set on the next
edge. ow_share loads its held slots, draining marks and drain counts on the
same edge, so no unit sees the new set without its holds and drains.

At the commit pulse ow_share takes the old version of each changed window
into a held slot, loads the drain counts with the next value of the per-ID
forward counts of both ports and channels, and marks the new windows
draining. The forward counts increment at the grant, so a fragment still in
the controller stage is drained as well. A drain count decrements on each controller completion
of its ID, and because responses of one ID return in order, the first
completions are exactly the fragments forwarded before the commit. This drains
a superset of the fragments to the window, since forwarded addresses are not
kept. Each held slot is released on its own, when the sequencer no longer
marks its window busy and no soft reset is in progress, or when the whole
BIST is idle as before. The sequencer's busy mask is the mask of the windows
in use, kept after the run ends until the engine is empty. Every op belongs to
a window of that mask from its element's start until its response, because a
fenced start that leaves a window waits for the engine to drain. ow_issue
holds the ID of an op from its pick until its response, so an op in the BIST
stage of ow_share or at the controller still keeps the engine busy. After a
soft reset ow_issue has forgotten its IDs, so every hold waits until no BIST
ID is outstanding at the controller.

The firewall decodes rank and row of each mission head through the map in
every cycle and compares them with the closed windows of the grant cycle, so
a map change is seen by heads that were loaded before it. ow_share holds its
own map decoders for this, so the decode, the window compare and the grant
form one path inside the unit and are timed as one path when the unit is
laid out alone.
BIST requests enter a two-slot stage in ow_share. The address at the stage
input is decoded and compared with the four active windows and the four held
slots, and the eight hits are stored with the request. The stage head is
decided in every cycle against the valid, draining and held masks of that
cycle, so one channel can be granted in consecutive cycles. Slot contents
change only on the activation edge, where the stored hits are remapped: the
hit of a changed window moves to its held slot, and the hits of changed and
new windows are cleared. A request in the stage belongs to a busy window,
which stays in the BIST set until the request has its response, so a held
slot released meanwhile never turns an allowed request into an outside one.

ow_seq keeps a mask of the windows in use. A window's bit is set when an
element or hammer whose range lies in the window starts. It is cleared once
every earlier op has its response, at a fenced pass boundary whose next
element or hammer does not use the window, in a PAUSE after a writing pass
or before a writing ELEMENT, and after the end of the run. A commit pulse whose changed mask meets it stops
the run with the window-change error. ow_seq starts no element or hammer
while a drain is in progress.

5.3 Token bucket
----------------

The bucket is a 12-bit register with eight fraction bits. It gains SHARE/256
for each data beat on W and R at the controller port, or one whole token in
a cycle with no data beat while no mission head holds back the refill, and
loses one token per BIST grant. A head holds back the refill when it takes
part in arbitration, or when only the controller side keeps it out
(interface specification, section 10.6). A full controller stage counts as
the controller side only while no untaken response stops the controller's
response channel and, for a write, while the controller holds back a W beat
or the W beats due next are not held back by their initiator. Counting every
head behind a full controller stage as not holding back the refill would let
idle refills push a 1/8 share to about 17.5% when the controller stalls AR
and R at random. A DDR4-2400 channel leaves at least 256
idle cycles in 4,096 at 320 MHz, which would otherwise lift a 1/8 share to
about 19%. The grant compares the registered level against one and two tokens. Below
two, a BIST read that may be granted masks the BIST write before AW
arbitration, so a vetoed BIST turn never leaves AW without a grant while a
mission fragment waits.

5.4 Hammer reads
----------------

Each hammer read carries a fence, so it waits for the previous one to return
and the controller cannot merge them into one row activation.

6 Protocol models
=================

Three Murphi models, run by ``make model`` outside CI, check the ordering
and window protocols at the smallest size at which requests collide.

``model/ow_order.m`` is a model of the messages. It has three addresses on two
rows, two contexts, two read and two write IDs, and a program up(w0),
up(r0,w1), down(r1,w0), up(r0) that runs again and again. The controller
performs and answers requests in any order. A stray response, the fatal stop
and the soft reset with its generation of IDs are included, and a response
that the issue unit does not expect is an error. A start state with a
coupling fault (a rising write to address 0 sets address 1 of the same row)
must make the run see a mismatch. It checks that a read and a write of one
address are never outstanding together, that the issue unit owns exactly the
outstanding IDs, that every read sees its last write, that the coupling fault
is caught, and that a run can always complete.

``model/ow_issue_pipe.m`` is a model of the issue pipeline, one rule a clock
cycle, with three addresses, two contexts, two read and two write IDs and the
tables of ow_issue: contexts with their next op and slot-owned in-flight
counts, the AR pick stage into an AR queue of two reserved by credit, the read
tracker written in the pick stage and read in the cycle after R, the write
pick stage into a data pipe of two stages and a write queue of three reserved
by credit whose head feeds the eager AW/W fork, the write tracker read in the
cycle after B, the fence flag registered one cycle behind the drain test, and
abort. AR, AW and W ready and the R and B returns are free choices every
cycle, and the controller pairs W beats with AWs in order, W before AW
included. It checks that every read returns the last write to its address in
program order, that a read and a write of one address are never at the
controller together, that no response arrives for an ID or a slot with
nothing in flight, and that a run, aborted or not, can always complete.

What the models decided is stated in section 3: the fence waits for free
contexts and not only for responses, ``row_order`` steps hold their context
until their last response, and in-flight counts stay with the context slot.
Each check was seen to fail on a copy of a model with the rule removed. With
the fence counting only issued ops the message model reaches a read and a
write of one address outstanding together, and without the row-order rule it
misses the coupling fault. In the pipeline model, a fence that ignores the
drain test or a write that does not wait for its step's reads puts a read and
a write of one address at the controller together, and clearing a slot's
in-flight counts when a step is admitted loses a response. The first two
cases are directed tests of the top-level testbench. Dropping the registered
fence flag's admission term, or releasing a ``row_order`` slot before its
responses, was not caught by the pipeline model, because it has no same-row
steps and no coupling fault.

The first two models leave out data values beyond one bit per address, loops
other than the repeated program, more than two ops a step, hammer and pause,
the map, and mission traffic. Both finish in under ten seconds.

``model/ow_window.m`` is a model of the window messages. It has two windows
over two rows, each of them none, either row or both rows, so the windows can
overlap. One mission ID sends single-fragment reads one at a time, each
granted as it is made, and the BIST runs elements over one row or both rows
inside the active windows with at most two ops allocated. An op passes one engine slot that stands for ow_seq, ow_addr
and ow_issue, then the two-entry BIST stage of ow_share, whose hits are stored
at the load and remapped on the activation edge, then the controller, which
answers BIST ops in any order. A run goes from element to element, fenced or
not, or loops on one element without end, and it can be stopped by ABORT, by
a window change or by one soft reset. Software commits a set that changes one
window whenever no set is pending. The checks are listed in the table below.

=========================================  ====================================
Check                                      Kind
=========================================  ====================================
no mission fragment in the controller      invariant
stage or at the controller lies in a
closed window unless a draining window
covers it
a mission fragment and a BIST op never     invariant
share a row
every BIST op keeps its row closed         invariant
through a window marked busy, or through
any window while SRST_BUSY is set, until
its response
the stage head is allowed by its stored    invariant
hits in every cycle, and every grant
lies in the BIST set
a held slot is never loaded while it       assertion
holds a window
the drain count never exceeds the open     invariant
fragments
a run that software ends, a drain, every   liveness
hold and every pending set can complete
=========================================  ====================================

An endless loop never completes, so the liveness checks also show that a loop
in one window never keeps the hold or the pending set of a window that it
does not use. A release and an element start that marks the same window busy
may come in either order. The model found no fault in the rules of section
5.2.

Each copy of the model in the table below changes one rule and fails the
check named there. Every failing trace is under ten steps and serves as a
directed case for the top-level test. No copy was made that fails the drain
count or the liveness check.

=============================================  ================================
Rule changed                                   Check that fails
=============================================  ================================
release by busy mask ignores the soft reset    op row closed
fenced start leaves a window without waiting   op row closed
stage hits not remapped on activation          stage head allowed
whole-BIST-idle release ignores the stage      op row closed
busy mask cleared at ABORT                     op row closed
busy mask cleared when a stopped run ends      op row closed
with ops in flight
activation while a changed window is held      held slot assertion
drain counts only the controller, not its      mission fragment in a closed
stage                                          window
firewall ignores held windows                  mission and BIST share a row
element start ignores the drain                mission and BIST share a row
=============================================  ================================

The window model leaves out more than two windows or rows, a commit that
changes both windows or replaces a pending set, bursts of more than one
fragment, more than one mission request outstanding, the mission head
register, rank and the map, the W channel, AR and AW as separate channels, the
bucket level and the wait bound, the second mission port, offline mode, hammer
and pause, the issue unit's fences and row order, more than two BIST ops
allocated and the fatal stop of an illegal program. Burst merging and
``rlast`` are therefore not covered by any model. It explores 2,721,766 states
in 107 seconds on two threads, liveness included.
