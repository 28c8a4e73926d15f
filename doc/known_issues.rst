.. ===========================================================================
.. known_issues.rst : failing tests, missed targets, features not built
.. ===========================================================================

============
Known issues
============

1 List
======

Every failing test, missed target, feature not yet built and known weakness
of the block is listed in the table below with its reason. The test runner
reads the rows of kind ``test``. Such a test still runs in ``make test`` and
is reported as a known issue, so it does not fail the run, and a listed test
that starts to pass is reported as well.

========  ==================================  ==================================================
Kind      Item                                Reason
========  ==================================  ==================================================
test      issue_mixed_column                  A read-then-write element walked with the column fastest runs about 0.017 steps a cycle, below the 0.9 bursts a cycle of the architecture's budget for mixed elements. The same-row order that catches coupling between columns of one row makes each step wait for the previous step's write, so the rate is one step per read and write round trip. Walked with the row fastest, the same element runs 1.085 bursts a cycle (issue_mixed_stream).
test      top_mission_window_refusals         The window firewall is not built, so a mission request inside an active window is forwarded and answered by the controller instead of being refused with DECERR.
feature   Window firewall and drain           ow_share does not refuse mission requests inside active windows, does not drain forwarded transactions after a commit and does not check BIST requests against the closed windows. VIOL_COUNT, VIOL_ADDR and WINDOW_STATUS bits 7 to 4 and 8 stay zero.
feature   Online and diagnostic BIST runs     START is refused with PSLVERR in online and diagnostic mode, because the window firewall, the drain, the BIST window check and the token bucket that these runs need are not built. Only offline runs are supported.
feature   Token bucket                        The BIST share of section 4.2 of the architecture is not built. SHARE is held but unused, and the sharing target is not measured.
feature   Mission burst fragments             Splitting mission bursts into fragments of at most four beats is not built.
feature   Window-change error                 Error code 9 is not produced, because no window change is detected.
target    Online sharing                      BIST beats within 1/8 ± 1% of accepted beats in every 4,096-cycle window: not measured, the token bucket is not built.
check     Wait bound beside an online run      START is refused in online and diagnostic mode, so the 12-cycle mission wait bound is not measured at the top level with BIST requests competing for the AR and AW grants. top_mission_wait_bound measures it with the mission ports alone and top_mission_offline_wait beside an offline run, where mission requests are refused locally. share_grant_wait_bound measures it at unit level with BIST requests competing.
check     Firewall proof                      The window firewall is not built, so its proof is not written.
check     Bounded and undecided proofs        The wait bound and response routing of the whole ow_share are proved to depths of 22 and 12 cycles only, at two mission and two BIST IDs. The unbounded per-ID order proof of the responders (formal/route_merge.sby) and the 32-ID free-list task do not decide and are left out of ``make formal``. The free list is proved at 4, 8 and 16 IDs, and the 64 and 128 IDs of the design are checked in simulation only.
check     Layout and equivalence              ``make pnr`` (placement, routing, equivalence and the gate-level test) has not been run.
weakness  Mission outstanding limit            One port can have at most 63 requests of one ID outstanding on a channel. A further request waits at the head of its port, and this wait is not one of the exceptions to the wait bound of the interface specification, section 10.3.
weakness  Shared response channels            A mission port that holds RREADY or BREADY low stalls that response channel of the controller for every source once its output buffer is full, BIST responses included.
weakness  Write response behind local answer  A controller B held behind a refused write's local answer waits until the port has delivered that write's W beats.
weakness  Two dead lanes                      Two dead lanes stuck at opposite values fail every read in complementary passes, which takes every column and row over its threshold, so a cell fault in the same run is classified as column (one miss in 200 fault sets of top_diag_score).
weakness  Sequencer drain test                The sequencer takes the engine as drained when the issue unit is idle, compare and failure map are not busy and no step was presented or taken in the two cycles before. The two-cycle window follows from the elastic buffers of ow_addr and ow_issue and the registered idle flag of ow_issue, and must be rechecked if either changes.
weakness  RAM collisions                      The RAM wrappers return the old data on a read and write of one address in one cycle. This is the behaviour of the project's own macro models, and the Liberty files state no collision rule.
========  ==================================  ==================================================
