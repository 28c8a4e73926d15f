.. ===========================================================================
.. verification_mission.rst : top-level mission, register and reset tests
.. ===========================================================================

===============================================
Owerri-MBIST top-level mission and reset tests
===============================================

1 Testbench
===========

These tests run ``ow_top`` in cocotb with no wrapper. Each mission port is
driven by a cocotbext-axi ``AxiMaster``, APB by the cocotbext-apb master of
the top-level environment, and the controller port by the Python controller
model of the top-level BIST testbench. Expected values come from the
Owerri-MBIST interface specification and from the checkers below, which see
only the ports of ``ow_top``. No expected value is taken from the RTL.

A single sampler reads every handshake of the three AXI ports on each rising
clock edge and passes the cycle to the checkers in a fixed order. The checkers
are listed in the table below.

=======================  =======================================================
Checker                  Checks
=======================  =======================================================
``MissionPortChecker``   Per port, the R and B answers of each ID arrive in
                         request order, every request gets exactly one complete
                         answer (one B, or ``len``\ +1 R beats with ``rlast``
                         on the last), no answer arrives with nothing
                         outstanding, and B never precedes the last W beat
``ForwardChecker``       Each mission burst is cut into the fragments of the
                         interface specification (section 10.5). Every
                         controller request of source 1 or 2 must be the next
                         open fragment of its port and channel in burst order,
                         with every field equal and the upper local ID bits and
                         the raw flag zero. A fragment passed over by a later
                         one, or still open when its burst is answered, was
                         refused and must be answered with SLVERR or DECERR
                         and zero read data. A forwarded fragment returns
                         exactly the controller's data and responses, W beats
                         pass unchanged with ``wuser`` zero and ``wlast`` on the
                         fragment's last beat, and the B of a write carries the
                         highest code of its fragments
``FirewallScoreboard``   Closed windows rebuilt from the APB writes and the
                         WINDOW_STATUS reads on the APB pins. Errors are a
                         forwarded mission fragment taken after its window was
                         surely active and before its old version could be
                         released, a refused fragment that no window could
                         hold, a refusal in online or diagnostic mode other
                         than DECERR, a BIST request that no window of the
                         BIST set could admit, a BIST request into a new
                         window before the last answer of the fragments surely
                         in its drain, and a WINDOW_STATUS read with no pending
                         set whose active bits differ from the last commit
``ShareMonitor``         BIST and total data beats (W accepted, R returned) on
                         the controller port, each W beat given to the source
                         of its AW, and the lowest and highest BIST fraction
                         over every 4,096-cycle window of a span
``WaitMonitor``          Longest counted wait of a mission request, two ways
                         (section 2.2), with the bound of 12 cycles
``MissionMemory``        Reference bytes from completed mission writes, compared
                         with returned read data and, at the end of a test,
                         with the controller model's memory
``ResetChecker``         Valid and ready outputs during a block reset and in the
                         first cycles after it (section 2.3)
``ApbWatch``             Wait states, PSLVERR and read data of each APB access
=======================  =======================================================

``ApbWatch`` is in ``dv/tests/test_top_regs.py`` with the register tests,
the firewall scoreboard and its APB monitor are in ``dv/models/scoreboards.py``
with a self-check of ten worked cases (``python3 dv/models/scoreboards.py``),
and the other checkers are in ``dv/models/axi_checkers.py``. The mission
tests are in ``dv/tests/test_top_mission.py`` and the reset tests in
``dv/tests/test_top_reset.py``.

2 Checking rules
================

2.1 Traffic
-----------

Random mission traffic comes from workers, each with one burst in flight and
its own 4 KB pages, so a read and a write never meet on one address and the
reference memory is exact. Workers of one port draw from a small set of IDs,
which puts several bursts of one ID in flight together. Bursts are INCR with
sizes of 1 to 64 bytes, unaligned starts and up to 64 beats within a 4 KB page,
WRAP of 2, 4, 8 or 16 beats with a wrap container of at least 64 bytes, and
FIXED of up to 16 full-width beats. Narrower WRAP and FIXED bursts are left
out because the master model places their strobes on the wrong byte lanes.
Cache, protection and QoS fields are random, and lock is always normal.

Saturation runs queue 100 short INCR bursts on each port at once, so each
port always has a request at its head.

2.2 Wait bound
--------------

The Owerri-MBIST interface specification (section 10.3) counts only cycles
in which the controller's ready is high and, for AW, the write-order queue has
room. The queue cannot be seen at the ports, so its fill count is read from
the block. So are the room of each port's local responders, the window commit
pulse and whether the block is offline, for the two rules given below. Two
waits are measured on each port and channel, and both are held to 12
cycles.

- The port wait counts cycles in which the request is valid and not ready at
  the mission port. For AW a cycle counts only when every earlier burst of
  the port has all its W beats and a W beat of this burst is valid at the port
  or has been taken. Behind earlier bursts that still have fragments to send,
  a cycle counts only when it counts for the fragment at the head, the bound
  is 12 cycles for each such fragment, and the wait does not enter the
  longest port wait. A cycle in which the port's local responder of the
  channel is full does not count, because the ports do not show which
  fragments will be refused, and a refused fragment counts only cycles with
  room in that responder.
- The head wait counts, for the oldest fragment of a port and channel that
  has not yet appeared on ``ddr_axi``, the cycles until it appears there. For
  AW a cycle counts only after the port has taken a W beat of the fragment. A
  cycle in which 63 fragments of the fragment's ID and channel have reached
  the controller without their answer is not counted. That count never
  exceeds the port's own, so the measured wait is never shorter than the
  specified one. A fragment answered locally is taken by the responder at a
  cycle that cannot be seen, so its head wait is not judged. A window commit
  or a change into or out of offline mode can turn a waiting fragment from
  refused to forwarded, and its wait at the controller port then starts
  again (interface specification, section 10.3). The ports do not show which
  heads it turned, so the head wait of every fragment starts again in the
  cycle after a commit pulse or such a mode change.

2.3 Resets
----------

A cycle is in reset when ``rst_n`` is low during it. In every such cycle each
valid and ready output of both mission ports and of the controller port, and
``apb_pready`` and ``irq``, must be low. In the first cycle with ``rst_n``
high, ``awready``, ``wready`` and ``arready`` of both mission ports and
``rready`` and ``bready`` of the controller port must be high. The masters
can present a request only one cycle later, and every AW, W and AR channel of
both ports must then take it. An APB read of ``ID`` issued as the reset ends
must return the block identifier.

The controller model and both masters are held in reset together with the
block. Bursts open at the reset are dropped by all parties, so the reference
memory starts again after it.

A BIST soft reset leaves the mission ports running, so mission traffic is
kept live across it and must pass every check of section 2.1. It ends for the
BIST when ``STATUS.SRST_BUSY`` reads zero, and the next APB access is then a
START, which must be accepted. STATUS is read one cycle after the
``CTRL.SOFT_RESET`` write completes, because the registered APB response can
still carry the state from before the reset.

2.4 Modes
---------

The BIST runs of the tests of ``dv/lists/top-mission.tests`` are offline,
and the online and diagnostic runs are in the tests of section 5. A mission
fragment is judged by the mode and the closed windows in force at its grant
(Owerri-MBIST interface specification, section 7.5). A mission request is
judged by the mode in which it was taken and
answered. When it is taken more than two cycles after a MODE write and
answered before the next one, it must be forwarded in online mode, and in
offline mode it must be answered by the block with SLVERR and never reach the
controller. The first two cycles are left out because the delay from the
register to the ports is not specified. Requests that span a MODE write are
held only to the checks of section 2.1.

3 Tests
=======

Each test is one line of ``dv/lists/top-mission.tests`` and runs on fixed
seeds. The seed of a line moves every random stream of a mission or reset
test. The random traffic test is listed again with seeds 2 and 3, and the
same-ID and block reset tests with seed 2 (suffix ``_s2`` or ``_s3``). The
register tests are listed in the table below.

==============================  ==================================================
Test                            Stimulus and checks
==============================  ==================================================
top_regs_reset_values           Every register with a defined reset value,
                                reads of the write-only and undefined registers
                                without PSLVERR, ``irq`` low
top_regs_read_write_fields      All-ones, zero and random writes to every
                                writable register, read back through its field
                                mask, MODE 0 to 2 and every legal port weight.
                                PSLVERR with no effect for writes to read-only
                                registers, accesses outside the map, MODE 3 and
                                weights of 0 or above 4
top_regs_unmapped_fmap_set      PSLVERR for reads and writes of addresses in the
                                failure map address set that hold no register
top_regs_program_store          64 random instructions written and read back
top_regs_map_check              In offline mode, START refused for each map rule
                                (select below 6 or above 39, equal selects, rank
                                or row select below 12) with ERROR 6, not busy
                                and IRQ MAP_ERROR, then cleared by W1C. A legal
                                map other than the reset map runs to done
top_regs_irq_level              ``irq`` against ``IRQ_STATUS & IRQ_ENABLE`` for
                                several enables, W1C with zeros and with other
                                bits, DONE after an offline run
top_regs_locked_while_busy      ABORT while idle has no effect. Every locked
                                register and program word refuses a write while a
                                PAUSE runs, unlocked ones take it, START is
                                refused, and ABORT ends in aborted with DONE
top_regs_start_srst_busy        Soft reset with a BIST read held at the
                                controller gives idle and SRST_BUSY, START is
                                refused, the late read is not counted as stray or
                                read, and START works once SRST_BUSY clears
top_regs_status_after_command   The STATUS read right after a START write shows
                                BUSY, two accesses later STATE is waiting or
                                running, and the first STATUS read after
                                SOFT_RESET with a BIST read held shows SRST_BUSY
top_regs_window_registers       Shadow window registers read back, stay inactive
                                until WINDOW_COMMIT, and WINDOW_STATUS follows
                                the commit of two windows and of none
top_regs_start_map_refusals     START in online and diagnostic mode gets PSLVERR
                                and has no effect, with the reset map and with an
                                illegal one (no ERROR, no IRQ). MAP is writable
                                with a window valid only in the shadow copy,
                                refused with PSLVERR and unchanged while window
                                0 is active and until its removal is committed,
                                and writable again after that
==============================  ==================================================

The mission and reset tests are listed in the table below.

============================  ==================================================
Test                          Stimulus and checks
============================  ==================================================
top_mission_online_random     BIST idle in online mode, random bursts and
                              backpressure on both ports, controller with
                              latency, stalls, reordering and R interleaving.
                              Every burst must be forwarded, and the run must
                              show interleaved R beats, answers out of request
                              order across IDs and two or more bursts of one ID
top_mission_same_id           Six workers a port on two IDs with long read
                              latency
top_mission_offline_switch    Controller answers held, MODE set to offline,
                              bursts queued on the IDs still open. START shows
                              STATE 1 with no BIST request until the answers
                              are released, then 2 and done, and the first BIST
                              request follows the last mission answer. Every
                              burst taken after the switch gets SLVERR, and at
                              least one is answered behind an open forwarded
                              burst of its ID
top_mission_ctrl_errors       Random SLVERR and address-keyed DECERR from the
                              controller on forwarded mission bursts in online
                              mode. MODE is then set to offline with the
                              traffic running and a BIST read loop is started,
                              with SLVERR and DECERR from the controller on
                              some BIST reads. The first BIST request follows
                              the controller's answer to every forwarded burst,
                              refused bursts get SLVERR among the BIST reads,
                              READ_ERR_COUNT equals the BIST read errors seen
                              at the controller port, and the traffic is
                              forwarded again after the run
top_mission_stray             Stray R and B on sources 0 to 3 with the BIST
                              idle, counted in STRAY_COUNT, never seen at a
                              mission port, and giving STATE fatal, ERROR 7 and
                              IRQ FATAL. One stray a source during an offline
                              PAUSE run gives the same and one count, left by
                              soft reset
top_mission_late_w            The traffic manager sends six AWs and holds their
                              W beats for 800 cycles while the CPU port writes.
                              At least ten CPU writes must finish meanwhile
top_mission_wait_bound        Both ports saturated with weights (1,1), (4,4),
                              (1,4), (4,1), (2,3) and (3,2), then at (4,4)
                              with the controller's AR and AW ready low 40% of
                              the time
top_mission_offline_wait      Both ports saturated at weights (1,1), (4,4) and
                              (4,1) during an offline read-write loop walked
                              row fastest. Every burst is refused with SLVERR
                              and the port wait is held to the bound
top_mission_window_refusals   Window 0 active, a third of the bursts of both
                              ports on ID 5 inside it. Those get DECERR in
                              request order among forwarded ones, VIOL_COUNT
                              and VIOL_ADDR follow, IRQ VIOLATION is raised
top_reset_block_mid_traffic   Block reset in a cycle with refused mission
                              bursts open at both ports and BIST reads and
                              writes open at the controller, during an offline
                              read-write loop walked row fastest. The checks of
                              section 2.3, registers at reset values, then
                              fresh traffic in online mode
top_reset_block_one_cycle     Six offline read-write loops under mission
                              traffic, each ended by a block reset of one
                              cycle in the first cycle with a mission fragment
                              head waiting for its grant, from 1 to 400 cycles
                              after the traffic starts. Then a reset of one
                              cycle at the pulse of a commit that adds window
                              0. STATE idle after each, WINDOW_STATUS zero,
                              registers at reset values, then fresh traffic
top_reset_soft_under_traffic  Soft reset with the BIST idle and forwarded
                              traffic running, which must go on unchanged.
                              Then two soft resets of an offline read-write
                              loop with BIST reads and writes open and mission
                              bursts being refused. STATE idle, no BIST request
                              after the first and no stray or read count, the
                              second with the controller's R and B held so that
                              SRST_BUSY is set and START refused. START as the
                              first access once SRST_BUSY clears, and online
                              traffic forwarded after the run
============================  ==================================================

Every mission test also ends with every request answered, every controller
request answered, and the controller memory equal to the reference bytes.

4 Results
=========

The results below come from the lines of ``dv/lists/top-mission.tests``,
which ``make test`` runs on the simulator, with seed 1. The longest counted
waits of top_mission_wait_bound and top_mission_offline_wait are listed in the
table below, in cycles, over both ports and both channels. A refused request
is taken by the local responder at a cycle that cannot be seen, so the head
wait of the offline cases is not judged.

=============================  =========  ===========
Case                           Port wait  Head wait
=============================  =========  ===========
weights (1,1)                  1          3
weights (4,4)                  4          6
weights (1,4) and (4,1)        4          5
weights (2,3) and (3,2)        3          4
(4,4) with stalls              6          5
offline run, weights (1,1)     4          not judged
offline run, weights (4,4)     9          not judged
offline run, weights (4,1)     9          not judged
=============================  =========  ===========

5 Online and diagnostic tests
=============================

The tests of ``dv/lists/top-online.tests`` (module ``test_top_online``) are
listed in the table below. The share cases cap the controller at 32 open
reads and 32 open writes, as a controller's command queue does. The two
slow-return cases leave the queue unbounded, so that every mission ID reaches
its outstanding limit, and check that a head held there waits for the bucket.

================================  ==================================================
Test                              Stimulus and checks
================================  ==================================================
top_online_share_*                MODE online, window 0 over rows 0 to 255 of rank
                                  0, March C- looping over 16 rows of every bank
                                  walked bank group fastest, SHARE 32, both ports
                                  saturated outside the window by INCR bursts of 1,
                                  4, 16 or 256 beats (reads, writes, or both). After
                                  a settling window of 4,096 cycles, the BIST share
                                  of every 4,096-cycle window over three windows lies
                                  from 11.5% to 13.5%. ``_stalls`` stalls AR, AW, W,
                                  R and B 20% each, ``_ar_r_stalls`` AR and R
top_online_share_column_walk      As above with March C- walked column fastest. The
                                  figure is printed and not judged
top_online_wait_online            Both ports flooded at weights (1,1), (4,4), (1,4)
                                  and (4,1), bursts of up to 64 beats, AR and AW
                                  stalled 40%, beside an online March C- run
top_online_wait_diagnostic        The same beside a diagnostic run of one element
top_online_wait_share_top         The online case at SHARE 255
top_online_firewall_random        Random windows in ranks 0 and 1, 14 commits, some
                                  while a set drains or is pending, some changing
                                  the BIST window, random INCR, FIXED and WRAP
                                  traffic from six workers, a March C- run in window
                                  0 restarted after a window change or an ABORT. The
                                  firewall scoreboard, VIOL_COUNT equal to the
                                  refused fragments, VIOL_ADDR one that can have
                                  been refused first, IRQ VIOLATION
top_online_commit_map_check       A row select at AXI bit 11 written with no window
                                  active, then a commit of a valid window: PSLVERR,
                                  IRQ MAP_ERROR, no window active or pending, a
                                  burst from row 100 into row 101 forwarded
top_online_commit_mid_burst       A commit over the rows of a 16-beat and a 256-beat
                                  write and read with the first fragments granted:
                                  those are forwarded and the rest refused, one B
                                  with DECERR, OKAY then DECERR R beats with
                                  ``rlast`` on the last only
top_online_share_slow_reads       As the share cases, with no controller queue limit,
                                  R and B after 550 to 650 cycles, one ID a feeder
                                  and bursts of 16 and 256 beats, so mission heads
                                  wait at their ID limit while R and W have idle
                                  cycles. The BIST loops a read-only element, which
                                  its 128 read trackers keep supplied at this latency
top_online_share_slow_writes      The same with a write-only element and mission
                                  reads only, because 64 open BIST writes at this
                                  latency cannot take 1/8 of a busy W channel
top_online_share_pushback_1       Both ports writing INCR bursts of 1 to 256 beats
                                  at random port weights, the controller holding
                                  AWREADY, WREADY and BVALID low in 20% of cycles
                                  each. Window 0 over 64 rows, March C- over 32 rows
                                  walked bank group fastest, SHARE 32. Every
                                  4,096-cycle window from START, the first included,
                                  lies from 11.5% to 13.5%
top_online_share_pushback_2       The same with another seed
top_online_share_w_gaps           As the pushback cases with a controller that
                                  accepts every cycle and both initiators holding
                                  WVALID low for 200 to 400 cycles at a time. Only
                                  the lower bound of 11.5% is judged. The BIST must
                                  also take at least 10% of the cycles of every
                                  stretch of 100 cycles or more with no mission data
                                  beat and no mission W beat owed to the controller
top_online_share_slow_w           Both ports reading and writing INCR bursts of one
                                  beat (25%), two beats (25%), 3 to 16 beats (45%)
                                  and 17 to 256 beats (5%), 16 IDs and 16 bursts
                                  open per port and channel, at weights (4,4). The
                                  controller takes at most 32 reads and 32 writes,
                                  returns R after 20 to 60 cycles and B after 10 to
                                  30, and raises WREADY in 30% of cycles at random.
                                  Window 0 over 64 rows, March C- looping over 32
                                  rows, every bank and columns 0 to 3, walked bank
                                  group fastest, SHARE 32. Every 4,096-cycle window
                                  of 22,000 cycles from START, the first included,
                                  lies from 11.5% to 13.5%, and every mission wait
                                  holds its bound. The share of each channel and the
                                  longest waits are printed
top_online_share_slow_w_weights   The same at weights (1,3)
top_online_share_slow_w_uneven    The same at weights (1,4)
top_online_share_slow_r           As top_online_share_slow_w with a read-only
                                  element of one r0 looped over the same range, and
                                  a controller that presents due R beats in 30% of
                                  cycles at random and keeps WREADY high
top_online_share_slow_r_uneven    The same at weights (4,1)
top_online_share_slow_r_2_1       The same at weights (2,1), and likewise
                                  top_online_share_slow_r_1_2 (1,2),
                                  top_online_share_slow_r_3_1 (3,1),
                                  top_online_share_slow_r_1_4 (1,4) and
                                  top_online_share_slow_r_4_2 (4,2, seed 2)
top_online_share_slow_ar          As top_online_share_slow_r with ARREADY high in
                                  30% of cycles and R beats presented as soon as due
top_online_share_slow_ar_4_1      The same at weights (4,1), and likewise
                                  top_online_share_slow_ar_1_4 (1,4) and
                                  top_online_share_slow_ar_3_1 (3,1, seed 3)
top_online_share_slow_aw_4_1      As top_online_share_slow_w with a write-only
                                  element of one w0 looped over the same range,
                                  AWREADY high in 30% of the cycles in which the
                                  controller has room and WREADY always high, at
                                  weights (4,1), and likewise
                                  top_online_share_slow_aw_1_4 (1,4)
top_online_share_slow_b_4_1       As top_online_share_slow_aw_4_1 with AWREADY
                                  high while the controller has room and due B
                                  responses presented in 30% of cycles, at weights
                                  (4,1), and likewise top_online_share_slow_b_1_4
                                  (1,4)
top_online_diag_full_rate         MODE diagnostic, SHARE 255, no mission traffic,
                                  streaming controller. A write-only and then a
                                  read-only element over 4,096 steps (two rows of
                                  every bank and column) each loop until ABORT. The
                                  rate is the number of accepted AW (or AR) of the
                                  BIST in the 4,096 cycles that start 256 cycles
                                  after its first accepted request, and must be at
                                  least 0.9. The window holds one fence of the
                                  write loop. Every address of the range must hold
                                  the written data, and the read loop must end with
                                  no fail and READ_COUNT equal to the BIST reads
                                  returned
================================  ==================================================

The window tests of ``dv/lists/top-window.tests`` (module ``test_top_window``)
that check the release of held windows are listed in the table below.

==============================  ==================================================
Test                            Stimulus and checks
==============================  ==================================================
top_window_released_one_by_one  A diagnostic read-write loop in window 0 while
                                window 1, not in use, is moved twice. Each commit
                                is written with no drain in progress and followed
                                by WINDOW_STATUS reads on the pins every two
                                cycles, the first commit's reads on even edges
                                from it and the second's on odd ones. The set must
                                be active, pending must show only in the cycle
                                after the commit, and window 1 must show held in
                                exactly one read over both commits (one cycle, as
                                the reads of the two commits fall on opposite
                                edges), with one cycle of tolerance for the read
                                path. Mission writes and reads of window 1's old
                                rows must then pass with their data, the loop
                                keeps running, and window 0 refuses its rows
                                before, during and after
top_window_change_slow_b        An online March C- in window 0 with B after 500
                                to 700 cycles. Window 0 is shrunk with BIST
                                writes open while both ports probe an old row
                                one access at a time. The run must stop with
                                ERROR 9, and the probes must meet the release
                                rule below
top_window_diag_read_only       The read-only diagnostic loop also moves window 1,
                                which is not in use, twice. Its old rows must
                                pass during the loop and the second move must not
                                stay pending
==============================  ==================================================

The release of a held window is judged from the probes of its old rows
taken after the commit (Owerri-MBIST interface specification, section 7.5,
rule 2). The reference cycle is the one in which the last response of the
window's ops is taken from the controller, or the first cycle in which the
irq pin shows the end of the run, whichever is later. IRQ_ENABLE holds DONE
and PROG_ERROR only, and the pin can follow STATE by one cycle, which the
check allows. A probe is an error when it is forwarded with its controller
valid before that last response, or refused although it was taken from its
initiator eight or more cycles after the reference cycle. Refused probes must
be answered with DECERR and forwarded ones with OKAY, and at least three
probes must fall on each side. After a soft reset the last response alone is
the reference. Each test prints the release delay as two bounds, one cycle
past the acceptance of the last refused probe and the controller valid of the
first forwarded one, both counted from the last response.

Most tests in the table below turn the counterexamples of the window
hand-over model (``model/ow_window.m``) into runs of ``ow_top``. Each
counterexample was found with one rule of the model removed, so its test
keeps that rule. The two tests named running are the same removals made
while STATE is running. Row A
is row 200 and row B row 201 of rank 0. Window 1 covers row A alone, the
element writes one address of it, SHARE is 255, and four probes on both ports
read row A one access at a time. A window change is checked both while STATE
is running and while it is stopping after END. To keep STATE running while
the write is owed, window 0 covers row B and a second element writes it, so
its fenced start waits for the B of the first write. STATUS is read before
every commit, and a test whose STATE there is not the one it needs fails.

==============================  ==================================================
Test                            Stimulus and checks
==============================  ==================================================
top_window_abort_op_presented   The controller's AW ready is held low. Once the
                                BIST AW is seen at the controller port, ABORT is
                                written and window 1 removed. Window 1 must read
                                held while AW is held, the write must be granted
                                with no fatal stop, and the run must end aborted
top_window_remove_op_presented  The same without ABORT, with the commit written
                                as soon as the AW is seen. STATE must be stopping
                                with no error before and after the commit, and
                                the run must end done
top_window_remove_op_waiting    The same with the AW held for eight cycles
                                before the commit
top_window_remove_op_running    The same with the element over row B after the
                                write. STATE must be running before the commit,
                                the removal must stop the run with ERROR 9 (STATE
                                stopping), the run must end in program error, and
                                the write to row B must never be issued
top_window_soft_reset_held      The B of the write is held, window 1 removed
                                while STATE is stopping (no error) and
                                SOFT_RESET written. SRST_BUSY and the hold of
                                window 1 must read set until the B returns and
                                clear by eight cycles after it, and STRAY_COUNT
                                must not change
top_window_soft_reset_running   The same with the element over row B, so STATE
                                is running at the removal and must show ERROR 9
top_window_fenced_start_held    The layout of top_window_remove_op_running with
                                the B of the first write held and window 1
                                removed 40 cycles later. No write to row B may
                                precede that B, and the run must stop with
                                ERROR 9 and window 1 held
top_window_diag_other_window    MODE diagnostic, a loop of one write and one read
                                of row A in window 0, R and B after 30 cycles.
                                Window 1 over row B is removed and restored 20
                                cycles later, twice, each commit read back on the
                                pins as in top_window_released_one_by_one. Every
                                set must be active by the last read, the hold must
                                show in exactly one read over the two removals,
                                the loop keeps running, and the probes of row B
                                must be refused while window 1 is valid or held
                                and forwarded while it is removed, with a cycle of
                                tolerance at each end
==============================  ==================================================

The figures measured by these tests with seed 1 on the lines of
``dv/lists/top-online.tests``, which ``make test`` runs, are listed in the
table below.

======================================  ======================  ==============
Measurement                             Figure                  Target
======================================  ======================  ==============
Diagnostic write-only loop rate         0.987 bursts a cycle    at least 0.9
Diagnostic read-only loop rate          0.998 bursts a cycle    at least 0.9
BIST share, slow return, BIST reads     12.16% to 12.83%        11.5% to 13.5%
BIST share, slow return, BIST writes    12.44% to 12.56%        11.5% to 13.5%
======================================  ======================  ==============

The 30 window tests of 20 December passed with the simulator on the RTL of
that day, and the eight in the table below and top_window_diag_other_window
also passed with Verilator. The whole list, now 38 tests, passed on Verilator
on the present RTL under ``make coverage``. The release delays that the
probes bound, taken in the runs of 20 December and not again, are listed in
the table below, in cycles after the last
response of the held window's ops. They were the same on both simulators. The
irq pin showed the end of the run seven cycles after the last response in
every run that ended on its own, so the forwarding check of those runs applied
from 15 cycles after it.

==============================  ===========  ===========
Test                            Lower bound  Upper bound
==============================  ===========  ===========
top_window_change_slow_b        2            7
top_window_abort_op_presented   0            8
top_window_remove_op_presented  4            7
top_window_remove_op_waiting    4            14
top_window_remove_op_running    4            14
top_window_soft_reset_held      0            9
top_window_soft_reset_running   0            9
top_window_fenced_start_held    0            10
==============================  ===========  ===========

A lower bound of 0 means that no probe taken after the last response was
refused.

6 Not covered
=============

The following are not checked by these tests.

- The write-order queue fill, which the wait monitor reads from the block
  and does not check, and answers of the local responder not taken by the
  initiator (the masters take every answer at once, so none is held).
- The first 4,096 cycles after START in the share tests other than
  top_online_share_pushback_1, top_online_share_pushback_2,
  top_online_share_w_gaps and the six top_online_share_slow_w, _w_weights,
  _w_uneven, _r, _r_uneven and _ar cases, which are printed but not judged.
  Those nine judge every window from START.
- Wait states of failure map reads under a log write.
- Exclusive accesses (``awlock`` and ``arlock`` set).
- The cycle of a held window's release, which the ports show only within
  bounds. A mission fragment is granted between its acceptance at the port and
  its valid at the controller, and WINDOW_STATUS can be read only every second
  cycle.
- The cycle in which a run ends, which is taken from the irq pin and can
  follow STATE by one cycle.
