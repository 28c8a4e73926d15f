.. ===========================================================================
.. known_issues.rst : failing tests, missed targets, features not built
.. ===========================================================================

============
Known issues
============

1 List
======

Every failing test, missed target, feature not yet built and known weakness
of the two blocks is listed below with its reason, the BIST in section 2 and
the PHY training block in section 3. The test runner reads the rows of kind
``test`` in both tables. Such a test still runs in ``make test`` and is
reported as a known issue, so it does not fail the run, and a listed test
that starts to pass is reported as well.

2 BIST block
============

The rows of the BIST block, ``ow_top``, are listed in the table below.

========  ==================================  ==================================================
Kind      Item                                Reason
========  ==================================  ==================================================
test      issue_mixed_column                  A read-then-write element walked with the column fastest runs about 0.017 steps a cycle, below the budget of 0.9 bursts a cycle for mixed elements (Owerri-MBIST architecture, section 3.3). The same-row order that catches coupling between columns of one row makes each step wait for the previous step's write, so the rate is one step per read and write round trip. Walked with the row fastest, the same element runs 1.085 bursts a cycle (issue_mixed_stream).
weakness  Shared response channels            A mission port that holds RREADY or BREADY low stalls that response channel of the controller for every source once its output buffer is full, BIST responses included.
weakness  Write response behind local answer  A controller B held behind a refused write's local answer waits until the port has delivered that write's W beats.
weakness  Two dead lanes                      Two dead lanes stuck at opposite values fail every read in complementary passes, which takes every column and row over its threshold, so a cell fault in the same run is classified as column (one miss in 200 fault sets of top_diag_score).
weakness  RAM collisions                      The RAM wrappers return the old data on a read and write of one address in one cycle. This is the behaviour of the project's own macro models, and the Liberty files state no collision rule.
target    Share beside a very slow channel    With PORT_WEIGHT 4 and 1 the port of weight 1 waits through four grants of the other for each of its own, and the wait bound leaves the BIST at most seven grants in every twelve on a channel where every counted cycle carries one (interface specification, section 10.5). The BIST therefore reaches 11.5% of all data beats only while the slowed channel carries about a fifth of them or more (7/12 of a fifth). With R presented in 30% of cycles beside a full-rate W the channel carries about 23% and the target is met (top_online_share_slow_r_uneven, 12.19% and up, ``make test``). With R in 20% of cycles it carries about a sixth, and no arbiter that keeps the 4 to 1 ratio and the bound of 12 can give the BIST more than about 9.7%. This is a conflict between the wait bound, weighted round robin and the sharing target, found by reasoning and not run.
weakness  Bursts sent whole                   FIXED and WRAP bursts and locked bursts are sent to the controller whole, so one grant carries all their beats. With PORT_WEIGHT 4 and 1 and the traffic manager saturating a slow channel with 16-beat WRAP bursts, the wait bound leaves the BIST at most 7 beats in every 72 of that channel, about 9.7% of the beats, below the sharing target. Found by reasoning, not run. The share tests use INCR bursts only.
weakness  Non-modifiable bursts split         Every INCR burst of more than one beat with ``lock`` clear is cut into one-beat fragments whatever its AxCACHE. AXI4 allows an interconnect to split a non-modifiable transaction (AxCACHE[1] clear) only when it is an INCR burst of more than 16 beats, so a non-modifiable INCR burst of 2 to 16 beats reaches the controller as several transactions. The interface specification, section 10.5, states the cut, and section 2.3 passes the other fields unchanged. Found by reasoning, not run.
weakness  Mission beats per open request      Each mission beat is a controller request of its own. A controller that holds few requests open therefore carries fewer mission beats than with longer requests. Against the test controller's limit of 32 open reads and a read latency of 20 to 60 cycles, mission reads moved about 0.6 beats a cycle beside a slow AW channel (top_online_share_slow_aw_4_1, ``make test``), where the earlier two-beat fragments moved about 1.0 in the same case.
weakness  Decision changes while waiting      The wait bound is proved for fragments whose firewall or mode decision may change while they wait, in any cycle but the one after another change (proof wait_arb, flip tasks). In a copy of those tasks that lets the decision change in every cycle, a head was granted in its 13th counted cycle. Commits and mode changes each follow a register write, so no way was found for the block to change a decision in two consecutive cycles. That is reasoning and not proved on the whole ow_share.
check     Wait monitor at the ports           The testbench's wait monitor cannot see which waiting fragments the firewall will refuse or which a commit or mode change turns. Its port wait leaves out cycles in which the port's local responder is full, and its head wait starts again after every window commit pulse and every change into or out of offline mode, for every head. A forwarded fragment that waits across such a cycle is therefore judged from that cycle only. The proof wait_arb covers the bound at the controller port without these limits.
weakness  Outstanding limit per ID            A port can have at most 63 fragments of one ID outstanding on a channel, which the interface specification, section 10.3, counts as an exception to the wait bound. Fragments are one beat, so an ID with more than 63 beats in flight reaches the limit, for example one 64-beat read against a controller whose read latency exceeds 63 cycles, and the later fragments wait for the first responses of their own ID. A 256-beat burst is 256 fragments.
weakness  Write waits beside slow W           Cycles in which the write-order queue is full do not count toward the wait bound (interface specification, section 10.3). With the controller ready on W in 30% of cycles and the BIST taking its share of W beats, the queue is full in most cycles, so a mission write fragment can wait about 50 cycles for its grant while AWREADY is high, within the bound as counted. The figure is reasoned from about 15 W beats leaving the queue at 30% ready while the fragment waits, and not measured, because the tests count counted cycles only.
weakness  Share right after START             The share tests other than the write pushback and slow channel cases judge the 4,096-cycle windows that begin 4,096 cycles or more after START. In the first 4,096 cycles from START the BIST took 10.82% of the beats against the controller with no queue limit and a slow return (top_online_share_slow_reads, ``make test``), below the 11.5% of the target. The cause of that first window was not examined. The other share tests took 12.53% to 13.36% in that window.
weakness  Share of mixed elements             An element with reads and writes keeps the steps of one row in order, so walked with the column or the row fastest over a small window it has too few requests ready to take its share. March C- walked with the column fastest over 16 rows took 1.64% to 1.83% of the beats at SHARE 32 (top_online_share_column_walk, make test). Walked with the bank group fastest it meets the target.
weakness  W beats held by an initiator        A mission write fragment takes part in AW arbitration once its first W beat is at the port, and W beats reach the controller in grant order (interface specification, sections 10.2 and 10.3). An initiator that holds back the later W beats of a granted fragment therefore stops every later W beat, the BIST's and the other port's included, for as long as it holds them. With both initiators holding WVALID low for 200 to 400 cycles at a time, the BIST took no beat in 15 stretches of 210 to 398 cycles (top_online_share_w_gaps, make test).
weakness  Idle refill in W gaps               A write head that waits for W holds back the idle refill only in a cycle in which the controller holds a W beat. In a cycle in which the write data stage at the controller port is empty for a moment, for example while the beat select waits for a fragment's beat still in its port's registers, such a head lets the bucket gain a whole token. share_win_share_write_backpressure measured 12.45% to 12.54% with mission writes only (make test), so the effect was not seen at the target. The ID limit and local responder terms follow the held back W of the cycle before, so such a head can also let the bucket gain one whole token in the cycle in which the initiator resumes W.
weakness  Full stage behind an initiator      The block cannot tell a controller that keeps AWREADY low until it has the W beats of earlier writes from one whose write queue is full. While the W beats due next belong to a port whose initiator holds them back, and the controller holds no W beat, a full AW stage does not hold back the refill, so the bucket gains whole tokens even where the controller's own queue is full. A full AR stage likewise does not hold it back while a port leaves an R beat untaken in front of the controller's R channel. Both last only while the initiator holds back W or leaves the response untaken. No test measures the share in these cases.
weakness  Fragment lengths tested             share_fragment_lengths runs INCR bursts of 1 to 72, 125 to 132 and 249 to 256 beats and 16 other lengths, not every length from 1 to 256, to stay within the test time-out on the coverage simulator.
weakness  Sampled values after a short reset  In the first clock edge after a reset of one cycle the bound checkers of both blocks read $past, $rose and $changed as they stood before the reset. Each such check is gated by a signal that its unit resets, so none can fail falsely, but each is blind in that edge. The checker registers of earlier cycles are reset with the block (top_reset_block_one_cycle, trn_block_reset_one_cycle).
check     CI time on two cores                One ``.ci/run`` on a clean clone of the present tree with an empty HOME, pinned to two of this machine's eight cores, took 40 minutes (2,371 s) while the other cores ran nothing heavy. No run on a two-core machine was made, so the time of CI on such a machine was not measured.
check     Bounded proofs                      The wait bound and response routing of the whole ow_share are proved to 22 and 10 cycles only, at two mission and two BIST IDs, reads of four beats (wait) or one fragment (route), single-beat writes, SHARE zero and no window. The wait bound with windows, SHARE free and online BIST grants (``make formal-online``, outside CI) is bounded at 22 cycles and passes on the present RTL to that depth (57 minutes on two cores). It has no unbounded proof: ``abc pdr`` found neither a proof nor a counterexample within one hour on earlier RTL and was not run again on the present RTL. It reaches the ID limit in no trace. The firewall proof decodes with one fixed map. The per-ID order at the port merge, the free list at 64 and 128 IDs, the firewall, the drain, the bucket and the arbiter wait bound are proved unbounded. The 32-ID free-list task does not decide and is not run.
weakness  Hold cells                          Every unit carries hold cells, from 10.4% (ow_regs) to 30.5% (ow_addr) of its cell area, and ow_issue 56,560 cells or 25.5% (``make pnr``). An input from another unit may change 100 ps after the edge, the port clock's budget, while the registers sit up to 360 ps down the unit's own clock tree at WC (ow_issue, 104 ps to 360 ps), so such inputs take delay cells, and so do paths between registers far apart on one tree. In ow_addr and ow_issue the flow's hold repair stops at its cap on added cells, so a second repair follows the clock tree. Both repair to 20 ps beyond the constraint.
weakness  Window model cut down               To finish within five minutes the window model lets each commit change one window only while no set is pending, runs single-fragment mission reads with one outstanding, and checks op ownership through the busy mask instead of per op. Burst merging and the last-beat flag are no longer covered by any protocol model, only by the tests and the per-ID order proof.
weakness  Window use through two pauses       The sequencer looks one instruction past a PAUSE. Where two PAUSE instructions lie between a read-only pass and an ELEMENT with a write, the windows of the read-only pass stay in use through the first PAUSE, so a commit that changes one of them there stops the run with ERROR 9, although the ELEMENT fences the boundary (interface specification, section 10.1). Section 7.5 of the interface specification states this, and seq_window_use_pause_before_write checks it.
check     Assembled block timing              Each unit is laid out alone against the budgets of ``syn/ow_top.sdc``. On every net between two units these leave 50 ps for setup and 50 ps for hold at both corners, for the skew between the clock pins of the two units and the wire between them. No layout or timing run of the assembled ow_top measures either, so the units' results stand for ow_top only within that allowance.
weakness  Macro timing at one corner          The Liberty models of the platform's RAM macros have one typical corner, which the layout loads for WC and BC alike. Paths into and out of the macros of ow_issue and ow_fmap are therefore timed at BC with the typical clock-to-output and setup and hold values, not with fast-corner ones.
========  ==================================  ==================================================

3 PHY training block
====================

The rows of the training block, ``ow_trn_top``, are listed in the table below.

========  ==================================  ==================================================
Kind      Item                                Reason
========  ==================================  ==================================================
test      trn_track_write                     The write sample points reach 3 taps from the moving center, against the target of 2. A window moves a byte only when one of its probes fails, and the probes sit GUARD taps inside the trained half eye, so the error grows to GUARD plus the sampling jitter and the deskew residue of the bit before the rank's next window corrects it. The test runs a fifth of the target's length.
target    Write tracking                      ``make trn-full`` (trn_track_write_full, 600,000 cycles, two ranks, 1 tap per 50,000 cycles) measures a worst write sample point of 3 taps in 825 of 5,458 samples, against the target of 2, with windows of 92 cycles taking 0.74% of the cycles and no mission error. Two settings were tried: GUARD 4 left 4 taps and GUARD 1, now the reset value, leaves 3.
weakness  Window length margin                A tracking window takes 92 cycles from the grant to the release against the bound of 96, with the PHY model's read latency of 8 cycles. The specification allows the PHY a read latency of up to 30 cycles, and each cycle of latency lengthens the window by one, so a PHY slower than about 12 cycles makes the window longer than 96 cycles. No window test runs at a longer latency.
weakness  Epoch width                         The code epoch is two bits wide. It is exact only under the specification's spacing of read-code overrides of at least 36 cycles. Four overrides of one byte within one read round trip could let one old burst vote once.
weakness  Read tracking without reads         Two window reads per interval follow read drift of about one tap per 197,000 cycles at the default settings with two ranks, so the read-tracking target needs mission reads (at least one burst per 16 cycles to each tracked rank, as the specification states). trn_drift_idle_windows shows the windows keeping reads centered with no mission traffic at an interval of 2,048 cycles and a threshold of 2, not at the defaults.
weakness  Refresh contract in the testbench   The controller model resumes its refresh schedule with nothing postponed after the hand-back of a training grant, where the specification's contract counts one refresh as postponed. The DRAM model allows one refresh beyond the eight owed or pulled in, because its interval grid has another phase than the block's and the controller's.
weakness  Training runs back to back          The DRAM model counts every refresh pulled in and flags more than eight, where DDR4 allows more without credit for those beyond eight (training interface specification, section 7.1). A second run granted soon after a first can leave the DRAM further ahead, because the controller does not count the refreshes a run pulled in. A GATE run aborted after about 1,000 cycles and followed at once by a WL and GATE run left the model 16 refreshes pulled in, so the trn_restore_gate tests let the controller ack the first run with eight refreshes postponed.
weakness  Cycle select without WL             The training interface specification, section 8.4, builds the WL_CYCLE candidates from the code that WL leveled and does not say which code is their base when WL is not part of the run. The block takes the WL codes that the master copy holds when WL_CYCLE begins. trn_seq_restore_master checks this in the sequencer's testbench after an override of one leveled code, and no top-level test checks it.
weakness  Final eye with every byte skipped   After a Vref scan that fails every unskipped byte (a failed write scan always does), the final eye still runs its sweep with every byte skipped. It issues the reads, or the writes and reads, of all its points and transfers no code, so such a run takes the time of one more eye sweep than it needs. trn_seq_write_vref_restore checks that this sweep skips every byte and transfers no code.
weakness  Hand-over model cut down            The Murphi model of the hand-over has no cycle timing. It leaves out the DRAM's refresh interval phase, the second window probe, code values, drift limits, overrides during a training run and reset.
weakness  Run codes after the hand-back       A run can end with up to two of its codes still waiting in the code output register, because the transfer wait before a hand-back applies only to tracking windows. With a PHY that takes each code 15 cycles after it is presented, the last write DQ code of a WR_EYE run reached the PHY 16 cycles after the hand-back (trn_override_run_end). Until then STATUS shows the run ended while CODE_DATA and the PHY still hold the previous value of that code. The tracker counts such codes when they arrive.
weakness  Returns with no tag                 A burst that returns while the tag queue is empty (only after a block reset or a protocol fault) goes to the controller and is also shown to the eye unit and the tracker with a zero tag, so the tracker can count it as a vote of a rank-0 controller read.
weakness  Controller read rank queue          The DFI path keeps the ranks of up to 32 decoded controller reads. A 33rd read in flight is lost without a protocol error, and only the first RD of a DFI cycle is decoded.
weakness  Trainer data at the controller      The DFI path registers every returned burst toward the controller, so the data of the block's own reads appears on ctl_dfi_rddata while ctl_dfi_rddata_valid is low.
weakness  Override in flight at START         trn_restore_gate_override_in_flight reaches the case only by timing. With seed 38 the second override reaches the PHY about four cycles after the point where the shadow would copy without the override flag, so a faster grant or a slower START write can let the test pass on a design without the flag. The test checks that the override reaches the PHY after START, but not that it arrives after the step begins.
weakness  ABORT during a restore              An ABORT that arrives after a step has recorded its fail mask but before its last restore job leaves a failed byte with its codes only partly restored, because the step goes to its end at the next phase. In WL_CYCLE (phases 5 to 7) the WL code can be restored while the write DQ code and the write deskews are not, and in RD_VREF (phases 7 and 8) the read Vref while the read DQS delay is not. The run ends ABORTED with no rank trackable. The training interface specification, section 8.6, leaves the codes of an interrupted sweep as last transferred, but does not say whether a restore after the sweep has ended must complete. The case was found by reading the sequencer and was not simulated.
weakness  Step in flight at START             trn_restore_gate_step_in_flight reaches the case only by timing. After 3,000 cycles of ramp the run copies the master copy about 35 cycles after START, while steps still wait. After 1,000 cycles the copy came about 125 cycles after START, every waiting step had drained, and the test passed on a design that withdraws untracked requests but does not wait for steps at the copy.
weakness  Override refused at a window        trn_override_refused_at_request reaches the case only by timing. With seed 46 three attempts of 20 (attempts 8, 11 and 17) have the write DQ override refused at the window's latch, on the mended design and on the design whose latch does not wait for an offered override, where all three end with the old code in the PHY and the master copy. The case needs a read DQS step of the biased byte to be raised within about ten cycles, so another seed or other controller timing can leave it unreached, which fails the test.
weakness  Code store testbench                ow_trn_codes has no testbench of its own. Its arbiter, output register, master copy and record storage are tested only through the top-level tests.
check     START refusals not tried            trn_register_reset_access tries the START refusals of the training interface specification, section 8.1, except SWEEP.COARSE_STEP_LOG above 5 and a WR_VREF COUNT of 0 or above 32, so these three are not tested. The tests keep the coarse step at 32 taps.
check     Review rows without their test      Rows T18 (the proof of the epoch filter), T22, T23, T24, T25, T26, T27, T29 (the split of the write Vref scan), T30, T31, T34, T35, T36, T39 (the PHY model's ready-bound check) and T40 of the training block's design review table name tests or checks that are planned and not written. Their fixes are in the specification and the RTL, and are tested only as far as the other tests named in each row reach them.
check     Coverage of the training block      ``make coverage`` runs the BIST's lists only. Line and branch coverage of the training block is not measured in CI. The unit testbenches of ow_trn_cmd and ow_trn_track measured 100% and 91% line coverage of their units, the tracker before its last changes.
check     Proofs of the training block        The ownership, tag queue, epoch filter and code range properties are concurrent assertions in the bound checkers, run in every simulation. No SymbiYosys proof of the training block exists yet.
check     Layout of the training block        Only ``make synth-trn`` was run (127,334 cells). The block is larger than 40,000 cells, so its layout would run unit by unit. ``make pnr`` and the gate-level run do not cover it.
========  ==================================  ==================================================
