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
ow_share              mode, unit wiring, controller response stages,
                      trackers, request channels, write data, BIST tracking
ow_share_online       decode lanes, firewall, violation count, BIST request
                      stages, BIST window check, token bucket instance
ow_share_status       stray count, offline drain status, fatal errors
ow_share_resp         response routers and local responders of R and B
ow_share_pkg          channel records, sizes and fixed field values
ow_share_port         input stages of one mission port, W credits and W
                      disposition, output stages for R and B
ow_share_req          eligibility, arbiter and controller stage of one
                      request channel (AR or AW)
ow_share_arb          interleaved weighted round robin between the mission
                      ports, head wait counts and the BIST's hold-back
ow_share_worder       write-order queue, BIST write data queue, W beat select
ow_share_route        source decode and stray check of one response channel
ow_share_track        issue, completion and forward counts per ID of one
                      port and channel
ow_share_local        local error responder and response merge of one port
                      and channel
ow_share_bist         BIST ID bits, soft reset and BIST response registers
ow_share_win          held window slots, drain counts, hold release and the
                      slot hits of the six decode lanes
ow_share_stage        BIST request stage of one channel with its stored
                      slot hits
ow_share_bucket       BIST share token bucket
====================  =======================================================

The ports of ow_share are listed in the table below.

=======  =====  =========================  ==================================
Port     Dir    Type                       Description
=======  =====  =========================  ==================================
clk      in     1                          320 MHz clock
rst_n    in     1                          block reset, synchronous
cfg      modp.  ow_cfg_if.unit             ``mode``, ``map``,
                                           ``weight_tm``, ``weight_cpu``,
                                           ``share``,
                                           ``windows``, ``window_commit``,
                                           ``window_changed``, ``window_new``
run      modp.  ow_run_if.share            ``run_active``, ``engine_idle``
                                           and ``windows_busy`` in,
                                           ``mission_drained``,
                                           ``drain_busy``, ``fatal`` and
                                           ``fatal_code`` out
ctl      modp.  ow_share_ctl_if.share      soft reset in, soft reset busy,
                                           stray count and event, outside
                                           event, violation count, address
                                           and event, drain busy, held
                                           windows, BIST outstanding out
bist     modp.  ow_bist_axi_if.slave       BIST AR, AW, W, R and B
tm       modp.  ow_axi_if.slave            traffic manager port
cpu      modp.  ow_axi_if.slave            control CPU port
ddr      modp.  ow_axi_if.master           controller port
=======  =====  =========================  ==================================

2 Requests
==========

Each mission port has a two-slot elastic buffer for AR, AW and W. The buffers
take a transfer in the first cycle after reset. The head of each AR and AW
buffer is a mission request. Each BIST channel has a request stage of two
slots (section 7.6), and its head is the BIST request. A BIST write joins AW
and W in front of the stage, so both are taken in the same cycle.

A requester takes part in the arbitration of its channel when the conditions
in the table below hold.

==============  =============================================================
Requester       Conditions
==============  =============================================================
BIST AR         stage head valid, BIST allowed (section 6), controller stage
                room
BIST AW         stage head valid, BIST allowed, controller stage room,
                write-order queue room, BIST write data queue room
Mission AR      head valid, ID below its outstanding limit, then local
                responder room when refused (section 7.2), or controller
                stage room when forwarded
Mission AW      as mission AR, with the first W beat of the burst in the port
                and write-order queue room when forwarded
==============  =============================================================

The arbiter grants one requester a channel a cycle. The mission ports share
it by interleaved weighted round robin. A signed balance of four bits picks
the port that goes first while both ask, the traffic manager at zero or
less and the CPU above zero. A grant to that port moves the balance by the
other port's weight, and a grant to the other port, made while the first
does not ask, leaves it alone. The balance therefore stays above minus the
traffic manager's weight and at most the CPU's weight, and a port whose
forwarded head waits for room in the controller stage keeps its place. The
weights in use are a copy of the register fields. When the fields differ
from the copy, the copy is reloaded and the balance is set to 1 or 0 on its
side of zero, which can only shorten what a waiting head has ahead of it.

Each port's head has a counter of the counted cycles of the interface
specification, section 10.3, cleared by its grant and set to one while the
port has no head, for the cycle between a burst's handshake at the port and
its arrival at the head. The grants ahead of the head are zero when its port goes first, and
otherwise the steps of the other port's weight that carry the balance
across zero, at most four, from a short loop over the balance. Each port
also has a counter of the wait to the controller port, cleared in the cycle
the controller takes one of the port's forwarded requests and set to 1
while the port has no forwarded head and none of its requests in the
controller stage. A small count per port of its requests in the stage,
raised by its forwarded grants and lowered by the controller's handshakes
with its source field, tells whether that counter belongs to the head. A
head blocks the BIST when its counted wait plus the grants ahead is 11 or
more, or, when it is forwarded and none of its port's requests is in the
stage, when its wait to the controller port plus the grants ahead plus the
stage's fill is 11 or more. An empty stage counts as one there, because a
grant into it reaches the controller a cycle later. A refused head blocks
the BIST at 10 and is then at its deadline, and a refused head at its
deadline is granted ahead of the port that goes first unless that port's
head blocks the BIST, which leaves the balance alone. A refused head counts
cycles without the controller's ready, in which other grants can fill the
stage, so without these two rules a commit or a mode change that forwards
it could cost it a thirteenth counted cycle. A head at its ID's outstanding
limit or with its local responder full blocks nothing. The BIST is granted
when it asks and no head blocks it. A grant to a refused request
is its acceptance into the local responder, and a grant to a forwarded
request pushes it into a two-slot controller stage. The grant is computed
from registered buffer heads and counts in one cycle. The firewall decision
of a mission head is part of that cycle (section 7.2).

A BIST grant or a grant ahead costs a waiting head at most one counted
cycle. A grant in a cycle with the controller ready is that cycle, and a
grant in a cycle without it can fill the stage's skid slot, which costs
the head the next ready cycle, in which no forwarded request can ask. While
a head waits the counted wait plus the grants ahead therefore rises only
through BIST grants, and only below 11, so the head is granted by its
twelfth counted cycle. The second sum bounds in the same way the cycles
until the controller takes the head, with each request in the stage as one
more request ahead. Both bounds of 12 are proved on the arbiter and the
controller stage with the weights changing in any cycle and the refusal of a
head changing in any cycle but the one after another change (proof
wait_arb).
Where every counted cycle carries a grant, a port of weight 1 beside one of
weight 4 is granted once in twelve grants and the BIST seven times.

3 Fragments
===========

Each mission port cuts its AR and AW bursts into fragments ahead of the
arbiters. An INCR burst of more than ``FRAGMENT_BEATS`` (one) beat with
``lock`` clear becomes fragments of one beat. Fragment *k* after the first
starts at the burst address aligned down to the beat size plus *k* beats,
so only address bits below 12 change. Every other burst is sent as one
fragment. The fragment head is a register loaded from the two-slot burst
buffer, which the arbiters and the firewall decode see directly. The next
fragment's address, ``len`` and ``last_fragment`` bit are computed from the
head and loaded on its grant, so a port can be granted one fragment in every
cycle. The burst leaves the buffer with the grant of its last fragment.

A write fragment takes part in AW arbitration once its first W beat has
entered the port. The port keeps a beat balance, the beats that entered less
the beats claimed by granted AW fragments, and the AW head is eligible while
the balance is at least one. W beats that enter before their AW wait in the
W registers, so the balance stays between -255 and 3. Each granted AW fragment
pushes its ``len`` with its disposition entry. The W path counts the beats of
the head entry, sends ``wlast`` on the fragment's last beat and pops the
entry and the write-order queue there. The W beats of a refused fragment are
dropped and mark its responder slot done on the fragment's last beat. A third
W register sits ahead of the disposition because a fragment's entry is seen
two cycles after its first beat enters, and the register delays that beat to
match, so a single port streams W beats with no gap between fragments.

The tracker of each port and channel keeps one last-fragment bit per
outstanding fragment, written at the ID's issue count and read at its
completion count (``complete_last``). The per-ID counts count fragments, so
the limit of 63 outstanding applies per fragment. A refused fragment keeps
the bit in its responder slot. The merge sets ``rlast`` only on the last beat
of a fragment whose bit is set. A B of a fragment whose bit is clear is taken
at once without using the output stage, and its code is folded into a per-ID
worst response, the highest of the codes by value (DECERR, SLVERR, EXOKAY,
OKAY). The B of the last fragment carries the higher of its own code and the
register, and clears the register. ``ctrl_done`` and ``local_done`` still
pulse for every fragment.

The state added for fragments is listed in the table below.

======================  ===========  ==========================================
State                   Bits         Contents
======================  ===========  ==========================================
fragment head           70 + 8 + 1   current fragment, beats left after it and
                                     valid, per port for AR and AW
W beat balance          10           beats entered less beats claimed, signed
W beat index            8            beat of the head disposition entry
W register              577          beat ahead of the disposition
disposition ``len``     8 x 4        beat count less one of each entry
last-fragment bits      64 x 16      per port and channel, by issue count
worst response          2 x 16       per port, B side only
======================  ===========  ==========================================

The checkers ``ow_share_chk_frag``, ``ow_share_chk_frag_track`` and
``ow_share_chk_frag_local`` are bound into ow_share_port, ow_share_track and
ow_share_local. They check that a head changes only on its grant, that an
INCR fragment has one beat and every fragment before the last has one, that
the beats left fall by the beats of each new fragment, that the next
fragment stays in its 4 KB page and is aligned, the
balance range, that an eligible AW has a beat in the port, the W beat index
against its entry, that the master's ``wlast`` ends a fragment, that a B
never leaves before its burst's ``wlast`` was taken, that no
last-fragment bit is overwritten while outstanding, that the bursts open by
last bits fit the open fragments, ``rlast`` and B only at
a burst's end, and that the worst response is cleared after every burst.

The fragment tests (cocotb module ``test_share_frag``) are listed in the table
below.

==========================  ===================================================
Test                        Case
==========================  ===================================================
``fragment_lengths``        INCR bursts of 1 to 72, 125 to 132 and 249 to 256
                            beats and 16 other lengths, at random sizes and
                            unaligned starts, FIXED and WRAP of 8 and 16
                            beats, locked bursts, fragment count at the
                            controller
``worst_write_response``    controller codes chosen per fragment, one B per
                            write with the highest code
``refusal_mid_burst``       offline and online toggled under 2 to 32-beat
                            bursts of one ID, controller data then SLVERR
                            beats, B SLVERR
``write_data_first``        long writes with W 25 cycles ahead of AW on one
                            port and 30 cycles behind on the other
``fragment_rate``           fragments a cycle from one port and from both,
                            W beats a cycle, controller always ready
==========================  ===================================================

4 Write data
============

A mission write fragment takes part in AW arbitration once its first W beat
has entered the port, by the beat balance of section 3. Each port keeps a
disposition queue of four entries, one for each granted AW fragment in the
port's order, which says whether its W beats go to the controller or are
dropped for a locally answered fragment. A dropped fragment marks its local
responder slot, and its local answer is released only after its last beat.

Every AW sent to the controller pushes its source into the write-order queue
of 16 entries. The queue head selects the W source: the BIST write data
queue (four beats, filled from the AW stage head when the BIST AW is
granted) or the W buffer of a mission port. A BIST W beat waits with its AW
in the request stage until that grant. The head is popped on the fragment's last beat. BIST beats leave
with ``wstrb`` all ones, ``wlast`` set and ``wuser`` set to the check bytes,
and mission beats with ``wuser`` zero.

5 Responses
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
saturates. A stray response also stops every BIST grant from the next cycle
until the next soft reset or block reset, so requests still waiting in the
BIST stages never reach the controller after the fatal error. The BIST response registers have no ready input, because ow_issue
accepts every R and B beat.

A refused request takes a slot in the local responder of its port and
channel (four slots each) and records the issue count of its ID. A slot is
due when its recorded count equals the ID's completion count, so a local
answer goes in its place in the ID's response order. The responder sends one
due slot at a time, as one B or ``len``\ +1 R beats with zero data and the
slot's code, SLVERR in offline mode and DECERR for a fragment refused by the
firewall. A controller response whose ID has a due slot is held until that slot
has gone. The merge alternates between local beats and controller beats of
other IDs beat by beat, and a stalled beat keeps its source until it is
taken. Any due slot may be sent, not only the oldest, because a due answer
held behind a slot of another ID could wait for a controller response that
is itself held.

6 Modes and BIST access
=======================

In offline mode every mission fragment is refused with SLVERR. In online and
diagnostic mode a mission fragment is refused with DECERR when the firewall
finds it in a closed window, and forwarded otherwise. The BIST is allowed
when the table below says so, and never while the block reset or the soft
reset (section 9) is active or after a BIST request outside the windows
(section 7.5).

===========  ================================================================
Mode         BIST allowed
===========  ================================================================
offline      stage head valid; the stage takes requests only while
             ``run.run_active`` is set
online       stage head inside the BIST set, at least one token
diagnostic   as online
===========  ================================================================

Offline, a request taken while ``run.run_active`` was set is granted even
if the flag has dropped since, because the sequencer clears it only when
issue holds no ID.

``run.mission_drained`` is a register that is set in offline mode when every
forward count of both ports is zero. A fragment forwarded before the switch
counts from its grant until its response leaves for the port.

7 Quarantine windows
====================

7.1 Decode lanes
----------------

Six lanes carry request addresses to six instances of the map decoder
``ow_addr_dec`` inside ow_share, which give rank and row under ``cfg.map`` in
the same cycle. ow_share_online sends the addresses and takes the results
through an ``ow_fwdec_if`` local to ow_share. The lanes are listed in the
table below.

====  ===========================================
Lane  Address
====  ===========================================
0     traffic manager AR head
1     traffic manager AW head
2     control CPU AR head
3     control CPU AW head
4     BIST AR request at the stage input
5     BIST AW request at the stage input
====  ===========================================

ow_share_win compares each lane with eight slots: the four windows of the
active set and the four held slots. A lane hits a slot when the ranks are
equal and the row lies from the slot's first to its last row. Slot contents
change only on the edge that makes a new set active. The mission lanes are
decided in the cycle of the grant. The eight hits of a BIST lane are stored
with the request in its stage (section 7.6).

7.2 Firewall
------------

The commit pulse comes one cycle ahead of the new set. In the pulse cycle
``windows`` still holds the old set, and ``window_changed`` and
``window_new`` describe the change. On the next edge ow_regs loads the new
set and ow_share loads its held slots, drain counts and draining marks, so
every part of the window state switches on one edge.

A mission head is refused in online and diagnostic mode when it hits a valid
active window or a held slot in the cycle of its grant, with the map of that
cycle. The decode and the compare are part of the grant cycle, so a head is
granted in its first cycle and every fragment of a long burst sees the
windows of its own grant. The fragments of one burst share rank and row,
because the map check keeps rank and row selects at AXI bit 12 or above and a
burst never crosses 4 KB, so the decision of each fragment holds for all its
beats.

A refused fragment is granted into the local responder of its port and
channel with DECERR, and its W beats are dropped at the port. Every refused
fragment in online or diagnostic mode adds one to ``violation_count``, two in
a cycle in which AR and AW both refuse, and the count saturates.
``ev_violation`` is a one-cycle pulse in the cycle after such a grant, with
``violation_addr`` holding the refused fragment's address (AR's when both
refuse). ow_regs applies the capture rule of VIOL_ADDR.

7.3 Drain
---------

A commit pulse with a window in ``window_new`` starts a drain. On the
activation edge every per-ID forward count of both ports and both channels
is copied into a drain count, as the value that the edge loads into the
forward count: a forwarding grant of the ID in the pulse cycle is added and a
controller completion of the ID is removed. A drain count decrements on each
controller completion of its port, channel and ID while it is not zero.
Because responses of one ID return in order, the first completions after the
edge are those of the fragments forwarded before it, including any still in
the controller stage. This drains a superset of the fragments to the new
windows, because forwarded addresses are not kept.

``drain_busy`` is set from the first cycle of the new set until every drain
count is zero, at least one cycle. The windows of ``window_new`` are marked
draining for the same time. ``drain_busy`` drives both ``ctl.drain_busy`` and
``run.drain_busy``.

7.4 Hold
--------

On the activation edge the old version of every window in ``window_changed``,
taken from ``windows`` in the pulse cycle, is loaded into the held slot of its
index. ``ctl.windows_closed`` shows the held slots. Held slot *w* is released
in the first cycle in which either condition of the table below holds, so
each window is released on its own.

=========================  ==================================================
Release                    Condition
=========================  ==================================================
window not busy            ``run.windows_busy[w]`` low, no ``ctl.soft_reset``
                           pulse and ``soft_reset_busy`` low
BIST idle                  no BIST ID outstanding, no BIST request presented
                           and ``run.engine_idle`` set
=========================  ==================================================

A BIST request is presented while it is at a stage input or in a stage.
``ctl.bist_outstanding`` is set when a BIST ID is outstanding at the
controller or a BIST request is presented. A changed window that is not busy
is held for exactly one cycle. After a soft reset ow_issue has forgotten its
IDs and the sequencer's mask is clear, so every hold waits for
``soft_reset_busy`` to end, because the IDs issued before the soft reset
belong to no known window. ow_regs announces a commit only when
``drain_busy`` is low and no changed window is still held, so one held slot
per window index is enough.

7.5 BIST window check
---------------------

In online and diagnostic mode each BIST request must hit the BIST set: the
valid active windows that are not draining and the held slots. The head of
each stage is decided in every cycle from its stored hits and the allowed
mask of that cycle, the held mask above the active valid mask with the
draining marks removed. The grant path adds only the AND of the stored hits
with that mask to the arbiter's inputs, so one channel can be granted in
consecutive cycles.

A head outside the BIST set is not granted and stays in its stage. It raises
``ctl.ev_outside`` and ``run.fatal`` with ``ERR_OUTSIDE`` one cycle later and
stops every BIST grant until the next soft reset or block reset. No response
is returned for it, because both resets clear the engine. A stray response in
the same cycle is still counted, and the fatal code is then ``ERR_OUTSIDE``.

A held slot released by the window-not-busy condition while a head is in a
stage does not refuse that head. The head belongs to a busy window, which is
active and not draining (element starts wait for drains) or held.

7.6 BIST request stage
----------------------

Each BIST channel takes its requests from ow_issue into a two-slot elastic
buffer (``ow_eb``, full throughput, registered ready). The handshake with the
stage is the issue of the op, and ow_issue tracks the ID from there. The AR
stage holds ID and address, and the AW stage holds ID, address and the W
beat with its check bytes. Lanes 4 and 5 decode the stage inputs, and the
eight slot hits are written into the stage beside the request. The compare
therefore stays in the cycle of the load, as the registered BIST lane did
before.

Slot contents change only on the activation edge. On that edge the stored
hits of both slots, and the hits of a request loaded on that edge, are
remapped as listed in the table below.

===========  ==============================================================
Hit          Value after the activation edge
===========  ==============================================================
held *w*     the active hit of *w* when *w* is in ``window_changed``, else
             unchanged
active *w*   cleared when *w* is in ``window_changed`` or ``window_new``,
             else unchanged
===========  ==============================================================

The remap is exact for the held slots, because held slot *w* takes the old
active window *w* on that edge and is never reloaded while held. It is
conservative for the new versions of changed and new windows. A request in a
stage before the edge belongs to an element started against the old set, so
it still hits its own window, either unchanged or held.

The stage takes no request in the ``ctl.soft_reset`` pulse cycle, whose
clear empties it, nor while ``soft_reset_busy`` is set, because ow_issue may
hand out the old IDs again. The block reset empties it too. A stage entry
was never granted, so it is not outstanding at the controller and its
response can only be stray. BIST W beats go to the controller in BIST AW
grant order.

8 Token bucket
==============

In online and diagnostic mode every BIST grant on AR or AW takes one token.
The bucket is a 12-bit register with eight fraction bits, capped at 8.0
(0x800). In each cycle its next value is the level plus the gain, less one
token per BIST grant, then capped. The gain is ``share``/256 for each data
beat that the controller accepts on W and for each data beat that the block
takes from the controller on R, whatever the source, or one whole token in a
cycle with neither when no mission head holds back the idle refill.

A mission head holds back the refill when it is present and every condition
that keeps it out of arbitration is held by the controller side. The terms
are formed in ow_share_online from the signals listed in the table below. A
head whose condition is false in its row does not hold back the refill.

==========================  =====================  ============================
Condition                   Signal low             Holds back the refill when
==========================  =====================  ============================
controller stage full       ``ar_stage_room``,     not ``ctrl_untaken`` and,
(forwarded head)            ``aw_stage_room``      for AW, ``w_held`` or not
                                                   ``worder_withheld``
first W beat or             ``aw_valid``           ``w_held`` and not
disposition room missing                           ``w_withheld``
write-order queue full      ``worder_room``        ``w_held``
(forwarded head)
ID at its limit             ``ar_seq_room``,       not ``untaken``, not
                            ``aw_seq_room``        ``ctrl_untaken`` and, for
                                                   AW, not ``w_withheld`` and
                                                   not ``order_hold``
local responder full        ``r_local_room``,      as the ID limit, and the
(refused head)              ``b_local_room``       responder's ``waiting``
==========================  =====================  ============================

``w_held`` is ``ddr.wvalid`` and not ``ddr.wready``. ``w_withheld`` comes
from the port and is its ``wready`` high and ``wvalid`` low with no unclaimed
W beat in the port (W beat balance not positive). It is used only with a
present AW head, which then has no W beat of its own. ``untaken`` is RVALID
and not RREADY at the port for an AR head, BVALID and not BREADY for an AW
head. ``ctrl_untaken`` (``r_ctrl_untaken`` for AR heads, ``b_ctrl_untaken``
for AW heads) comes from ow_share_resp and is set when the head of the
controller response stage is routed to a port whose output holds an
untaken beat, so it covers both ports. ``worder_withheld`` is set when the
head of the write-order queue is a mission fragment whose port has
``w_due_withheld``. The port sets ``w_due_withheld`` with ``wready`` high
and ``wvalid`` low while its disposition queue is not empty and both W
registers are empty, so the oldest granted fragment of the port lacks its
next beat. Beats already in the port, or a newer head without its beat, do
not set it. The stage rooms are the registered ``in_ready`` of the
controller stages in ow_share_req.
``waiting`` of a local responder is its slots full and no answer active,
so every slot waits for earlier responses of its ID or for the W beats of a
refused write.

Under W backpressure the three W registers of a port hold beats of fragments
already granted, so the next head has no W beat of its own (``aw_valid``
low) although its initiator keeps WVALID high. Such a head still holds back
the refill while the controller holds a W beat. The condition on ``w_held``
for the write-order queue and the missing beat keeps an initiator that holds
back W from starving the BIST through the other port, whose beats and heads
then wait behind its granted fragment while the controller's W channel is
empty. A controller may also keep AWREADY low until it has the W beats of
earlier writes, so a full AW stage behind held back W counts as the
initiator's hold. A write head at its ID limit, or refused behind a full
local responder, likewise does not hold back the refill while the W beats
due next are held back (``order_hold``), because the beats of its own
earlier writes may wait in the write-order queue behind that fragment. A
port that leaves R or B untaken stops that controller channel for every
source (section 11), and the controller's request queue then fills, so
``ctrl_untaken`` exempts the heads of both ports. A head at its ID limit, or
behind a full local responder, does not block the BIST in the arbiter
either.

The port's ``wvalid``, ``rready`` and ``bready`` and the controller's
``wready`` reach the refill select through a few gates, alongside the path
of ``wready`` through the W beat gain. ``ctrl_untaken`` adds the route
decode of the registered response head, and ``worder_withheld`` a 2-way
select by the registered queue head. ``w_due_withheld`` is an AND of
``wready``, ``wvalid`` and three flops (disposition queue valid and the two W
register valids). ``order_hold`` is ``worder_withheld`` of the cycle before,
from a flop, and not ``w_held``, so the port's ``wvalid`` takes no second
path into the refill select through the ID limit and local responder terms.
The lag costs the BIST the first idle token of a hold and gives it one in
the cycle the initiator resumes, in which the resumed beat has not yet left
the port. The other terms come from flops or from a compare of the
registered W beat balance.

A BIST grant needs a whole token, which the grant logic reads as a non-zero
integer part of the registered level. When the level is below two tokens and
the BIST read request is eligible on AR, the BIST write request is kept out
of AW arbitration in that cycle, so AW grants a waiting mission fragment
instead. The three outcomes of no, one and two grants are formed ahead of the
grants, which only select one. The block reset and the soft reset clear the
bucket. In offline mode the BIST needs no token and grants spend none, and
only the heads' hold-back limits its grants.

9 Resets
========

While ``rst_n`` is low every valid and ready output is gated low, and every
elastic buffer, queue, count and bit returns to empty or zero. Every port can
transfer in the first cycle after reset.

A ``ctl.soft_reset`` pulse blocks BIST grants in its own cycle, empties both
BIST request stages, clears the token bucket and the stop after a request
outside the windows, and sets ``soft_reset_busy`` from the next. The stages
take no request from the pulse until busy ends. BIST responses are dropped from the pulse
on, and the BIST response registers are not loaded. Busy ends one cycle after
the last BIST ID bit clears. Mission traffic is not affected. Write data of a
BIST write granted before the pulse is already in the write data queue and
still goes to the controller. The block reset clears the held slots, the
drain counts and the violation count, and the soft reset clears none of them.

10 Sizes
========

The sizes are set in ow_share_pkg, ow_pkg and ow_share and are listed in the
table below.

=======================  =====  ============================================
Parameter                Value  Meaning
=======================  =====  ============================================
``WORDER_DEPTH``         16     AW grants whose W beats have not all left
``LOCAL_RESP_DEPTH``     4      local responder slots a port and channel
``OUTSTANDING_W``        6      width of the per-ID counts and drain counts,
                                at most 63 fragments of one ID outstanding
                                a port and channel
``DISPOSE_DEPTH``        4      granted AWs of a port whose W is not taken
``BIST_W_DEPTH``         16     BIST write beats waiting for the W channel, one
                                for each write-order slot
``BALANCE_W``            10     signed W beat balance of a port
``FRAGMENT_BEATS``       2      beats of a full mission fragment
``WINDOWS``              4      active windows and held slots
``BUCKET_W``             12     token bucket level, 0x800 is eight tokens
``BUCKET_FRACTION_W``    8      fraction bits of the bucket level
``SLOTS``                8      slot hits stored with a BIST request
=======================  =====  ============================================

The window unit holds 64 drain counts of six bits (two channels, two ports,
16 IDs), four held slots and a copy of the active set. The BIST request
stages hold two requests a channel, each with eight slot hits. An AR entry
holds a 7-bit ID and a 40-bit address, and an AW entry adds the 576-bit W
beat and check bytes.

11 Limits
=========

The limits of the present design are listed below.

- A port that holds ``rready`` or ``bready`` low stalls that controller
  response channel for every source once the port's output buffer is full.
- A controller response held for a local answer of a write waits until the
  port has delivered the refused burst's W beats.
- A stray R burst is counted once per beat.
- A weight of zero behaves as a weight of one. The registers refuse it.

12 Verification
===============

The unit testbench (``ow_share_tb`` with the cocotb modules ``test_share``,
``test_share_frag`` and ``test_share_win``) drives both mission ports with
its own masters (and, in one test, with cocotbext-axi masters), drives the
BIST port, and answers as a controller that reorders across IDs, interleaves
R beats of different IDs and stalls every channel at random. It checks AXI
same-ID order on every R and B, the fields of every request at the
controller, every W beat against the master's data, and the BIST responses.
The testbench gives the reset map. The window, commit, engine idle and busy
window inputs are taken only when ``windows_driven`` is set. Other tests get
one window over all of rank 3. Their BIST addresses are moved into rank 3 on
the way into ow_share and back out of it on the way to the controller, so
those tests run their BIST traffic in online mode unchanged. Unless a test
drives the busy mask, the window tests mark every window busy while the
engine or the BIST model holds an op.

The checker ``ow_share_chk`` is bound in and carries the handshake, count and
hold-back properties and the wait bound as assertions. For the windows it
recomputes every mission lane against the windows and the held slots, and
asserts that no mission fragment is forwarded into a closed window, that
every refused fragment lies in one, that a BIST grant takes a stage head
inside the BIST set, that no drain count rises outside a commit or exceeds
its forward count, that no commit changes a held window or arrives during a
drain, that each held slot is released by the rule of section 7.4 and, with
a BIST request presented, only when its window is not busy, that the bucket
stays at or below eight tokens and covers the grants of every cycle, that
below two tokens an eligible BIST read keeps the BIST write out of AW
arbitration, and that the refill is held back exactly by the heads of
section 8.

The checker ``ow_share_chk_firewall`` keeps its own held slots, draining
marks and bucket level from the commit pulses, the release rule and the
beats. It records the rank and row of every request taken into a BIST stage
and asserts that each BIST grant takes the oldest, inside the modelled BIST
set of the grant cycle, that a stage never holds more than two requests or
takes one in the soft reset cycle, and that a request in a stage counts as
presented. The checker ``ow_share_chk_stage`` is bound into ow_share_stage.
It asserts that the head stays with its data until taken, that its hits
change only on the activation edge and then as in section 7.6, that the
stage is not ready in the clear cycle or when full, and that it is empty
after the clear.

The tests of ``test_share`` are listed in the table below.

========================  ===================================================
Test                      Case
========================  ===================================================
``pass_through``          online, every burst type, lengths 1 to 64, random
                          IDs, BIST reads and writes mixed in
``offline_drain``         switch to offline with FIXED and WRAP bursts in
                          flight, local and controller R beats of other IDs
                          interleaved at each port, ``mission_drained``, BIST
                          with ``run_active``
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
``grant_hold_back``       offline and online without windows, both ports and
                          the BIST saturating with 1- and 2-beat bursts, four
                          fixed weight pairs, then 300 PORT_WEIGHT changes at
                          random cycles, then the controller's W ready low for
                          60 to 200 cycles at a time, every mission and BIST
                          grant and every BIST refusal against a reference of
                          the arbitration rule with both hold-back sums, a
                          head after a cycle without one starting at one
                          counted cycle, refused heads blocking at 10 and
                          granted at their deadline ahead of the port that
                          goes first, at least one such grant, every head
                          granted by its twelfth counted cycle and taken by
                          the controller within 12 cycles of its wait to the
                          controller port, longest BIST run past a waiting
                          head reported
``bist_streaming``        offline BIST reads, then writes, controller always
                          ready, R after 80 cycles and B after 40
``axi_master_ports``      cocotbext-axi masters on both ports, burst writes
                          and reads of 1 to 4 beats
========================  ===================================================

The window and bucket tests of ``test_share_win`` are listed in the table
below.

==============================  ===================================================
Test                            Case
==============================  ===================================================
``firewall_order``              one window, 120 bursts of IDs 3 and 7 from both
                                ports inside and outside it, DECERR with zero data
                                in per-ID order, VIOL_COUNT per refused fragment,
                                every violation address a refused fragment
``firewall_random_maps``        eight random valid address maps, no window, rank
                                and row of all six decode lanes against the
                                testbench's own decode in every cycle
``commit_mid_write``            a 64-beat write with slow W beats, window committed
                                over its row after three fragments, later
                                fragments refused, their W beats dropped, DECERR
``drain_counts``                mission traffic with 60 to 160 cycles of latency,
                                two commits adding windows, drain end against the
                                fragments forwarded before each commit, then a
                                commit that only removes a window
``hold_release``                window shrunk with BIST reads in flight, BIST write
                                into the held rows granted, mission read of them
                                refused, release only with the engine idle
``hold_per_window``             two held windows, the one not busy released after
                                one cycle while the busy one stays held until its
                                busy bit clears, every hold kept through a soft
                                reset until ``soft_reset_busy`` ends
``bist_outside``                BIST read and write outside the windows, then a
                                BIST read into a draining window, each fatal with
                                ERROR 8 and not forwarded, soft reset recovery
``share_saturated``             share 32, both ports and the BIST saturating, BIST
                                fraction of the data beats in every 4,096-cycle
                                window (steps of 512)
``share_stalled``               as ``share_saturated`` with AR, AW, W, R and B
                                stalled independently (ready or valid 80%, 75%,
                                85%, 80% and 70% of cycles)
``share_unlimited_queue``       as ``share_stalled`` with no controller queue
                                limit, R and B returned in half the cycles, four
                                IDs a port, so the ports sit at their ID limits
``share_untaken_responses``     a port with 80 reads of one ID and RREADY low,
                                BIST writes granted at least 500 times in 2,000
                                cycles
``share_write_backpressure``    share 32, both ports writing only with WVALID
                                always high, bursts of 1 or 2 beats or up to 64,
                                AW, W and B stalled 20% of cycles, BIST fraction
                                as in ``share_saturated``
``share_withheld_write_data``   a port that sends one W beat of a 16-beat WRAP
                                write, granted whole, and holds back the rest
                                while the other port writes at full rate, BIST
                                reads granted at least 500 times in 2,000 cycles
``share_withheld_stage_full``   a port that sends one W beat of a 2-beat WRAP
                                write, granted whole, a controller that takes no
                                AW before the W beats of earlier AWs, the other
                                port's 1-beat writes filling the AW stage, BIST
                                reads granted at least 500 times in 2,000 cycles
``share_untaken_other_port``    a port with 8 reads and RREADY low, the other
                                port saturating AR on 16 IDs with a controller
                                queue of 32, BIST writes granted at least 500
                                times in 2,000 cycles
``share_limit_first_beat``      a 2-beat write at its ID limit with its first W
                                beat in the port and WVALID then low, at most
                                eight BIST reads granted while it waits
``share_local_waiting``         refused reads behind a read of their ID with 900
                                cycles of latency, at most eight BIST reads
                                granted while they wait
``share_worder_sent``           1-beat CPU writes behind an AW stage that the
                                controller takes in a quarter of the cycles, a
                                2-beat TM write with both W beats every 40
                                cycles, no whole-token gain in an idle cycle in
                                which the CPU head holds back the refill and TM
                                owes no W beat
``share_worder_newer_head``     as ``share_worder_sent``, with a 1-beat TM write
                                after each 2-beat one whose W waits 40 cycles,
                                checked while only that newer write lacks W
``share_limit_worder_held``     a 2-beat TM WRAP write granted whole with its
                                first W beat and the second held back, 62 CPU
                                writes of one ID at the controller, a 63rd whose
                                W beat waits behind the TM write and a 64th at
                                the ID limit, BIST reads granted at least 500
                                times in 2,000 cycles
``share_local_worder_held``     a TM write held back as above, a slow CPU write
                                and three refused writes of its ID, a CPU write
                                of that ID whose W beat waits behind the TM
                                write, a refused write in the last local slot
                                and one more refused write waiting, BIST reads
                                granted at least 500 times in 2,000 cycles
``bucket_wait_bound``           BIST saturating at share 255 and 32, three weight
                                pairs, longest grant wait
``window_moves``                twelve commits that move, shrink, remove and add
                                windows under mission and BIST traffic, the BIST
                                stopped when a hold blocks a commit
``hold_after_soft_reset``       soft reset with 37 BIST writes at the controller,
                                the removed window held until they return, a
                                mission write to it refused before and forwarded
                                after the release
``bist_back_to_back``           share 255, no mission traffic, BIST reads then
                                writes at least 0.9 grants a cycle on one channel
``stage_commit_remap``          a BIST read taken on the activation edge of a set
                                that moves its window, and one waiting in the stage
                                across a commit, both granted with no fatal
``stage_outside``               a head outside the BIST set with an inside request
                                behind it, fatal with ERROR 8, neither sent,
                                presented until the soft reset empties the stage
``stage_soft_reset_full``       soft reset with the stage full and a fifth read
                                offered in the pulse cycle, the staged reads never
                                sent, the fifth not taken
==============================  ===================================================

The BIST fraction and the longest grant waits of these tests, measured by
the runner of ``make test`` (``dv/run.py``) on the share tests with seed 1,
are listed in the table below. Waits are in counted cycles of the interface
specification, section 10.3.

============================  ================  =====  ======  =====  ======
Test                          BIST fraction     TM AR  CPU AR  TM AW  CPU AW
============================  ================  =====  ======  =====  ======
``share_saturated``           12.48% to 12.52%  2      2       2      2
``share_stalled``             12.46% to 12.56%  4      4       4      4
``share_unlimited_queue``     11.91% to 13.11%  3      3       3      3
``share_write_backpressure``  12.46% to 12.55%  none   none    3      2
``bucket_wait_bound``         not measured      11     11      11     11
============================  ================  =====  ======  =====  ======

In the same run ``bist_back_to_back`` gave 0.997 BIST AR grants a cycle and
0.999 BIST AW grants a cycle, and ``share_untaken_responses`` gave 1,070
BIST writes in 2,000 cycles. ``share_withheld_write_data`` gave 1,074 BIST
reads, ``share_withheld_stage_full`` 1,073 BIST reads and
``share_untaken_other_port`` 1,070 BIST writes in 2,000 cycles.
``share_local_waiting`` granted 3 BIST reads while the refused reads waited.
Run alone, ``share_limit_first_beat`` granted 8 BIST reads in 600 cycles.
Run by the same runner on their own, ``share_limit_worder_held`` and
``share_local_worder_held`` each gave 1,071 BIST reads in 2,000 cycles.

In ``drain_counts`` the drains ended 3 cycles after the controller
returned the last fragment forwarded before the commit.

The longest grant waits of ``test_share`` measured in the same run are listed in the table below. Heads held by a full local responder
queue are left out of the count.

========================  =====  ======  =====  ======
Test                      TM AR  CPU AR  TM AW  CPU AW
========================  =====  ======  =====  ======
``grant_wait_bound``      8      8       7      7
``delayed_write_data``    none   3       2      2
========================  =====  ======  =====  ======

The traffic manager sends no reads in ``delayed_write_data``.

The figures of ``grant_hold_back`` on the present RTL come from the test as
``make test`` runs it, by the same runner on the simulator with seed 1. A
run of the share list on Verilator gave the same figures. They are listed in
the table below. A run is a series of BIST grants on one channel while a
mission head waits. The longest wait and the longest wait to the controller
port are in counted cycles of the interface specification, section 10.3,
the first including the cycle that counts as the first of a head's wait.
A deadline grant goes to a refused head at its deadline ahead of the port
that goes first.

=======  ==============  ======  ======  =======  ==========  ========  ============
Mode     Phase           Run on  Run on  Longest  Longest     Deadline  Write-order
                         AR      AW      wait     wait to     grants    queue full
                                                  controller
=======  ==============  ======  ======  =======  ==========  ========  ============
offline  fixed weights   9       9       10       none        245       1,259 cycles
offline  weight changes  9       9       10       none        116       0 cycles
offline  W ready low     9       8       10       none        15        1,876 cycles
online   fixed weights   10      15      11       12          0         1,402 cycles
online   weight changes  10      13      11       12          0         136 cycles
online   W ready low     10      11      11       12          0         1,761 cycles
=======  ==============  ======  ======  =======  ==========  ========  ============

The longest wait was the same on AR and AW and at both ports, and so was the
longest wait to the controller port. Offline every head is refused, so all
376 deadline grants came from the offline phases, and online, where every
head is forwarded, the wait to the controller port alone held the BIST back
in 214 cycles. Of the 300 weight changes in each mode, 148 offline and 100
online found the AR balance outside 0 and 1, and 138 and 127 the AW balance.
No head was held by its ID limit or by a full local responder in the run, so
the test does not exercise the rule that such a head does not hold back the
BIST.

The bucket proof (tasks prove and pdr), the firewall proof, the four
wait_arb and six route_merge tasks of the ``formal`` target and the bounded
wait and route proofs pass on the present RTL. The wait bound with windows
and online BIST grants passes to its depth of 22 cycles (``make
formal-online``).

``make synth`` of the whole ow_top gave a worst setup slack of 836 ps at the
slow corner before placement, on a path from the address map register to a
drain count of the window unit. ``make pnr UNIT=ow_share``
synthesizes the unit alone, both BIST request stages included, and lays it
out at 320 MHz.
Its slacks after routing are listed in Owerri-MBIST, section 1.3. The BIST
ready is taken from the stage's registered ready, and the BIST lane's
decode, compare and remap end in the stage.
