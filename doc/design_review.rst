.. ===========================================================================
.. design_review.rst : failing cases found in the plan and their fixes
.. ===========================================================================

=============
Design review
=============

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second reading of the plan added
cases 11 to 16. The table below gives each failing case, its severity, the
fix or the reason for none, and the test or run that covers it. A test named
here is a line of the test lists run by ``make test``, and a model is run by
``make model``. Cases 17 to 21 come from a review of the windows and share
plan, and cases 22 to 36 from a review of its specification before the RTL
was written, in part by the window model. Cases 37 to 42 come from a review
of the plan for BIST grants in consecutive cycles and per-window hold
release, before its RTL, and from the window model with two windows. Cases
43 to 46 come from a review of the window release at a PAUSE and of the idle
refill rule of the BIST share. Case 47 comes from a code review of the idle
refill rule in the RTL. Case 48 was listed as a known weakness of that rule,
with no test reaching it, before its fix. Case 49 was found by a measurement
of the share beside a slow controller channel. Cases 50 and 51 come from a
review of the changed arbitration plan, made while its first RTL was being
proved and before any of it landed, case 52
from the first run of that case's tests on the changed arbiter, and case 53
from the unit test of the hold-back rule. Case 54 was found by a measurement
of the share beside a slow channel at uneven port weights. Cases 55 to 57
come from trial runs and proofs of the changed arbiter before it landed,
cases 58 to 66 from a review of the changed plan, case 67 from the first run
of the mission tests on one-beat fragments, and case 68 from the whole-unit
wait proof on the arbiter that those cases had changed.

====  ==========================================================  ===========  ==========================================================  ==============================================
No.   Failing case                                                Severity     Fix                                                         Covered by
====  ==========================================================  ===========  ==========================================================  ==============================================
1     up(r0,w1) then down(r1,w0) with AWREADY low while reads     high         The fence waits for every context to be free, the write     top_element_fence, issue_fence_range,
      return. The fence counted issued ops only, so the first                  data pipeline and fork to be empty and both trackers to be  issue_fence_one, model ow_order and
      down step read an address before its w1 was issued.                      empty.                                                      ow_issue_pipe
2     Share 32/256, both ports saturating, bucket full. The BIST  high         A waiting head blocks the BIST once its counted wait plus   share_grant_wait_bound, share_grant_hold_back,
      took ten grants in a row and a waiting request was granted               the grants ahead of it reaches 11, or 10 for a refused      share_win_bucket_wait_bound,
      in cycle 14 or 15.                                                       head, so it is granted by its twelfth counted cycle (case   top_online_wait_online,
                                                                               54).                                                        top_online_wait_share_top, proof wait_arb
3     w0 then a looped up(r0,w1), up(r1,w0) with data keyed by    high         Data depends on the seed, the address, the background and   top_march_clean_backgrounds,
      element and iteration. Every read of a good memory failed.               the invert bit only.                                        top_march_clean_loops
4     A CPU read refused inside a window waited for an earlier    high         The refused request is accepted at once by a local          share_mixed_errors_one_id,
      read of the same ID, and the next read of that ID waited a               responder. Issue and completion counts place its answer     top_mission_offline_switch
      whole round trip behind it.                                              among the ID's responses.
5     A read fail and a write SLVERR in one cycle, or a read      medium-high  At most one record per read, with any storm summary in      fmap_lanes_cross_one_read,
      crossing eight lane thresholds, needed two records in a                  that record. Write errors are counted and the first is      fmap_dead_lane_row_fault, fmap_write_errors,
      cycle on a log that never stalls.                                        captured in registers.                                      top_march_fault_mix
6     A B with source 1 and an ID not outstanding wrapped the     medium-high  A response with an unused source or an ID not outstanding   share_stray_responses, top_mission_stray,
      per-ID count, and the next refused write of that ID hung.                is dropped, counted and raised as a fatal error.            top_stray_response_fatal
7     A window shrunk under BIST writes in flight refused a       medium       The BIST check uses the active windows and every old        top_window_change_shrink,
      write picked before the commit as a fatal error.                         window still held closed.                                   top_window_change_move,
                                                                                                                                           top_window_change_remove,
                                                                                                                                           share_win_hold_release
8     Online, both ports reading, BIST writing. No mission AW     high         Every BIST grant in online and diagnostic mode needs a      share_win_share_saturated,
      ever waited, so BIST AWs were granted without tokens.                    token. Idle cycles add tokens.                              top_online_share_reads_1 to _256,
                                                                                                                                           top_online_share_writes_1 to _256,
                                                                                                                                           top_online_share_mixed
9     Two row faults and a stuck cell. Lane masking hid the       high         Row and column storms are summarized like lane storms, a    fmap_dead_lane_row_fault,
      cell, or the rows filled the log first.                                  beat counts toward a lane storm only with at most two       fmap_row_column_storms, top_march_fault_mix,
                                                                               failing lanes, and diagnosis is scored against the          top_diag_score_1 to 10 (199 of 200 sets)
                                                                               injected faults.
10    A traffic manager issuing AWs far ahead of its W beats      medium       A mission write enters AW arbitration once its first W      share_delayed_write_data, top_mission_late_w
      filled the write-order queue and held the CPU's AW.                      beat is at the port.
11    Overlapped steps of up(r0,w1). A rising write to column 5   high         Steps of an element with reads and writes wait until no     issue_row_order, top_march_fault_classes
      sets column 6 of the same row, but both reads issued                     earlier step on the same row holds a context, and such      (coupling), model ow_order
      before the write, so March C- missed the coupling fault.                 steps hold their context until their last response.
12    A DDR4-2400 channel leaves at least 256 idle cycles in      high         A cycle without data beats adds a token only while no       share_win_share_saturated,
      4,096, each adding a token, so a 1/8 share rose to about                 mission request waits at either port.                       share_win_share_stalled,
      19%.                                                                                                                                 top_online_share_stalls
13    A refused read between two allowed reads of one ID, while   high         Local R beats join a port's R stream at any beat boundary.  top_mission_same_id,
      the controller interleaves a burst of another ID. Local                                                                              top_mission_offline_switch,
      beats waiting for the end of that burst blocked R for                                                                                top_mission_window_refusals,
      every port.                                                                                                                          share_win_firewall_order
14    16-beat mission reads on both ports cap the BIST at one     high         Mission bursts are split into fragments of one beat ahead   top_online_share_reads_16,
      grant per mission grant, 1/17 of the beats.                              of the arbiters (cases 25 and 54).                          top_online_share_reads_256,
                                                                                                                                           share_fragment_rate
15    Dozens of hammer reads in flight can be served from two     high         Every hammer read carries a fence, so the next waits for    seq_hammer_and_pause, top_hammer_one_at_a_time
      row activations by a controller that favours open rows.                  the previous one to return.
16    A block reset with a read and a write in the controller.    medium       The specification requires the controller and both mission  top_reset_block_mid_traffic,
      Old read data and owed W beats meet new transactions of                  initiators to be reset together with the block.             top_reset_block_s2
      the same ID.
17    MAP written with a row select below AXI bit 12 while no     high         The map check runs at every commit, a failing commit        top_online_commit_map_check,
      window is active, then a commit without START. A 2-beat                  changes nothing, and MAP is locked while any window is      regs_commit_map_check, regs_map_mode_locks
      burst starting outside the window had its second beat                    active, pending or held.
      inside it.
18    Share 32/256, AR and R each stalled 20% by the controller.  high         A head waits whenever it is held by arbitration or the      share_win_share_stalled,
      Heads held by a full controller stage counted as not                     controller side. Only a head held by its own port does      top_online_share_stalls,
      waiting, so idle refills lifted the BIST to about 17.5%.                 not.                                                        top_online_share_ar_r_stalls
19    A 16-beat mission write sent its first fragment before a    high         The firewall decides each fragment at its own grant and     share_win_commit_mid_write,
      commit and the rest after it. The firewall decided once                  the drain counts fragments. A burst cut by a commit         top_online_commit_mid_burst, model ow_window
      per burst, so later fragments entered the window.                        returns DECERR for its refused fragments.
20    A commit held behind a drain took the shadow set as it      medium       A commit copies the shadow into a pending set at its        regs_window_pending, top_window_held_commit
      stood when the drain ended, so a half-written later set                  write.
      became active.
21    A fatal stop or soft reset with BIST writes at the          high         A changed window stays held while any BIST request is       top_window_commit_after_fatal,
      controller, then a commit removing the window. Its rows                  outstanding or the engine holds an op, and MODE is locked   top_window_commit_after_srst,
      opened at once and an older BIST write overwrote a mission               while SRST_BUSY is set or a BIST request is outstanding.    share_win_hold_after_soft_reset
      write.
22    In the cycle of the commit pulse the new set was active     high         The pulse announces the set, and the active set, held       top_window_start_on_activation,
      while the held slots and draining marks loaded one edge                  slots, draining marks and drain counts all load on the      share_win_window_moves, model ow_window
      later, so a mission write reached rows still under test.                 next edge.
23    A drain count loaded in the cycle of the ID's last          high         Drain counts load with the next value of the forward        share_win_drain_counts, model ow_window
      completion kept that completion and never reached zero.                  counts.
24    A fragment granted before a commit but still in the         high         The drain covers every fragment granted for forwarding,     top_window_commit_drain, model ow_window
      controller stage was not drained.                                        and the forward counts increment at the grant.
25    Both ports saturating with half reads, a write-only BIST    high         Fragments are one beat (case 54).                           top_window_share_write_element,
      element. One BIST grant per mission fragment capped the                                                                              top_window_share_read_element
      BIST at 1/9 with four-beat fragments.
26    A hold was released while a BIST request waited in the      high         A BIST request counts as outstanding from its               share_win_hold_release, model ow_window
      block for a token, so that request left the BIST set.                    presentation, which includes the BIST request stage, and
                                                                               a held window stays while any op of it remains.
27    SHARE 0 with saturating mission traffic. No token ever      medium       START in online and diagnostic mode with SHARE 0 is         top_window_start_share_zero,
      came and ABORT never ended.                                              refused, and SHARE is locked while busy.                    top_regs_locked_while_busy
28    A moved window not in use stays held through a diagnostic   medium       Each window is released on its own once no op of it         top_window_released_one_by_one,
      loop, so a second commit stays pending until ABORT.                      remains (cases 37 to 42).                                   top_window_diag_read_only
29    Below two tokens the AW BIST turn was vetoed after          medium       A BIST read that may be granted masks the BIST write        share_win_bucket_wait_bound
      arbitration, leaving AW without a grant for about 64                     before AW arbitration.
      cycles.
30    The local B of a refused write fragment could precede its   medium       A refused write fragment's answer waits for its last W      top_window_refused_slow_w,
      last W beat.                                                             beat.                                                       share_refusal_mid_burst
31    A head decoded under the old map passed the firewall after  medium       The firewall decodes every head in every cycle with the     top_online_commit_map_check
      a MAP write and a commit.                                                map in force.
32    Same-cycle outcomes left open: two refusals, a commit in    low          Each is specified in the interface specification, sections  top_window_midrun_drain, regs_window_pending
      the announce cycle, STATE during a mid-run drain, a W1C                  4.5 and 7.5.
      write meeting a set event.
33    The write-order queue was 16 fragments in one document and  low          16 fragments throughout.                                    share_delayed_write_data
      16 bursts in another.
34    A mixed element walked column fastest has too few requests  medium       The share figure is specified for a program that always     top_online_share_column_walk (figure only)
      ready to take a 1/8 share.                                               has a request ready. Listed as a known weakness.
35    ABORT with a BIST request presented and no token left it    low          An op picked by the issue unit counts as issued, and ABORT  top_window_abort_w_owed
      unclear whether the op was issued.                                       waits for its token.
36    A waiting fragment can see nine other grants, not eight,    low          The firewall decides mission fragments at the grant with    share_win_bucket_wait_bound,
      leaving one cycle of margin in the wait bound.                           no hold-off cycle, so a blocked BIST grant always lets a    top_online_wait_share_top
                                                                               mission grant through.
37    A head at its ID limit held back the idle refill. An        medium       Such a head holds back the refill only while its port's     share_win_share_untaken_responses,
      initiator that holds BREADY low keeps its ID at the                      response output on that channel holds no response that      share_win_share_unlimited_queue,
      limit, so the BIST earned tokens from BIST beats alone and               the initiator has not taken.                                top_online_share_slow_reads,
      ABORT waited on the initiator.                                                                                                       top_online_share_slow_writes
38    With AW staged apart from its W, a soft reset emptied the   high         The AW stage holds the joined AW and W beat, and W enters   share_stage_soft_reset_writes
      stage but left W beats in the write data queue, so later                 the write data queue only at the AW grant.
      writes carried old data.
39    A response to a BIST ID waiting in the stage counted as an  medium       A BIST ID is outstanding at the controller from its grant,  share_stage_stray_before_grant
      answer, freeing an ID whose request was later granted.                   so such a response is stray. The fatal error also stops
                                                                               every BIST grant, so staged requests never follow it.
40    "Waits" meant both taking part in arbitration and holding   medium       A head at its ID limit or behind a full local responder     share_grant_wait_bound, share_grant_hold_back,
      back the refill, so a head at its ID limit could block                   does not block the BIST. The refill rule has its own term,  share_win_share_untaken_responses
      BIST grants on its channel.                                              and any other own-port condition keeps a head from holding
                                                                               it back.
41    A push into the BIST stage in the soft-reset pulse cycle    medium       The stage's ready is low in the pulse cycle and while the   share_win_stage_soft_reset_full
      survived with an ID that ow_issue had forgotten.                         soft reset is busy, and its clear has priority.
42    Stored window hits of staged requests went stale on the     high         The hits are remapped on the activation edge: the hit of a  share_win_stage_commit_remap, model ow_window
      activation edge.                                                         changed window moves to its held slot, and changed and new
                                                                               windows lose theirs.
43    Online, "r0" over window 0, PAUSE 4000, then "w0" over the  medium       A PAUSE whose next element writes is fenced as well. The    seq_window_use_pause_before_write,
      same rows. A commit that widened window 0 during the pause               sequencer clears the windows in use in the PAUSE once the   top_window_pause_write_widened,
      stopped the run with ERROR 9 at the PAUSE, because only a                engine is empty and that element waits on its pass          top_window_pause_write_shrunk
      PAUSE after a writing pass ended the use of its windows.                 channel. The interface specification, section 7.5, gives
                                                                               the cycle.
44    A write held back after its first W beat, with a            high         A full AW stage holds back the refill only while the        share_win_share_withheld_stage_full
      controller that takes AW only with its W, filled the AW                  controller holds a W beat or the W beats due next are not
      stage with the other port's writes. A full stage always                  held back by their initiator.
      held back the refill, so their next head stopped it.
45    R left untaken at one port stopped the controller's R       high         A controller response next in line for a port that leaves   share_win_share_untaken_other_port
      channel, and the other port's AR heads behind the full                   its beat untaken exempts the stage-full, ID-limit and
      stage or at their ID limit still stopped the refill.                     local-responder terms of both ports' heads on that
                                                                               channel.
46    The interface specification said an initiator holds back W  medium       The specification counts W as held back only with a W beat  share_win_share_limit_first_beat
      while any write of its port waits for W, so a head at its                balance that is not positive, as the RTL does.
      ID limit with its first beat in the port did not hold back
      the refill there, unlike the RTL.
47    A write at the head of the write order with every W beat    medium       The W beats due next count as held back only while the      share_win_share_worder_sent,
      already in its port, or with only a newer head of its port               port's oldest granted fragment has no beat in the port and  share_win_share_worder_newer_head
      lacking its beat, counted as held back by its initiator,                 the initiator keeps WVALID low with WREADY high. The
      because the port's W beat balance was not positive. A full               checker derives the term from its own W beat counts.
      AW stage then stopped holding back the refill, and
      controller backpressure alone gave whole tokens.
48    A write head at its ID limit, or refused behind a full      high         The ID-limit and local-responder terms of AW heads do not   share_win_share_limit_worder_held,
      local responder, whose earlier writes' W beats waited in                 hold back the refill while the W beats due next were held   share_win_share_local_worder_held
      the write order behind a fragment of the other port that                 back by their initiator in the cycle before and the
      its initiator held back, still held back the refill. That                controller holds no W beat. A flop keeps the port's WVALID
      initiator kept idle tokens from the BIST until it sent W.                off a second path into the refill select. The checker
                                                                               derives the term from its own W beat counts.
49    Both ports saturating, SHARE 32, the controller ready on W  high         The BIST goes first unless a waiting head blocks it (case   top_online_share_slow_w,
      in 30% of cycles, a write-only element. One BIST grant per               2). Mission grants are interleaved by a balance, so equal   top_online_share_slow_w_weights,
      mission grant held the BIST to a third of the W beats,                   weights leave a head one grant of the other port ahead.     top_online_share_slow_r,
      7.3% to 9.7% of all beats.                                                                                                           top_online_share_slow_ar,
                                                                                                                                           share_grant_hold_back, proof wait_arb
50    With the BIST blocked only near the bound, a PORT_WEIGHT    high         The arbiter uses a copy of the weights. A change reloads    share_grant_hold_back, proof wait_arb (weights
      write that lengthens the other port's turn while a head                  the copy and sets the balance to 1 or 0 on its side of      free in every cycle)
      waits let it be granted in its 15th counted cycle.                       zero, so a write never adds a grant ahead of a waiting
                                                                               head.
51    Which port held the turn after a refused grant, a full      medium       The balance and its update are specified, and a grant to    share_grant_hold_back, proof wait_arb
      stage or a turn's end was not specified, and two readings                the port that does not go first leaves the balance alone.
      let a head wait 13 or 14 counted cycles.
52    With the arbiter mended, a write-only element beside a      high         The BIST write data queue is as deep as the write-order     top_online_share_slow_w,
      slow W channel still took a third of the W beats. The BIST               queue.                                                      top_online_share_slow_w_weights
      write data queue held four beats, so BIST writes held at
      most four of the sixteen write-order slots.
53    The counted cycles of a refused fragment named the          low          A refused fragment counts every cycle in which its local    share_grant_hold_back, proof wait_arb
      controller's ready, which does not affect a local answer,                responder has room, whatever the controller does.
      while the unit counted every cycle with local responder
      room.
54    Both ports saturating, SHARE 32, a read-only element, the   high         Mission bursts are cut into one-beat fragments, so every    top_online_share_slow_r_uneven,
      controller presenting R in 30% of cycles and PORT_WEIGHT 4               grant carries one beat, and a head blocks the BIST once     top_online_share_slow_r_2_1,
      and 1. The port of weight 1 waits through four grants of                 its counted wait plus the grants ahead reaches 11, so it    top_online_share_slow_r_1_2,
      the other for each of its own, and with two-beat fragments               is granted by its twelfth counted cycle. At weights 4 and   top_online_share_slow_r_3_1,
      and the hold-back at 9 the BIST took 6.7% of the beats. R                1 the BIST can then take seven grants in every twelve.      top_online_share_slow_r_1_4,
      at weights 2 and 1, 1 and 2, 3 and 1, 1 and 4 and 4 and 2,                                                                           top_online_share_slow_r_4_2,
      AR at 4 and 1, 1 and 4 and 3 and 1, and AW and B at 4 and                                                                            top_online_share_slow_ar_4_1,
      1 and 1 and 4 gave 6.6% to 11.4%.                                                                                                    top_online_share_slow_ar_1_4,
                                                                                                                                           top_online_share_slow_ar_3_1,
                                                                                                                                           top_online_share_slow_aw_4_1,
                                                                                                                                           top_online_share_slow_aw_1_4,
                                                                                                                                           top_online_share_slow_b_4_1,
                                                                                                                                           top_online_share_slow_b_1_4
55    With the hold-back at 11 alone, a forwarded head granted    high         A forwarded head with none of its port's requests in the    top_online_firewall_random,
      in its twelfth counted cycle behind requests in the                      stage also blocks the BIST once its wait to the controller  top_online_wait_share_top, proof wait_arb
      controller stage reached the controller 13 counted cycles                port plus the grants ahead plus the requests in the stage
      after the controller took its port's previous fragment.                  reaches 11.
56    A grant into an empty controller stage reaches the          medium       An empty stage counts as one request in the second sum.     proof wait_arb
      controller a cycle later. Counting an empty stage as no
      request let the controller take a head in the 13th counted
      cycle of its wait there.
57    A burst accepted at an idle port reaches the head two       medium       A head that arrives at a port with no head starts at one    proof wait, proof wait_arb
      cycles after its handshake. The wait check on the whole                  counted cycle, so the bound also holds from the cycle
      unit counts from the cycle after the handshake, and a head               after the handshake.
      granted in its twelfth counted cycle had waited 13 by that
      count.
58    The wait to the controller port counted cycles in which a   high         The wait starts one cycle before the fragment first takes   proof wait_arb (write tasks),
      write fragment had no W beat at the port, so an initiator                part in arbitration as a forwarded fragment, and a write    top_online_share_w_gaps
      holding WVALID low gave a wait of 39 counted cycles that                 takes part only once its first W beat is at the port.
      no arbiter can prevent.
59    A window commit or a mode change that forwards a waiting    medium       The wait to the controller port starts one cycle before     proof wait_arb (flip tasks),
      refused fragment left it a wait to the controller port                   the fragment first takes part as a forwarded fragment. The  top_online_firewall_random
      counted from the port's previous forwarded fragment, 13 to               test monitor starts every head wait again after a commit
      18 counted cycles, or without bound behind a full local                  pulse or a change into or out of offline mode.
      responder.
60    A refused head counts cycles without the controller's       medium       A refused head blocks the BIST at 10 in place of 11. The    proof wait_arb (flip tasks),
      ready, in which BIST grants filled the controller stage.                 bound is proved for decision changes no closer than every   Known issues: Decision changes while waiting
      Forwarded by a commit, it waited for the stage to drain                  other cycle, and closer ones are listed (case 68).
      and was granted in its 13th counted cycle.
61    The rule that a new head starts its wait to the controller  low          The wait is stated from one cycle before the head first     proof wait_arb
      port at one gave the handshake as a cycle before the head,               takes part as a forwarded fragment, which the block counts
      which contradicts the head's arrival in the second cycle                 as one.
      after the handshake.
62    With one-beat fragments a single 64-beat read against a     medium       None. The limit stays an exception of the specification     Known issues: Outstanding limit per ID
      controller with 80 cycles of latency reaches the limit of                and is listed.
      63 open fragments per ID, and its last fragment waits
      about 19 cycles while the controller accepts.
63    FIXED, WRAP and locked bursts are sent whole. At weights 4  medium       None. Listed.                                               Known issues: Bursts sent whole
      and 1 with 16-beat WRAP reads saturating a slow channel
      the BIST can take at most 9.7% of the beats.
64    Cutting every INCR burst of more than one beat also cuts    medium       None. Listed.                                               Known issues: Non-modifiable bursts split
      non-modifiable bursts of 2 to 16 beats, which AXI4 does
      not allow an interconnect to split.
65    Seven grants in twelve reach the sharing target at weights  medium       None. A conflict between the bound, weighted round robin    Known issues: Share beside a very slow channel
      4 and 1 only while the slowed channel carries about a                    and the target, stated in section 10.5 and listed.
      fifth of all beats. With R in 20% of cycles no arbiter
      that keeps the weight ratio and the bound gives the BIST
      more than about 9.7%.
66    The grants the BIST needs for each mission beat were given  low          The text gives 1.0 for a quarter and about 1.2 for R in     none (document)
      as about 1.2 for a channel with a quarter of the beats,                  30% of cycles beside a full-rate W.
      where the formula gives 1.0.
67    With one-beat fragments a refused four-beat read fills the  low          The monitor leaves out of the port wait the cycles in       top_mission_window_refusals
      four local answer slots, and the test monitor's port wait                which the port's local responder is full, because a
      counted controller-ready cycles while refused heads waited               refused fragment counts only cycles with room there.
      for room, 55 cycles against an allowance of 36.
68    With windows committed every other cycle, a head            medium       A refused head at its deadline is granted ahead of the      proof wait_online,
      forwarded, refused for three cycles and forwarded again                  port that goes first unless that port's head blocks the     proof wait_arb (flip tasks),
      counted cycles without the controller's ready while                      BIST, and the grant leaves the balance alone.               share_grant_hold_back
      refused, in which the other port's grants ahead filled the
      controller stage, and then waited 12 counted cycles.
====  ==========================================================  ===========  ==========================================================  ==============================================

2 Training block findings
=========================

The training block's plan was reviewed before its design by a reviewer who
had no part in it and worked cases through it (rows T16 to T20, numbered as
in that review). Rows T21 to T28 are faults that copies of the hand-over model
``model/ow_trn_handover.m`` found in the plan's rules before the RTL was
written. The training architecture document describes those copies. Rows
T29 to T40 come from a second review, of the changed plan and the
specification, one row per finding in that review's order. Row T41 comes
from a review of the tracker's rule for the source of write DQ codes, and
row T42 from a review of the restore of failing lanes. Rows T43 to T45 come
from a review of the code channel, tracker and register changes that
followed, with the review's cases shortened into listed tests. Row T46 was
found by a simulation of the RTL and row T47 by a review of the tracker's
latch. The table below gives each failing case, its severity, the fix and
the test or run that covers it. The unmarked tests are in the test lists and pass in
``make test``, except trn_track_write, which is a listed known issue. Tests
and checks marked * are planned and not written, as the known issues list.
The model runs are ``make model``.

====  ==========================================================  ===========  ==========================================================  ==============================================
No.   Failing case                                                Severity     Fix                                                         Covered by
====  ==========================================================  ===========  ==========================================================  ==============================================
T16   Byte 8 with a fly-by of 1.4 CK. The CK level sampled by     high         Write leveling fixes the phase only. A write-leveling       trn_write_train_1 and 2, trn_train_accuracy_1
      DQS repeats every CK, so the sweep found its first 0 to 1                cycle select after the read path is trained writes and      to 3
      at 0.3 CK, one CK early, out of reach of the write DQ                    reads back the training row at each whole CK that fits
      delay.                                                                   and keeps the first that reads back.
T17   1 tap per 1,000 cycles for 400,000 cycles is a 400-tap      high         The targets use ramps that change direction with            trn_track_read, trn_drift_field_limit
      ramp, and the read DQS field holds 128 taps, so the code                 excursions of ±24 taps (read DQS, write DQ) and ±96 taps
      ran out after about 32,000 cycles.                                       (gate). A drift past a field end or the limit is flagged,
                                                                               held and raises the interrupt.
T18   Back-to-back reads, threshold 8. About fifteen bursts       high         A read epoch per rank and byte, recorded in each read's     trn_track_epoch_filter,
      sampled with the old code still return after a step,                     tag; votes of bursts with an older epoch are dropped.       trn_drift_back_to_back, proof of the
      vote again and send a second step.                                                                                                   epoch filter*, model ow_trn_handover
T19   A refresh falls due during rank 1's write leveling, where   medium       Every rank is refreshed at once on a training grant, a      trn_refresh_grant_debt, trn_refresh_two_ranks,
      only DES and MRS are allowed; and the controller acks with               debt is kept per rank, refreshes are pulled in before       trn_refresh_pull_in, model ow_trn_handover
      eight refreshes postponed, so waiting a full tREFI breaks                write-leveling and MPR modes, and long sweeps are split
      the refresh rule.                                                        with a mode exit.
T20   Byte 3's read Vref optimum is far from the default, so its  medium       Before the Vref steps a lane fails only when dead. The      trn_read_far_vref, trn_read_dead_bit,
      eye at the default failed the minimum and stopped the run;               minimum width applies after the Vref retrain. Failing       trn_read_narrow_bit,
      and a dead read bit stopped the run before a narrow write                lanes are left out of later sweeps, every step and rank     trn_write_fail_ranks
      bit or later ranks were tested.                                          still runs, and masks are kept per rank and step.
T21   The controller acks with no refresh postponed. Paying the   high         At most L = min(PULL_IN, 8 − GRANT_DEBT) refreshes are      trn_refresh_grant_no_postponed,
      grant debt of eight and then pulling in eight more before                pulled in before a mode, and a sweep in the mode is split   model ow_trn_handover
      write leveling puts sixteen refreshes ahead of the DRAM's                once the debt reaches PULL_IN − L − 1.
      schedule, and DDR4 allows eight.
T22   ABORT right after a grant, one refresh interval passes,     medium       Before every hand-back each present rank with a refresh     trn_refresh_handback_owed*,
      and the restore hands back without a REF. The controller                 debt is refreshed.                                          model ow_trn_handover
      resumes with a refresh owed that it does not know of.
T23   The controller acks in the cycle in which ABORT withdraws   medium       The grant is taken only while the block's request is        trn_grant_ack_at_withdraw*,
      the request. The registered request is still high, so the                still up in the ack cycle.                                  model ow_trn_handover
      DFI path granted with no run to use it.
T24   A run ends and a window falls due while the controller      high         A new request is made only after the previous hand-back     trn_window_after_run_handback*,
      has not yet dropped its ack. The window took the old                     has completed (STATUS.OWNED clear), with the request low    model ow_trn_handover
      grant for its own and lost the DFI in mid-window.                        for at least one cycle in between.
T25   A controller WR just before it acks a window request. The   high         No code is transferred between a grant and the write        trn_window_probe_after_write*,
      window wrote its probe write DQ code at once, and the                    switch.                                                     model ow_trn_handover
      controller's write data reached the PHY within the apply
      time and could be written with the probe delay.
T26   An override of a read DQS code, and a mission read          medium       A byte counts no votes from the transfer of any read DQS    trn_track_override_in_flight*,
      enabled in the next cycle that returns before the epoch                  or gate code of it until its epoch advances.                model ow_trn_handover
      advances. It votes with the old epoch although its code
      was changing.
T27   Overrides of one byte's read code back to back while a      low          Overrides of read DQS and gate codes are at least 36        trn_track_override_burst*,
      read is in flight. The two-bit epoch wraps and the old                   cycles apart, longer than any read round trip.              model ow_trn_handover
      burst votes.
T28   A controller RD just before the ack with its read enable    medium       The write switch, which the block's first read waits        trn_handover_read_in_flight,
      still to come, and the block's first read. The plan left                 for, also waits until every controller read decoded         model ow_trn_handover
      the two read enables apart only by timing margins.                       before the grant has sent its enables.
T29   The write Vref scan runs about 60,000 cycles in VrefDQ      high         VrefDQ training mode is a no-refresh mode like write        trn_train_time, trn_refresh_wr_vref_split*
      training mode, where DDR4 allows no REF, and no rule                     leveling and MPR. Refreshes are pulled in before it, and
      refreshed it. The DRAM was owed about 26 refreshes, or got               the scan is split at a point boundary with MR6 A7 = 1,
      a REF in a mode that forbids it.                                         A7 = 0, tVREFDQE, REF, MR6 A7 = 1 and tVREFDQE.
T30   The controller acks in the cycle after the grant limit ran  high         The grant rule is unchanged and every section treats an     trn_grant_late_ack, trn_grant_ack_at_withdraw*
      out, or in the cycle of an ABORT. No grant is taken, but                 ack first sampled in the abort cycle as no grant. A
      the controller resumed as after a grant with nothing                     controller that sees phymstr_req low in its ack's first
      postponed, so up to eight refreshes were lost.                           cycle or the next resumes with the refreshes it had
                                                                               postponed.
T31   ABORT during the grant debt with the DRAM's refresh         medium       After the hand-back of a training grant the controller      trn_refresh_grant_debt,
      interval ending just after the grant. The block hands back               counts one refresh as postponed, so it postpones at most    trn_refresh_handback_phase*
      with its own count at zero while the DRAM is owed one, and               seven more.
      the controller postpones eight more.
T32   A write eye drifting 1 tap per 50,000 cycles with GUARD 4.  high         WIDTH.GUARD resets to 1 (WIDTH 0x00011010), which keeps     trn_track_write, trn_register_reset_access
      Both probes pass until the code is about 4 taps off,                     the dead band inside the target.
      against the target of ±2 taps.
T33   The window decided from the tracker's current write DQ      high         Each byte's center is latched at the window's start, once   trn_track_window, trn_track_write
      value, which its own right probe had overwritten. A byte                 the code output register is empty, and the decision is
      whose probes both passed was restored to the right probe,                taken from it. Probe transfers change neither the current
      16 taps off center.                                                      nor the trained value. The decision sets the current one.
T34   A PHY that returns reads 30 cycles after the enable, which  medium       The right probe's codes go out once the left write's last   trn_track_write, trn_window_slow_return*
      the specification allows. The right probe waited for the                 data enable has passed, about 51 + R cycles. The 96-cycle
      left read, so the window took 55 + 2R = 115 cycles against               bound is stated for a read latency up to 30 cycles.
      96.
T35   The PHY stalls ready while an override waits in the output  medium       A waiting step is dropped when a sweep code or an override  trn_track_override,
      register, and a tracking step computed from the old code                 of the same code is transferred. The override buffer is     trn_track_step_after_override*,
      follows it and undoes it. An override presented before a                 held from a window's request to its hand-back or refusal,   trn_override_in_grant,
      window's grant went out inside the window and was                        and the first probe code waits for an empty output          trn_track_late_dq
      overwritten.                                                             register.
T36   START accepted in the cycle a window falls due. BUSY is     medium       A window is taken only with BUSY clear. A START accepted    trn_seq_window, trn_window_start_same_cycle*
      set only in the next cycle, so the window raised a type-0                from that cycle on requests the DFI after the window's
      request that either ran with BUSY set or was taken by the                hand-back or refusal.
      run.
T37   One write-dead DQ fails its whole byte in WL_CYCLE. The     medium       WL_CYCLE keeps per byte the candidate at which the most     trn_write_fail_ranks, trn_eye_first_pass
      byte is reported instead of the bit, and its seven good                  unskipped bits pass, the lowest on ties, and fails a byte
      bits get no write training.                                              only when no bit passes at any candidate. WR_EYE then
                                                                               fails the bit alone.
T38   Mission traffic to one rank is writes only for 10,000       medium       The read-tracking target holds with at least one mission    trn_track_read, trn_drift_idle_windows
      cycles, and its read codes fall 10 taps behind a drift of                read burst per 16 cycles to each tracked rank. The plan's
      1 tap per 1,000 cycles. Two window reads follow only about               claim that window reads keep read tracking on target is
      one tap per 200,000 cycles.                                              dropped, and the rate they follow is stated.
T39   The PHY holds phy_code_ready low for 5,000 cycles in a      medium       The PHY's contract is to take every code within 16 cycles   trn_read_train_1, PHY model's ready-bound
      window or a mode sweep. The block refreshes only at point                of its presentation. The PHY model keeps to the bound and   check*
      boundaries and windows issue no REF, so the DRAM is owed                 checks it.
      nine refreshes.
T40   The plan recorded a read's epoch when its enable reached    low          The specification's rule stands, with the tag and the       trn_track_epoch_filter,
      the PHY, one cycle after the register stage, so a burst                  epochs taken in the cycle the burst's first enable enters   trn_track_override_in_flight*
      sampled with the old code could carry the new epoch and                  the register stage. Its wording gives both sides of an
      vote.                                                                    epoch change.
T41   Rank 0 is tracked and the PHY takes each code 15 cycles     high         Outside training only the probe and decided codes of a      trn_track_late_run_dq,
      after it is presented. ABORT during WR_EYE leaves byte 7's               window whose centers are latched leave the tracker's        trn_override_run_end
      and 8's codes of point 31 (124) in the output register.                  values alone. Every other write DQ code sets the current
      The run hands back within about 12 cycles and TRAINING                   and the trained value, so codes of a run that are
      clears before both transfers, so the tracker left them                   transferred after its end are counted.
      out. After RANKS.LOAD the trained value was 120, and the
      first window moved the code 3 to 5 taps with no drift.
T42   Two CODE_DATA writes of byte 3's gate code (1500, then      high         A step's shadow copy of the master copy also waits until    trn_restore_gate_override_in_flight
      1603) just before START of a GATE run with the byte out                  no override of the run's rank is at the code store's input
      of reach. The second waits out the 36-cycle spacing of                   or in its output register. The step's first sweep code
      gate overrides, reaches the PHY after the shadow copied                  waits for the copy.
      1500, and the failed byte was restored to 1500.
T43   Rank 0 is tracked with a gate threshold of 1 under gate     medium       A step's copy of the master copy also waits until no        trn_restore_gate_step_in_flight
      ramps of one tap per 40 cycles, and the PHY takes each                   tracking step of the rank is at the code store's step
      code 15 cycles after it is presented. START of a GATE run                input or in its output register, as well as no override of
      with every byte out of reach copies the master copy about                the rank in the override buffer or the output register.
      35 cycles later, while gate steps of rank 0 still wait in
      the step register and the output register. They reach the
      PHY after the copy, and failed bytes were restored one tap
      off the code held before the sweep.
T44   Requests of 18 lanes of a rank wait behind a slow code      medium       Requests of a rank that is not tracked are withdrawn in     trn_track_untracked
      channel when the rank is locked, trained or TRACK_EN is                  every cycle, with the busy bits of their lanes. A step
      cleared. Every one was still sent, one per transfer, to a                already in the step output register still goes out, and
      rank that is not tracked, and into a run's first step.                   the copy of T43 waits for it.
T45   Two read DQS overrides written about 32 cycles ahead of a   low          The register block applies the spacing before it offers a   trn_override_spaced_in_window
      tracking window's request. The second was offered, refused               read DQS or gate override, so the code channel refuses an
      by the 36-cycle spacing, and stayed offered through the                  offered override only for room or priority and the
      window's hold, so it reached the PHY inside the window.                  window's hold applies to every override not yet offered.
T46   ABORT written one cycle before the controller's ack is      medium       A run whose withdrawal meets an ack taken in the same       trn_abort_ack_sweep
      first sampled high. The DFI handshake took the ack in the                cycle keeps its request up and takes the grant with the
      cycle in which the run decided to withdraw its request, so               abort pending, so it pays the debt, precharges and hands
      phymstr_req stayed high two cycles and the block handed                  back (training interface specification, sections 3.3 and
      back with no command. The controller counted the grant as                8.6). The sequencer's checker requires a DRAM command
      taken, and the refresh debt was not paid.                                between every grant and the fall of its request.
T47   A write DQ override offered before a window's request was   high         The tracker latches the window's centers only when, in the  trn_override_refused_at_request,
      refused while a read DQS step waited behind a read DQS                   cycle before, no code waited in the output register and no  trn_track_late_dq
      override of its lane. When that override was transferred                 write DQ override of the window's rank was offered. The
      after the grant, the step was dropped and the output                     code store exports the offered flag and the tracker
      register was empty for a cycle, so the centers were                      registers it with the waiting flag. The bound checker
      latched without the override. It reached the PHY after the               also covers a transfer in the latch cycle.
      latch, and the window restored the old decision over it.
====  ==========================================================  ===========  ==========================================================  ==============================================
