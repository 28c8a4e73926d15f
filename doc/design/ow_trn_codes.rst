.. ===========================================================================
.. ow_trn_codes.rst : training block code channel and store design notes
.. ===========================================================================

===================================
ow_trn_codes code channel and store
===================================

1 Design
========

ow_trn_codes sends one code a cycle to the PHY and keeps the master copy of
every code, the eye edges and the fail masks. Three code channels meet in a
fixed-priority arbiter (sweep codes, then tracking steps, then overrides) in
front of a two-slot output buffer, whose main slot is the output register
to the PHY. Every transfer to the PHY writes the master copy in the same
clock edge and is shown on the applied monitor in its cycle, with its source.

The unit is split into the modules listed in the table below.

====================  =======================================================
Module                Contents
====================  =======================================================
ow_trn_codes          arbiter, lane checks, dropped steps, override spacing,
                      applied monitor
ow_trn_codes_pkg      lane compare
ow_trn_codes_out      two-slot output buffer with the source of each code
ow_trn_codes_store    master copy of the seven code kinds, register read,
                      rank read for the sequencer
ow_trn_codes_record   eye edges (ow_ram_1r1w) and fail masks, register reads
====================  =======================================================

The ports of ow_trn_codes are listed in the table below.

=================  =====  ========================  ===================================
Port               Dir    Type                      Description
=================  =====  ========================  ===================================
clk                in     1                         DFI clock
rst_n              in     1                         block reset, synchronous
cfg                modp.  ow_trn_cfg_if.unit        not read
sweep              modp.  ow_trn_code_if.sink       sequencer codes, priority 1
step               modp.  ow_trn_code_if.sink       tracking steps, priority 2
override           modp.  ow_trn_code_if.sink       software overrides, priority 3
phy                modp.  ow_trn_code_if.source     code channel to the PHY
applied            modp.  ow_trn_applied_if.codes   valid in each cycle of a transfer,
                                                    with the code's source, and
                                                    waiting while a slot holds a code
record             modp.  ow_trn_record_if.sink     edges, fail masks and their clear
access             modp.  ow_trn_access_if.codes    register reads
master             modp.  ow_trn_master_if.codes    every code of one rank, to the
                                                    sequencer
override_buffered  in     1                         the override buffer of ow_trn_regs
override_spacing   out    1                         read DQS and gate override spacing
=================  =====  ========================  ===================================

2 Arbiter and output register
=============================

The output buffer has the slots of the library's elastic buffer (ow_eb): a
main slot that drives the PHY and a skid slot that catches the code taken in
the cycle the PHY stalls. It is built in the unit because the arbiter reads
the lane (rank, kind and index) and the source of the code in each slot.
``in_ready`` (room) is a flop, so no ready depends on the PHY's ready. A
code in the buffer is presented until its transfer and is never replaced.
The buffer takes a code in every cycle while the PHY accepts, and a code
reaches the PHY one cycle after its source's transfer.

Each source waits for every source above it, and each has one more
condition, as listed in the table below.

========  ========  ===========================================================
Source    Priority  Also waits while
========  ========  ===========================================================
sweep     1         the buffer holds a step or an override
step      2         the buffer holds a sweep code or override of its lane
override  3         see below, for read DQS and gate overrides
========  ========  ===========================================================

The sweep rule makes a tracking window's first probe code enter the buffer
only once every earlier step and override has reached the PHY. During a
training run the buffer holds sweep codes, so the sweep rate is not reduced.

A step presented in the cycle after a sweep code or an override of its lane
reached the PHY was computed from the old value and would undo the new one,
whether it waited through that transfer or was loaded by the tracker in the
same cycle. It is taken (``step.ready`` high) and never sent. The tracker
can tell a dropped step from a sent one by the applied monitor: a code of
its step's lane from another source is shown there in the cycle before the
handshake. A step taken in any other way reaches the PHY. A step and an
override of one lane that wait together go in priority order, the step
first, so the override sets the final value.

A read DQS or gate override must reach the PHY no sooner than OVERRIDE_GAP
(TAG_DEPTH + CODE_APPLY_CYCLES, 36) cycles after the previous one. The unit
keeps the spacing state and ow_trn_regs applies it. ``override_spacing`` is
high from the cycle such an override is taken until it has been transferred
to the PHY and a count loaded at that transfer has run out, and the register
block offers no read DQS or gate override while it is high. The source kept
with each code in the buffer tells the count that an override reached the
PHY. An offered override is therefore refused only for room or for a sweep
code or step, so a tracking window's hold applies to every override not yet
offered. Other overrides, sweep codes and steps are not spaced.

``applied.valid`` is ``phy.valid`` and ``phy.ready`` together and
``applied.code`` is ``phy.code``, with no register. The sequencer and the
tracker both watch it, so the sequencer counts the apply time from the PHY's
transfer, and the tracker sees a transfer in cycle *a* and can advance the
epoch in cycle *a* + 3.

3 Master copy
=============

Each code kind is an array of its own field width, in flops with reset,
indexed by rank and byte or by rank and bit. The arrays are listed in the
table below. Each is under the 4,096-bit limit of the RAM wrapper, so none
goes through ow_ram_1r1w.

===============  ==============  =====
Kind             Entries         Bits
===============  ==============  =====
CODE_WL          4 × 9 × 9       324
CODE_GATE        4 × 9 × 11      396
CODE_RD_DQS      4 × 9 × 7       252
CODE_WR_DQ       4 × 9 × 7       252
CODE_RD_VREF     4 × 9 × 6       216
CODE_RD_DESKEW   4 × 72 × 6      1,728
CODE_WR_DESKEW   4 × 72 × 6      1,728
===============  ==============  =====

A transfer writes the low field bits of its value into the entry of its
rank, kind and index. A transfer with an index out of range for its kind
writes nothing (the bound checker reports it). A register read selects the
entry with an AND-OR over the entries, so no index runs past an array end,
and registers the value. ``access.code_value`` follows CODE_SEL and every
transfer one cycle later, and reads 0 for kind 7 or an index out of range.
The rank read gives the sequencer every byte code and deskew of the rank on
``master.rank``. It is a multiplexer over the flops with no register, so a
transfer shows on it in the next cycle. ``master.code_pending`` is set,
with no register, while the override buffer of ow_trn_regs holds a code of
that rank (``override_buffered``), the step input holds a step of it, or a
slot of the output register holds a step or an override of it. The
sequencer's copy of the rank's codes waits for the flag to fall, by the
rule of the training interface specification, section 8.4. Each of these
sources is a flop, so the flag adds two 2-bit rank compares per slot and
source to the shadow's enable and nothing to the arbiter's paths.

4 Edges and fail masks
======================

The left and right edges of each bit, rank and eye are one 22-bit word of an
ow_ram_1r1w of 576 words at address ``{write, rank} × 72 + bit``, formed by
shift and add. The array of 12,672 bits is above the flop limit and maps to
five fakeregfile_128x64 tiles. A record write is registered once ahead of the
RAM. A flag per word, in flops with reset, records whether the word was
written since reset, and a word whose flag is clear reads 0. A register read
registers the address from EDGE_SEL, then reads the RAM, so EDGE_DATA
follows EDGE_SEL two cycles later, and a record write three cycles later.
The RAM is read only when the address moved or a write took place in the
cycle before.

The fail masks are 72 bits and 9 bytes per rank and step, 2,268 bits in
flops with reset. A record fail ORs its bits into the mask of its rank and
step, and a clear zeroes every step of the ranks in ``clear_ranks``. A clear
and a fail of one rank in one cycle leave the fail's bits. FAIL_DATA follows
FAIL_SEL one cycle later, and reads 0 for step 7.

5 Reset
=======

The effect of a block reset on each store is listed in the table below. No
store needs a reset walk, so register reads never wait for one.

===================  =========================================================
Store                After reset
===================  =========================================================
code arrays          every entry 0 from the first cycle after reset
edge RAM             contents kept, every written flag clear, so every edge
                     reads 0 until it is written again
fail masks           every mask 0
output buffer        empty, ``phy.valid`` low while in reset and after
read registers       0
===================  =========================================================

6 Verification
==============

The bound checker ow_trn_codes_chk checks persistency on the three source
channels and the PHY channel, the PHY's contract of taking every code within
16 cycles, the fixed priority and at most one code taken
a cycle, sweep codes taken only behind sweep codes, steps taken only with no
code of their lane ahead, every dropped step and only those, every code on the PHY channel inside its kind, index range and
field, the applied monitor against the PHY transfer, read DQS and gate overrides at
least 36 cycles apart at the PHY, and that the master
copy holds the last transferred value of its entry in the cycle after the
transfer. The unit has no testbench of its own in the project.
