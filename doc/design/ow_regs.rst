.. ===========================================================================
.. ow_regs.rst : register block design notes
.. ===========================================================================

======================
ow_regs register block
======================

1 Design
========

ow_regs is the APB slave of the block. It holds the configuration, the
64-instruction program store and the quarantine windows, turns CTRL writes
into command pulses, builds STATUS and IRQ_STATUS from the other units and
forwards reads in the failure map's address set to ow_fmap. It runs on the
block reset ``rst_n`` and drives the BIST reset ``bist_rst_n`` of the units
that a soft reset returns to reset. The unit is split into four modules,
listed in the table below.

===================  ========================================================
Module               Contents
===================  ========================================================
ow_regs              APB slave, register state, commands, status, interrupt
ow_regs_map_check    map check of the address map, one register stage
ow_regs_win          shadow, pending and active window sets, commit and
                     announce pulse, WINDOW_STATUS, MAP lock and the map
                     check of a commit
ow_regs_prog         program store, 64 × 64 bits in flops
===================  ========================================================

The ports are listed in the table below.

==============  =====  ====================  =================================
Port            Dir    Type                  Description
==============  =====  ====================  =================================
clk             in     1                     320 MHz clock
rst_n           in     1                     block reset, synchronous
psel            in     1                     APB select
penable         in     1                     APB enable
pwrite          in     1                     APB write
paddr           in     16                    APB byte address
pwdata          in     32                    APB write data
pstrb           in     4                     not used
pprot           in     3                     not used
prdata          out    32                    APB read data
pready          out    1                     APB ready
pslverr         out    1                     APB error
irq             out    1                     level interrupt
bist_rst_n      out    1                     BIST reset, low with rst_n or for
                                             one cycle after SOFT_RESET
cfg             modp.  ow_cfg_if.regs        configuration and windows
prog            modp.  ow_prog_if.regs       program read port
seq_ctl         modp.  ow_seq_ctl_if.regs    START, ABORT and run status
share_ctl       modp.  ow_share_ctl_if.regs  soft reset, drain and counters
fmap_ctl        modp.  ow_fmap_ctl_if.regs   read forwarding and events
==============  =====  ====================  =================================

2 APB slave
===========

2.1 Local registers
-------------------

The address and data of an access are decoded in its setup phase, which APB
holds stable into the access phase. The decode is registered at the end of
the setup phase, so ``prdata`` and ``pslverr`` are driven from flops in the
access phase, and a local register completes there with ``pready`` high and
no wait state. The registered decode holds the read data, the failure map
select, the address and value errors of the table below, and flags for the
checks that depend on run or window status (a locked register and a START,
MAP, MODE or WINDOW_COMMIT write). Those checks are made in the access phase
against the current status, because the status can change between the two
phases.

The access errors are decided as listed in the table below.

=================================  ========================  ================
Case                               Decided from              Phase
=================================  ========================  ================
Address not in the map             ``paddr``                 setup
Write to a read-only register      ``paddr``                 setup
MODE 3, port weight 0 or above 4   ``paddr``, ``pwdata``     setup
Locked register while busy         ``STATUS.BUSY``           access
START while busy or soft reset     ``STATUS.BUSY``,          access
                                   ``STATUS.SRST_BUSY``
START while STATE is fatal         ``seq_ctl.state``         access
START online or diagnostic with    MODE, SHARE               access
SHARE 0
MAP while a window is valid in     active and pending        access
the active or pending set, or      sets,
held                               ``windows_closed``
MODE during a soft reset or with   ``STATUS.SRST_BUSY``,     access
BIST requests outstanding          ``bist_outstanding``
WINDOW_COMMIT with a valid shadow  shadow set, map check     access
window under a failing map
=================================  ========================  ================

Writes take effect at the clock edge that ends the access phase, so a read
whose setup phase follows a write returns the new value. An access with
``pslverr`` writes nothing and reads as zero. Busy here includes a START or
SOFT_RESET pulse still in flight, because the unit's own flag follows one
cycle after the pulse.

An access whose setup phase fell in a cycle of block reset finds no decode,
and is given one wait state in which the decode is registered. A transfer
that starts in the first cycle after reset has no wait state.

2.2 Failure map reads
---------------------

A read in the failure map's address set raises ``fmap_ctl.rd_req`` from the
cycle after its setup phase, with the byte offset on ``rd_addr``. Both hold
until the cycle in which ``rd_ack`` is high. In that cycle ``pready`` is high
and ``prdata`` is ``rd_data``, and ``rd_req`` is low in the next cycle. The
failure map may raise ``rd_ack`` in the first cycle of ``rd_req``, and must
raise it within 8 cycles. A block reset drops a pending request. Writes to
the set are refused with ``pslverr`` and never forwarded.

2.3 Access decisions
--------------------

The specification leaves the cases in the table below to the design.

=====================================  ====================================
Access                                 Response
=====================================  ====================================
Address with bits [1:0] not zero       ``pslverr``, not forwarded
Read of CTRL or WINDOW_COMMIT          zero, no error
Read of a gap inside 0x200 to 0x6FC    forwarded to the failure map
START and SOFT_RESET, START allowed    soft reset, START dropped
Write with ABORT while not busy        no pulse
=====================================  ====================================

3 Commands
==========

Each command is a registered pulse of one cycle, in the cycle after the
access phase of the CTRL write. The commands are listed in the table below.

==========  ==================================================================
Command     Action
==========  ==================================================================
START       refused with ``pslverr`` in the cases of section 2.1. Otherwise
            ``seq_ctl.start`` if the map check passes, or STATUS.ERROR = MAP
            and IRQ MAP_ERROR if it fails
ABORT       ``seq_ctl.abort`` while ``seq_ctl.busy`` is set
SOFT_RESET  ``share_ctl.soft_reset`` and ``bist_rst_n`` low, together, for one
            cycle. Clears a map error. A START or ABORT of the same write is
            dropped, because the sequencer is in reset when it would arrive.
            A write that also sets START is refused as a whole in the cases
            where START alone is refused
CLASSIFY    ``fmap_ctl.classify``
==========  ==================================================================

``bist_rst_n`` is ``rst_n`` gated by the soft reset flop. It is low in every
cycle of block reset, and the units that take it reset at the edge that ends
the pulse.

A map error is shown in STATUS.ERROR with ERROR_INDEX zero until the next
accepted START, a soft reset or a later error of the sequencer, and
otherwise STATUS.ERROR and ERROR_INDEX come from the sequencer. STATUS.ERROR
therefore always shows the latest error. A fatal error after a refused START
(for example a stray response) replaces MAP in the cycle of
``seq_ctl.ev_fatal``, the same cycle in which STATE first reads fatal.

4 Map check
===========

The map check refuses START, and a WINDOW_COMMIT with a valid shadow window,
when any of the 30 selects is below 6 or above 39, when two selects are
equal, or when a row or rank select is below 12.
It compares every pair of selects, 435 comparisons of 6 bits reduced by an OR
tree, and registers the result. The map changes only on an APB write, and a
CTRL write reaches its access phase at least two cycles later, so the
register stage is never seen by software. The same holds for a
WINDOW_COMMIT write.

5 Program store and windows
===========================

The program store holds 64 instructions of 64 bits in flops, written as two
32-bit halves (PROG\ *i*\ _LO, PROG\ *i*\ _HI). Its contents are not reset.
The APB read port is combinational into the setup-phase decode register. The
sequencer's read port registers the word addressed by ``prog.rd_addr``, and
the word appears one cycle later.

The windows are kept in three sets of four in ``ow_regs_win``: the shadow
set, written and read back over APB, the pending set and the active set,
which is driven on ``cfg.windows``. ``ow_regs`` decodes the address and
passes the write strobe, the window index and field and the write data, and
takes back the read word of the addressed shadow register. Window registers
are not locked while the BIST is busy.

A WINDOW_COMMIT write copies the shadow set into the pending set at the edge
that ends its access phase, so later shadow writes never reach it, and a
further commit replaces it. The pending set is taken for activation in the
first cycle in which all of the following hold.

- ``share_ctl.drain_busy`` is low.
- No window that the set changes is in ``share_ctl.windows_closed``.
- ``cfg.window_commit`` is low, because the share unit shows the drain and
  the holds of a commit only from the cycle after its pulse.

``cfg.window_commit`` announces the set in the next cycle, while
``cfg.windows`` still shows the old set, and the active set is loaded on the
edge that ends the pulse. The share unit loads its held slots and drains on
the same edge. When the conditions hold in the access phase of the commit
write, the set is taken in that cycle, so it is announced in the cycle after
the write, is active in the second cycle after it, and is never shown as
pending. The pending register holds the set until the end of its pulse, so a
commit written in the cycle of the pulse becomes the next pending set.

``cfg.window_changed`` and ``cfg.window_new`` are valid with the pulse and
zero otherwise. Window *w* changed when it was valid in the old active set
and any of its valid bit, rank, first row or last row differs in the new one.
It is new when it is valid in the new set and was not valid, or changed. Both
masks are computed from flops for the shadow and the pending set against the
active set, and only the result is selected at the commit. The block reset
clears all three sets, and the soft reset clears none.

WINDOW_STATUS returns the active valid bits, ``share_ctl.windows_closed``,
``share_ctl.drain_busy`` and the pending flag in bit 9. The MAP lock counts
the valid windows of a set during its pulse as pending.

A commit while any shadow window is valid and the map check of section 4
fails is refused with ``pslverr`` and raises IRQ MAP_ERROR. It leaves the
pending and active sets and STATUS.ERROR as they were.

6 Status and interrupts
=======================

The STATUS fields come from the ports in the table below.

===============  ==========================================================
Field            Source
===============  ==========================================================
STATE, BUSY      ``seq_ctl.state``, ``seq_ctl.busy``
SRST_BUSY        ``share_ctl.soft_reset_busy``
LOG_FULL         ``fmap_ctl.log_full``
BITMAP_OVERFLOW  ``fmap_ctl.bitmap_overflow``
ERROR            MAP after a refused START until a later error, otherwise
                 ``seq_ctl.error``
ERROR_INDEX      zero while ERROR shows MAP, otherwise ``seq_ctl.error_index``
DRAIN_BUSY       ``share_ctl.drain_busy``
CLASSIFY_BUSY    ``fmap_ctl.classify_busy``
===============  ==========================================================

Each IRQ_STATUS bit is set by a one-cycle event, listed in the table below,
and cleared by writing one to it. An event in the cycle of its clear leaves
the bit set. ``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE, forced low
while ``rst_n`` is low.

================  ===================================
Bit               Event
================  ===================================
DONE              ``seq_ctl.ev_done``
PROG_ERROR        ``seq_ctl.ev_prog_error``
FATAL             ``seq_ctl.ev_fatal``
LOG_FULL          ``fmap_ctl.ev_log_full``
VIOLATION         ``share_ctl.ev_violation``
MAP_ERROR         START or WINDOW_COMMIT refused by the map check
BITMAP_OVF        ``fmap_ctl.ev_bitmap_overflow``
WRITE_ERROR       ``fmap_ctl.ev_write_error``
================  ===================================

FATAL is taken from the sequencer only, because a stray response or a BIST
request outside the closed windows raises it through ``run.fatal`` and the
sequencer's move to the fatal state. The share unit's own ``ev_stray`` and
``ev_outside`` are not used.

VIOL_COUNT is ``share_ctl.violation_count``. VIOL_ADDR is a register that
takes ``share_ctl.violation_addr`` in a cycle of ``share_ctl.ev_violation``
when IRQ_STATUS.VIOLATION is clear, which is the cycle in which the event
sets it. It is cleared by the block reset only.

7 Map check and the failure map
===============================

START clears the failure map through the sequencer's ``run_start``. A START
refused by the map check never reaches the sequencer, so it leaves the
failure map as it was. Both follow the specification, section 7.2.

8 Tests
=======

The register tests drive ``ow_regs_tb``, a wrapper with the other ends of the
interfaces as flat ports, through an APB master. Expected values come from
the register map of the specification. The tests are listed in the table
below.

===============================  =============================================
Test                             Check
===============================  =============================================
test_reset_values                reset value of every local register and
                                 configuration output, ``pready``, ``irq`` and
                                 ``bist_rst_n`` low in reset, an access phase
                                 that runs out of reset
test_first_transfer_after_reset  no wait state on the first transfer
test_read_write                  writable bits, reserved bits zero, packing of
                                 every configuration field
test_status_sources              STATUS, WINDOW_STATUS and share counters
test_pslverr                     every PSLVERR case, and no effect with it,
                                 START online and diagnostic refused with
                                 SHARE 0 and accepted otherwise
test_locked_while_busy           every locked register in STATE 1, 2, 3 and 8
test_map_check                   each map rule refuses START, legal maps at the
                                 limits pass, error cleared by START and by
                                 soft reset
test_error_latest                a fatal error after a refused START reads as
                                 STATUS 0x707
test_registered_response         ``prdata`` and ``pslverr`` hold while
                                 ``paddr`` moves in the access phase
test_program_store               64 words over APB and over the program port
test_window_commit               no shadow leak, all four windows at one edge
                                 with one pulse, while busy
test_window_pending              announce and activation cycles, commit held
                                 by a drain and by a held window,
                                 later shadow writes kept out, a hold on an
                                 unchanged window, a commit replaced while
                                 pending, both masks, block reset
test_commit_map_check            commit refused under a failing map, also
                                 while draining, accepted without a valid
                                 shadow window
test_map_mode_locks              MAP locked by valid pending, active and held
                                 windows, MODE by SRST_BUSY and outstanding
                                 BIST requests
test_violation_address           VIOL_ADDR taken only while IRQ VIOLATION is
                                 clear
test_fmap_forwarding             every range of the set with ack delays 0 to 7
test_commands                    command pulses, soft reset timing, ABORT only
                                 while busy
test_irq                         every event, W1C, level against a model, event
                                 in the cycle of its clear
test_reset_mid_traffic           block reset during a held failure map read
===============================  =============================================

Note that test_registered_response moves ``paddr`` inside an access phase,
which APB does not allow. It is a probe of the registered outputs and not a
case the block must handle.

The bound checker ``ow_regs_chk`` holds the assertions in the table below.

========================  ====================================================
Assertion                 Check
========================  ====================================================
a_no_wait_local           a local access whose setup phase was out of reset
                          completes in its first access cycle
a_fmap_write_refused      a write to the failure map set gets ``pslverr``
a_start_refused           START gets ``pslverr`` while busy, during a soft
                          reset, in the fatal state or online or diagnostic
                          with SHARE 0
a_map_refused             MAP gets ``pslverr`` while a window is valid in the
                          active or pending set or held
a_mode_refused            MODE gets ``pslverr`` during a soft reset or with
                          BIST requests outstanding
a_commit_map_refused      WINDOW_COMMIT gets ``pslverr`` with a valid shadow
                          window under a map that fails the checker's own
                          map check
a_refused_no_effect       an access with ``pslverr`` changes no locked field
                          and sends no command, and a commit pulse follows it
                          only from a set that was pending
a_locked_stable           locked configuration stable while busy
a_map_stable              the map stable while a window is valid or held
a_start_allowed           a START pulse only from an idle, non-fatal state
                          with a share outside offline mode, under a map that
                          passes the checker's own map check
a_commit_free             a new set only after a cycle with no drain, no
                          changed window held and no pulse
a_commit_masks            changed and new masks of a pulse equal to the
                          checker's own comparison of the set it shows and the
                          set of the next cycle
a_masks_with_pulse        both masks zero outside the pulse
a_irq_set                 every unit event sets its IRQ_STATUS bit
a_fmap_request            a failure map request only for a read in the set,
                          with its own address
u_fmap_read               request persistent and answered within 8 cycles
a_*_pulse                 every command and commit is one cycle long
a_windows_on_commit       active windows change only on the edge after a pulse
a_soft_reset_one_cycle    the soft reset lasts one cycle
========================  ====================================================
