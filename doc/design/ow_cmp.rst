.. ===========================================================================
.. ow_cmp.rst : data generator and compare unit design notes
.. ===========================================================================

==========================
ow_cmp compare unit
==========================

1 Design
========

ow_cmp receives every returned BIST read from the map decoder, regenerates the
burst word that the read expects and compares it with the returned data and
check bytes. It sends one result a read to the failure map, with the DQ mask,
the beat mask and the lane qualifier of the interface specification, section
8.2. The return path never stalls, so ``ret.ready`` is tied high and the unit
takes one read every cycle with a fixed latency of ``DATAGEN_LATENCY + 2``
cycles (7). The unit is split into the modules listed in the table below.

===============  ==========================================================
Module           Contents
===============  ==========================================================
ow_cmp           return intake, fail bits, masks, result register, busy
ow_datagen       data generator of section 8.1, also instanced in ow_issue
ow_cmp_count3    set-bit count of one beat, saturating at three
===============  ==========================================================

The ports of ow_cmp are listed in the table below.

=======  =====  ===================  ======================================
Port     Dir    Type                 Description
=======  =====  ===================  ======================================
clk      in     1                    320 MHz clock
rst_n    in     1                    BIST reset, synchronous
cfg      modp.  ow_cfg_if.unit       seed (``cfg.seed``) and background
                                     word (``cfg.bg_word``)
run      modp.  ow_run_if.cmp        ``cmp_busy``
ret      modp.  ow_rdec_if.sink      decoded read return, ready tied high
result   modp.  ow_cmp_if.source     one result a read, ready must stay high
=======  =====  ===================  ======================================

2 Data generator
================

2.1 Ports
---------

ow_datagen produces the 576-bit burst word of one op, bit ``72*b + d`` for DDR
beat ``b`` and DQ lane ``d``. It has no stall input. A request is taken in
every cycle with ``in_valid`` set and its word leaves exactly
``DATAGEN_LATENCY`` cycles later with ``out_valid``, together with the tag
given with it. The ports are listed in the table below.

============  =====  ================  ====================================
Port          Dir    Width             Description
============  =====  ================  ====================================
clk           in     1                 clock
rst_n         in     1                 synchronous reset of the valid bits
in_valid      in     1                 request
phys          in     ``phys_t``        physical address
background    in     ``background_e``  background, codes other than 1 to 4
                                       are solid
invert        in     1                 invert the whole word
seed          in     64                seed *S*
bg_word       in     72                background DQ word *Q*
in_tag        in     TAG_W             carried alongside
out_valid     out    1                 word valid
out_data      out    576               burst word
out_tag       out    TAG_W             tag of the request
============  =====  ================  ====================================

2.2 Pipeline
------------

The keyed background is nine 64-bit lanes, each mixed by four add, rotate and
xor rounds. The input register holds ``S ^ p`` and the swapped seed xored with
the golden constant. The lane number is xored in by the first round, so the
input register is shared by all nine lanes. Each later register holds one
round's ``x`` and ``y`` for the nine lanes. The fixed backgrounds travel as
the 72-bit word and four control bits and are expanded to 576 bits only at the
output register. The stages are listed in the table below.

=======  ==============================================================
Stage    Contents
=======  ==============================================================
0        input register: ``x``, shared ``y``, fixed pattern, tag
1 to 3   rounds with rotations 13, 29 and 41, nine lanes in parallel
4        round with rotation 7, lane ``x ^ y``, fixed expansion, invert,
         output register
=======  ==============================================================

Note that the fourth round's sum cancels in ``x ^ y``, which equals
``rotl(y, 7)`` of the third round's ``y``. The RTL keeps the round as the
specification writes it, and that adder has no path to the output. Each of
the other rounds holds one 64-bit add, the longest path of the unit. There
is no multiplier.

3 Compare pipeline
==================

The read's address, program fields, response and returned data travel as the
generator's tag, so they arrive with the expected word. Hammer reads (``BG_NONE``)
and reads with a response other than OKAY are marked as not compared at
intake, and their fail bits are forced to zero. The stages after the generator
are listed in the table below.

=======  ==============================================================
Cycle    Contents
=======  ==============================================================
0        read accepted into the generator
5        expected word and tag leave the generator
6        576 fail bits registered, returned word rebuilt from
         ``rdata`` and ``ruser`` (section 2.4 of the specification)
7        masks, lane qualifier and ``fail`` registered as the result
=======  ==============================================================

The DQ mask ORs each lane over the eight beats and the beat mask ORs each beat
over the 72 lanes. For the lane qualifier, each beat is reduced by
ow_cmp_count3, a balanced tree of two-bit counts that saturate at three. A
beat with a count below three qualifies its failing lanes. The qualifier is
the OR over the beats of the qualified fail bits.

The result fields are set as listed in the table below.

==================  =============================================  ==============
Read                ``kind``                                       ``fail``
==================  =============================================  ==============
OKAY, compared      ``REC_DATA_FAIL``                              DQ mask not 0
OKAY, hammer        ``REC_DATA_FAIL``, masks 0                     0
error response      ``REC_RESP_ERR``, masks 0                      1
==================  =============================================  ==============

``cmp_busy`` is set while a read is at the input, in the generator, in the
fail-bit register or in the result register.

4 Checks
========

The bound checkers are listed in the table below.

===================  =========================================================
Checker              Properties
===================  =========================================================
ow_cmp_chk           input ready held high, result ready high with every
                     result, result exactly 7 cycles after its read and never
                     without one, busy with a read at the input or output,
                     error results uncompared, ``fail`` agrees with the DQ
                     mask, masks agree with each other
ow_cmp_chk_datagen   every word exactly ``DATAGEN_LATENCY`` cycles after its
                     request and never without one, in every instance
===================  =========================================================

5 Verification
==============

The unit testbench (``dv/tb/ow_cmp_tb.sv``, tests in ``test_cmp.py``) drives
ow_cmp and a separate ow_datagen instance through flat ports. The expected
words come from a Python implementation of section 8.1 written from the
specification. The tests are listed in the table below.

=======================  =====================================================
Test                     Stimulus and check
=======================  =====================================================
test_datagen             every background code 0 to 7, both inverts, random
                         seeds, words and addresses, back to back with
                         bubbles, all 576 bits and the tag
test_datagen_latency     one request alone, output in cycle 5 only
test_compare_flips       single bits, two and three lanes in a beat, dead
                         lanes, check-byte lanes, full beats, mixed and random
                         flips on every background, every result field
test_compare_latency     result in cycle 7, ``cmp_busy`` until then
test_compare_errors      EXOKAY, SLVERR and DECERR with and without flips,
                         hammer reads with flips and errors
test_compare_stream      300 reads with bubbles, mixed patterns and responses
test_reset_mid_stream    reset with five reads in flight, then a read in the
                         first cycle after it
=======================  =====================================================

The tests run in ``make test``.
