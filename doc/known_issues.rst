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
weakness  ID limit and the bucket              A mission fragment held at the outstanding limit of its ID is held by its own port and does not count as waiting, so idle cycles refill the bucket meanwhile. A controller that accepts requests without limit but returns data more slowly drives the IDs to that limit. A copy of share_win_share_stalled whose controller had no queue limit, run outside the make targets, gave 12.90% to 14.06% BIST beats, above the 13.5% of the interface specification, section 10.6. The share tests cap the controller at 32 or 48 open requests a channel, as a command queue does.
weakness  Share of mixed elements             An element with reads and writes keeps the steps of one row in order, so walked with the column or the row fastest over a small window it has too few requests ready to take its share. March C- walked with the column fastest over 16 rows took 1.64% to 1.83% of the beats at SHARE 32 (top_online_share_column_walk, make test). Walked with the bank group fastest it meets the target.
weakness  Holds last until the BIST is idle   The old version of a changed window is held until no BIST request is outstanding and the engine holds no op, whatever the window it belongs to. During a run, and for the whole of a diagnostic loop of a read-only element, the old rows of a window that is not in use stay closed to mission traffic, and a second commit that changes the same window stays pending until the run ends or ABORT.
weakness  BIST rate in online mode            BIST window decisions are registered, so in online and diagnostic mode each BIST channel takes at most one request every two cycles, and the BIST port is not ready in the first cycle after the block reset or after a new window set. Offline runs are not affected.
weakness  Fragment lengths tested             share_fragment_lengths runs INCR bursts of 1 to 72, 125 to 132 and 249 to 256 beats and 16 other lengths, not every length from 1 to 256, to stay within the test time-out on the coverage simulator.
weakness  Mutants of the online logic         The mutant table was drawn before the windows, firewall, drain, bucket and fragments were built, so none of its rows lies in that logic. Their faults are covered by the share and top-level tests and the bound checkers only.
check     Bounded proofs                      The wait bound and response routing of the whole ow_share are proved to 22 and 10 cycles only, at two mission and two BIST IDs, reads of four beats (wait) or one fragment (route), single-beat writes, SHARE zero and no window, so no BIST grant in online mode takes part in them. The firewall proof decodes with one fixed map. The per-ID order at the port merge, the free list at 64 and 128 IDs, the firewall, the drain and the bucket are proved unbounded. The 32-ID free-list task does not decide and is not run.
target    Layout of ow_fmap                   ``make pnr UNIT=ow_fmap`` leaves 1,067 router DRC violations on M4 beside the pins of its 20 macros, so extraction and the corner timing do not run. After global route the setup slack was +1119.5 ps and the hold slack +5.7 ps. Two attempts were made (a wider macro halo and a lower fill was worse, 3,838 violations).
target    Hold of ow_share                    ``make pnr UNIT=ow_share`` misses hold at the fast corner by 23.8 ps (total -57,383 ps over 9,168 endpoints) on short register-to-register paths such as the skid to main register of the port output buffers, because the flow's hold repair stops at its buffer limit. Setup is met at both corners (+658 ps and +936 ps). Two attempts were made, the better one of an earlier RTL missing by 22.0 ps.
check     Gate-level March run                The March C- run on the synthesized ow_top does not finish on the simulator, which runs the netlist at about 1.5 ns of simulated time a second against the 351 us needed, so ``make gates`` fails at its three-hour time-out. The reset check of the netlist passes.
check     Equivalence with x                  For ow_issue, ow_fmap, ow_regs, ow_seq and ow_share the reference of the equivalence check holds values that the RTL leaves open (reads past the end of an array), and the proof takes those values as any value.
check     Layout of changed units             ow_issue and ow_fmap were laid out on an earlier copy of their RTL and have changed since (the idle flag of ow_issue, the register read port of the bitmap in ow_fmap). ``make pnr`` was not run on them again.
========  ==================================  ==================================================
