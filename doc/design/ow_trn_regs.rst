.. ===========================================================================
.. ow_trn_regs.rst : training block register design notes
.. ===========================================================================

==============================
ow_trn_regs training registers
==============================

1 Design
========

ow_trn_regs is the APB slave of the training block. It holds every register
of the interface specification, checks START and code overrides, sends the
run pulses to the sequencer, builds STATUS, IRQ_STATUS and the interrupt
from the other units' status, reads codes, edges and fail masks through the
code store's access port and passes overrides to the code channel. The unit
is split into the modules listed in the table below.

==================  =========================================================
Module              Contents
==================  =========================================================
ow_trn_regs         APB handshake, decode, local registers, read mux, START
                    and override checks, run pulses, PROTO_ERR, interrupt,
                    override buffer
ow_trn_regs_cfg     training and tracking settings, their reset values and
                    read words, the registered START settings check
==================  =========================================================

The ports are listed in the table below.

=================  =====  ========================  ================================
Port               Dir    Type                      Description
=================  =====  ========================  ================================
clk                in     1                         DFI clock
rst_n              in     1                         block reset, synchronous
apb_psel           in     1                         APB select
apb_penable        in     1                         APB enable
apb_pwrite         in     1                         APB write
apb_paddr          in     12                        APB byte address
apb_pwdata         in     32                        APB write data
apb_pstrb          in     4                         not used, every write is whole
apb_pprot          in     3                         not used
apb_prdata         out    32                        APB read data
apb_pready         out    1                         APB ready
apb_pslverr        out    1                         APB error
irq                out    1                         level interrupt
cfg                modp.  ow_trn_cfg_if.regs        settings of every unit
run                modp.  ow_trn_run_if.regs        START, ABORT, LOAD and status
stat               modp.  ow_trn_stat_if.regs       errors, flags, FLAG_CLEAR
access             modp.  ow_trn_access_if.regs     code, edge and fail reads
override           modp.  ow_trn_code_if.source     overrides, priority 3
override_spacing   in     1                         read DQS and gate override spacing
override_buffered  out    1                         the override buffer is full
=================  =====  ========================  ================================

2 APB handshake
===============

The address decode, the refusal that depends only on the address and data,
and the read word are registered in every cycle of an access until it
completes, so ``apb_prdata`` and most of ``apb_pslverr`` come from flops.
Checks against the run status (BUSY, OWNED, TRAINING) are made in the access
phase, because the status can change between the two phases. An access
completes in its first access cycle, except in the cases below.

- A read of CODE_DATA, EDGE_DATA or FAIL_DATA waits two cycles, which the
  access port's latency needs, and in the 64 cycles after reset it waits
  until they have passed, while the code store clears its copy.
- A CODE_DATA write that passes its checks waits while the override buffer
  is full.
- An access whose setup phase fell in reset completes one cycle later.

``apb_pready`` is low in reset.

3 Registers and checks
======================

The training settings (RANKS to MR6) are refused with PSLVERR while STATUS
BUSY or OWNED is set. The tracking settings, CODE_LOCK and the selects are
writable at any time and take effect in the next cycle. START is refused
while busy, for the RANKS, STEPS and SWEEP.N rules, and for the
COARSE_STEP_LOG, REFRESH, tREFI and Vref scan rules. Those last rules are evaluated from the registers
into a flop every cycle, because a register written by one access can be
checked by a START two cycles later at the earliest. START and ABORT in one
write never start a run. ABORT is passed on only while a run is busy. A CTRL
write that is refused changes no field.

A CODE_DATA write is refused while the rank is being trained, for kind 7,
for an index beyond the kind's lanes and for a value beyond its field. A
CODE_DATA read of an unknown code returns 0.

The mode-register reset values, for DDR4-2400 with the default timings, are
listed in the table below.

====  =======  ================================================================
MR    Reset    Setting
====  =======  ================================================================
MR0   0x0834   BL8, CL 16 (A6:A4,A2 = 0111), tWR 18 and tRTP 9 (A11:A9 = 100)
MR1   0x0301   DLL on, RZQ/7 drive, AL 0, RTT_NOM RZQ/6 (A10:A8 = 011)
MR2   0x0018   CWL 12 (A5:A3 = 011), dynamic ODT off
MR3   0x0000   MPR off
MR4   0x0000   1 CK preambles, read preamble training off
MR5   0x0400   data mask on (A10), RTT_PARK off
MR6   0x0818   tCCD_L 6 (A12:A10 = 010), VrefDQ range 1, value 24
====  =======  ================================================================

4 Overrides
===========

An accepted CODE_DATA write fills a one-entry buffer with the selected rank,
kind and index and the written value. The buffer is not offered on
``override`` from a tracking window's request to its hand-back or refusal
(``run.window_hold``, or OWNED without BUSY), so the window's centers do not
move under it. A read DQS or gate override is also not offered while
``override_spacing`` from ow_trn_codes is high, so the 36-cycle spacing is
applied before the offer and the code channel refuses an offered override
only for room or for a sweep code or step ahead of it. Once offered, the code
stays offered until the code channel takes it, which keeps persistency.
``override_buffered`` tells the code store that the buffer is full, so the
sequencer's copy of a rank's codes waits for an override of that rank that
is not yet offered.

The hold and the spacing gate add one OR and one AND, from flops, to
``override.valid``. The spacing term left the code channel's arbiter, so the
path from the buffer through the arbiter to the output register is as long
as before.

5 Interrupt, counters and pulses
================================

IRQ_STATUS bits are set by the sequencer's event pulses, by
``protocol_error`` (PROTOCOL), ``drift_event`` (DRIFT) and
``collapse_event`` (COLLAPSE). An event in the cycle of its W1C write keeps
its bit. ``irq`` is a flop of ``|(IRQ_STATUS & IRQ_ENABLE)``, so it follows
by one cycle, and it is forced low in reset. PROTO_ERR counts the cycles with
``protocol_error``, saturates at 0xFFFF and is cleared by any write, after
which an error of the same cycle counts. FLAG_CLEAR is a one-cycle pulse on
``stat.flag_clear`` for every rank, and RANKS.LOAD a one-cycle mask on
``run.load_ranks``. A returned burst without a tag is not counted.

6 Verification
==============

The bound checker ow_trn_regs_chk asserts that ``apb_pready`` and
``apb_pslverr`` appear only in an access phase and out of reset, that
ordinary registers take no wait state and the slow reads take their
latency, that START is refused for busy and illegal settings, that a
refused access and a busy run leave the training settings unchanged, that
START and ABORT are single pulses and a start follows an accepted START
write without ABORT, the interrupt timing, that every event sets its status
bit, persistency of the override channel, overrides inside their field and
no new override offered while a window holds the DFI. The unit has no testbench of its own and is tested at
the block's top level.
