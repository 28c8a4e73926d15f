.. ===========================================================================
.. library.rst : handshake, queue and RAM library
.. ===========================================================================

====================
Owerri-MBIST library
====================

1 Handshake modules
===================

Every channel in the block is valid/ready, the valid/stop protocol of
"Synthesis of synchronous elastic architectures" with stop equal to not
ready. A token moves in a cycle in which valid and ready are both high. A
source holds valid and keeps its data stable until the token moves. The
library modules are listed in the table below.

=============  ==========================  ===============================
Module         Parameters                  Function
=============  ==========================  ===============================
ow_eb          WIDTH                       Two-slot elastic buffer
ow_fork        BRANCHES                    Eager fork
ow_join        INPUTS                      Join, combinational
ow_fifo        WIDTH, DEPTH                Flop FIFO with occupancy count
ow_ram_1r1w    WIDTH, DEPTH                One-read one-write RAM
ow_ram_sp      WIDTH, DEPTH                Single-port RAM
=============  ==========================  ===============================

1.1 Elastic buffer
------------------

ow_eb holds a main slot, which drives the output, and a skid slot. Both
``in_ready`` and ``out_valid`` come straight from flops, so the buffer cuts
every combinational path between its two sides. Because ``in_ready`` is a
flop, it cannot fall in the cycle in which the output stalls, and the token
accepted in that cycle goes to the skid slot. This is why a buffer on flops
needs two slots. The buffer passes one token a cycle while the output
accepts, and its latency is one cycle. The slot states are listed in the
table below.

=====  =====  ============  ============  =====================================
Main   Skid   in_ready      out_valid     Next cycle
=====  =====  ============  ============  =====================================
empty  empty  1             0             an accepted token fills main
full   empty  1             1             main refills, or skid fills on a stall
full   full   0             1             skid moves to main when out_ready
=====  =====  ============  ============  =====================================

The skid slot is never full while the main slot is empty. The data flops
have no reset.

1.2 Eager fork
--------------

ow_fork offers the input token to every branch at once. Each branch has a
``taken`` flop, set when the branch accepts the token while others still
wait. A branch shows ``out_valid`` while the input is valid and its flop is
clear. ``in_ready`` is high in the cycle in which every branch has taken the
token or takes it, and the flops then clear. The fork has no data port, and
the user routes the data beside it. ``in_ready`` depends combinationally on
``out_ready`` of every branch.

1.3 Join
--------

ow_join raises ``out_valid`` when every input is valid, and raises every
``in_ready`` together when ``out_valid`` and ``out_ready`` are both high. It
has no state.

1.4 FIFO
--------

ow_fifo keeps DEPTH words in flops with a read and a write pointer, and DEPTH
need not be a power of two. ``out_data`` is the head word, ``out_valid`` is
high when the FIFO is not empty and ``in_ready`` when it is not full. Both
flags and ``count`` are flops, computed from the next count. A push into a
full FIFO is refused even when a pop happens in the same cycle, so
``in_ready`` never depends on ``out_ready``. While neither full nor empty the
FIFO takes and gives one word a cycle. A pushed word is visible at the head
in the next cycle. The head is read by comparing the read pointer with each
slot, so a DEPTH that is not a power of two has no read past the last slot
and the synthesized logic holds no unknown value there.

2 RAM wrappers
==============

Arrays of more than 4,096 bits are built from ASAP7 macros, and smaller
arrays from flops, because synthesis refuses a memory above that size. The
wrappers pick the implementation from WIDTH × DEPTH at elaboration. The
mapping is listed in the table below.

============  =============  ===================  ==============================
Wrapper       DEPTH          Macro                Tiling
============  =============  ===================  ==============================
ow_ram_1r1w   any            fakeregfile_128x64   ceil(WIDTH / 64) columns by
                                                  ceil(DEPTH / 128) rows
ow_ram_sp     up to 64       fakeram7_64x256      ceil(WIDTH / 256) columns,
                                                  one row
ow_ram_sp     above 64       fakeram7_256x256     ceil(WIDTH / 256) columns by
                                                  ceil(DEPTH / 256) rows
============  =============  ===================  ==============================

The arrays used in the block are listed in the table below.

====================  ===========  ============================================
Array                 Wrapper      Implementation
====================  ===========  ============================================
Read tracker          ow_ram_1r1w  one fakeregfile_128x64
Failure log           ow_ram_sp    four banks of 64 × 256, each one
                                   fakeram7_64x256
Row bitmap            ow_ram_1r1w  two copies, each eight fakeregfile_128x64
                                   (1,024 × 64)
====================  ===========  ============================================

With more than one row of tiles, the address bits above the tile's own
address select the row, and a flop that follows the read enable selects the
row of tiles that drives the read data. The row select array is padded with
zero to a power of two, so that the select never reads past its end. With a
single row the tile output drives the read data directly and there is no
select flop.

2.1 One-read one-write RAM
--------------------------

A write takes effect at the clock edge that samples ``wr_en``. ``rd_data``
is registered and holds the word addressed at the edge that sampled
``rd_en``, from the cycle after that edge until the next read. A read and a
write of one address at one edge return the old word. Both macro clocks are
tied to ``clk`` and the write mask is tied high.

The old-word behaviour at a read-write collision is taken from the macro's
simulation model. The Liberty file of fakeregfile_128x64 gives separate
read and write clocks with no collision rule, so a user that relies on it on
silicon must be confirmed against the macro vendor's data.

2.2 Single-port RAM
-------------------

A cycle with ``en`` and ``we`` high writes ``wdata``. A cycle with ``en``
high and ``we`` low reads, and ``rdata`` holds the word from the next cycle
until the next read. A write leaves ``rdata`` unchanged. Neither
fakeram7_64x256 nor fakeram7_256x256 has a write mask pin in its Liberty or
LEF view, so every write is a whole word.

2.3 Macro models
----------------

The simulation models of the three macros have the pins of their Liberty
files, listed in the table below. Enables are active high and every input is
sampled on the rising edge of its clock. The output register changes only on
a read.

==================  ==================================================
Macro               Pins
==================  ==================================================
fakeregfile_128x64  rclk, wclk, rdata_out[63:0], wen_in, ren_in,
                    raddr_in[6:0], waddr_in[6:0], wdata_in[63:0],
                    wmask_in[63:0] (1 writes the bit)
fakeram7_64x256     clk, rd_out[255:0], we_in, ce_in, addr_in[5:0],
                    wd_in[255:0]
fakeram7_256x256    clk, rd_out[255:0], we_in, ce_in, addr_in[7:0],
                    wd_in[255:0]
==================  ==================================================

Their contents start unknown in simulation, as on silicon. The Liberty and
LEF files of every macro in the table are listed in the synthesis and layout
settings.

3 Bound checkers
================

The formal model of the reference is carried by concurrent assertions in
bound checker modules. Two generic checkers are used by every unit, and the
library binds its own checks to ow_eb, ow_fifo and ow_fork. The checkers
are listed in the table below.

=================  =========================================================
Checker            Properties
=================  =========================================================
ow_chk_handshake   valid held and data stable while not ready; when
                   STALL_BOUND is above 0, valid waits at most STALL_BOUND
                   cycles
ow_chk_queue       0 ≤ wr_count − rd_count ≤ DEPTH on wrapping counters of
                   PTR_W bits; when DRAIN_BOUND is above 0, a non-empty
                   queue hides out_valid for at most DRAIN_BOUND cycles in a row
ow_lib_chk_eb      both ports persistent, occupancy 0 to 2, out_valid
                   whenever a token is held, in_ready when empty
ow_lib_chk_fifo    both ports persistent, occupancy 0 to DEPTH, count equal
                   to the occupancy, flags equal to the count
ow_lib_chk_fork    input persistent, each branch offered a token once,
                   input accepted only when every branch has taken it
=================  =========================================================

PTR_W must be wide enough that 2\ :sup:`PTR_W` exceeds DEPTH + 1, so an
occupancy one above DEPTH does not wrap to an allowed value. ow_chk_queue
checks this at elaboration. Properties use ``|->``, ``|=>``,
``$stable`` and saturating counters only, because the open simulator does
not check ``or``, ``within`` or ``[->N]``. ow_join has no clock and carries
no bound checks.

4 Tests
=======

The tests drive a wrapper (``ow_lib_tb``) that instances each module with
fixed parameters, and compare against Python models. They are listed in the
table below.

====================  ==========================================================
Test                  Check
====================  ==========================================================
test_eb_random        order, no loss or duplication, stable output while
                      stalled, under five valid and ready rates
test_eb_throughput    500 tokens in 500 cycles, two tokens held after a stall,
                      full rate again after it
test_fifo_random      as above for DEPTH 5 and DEPTH 1, with count and flags
test_fifo_throughput  300 tokens in 300 cycles
test_fork             every branch gets every token once, input accepted when
                      all have taken it
test_join             500 random input and ready patterns
test_ram_1r1w         128 × 64, 1,024 × 64, 256 × 100 on macros and 32 × 16 on
                      flops against a Python array, with read-write collisions
test_ram_sp           256 × 256 on fakeram7_256x256 and 16 × 32 on flops
test_eb_reset         one-cycle reset while full with a token offered, empty
                      and ready in the first cycle after it, a token taken
                      there and nothing older seen again
test_fifo_reset       as test_eb_reset for DEPTH 5 and DEPTH 1, count zero
                      after the reset
test_fork_reset       a token taken by one branch before a reset is offered on
                      every branch in the first cycle after it
====================  ==========================================================

The library testbench has no ow_ram_sp of 64 words or fewer on a macro. That
shape is exercised only through the failure log, by the ow_fmap unit tests.
