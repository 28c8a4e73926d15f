.. ===========================================================================
.. interface.rst : ports, registers and visible behaviour
.. ===========================================================================

=====================================
Owerri-MBIST interface specification
=====================================

1 Overview
==========

Owerri-MBIST is an in-system memory BIST engine placed between two AXI4
initiators and one DDR4 controller. It runs on one clock (``clk``, 320 MHz)
with one synchronous, active-low block reset (``rst_n``). The traffic manager
and the control CPU reach the controller through the block's two AXI4 slave
ports. The BIST engine runs March programs on the controller's single x72
channel through the same AXI4 master. Software programs the block over a
32-bit APB slave and receives one level interrupt.

Everything described here is seen at the ports and registers of ``ow_top``.
The internal structure is described in the architecture document.

2 Ports
=======

2.1 Clock, reset, APB and interrupt
-----------------------------------

The ports in the table below are in the ``clk`` domain. Every input is
sampled on the rising edge of ``clk``.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
``clk``            in     1      Controller user-port clock, 320 MHz
``rst_n``          in     1      Synchronous block reset, active low
``apb_psel``       in     1      APB select
``apb_penable``    in     1      APB enable
``apb_pwrite``     in     1      APB write
``apb_paddr``      in     16     APB byte address
``apb_pwdata``     in     32     APB write data
``apb_pstrb``      in     4      Ignored, every write is a whole word
``apb_pprot``      in     3      Ignored
``apb_prdata``     out    32     APB read data
``apb_pready``     out    1      APB ready, low for wait states
``apb_pslverr``    out    1      APB error
``irq``            out    1      Level interrupt, ``IRQ_STATUS & IRQ_ENABLE``
=================  =====  =====  ==============================================

2.2 Mission slave ports
-----------------------

The two mission ports are full AXI4 slaves with 512-bit data and 4-bit IDs.
Signal names are ``tm_axi_<signal>`` for the traffic manager and
``cpu_axi_<signal>`` for the control CPU. Each port has the AW signals
``awvalid awready awid awaddr awlen awsize awburst awlock awcache awprot
awqos``, the W signals ``wvalid wready wdata wstrb wlast``, the B signals
``bvalid bready bid bresp``, the AR signals named like AW, and the R signals
``rvalid rready rid rdata rresp rlast``. Addresses are 40 bits.

2.3 Controller master port
--------------------------

The controller port ``ddr_axi_<signal>`` is an AXI4 master with the same
signals as a mission port, 9-bit IDs, and the user signals in the table below.

==================  =====  =====  ==========================================
Port                Dir    Width  Description
==================  =====  =====  ==========================================
``ddr_axi_awuser``  out    1      Raw flag, set on BIST writes
``ddr_axi_wuser``   out    64     Check-byte lanes of a BIST write
``ddr_axi_aruser``  out    1      Raw flag, set on BIST reads
``ddr_axi_ruser``   in     64     Check-byte lanes of a read in raw mode
==================  =====  =====  ==========================================

A downstream ID is a 2-bit source followed by a 7-bit local ID. Source 0 is
the BIST, 1 the traffic manager and 2 the CPU. A mission ID is placed in the
low 4 bits of the local ID with the upper 3 bits zero. Source 3 is unused.

BIST requests are single 64-byte beats (``len`` 0, ``size`` 6, ``burst``
INCR, ``lock``, ``cache``, ``prot`` and ``qos`` zero, ``wstrb`` all ones,
``wlast`` one, raw flag one). Mission requests are cut into fragments as
section 10.5 states, and each fragment keeps every other field of its burst
except the ID prefix, with the raw flag and ``wuser`` zero.

2.4 Burst word layout
---------------------

One AXI beat on the controller port is one BL8 burst of 576 bits: eight DDR
beats of 72 DQ lanes. DQ lanes 0 to 63 are data lanes and lanes 64 to 71 are
check-byte lanes. Bit ``D[b][d]`` of DDR beat ``b`` (0 to 7) and lane ``d``
(0 to 71) travels as shown in the table below.

==================  ========================================
Lane                Bit on the bus
==================  ========================================
``d`` < 64          ``wdata[64*b + d]``, ``rdata[64*b + d]``
``d`` >= 64         ``wuser[8*b + d - 64]``, ``ruser[8*b + d - 64]``
==================  ========================================

Within a row, burst column ``c`` and DDR beat ``b`` are DRAM column
``8*c + b``.

3 Reset
=======

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, every
valid and ready output of the block is low, so no port accepts a transfer, and
``irq`` is low. In the first cycle after ``rst_n`` rises every port may
transfer. Every register returns to its reset value, the failure log is empty
and every counter is zero. RAM contents other than the log's record count are
not reset.

The block keeps no memory of transactions accepted before the reset. The
controller, both mission initiators and the block must be reset together, each
held in reset until all are, because a response to a transaction from before
the reset would otherwise be delivered as the response to a new one with the
same ID, and W beats still owed to the controller would be taken as the data
of a new write.

The BIST soft reset (``CTRL.SOFT_RESET``) is the only partial reset and is
described in section 7.4.

4 Registers
===========

4.1 Access rules
----------------

Registers are 32 bits wide at word-aligned byte offsets. Every access
completes without wait states, except reads in the failure map's address set
(section 4.3), which hold ``apb_pready`` low until the data is available, at
most 8 cycles. ``apb_pslverr`` is asserted, and a write has no effect, in the
cases below.

- The address is not in the register map.
- The register is read-only and the access is a write.
- The write is to a register marked *locked* while ``STATUS.BUSY`` is set.
- The write sets ``CTRL.START`` while ``STATUS.BUSY`` or
  ``STATUS.SRST_BUSY`` is set, or while STATE is fatal.
- The write sets ``CTRL.START`` while MODE is online or diagnostic and SHARE
  is 0, because such a run could wait for a token forever.
- The write is to MAP while a window is valid in the active or the pending
  set, or while a window is held closed (section 7.5), because the firewall
  decodes mission addresses with the map.
- The write is to MODE while ``STATUS.SRST_BUSY`` is set or while any BIST
  request is outstanding (section 7.5).
- The write is to WINDOW_COMMIT while the shadow set has a valid window and
  the map check of section 5.2 fails. IRQ MAP_ERROR is raised as well.
- The write sets ``MODE`` to 3 or a port weight to 0 or above 4.
- The write sets ``CTRL.CLASSIFY`` while ``STATUS.BUSY`` or
  ``STATUS.CLASSIFY_BUSY`` is set.

Reserved bits read as zero and are ignored on write. A read of the
write-only CTRL or WINDOW_COMMIT returns 0 without ``apb_pslverr``.

4.2 Register map
----------------

The registers are listed in the table below. *Locked* registers cannot be
written while the BIST is busy.

======  ======================  ======  ==========  ==================================================
Offset  Name                    Access  Reset       Fields
======  ======================  ======  ==========  ==================================================
0x000   ID                      RO      0x4F574D42  Block identifier
0x004   CTRL                    WO      0           [0] START, [1] ABORT, [2] SOFT_RESET, [3] CLASSIFY
0x008   MODE                    RW, L   1           [1:0] 0 offline, 1 online, 2 diagnostic
0x00C   STATUS                  RO      0           see 4.4
0x010   IRQ_STATUS              W1C     0           see 4.5
0x014   IRQ_ENABLE              RW      0           same bits as IRQ_STATUS
0x018   DIAG                    RW, L   0           [5:0] instruction looped in diagnostic mode
0x020   SEED_LO                 RW, L   0           seed [31:0]
0x024   SEED_HI                 RW, L   0           seed [63:32]
0x028   BG_WORD0                RW, L   0           background DQ word [31:0]
0x02C   BG_WORD1                RW, L   0           background DQ word [63:32]
0x030   BG_WORD2                RW, L   0           [7:0] background DQ word [71:64]
0x034   GEOM_ROW                RW, L   0x1FFFF     [16:0] last row
0x038   GEOM_BANK               RW, L   0x3337F     [6:0] last column, [9:8] last bank, [13:12] last
                                                    bank group, [17:16] last rank
0x040   RANGE\ *r*\ _ROW_FIRST  RW, L   0           [16:0], *r* = 0..3 at 0x040 + 16 *r*
0x044   RANGE\ *r*\ _ROW_LAST   RW, L   0           [16:0]
0x048   RANGE\ *r*\ _COL        RW, L   0           [6:0] first, [22:16] last
0x04C   RANGE\ *r*\ _BANK       RW, L   0           [1:0] first rank, [5:4] first bank group, [9:8]
                                                    first bank, [17:16] last rank, [21:20] last bank
                                                    group, [25:24] last bank
0x080   MAP\ *n*                RW, L   see 5.2     *n* = 0..7 at 0x080 + 4 *n*, byte *k* [5:0]
                                                    selects the AXI bit of physical bit 4 *n* + *k*
0x0A0   PORT_WEIGHT             RW      0x101       [2:0] traffic manager, [10:8] CPU, each 1 to 4
0x0A4   SHARE                   RW, L   0           [7:0] BIST share in 1/256
0x0A8   STORM                   RW, L   0           [7:0] lane, [15:8] row, [23:16] column threshold,
                                                    0 disables
0x0AC   BITMAP_BASE             RW, L   0           [16:0] first row, [25:24] rank
0x0C0   LOG_COUNT               RO      0           [8:0] records in the log
0x0C4   LOG_DROPPED             RO      0           records dropped while full
0x0C8   SUPPRESSED              RO      0           failing reads not logged
0x0CC   READ_ERR_COUNT          RO      0           BIST reads with an error response
0x0D0   WRITE_ERR_COUNT         RO      0           BIST writes with an error response
0x0D4   WERR_ADDR_LO            RO      0           first failing write, address [31:0]
0x0D8   WERR_ADDR_HI            RO      0           [7:0] address [39:32]
0x0DC   WERR_INFO               RO      0           [6:0] BIST ID, [9:8] BRESP, [31] valid
0x0E0   STRAY_COUNT             RO      0           responses dropped as stray
0x0E4   VIOL_COUNT              RO      0           mission fragments refused in a window
0x0E8   VIOL_ADDR_LO            RO      0           refused address [31:0], section 7.5
0x0EC   VIOL_ADDR_HI            RO      0           [7:0] address [39:32]
0x0F0   BITMAP_OVF              RO      0           fails outside the bitmap window
0x0F4   READ_COUNT              RO      0           BIST reads returned
0x0F8   FAIL_COUNT              RO      0           BIST reads with a data fail
0x100   WINDOW\ *w*\ _CTRL      RW      0           *w* = 0..3 at 0x100 + 16 *w*, [0] valid, [5:4]
                                                    rank
0x104   WINDOW\ *w*\ _FIRST     RW      0           [16:0] first row
0x108   WINDOW\ *w*\ _LAST      RW      0           [16:0] last row
0x140   WINDOW_COMMIT           WO      0           any write commits the shadow windows
0x144   WINDOW_STATUS           RO      0           [3:0] active valid bits, [7:4] windows held
                                                    closed, [8] drain busy, [9] commit pending
0x200   DQ_COUNT\ *d*           RO      0           *d* = 0..71 at 0x200 + 4 *d*, [15:0]
0x400   COL_COUNT\ *c*          RO      0           *c* = 0..127 at 0x400 + 4 *c*, [15:0]
0x600   ROW_KEY\ *e*            RO      0           *e* = 0..15 at 0x600 + 8 *e*, [22:0] row key, [31]
                                                    valid
0x604   ROW_FAILS\ *e*          RO      0           [15:0] failing reads
0x800   PROG\ *i*\ _LO          RW, L   undefined   *i* = 0..63 at 0x800 + 8 *i*, instruction [31:0]
0x804   PROG\ *i*\ _HI          RW, L   undefined   instruction [63:32]
0x1000  LOG\ *n*\ _W\ *k*       RO      undefined   *n* = 0..255, *k* = 0..7 at 0x1000 + 32 *n* + 4
                                                    *k*, record bits [32k+31:32k]
0x4000  BITMAP\ *j*             RO      undefined   *j* = 0..2047, bitmap words
======  ======================  ======  ==========  ==================================================

Every counter register is 32 bits and saturates unless its width is given.

A CTRL write with more than one bit set is refused with PSLVERR, and has no
effect, when one of its bits would be refused alone. Otherwise SOFT_RESET
takes precedence, so a write with SOFT_RESET soft-resets and starts nothing.
START with ABORT while the BIST is not busy starts a run. START with CLASSIFY
starts the run and the classifier, and the run's start stops the classifier
in the next cycle (section 9.5).

4.3 Failure map address set
---------------------------

Reads of 0x0C0 to 0x0DC, 0x0F0 to 0x0F8, 0x200 to 0x31C, 0x400 to 0x5FC,
0x600 to 0x67C, 0x1000 to 0x2FFC and 0x4000 to 0x5FFC are served by the
failure map. A log word read while the log
RAM is being written waits for the write to finish.

4.4 STATUS
----------

The STATUS fields are listed in the table below.

========  =================  ====================================================
Bits      Field              Meaning
========  =================  ====================================================
[3:0]     STATE              0 idle, 1 waiting for mission drain, 2 running,
                             3 aborting, 4 done, 5 aborted, 6 program error,
                             7 fatal, 8 stopping
[4]       BUSY               STATE is 1, 2, 3 or 8
[5]       SRST_BUSY          soft reset waiting for BIST responses
[6]       LOG_FULL           256 records in the log
[7]       BITMAP_OVERFLOW    a fail fell outside the bitmap window
[11:8]    ERROR              see below
[21:16]   ERROR_INDEX        instruction index of a program error
[22]      DRAIN_BUSY         a window commit is draining
[23]      CLASSIFY_BUSY      the classifier is reading the log
========  =================  ====================================================

The error codes are listed in the table below.

====  =================  =======================================================
Code  Name               Cause
====  =================  =======================================================
0     NONE
1     OPCODE             unknown opcode, or execution past instruction 63
                         (ERROR_INDEX 63)
2     EMPTY_ELEMENT      element op count 0 or above 6
3     LOOP               loop count 0, last index not above the loop's own,
                         nesting deeper than four, or an inner loop ending
                         after its outer loop
4     RANGE              a range field with first above last, or last above
                         the geometry
5     WINDOW             online or diagnostic element range not inside one
                         active window
6     MAP                start refused by the map check
7     STRAY              response with an unused source or an ID that is not
                         outstanding
8     OUTSIDE            BIST request outside the closed windows
9     WINDOW_CHANGE      a commit changed or removed a window in use,
                         section 7.5
====  =================  =======================================================

4.5 Interrupts
--------------

The interrupt bits of IRQ_STATUS and IRQ_ENABLE are listed in the table below.
A bit is set by its event and cleared by writing one to it.

====  ================  =========================================================
Bit   Name              Event
====  ================  =========================================================
0     DONE              STATE enters done or aborted
1     PROG_ERROR        STATE enters program error
2     FATAL             STATE enters fatal
3     LOG_FULL          the 256th record is written
4     VIOLATION         a mission fragment is refused inside a window
5     MAP_ERROR         start or window commit refused by the map check
6     BITMAP_OVF        the first fail outside the bitmap window
7     WRITE_ERROR       the first BIST write error response of a run
====  ================  =========================================================

5 Addresses
===========

5.1 Physical address
--------------------

A physical address has the fields in the table below, packed into 30 bits in
this order from the least significant bit.

==========  =====  ==========
Field       Width  Bits
==========  =====  ==========
column      7      [6:0]
row         17     [23:7]
bank        2      [25:24]
bank group  2      [27:26]
rank        2      [29:28]
==========  =====  ==========

The column is a burst column (BL8). The row key of a physical address is the
23-bit value {rank, bank group, bank, row}.

5.2 Address map
---------------

Each physical bit *i* has a 6-bit select in MAP, the AXI address bit that
carries it. The encoder sets AXI bit ``sel[i]`` to physical bit *i* and every
unselected AXI bit to zero, and the decoder takes physical bit *i* from AXI
bit ``sel[i]``. The reset map is listed in the table below.

==========  ================
Field       AXI bits
==========  ================
column      [12:6]
bank group  [14:13]
bank        [16:15]
row         [33:17]
rank        [35:34]
==========  ================

The map check refuses START when a select is below 6 or above 39, when two
selects are equal, or when a rank or row select is below 12. A mission burst,
which never crosses 4 KB, therefore lies wholly in one rank and row.

6 Programs
==========

6.1 Instructions
----------------

The program store holds 64 instructions of 64 bits, run from index 0. Bits
[63:60] hold the opcode. The formats are listed in the table below.

===========  ======  ===========================================================
Opcode       Value   Fields
===========  ======  ===========================================================
END          0       none
ELEMENT      1       [1:0] range, [2] down, [4:3] fast axis (0 column, 1 row,
                     2 bank group), [7:5] background, [10:8] op count,
                     [11+2k] op *k* write, [12+2k] op *k* invert, *k* = 0..5
LOOP         2       [5:0] last instruction of the body, [31:16] count
HAMMER       3       [16:0] row A, [33:17] row B, [35:34] bank,
                     [37:36] bank group, [39:38] rank, [59:40] pair count
PAUSE        4       [31:0] cycles
===========  ======  ===========================================================

Backgrounds are 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe and
4 keyed. Other values are treated as solid. Fast axis 3 walks as fast axis 0.

6.2 Element walk
----------------

An element visits every physical address of its range once. A range gives a
first and last value for each field and the walk covers every combination.
The fields are nested as listed in the table below, fastest first.

==============  ============================================
Fast axis       Nesting, fastest first
==============  ============================================
0 column        column, bank group, bank, row, rank
1 row           row, column, bank group, bank, rank
2 bank group    bank group, bank, column, row, rank
==============  ============================================

In the up order each field counts from first to last and carries into the
next. The down order is the exact reverse of the up order.

Each visit is a step that performs the element's ops on that address in op
order. An op is a read or a write of the element's background, inverted when
its invert bit is set.

6.3 Loops
---------

A LOOP at index *i* runs instructions *i*\ +1 to ``last`` ``count`` times in
all and then continues after ``last``. Loops nest up to four deep, and an
inner loop must end at or before its outer loop's last instruction. The
iteration number recorded in the log is the iteration of the innermost loop
in progress, from 0, modulo 2048. Outside any loop it is 0.

6.4 Hammer and pause
--------------------

HAMMER reads column 0 of row A and row B of one bank alternately, starting
with row A, for ``pair count`` pairs. Each hammer read is issued only after the
previous hammer read has returned, so the controller never holds two hammer
reads to reorder into one activation. Hammer reads are not compared. A HAMMER
is checked like an element range: its rank, bank group, bank and both rows
must lie within the geometry (code 4), and in online and diagnostic mode both
rows must lie inside one active window of its rank (code 5).

PAUSE waits until every earlier op has its response and then for ``cycles``
more cycles with no BIST traffic.

6.5 Program errors
------------------

Each instruction is checked when it is reached. An instruction that fails a
check of section 4.4 emits no step, and ERROR and ERROR_INDEX are set at once
while STATE is stopping. The ops already issued complete, then STATE becomes
program error and IRQ PROG_ERROR is raised. An ABORT while stopping after a
program error ends in aborted with ERROR and ERROR_INDEX kept, and raises
DONE only.

6.6 Diagnostic mode
-------------------

In diagnostic mode START runs the ELEMENT at index DIAG again and again until
ABORT. The iteration number counts the repeats modulo 2048. The instruction at
DIAG must be an ELEMENT whose range lies inside one active window (codes 1
and 5), and it is checked again at every repeat. Each repeat is a pass of
section 10.1, so repeats of an element with a write are fenced and repeats of
a read-only element are not. ABORT, the soft reset and fatal errors act as in
the other modes.

7 Run control
=============

7.1 Modes
---------

MODE selects the behaviour listed in the table below. It can be changed only
while the BIST is not busy, no soft reset is in progress and no BIST request
is outstanding at the controller.

===========  ===========================================  ======================
Mode         BIST                                         Mission requests
===========  ===========================================  ======================
offline      owns the channel once every mission          SLVERR
             transaction forwarded before has completed
online       runs inside the active windows at its share  forwarded, DECERR
                                                          inside a window
diagnostic   loops one element inside an active window    as online
===========  ===========================================  ======================

7.2 Start, done and abort
-------------------------

START first checks the map. A START refused by the map check completes
without PSLVERR and leaves STATE, the log and the counters unchanged. STATUS
shows ERROR 6 with ERROR_INDEX 0 and IRQ MAP_ERROR is raised. ERROR shows 6
until the next CTRL write with START or SOFT_RESET that is not refused with
PSLVERR, or until a fatal error.

An accepted START clears the following state of the failure map:

- the failure log, with LOG_COUNT, LOG_DROPPED, SUPPRESSED and
  STATUS.LOG_FULL,
- READ_COUNT, FAIL_COUNT, READ_ERR_COUNT, every DQ_COUNT and COL_COUNT,
- the row table (ROW_KEY and ROW_FAILS),
- the storm state of the lanes, rows and columns,
- the write error capture (WRITE_ERR_COUNT, WERR_ADDR and WERR_INFO),
- the bitmap and the bank row counts (section 9.4), BITMAP_OVF and
  STATUS.BITMAP_OVERFLOW.

A STATUS read that follows the START write already shows BUSY, and STATE
shows waiting or running from the second cycle after the write. In offline mode STATE is 1 until no mission
transaction is outstanding and then 2. In online and diagnostic mode STATE
is 1 while a window drain is in progress (section 7.5) and then 2. At END,
STATE becomes stopping (8) until every op has its response and every compare
is logged, and then done.

ABORT stops new steps and drops the ops that the issue unit has not picked.
The issue unit picks no op from the third cycle after the access cycle of the
CTRL write. Ops picked before then count as issued and still reach the
arbiters, at most 17 of them (6 reads and 11 writes), so in online and
diagnostic mode ABORT can wait for their tokens. Every write whose AW was
issued also has its W beat issued, every outstanding response is awaited, and
reads that return meanwhile are compared and logged. STATE then becomes
aborted. ABORT while not busy has no effect.

STATE leaves stopping or aborting at most 16 cycles after the later of the
cycle in which it entered that state and the cycle in which the run's last
response is taken from the controller. This holds while the mission
initiators take their responses, because a mission response that waits for
its initiator holds the BIST responses behind it.

7.3 Fatal errors
----------------

A response with an unused source or an ID that is not outstanding at the
controller, or a BIST request outside the closed windows, is a fatal error. A
BIST ID is outstanding at the controller from the grant of its request until
its response, so a response to a request that is still waiting for its grant
is stray. The BIST stops at once
without waiting for responses, STATE becomes fatal and IRQ FATAL is raised.
Only a soft reset or a block reset leaves the fatal state. A stray response is
dropped and counted in STRAY_COUNT, once for every beat of a stray R burst,
and is never passed to any port.

7.4 Soft reset
--------------

A write of CTRL.SOFT_RESET returns the sequencer, issue, compare and the
failure map's control state to reset in the next cycle. STATE becomes idle.
The failure map is cleared as by an accepted START (section 7.2).
STRAY_COUNT, VIOL_COUNT and VIOL_ADDR keep their values. BIST responses that
arrive afterwards are consumed and dropped without being counted as stray. STATUS.SRST_BUSY is set
in the STATUS read that follows the write and stays set, and START is
refused, until no BIST ID is outstanding. Mission traffic is not affected. A
controller that never answers leaves SRST_BUSY set until the block reset.

7.5 Quarantine windows
----------------------

A window is a valid bit, a rank and a first and last row. It covers every
bank group, bank and column of those rows. Software writes the four shadow
windows (WINDOW\ *w*\ _CTRL, _FIRST and _LAST, which read back the shadow)
and commits them with a write to WINDOW_COMMIT. The commit takes the shadow set
as it stands at that write. All four windows of a committed set become active
on one clock edge.

A committed set becomes active in the second cycle after the commit write,
unless a drain is in progress or a window that the set changes is still held
closed. It then waits as the pending set (WINDOW_STATUS.PENDING) and becomes
active two cycles after the first cycle in which neither holds.
WINDOW_STATUS.PENDING is set from the cycle after the commit write until the
set is active. Shadow writes
after the commit never reach it. A further commit while a set is pending
replaces the pending set, and a commit written in the cycle in which a
pending set is taken for activation becomes the next pending set. A pending
set waits for a drain in progress, and while a window that it changes is held,
which lasts as long as BIST ops of that window remain (rule 2).

A window *w* changes when the set becomes active if it was valid in the old
active set and its valid bit, rank, first row or last row differs in the new
one. It is new if it is valid in the new set and was not valid, or changed.
The rules below follow from a set becoming active.

The drain, the held windows and the draining marks below take effect on the
same clock edge as the new set.

1. **Drain.** When the set has a new window, a drain starts. It lasts until
   every mission fragment (section 10.5) granted for forwarding before the
   set became active, including one still waiting for the controller's
   ready, has its response back from the controller, its last R beat or its
   B. WINDOW_STATUS.DRAIN and STATUS.DRAIN_BUSY are set meanwhile. The BIST
   issues nothing into a new window while it drains: the sequencer starts no
   element or hammer while a drain is in progress. A drain that starts during
   a run leaves STATE at running.
2. **Hold.** The old version of a changed window is held closed while BIST
   ops of that window remain, whatever STATE is. An op belongs to the
   windows that hold the whole range of its element or hammer when it
   starts, which are the windows in use of rule 3. A window's ops remain
   from that start until the window is no longer in use and every op of it
   has left the engine with its response returned. A window stays in use
   after the run has ended (done, aborted, stopped or fatal) until every op
   of the run has its response. After a soft reset every held window stays
   held until STATUS.SRST_BUSY clears. Each window is released on its own.
   A changed window that is not in use is held for exactly one cycle. A
   window whose ops are still owed responses is released within eight
   cycles of the cycle in which the last of those responses is taken from
   the controller, or in which the window stops being in use, whichever is
   later. A held window refuses
   mission requests and admits BIST requests like an active window.
   WINDOW_STATUS[7:4] shows the held windows.
3. **Window change.** A window is in use from the start of an element or
   hammer whose range lies in it until the next fenced pass boundary, ABORT
   or the end of the run. A fenced boundary ends the use of a window that
   the next element or hammer does not use when that pass starts, and not
   before every earlier op has its response. A PAUSE after a pass with a
   write, or whose next instruction other than LOOP is an ELEMENT with a
   write, ends it earlier, in the first cycle of the PAUSE in which every
   earlier op has its response (and, where only that ELEMENT fences the
   PAUSE, the ELEMENT has been reached, which is within the first 16 cycles
   that the PAUSE counts). If a window in use changes while STATE is running
   or waiting in online or diagnostic mode (not while it is stopping or
   aborting), the run stops as after a program error (section 6.5) with
   ERROR 9 WINDOW_CHANGE and ERROR_INDEX the running instruction. Its ops
   already issued complete inside the held old window.

The closed windows are the valid windows of the active set and the held
windows. In online and diagnostic mode the firewall checks every mission
fragment at its grant, with the map and the closed windows in force in the
cycle of the grant. It decodes the fragment's start address through MAP
and refuses the fragment when its rank equals a closed window's rank and its
row lies from that window's first to its last row. A refused fragment is
answered with DECERR (section 10.4) and is not forwarded. VIOL_COUNT
increments, IRQ VIOLATION is set, and VIOL_ADDR takes the fragment's address
when IRQ_STATUS.VIOLATION was clear before. When an AR and an AW fragment are
refused in one cycle, VIOL_COUNT increments by two and VIOL_ADDR takes the AR
address. The answer of a refused write fragment is sent only after its last
W beat has been taken from the initiator. A burst never crosses 4 KB and
the map check keeps rank and row selects at or above AXI bit 12, so every
beat of a fragment lies in the decoded row.

In online and diagnostic mode every BIST request is checked against the BIST
set, which is the active windows that are not draining plus the held
windows. A BIST request outside it is not forwarded and is a fatal error
with ERROR 8 OUTSIDE (section 7.3). No response is returned for it, because
only a soft reset or a block reset leaves the fatal state and both clear the
engine.

In offline mode every mission fragment is refused with SLVERR, is not counted
as a violation, and the BIST is not checked against the windows. The windows
still commit, drain and hold as above.

The block reset clears the shadow, pending and active sets and every hold.
The soft reset clears none of them.

8 Data and compare
==================

8.1 Data generator
------------------

Write data and expected read data are the same function of the seed *S*
(64 bits), the background word *Q* (72 bits), the physical address *p*, the
background *g* and the op's invert bit *v*. Neither the element nor the loop
iteration enters it. Bit ``D[b][d]`` is given in the table below, then
inverted when *v* is set. ``row0`` is bit 0 of the row and ``b0`` is bit 0 of
the DDR beat.

==============  ========================================
Background      ``D[b][d]``
==============  ========================================
solid           ``Q[d]``
checkerboard    ``Q[d] ^ row0 ^ b0``
row stripe      ``Q[d] ^ row0``
column stripe   ``Q[d] ^ b0``
keyed           ``K[72*b + d]``
==============  ========================================

The keyed word *K* is 576 bits, nine 64-bit lanes ``K[64*j +: 64]`` for *j*
= 0 to 8. Each lane is computed with 64-bit wrapping addition, left rotation
``rotl`` and exclusive or as follows.

1. ``x = S ^ p``, with *p* zero-extended to 64 bits.
2. ``y = {S[31:0], S[63:32]} ^ 0x9E3779B97F4A7C15 ^ {8{j[7:0]}}``.
3. For the rotations ``r`` = 13, 29, 41 and 7 in turn: ``x = x + y``, then
   ``y = rotl(y, r) ^ x``.
4. The lane is ``x ^ y``.

8.2 Compare
-----------

For each returned BIST read with an OKAY response, the fail bit
``F[b][d]`` is the exclusive or of the expected and the returned bit. The
read's masks are defined in the table below.

==============  =============================================================
Mask            Definition
==============  =============================================================
DQ mask         bit *d* set when ``F[b][d]`` is set for some *b*
beat mask       bit *b* set when ``F[b][d]`` is set for some *d*
lane qualifier  bit *d* set when ``F[b][d]`` is set for some *b* in which at
                most two lanes fail
==============  =============================================================

A read with a non-OKAY response is not compared and has zero masks. Hammer
reads are counted but not compared.

9 Failure map
=============

9.1 Log records
---------------

The log holds up to 256 records of 256 bits in read-return order, where the
order is that of the BIST read responses on ``ddr_axi_r``. The record fields
are listed in the table below.

==========  =============  =====================================================
Bits        Field          Meaning
==========  =============  =====================================================
[1:0]       TYPE           0 data fail, 1 read error response
[3:2]       RESP           RRESP of the read
[4]         ROW_STORM      this read took its row over the row threshold
[5]         COL_STORM      this read took its column over the column threshold
[11:6]      ELEMENT        instruction index of the element or hammer
[14:12]     OP             op index within the element, 0 for a hammer read
[25:15]     ITERATION      loop iteration, section 6.3
[28:26]     CLASS          0 unclassified, 1 cell, 2 row, 3 column, 4 DQ,
                           5 bank
[61:32]     ADDRESS        physical address, section 5.1
[71:64]     BEAT_MASK
[143:72]    DQ_MASK
[215:144]   STORM_LANES    lanes that this read took over the lane threshold
others      reserved, 0
==========  =============  =====================================================

9.2 Counting and logging
------------------------

Reads are processed one at a time in read-return order. Every returned read
increments READ_COUNT. A read with an error response increments
READ_ERR_COUNT and is logged as a type 1 record. A passing read has no other
effect. A failing read (a data fail) is processed in the steps below with the
lane, row and column thresholds *TL*, *TR* and *TC*, where 0 disables a
threshold.

1. FAIL_COUNT increments. DQ_COUNT\ *d* increments for each set bit *d* of
   the DQ mask, and COL_COUNT of the read's column increments. These counters
   saturate at 0xFFFF.
2. For each lane *d* whose lane qualifier bit is set and that is not yet
   masked, the lane's storm count increments. A lane whose storm count
   becomes *TL* is a new storm lane and is masked from the next read on.
3. The row table is searched for the read's row key. A hit increments that
   entry's count. A miss takes the lowest free entry with count 1, and when
   all 16 entries are in use the row is not tracked. The row was in a storm
   before this read when it is tracked and its count before the increment was
   at least *TR*. The read is a new row storm when the count becomes *TR*.
4. The column was in a storm before this read when its COL_COUNT before the
   increment was at least *TC*. The read is a new column storm when COL_COUNT
   becomes *TC*.
5. The read is logged when it has a new storm lane, a new row storm or a new
   column storm, or when its DQ mask has a lane not masked before this read
   and neither its row nor its column was in a storm. Otherwise SUPPRESSED
   increments.

A logged record is written at index LOG_COUNT when LOG_COUNT is below 256,
and LOG_COUNT increments. When it reaches 256, STATUS.LOG_FULL and IRQ
LOG_FULL are set. A record that finds the log full is dropped and
LOG_DROPPED increments.

9.3 Write errors
----------------

A BIST write whose B response is not OKAY increments WRITE_ERR_COUNT. The
first of a run is captured in WERR_ADDR and WERR_INFO and raises IRQ
WRITE_ERROR. Write errors never write the log.

9.4 Row bitmap
--------------

The bitmap holds one bit per bank and row of a window of 4,096 rows of one
rank: rows F to F + 4,095 of rank R, where BITMAP_BASE gives F and R. Rows
above 0x1FFFF do not exist, so a window near the top of the row range is
shorter. The bit of row offset *o* = row − F and bank *k* = {bank group, bank}
is bit *o* × 16 + *k* of the 65,536-bit map, which is bit 64 × *w* + *i* of 64-bit
word *w*. BITMAP\ *j* reads bits 32 × (*j* mod 2) + 31 down to 32 × (*j* mod 2) of
word *j* div 2.

Every failing read with a data fail sets its bit, whether it is logged or
not. A failing read of another rank or of a row outside the window increments
BITMAP_OVF instead, and the first of a run sets STATUS.BITMAP_OVERFLOW and
raises IRQ BITMAP_OVF. Reads with an error response do not touch the bitmap.
An accepted START clears the bitmap (section 7.2), and a word reads as zero
from then until its first fail.

A bank row count per bank counts the bits of that bank that are set, so it
is the number of failing rows of the bank inside the window.

9.5 Classifier
--------------

CTRL.CLASSIFY starts the classifier, which reads the log records 0 to
LOG_COUNT − 1 in order and writes the CLASS field of each.
STATUS.CLASSIFY_BUSY is set until the last record is written, and log words
read meanwhile may show either class. CLASSIFY while STATUS.BUSY or
STATUS.CLASSIFY_BUSY is set returns PSLVERR and has no effect. An accepted
START stops a classification in progress, and the new run's records are
unclassified until the next CLASSIFY. A record of type 1 is given class 0. A
record of type 0 is given the first class in the table below whose rule
holds for it, with the counters, storms, row table and bank row counts as
they are when the classifier reads it, and *TL*, *TR* and *TC* the
thresholds of section 9.2.

=====  ========  ==============================================================
Class  Name      Rule
=====  ========  ==============================================================
4      DQ        *TL* is not 0 and every lane of the DQ mask is masked by a
                 lane storm
3      column    *TC* is not 0 and COL_COUNT of the record's column is at
                 least *TC*
2      row       *TR* is not 0 and the row table holds the record's row key
                 with a count of at least *TR*
5      bank      the record's rank is R and the bank row count of its bank is
                 at least 16
1      cell      every other record
=====  ========  ==============================================================

10 Ordering
===========

10.1 BIST traffic
-----------------

Every BIST read returns the data of the last BIST write to its address in
program order, with the controller free to reorder across IDs and between
reads and writes. The block guarantees this as follows, so the controller
never sees a read and a write to one address outstanding together.

- The ops of one step issue in op order. A read is issued after every earlier
  write of its step has its B response, and a write after every earlier op of
  its step has its response.
- At a pass boundary (next element, next loop iteration, diagnostic repeat,
  hammer, pause or end), when either pass contains a write, the first step of
  the new pass waits until every op of the old pass has its response.
- In an element with both reads and writes, the ops of a step are issued
  only after every earlier step of the element with the same row key has all
  its responses. Coupling between cells of one row is therefore seen in
  program order. Steps on different rows overlap.

Steps on different addresses are otherwise independent and their ops may
reach the controller in any order, so the log is in read-return order and
not in program order. Passes that only read are not fenced, so the reads of
one address from a run of read-only passes with no fenced boundary between
them may reach the controller, and return, in any order, however many passes
apart. Such a run can be long, because a diagnostic loop of a read-only
element repeats without a fence until ABORT. The record of a failing read
names that read's own element, op and iteration.

10.2 Mission traffic
--------------------

Responses of one port and ID are returned in request order, including local
error responses, on both R and B. Read beats of different IDs may be
interleaved on a mission port's R channel. W beats are sent to the controller
in the order in which their AW requests were granted. The order between
requests of different ports, or of different IDs, is free.

10.3 Arbitration and wait bound
-------------------------------

AR and AW each have an arbiter between the BIST and the two mission ports.
The mission ports share each arbiter by weighted round robin with their
grants interleaved. A signed balance, cleared by the block reset, decides
which port goes first while both ask: the traffic manager at a balance of
zero or less, and the CPU above zero. A grant to the port that goes first
adds the CPU's PORT_WEIGHT to the balance when that port is the traffic
manager, and takes the traffic manager's PORT_WEIGHT from it when that port
is the CPU. A grant to the other port, made while the first does not ask or
to a refused fragment at its deadline (below), leaves the balance unchanged.
While both ports ask, their grants other than those to refused fragments at
their deadline follow the ratio of their weights, and a port takes at most
its weight divided by the other's, rounded up, grants in a row. In the cycle in which PORT_WEIGHT
shows a new value the arbiter still uses the old weights. From the next
cycle it uses the new ones, and the balance left by that cycle becomes 1 if
it is above zero and 0 otherwise.

A mission fragment reaches the head of its port in the second cycle after
the address handshake of its burst at the port, or in the cycle after the
grant of the previous fragment of that port and channel, whichever is later.
A write fragment takes part in AW arbitration from the cycle after the first
W beat of the fragment is taken at the port, if that is later. From then it
is granted within 12 counted cycles. When no fragment of its port and channel
took part in arbitration in the cycle before, that cycle counts as the first
of the 12, so the bound also holds from the cycle after the address
handshake of its burst. For a fragment that the firewall or the
mode forwards, a cycle counts when the controller's ready is high on that
channel and, for AW, the write-order queue of 16 fragments has room. For a
fragment that is refused, a cycle counts when the local responder of the
port and channel holds fewer than four answers not yet taken by the
initiator, whatever the controller does. A cycle in which the fragment's ID
already has 63 fragments outstanding on that channel of the port never
counts. A fragment answered locally with an error counts as granted when
the local responder accepts it. A window commit or a mode change can turn a
waiting fragment from refused to forwarded or back, and the cycles it has
counted keep counting toward its bound. The bound holds in every mode, with
the BIST at any share and any bucket level, and with any number of such
changes while a fragment waits, as long as no two of them come in
consecutive cycles.

A BIST request with its tokens (section 10.6), room in the controller stage
and, for AW, room in the write-order queue goes ahead of the mission ports
unless a mission fragment blocks it. The grants ahead of a fragment are zero
when its port goes first. Otherwise they are the grants that the other port
takes before the balance changes sides, which is b divided by the traffic
manager's weight, rounded up, for a traffic manager fragment at a balance b
above zero, and 1 - b divided by the CPU's weight, rounded up, for a CPU
fragment at a balance b of zero or less. A fragment blocks the BIST on its
channel in either case below:

- the counted cycles of its wait before the present cycle plus the grants
  ahead of it are 11 or more for a forwarded fragment, or 10 or more for a
  refused one, which is then at its deadline;
- for a forwarded fragment with no fragment of its port and channel in the
  controller stage, its wait to the controller port before the present
  cycle, plus the grants ahead of it, plus the requests in the controller
  stage, where an empty stage counts as one, are 11 or more.

A refused fragment blocks a cycle earlier because it also counts cycles in
which the controller is not ready, in which BIST grants can fill the
controller stage that it needs once a commit or a mode change forwards it.
For the same reason a refused fragment at its deadline is granted ahead of
the port that goes first, unless that port's fragment blocks the BIST.

A fragment whose ID is at the outstanding limit, or whose local responder is
full, does not block the BIST. Each grant ahead of a fragment costs it at
most one counted cycle, at once or in a later cycle in which the two-slot
controller stage drains, so every fragment is granted by its twelfth counted
cycle and the BIST can be granted many times in a row while fragments wait.

A forwarded fragment is also taken by the controller within 12 counted
cycles of its wait to the controller port, the cycle of the handshake
included. That wait starts in the later of the cycle after the controller
takes the previous forwarded fragment of the port and channel, and the cycle
before the first cycle in which the fragment takes part in arbitration as a
forwarded fragment. The block counts that cycle before as one whatever the
controller does. Here a cycle counts when the controller's ready is high on
the channel and, for AW, the write-order queue has room, and, before the
fragment's grant, its ID is below the outstanding limit.

Every granted request, of a mission port or of the BIST, is valid at the
controller port in the cycle after its grant, or in the cycle after the
controller takes the request granted before it on that channel, whichever is
later.

10.4 Local error responses
--------------------------

A refused mission fragment is answered by the block with SLVERR in offline
mode or DECERR inside a window, with zero read data. The answer takes its
place among the responses of its port and ID in request order. The local R
beats may be interleaved with controller read beats of other IDs at any beat
boundary.

10.5 Mission burst fragments
----------------------------

An INCR mission burst of more than one beat with ``lock`` clear is sent to
the controller as fragments of one beat. Fragment *k* carries beat *k* of
the burst. Its address is the burst's address for *k* = 0 and otherwise the
burst's address aligned down to the beat size plus *k* times the beat size.
Its ``len`` is 0, and every other field is the burst's. FIXED and WRAP
bursts, locked bursts and INCR bursts of one beat are sent whole as one
fragment.

One-beat fragments make every grant carry one beat, of a mission port or of
the BIST, so the BIST's part of a channel's grants is its part of that
channel's beats. A BIST element that uses one channel needs 1/(8f - 1)
grants for each mission beat on that channel, where f is that channel's part
of all data beats. That is 1.0 when the channel carries a quarter of the
beats, and about 1.2 with R data presented in 30% of cycles beside a W
channel at full rate. With weights of 4 and 1 the port of weight 1 waits
through four grants of the other for each of its own, so while its heads
wait the wait bound leaves the BIST up to seven grants in every twelve, 1.4
for each mission beat, where fragments of two beats would leave it 0.7.
Seven in twelve reach the sharing target only while the slowed channel
carries about a fifth of all data beats or more, and bursts sent whole
carry more than one beat a grant (Known issues, section 2).

Each fragment has its own grant, and requests of the other port or the BIST
may be granted between the fragments of one burst. The fragments of a burst
are granted in order, and the next burst of the port and channel starts after
the last fragment of the one before. The W beats of a fragment go to the
controller with ``wlast`` on its last beat, in fragment grant order.

The responses of the fragments are merged into the burst's response, so the
initiator sees exactly one response per burst, in request order per ID.
Read beats keep their order and carry ``rlast`` only on the burst's last beat.
A write has one B, sent after the responses of all its fragments, carrying
the highest code among them (DECERR, then SLVERR, then EXOKAY, then OKAY).

The firewall and the mode decide each fragment at its own grant. A burst cut
by a commit or a mode change therefore returns the controller's data and
responses for its fragments granted before and DECERR or SLVERR beats for the
refused ones. The W beats of a refused fragment are taken from the initiator
and dropped.

10.6 BIST share
---------------

In online and diagnostic mode every BIST grant on AR or AW takes one token
from a bucket. The bucket has eight fraction bits and holds at most eight
tokens. In every cycle it gains SHARE/256 of a token for each data beat that
the controller accepts on W and for each data beat that it returns on R,
from any source. In a cycle with no data beat on either channel it gains one
whole token instead, but only when no mission fragment holds back the refill.
A fragment at the head of its port holds back the refill when it takes part
in arbitration, or when every condition that keeps it out of arbitration is
held by the controller side as listed in the table below. A fragment kept out
by any other condition does not hold back the refill.

============================  ================================================
Condition                     Held by the controller side when
============================  ================================================
controller stage full         no untaken response stops the controller's
                              response channel and, for a write, the
                              controller holds back a W beat or the W beats
                              due next are not held back by their initiator
write-order queue full        the controller holds back a W beat
first W beat not at the port  the controller holds back a W beat and the
                              initiator does not hold back W
ID at the outstanding limit   the initiator leaves no response of that channel
                              untaken, no untaken response stops the
                              controller's response channel and, for a write,
                              the initiator does not hold back W and either the
                              controller holds back a W beat or the W beats due
                              next were not held back by their initiator in the
                              cycle before
local responder full          as for the ID limit, while the responder sends
                              none of its answers
============================  ================================================

The controller holds back a W beat when WVALID is high and WREADY low at the
controller port. For a write head, the initiator holds back W when WREADY is
high and WVALID low at its port while the head has no W beat at the port. It
leaves a response untaken when RVALID is high and RREADY low, or BVALID high
and BREADY low, at its port. An untaken response stops the controller's R or
B channel when the controller's response next in line goes to a port that
holds such a beat. The R channel counts for AR heads and the B channel for AW
heads. The W beats due next are those of the oldest granted write whose W
beats have not all been sent to the controller. When they belong to a mission
port, their initiator holds them back while WREADY is high and WVALID low at
that port, a granted fragment of the port lacks W beats and no W beat waits
in the port. Beats that wait in the port and a newer head without its beat do
not count. A full local responder that sends none of its answers is waiting
for controller responses of their IDs, or for W beats that the initiator
holds back. An initiator that holds back W or leaves its responses untaken
cannot starve the BIST through the fragments of either port or through a
full controller stage. Controller backpressure does not refill the bucket,
with two exceptions. A write head that waits for W lets the bucket gain a
whole token in a cycle in which the W data stage at the controller port is
empty for a moment. A full controller stage does not hold back the refill
while the W beats due next are held back by their initiator, or while an
untaken response stops the controller's response channel, even where the
controller's own queue is full (Known issues, section 2, "Idle refill in W
gaps" and "Full stage behind an initiator").

A BIST grant needs a whole token. The BIST can be granted on one channel in
consecutive cycles while tokens last, so with no mission traffic and SHARE
255 a read-only or a write-only element is accepted at about one burst a
cycle. When the bucket holds less than two tokens and the BIST has a read
request that may be granted, its write request does not take part in AW
arbitration in that cycle, so AW grants a waiting mission fragment instead.
The bucket is cleared by the block reset and the soft reset. In offline mode
the BIST needs no token and the bucket is not used.

In each cycle the level becomes the level plus the cycle's gain, less one
token for each BIST grant of the cycle, capped at eight tokens. A BIST grant
compares the registered level, which does not yet hold the gain of its own
cycle, with one token, and BIST grants on AR and AW in one cycle compare it
with two tokens. A granted BIST request reaches the controller port as any
other granted request (section 10.3).

With both mission ports saturating, SHARE set to 32 and a BIST program that
always has a request ready, BIST beats are between 11.5% and 13.5% of the
data beats on R and W in every 4,096-cycle window of the run. An element
with both reads and writes keeps the steps of one row in order (section
10.1), so walked with the column or the row fastest over a small window it
can have too few requests ready to take its share. Walked with the bank
group fastest it has 16 row keys in flight.
