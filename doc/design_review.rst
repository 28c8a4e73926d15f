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
cases 11 to 16. The table below gives each failing case, its severity, the fix
or the reason for none, and the test or run that covers it. A test named here
is a line of the test lists run by ``make test``, and a model is run by
``make model``.

====  ==========================================================  ===========  ==========================================================  ==============================================
No.   Failing case                                                Severity     Fix                                                         Covered by
====  ==========================================================  ===========  ==========================================================  ==============================================
1     up(r0,w1) then down(r1,w0) with AWREADY low while reads     high         The fence waits for every context to be free, the write     top_element_fence, issue_fence_range,
      return. The fence counted issued ops only, so the first                  data pipeline and fork to be empty and both trackers to     issue_fence_one, model ow_order and
      down step read an address before its w1 was issued.                      be empty.                                                   ow_issue_pipe
2     Share 32/256, both ports saturating, bucket full. The       high         While a mission request waits on a channel the BIST is      share_grant_wait_bound, top_mission_wait_bound,
      BIST took ten grants in a row and a waiting request was                  never granted twice in a row on it.                         proof wait_arb. The token bucket is not built.
      granted in cycle 14 or 15.
3     w0 then a looped up(r0,w1), up(r1,w0) with data keyed by    high         Data depends on the seed, the address, the background and   top_march_clean_backgrounds,
      element and iteration. Every read of a good memory                       the invert bit only.                                        top_march_clean_loops
      failed.
4     A CPU read refused inside a window waited for an earlier    high         The refused request is accepted at once by a local          share_mixed_errors_one_id,
      read of the same ID, and the next read of that ID waited                 responder. Issue and completion counts place its answer     top_mission_offline_switch
      a whole round trip behind it.                                            among the ID's responses.
5     A read fail and a write SLVERR in one cycle, or a read      medium-hig   h  At most one record per read, with any storm summary in   fmap_lanes_cross_one_read,
      crossing eight lane thresholds, needed two records in a                  that record. Write errors are counted and the first is      fmap_dead_lane_row_fault, fmap_write_errors,
      cycle on a log that never stalls.                                        captured in registers.                                      top_march_fault_mix
6     A B with source 1 and an ID not outstanding wrapped the     medium-high  A response with an unused source or an ID not outstanding   share_stray_responses, top_mission_stray,
      per-ID count, and the next refused write of that ID hung.                is dropped, counted and raised as a fatal error.            top_stray_response_fatal
7     A window shrunk under BIST writes in flight refused a       medium       The BIST check uses the active windows and every old        Not built. The window logic is in the known
      write picked before the commit as a fatal error.                         window still held closed.                                   issues.
8     Online, both ports reading, BIST writing. No mission AW     high         Every BIST grant in online and diagnostic mode needs a      Not built. The token bucket is in the known
      ever waited, so BIST AWs were granted without tokens.                    token. Idle cycles add tokens.                              issues.
9     Two row faults and a stuck cell. Lane masking hid the       high         Row and column storms are summarized like lane storms, a    fmap_dead_lane_row_fault, fmap_row_column_storms,
      cell, or the rows filled the log first.                                  beat counts toward a lane storm only with at most two       top_march_fault_mix, top_diag_score_1 to 10   
                                                                               failing lanes, and diagnosis is scored against the          (199 of 200 sets)
                                                                               injected faults.
10    A traffic manager issuing AWs far ahead of its W beats      medium       A mission write enters AW arbitration once its first W      share_delayed_write_data, top_mission_late_w
      filled the write-order queue and held the CPU's AW.                      beat is at the port.
11    Overlapped steps of up(r0,w1). A rising write to column 5   high         Steps of an element with reads and writes wait until no     issue_row_order, top_march_fault_classes
      sets column 6 of the same row, but both reads issued                     earlier step on the same row holds a context, and such      (coupling), model ow_order
      before the write, so March C- missed the coupling fault.                 steps hold their context until their last response.
12    A DDR4-2400 channel leaves at least 256 idle cycles in      high         A cycle without data beats adds a token only while no       Not built. The rule is in the architecture
      4,096, each adding a token, so a 1/8 share rose to about                 mission request waits at either port.                       document and the token bucket is in the known
      19%.                                                                                                                                 issues.
13    A refused read between two allowed reads of one ID, while   high         Local R beats join a port's R stream at any beat            top_mission_same_id, top_mission_offline_switch.
      the controller interleaves a burst of another ID. Local                  boundary.                                                   The allowed-refused-allowed order on one ID
      beats waiting for the end of that burst blocked R for                                                                                needs window refusals, which are not built.
      every port.
14    16-beat mission reads on both ports cap the BIST at one     high         Mission bursts are split into fragments of at most four     Not built. The rule is in the architecture
      grant per mission grant, 1/17 of the beats.                              beats ahead of the arbiters.                                document and the fragments are in the known
                                                                                                                                           issues.
15    Dozens of hammer reads in flight can be served from two     high         Every hammer read carries a fence, so the next waits for    seq_hammer_and_pause, top_hammer_one_at_a_time
      row activations by a controller that favours open rows.                  the previous one to return.
16    A block reset with a read and a write in the controller.    medium       The specification requires the controller and both          top_reset_block_mid_traffic, top_reset_block_s2
      Old read data and owed W beats meet new transactions of                  mission initiators to be reset together with the block.
      the same ID.
====  ==========================================================  ===========  ==========================================================  ==============================================
