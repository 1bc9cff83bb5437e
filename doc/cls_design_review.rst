==================================
Bequia-TM Classifier Design Review
==================================

1. Findings
===========

The classifier's plan was reviewed before design work by a reviewer who had no
part in it and was given the requirements, the plan and the ingress and
lossless sections of Bequia-TM's specification. The cases found are listed in
the following table, each with its fix and the test that covers it. Test names
are those of the classifier's test list, and each of them passes in ``make
test``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The last beat of a frame on policer X is accepted at cycle 1,000, and
       the frame reaches the policer about ten cycles later. A sweep slot in
       between fills X up to cycle 1,004 and stamps it. The frame's elapsed
       time is then negative, or wraps to a huge value, so X fills to its
       bursts and the frame is green where it should be yellow. With all
       frames on one service policer this happens about six times in 200,000
       cycles.
     - High
     - The sweep fills and stamps a policer only up to the policing time of
       the oldest frame accepted and not yet policed, or up to the current
       count less the pipeline latency when there is none. The decision
       queue is as deep as the record queue, so policing never waits on
       egress.
     - ``top_cls_sweep_race_1`` (a sweep fill of the frame's policer at each
       offset between the frame's last beat and its policing, and all
       frames on one class and one service policer with the sweep running,
       every color checked against the model)
   * - C2
     - A 9,216-byte frame of port 7 is ahead of a 65-byte lossless frame of
       a 25 Gb/s port. The later frame reaches Bequia-TM about 486 ns after
       it was offered, against the 94 ns of its own two beats and the 32-cycle
       latency. About 30 cells more than the headroom was sized for arrive
       after XOFF, and lossless frames are dropped.
     - High
     - The specification gives the worst-case delay from a frame's first beat
       offered on ``s_axis`` to its SOP on ``m_axis``, counting every beat
       ahead in the buffer (305 cycles, 847.2 ns). Integrators add it to the
       upstream response configured in Bequia-TM.
     - ``top_cls_combined_1`` (incast into Bequia-TM with jumbo frames of
       other ports ahead of lossless frames, the response configured with
       that delay, no lossless drop)
   * - C3
     - Each SOP needed a maximum frame of free buffer. After a 9,216-byte
       frame takes 144 of 256 beats, the next frame waits until the first has
       been decided and has sent 32 beats, so ``s_axis_tready`` is low for
       about 63 cycles with egress ready, which misses the rate target.
     - Medium
     - Nothing is reserved at SOP except a record. Ready falls only when the
       buffer or the records are full, and to pace frames of one beat. A
       started frame always completes, because the frames ahead of it are
       whole and the buffer holds a maximum frame. The 128 records cover the
       short frames that arrive while a maximum frame ahead is decided and
       sent.
     - ``top_cls_mixed_rate_1`` (100 Gb/s of 9,216-byte frames among 64-byte
       frames, ``s_axis_tready`` never low with egress ready)
   * - C4
     - The priority sent to Bequia-TM came from the service's CoS map. A
       service that maps DSCP 26 to lossless priority 3 on frames sent with
       PCP 0 makes Bequia-TM raise XOFF for priority 3. The link partner
       stops other frames, the DSCP 26 frames keep coming, and they are
       dropped once the headroom is used.
     - Medium
     - The priority sent is the PFC priority of the ingress port's own rule:
       the outer PCP, the port default when untagged, or a per-port DSCP map
       for DSCP-based PFC. The CoS map gives class and color only.
     - ``top_cls_combined_1`` (upstream models that pause by the per-port PFC
       priority, services that trust DSCP and MPLS TC on lossless ports, no
       lossless drop)
   * - C5
     - The classifier's core reset falls after beat 10 of a 24-beat frame on
       ``m_axis``. Bequia-TM is not reset and takes the next frame's beats as
       the rest of the cut frame. It stores a frame of the wrong length on
       the wrong queue with no error, and the next frame, a Sync, is lost.
     - Medium
     - The specification requires the classifier's core reset to be asserted
       with Bequia-TM's core reset when the two are joined, and states that
       the cut frame is lost.
     - ``top_cls_resets_1`` (core reset in mid-frame, the cut frame checked
       against the model) and ``top_cls_combined_1`` (both core resets
       asserted together in mid-traffic)
