.. ===========================================================================
.. ow_fmap.rst : failure map design notes
.. ===========================================================================

=======================
ow_fmap failure map
=======================

1 Design
========

ow_fmap counts every returned BIST read, keeps the DQ and column fail
counters, the lane, row and column storm state, the 256-record failure log
and the row bitmap, captures write error responses and classifies the log
on command. It takes one compare result a cycle with ``result.ready`` tied
high and processes the reads in the order in which they arrive, which is
read-return order. The register block forwards every APB read of the failure
map's address set over ``ow_fmap_ctl_if``.

The unit is split into the modules listed in the table below.

================  ===========================================================
Module            Contents
================  ===========================================================
ow_fmap           input register, read counters, record stage, busy
ow_fmap_lanes     DQ_COUNT, lane storm counts and masked lanes
ow_fmap_cols      COL_COUNT and column storms
ow_fmap_rowtab    16-entry row table and row storms
ow_fmap_log       logging decision, log counters, four log banks
ow_fmap_werr      WRITE_ERR_COUNT and the first write error
ow_fmap_bitmap    row bitmap, BITMAP_OVF and the bank row counts
ow_fmap_classify  classifier
ow_fmap_regs      register reads
================  ===========================================================

The ports are listed in the table below.

==========  =====  ===================  ======================================
Port        Dir    Type                 Description
==========  =====  ===================  ======================================
clk         in     1                    320 MHz clock
rst_n       in     1                    block reset, synchronous
bist_rst_n  in     1                    BIST reset, low with ``rst_n`` or
                                        after a soft reset
cfg         modp.  ow_cfg_if.unit       lane, row and column thresholds,
                                        bitmap rank and first row
run         modp.  ow_run_if.fmap       ``run_start``, ``fmap_busy``
result      modp.  ow_cmp_if.sink       compare results, ready tied high
werr        modp.  ow_werr_if.sink      write error responses
ctl         modp.  ow_fmap_ctl_if.fmap  register reads, classify command,
                                        LOG_FULL, BITMAP_OVERFLOW,
                                        CLASSIFY_BUSY, events
==========  =====  ===================  ======================================

2 Read processing
=================

2.1 Pipeline
------------

A read passes the stages listed in the table below, one read a stage.

=======  =====================================================================
Stage    Contents
=======  =====================================================================
1        input register of the compare result
2        READ_COUNT, FAIL_COUNT, READ_ERR_COUNT, DQ_COUNT, COL_COUNT, lane
         storm counts and masks, row table, storm flags of the read
3        logging decision, LOG_COUNT, LOG_DROPPED, SUPPRESSED, LOG_FULL
4        record write into its log bank
=======  =====================================================================

The bitmap takes the failing reads of stage 2 into a pipeline of its own,
described in section 3.

Every piece of state is read and written in one stage. The lane counters,
the 128 column counters and the row table are flops, and the stage that
reads them for a read also writes them at the end of the same cycle. The next
read therefore sees the update, whether it hits the same lane, column or row
entry or not, and no bypass between stages is needed. LOG_COUNT is handled in
the same way in stage 3. The result equals one-at-a-time processing in
return order.

``fmap_busy`` is set while a read is in stages 1 to 4 or in the bitmap
pipeline. It is a register output, because a result on ``ow_cmp_if`` is
still covered by ``cmp_busy``.

In stage 2 the row table path is a 23-bit compare against 16 keys, a
one-hot select of the hit entry's count and a compare with the row
threshold. The column path is a 128-to-1 select of a 16-bit count and a
compare.

2.2 Counters and storms
-----------------------

READ_COUNT increments for every read, READ_ERR_COUNT for a read whose result
kind is ``REC_RESP_ERR``, and FAIL_COUNT for a read with ``fail`` set and any
other kind. The 32-bit counters saturate at all ones. DQ_COUNT, COL_COUNT and
the row table counts are 16 bits and saturate at 0xFFFF. A lane storm count
is 8 bits and saturates at 255. It stops counting once its lane is masked,
so with a lane threshold other than zero it never passes the threshold.

A threshold of zero disables its storm. A lane is masked from the read after
the one that takes its count to the threshold. The row storm flags use the
hit entry's count before and after the read. A read whose row misses takes
the lowest free entry with count 1, and when all 16 entries are in use the
row is not tracked and has no storm. Entries are freed only by a run start
or a reset.

2.3 Log
-------

A record is written for every error response and for every failing read that
the storm rules of the specification do not suppress. A data record carries
the new storm lanes, the row and column storm flags and both masks of the
read. An error record carries the response, the address and the program
fields, with masks and storm fields zero. CLASS is zero until the classifier
writes it (section 4).

The log RAM is four banks, each an ``ow_ram_sp`` of 64 × 256 bits on one
fakeram7_64x256. Bits [1:0] of the record index select the bank and bits
[7:2] the word in it. A record goes to index LOG_COUNT in stage 3, which
registers the write, and is written in stage 4. The 256th record sets
LOG_FULL and pulses ``ev_log_full`` in the cycle in which LOG_COUNT reaches
256. Later records increment LOG_DROPPED.

Records are written in index order, at most one a cycle, so a bank is
written at most once in any four cycles. A register read takes its bank in
any cycle in which the record stage is not writing that bank, and the other
three banks are written meanwhile without a stall. A read that meets a write
to its own bank therefore waits exactly one cycle. The four macros take
an area of 6,070 in the unit of their Liberty files, against 2,752 for the
one fakeram7_256x256 that would hold the log without banks.

3 Row bitmap
============

3.1 Layout
----------

The bitmap is held twice, in two ``ow_ram_1r1w`` of 1,024 words of 64 bits
that take the same writes. The update copy is read only by the
read-modify-write and the register copy only by register reads (section
3.3). The wrapper builds each copy from eight fakeregfile_128x64 macros.

A failing read of rank R with a row offset *o* = row − F below 4,096 sets
bit {o[1:0], bank group, bank} of word o[11:2], where F and R come from
BITMAP_BASE. Every other failing read increments BITMAP_OVF. The first of a
run sets ``bitmap_overflow`` and pulses ``ev_bitmap_overflow`` in the next
cycle.

A run start clears a vector of 1,024 word valid flops instead of the RAM.
A word whose valid bit is clear reads as zero, and its first update writes
the whole word with one bit set, so there is no sweep that a fail right
after the start could race.

3.2 Read-modify-write
---------------------

The update pipeline has the stages listed in the table below.

=======  =====================================================================
Stage    Contents
=======  =====================================================================
1        window check in stage 2 of the read pipeline, overflow flag
2        update register, read of the update copy when the word holds data
3        merge with the old word, write of both copies, word valid bit
4        bank row count increment when the bit was clear
=======  =====================================================================

An update reads the update copy in stage 2 only when its word is valid and
is not the word written by stage 3 in the same cycle. A read and a write of
one word at one edge return the old word, so stage 3 takes the word written
at the previous edge from a forwarding register when the words match, the
RAM output when it read, and zero otherwise. Updates of one word in
consecutive cycles therefore see each other. The read port of the update
copy has no other user, so the map takes one update a cycle without a stall
or a queue.

The 16 bank row counts are 13-bit flops. A count increments in stage 4 when
its bank's bit went from 0 to 1, so it equals the number of set bits of that
bank.

3.3 Register reads
------------------

BITMAP\ *j* reads half *j* mod 2 of word *j* div 2. A register read is
granted in the cycle of its request and reads the register copy, whose read
port serves nothing else, so the read takes the same time under any pattern
of failing reads. The answer is taken from the output of the register copy,
from the forwarding register when stage 3 wrote the same word at the edge
of the read, or as zero when the word was not valid at that edge.

A single copy would have to share its read port with the read-modify-write,
which needs it in every cycle of a storm of fails on different words that
hold data. A bank split of one copy does not help either, because such a
storm can fall on one bank for as long as it lasts. The two copies take
the macros listed in the table below, with areas in the unit of their
Liberty files.

==============================  ======  ===========  ==========
Array                           Macros  Macro area   Total area
==============================  ======  ===========  ==========
update copy                     8       275.188      2,201.5
register copy                   8       275.188      2,201.5
==============================  ======  ===========  ==========

4 Classifier
============

A ``classify`` pulse starts a pass over records 0 to LOG_COUNT − 1 in index
order. ``classify_busy`` is the pulse itself or any pass state, so the STATUS
read that follows the CLASSIFY write already shows CLASSIFY_BUSY. The pass
has the stages listed in the table below, one record a stage.

=======  =====================================================================
Stage    Contents
=======  =====================================================================
1        log bank read of the next record
2        record register
3        rules and class
4        write back of the record with its CLASS field
=======  =====================================================================

A record is written back three cycles after its read, and records are read
at consecutive indices, so its bank is not read again before the write. The
classifier reads only in cycles in which no register read of the log waits,
and a register read waits for a classifier write to its bank as for a
record write, at most one cycle.

The rules of the specification are evaluated on flops only: the masked
lanes, a second read port of the 128 column counters, a second lookup of
the 16-entry row table and the 16 bank row counts. A type 1 record is given
class 0.

A run start, ``rst_n`` and ``bist_rst_n`` stop a pass. ow_regs refuses
CLASSIFY while BUSY or CLASSIFY_BUSY is set, so records are not written by
a run during a pass.

5 Write errors
==============

A cycle with ``werr.valid`` and a response other than OKAY increments
WRITE_ERR_COUNT. The first such response after a run start or a reset is
captured in WERR_ADDR and WERR_INFO and pulses ``ev_write_error`` in the next
cycle. Write errors are independent of the read pipeline and can arrive in
the same cycle as any read.

6 Clears and resets
===================

A run start, ``rst_n`` and ``bist_rst_n`` each clear the log, every counter,
the storm state, the row table, the write error capture, the bitmap's word
valid bits, BITMAP_OVF, the bitmap overflow status and the bank row counts,
stop the classifier, and drop the reads in the pipeline. A result that arrives in the cycle of a run start is
dropped. The register read sequencer runs on ``rst_n`` alone, so a soft
reset never drops a read that the APB is waiting for.

7 Register reads
================

A request is taken from idle in a cycle with ``rd_req`` set. ``rd_addr`` is
sampled in that cycle and bits [1:0] are ignored. ``rd_ack`` is a one-cycle
pulse with ``rd_data`` valid in the same cycle. The cycle after ``rd_ack`` is
skipped, so ``rd_req`` must fall at most one cycle after ``rd_ack``. The read
latencies are listed in the table below, counted from the first cycle of
``rd_req`` to ``rd_ack``.

=======================================  ====================================
Address                                  Cycles to ``rd_ack``
=======================================  ====================================
counters, row table, zero registers      2
bitmap word                              3
log word, bank free                      4
log word, bank written                   5
=======================================  ====================================

ow_regs raises ``rd_req`` in the first cycle of the APB access phase, so the
APB wait is the number of cycles to ``rd_ack``. Every read is therefore
answered within the 8 cycles of the specification's access rules, also while
records are written back to back or classified and while every cycle brings
a bitmap update. Addresses in the set that hold no register (0x320 to 0x3FC
and 0x680 to 0x6FC) read as zero.

8 Checks
========

The bound checkers are listed in the table below.

====================  ============================================================
Checker               Properties
====================  ============================================================
ow_fmap_chk           result ready held high, busy in the cycle after a result,
                      ``rd_ack`` a single-cycle pulse with a request, the
                      address held while waiting, every register read, log
                      words included, answered after at most 8 wait cycles,
                      write error event only with a capture
ow_fmap_chk_log       LOG_COUNT at most 256, LOG_FULL exactly at 256, the full
                      event only on the 256th record, LOG_COUNT steps by at
                      most one, records written at consecutive indices, a bank
                      written at most once in four cycles, never a read and a
                      write of one bank in one cycle, a bank read only on
                      request, a waiting read granted in the next cycle, no
                      classifier write beside a record write, a classifier read
                      only of a free bank, no register read of a bank that the
                      classifier writes
ow_fmap_chk_bitmap    a fail in the window reaches the update stage and the
                      merge stage unchanged on consecutive edges, a merge only
                      after an update, an update keeps every bit of the update
                      of the same word before it, the written word holds the
                      old word and the new bit, one write an update, no update
                      read of the word written in the same cycle, the two
                      copies equal where both read one word at one edge
ow_fmap_chk_classify  a pass within 262 cycles not held by register reads, no
                      read while a register read waits, records read and
                      written back at consecutive indices
====================  ============================================================

9 Verification
==============

The unit testbench (``dv/tb/ow_fmap_tb.sv``, tests in ``test_fmap.py``)
drives ``ow_cmp_if`` and ``ow_werr_if`` through flat ports and reads the
registers over the control read port, with ``rd_req`` falling one cycle
after ``rd_ack``. After each scenario it waits for ``fmap_busy`` to fall,
then reads every register of section 4.3 and every word of every logged
record and compares them, the LOG_FULL status and the event counts with
``dv/models/fmap_unit_model.py``, a model of section 9 written from the
specification. The bitmap words with a bit set and six fixed words are read
after each scenario as well. The tests are listed in the table below.

====================================  ==============================================
Test                                  Stimulus
====================================  ==============================================
test_lane_storm                       one lane failing until it storms and after
test_lanes_cross_one_read             six lanes crossing on one read, crowded beats
test_dead_lane_with_row_fault         a dead lane among whole-row fails
test_row_and_column_storms            reads on a hot row, a hot column and both
test_row_table_full                   20 failing rows, three rounds
test_log_full_and_dropped             300 logged reads with error responses
test_read_errors                      error, passing and failing reads with gaps
test_write_errors                     write errors in the cycles of read fails,
                                      an OKAY response, a second run
test_back_to_back_same_state          consecutive reads on one lane, row and column
test_random_stream                    400 cycles a run on a small address space,
                                      four threshold sets, write errors
test_soft_reset                       ``bist_rst_n`` after traffic
test_log_read_during_writes           a log word read while 40 records are written,
                                      within 8 cycles
test_log_reads_back_to_back_writes    three rounds of 300 records on consecutive
                                      cycles, with LOG_COUNT and a word of one of
                                      the six newest records read at random phases,
                                      every read within 8 cycles
test_reset_mid_traffic                each reset alone with reads in every stage and
                                      in the reset cycle, then a register read in
                                      the first cycle after a block reset
test_bitmap_window                    fails on the first and last window rows, below
                                      and above the window and in other ranks, error
                                      and passing reads, then a window at the top of
                                      the row range
test_bitmap_back_to_back              every bit of one word on consecutive cycles,
                                      repeated bits, two and three words alternating
test_bitmap_bank_counts               16 and 15 failing rows of two banks with
                                      repeats, then a classifier pass
test_bitmap_overflow_status           BITMAP_OVF, its status and event across a run
                                      start and a soft reset
test_bitmap_cleared_by_start          a second run on words of the first, with fails
                                      in the start cycle and right after it
test_bitmap_reads_during_updates      bitmap words read while 70 % of 1,500 cycles
                                      bring a fail, every read within 8 cycles and
                                      between the bits set 8 cycles before its
                                      request and the bits of the run
test_bitmap_reads_saturated           bitmap words read while every cycle brings a
                                      fail on a different valid word, every read
                                      within 8 cycles
test_bitmap_read_word_being_written   one word read at each of 20 phases of a burst
                                      of 8 fails, 6 of them on that word, on a word
                                      left all ones by an earlier run and on a word
                                      that holds data, each answer one of the
                                      model's states of the burst and at least the
                                      bits of the phase before
test_bitmap_reads_across_start        bitmap words read while every cycle brings a
                                      fail on a different word and three run starts
                                      clear the map, each answer between the bits
                                      set 8 cycles before its request in its run
                                      and the bits of the runs it overlaps
test_classify_classes                 every class, records that meet two rules, a
                                      second pass
test_classify_thresholds_off          thresholds of zero leave bank and cell
test_classify_empty_and_restart       a pass on an empty log and a run start in the
                                      middle of a pass
test_classify_log_reads               log words read while a full log is classified,
                                      each showing either class
====================================  ==============================================

The tests run in ``make test``.

10 Floorplan
============

The 20 macros of the unit have all their pins on M4 along one side edge, so
they are placed by hand (``syn/ow_fmap_macros.tcl``) in four columns, each
turning its pins towards open rows. The die is 190.08 × 230.04 um. Rows keep
5 um from every macro edge, which leaves a channel free of cells beside each
row of pins, and the ports lie on the top and bottom edges only. The columns
are listed in the table below, from left to right.

======  =============================  ===========  ===========================
Column  Macros                         Pins facing  Place
======  =============================  ===========  ===========================
1       update copy rows 0 to 5        right        left edge of the core
2       log banks 0 and 1, update      left         left of the center line
        copy rows 6 and 7
3       log banks 2 and 3, register    right        right of the center line
        copy rows 6 and 7
4       register copy rows 0 to 5      left         right edge of the core
======  =============================  ===========  ===========================

Columns 2 and 3 stand back to back, 2.16 um apart, and end about 30 um short
of the top and bottom of the core, where the two halves of the core meet
below M5.
