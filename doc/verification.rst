.. ===========================================================================
.. verification.rst : top-level BIST testbench and test plan
.. ===========================================================================

=====================================
Owerri-MBIST top-level BIST testbench
=====================================

1 Testbench
===========

The top-level BIST tests run ``ow_top`` itself in cocotb, with no wrapper.
The block is driven over APB by cocotbext-apb, the controller port is served
by a Python model of the DDR4 controller, and every BIST request and response
on that port is passed to a transaction-level reference model and three
scoreboards. The mission ports are held idle (valids low, ``bready`` and
``rready`` high) so the runs are in offline mode with no mission traffic.
Expected values come from the reference model, which is written from the
Owerri-MBIST interface specification and not from the RTL.

The Python files are listed in the table below.

=============================  =============================================
File                           Contents
=============================  =============================================
``dv/models/ddr_ctrl.py``      Controller model and burst memory
``dv/models/dram_faults.py``   Cell, row, column, lane and alias faults,
                               diagnosis fault sets and their scoring
``dv/models/ow_ref.py``        Program interpretation, data generator,
                               compare, failure map, row bitmap and
                               classifier
``dv/models/scoreboards.py``   Ordering, ID and request-format scoreboards
``dv/tests/top_env.py``        Clock, reset, APB, run helpers, model hookup
``dv/tests/test_top_bist.py``  The run, log and error tests of section 4
``dv/tests/test_top_diag.py``  The bitmap, classifier and diagnosis tests
                               of section 4
=============================  =============================================

The clock period is 3.2 ns rather than the specified 3.125 ns, because an
odd period in picoseconds needs a separate high time in cocotb. Reset is
held for eight cycles with the controller model in reset alongside, as the
interface specification requires in section 3.

2 Controller model
==================

2.1 Channels and timing
-----------------------

The model is an AXI4 slave on ``ddr_axi_*`` with 9-bit IDs, 512-bit data and
the 64-bit user lanes. It samples the block's outputs on the falling edge and
drives its own outputs after the rising edge, so it is independent of the
simulator's scheduling of cocotb writes. AW, W and AR readies and R and B
valids each have their own stall probability and can be held low for a
number of cycles or until released. Read latency and write latency are drawn
per burst from their own ranges. Responses of one ID keep request order, R
and B of different IDs are chosen at random among the due heads, and reads
and writes are unordered with respect to each other. R beats of different IDs
can be interleaved. The knobs are listed in the table below.

======================  =========================================================
Knob                    Effect
======================  =========================================================
``read_latency``        Range of cycles from AR accept to the first R valid
``write_latency``       Range of cycles from the last W beat to B valid
``ready_prob``          Chance that AWREADY, WREADY or ARREADY is high a cycle
``valid_prob``          Chance that a due R beat or B is offered a cycle
``hold(ch, n)``         Ready (AW, W, AR) or valid (R, B) low for n cycles
``hold_on[ch]``         Ready or valid low until cleared
``interleave``          R beats of different IDs mixed at beat boundaries
``read_sample``         Read data taken at AR accept, at R, or either at random
``write_commit``        Write lands at its last W beat, at B, or either
``streaming(True)``     Every ready high, R exactly 80 cycles after AR, B 30
                        cycles after the last W beat
``error_addr``          SLVERR or DECERR for one beat address, read or write
``*_error_prob``        Chance of SLVERR on any read or write burst
``inject_stray``        One extra R or B with any source and ID
``read_queue_limit``    ARREADY low while this many reads are open, as a
                        controller with a bounded command queue does. None
                        leaves the queue unbounded
``write_queue_limit``   AWREADY low while this many writes are open
======================  =========================================================

Every handshake is reported to observer lists (``on_aw``, ``on_w``, ``on_ar``,
``on_r``, ``on_b``), and ``ar_hook`` runs at each AR accept so a test can
apply backpressure at chosen points of the program. The model also checks
that AW, W and AR stay valid with a stable payload while not ready.

2.2 Memory and faults
---------------------

The memory holds one 576-bit burst word per AXI beat address in bus layout
(``rdata`` in bits 511 to 0, ``ruser`` above). A raw write stores ``wuser``
as the check lanes and a raw read returns them on ``ruser``. A fault-free
shadow copy is written beside it, and each read returns both, so the ordering
scoreboard can see what program order predicts whatever the faults do.

Faults are placed on physical cells, given as rank, bank group, bank, row,
DRAM column (8 *c* + *b*) and DQ lane. The memory decodes each address through
the same bit-select map as the block (interface specification, section 5.2),
so faults follow a permuted map. The fault classes are listed in the table
below.

=================  =============================================================
Class              Behaviour
=================  =============================================================
Stuck-at           The cell reads and stores 0 or 1
Transition         A rising (or falling) write leaves the old value
Coupling           A write transition of the aggressor forces the victim to 0
                   or 1 or inverts it. Both cells are in one row, in one burst
                   or in nearby columns. The victim changes after the write
Whole row          Every cell of one row reads 0, 1 or inverted
Whole column       One DRAM column of one bank reads 0 or 1 in every row, on
                   all lanes or on chosen lanes
Dead DQ            One lane reads 0 or 1 on every beat of every address
Aliasing           Two addresses share one storage word
=================  =============================================================

3 Reference model and scoreboards
=================================

3.1 Reference model
-------------------

The reference model interprets the program store as the specification
describes it (sections 6.1 to 6.5): walk order for each fast axis and
direction, op lists, nested loops with the iteration number of the innermost
loop, and the program checks with their error code and index. From the
program order it keeps, for each AXI address, the list of reads in program
order and the last write before each.

At each BIST AR accept the model labels the read with the next read of that
address in program order. The ordering rules of the specification (section
10.1) keep the ops of one step in op order and fence every pass boundary at
which either pass writes, so the reads of one address are issued in program
order as long as no two read-only passes follow each other. Within a run of
read-only passes with no fenced boundary between them (two read-only
elements, a loop whose body only reads, or a diagnostic loop of a read-only
element) the rules allow the reads of one address in any order, so a return
may be any read of its address that no other return has taken. After the run
the model searches for an assignment that gives the design's log and
counters, and a record must name one of its return's possible reads.

At each BIST R the model regenerates the expected burst with its own
implementation of the data generator (section 8.1), computes the DQ mask,
beat mask and lane qualifier (section 8.2), and runs the failure map of
section 9 in the order in which the responses appear on ``ddr_axi_r``.
The log records are packed bit for bit as in section 9.1, and the counters,
storm state, row table and write-error capture are kept as in sections 9.2
and 9.3.

The row bitmap of section 9.4 is kept as one 65,536-bit integer with the
window rank and first row taken from BITMAP_BASE. Every data fail sets the
bit of its row offset and bank, or counts in BITMAP_OVF when it lies in
another rank or outside the 4,096 rows. The bank row counts are the number
of set bits of each bank. The classifier of section 9.5 is applied to the
final log, counters, storm mask, row table and bank row counts, in the rule
order DQ, column, row, bank and cell, with class 0 for read error records.

After each run the test reads LOG_COUNT, LOG_DROPPED, SUPPRESSED,
READ_ERR_COUNT, WRITE_ERR_COUNT, READ_COUNT, FAIL_COUNT, every DQ_COUNT and
COL_COUNT, the row table and every log record over APB, and compares each
with the model. The write-error capture is compared only in runs that have a
write error, so these runs do not check that START clears an earlier
capture. The record's CLASS field is compared as well and must be 0
before CLASSIFY. The bitmap words, BITMAP_OVF, STATUS.BITMAP_OVERFLOW, IRQ
BITMAP_OVF and the CLASS after CLASSIFY are compared only by the tests of
``test_top_diag.py``.

3.2 Scoreboards
---------------

The scoreboards are listed in the table below.

===========  ====================================================================
Scoreboard   Check
===========  ====================================================================
Order        At each BIST read, the fault-free shadow word sampled with the read
             data equals the last write to that address in program order
IDs          Every AR and AW ID gets exactly one response per source and ID, a
             BIST ID is never reused while outstanding, and no BIST ID is left
             unanswered at the end of a run
Requests     Every BIST AR and AW has ``len`` 0, ``size`` 6, INCR, ``lock``,
             ``cache``, ``prot`` and ``qos`` zero, a 64-byte aligned address and
             the raw flag, every BIST W has all strobes and ``wlast``, and
             mission requests carry neither the raw flag nor ``wuser``
Program      The number of BIST reads and writes issued in a run that ends done
             or in a program error equals the number the program has before
             its end or its error
===========  ====================================================================

Both models carry self-checks, which run without a simulator
(``python3 dv/models/ow_ref.py`` and ``python3 dv/models/dram_faults.py``)
and as the test models_self_check. The first checks walk orders, loop
iterations, program errors, the map, the layouts, the masks, storms, the
record packing, the bitmap window edges and overflow, the window at the top
of the row range, and the rule order of the classifier on worked cases. The
second runs March C- in program order against each fault class and requires
every fault in the model's log, and scores two diagnosis fault sets that
hold one fault of each of the six diagnosed classes.

4 Tests
=======

4.1 Test list
-------------

The tests are registered in ``dv/lists/top-bist.tests`` and are listed in
the table below. Unless stated, the controller stalls each ready and valid
with a chance of 0.2 to 0.35, draws read latency from 4 to 60 cycles and
write latency from 2 to 50 cycles, and every run is checked by all the
scoreboards and the register comparison of section 3.1.

===========================  ===================================================
Test                         Stimulus and checks
===========================  ===================================================
march_clean_backgrounds      March C- in each of the five backgrounds, the
                             three fast axes in turn, on a good memory. The log
                             is empty and FAIL_COUNT is 0
march_clean_loops            A keyed March with two nested loops (2 and 3
                             iterations) over every fast axis and both
                             directions on a good memory. The log is empty
march_fault_classes          March C- once for each fault of the first six
                             classes (stuck-at 0 and 1, transition up and down,
                             coupling in one burst and between near columns,
                             whole row, whole column, dead DQ), and aliasing,
                             with storm thresholds 3, 6 and 9. Each fault is caught, its
                             cell, row, column or lane is in the log, and the
                             design's log and counters equal the model's
march_fault_mix              Four faults at once with keyed data, fast row
                             walk, lane and row thresholds 2 and 4, 256
                             addresses and more than 16 failing rows
log_full_and_map             A dead lane with storms off fills the log and
                             drops records, on a permuted address map.
                             LOG_FULL is set in STATUS and IRQ_STATUS
error_responses              Read SLVERR and DECERR and write DECERR by
                             address, and SLVERR at random. Type 1 records, READ_ERR_COUNT,
                             WRITE_ERR_COUNT, the first capture and IRQ
                             WRITE_ERROR
stray_response_fatal         A B with source 0 and an ID that is not
                             outstanding. STATE fatal, ERROR 7, STRAY_COUNT 1,
                             IRQ FATAL, then soft reset and a clean run
random_programs              Six random programs (1 to 6 random ops an element,
                             every fast axis and direction, backgrounds 0 to 7
                             with 5 to 7 read as solid, loops), random ranges,
                             up to three random faults, read and write error
                             responses in some runs and random storm
                             thresholds. The final state, log and counters
                             equal the model's
random_aborts                Six random programs with random faults, each
                             aborted at a random cycle, some with one channel
                             held. STATE aborted (or the model's final state
                             when the run ended first), fewer ops issued than
                             the program has unless responses were owed at
                             the ABORT, ERROR and ERROR_INDEX kept when it
                             came while stopping after a program error, no AW
                             left without its W, every ID answered once, log
                             and counters equal the model's
element_fence                March C- over one address and over four, with AW
                             and W held 200 cycles at the reads and writes of
                             the last two steps of every pass and at the first
                             op of every pass
abort_with_w_owed            A write to GEOM_ROW and a second START while busy,
                             both refused with PSLVERR. WREADY held low in a
                             read-then-write element with the row fastest
                             until writes owe W, then ABORT.
                             STATE aborted, no AW left without its W, fewer
                             ops issued than the program has, every ID
                             answered once, the reads that returned logged as
                             the model says, then a clean run
soft_reset_in_flight         SOFT_RESET with reads and writes in flight and
                             150 to 300 cycles of latency. STATE idle,
                             SRST_BUSY set while responses are owed, START
                             refused, counters and log cleared, no stray
                             count, then a clean run
program_errors               Op count 0 and 7, loop count 0, loop end not
                             above its index, five nested loops, an inner loop
                             past its outer, range first above last, range
                             past the geometry, an unknown opcode, an error
                             inside a loop and execution past instruction 63
                             (index 63 expected, as the specification gives
                             no index for it). STATE program error, code,
                             index, IRQ PROG_ERROR and the ops issued before
                             the error. A map with two equal selects is
                             refused with ERROR 6 and IRQ MAP_ERROR
block_reset_mid_run          Block reset with BIST reads and writes in flight.
                             Every valid and ready output and ``irq`` low while
                             the reset is sampled low, an APB read of ID with
                             its setup phase in the first cycle after the
                             reset, reset values of STATUS, MODE, IRQ
                             registers, geometry, PORT_WEIGHT, MAP and the
                             counters, then a clean run
streaming_rate               The streaming controller with a sequential write
                             element and a sequential read element of 2,048
                             bursts each, and two read-then-write elements
bitmap_window                A dead lane, a row and a cell on a window of rank
                             0 from row 8, with fails two rows below it, in
                             rank 1, in its last two rows and two rows above
                             it. A window at row 0x1F800 of rank 1 with fails
                             in its last row and one row below it, read after
                             the first run. A run with every fail inside the
                             window. All 2,048 BITMAP words, BITMAP_OVF,
                             STATUS.BITMAP_OVERFLOW and IRQ BITMAP_OVF equal
                             the model's
classify_records             CLASSIFY written while BUSY is refused with
                             PSLVERR and does not set CLASSIFY_BUSY. CLASSIFY
                             after a run with a dead lane, a column, a row, two
                             cells and a read error response, repeated, then a
                             column fault over 16 rows of one bank with storms
                             off, with the window in that rank and in another.
                             Every record, CLASS included, equals the model's,
                             and classes 0 to 5 are each reached
diagnosis_score              20 random fault sets an entry, ten entries
                             (seeds 101 to 110), scored as in section 4.3
===========================  ===================================================

4.2 Streaming measurement
-------------------------

The rate of an element is the number of accepted AR or AW handshakes of that
element, less one, divided by the cycles between the first and the last,
with the first and last 64 handshakes left out as ramps. The test fails when
the write or the read rate is below 0.9. The rates of the read-then-write
elements are reported against the design budget of 0.9 and not checked. In a read-then-write element with the
column fastest, consecutive steps fall in one row, so the row rule of the
specification (section 10.1) serializes them and each step waits for a read
and a write round trip. The fast-row element spreads consecutive steps over
64 rows. The rates measured by ``make test`` (test ``top_streaming_rate``)
are listed in the table below.

===================================  ======  ============
Element                              Rate    Target
===================================  ======  ============
Write, column fastest                1.000   0.9
Read, column fastest                 1.000   0.9
Read then write, row fastest         0.955   0.9 (budget)
Read then write, column fastest      0.015   0.9 (budget)
===================================  ======  ============

4.3 Diagnosis score
-------------------

Each fault set is one March C- run with a solid background on one bank of
4 rows and 4 burst columns (rank, bank and position drawn at random), with
one to three faults drawn from stuck-at, transition, intra-row coupling,
whole row, whole column and dead DQ. The thresholds part the classes. A
whole row fails all 5 reads of each of its 4 columns and a whole column all
5 reads of each of its 4 rows, so *TR* and *TC* are 20. *TL* is 12, above
the fails that three cells can put on one lane and below the qualified fails
of a dead lane. The background word has between 8 and 64 ones, so a row or
column fault fails more than two lanes in every beat and never feeds a lane
storm.

Row, column and lane faults are placed on distinct rows, burst columns and
lanes, and cells are kept off them, because a cell under a larger fault fails
in the same reads and cannot be told from it. The two cells of a coupling lie
in different bursts of one row, because a pair in one burst is written
together and a solid background can hide the coupling from March C-.

The runs are checked by the scoreboards, and the full register comparison
of section 3.1 is left out to keep each entry short. For the same reason the
configuration and program are written in full for the first set of an entry
and only where they change for the others. After the run the test writes
CLASSIFY, waits for CLASSIFY_BUSY to clear and reads the first five words of
every record from the design. A record shows a fault as given in the
table below.

=================  ========================================================
Fault              Records that show it
=================  ========================================================
Cell               The victim's address, with its lane in the DQ mask and
                   its beat in the beat mask
Whole row          The row key
Whole column       The bank and burst column, with its beat in the beat mask
Dead DQ            The lane in the DQ mask
=================  ========================================================

A fault is judged on the records that show it and no fault of another class,
or on every record that shows it when there is no such record. It is correct
when it has records and every one of them carries its class (cell for the
three cell classes, row, column and DQ). A fault set is correct when every
fault in it is correct. Every miss is printed with its fault set, the design's
classes, and whether the model classifies the same set correctly. An entry
passes with at least 19 of its 20 sets correct, and the target over the ten
entries is 190 of 200, which is the 95% diagnosis target. The sets of
an entry depend only on the seed of its list line, so a miss can be replayed
on the models alone.

The scores measured by the test runner of ``make test`` (``python3 dv/run.py``
with the tests ``top_diag_score_1`` to ``top_diag_score_10``) are listed in
the table below. An entry runs in about 40 s when it has the machine to itself.

=================  =====  =======  ======
Test               Seed   Correct  Needed
=================  =====  =======  ======
top_diag_score_1   101    20       19
top_diag_score_2   102    20       19
top_diag_score_3   103    19       19
top_diag_score_4   104    20       19
top_diag_score_5   105    20       19
top_diag_score_6   106    20       19
top_diag_score_7   107    20       19
top_diag_score_8   108    20       19
top_diag_score_9   109    20       19
top_diag_score_10  110    20       19
Total                     199      190
=================  =====  =======  ======

The one miss is set 11 of seed 103, two dead lanes and a stuck cell, for the
reason given in section 6.

5 Cover points
==============

The cover points of the top-level BIST tests are listed in the table below.
The tests compute the storm, row table, log, iteration, error-record,
background, bitmap edge and class points from the reference model and fail when one they name is
not reached. The others are reached by construction of the named test. No
coverage tool collects them yet.

==============================================  ================================
Cover point                                     Test
==============================================  ================================
Each background (solid, checkerboard, row       march_clean_backgrounds
stripe, column stripe, keyed)
Each fast axis in both directions               march_clean_loops
Reserved backgrounds 5 to 7 read as solid       random_programs
Nested loops, iteration numbers in records      march_clean_loops,
                                                march_fault_classes
Each of the first six fault classes caught      march_fault_classes
Aliasing fault caught                           march_fault_classes
Lane, row and column storm crossed              march_fault_classes,
                                                march_fault_mix
Several lanes crossing on one read              march_fault_mix
Row table full                                  march_fault_mix
Log full with records dropped                   log_full_and_map
Non-default address map                         log_full_and_map
Read and write error responses                  error_responses
Stray response and fatal state                  stray_response_fatal
Pass boundary with AW and W held 200 cycles     element_fence
One-address range                               element_fence
ABORT with W beats owed                         abort_with_w_owed
ABORT at random points, in fences and loops     random_aborts
PSLVERR on a locked write and START while busy  abort_with_w_owed
SOFT_RESET with reads and writes in flight      soft_reset_in_flight
Block reset with reads and writes in flight     block_reset_mid_run
APB access in the first cycle after reset       block_reset_mid_run
Every program error code and its index          program_errors
Map check refusing START                        program_errors
Streaming at 0.9 bursts a cycle                 streaming_rate
Bitmap fails below, above, in another rank      bitmap_window
Bitmap window at the top of the row range       bitmap_window
Bitmap cleared by START                         bitmap_window
Every class, 0 to 5, after CLASSIFY             classify_records
Bank class in and out of the window's rank      classify_records
CLASSIFY refused while BUSY                     classify_records
==============================================  ================================

6 Limits and known issues
=========================

The following are not covered by these tests or are open.

- Mission traffic is held idle. Offline-mode SLVERR answers and mission
  traffic during a soft reset are exercised by the mission tests, and hammer
  by top_hammer_one_at_a_time. Online and diagnostic runs, windows and pause
  are not exercised here.
- CLASSIFY while CLASSIFY_BUSY is set is not tested, because the
  specification gives no classifier duration to aim the second write at.
- The diagnosis sets leave out faults placed under a larger fault, coupled
  pairs in one burst, bank faults and aliasing, for the reasons given in
  section 4.3. The bank class is reached by classify_records only.
- The classification rules count every failing read in COL_COUNT and the
  row table, masked lanes included. Two dead lanes that fail in
  complementary March passes make every read fail, so every column and row
  reaches *TC* and *TR*, and the records of a whole row or a cell in that
  bank come out column. The model classifies these sets the same way, and
  they are counted as misses.
- The tests run on the team simulator and on Verilator. Line and branch
  coverage of the BIST's test lists together is reported by
  ``make coverage``. The training block's lists are left out of it.
- A STATUS read that follows a START write shows BUSY, but STATE can still
  show the previous state for two cycles, as the specification allows, so
  the tests wait for the interrupt status instead.
