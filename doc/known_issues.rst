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
weakness  Shared response channels            A mission port that holds RREADY or BREADY low stalls that response channel of the controller for every source once its output buffer is full, BIST responses included.
weakness  Write response behind local answer  A controller B held behind a refused write's local answer waits until the port has delivered that write's W beats.
weakness  Two dead lanes                      Two dead lanes stuck at opposite values fail every read in complementary passes, which takes every column and row over its threshold, so a cell fault in the same run is classified as column (one miss in 200 fault sets of top_diag_score).
weakness  RAM collisions                      The RAM wrappers return the old data on a read and write of one address in one cycle. This is the behaviour of the project's own macro models, and the Liberty files state no collision rule.
weakness  Outstanding limit per ID            A port can have at most 63 fragments of one ID outstanding on a channel, which the interface specification, section 10.3, counts as an exception to the wait bound. A 256-beat burst is 128 fragments, so its later fragments wait for the first responses of their own ID.
weakness  Share of mixed elements             An element with reads and writes keeps the steps of one row in order, so walked with the column or the row fastest over a small window it has too few requests ready to take its share. March C- walked with the column fastest over 16 rows took 1.64% to 1.83% of the beats at SHARE 32 (top_online_share_column_walk, make test). Walked with the bank group fastest it meets the target.
weakness  Fragment lengths tested             share_fragment_lengths runs INCR bursts of 1 to 72, 125 to 132 and 249 to 256 beats and 16 other lengths, not every length from 1 to 256, to stay within the test time-out on the coverage simulator.
check     Bounded proofs                      The wait bound and response routing of the whole ow_share are proved to 22 and 10 cycles only, at two mission and two BIST IDs, reads of four beats (wait) or one fragment (route), single-beat writes, SHARE zero and no window. The wait bound with windows, SHARE free and online BIST grants (``make formal-online``, outside CI, bounded at 22 cycles) found two arbiter faults, now fixed, and on the final RTL found no counterexample in 20 steps but did not decide steps 21 and 22 within 50 minutes on a loaded machine, so it has not passed. It reaches the ID limit in no trace. The firewall proof decodes with one fixed map. The per-ID order at the port merge, the free list at 64 and 128 IDs, the firewall, the drain, the bucket and the arbiter wait bound are proved unbounded. The 32-ID free-list task does not decide and is not run.
weakness  Hold buffers of ow_share            ``make pnr UNIT=ow_share`` meets hold at the fast corner with about 28,000 hold buffers, about 23% of its cell area, most of them on paths from input ports. The port constraints count the minimum input delay from the ideal clock edge while the registers sit 150 ps to 300 ps down the clock tree. A port clock with the latency of the tree would remove most of them, and is not done because it changes the port timing of every unit.
weakness  Window model cut down               To finish within five minutes the window model lets each commit change one window only while no set is pending, runs single-fragment mission reads with one outstanding, and checks op ownership through the busy mask instead of per op. Burst merging and the last-beat flag are no longer covered by any protocol model, only by the tests and the per-ID order proof.
target    Layout of ow_issue                  ``make pnr UNIT=ow_issue`` leaves 314 router DRC violations (corner, end-of-line and metal spacing on M4) between port wires and the power grid at the left edge of the core, so the unit fails its layout check and ``make pnr`` fails. Setup and hold are met at both corners (setup +1272.8 ps and +1678.1 ps, hold +47.5 ps and +8.3 ps at WC and BC), and the routed netlist is proved equal to its RTL. Two attempts were made: the core filled to 45% left 317 violations and to 35% left 314. The ow_issue RTL before the change that removed its open values routed with none at 45%. Ports kept off the left and right edges, as for ow_fmap, were not tried.
========  ==================================  ==================================================
