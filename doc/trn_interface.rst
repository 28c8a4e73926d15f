.. ===========================================================================
.. trn_interface.rst : training block ports, registers and behaviour
.. ===========================================================================

===========================================
Owerri PHY training interface specification
===========================================

1 Overview
==========

``ow_trn_top`` sits between the DDR4 controller's DFI and the PHY's DFI of
the Owerri-MBIST channel (DDR4-2400, x72, up to four ranks of x8 devices,
nine byte lanes). In mission it passes every DFI signal through one register
stage in each direction. On request it takes the DFI from the controller
through the DFI PHY-master handshake to train the PHY's delays and reference
voltages, and afterwards it keeps the read and gate delays centered from the
PHY's phase flags and the write delays centered with short tracking windows.

The block runs on one clock ``clk``, the DFI clock (300 MHz at DDR4-2400, laid
out at 320 MHz), with one synchronous active-low reset ``rst_n``. The DFI runs
at a 1:4 frequency ratio, so one DFI cycle holds four command phases (one CK
each) and one BL8 burst of 576 bits in each direction. Software programs the
block through a 32-bit APB slave and receives one level interrupt.

In this document a *cycle* is a DFI cycle, *CK* is a DRAM clock (one phase),
and a delay *code* is counted in taps of 1/64 UI, so one CK is 128 taps.
Ranks are numbered 0 to 3, byte lanes 0 to 8, DQ bits 0 to 71 (bit *d* belongs
to byte *d* div 8).

Everything described here is seen at the ports and registers of
``ow_trn_top``. The internal structure is described in the training
architecture document.

2 Ports
=======

2.1 Clock, reset, APB and interrupt
-----------------------------------

The ports in the table below are sampled or driven on the rising edge of
``clk``.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
``clk``            in     1      DFI clock
``rst_n``          in     1      Synchronous block reset, active low
``apb_psel``       in     1      APB select
``apb_penable``    in     1      APB enable
``apb_pwrite``     in     1      APB write
``apb_paddr``      in     12     APB byte address
``apb_pwdata``     in     32     APB write data
``apb_pstrb``      in     4      Ignored, every write is a whole word
``apb_pprot``      in     3      Ignored
``apb_prdata``     out    32     APB read data
``apb_pready``     out    1      APB ready, low for wait states
``apb_pslverr``    out    1      APB error
``irq``            out    1      Level interrupt
=================  =====  =====  ==============================================

2.2 Controller-side DFI
-----------------------

The controller-side ports carry the prefix ``ctl_dfi_`` and are listed in the
table below. Per-phase fields are packed with phase *p* at ``[p*W +: W]``,
where *W* is the width of one phase. Phase 0 is the earliest CK of the cycle.

=====================  =====  =====  ==========================================
Port                   Dir    Width  Description
=====================  =====  =====  ==========================================
``address``            in     4x17   A16 to A0 per phase (A16, A15, A14 are
                                     RAS_n, CAS_n, WE_n when ``act_n`` is high)
``bank``               in     4x2    BA1, BA0 per phase
``bg``                 in     4x2    BG1, BG0 per phase
``act_n``              in     4x1    ACT_n per phase
``cs_n``               in     4x4    Chip select per phase and rank
``cke``                in     4x4    CKE per phase and rank
``odt``                in     4x4    ODT per phase and rank
``reset_n``            in     4x1    DRAM reset per phase
``wrdata_en``          in     4      Write data enable per phase
``wrdata``             in     576    Write data, section 2.6
``wrdata_mask``        in     72     Write data mask, section 2.6
``rddata_en``          in     4      Read data enable per phase
``rddata``             out    576    Read data, section 2.6
``rddata_valid``       out    4      Read data valid per phase
``init_start``         in     1      Passed to the PHY
``init_complete``      out    1      From the PHY
``ctrlupd_req``        in     1      Passed to the PHY
``ctrlupd_type``       in     2      Passed to the PHY
``ctrlupd_ack``        out    1      From the PHY
``phyupd_req``         out    1      From the PHY
``phyupd_type``        out    2      From the PHY
``phyupd_ack``         in     1      Passed to the PHY
``phymstr_req``        out    1      The block requests the DFI
``phymstr_cs_state``   out    4      Always 0, every rank idle with all banks
                                     precharged
``phymstr_state_sel``  out    1      Always 0
``phymstr_type``       out    2      3 for a training run, 0 for a tracking
                                     window
``phymstr_ack``        in     1      The controller grants the DFI
=====================  =====  =====  ==========================================

2.3 PHY-side DFI
----------------

The PHY-side ports carry the prefix ``phy_dfi_`` and have the same names,
widths and layout as the controller side, with the directions mirrored: the
block drives ``address``, ``bank``, ``bg``, ``act_n``, ``cs_n``, ``cke``,
``odt``, ``reset_n``, ``wrdata_en``, ``wrdata``, ``wrdata_mask``,
``rddata_en``, ``init_start``, ``ctrlupd_req``, ``ctrlupd_type`` and
``phyupd_ack``, and receives ``rddata``, ``rddata_valid``, ``init_complete``,
``ctrlupd_ack``, ``phyupd_req`` and ``phyupd_type``. The PHY side has no
PHY-master signals.

2.4 Training sideband and write leveling
----------------------------------------

The sideband ports are listed in the table below. Every input flag is valid
only in a cycle in which ``phy_dfi_rddata_valid`` is non-zero, and describes
the burst returned in that cycle.

=========================  =====  =====  ======================================
Port                       Dir    Width  Description
=========================  =====  =====  ======================================
``phy_gate_sample``        in     9      Per byte, DQS level at the gate
                                         position of the burst
``phy_phase_early``        in     9      Per byte, the early sampler differed
                                         from the center sampler
``phy_phase_late``         in     9      Per byte, the late sampler differed
                                         from the center sampler
``phy_gate_early``         in     9      Per byte, the gate opened too early
``phy_gate_late``          in     9      Per byte, the gate opened too late
``phy_wl_strobe``          out    9      Per byte, one-cycle request for one
                                         DQS pulse in write-leveling mode
``phy_wl_sample``          in     9      Per byte, CK level sampled by the
                                         pulse
``phy_wl_sample_valid``    in     9      Per byte, ``phy_wl_sample`` is valid
=========================  =====  =====  ======================================

The PHY answers each strobe of a byte with exactly one ``phy_wl_sample_valid``
of that byte, no later than ``ceil(tWLO/4) + 1`` cycles after the cycle in
which it saw the strobe. Samples of bytes that were not strobed are ignored.

2.5 Code channel
----------------

The code channel writes one delay or Vref setting of the PHY per transfer. A
transfer takes place in a cycle in which ``phy_code_valid`` and
``phy_code_ready`` are both high. The ports are listed in the table below.

==================  =====  =====  =============================================
Port                Dir    Width  Description
==================  =====  =====  =============================================
``phy_code_valid``  out    1      A code is presented
``phy_code_ready``  in     1      The PHY takes it
``phy_code_rank``   out    2      Rank
``phy_code_kind``   out    3      Kind, table below
``phy_code_index``  out    7      Byte 0 to 8, or bit 0 to 71 for deskews
``phy_code_value``  out    11     Value, right-aligned in its field
==================  =====  =====  =============================================

Once ``phy_code_valid`` is high it stays high, and the other outputs stay
stable, until the transfer. The PHY must take every code within 16 cycles, so
a code first presented in cycle *v* is transferred in cycle *v* + 16 or
earlier. The block refreshes only between sweep points and a tracking window
issues no REF, so a longer stall could leave the DRAM owed more refreshes than
DDR4 allows. The block does not check this bound. The kinds and their fields
are listed in the table below.

====  ==================  ======  =====  =====================================
Kind  Name                Index   Bits   Meaning
====  ==================  ======  =====  =====================================
0     ``CODE_WL``         byte    9      Write-leveling DQS delay, 0 to 4 CK
1     ``CODE_GATE``       byte    11     Read gate delay, 0 to 16 CK
2     ``CODE_RD_DQS``     byte    7      Read DQS delay, 0 to 2 UI
3     ``CODE_WR_DQ``      byte    7      Write DQ delay after DQS, 0 to 2 UI
4     ``CODE_RD_VREF``    byte    6      PHY read Vref step
5     ``CODE_RD_DESKEW``  bit     6      Read deskew of one DQ
6     ``CODE_WR_DESKEW``  bit     6      Write deskew of one DQ
====  ==================  ======  =====  =====================================

The block never presents kind 7, an index above 8 for a byte kind or above 71
for a bit kind, or a value above its field.

2.6 Phases, data and mask layout
--------------------------------

Bit ``p*144 + h*72 + d`` of ``wrdata`` and ``rddata`` is phase *p*, half *h*
(the first or second beat of that CK) and DQ *d*. Bit ``p*18 + h*9 + b`` of
``wrdata_mask`` masks byte *b* of that beat. A burst whose data enable starts
in phase *s* carries beat *b* (0 to 7) in phase ``(s + b div 2) mod 4``, half
``b mod 2``, of the cycle ``(s + b div 2) div 4`` after the first. A burst
that starts in phase 0 therefore lies in one cycle with beat *b*, DQ *d* at
bit ``72*b + d``, the layout of the training patterns. Write data is
presented in the same phases as its ``wrdata_en``. The block's own writes use
mask 0 (no byte masked).

The PHY returns every read burst whole in one cycle with ``rddata_valid`` =
4'b1111 and beat *b*, DQ *d* at bit ``72*b + d``, in the order of the read
enables. The block takes any non-zero ``rddata_valid`` as one returned burst.

3 DFI path
==========

3.1 Pass-through
----------------

Every DFI signal passes through exactly one register stage in each direction
in every cycle: the command fields of all four phases, ``wrdata_en``,
``wrdata``, ``wrdata_mask``, ``rddata_en``, ``init_start``, ``ctrlupd_req``
and ``ctrlupd_type`` towards the PHY, and ``rddata``, ``rddata_valid``,
``init_complete``, ``ctrlupd_ack``, ``phyupd_req`` and ``phyupd_type`` towards
the controller, with ``phyupd_ack`` towards the PHY. A value on a
controller-side input in cycle *t* appears on the PHY-side output in cycle
*t* + 1, and the reverse, so mission traffic is delayed by exactly one cycle
each way and no cycle is dropped or added. The init, ctrlupd and phyupd
signals are passed in every state, including while the block owns the DFI,
and the block neither originates nor blocks them.

3.2 Ownership
-------------

The controller owns the DFI except between a grant and a hand-back. The DFI
is divided into three sub-paths that change owner on their own, as listed in
the table below. The register stage of section 3.1 follows the owner of each
sub-path, so the cycle numbers below are those of the controller-side inputs.

=============  ============================  =================================
Sub-path       Signals                       Owner
=============  ============================  =================================
command        ``address``, ``bank``,        the block from the cycle after
               ``bg``, ``act_n``, ``cs_n``,  the grant cycle to the cycle of
               ``cke``, ``odt``,             the hand-back, section 3.3
               ``reset_n``, all phases
write data     ``wrdata_en``, ``wrdata``,    the block from the write switch,
               ``wrdata_mask``               section 3.4, to the hand-back
read           ``rddata_en``, ``rddata``,    never switches, section 3.5
               ``rddata_valid``
=============  ============================  =================================

While the block owns the command path it drives every phase itself: deselect
(``cs_n`` all ones, ``act_n`` high, address, bank and bank group zero) except
for its own commands, ``cke`` high for the ranks set in RANKS.PRESENT and low
for the others, ``odt`` low and ``reset_n`` high. While it owns the write-data
path and has no write data to send, ``wrdata_en`` is low and ``wrdata`` and
``wrdata_mask`` are zero.

3.3 PHY-master handshake
------------------------

The block raises ``ctl_dfi_phymstr_req`` with ``phymstr_cs_state`` 0,
``phymstr_state_sel`` 0 and ``phymstr_type`` 3 for a training run or 0 for a
tracking window. The request type and the state fields are stable while the
request is high. The handshake proceeds as follows, where *h* is the first
cycle in which ``phymstr_ack`` is sampled high while ``phymstr_req`` is high
and the block still wants the DFI (the *grant cycle*).

1. Commands sampled from the controller in cycle *h* and earlier are passed to
   the PHY. From cycle *h* + 1 the command path is the block's, and
   STATUS.OWNED is set from the same cycle.
2. The write-data path switches as described in section 3.4.
3. The block raises no new command before its refresh and mode rules allow
   (sections 7 and 8).
4. To hand back, the block lowers ``phymstr_req`` in cycle *r*, only when
   every read it issued has returned, every bank of every rank is precharged
   with tRP and every other timer run out, every mode register it changed has
   been restored, no present rank owes a refresh (section 7) and, for a
   tracking window, CODE_APPLY_CYCLES (4) cycles have passed since its last
   code transfer.
5. Let *k* be the first cycle at or after *r* + 1 in which ``phymstr_ack``
   is sampled low. From cycle *k* + 1 the command and write-data paths are the
   controller's again, and STATUS.OWNED is clear. From *r* to *k* the PHY sees
   deselect from the block.

``phymstr_req`` stays low for at least one cycle between two requests, and a
new request is raised only in a cycle after one in which ``phymstr_ack`` was
sampled low. Inside the block a new request (a run, or a window) is made
only after the previous hand-back has completed, with STATUS.OWNED clear, so
that the ownership of the previous grant is never taken for a grant of the
new request. After a refusal ``phymstr_req`` is not raised again for the
refused run or window.

If ``phymstr_ack`` is not sampled high in any of the first GRANT.LIMIT cycles
in which ``phymstr_req`` is high, ``phymstr_req`` is low in the next cycle and
the request is *refused*: a training run ends with STATE NO_GRANT (section
8.1) and a tracking window is skipped (section 9.4). GRANT.LIMIT 0 means no
limit. An ack that is first sampled high after the request was refused or
withdrawn (a *late ack*) causes no grant and is not an error, and the next
request waits until the ack has been sampled low. An ack sampled high in the
same cycle as the last counted cycle of GRANT.LIMIT grants.

A request withdrawn by ABORT (section 8.6) is withdrawn in the cycle of the
abort, which is the second cycle after the access cycle of the CTRL write
that sets ABORT. An ack first sampled high in that cycle or later causes no
grant, although ``phymstr_req`` is still high in that cycle and falls in the
next. Only an ack first sampled high in an earlier cycle grants, and the
abort then takes the path of section 8.6 for a run that holds its grant.

After a grant ``phymstr_req`` stays high in the grant cycle and the cycle
after it, because the block issues at least one command before any
hand-back. A controller that sees ``phymstr_req`` low in the first cycle in
which its ack is high, or in the cycle after it, can therefore tell that the
grant was not taken.

The controller's side of the handshake, which the block relies on and does
not check except as listed in section 3.6, is as follows.

- It acks only with every rank idle, all banks precharged, out of power-down
  and self refresh, and with every command it issued before the ack
  complete except read data still to be returned and write data still owed.
- It keeps the refresh terms of the request type that ``phymstr_type`` shows
  in the cycle of its ack. For a training request it acks with at most
  REFRESH.GRANT_DEBT refreshes postponed on any rank. With eight postponed it
  acks only while at least 16 cycles of its current refresh interval remain,
  because the block's first REF follows the grant by up to 16 cycles. For a
  tracking window it acks with at most seven refreshes postponed, because one
  more can fall due during a window.
- It keeps ``phymstr_ack`` high until it samples ``phymstr_req`` low, then
  lowers it, and issues its next command no earlier than the cycle after it
  lowered the ack.
- From the ack of a training request to the hand-back it suspends its refresh
  schedule. At the hand-back it resumes with a new tREFI interval and counts
  one refresh as postponed on every rank, so it postpones at most seven more
  (section 7.4). Its schedule runs on through a tracking window.
- When ``phymstr_req`` is low in the first cycle of its ack or in the cycle
  after it (a late ack, or an ABORT in the ack cycle), the grant was not
  taken. It lowers the ack and resumes its refresh schedule with the
  refreshes it had postponed before the ack, which are still owed.
- It does not pull in refreshes ahead of its schedule.

3.4 Write-data switch
---------------------

The block counts from the controller's last WR command sampled at or before
the grant cycle (``act_n`` high, ``cs_n`` low for one rank, A16, A15, A14 =
1, 0, 0 in any phase). The write-data path becomes the block's in the cycle
``max(h + 1, w + D)``, where *w* is the cycle of that WR and
``D = ceil((TIMING5.TPHY_WRLAT + 8) / 4) + 1``. With the defaults *D* is 6
cycles. A controller ``wrdata_en`` sampled before the switch is passed to the
PHY. The block issues no WR and transfers no code on the code channel between
the grant and the switch, so a controller write still owed is written with
the codes it was issued under. Since write data follows the WR by the write
latency, the block's first ``wrdata_en`` comes later still.

The block's first RD after a grant is issued only when, besides the write
switch, every controller RD sampled before the grant has had all four of its
``rddata_en`` phases, so the two owners' read enables never meet.

3.5 Read routing and the tag queue
----------------------------------

The read path never switches. ``phy_dfi_rddata_en`` is the OR of the
controller's ``rddata_en`` (registered) and the block's own. A tag queue of
TAG_DEPTH (32) entries records the owner of every burst in the order in which
its read enables reach the PHY.

- A controller burst is four consecutive enabled phases, starting in any
  phase. Burst starts are found by counting the controller's enabled phases
  in groups of four. Each start pushes an entry for the controller with the
  rank of the oldest decoded controller RD not yet matched (``act_n`` high,
  ``cs_n`` low for exactly one rank, A16, A15, A14 = 1, 0, 1).
- Each of the block's own reads pushes an entry for the block with its rank
  and its tag (read kind and pattern key).
- Every entry also records the read epoch of every byte of its rank (section
  9.2) as it stands in the cycle in which the burst's first enabled phase
  enters the register stage of section 3.1. That is the cycle in which the
  phase is sampled from the controller's input, or driven by the block's own
  read, one cycle before it reaches the PHY. The entry is pushed in the same
  cycle.

Each returned burst pops the oldest entry. A burst of the controller is
passed to ``ctl_dfi_rddata`` and ``ctl_dfi_rddata_valid`` one cycle after it
arrives, with the PHY's ``rddata_valid``. A burst of the block is never passed
to the controller, whose ``rddata_valid`` is 0 in that cycle. A burst that
arrives with the tag queue empty is passed to the controller and counted as
an untagged return (section 3.6). Controller reads issued before a grant and
returning after it go to the controller, and the block's reads issued before a
hand-back and returning after it go to the block, although the block does not
hand back with reads outstanding.

The PHY must return each burst within 30 cycles of the cycle in which its
first enabled phase reached the PHY, so that the queue never holds more than
TAG_DEPTH entries. A push into a full queue is lost and counted as a protocol
error, and the routing of later bursts is not defined until the queue is
empty again.

3.6 Protocol errors
-------------------

The events in the table below are protocol errors. Each cycle in which at
least one occurs increments PROTO_ERR once and sets IRQ_STATUS.PROTOCOL.

==========================================  ===================================
Event                                       Outcome
==========================================  ===================================
controller ``cs_n`` low in any phase while  the whole controller command of that
the command path is the block's             cycle is dropped, the PHY sees the
                                            block's drive
controller ``wrdata_en`` high in any phase  the enable, data and mask of that
after the write switch                      cycle are dropped
controller ``rddata_en`` in a phase in      the enables are ORed to the PHY;
which the block's ``rddata_en`` is also     data and routing of both bursts
high                                        are not defined
controller burst start with no decoded RD   the burst is tagged for rank 0
waiting
``phymstr_ack`` low while ``phymstr_req``   ignored, the block keeps the DFI
is high after a grant                       until its own hand-back
push into a full tag queue                  section 3.5
==========================================  ===================================

A returned burst with the tag queue empty is passed to the controller and is
not counted as a protocol error. It is visible only as an internal status
pulse that the block's checkers use.

4 Code channel
==============

4.1 Apply contract
------------------

A code accepted by the PHY in cycle *a* applies to every transfer whose data
enable the PHY receives in cycle *a* + 4 or later (CODE_APPLY_CYCLES), and the
PHY changes it only at a burst boundary of its lane. Transfers whose data
enable the PHY received before cycle *a* use the old value, and those received
in cycles *a* to *a* + 3 may use either. The block relies on this contract as
follows.

- During training, the first data enable of a sweep point reaches the PHY no
  earlier than CODE_APPLY_CYCLES cycles after the last code of the point was
  accepted, and no code of the swept kind changes while reads or writes of a
  point are in flight.
- For tracking, votes from bursts whose data enable reached the PHY before the
  new code applied are dropped by the epoch rule of section 9.2.

4.2 Sources and the master copy
-------------------------------

Three sources write codes, with fixed priority: the training sequencer's sweep
codes (including tracking-window probe and restore codes), then tracking
steps, then software overrides (CODE_DATA writes). At most one code is
transferred per cycle, through an output register, and a code once presented
is not replaced by one of higher priority before its transfer.

A tracking step carries the new value of its code, computed when the step is
raised. When a sweep code or an override of the same rank, kind and index is
transferred while the step waits, the step is dropped and never sent, so it
cannot undo the code that overtook it.

The block keeps a master copy of every code of every rank. A transfer updates
the copy in the same cycle, so CODE_DATA reads what the PHY holds. The copy
also holds the eye edges and the fail masks (sections 5.9 and 8.5). After a
block reset every entry of the copy reads 0, and the PHY's own values are not
known to the block until they are written again.

4.3 Codes that meet
-------------------

The outcomes when two writes or a write and a read meet on one code are listed
in the table below.

=========================================  ====================================
Case                                       Outcome
=========================================  ====================================
a sweep code and a tracking step or an     the sweep code goes first; tracking
override in the same cycle                 never steps a rank being trained
a tracking step and an override of the     the step goes first, then the
same code waiting together, neither        override, which sets the final
presented                                  value and the new trained value
a tracking step waiting while a sweep      the step is dropped and never sent;
code or an override of the same code is    the transfer has cleared the lane's
transferred                                counter
an override of a tracked code while reads  the override applies from the
of that lane are in flight                 fourth cycle after its transfer;
                                           the byte counts no votes until
                                           then and its epoch advances, so the
                                           older bursts do not vote
an override of a rank being trained        refused with PSLVERR (section 5.1)
an override of another rank during a run   transferred at its priority during
                                           the run
an override while a tracking window's      held in the override buffer until
request is pending or the window holds     the hand-back or refusal, section 5.9
the DFI
a sweep code while reads of the point are  does not occur, the sequencer waits
in flight                                  for the point's reads
=========================================  ====================================

5 Registers
===========

5.1 Access rules
----------------

Registers are 32 bits at word-aligned byte offsets. Every access completes
with no wait state except reads of CODE_DATA, EDGE_DATA and FAIL_DATA, which
hold ``apb_pready`` low for two cycles (ACCESS_LATENCY), and writes of
CODE_DATA while the override buffer is full. For 64 cycles after a block reset
those reads also wait while the master copy is cleared. Reserved bits read as
zero and are ignored on write. ``apb_pslverr`` is asserted, and the access has
no effect, in the cases below.

- The address is not in the register map (a read returns 0).
- The access writes a read-only register.
- The access writes a register marked *L* while STATUS.BUSY or STATUS.OWNED is
  set.
- The write sets CTRL.START and a check of section 8.1 fails.
- The write sets a bit of RANKS.LOAD for a rank that the same write does not
  mark present.
- The write is to CODE_DATA and a check of section 5.9 fails.

A register marked *L* holds a setting that a run or a window reads while it
owns the DFI, so it cannot change while the block owns the DFI.

5.2 Register map
----------------

The registers are listed in the table below. Access *W1* bits act when
written as one and read as zero.

======  ================  =======  ==========  ====================================
Offset  Name              Access   Reset       Fields
======  ================  =======  ==========  ====================================
0x000   ID                RO       0x4F575401  Block identifier
0x004   CTRL              W1, RW   0           section 5.3
0x008   STATUS            RO       0           section 5.4
0x00C   IRQ_STATUS        W1C      0           section 10
0x010   IRQ_ENABLE        RW       0           same bits as IRQ_STATUS
0x014   RANKS             RW, L    0x011       [3:0] TRAIN, [7:4] PRESENT,
                                               [11:8] LOAD (W1)
0x018   STEPS             RW, L    0x7F        [6:0] step enables, section 8.2
0x01C   SWEEP             RW, L    0x00150108  section 5.5
0x020   WIDTH             RW, L    0x011010    [7:0] READ_MIN, [15:8] WRITE_MIN,
                                               [23:16] GUARD, taps
0x024   RD_VREF           RW, L    0x021010    [5:0] FIRST, [13:8] COUNT,
                                               [18:16] STEP
0x028   WR_VREF           RW, L    0x021008    [5:0] FIRST, [6] RANGE,
                                               [13:8] COUNT, [18:16] STEP
0x02C   TRAIN_ROW         RW, L    0           [16:0] ROW, [19:18] BANK,
                                               [21:20] BG
0x030   SEED              RW, L    0x1234ABCD  Pattern seed
0x034   GRANT             RW, L    0x1000      [15:0] LIMIT, cycles, 0 no limit
0x038   REFRESH           RW, L    0x88        [3:0] PULL_IN, [7:4] GRANT_DEBT
0x03C   MPR_PAGE          RW, L    0x0F963CA5  MPR0 [7:0], MPR1 [15:8],
                                               MPR2 [23:16], MPR3 [31:24]
0x040   TIMING0           RW, L    0x10101808  section 6.3
0x044   TIMING1           RW, L    0x03060427  section 6.3
0x048   TIMING2           RW, L    0x28120909  section 6.3
0x04C   TIMING3           RW, L    0x010C01A4  section 6.3
0x050   TIMING4           RW, L    0x00B42490  section 6.3
0x054   TIMING5           RW, L    0x0E0A0C10  section 6.3
0x060   MR\ *n*           RW, L    table 5.6   *n* = 0..6 at 0x060 + 4 *n*,
                                               [13:0] mission value of MR\ *n*
0x080   TRACK_CTRL        RW       0x041010    [7:0] READ_THRESHOLD,
                                               [15:8] GATE_THRESHOLD,
                                               [23:16] SKIP_LIMIT
0x084   TRACK_LIMIT       RW       0x20008020  [6:0] READ_LIMIT,
                                               [17:8] GATE_LIMIT,
                                               [30:24] WRITE_LIMIT, taps
0x088   TRACK_WIN         RW       0x3000      [15:0] INTERVAL, cycles, 0 no
                                               windows
0x08C   TRACK_STAT        RO       0           [15:0] windows run,
                                               [23:16] windows skipped,
                                               [31:24] skips in a row
0x090   CODE_LOCK         RW       0           [3:0] tracking held per rank
0x094   DRIFT_FLAG\ *n*   RO       0           *n* = 0..3 at 0x094 + 4 *n*,
                                               [8:0] read DQS, [17:9] gate,
                                               [26:18] write DQ bytes flagged
0x0A4   PROTO_ERR         RW       0           [15:0] protocol error cycles,
                                               any write clears
0x0B0   COLLAPSE\ *n*     RO       0           *n* = 0..3 at 0x0B0 + 4 *n*,
                                               [8:0] bytes with both probes
                                               failing
0x0C0   CODE_SEL          RW       0           [6:0] INDEX, [10:8] KIND,
                                               [13:12] RANK
0x0C4   CODE_DATA         RW       0           [10:0] code, section 5.9
0x0C8   EDGE_SEL          RW       0           [6:0] BIT, [8] WRITE,
                                               [13:12] RANK
0x0CC   EDGE_DATA         RO       0           [10:0] LEFT, [26:16] RIGHT
0x0D0   FAIL_SEL          RW       0           [2:0] STEP, [5:4] RANK
0x0D4   FAIL_DATA0        RO       0           fail bits [31:0]
0x0D8   FAIL_DATA1        RO       0           fail bits [63:32]
0x0DC   FAIL_DATA2        RO       0           [7:0] fail bits [71:64]
0x0E0   FAIL_DATA3        RO       0           [8:0] fail bytes
0x0E4   CYCLES            RO       0           cycles of the last run
======  ================  =======  ==========  ====================================

Counters saturate at their largest value. PROTO_ERR is cleared by any
write, whatever the data, and an error in the cycle of the write is counted
after the clear. TRACK_STAT is cleared only by the block reset.

5.3 CTRL
--------

The CTRL fields are listed in the table below. A CTRL write that is refused
changes no field.

====  ==========  ======  =====================================================
Bit   Field       Access  Meaning
====  ==========  ======  =====================================================
0     START       W1      Start a training run, section 8.1
1     ABORT       W1      Abort the run in progress, section 8.6
2     TRACK_EN    RW      Enable read and write tracking, section 9
3     FLAG_CLEAR  W1      Clear DRIFT_FLAG and COLLAPSE of every rank and
                          release the held lanes
====  ==========  ======  =====================================================

A write with both START and ABORT set never starts a run. It aborts a run in
progress and otherwise has no effect and no error.

5.4 STATUS
----------

The STATUS fields are listed in the table below.

=========  =========  =========================================================
Bits       Field      Meaning
=========  =========  =========================================================
[2:0]      STATE      0 IDLE, 1 RUNNING, 2 DONE, 3 FAILED, 4 ABORTED,
                      5 NO_GRANT
[3]        BUSY       a run is in progress (STATE is RUNNING)
[4]        OWNED      the block owns the command path (run or window)
[6:5]      RANK       the rank the run is on, or the last rank of the run
[10:8]     STEP       step in progress, or the last step, section 8.2
[15:12]    TRACKABLE  ranks whose codes are trained or loaded
[19:16]    TRAINING   ranks of the run in progress, zero when not busy
=========  =========  =========================================================

A STATUS read in the cycle after an accepted START write shows BUSY and
STATE RUNNING. STATE keeps its end value until the next START.

5.5 SWEEP, WIDTH and Vref scans
-------------------------------

The SWEEP fields are listed in the table below. A step log *s* means points
2\ :sup:`s` taps apart.

========  ===============  =======  =============================================
Bits      Field            Default  Meaning
========  ===============  =======  =============================================
[4:0]     N                8        bursts or pulses per point, 1 to 16
[12:8]    VOTE_LIMIT       1        failing results a passing point may hold
[18:16]   COARSE_STEP_LOG  5        coarse WL and gate sweeps (32 taps), 0 to 5
[22:20]   SCAN_STEP_LOG    1        eye sweeps inside a Vref scan (2 taps)
[26:24]   EYE_STEP_LOG     0        read and write eye sweeps (1 tap)
========  ===============  =======  =============================================

WIDTH.READ_MIN and WIDTH.WRITE_MIN (16 taps each) are the minimum eye widths
of section 8.4. WIDTH.GUARD (1 tap) sets the tracking probes of section 9.4.
A window moves a code only when a probe fails, so GUARD sets a dead band of
the write tracking, which the default keeps inside its ±2-tap target.
The Vref scan of RD_VREF visits the PHY read Vref codes ``FIRST + j*STEP``,
and that of WR_VREF the MR6 VrefDQ values ``FIRST + j*STEP`` in the range
WR_VREF.RANGE (MR6 A6), for *j* = 0 to COUNT − 1. The defaults are 16 points
from 16 in steps of 2 (read) and 16 points from 8 in steps of 2 (write).

5.6 Mode-register defaults
--------------------------

Each MR register holds the mission value of one DDR4 mode register. The block
uses it as the base of its training modes and writes it back at the end of a
run. The reset values, chosen for DDR4-2400 with the default timings of
section 6.3, are listed in the table below.

====  =======  ===============================================================
MR    Reset    Setting
====  =======  ===============================================================
MR0   0x0834   BL8, CL 16, sequential bursts, DLL reset off, tWR 18 and
               tRTP 9
MR1   0x0301   DLL on, RZQ/7 output drive, AL 0, RTT_NOM RZQ/6, write
               leveling off, outputs on
MR2   0x0018   CWL 12, dynamic ODT off, write CRC off
MR3   0x0000   MPR off, page 0, serial format
MR4   0x0000   1 CK read and write preambles, read preamble training off
MR5   0x0400   data mask on, RTT_PARK off, DBI off, CA parity off
MR6   0x0818   tCCD_L 6, VrefDQ training off, range 1, value 24 (75.6% of
               VDDQ)
====  =======  ===============================================================

The block changes MR1 (write leveling and output off), MR3 (MPR mode), MR4
(read preamble training) and MR6 (VrefDQ training and value) and writes
every other field of those registers from the MR registers.

5.7 Run-time access
-------------------

The rules for register accesses while the block is busy or owns the DFI are
listed in the table below.

==================================  ===========================================
Registers                           While BUSY or OWNED
==================================  ===========================================
ID, STATUS, IRQ_STATUS,             normal access
IRQ_ENABLE, TRACK_STAT,
DRIFT_FLAG, COLLAPSE, PROTO_ERR,
CYCLES
RANKS, STEPS, SWEEP, WIDTH,         writes refused with PSLVERR, reads normal
RD_VREF, WR_VREF, TRAIN_ROW, SEED,
GRANT, REFRESH, MPR_PAGE, TIMING0
to TIMING5, MR0 to MR6
CTRL                                START refused while BUSY, ABORT acts while
                                    BUSY, TRACK_EN and FLAG_CLEAR act at once
TRACK_CTRL, TRACK_LIMIT,            take effect in the next cycle
TRACK_WIN, CODE_LOCK
CODE_SEL, EDGE_SEL, FAIL_SEL        normal access; reads of results of a run
                                    in progress show the values recorded so far
CODE_DATA                           section 5.9
==================================  ===========================================

5.8 Interrupt line
------------------

``irq`` is a register output, high in the cycle after a cycle in which
``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

5.9 Code access
---------------

CODE_SEL selects a code by rank, kind and index. A CODE_DATA read returns
the master copy of the selected code, or 0 when the kind is 7 or the index is
out of range for the kind. A CODE_DATA write is an override of the selected
code with the value in [10:0]. It is refused with PSLVERR when

- STATUS.BUSY is set and the rank is in STATUS.TRAINING,
- the kind is 7 or the index is above 8 for a byte kind or above 71 for a bit
  kind, or
- the value exceeds the field of the kind (section 2.5).

An accepted override enters a one-entry override buffer. The APB write waits,
with ``apb_pready`` low, while the buffer is full. The buffer is not presented
to the code channel from the cycle in which a tracking window's request is
raised to the window's hand-back or refusal, and an override of a read DQS or
gate code is not presented until 36 cycles (TAG_DEPTH + CODE_APPLY_CYCLES)
after the transfer of the previous such override (section 9.2). An override of
a read DQS, gate or write DQ code becomes the lane's trained value when it is
transferred (section 9.1).

EDGE_SEL selects a bit, a rank and the read (WRITE 0) or write (WRITE 1) eye.
EDGE_DATA returns the left and right edges of that bit, in codes of the swept
delay (CODE_RD_DQS or CODE_WR_DQ). They are recorded by the RD_EYE and WR_EYE
sweeps and by the final eye sweeps of RD_VREF and WR_VREF, not by the sweeps
of a Vref scan, and only for a bit that has a passing run. A bit with none
keeps its earlier edges. FAIL_SEL selects a rank and a step, and FAIL_DATA0 to
FAIL_DATA3 return that step's fail mask (section 8.5).
EDGE_DATA of a bit above 71 and FAIL_DATA of step 7 read 0.

6 Commands
==========

6.1 Placement
-------------

The block places every DRAM command in phase 0 of a cycle, with deselect in
phases 1 to 3. ``cs_n`` is low only for the command's rank. Its write data
enable starts TPHY_WRLAT CK after the WR's phase 0 and its read data enable
TRDDATA_EN CK after the RD's phase 0, each for four phases, crossing into the
next cycle when the start phase is not 0, with the layout of section 2.6. A
write-leveling pulse is a one-cycle ``phy_wl_strobe`` with no DRAM command.

The write data of a burst is ``trn_pattern(SEED, key)`` of the package, and
the expected data of a normal-mode read is the same function of its key. The
key is ``{step[2:0], point[7:0], burst[3:0], 1'b0}`` for training, where
*point* counts the points of the sweep from 0 (the candidate *m* in WL_CYCLE)
and *burst* the bursts of the point. A tracking window uses step value 7,
*point* the low eight bits of TRACK_STAT's windows-run count, *burst* 0 for
the left probe and 1 for the right. Burst *k* of a point uses column ``8*k``
of the training row.

6.2 Encodings
-------------

The command encodings on the phase-0 fields are listed in the table below.
Bits not listed are zero, and ``act_n`` is high except for ACT.

==========  =====================================================================
Command     Fields
==========  =====================================================================
MRS         A16:A14 = 000, BG0 and BA1:BA0 = MR number, A13:A0 = value
ACT         ``act_n`` low, A16:A0 = row, BG, BA = TRAIN_ROW
PRE         A16:A14 = 010, A10 = 0, BG, BA
PREA        A16:A14 = 010, A10 = 1
REF         A16:A14 = 001
WR          A16:A14 = 100, A12 (BC_n) = 1, A10 = 0, A9:A0 = column, BG, BA
RD          A16:A14 = 101, A12 = 1, A10 = 0, A9:A0 = column, BG, BA
MPR write   WR encoding, BA = MPR location, A7:A0 = data, no data burst
MPR read    RD encoding, BA = location 0 (the staggered format returns all
            four locations in one burst), data burst returned
==========  =====================================================================

6.3 Timings
-----------

Every timing is programmed in CK and rounded up to whole cycles
(``ceil(t/4)``). A command that must follow command *A* by *t* CK is issued
no earlier than ``ceil(t/4)`` cycles after *A*'s cycle, and never in *A*'s
cycle. Timers are kept per rank and a bank rule applies to every bank of the
rank. An _S value is counted from the previous command of the kind and an _L
value from the last command of the kind in the same bank group, and both
must have run out. The timings and their fields
are listed in the table below.

===========  =========  ========  =======  =========================================
Timing       Register   Bits      Default  Rule
===========  =========  ========  =======  =========================================
tMRD         TIMING0    [7:0]     8        MRS to MRS
tMOD         TIMING0    [15:8]    24       MRS or MPR write to any other command
tRCD         TIMING0    [23:16]   16       ACT to RD or WR
tRP          TIMING0    [31:24]   16       PRE or PREA to ACT, REF or MRS
tRAS         TIMING1    [7:0]     39       ACT to PRE
tCCD_S       TIMING1    [15:8]    4        RD to RD, WR to WR
tCCD_L       TIMING1    [23:16]   6        the same, same bank group
tWTR_S       TIMING1    [31:24]   3        end of write data (WR + CWL + 4 CK)
                                           to RD
tWTR_L       TIMING2    [7:0]     9        the same, same bank group
tRTP         TIMING2    [15:8]    9        RD to PRE
tWR          TIMING2    [23:16]   18       end of write data to PRE
tWLMRD       TIMING2    [31:24]   40       MRS enabling write leveling to the
                                           first pulse
tRFC         TIMING3    [9:0]     420      REF to any command
tWLO         TIMING3    [23:16]   12       pulse to sample; pulses are
                                           ``ceil(tWLO/4) + 2`` cycles apart
tMPRR        TIMING3    [31:24]   1        MPR read to MPR read
tREFI        TIMING4    [15:0]    9360     refresh interval, section 7
tVREFDQE     TIMING4    [25:16]   180      MR6 changing VrefDQ to the next WR
                                           or RD
CL           TIMING5    [5:0]     16       read turnaround below
CWL          TIMING5    [13:8]    12       write timing above
TPHY_WRLAT   TIMING5    [21:16]   10       WR to ``wrdata_en``
TRDDATA_EN   TIMING5    [29:24]   14       RD to ``rddata_en``
===========  =========  ========  =======  =========================================

A RD is followed by a WR no earlier than ``ceil((CL + 4 + 2 - CWL)/4)``
cycles later. An MRS that leaves MPR mode follows the return of the last MPR
read. A timing of 0 adds no wait beyond the one cycle between commands.
Back-to-back RD or WR of one bank issue every ``ceil(tCCD_L/4)`` cycles
(2 with the defaults).

7 Refresh while the block owns the DFI
======================================

7.1 Debt
--------

During a training run the block keeps a refresh debt *d* for every present
rank. At the grant, *d* starts at REFRESH.GRANT_DEBT (*G*) and is paid at once:
PREA, then REF to every present rank until its debt is 0, each REF of a rank
tRFC after its previous one. From the grant cycle one interval timer of
``ceil(tREFI/4)`` cycles adds one to the debt of every present rank each time
it runs out. Each REF subtracts one.

Let *c* be the number of refreshes owed, counted from the controller's count
*P* of postponed refreshes at its ack (negative when refreshes were pulled
in). With 0 ≤ *P* ≤ *G*, *c* = *P* − *G* + *d*. The controller counts at
least what the DRAM owes, so the DRAM owes at most *c*. DDR4 allows at most
8 refreshes owed and credits at most 8 pulled in, so the block keeps *c*
within −8 to 8 by keeping *d* between *G* − 8 and 8 for every *P*, and at
the hand-back *d* ≤ 0. A DRAM left ahead by an earlier run can end further
ahead, without credit for the refreshes beyond 8.

7.2 Normal mode
---------------

At every point boundary, every present rank that is in normal mode and has
*d* > 0 is refreshed: an open row of that rank is precharged, REF is issued,
and the row is opened again when the point that follows needs it. A rank in
normal mode therefore never has *d* above 2.

7.3 Write-leveling, MPR and VrefDQ training modes
-------------------------------------------------

DDR4 allows no REF in write-leveling, MPR or VrefDQ training mode. In VrefDQ
training mode (MR6 A7 = 1) the DRAM takes only ACT, WR, WRA, RD, RDA, PRE,
DES, and MRS that sets the VrefDQ value or leaves the mode, and the block
issues only ACT, WR, RD, PRE and those MRS to a rank in it. Let
``L = min(PULL_IN, 8 - G)``, the refreshes the block may pull in, and
``U = PULL_IN - L``. Before a rank enters any of the three modes, REF is
issued to it until ``d = -L``. Inside the mode, at a point boundary where
``d >= U - 1``, the sweep is split: the mode is left, the rank is refreshed
back to ``d = -L``, the mode is entered again (with the waits of its entry),
and the sweep continues at the next point. A point and the mode exit after it
are shorter than one tREFI, so *d* never exceeds ``U - 1`` inside a mode. That
is at most 7, which leaves one interval for the DRAM counting its intervals
on its own phase, one ahead of the block's timer.

A split of VrefDQ training mode runs as follows, at a boundary between two
points of a write-eye sweep, with the rank's open row precharged first.

1. MR6 with A7 = 1 and the current VrefDQ value, then MR6 with A7 = 0 and the
   same value, which leaves the mode.
2. tVREFDQE, then REF until ``d = -L``.
3. MR6 with A7 = 1 and the same value, then tVREFDQE.
4. The row is opened again and the sweep continues at its next point with
   the same VrefDQ value.

Since ``U + L = PULL_IN``, a mode runs for about PULL_IN − 1 intervals
between splits, and with PULL_IN 1 it is split at every point boundary. With
the defaults (*G* = 8, PULL_IN = 8) no refresh is pulled in and a mode runs
for seven intervals between splits. With *G* + PULL_IN ≤ 8 the rule pulls in
PULL_IN refreshes and splits at *d* = −1.

7.4 Hand-back
-------------

Before it lowers ``phymstr_req`` the block issues REF to every present rank
with *d* > 0. At the hand-back −8 ≤ *c* ≤ 0 by the block's timer for every
rank. The DRAM counts its intervals on its own phase, which can be up to one
interval ahead of the block's timer, so the DRAM may be owed one refresh at
the hand-back. The controller therefore resumes counting one refresh as
postponed on every rank (section 3.3), and with at most seven more postponed
the DRAM is never owed more than 8. Tracking windows issue no REF and change
no debt.

8 Training
==========

8.1 Run control
---------------

A write of CTRL.START is refused with PSLVERR, and nothing starts, when any of
the following holds:

- STATUS.BUSY is set,
- RANKS.TRAIN is 0 or has a rank that RANKS.PRESENT does not have,
- STEPS is 0,
- SWEEP.N is 0 or above 16,
- SWEEP.COARSE_STEP_LOG is above 5, because a coarse step of more than a
  quarter CK can pass the high half of the sampled CK level and level a byte
  one CK late, which WL_CYCLE does not correct,
- REFRESH.PULL_IN is 0 or above 8, or REFRESH.GRANT_DEBT is above 8,
- TIMING4.tREFI is 0,
- RD_VREF is enabled and its COUNT is 0 or above 32, or its last point
  ``FIRST + (COUNT-1)*STEP`` is above 63,
- WR_VREF is enabled and its COUNT is 0 or above 32, or its last point is
  above 50 (the last VrefDQ value of a range).

An accepted START clears the fail masks of the ranks in RANKS.TRAIN and
CYCLES, sets BUSY, STATE RUNNING and TRAINING = RANKS.TRAIN, and requests
the DFI with type 3. A START while a tracking window is taken (section 9.4),
its request is pending or it holds the DFI waits for that window's hand-back,
or for its refusal. CYCLES counts every cycle in which BUSY is set. The run
ends when the hand-back completes (cycle *k* + 1 of section 3.3), or when the
request is refused or aborted before a grant, and then BUSY and TRAINING
clear and STATE takes its end value, as listed in the table below.

===========  =========================================  =========================
STATE        Condition                                  Interrupt
===========  =========================================  =========================
DONE         every step of every rank ran, no fail bit  DONE
FAILED       every step of every rank ran, a fail bit   FAILED
             set in any mask of the run
ABORTED      ABORT before the run's final restore       ABORTED
NO_GRANT     the request was refused                    NO_GRANT
===========  =========================================  =========================

At the end of a DONE or FAILED run each rank of the run becomes trackable if
none of its masks has a fail bit, and stops being trackable otherwise. After
ABORTED no rank of the run is trackable. After NO_GRANT TRACKABLE is
unchanged, because no code was touched.

8.2 Steps and order
-------------------

The ranks of RANKS.TRAIN are trained in ascending order, each with the steps
enabled in STEPS in the order of the table below, and the run then restores
the DRAM and hands back. On a grant the refresh debt is paid first (section
7.1).

====  ========  ===========  ========================================================
Bit   Step      Mode         Result
====  ========  ===========  ========================================================
0     WL        write        CODE_WL per byte, the DQS phase against CK
                leveling
1     GATE      MPR,         CODE_GATE per byte, the middle of the read preamble
                preamble
                training
2     RD_EYE    MPR          CODE_RD_DQS per byte, CODE_RD_DESKEW per bit, read
                             edges
3     RD_VREF   MPR          CODE_RD_VREF per byte, then the read eye again
4     WL_CYCLE  normal       CODE_WL per byte plus the right whole CK
5     WR_EYE    normal       CODE_WR_DQ per byte, CODE_WR_DESKEW per bit, write
                             edges
6     WR_VREF   VrefDQ       MR6 value of the rank, then the write eye again
                training
====  ========  ===========  ========================================================

8.3 Sweep points
----------------

A sweep moves one code kind over points. At point *k* every byte not skipped
gets ``base_b + (k << step_log)``, one code transfer per byte (nine for a
byte kind). The point's first data enable, or its first pulse, reaches the PHY
no earlier than CODE_APPLY_CYCLES after the last transfer. Then N bursts (or
N write-leveling pulses per byte) are issued, and the point ends when all N
results have been voted. A result fails for a bit when any of its eight beats
differs from the expected data, and a point passes for a bit when at most
VOTE_LIMIT of its N results fail. A bit or byte already failed in this run
(section 8.4) is skipped: it gets no code transfer and its results are not
voted.

8.4 Step rules
--------------

The steps run as follows.

WL
   MR1 of every other present rank with A12 = 1 (outputs off), then MR1 of
   the rank with A7 = 1, then tWLMRD. A coarse sweep of CODE_WL from 0 to 255
   in steps of COARSE_STEP_LOG finds per byte the first point whose voted
   sample is 1 after a point voted 0 (a point votes 1 when at most VOTE_LIMIT
   of the N samples are 0). A fine sweep in 1-tap steps from
   ``edge - 2^COARSE_STEP_LOG - 2`` to ``edge + 2``, clipped to the field,
   finds the same transition, and the leveled code is its first 1. The mode
   is left with MR1 of every present rank at its mission value. A byte with
   no transition fails.

GATE
   MR3 with A2 = 1, A1:A0 = 0 and A12:A11 = 10 (MPR mode, page 0,
   staggered format), four MPR writes of MPR0 to MPR3 from MPR_PAGE, then MR4
   with A10 = 1 (read preamble training). MPR reads give the gate sample,
   which is 1 before the preamble, 0 during the one-CK preamble, then
   toggling. A coarse sweep of CODE_GATE over its whole field finds per byte
   the first point voted 0 after a point voted 1 (voted 0 when at most
   VOTE_LIMIT samples are 1), a fine sweep as for WL refines it, and the gate
   code is the fine edge plus 64 taps, modulo 2\ :sup:`11`. MR4 is then
   written back. A byte with no edge fails.

RD_EYE
   In MPR mode, with every read deskew of the rank set to 0, CODE_RD_DQS is
   swept from 0 to 127 with EYE_STEP_LOG. The data is compared with
   ``mpr_pattern(MPR_PAGE)``. Per bit the widest run of passing points gives
   the left and right edges and the center ``(left + right) >> 1``. The byte
   code is the largest center of its bits that have a passing run, including
   a bit that fails the step for a clipped deskew or a width below READ_MIN,
   and each bit's deskew is
   the byte code minus its center. A deskew above 63 is clipped to 63 and the
   bit fails. The edges are recorded. A bit with no passing point fails. A
   byte with no passing bit fails and keeps its code. The
   minimum width READ_MIN applies here only when RD_VREF is not enabled.

RD_VREF
   For each point of the read Vref scan, CODE_RD_VREF of every byte is set to
   the point and the read eye is swept with SCAN_STEP_LOG, with the deskews
   as trained. A byte's width at a point is the narrowest width of its bits.
   Per byte the widest run of consecutive points whose width is at least
   READ_MIN is found, and the byte's Vref is the middle point of that run
   (the lower middle for an even length). CODE_RD_VREF is set to it and a
   final RD_EYE is run with EYE_STEP_LOG and with READ_MIN applied, so a bit
   narrower than READ_MIN fails. A byte with no point meeting READ_MIN fails
   and keeps its earlier Vref. MPR mode is left with MR3 at its mission value
   after this step, or after RD_EYE or GATE when the later MPR steps are not
   enabled.

WL_CYCLE
   In normal mode, for each *m* = 0 to 3 with ``leveled + 128*m <= 511``,
   CODE_WL = ``leveled + 128*m`` for every byte whose candidate fits,
   CODE_WR_DQ = 32 and every write deskew 0. The training row is opened, N
   bursts are written and read back from the same columns, and the row is
   closed. Per byte the candidate at which the most unskipped bits pass is
   kept, the lowest candidate on ties. A byte fails only when no bit passes
   at any candidate, so a bit that fails every candidate is left to WR_EYE,
   which fails that bit alone.

WR_EYE
   In normal mode, with every write deskew of the rank set to 0, CODE_WR_DQ
   is swept from 0 to 127 with EYE_STEP_LOG. Each
   point writes N bursts and reads them back. The edges, centers and failing
   bits and bytes are found as for RD_EYE, the byte code is the smallest
   center of its bits that have a passing run
   and each bit's deskew is its center minus the byte code. The byte code,
   the deskews and the edges are written and recorded, and half the deskewed
   byte eye is kept for tracking. WRITE_MIN applies here only when WR_VREF is
   not enabled.

WR_VREF
   MR6 with A7 = 1 and the first value enters VrefDQ training. For each point
   of the write Vref scan, MR6 with A7 = 1 and the point's value, tVREFDQE,
   then a write-eye sweep with SCAN_STEP_LOG. The rank's width at a point is
   the narrowest width of its unskipped bytes, and the chosen value is the
   middle of the widest run of points whose width is at least WRITE_MIN. The
   mode is left with MR6 A7 = 1 and the chosen value, then A7 = 0 and the
   chosen value, then tVREFDQE, and a final WR_EYE runs with WRITE_MIN
   applied. The chosen value replaces MR6's value for this rank at the
   restore. When no point meets WRITE_MIN every unskipped byte fails and the
   mode is left with the MR6 register's value. Refresh before the mode and
   splits of the scan follow section 7.3.

A lane that fails a step keeps, in the master copy and in the PHY, the codes
it had before that step, and is skipped in every later sweep of the run. A
code not written since the block reset returns to 0.
Every remaining step and rank still runs. A step's codes before it are taken
once every earlier code of the rank has reached the PHY, including an
override accepted before START, and the step's first sweep code waits for
that.

8.5 Fail masks
--------------

Each rank and step has a mask of 72 bits and 9 bytes, read through FAIL_SEL
and FAIL_DATA. A step sets the bits or bytes that fail it, as listed in the
table below, and masks are cleared only by a START that trains the rank.

==========  ===================================================================
Step        Mask bits set
==========  ===================================================================
WL          bytes with no transition
GATE        bytes with no edge
RD_EYE      bits with no passing point or a clipped deskew, bits narrower
            than READ_MIN when RD_VREF is not enabled, and bytes with no
            passing bit
RD_VREF     bytes with no point meeting READ_MIN, and bits of the final read
            eye with no passing point, a clipped deskew or a width below
            READ_MIN, and bytes of the final read eye with no passing bit
WL_CYCLE    bytes with no bit passing at any candidate
WR_EYE      as RD_EYE for the write eye, with WRITE_MIN and WR_VREF
WR_VREF     every unskipped byte when no point meets WRITE_MIN, and bits and
            bytes of the final write eye as for RD_VREF
==========  ===================================================================

8.6 Abort
---------

CTRL.ABORT while BUSY has the effects in the table below, by the point the
run has reached. ABORT while not busy has no effect. In every case the run
ends with STATE ABORTED and IRQ ABORTED, no rank of the run is trackable, and
the codes of an interrupted sweep are left as last transferred (the master
copy shows them).

===================================  ==========================================
Run reached                          Effect
===================================  ==========================================
request raised, no grant yet,        the request is withdrawn in the cycle of
including an ack first sampled high  the abort; that ack and any later one
in the cycle of the abort            cause no grant (section 3.3)
grant cycle before the abort, debt   the debt is paid (section 7.1), then
not yet paid                         PREA and hand-back
inside a step                        no new op after the op in progress; reads
                                     in flight return and are discarded; the
                                     mode in use is left (WL: MR1 of every
                                     rank; GATE: MR4 then MR3; RD_EYE and
                                     RD_VREF: MR3; WR_VREF: MR6 with A7 = 1
                                     then A7 = 0, both with MR6's value), any
                                     open row is precharged, debts are paid
                                     (section 7.4), then hand-back
final restore begun                  no effect, the run ends DONE or FAILED
refusal in the same cycle            ABORTED, the refusal is not reported
===================================  ==========================================

8.7 Eye arithmetic
------------------

The eye results are defined as follows, with *s* the step log of the sweep.

- A bit's width is the number of points of its widest passing run shifted
  left by *s*, in taps (``right - left + 2^s``), at most 255. A bit with no
  passing point has width 0. Of two equally wide runs the lower one is kept.
- A byte's width is the narrowest width of its unskipped bits.
- Half the deskewed byte eye is ``(R - L + 2^s) >> 1``, where *R* is the
  smallest deskewed right edge and *L* the largest deskewed left edge of its
  passing bits (a deskewed edge is the edge plus the deskew for the read eye,
  minus it for the write eye), or 0 when the eyes do not overlap.
- In a Vref scan, of two equally wide runs of points the lower one is kept,
  and the chosen point is the one at ``last - (length >> 1)`` in the run.
  A skipped byte never meets the minimum width, and the rank width of the
  write scan is the narrowest width of the bytes that have an unskipped bit.

8.8 Restore and results
-----------------------

After the last step of the last rank, every mode register the run changed is
written back (MR6 of a rank that completed WR_VREF with its chosen value),
PREA is issued, debts are paid and the DFI is handed back. The results that
software reads are the codes (CODE_DATA), the read and write edges of every
bit (EDGE_DATA), the fail masks (FAIL_DATA), STATUS.TRACKABLE and CYCLES.

9 Tracking
==========

9.1 Tracked lanes
-----------------

A rank is *tracked* while CTRL.TRACK_EN is set and the rank is present, in
STATUS.TRACKABLE, not in STATUS.TRAINING and not in CODE_LOCK. A rank becomes
trackable at the end of a clean training (section 8.1) or by a write of
RANKS.LOAD, which tells the block that software has loaded its codes. At
either point the current values of the rank's read DQS, gate and write DQ
codes (from the master copy) become their *trained values*. Outside the
rank's training, an override of one of those codes makes its value the
trained value, and so does a sweep code of a run that the PHY accepts after
TRAINING has cleared. A rank that is not tracked has no votes, steps or
windows, and its vote counters are held at zero. Its steps that wait to be
offered are withdrawn in the cycle in which it stops being tracked, but a
step already offered to the code channel is still transferred, and a
step's copy of the master copy waits for it (section 8.4).

9.2 Read votes and epochs
-------------------------

Every byte of every rank has a read epoch of two bits. It advances in cycle
*a* + 3 for every code of kind CODE_RD_DQS or CODE_GATE of that rank and byte
that the PHY accepts in cycle *a*, whatever its source. Every tag queue entry
records the epochs of its rank (section 3.5), so a burst whose first read
enable enters the register stage in cycle *a* + 3 or later, and reaches the
PHY in *a* + 4 or later, carries the new epoch, and one that enters in
*a* + 2 or earlier carries the old.

A returned burst votes when it is a controller burst or a tracking-window
read, its rank is tracked, and for each byte the epoch in its tag equals the
byte's current epoch. For each such byte:

- ``phy_phase_early`` adds one to the read counter and ``phy_phase_late``
  subtracts one,
- ``phy_gate_early`` adds one to the gate counter and ``phy_gate_late``
  subtracts one.

A counter that reaches +THRESHOLD or −THRESHOLD (READ_THRESHOLD for read DQS,
GATE_THRESHOLD for gate; 0 disables the code's steps) sends a step of +1 or
−1 tap of that code and clears. A positive read counter means the eye moved
later and the read DQS code grows, and gate early means the gate code grows.

A byte does not count votes of either code from the cycle in which one of its
counters reaches the threshold until its step is accepted or dropped (section
4.2), or while a read DQS or gate code of it from any source was accepted in
cycle *a* and the cycle is *a* + 3 or earlier, because a burst sampled in that
interval can return with the old epoch before the epoch advances. A code
transfer of the lane from another source clears its counter.

The epoch has four values. A step needs votes of the current epoch, which
return only after every older burst, and overrides of read DQS and gate codes
are at least 36 cycles apart while every burst reaches the tracker within 32
cycles of the cycle its epoch was recorded (section 3.5). At most two
advances of one byte therefore happen while one of its bursts is in flight,
and an older epoch never reads as current.

9.3 Drift limits and flags
--------------------------

A step or a window move that would leave the code's field, or take it further
from the trained value than READ_LIMIT, GATE_LIMIT or WRITE_LIMIT taps, is
not sent. The lane's bit in DRIFT_FLAG of its rank is set, IRQ DRIFT is
raised, and the lane (rank, byte and code) is held, with no votes, steps or
moves, until CTRL.FLAG_CLEAR. FLAG_CLEAR also clears COLLAPSE and the held
lanes' counters.

9.4 Write tracking windows
--------------------------

A window counter counts the cycles in which TRACK_WIN.INTERVAL is non-zero
and some rank is tracked. When it reaches INTERVAL a window is due. A due
window is taken in the first cycle in which STATUS.BUSY is clear and the
previous hand-back is complete. It requests the DFI (type 0) in the third
cycle after, and the counter restarts from 0 in the second. A window taken
in the access cycle of an accepted START, or in one of the two cycles
before, therefore requests the DFI with BUSY set in one of the three cycles
after that access cycle, and the run requests the DFI after the window's
hand-back or refusal. A window due during a run waits for the run's end and
is not counted as skipped. Windows go round robin over the tracked ranks in
ascending order, starting after the rank of the last window that ran.

From the grant a window runs the following sequence.

1. The rank's training row is opened. After the write switch (section 3.4)
   and once no code waits in the code output register, the tracker latches
   the *center* of every byte, its current CODE_WR_DQ, so that every code
   transferred before then is counted. No probe code is presented before
   that. For each tracked byte that is not held,
   ``offset = max(half - GUARD, 1)``, where *half* is half the byte's write
   eye from the rank's last training, or WRITE_MIN/2 when the rank was loaded
   and not trained since reset. The probes are ``center - offset`` and
   ``center + offset``, clipped to the field.
2. CODE_WR_DQ = left probe for those bytes, the apply wait, one WR burst to
   column 0 and one RD of it (read kind READ_PROBE).
3. The right probe's codes are transferred once the left write's last
   ``wrdata_en`` phase has reached the PHY, whether or not the left read has
   returned, since a read does not use CODE_WR_DQ. CODE_WR_DQ = right probe,
   the apply wait, one WR to column 8 and one RD of it.
4. When both reads have been voted, per byte from the latched center: left
   fails only, center + 1; right fails only, center − 1; both pass, center;
   both fail, center kept, the byte's COLLAPSE bit set, IRQ COLLAPSE, and the
   byte held until FLAG_CLEAR. A move is subject to section 9.3.
   A probe fails a byte when any bit of the byte reads back wrong.
5. CODE_WR_DQ of every probed byte is written with its decided value, the
   row is closed, and the DFI is handed back (section 3.3).

The probe codes and the decided values of step 5 change the PHY and the
master copy but not the tracker's current or trained values. Every other
CODE_WR_DQ transfer of a rank outside its training sets both, including a
code of a run that hands back with codes still waiting (section 3.3). The
decision of step 4 sets the current value, which step 5 transfers, and a
byte whose decision is its center gets its center back.

A window takes at most 96 cycles from its grant cycle to the cycle in which
``phymstr_req`` falls, with the default timings, a PHY that takes every code
in the cycle it is presented, and a PHY read latency of at most 30 cycles
from a burst's first read enable at the PHY to its return (the bound of
section 3.5).

The window's reads also vote (section 9.2), but two reads a window follow
only slow drift. Without mission reads a byte's read code steps at most once
every READ_THRESHOLD/2 windows of its rank, which is one tap per about
197,000 cycles with the defaults and two tracked ranks. Read tracking at the
target's drift rate relies on mission reads (section 11). A refused window is
skipped: windows skipped and skips in a row count it, IRQ WIN_SKIP is raised
when skips in a row becomes equal to a non-zero SKIP_LIMIT, and the same rank
gets the next window. A window that runs clears skips in a row. TRACK_EN or
CODE_LOCK changes during a window take effect after it. Every override is
held from the window's request to its hand-back or refusal (section 5.9), and
an override transferred before the centers are latched is counted in them.

10 Interrupts
=============

Each bit of IRQ_STATUS is set by its event and cleared by writing one to it.
An event in the cycle of the clearing write wins. The bits are listed in the
table below.

====  ==========  ============================================================
Bit   Name        Event
====  ==========  ============================================================
0     DONE        a run ends with STATE DONE
1     FAILED      a run ends with STATE FAILED
2     ABORTED     a run ends with STATE ABORTED
3     NO_GRANT    a run ends with STATE NO_GRANT
4     PROTOCOL    a protocol error, section 3.6
5     DRIFT       a drift flag is newly set, section 9.3
6     COLLAPSE    a collapse bit is newly set, section 9.4
7     WIN_SKIP    skips in a row becomes equal to SKIP_LIMIT
====  ==========  ============================================================

11 Targets
==========

The figures the block must meet are listed in the table below, each with the
test that measures it in ``make test`` or ``make trn-full``. They are
targets, not results.

==================  ===============================================  ====================================================
Figure              Target                                           Measured by
==================  ===============================================  ====================================================
pass-through        every DFI signal one cycle each way, no lost or  trn_passthrough_random
                    added cycle, full rate
training time       one rank, every step, defaults, N = 8,           trn_train_time
                    refreshes included: CYCLES ≤ 250,000
training accuracy   100 skew sets: every bit within ±1 tap of the    trn_train_accuracy_full_001 to _100 (make trn-full)
                    model's center, WL within ±1 tap, gate within
                    ±16 taps of the preamble middle, Vref within ±2
                    steps, no mission read error afterwards
read tracking       ramps of 1 tap per 1,000 cycles, excursions ±24  trn_track_read_full (make trn-full)
                    (read DQS) and ±96 (gate), at least one mission
                    read burst per 16 cycles to each tracked rank:
                    within ±2 taps over 400,000 cycles
write tracking      1 tap per 50,000 cycles, ±24 taps, two ranks,    trn_track_write_full (make trn-full)
                    INTERVAL 12,288: within ±2 taps over 600,000
                    cycles, windows ≤ 1% of cycles and ≤ 96 cycles
                    with a PHY read latency up to 30 cycles
==================  ===============================================  ====================================================

12 Reset
========

``rst_n`` is sampled on the rising edge of ``clk``. While it is low and in
the cycle it rises, the outputs are as follows.

- Every PHY-side command phase is deselect with ``cke`` high, ``odt`` low and
  ``reset_n`` high. ``wrdata_en`` and ``rddata_en`` are low, and
  ``init_start``, ``ctrlupd_req`` and ``phyupd_ack`` are low.
- On the controller side ``init_complete``, ``rddata_valid``,
  ``ctrlupd_ack``, ``phyupd_req`` and ``phymstr_req`` are low.
- ``phy_code_valid``, ``phy_wl_strobe``, ``apb_pready`` and ``irq`` are low,
  so no port takes a transfer.

Every register returns to its reset value, a run in progress is lost (STATE
IDLE, nothing restored), ownership returns to the controller, the tag queue
empties, vote counters and epochs are zero, no rank is trackable, and every
code, edge and mask of the master copy reads 0 (CODE_DATA, EDGE_DATA and
FAIL_DATA reads wait for up to 64 cycles after the reset while it is
cleared). In the first cycle after ``rst_n`` rises the controller's inputs
are passed to the PHY again.

The block keeps no memory of what the DRAM and the PHY hold, so a reset while
the block owns the DFI leaves the DRAM in whatever mode the run had reached,
with refreshes possibly owed, and the controller does not get its grant back
through the handshake. The controller, the PHY and the DRAM must therefore be
reset or re-initialized together with the block, and software must train the
ranks or load their codes again.

13 Cases that meet
==================

The outcome of every case in which two requests meet on one resource is
listed in the table below, with the section that defines it.

=============================================  ======================================  =======
Case                                           Outcome                                 Section
=============================================  ======================================  =======
controller command while the block owns the    dropped, PROTO_ERR, IRQ PROTOCOL        3.6
command path
controller ``wrdata_en`` after the write       dropped, PROTO_ERR, IRQ PROTOCOL        3.6
switch
controller ``wrdata_en`` between the grant     passed to the PHY                       3.4
and the write switch
both owners' ``rddata_en`` in one phase        ORed, protocol error, data and          3.6
                                               routing not defined; the block's first
                                               RD waits so that it never causes this
ack in the last counted cycle of GRANT.LIMIT   grant                                   3.3
ack after refusal or withdrawal (late ack)     ignored, next request waits for ack     3.3
                                               low; the controller keeps the
                                               refreshes it had postponed
refused grant, training                        STATE NO_GRANT, TRACKABLE unchanged     8.1
refused grant, window                          skipped, counted, same rank next        9.4
ack falls while the block still requests       protocol error, block keeps the DFI     3.6
code write while reads of that lane are in     applies at a + 4; older bursts do not   4.1,
flight                                         vote                                    9.2
tracking step and override of one code         step first, override sets the final     4.3
                                               and trained value
sweep code or override transferred while a     the step is dropped, never sent         4.2
tracking step of the same code waits
read-code override while reads are in flight   votes of the byte held until a + 3,     9.2
                                               overrides 36 cycles apart
controller write still owed at a grant         no code transferred before the write    3.4
                                               switch
override of a rank being trained               refused, PSLVERR                        5.9
override while a window's request is           held until the window's hand-back or    5.9
pending or the window holds the DFI            refusal
START while BUSY                               refused, PSLVERR                        8.1
START while a window request is pending or     accepted, the run's request after the   8.1
a window holds the DFI                         window's hand-back or refusal
START and a due window in one cycle            the window's request, with BUSY set;    9.4
                                               the run's after the window's hand-back
                                               or refusal
START and ABORT in one write                   no start; aborts a run in progress      5.3
ABORT before the grant, or in the cycle of     request withdrawn, no grant, ABORTED    3.3,
the first ack                                                                          8.6
ABORT after the grant cycle, during the debt   debt paid, PREA, hand-back, ABORTED     8.6
payment
ABORT during a step                            mode left, hand-back, ABORTED           8.6
ABORT after the final restore began            no effect                               8.6
ABORT and refusal in one cycle                 ABORTED                                 8.6
window due during a run                        waits for the run's end, not skipped    9.4
window due while another window runs           next request after that hand-back       9.4
new request while a hand-back is incomplete    waits until STATUS.OWNED is clear       3.3
W1C of an interrupt bit in its event's cycle   the bit stays set                       10
write of an L register while BUSY or OWNED     refused, PSLVERR                        5.1
reset while the block owns the DFI             run lost, controller regains the paths  12
                                               at once, DRAM state not restored
=============================================  ======================================  =======
