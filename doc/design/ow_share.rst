.. ===========================================================================
.. ow_share.rst : controller port sharing unit design notes
.. ===========================================================================

==========================
ow_share sharing unit
==========================

1 Design
========

ow_share merges the BIST traffic from ow_issue with the traffic manager and
control CPU ports onto the controller's AXI4 master port. It prefixes every
request ID with its source, arbitrates AR and AW between the three
requesters, sends W beats in AW grant order and routes R and B back by
source. It tracks every transaction in flight, drops stray responses,
answers refused mission requests locally and keeps the BIST apart from
mission traffic across a BIST soft reset. Every channel inside the unit is
valid/ready and every request and response crosses at least one register
between the controller and a port.

The unit is split into the modules listed in the table below.

====================  =======================================================
Module                Contents
====================  =======================================================
ow_share              mode, unit wiring, controller response stages, stray
                      count, drain status, firewall decode lanes
ow_share_pkg          channel records, sizes and fixed field values
ow_share_port         input stages of one mission port, W credits and W
                      disposition, output stages for R and B
ow_share_req          eligibility, arbiter and controller stage of one
                      request channel (AR or AW)
ow_share_arb          weighted round robin between the mission ports and the
                      BIST alternation rule
ow_share_worder       write-order queue, BIST write data queue, W beat select
ow_share_route        source decode and stray check of one response channel
ow_share_track        issue, completion and forward counts per ID of one
                      port and channel
ow_share_local        local error responder and response merge of one port
                      and channel
ow_share_bist         BIST ID bits, soft reset and BIST response registers
====================  =======================================================

The ports of ow_share are listed in the table below.

=======  =====  =========================  ==================================
Port     Dir    Type                       Description
=======  =====  =========================  ==================================
clk      in     1                          320 MHz clock
rst_n    in     1                          block reset, synchronous
cfg      modp.  ow_cfg_if.unit             ``mode``, ``weight_tm``,
                                           ``weight_cpu``
run      modp.  ow_run_if.share            ``run_active`` in,
                                           ``mission_drained``, ``fatal``
                                           and ``fatal_code`` out
ctl      modp.  ow_share_ctl_if.share      soft reset in, soft reset busy,
                                           stray count and event out
bist     modp.  ow_bist_axi_if.slave       BIST AR, AW, W, R and B
fwdec    modp.  ow_fwdec_if.share          mission head addresses out
tm       modp.  ow_axi_if.slave            traffic manager port
cpu      modp.  ow_axi_if.slave            control CPU port
ddr      modp.  ow_axi_if.master           controller port
=======  =====  =========================  ==================================

2 Requests
==========

Each mission port has a two-slot elastic buffer for AR, AW and W. The buffers
take a transfer in the first cycle after reset. The head of each AR and AW
buffer is a mission request. The BIST request is taken straight from
ow_issue. A BIST write joins AW and W, so both are accepted in the same
cycle.

A requester takes part in the arbitration of its channel when the conditions
in the table below hold.

==============  =============================================================
Requester       Conditions
==============  =============================================================
BIST AR         ``ar_valid``, BIST allowed (section 5), controller stage room
BIST AW         ``aw_valid`` and ``w_valid``, BIST allowed, controller stage
                room, write-order queue room, BIST write data queue room
Mission AR      head valid, ID below its outstanding limit, then local
                responder room when refused, or controller stage room when
                forwarded
Mission AW      as mission AR, with the first W beat of the burst in the port
                and write-order queue room when forwarded
==============  =============================================================

The arbiter grants one requester a channel a cycle. The mission ports share
by weighted round robin. The port that owns the turn is granted while it
asks, up to its weight in a row, and the turn then passes to the other port.
A port that asks while the owner does not is granted and takes the turn. The
BIST is granted when it asks, except directly after a BIST grant while a
mission port asks. A grant to a refused request is its acceptance into the
local responder, and a grant to a forwarded request pushes it into a
two-slot controller stage. The grant is computed from registered buffer
heads and counts in one cycle.

A waiting mission request sees at most four grants of the other port and a
BIST grant before each and before its own, so its own grant is at most the
tenth. Each cycle in which the controller is ready leads to a grant in that
cycle or the next, because the controller stage's ready is a register. The
wait is therefore at most 11 of the counted cycles of the interface
specification, section 10.3, within its bound of 12.

3 Write data
============

A mission write takes part in AW arbitration once the first W beat of its
burst has entered the port. Each port counts the first beats that entered
ahead of their AW grant (its W credit), and the AW head is eligible while the
count is not zero. Beats of a burst whose AW is not granted stay in the
two-slot W buffer, so the credit never exceeds two.

Each port keeps a disposition queue of four entries, one for each granted AW
in the port's order, which says whether the W beats go to the controller or
are dropped for a locally answered write. A dropped burst marks its local
responder slot, and the local B is sent only after the burst's last beat.

Every AW sent to the controller pushes its source into the write-order queue
of 16 entries. The queue head selects the W source: the BIST write data
queue (four beats, filled when the BIST AW is granted) or the W buffer of a
mission port. The head is popped on the burst's last beat. BIST beats leave
with ``wstrb`` all ones, ``wlast`` set and ``wuser`` set to the check bytes,
and mission beats with ``wuser`` zero.

4 Responses
===========

R and B from the controller enter two-slot buffers. The router decodes the
source of the head beat and checks it against the tracking state. The
decisions are listed in the table below.

============================================  ===============================
Head beat                                     Action
============================================  ===============================
BIST source, ID bit set, no soft reset busy   to the BIST, bit cleared on
                                              the last beat
BIST source, ID bit set, soft reset busy      dropped, bit cleared on the
                                              last beat
Mission source, upper local ID bits zero,     to the port's merge
forward count of the ID not zero
Anything else                                 stray: dropped, counted,
                                              ``fatal`` with ``ERR_STRAY``
============================================  ===============================

The BIST has one bit per ID, 128 for reads and 64 for writes, set at grant.
Each port, channel and ID has an issue count and a completion count, both
incremented by one, and a forward count of the requests outstanding at the
controller. Stray responses are counted per beat in ``stray_count``, which
saturates. The BIST response registers have no ready input, because ow_issue
accepts every R and B beat.

A refused request takes a slot in the local responder of its port and
channel (four slots each) and records the issue count of its ID. A slot is
due when its recorded count equals the ID's completion count, so a local
answer goes in its place in the ID's response order. The responder sends one
due slot at a time, as one B or ``len``\ +1 R beats with SLVERR and zero
data. A controller response whose ID has a due slot is held until that slot
has gone. The merge alternates between local beats and controller beats of
other IDs beat by beat, and a stalled beat keeps its source until it is
taken. Any due slot may be sent, not only the oldest, because a due answer
held behind a slot of another ID could wait for a controller response that
is itself held.

5 Modes and BIST access
=======================

In offline mode every mission request is refused. In online and diagnostic
mode every mission request is forwarded. The BIST is allowed when the table
below says so, and never while the block reset or the soft reset (section 6)
is active.

===========  ================================================================
Mode         BIST allowed
===========  ================================================================
offline      while ``run.run_active`` is set
online       always
diagnostic   always
===========  ================================================================

``run.mission_drained`` is a register that is set in offline mode when every
forward count of both ports is zero. A request forwarded before the switch
counts from its grant until its response leaves for the port.

6 Resets
========

While ``rst_n`` is low every valid and ready output is gated low, and every
elastic buffer, queue, count and bit returns to empty or zero. Every port can
transfer in the first cycle after reset.

A ``ctl.soft_reset`` pulse blocks BIST grants in its own cycle and sets
``soft_reset_busy`` from the next. BIST responses are dropped from the pulse
on, and the BIST response registers are not loaded. Busy ends one cycle after
the last BIST ID bit clears. Mission traffic is not affected. Write data of a
BIST write granted before the pulse is already in the write data queue and
still goes to the controller.

7 Sizes
=======

The sizes are set in ow_share_pkg and ow_pkg and are listed in the table
below.

=======================  =====  ============================================
Parameter                Value  Meaning
=======================  =====  ============================================
``WORDER_DEPTH``         16     AW grants whose W beats have not all left
``LOCAL_RESP_DEPTH``     4      local responder slots a port and channel
``OUTSTANDING_W``        6      width of the per-ID counts, at most 63
                                requests of one ID outstanding a port and
                                channel
``DISPOSE_DEPTH``        4      granted AWs of a port whose W is not taken
``BIST_W_DEPTH``         4      BIST write beats waiting for the W channel
``CREDIT_W``             3      W credit count of a port
=======================  =====  ============================================

8 Limits
========

The limits of the present design are listed below.

- Quarantine windows, the firewall, the drain after a window commit, the
  token bucket and the BIST window check are not built. The
  ``windows_closed``, ``drain_busy`` and violation outputs are held at zero,
  and no DECERR is sent. ``ow_share_req`` takes a per-port refuse input and
  a BIST allowed input, and the local responder takes a response code per
  slot, so the firewall and the bucket can drive these.
- A mission request whose ID already has 63 requests outstanding on its port
  and channel waits until one completes. The interface specification names
  only a full local responder queue as a reason to hold a request at the
  head, so this limit is an exception to its wait bound.
- A port that holds ``rready`` or ``bready`` low stalls that controller
  response channel for every source once the port's output buffer is full.
- A controller response held for a local answer of a write waits until the
  port has delivered the refused burst's W beats.
- A stray R burst is counted once per beat.
- A weight of zero behaves as a weight of one. The registers refuse it.

9 Verification
==============

The unit testbench (``ow_share_tb`` with the cocotb module ``test_share``)
drives both mission ports with its own masters (and, in one test, with
cocotbext-axi masters), drives the BIST port, and
answers as a controller that reorders across IDs, interleaves R beats of
different IDs and stalls every channel at random. It checks AXI same-ID order
on every R and B by the address carried in the read data, the fields of every
request at the controller, every W beat against the master's data, and the
BIST responses. The checker ``ow_share_chk`` is bound in and carries the
handshake, count and alternation properties and the wait bound as
assertions. The tests are listed in the table below.

========================  ===================================================
Test                      Case
========================  ===================================================
``pass_through``          online, every burst type, lengths 1 to 64, random
                          IDs, BIST reads and writes mixed in
``offline_drain``         switch to offline with transactions in flight,
                          ``mission_drained``, BIST with ``run_active``
``mixed_errors_one_id``   mode toggled under traffic on one ID a port, SLVERR
                          and forwarded responses in one ID's order
``stray_responses``       nine strays on every source and channel
``bist_soft_reset``       soft reset with BIST reads and writes in flight
``block_reset``           reset in mid-traffic, outputs low during reset,
                          transfer on every port in the first cycle after
``delayed_write_data``    traffic manager W 60 cycles after its AW while the
                          CPU writes at full rate
``grant_wait_bound``      both ports and the BIST saturating, four weight
                          pairs
``bist_streaming``        offline BIST reads, then writes, controller always
                          ready, R after 80 cycles and B after 40
``axi_master_ports``      cocotbext-axi masters on both ports, burst writes
                          and reads of 1 to 4 beats
========================  ===================================================

The longest grant waits measured by ``make test`` with seed 1 are listed in
the table below, in counted cycles of the interface specification, section
10.3. Heads held by a full local responder queue are left out of the count.

========================  =====  =====  =====  =====
Test                      TM AR  CPU AR TM AW  CPU AW
========================  =====  =====  =====  =====
``grant_wait_bound``      10     10     10     10
``delayed_write_data``    none   2      7      4
========================  =====  =====  =====  =====

The traffic manager sends no reads in ``delayed_write_data``. In the same
test the CPU AW wait is also measured counting every cycle with the
controller ready, whatever the write-order queue holds, and is 4.

In ``bist_streaming`` the controller accepted 1.000 BIST reads a cycle and
1.000 BIST writes a cycle over 2,000 cycles each (``make test``, seed 1).

No formal proof of the wait bound, the ordering or the counts has been run
for this unit. The unit alone, behind a flat wrapper and with the port delays
of the top-level constraints, was synthesized by hand outside the make
targets and met the 320 MHz clock at the slow corner by the synthesis
estimate, before placement. The latest path ran from the mode input to the
AW controller stage.
