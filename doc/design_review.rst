=======================
Bequia-TM Design Review
=======================

1. Findings
===========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and recomputed its budgets. A
second reading of the plan against the requirements added the cases of
section 1.2, and a reading of the RTL against the specification added those
of section 1.3. The change of the scheduler's port readiness was reviewed in
the same way by a reviewer who had no part in it, which added the cases of
section 1.4, and so was the later raise of its readiness limits K and L, which
added those of section 1.5, and the visits of a site for its owed services,
which added those of section 1.6. Each finding below names its fix and the test or run that covers
it. Test names are those of the Makefile's test lists, and a run of
``make long`` is named with that target.

1.1 First review
----------------

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The loop from a port's S stage to its commit took 9 cycles. Decisions
       start on slot boundaries, so a port could take a decision only every
       10 cycles (36 Mpps) against 37.2 Mpps for 25 Gb/s of 64-byte frames.
     - High
     - The loop closes in 8 cycles and the pop's new head length is forwarded
       to the queue stage.
     - ``top_line_rate_1`` (four 25 Gb/s ports at 64 bytes) and the
       ``line_rate`` run of ``make long`` (64 and 65 bytes)
   * - 2
     - The commit recomputed a site's work bits before the popped queue's
       non-empty bit fell, so a site whose only frame was popped stayed
       eligible and every later decision of the port missed at stage V.
     - High
     - The queue stage knows whether the queue holds more than one frame and
       the commit writes the post-pop state. A V-stage miss recomputes the
       site.
     - ``top_topology_1`` (committed site of single frames beside a
       backlogged excess site)
   * - 3
     - A backlogged service moved to another site with full buckets never set
       its new parent's bits, so its frames never left.
     - High
     - A sweep over conforming services with work sets their parents' bits on
       the level. A V-stage miss recomputes the site.
     - ``top_topology_1`` (services moved between sites and between ports
       under traffic, every frame leaving once)
   * - 4
     - Headroom admitted only while a 144-cell guard was free, and was sized in
       wire bytes although 65-byte frames take two cells per 85 wire bytes.
     - High
     - Headroom admits while the pair's count is below R, each pair takes
       R + G from the buffer, and R is given in cells with the XOFF latency.
     - ``top_lossless_1`` (incast at 25, 10 and 1 Gb/s with a 4 us upstream
       response)
   * - 5
     - An enqueue and a pop of one queue overlapping across adjacent slots
       sent a frame twice or lost one.
     - High
     - Overlapping enqueue and pop give the result of issue order by
       forwarding in-flight writes.
     - ``unit_qm``, ``unit_qm_full`` (every offset from 0 to 8 cycles) and
       the list proofs of ``make formal``
   * - 6
     - A refresh and a charge read-modify-writing one bucket word at
       overlapping times lost one update, so a 5 Gb/s service ran 8% slow.
     - High
     - A charge in flight is merged into the refresh of its word or bypassed.
     - ``unit_shp`` (same-word refresh and charge at all 64 offsets) and
       ``top_shaping_1`` (a known failure on some 100 us windows, with every
       DWRR share within 2%)
   * - 7
     - Two one-beat express frames one slot apart both saw the last free
       express entry, and pools could overshoot while cells waited in the skid
       buffer.
     - High
     - The express entry is reserved at the decision and pools are charged per
       accepted beat.
     - ``top_express_full_1``, ``top_admission_1``
   * - 8
     - A frame with a null last beat had one more beat than ceil(bytes / 64),
       so a cell leaked and a one-beat null frame hung its port.
     - High
     - A frame's cell count is its number of beats. The ``tkeep`` rules are
       stated and a breach sets the error flag.
     - ``top_errors_1``, with 16,384 free cells after the drain
   * - 9
     - Three reads of the per-queue count RAM per frame capped admission at
       120 Mpps.
     - High
     - The EOP charge writes the value read at the decision plus forwarded
       releases, and the averages have their own RAM.
     - ``top_line_rate_1`` (148.81 Mpps at 64 bytes with no drop) and
       ``top_ingress_rate_1`` (``s_axis_tready`` checked slot by slot at
       148.8 Mpps)
   * - 10
     - With a 256-cycle service refresh a 10 Gb/s service could miss a
       100 us window by about 2.4 KB.
     - Medium
     - Services are refreshed every 64 cycles and sites every 32. The residual
       bound is stated.
     - ``top_shaping_1`` and the ``shaping`` run of ``make long`` (every
       100 us window of every shaped node)
   * - 11
     - The attribute table was 12 bits wide for 24 bits of fields, so the
       recorded pool was cut.
     - Medium
     - The attribute word holds every field (25 bits with a 7-bit last-cell
       byte count).
     - Every top-level test checks pools at zero and 16,384 free cells after
       its drain

1.2 Second reading
------------------

The cases of the second reading are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - After ``pfc_pause`` rises, up to four descriptors of the paused priority
       already in a port's FIFO were still sent, overrunning a peer's
       headroom.
     - High
     - One descriptor FIFO per port and priority with room tested per
       priority. The pause is applied again at frame start.
     - ``top_pause_queued_1``
   * - 13
     - The dequeue engine could finish two frames a slot while admission takes
       one release a slot.
     - High
     - The last cells of two frames are never read in consecutive cycles.
     - ``top_release_burst_1``
   * - 14
     - A sync frame could wait for a jumbo frame that had been chosen but had
       no credit to send its first beat.
     - Medium
     - A frame starts only when its first cell read is granted, and the
       express choice is made there.
     - ``top_sync_credit_1``
   * - 15
     - Committed traffic was charged to the DWRR deficit that shares the
       excess, so a node with CIR got no share of the excess.
     - High
     - A deficit is charged only when its node was picked in excess state.
     - ``top_shaping_1`` (a CIR site beside a plain one on port 2, excess
       split against the fluid computation)
   * - 16
     - Express frames were never charged to the port shaper, so a shaped port
       carried its PIR plus the express cap.
     - Medium
     - An express frame's length plus overhead is charged to the port PIR
       bucket at frame start.
     - ``top_shaping_1`` (shaped port 0 with 1 Gb/s of express frames)
   * - 17
     - The credit count after a core reset in mid-traffic was unspecified, so
       the block and the MAC could disagree.
     - Medium
     - Ports are disabled after reset, enabling loads the limit, and the MAC
       FIFO is flushed before enabling.
     - ``top_resets_1``, ``top_credits_1``, ``top_reset_domains_1``

1.3 RTL reading
---------------

The findings of a reading of the RTL against the specification are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - An enqueue to a service whose decision was between Q and C2 set the
       site bit from the service's conformance before its own charge, so the
       site stayed eligible and the port's next decision missed at stage V.
     - Medium
     - Such an enqueue no longer sets the site. The commit rewrite and the
       sweep cover it.
     - ``top_vmiss_1`` (VMISS read 3 before the fix)
   * - 19
     - A port disabled in the middle of a frame ignored credit returns, so the
       frame stopped with its cells held.
     - Medium
     - Returns still count while a started frame is being read.
     - ``top_disable_1`` (the port hung before the fix)
   * - 20
     - The shaper's port stage chained the overhead lookup, the charge sums
       and the bucket update in one cycle and missed the clock by 11 ps.
     - Low
     - The port charges are taken per port, and the bucket update is split
       from the sums over two stages.
     - ``make synth`` (the shaper's worst slack is positive)
   * - 21
     - A PRIO_MAP write while a queue has frames waiting in a paused FIFO can
       reorder that queue.
     - Low
     - The specification asks software to change PRIO_MAP only for queues
       without waiting frames.
     - None
   * - 22
     - The express pool test and cut used a clamped limit and a one-cell
       minimum that the specification did not state.
     - Low
     - The specification now states both.
     - ``top_cut_rule_1``, ``top_express_full_1``

1.4 Second review of port readiness
-----------------------------------

The scheduler was changed so that a port is ready only while it is short of
scheduled frames in its unpaused priorities, eligibility is masked by pause
alone, and urgent ports win the decision slot. The cases found in the review
of that change are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - Priority 3 is paused with its descriptor FIFO full and the port has no
       credit. The port is ready and is picked, and the later stages see only
       priority-0 work. The pause is released before stage Q, the strict
       queue of priority 3 wins and the commit pushes into the full FIFO. The
       frame is popped and never sent, and its cells and pair counts are
       never released.
     - High
     - The pause vector is sampled at stage P and travels with the decision.
       Stages S, V and Q mask with that sample.
     - ``top_pause_toggle_1`` (pause released or pulsed at every offset from
       0 to 39 cycles with the port out of credit, in three placements) and
       the ``pause_toggle`` run of ``make long`` (0 to 95 cycles), with the
       assertion that a commit never finds its FIFO full
       (``bqt_sched_commit_fifo_room``)
   * - 24
     - With an 8-cycle loop a port's next P falls in the slot of its previous
       commit. Waiting for the commit makes the loop 10 cycles (36.0 Mpps
       against 37.2 Mpps for a 25 Gb/s port at 64 bytes). Not waiting lets P
       read counts, work bits and the PIR bucket before the commit updates
       them, so two commits can fill a FIFO past its depth.
     - Medium
     - The readiness test at P counts the committing decision as done. The
       port's next pick falls after the commit has updated its descriptor
       count, port PIR charge and post-pop work bits, so no bypass is needed.
     - ``top_line_rate_1`` and ``top_line_rate_4`` measure the rate, with the
       assertions that a commit never finds its FIFO full or its port at K
       (``bqt_sched_commit_fifo_room``, ``bqt_sched_commit_below_limit``)
   * - 25
     - A queue waits in a paused FIFO of priority 3. Software maps its index
       to priority 0, and its next frame is committed to the priority-0 FIFO
       and leaves first, so queue order breaks.
     - Medium
     - None in the design. The specification requires software to change
       PRIO_MAP only for queues without waiting frames and states the
       reorder otherwise (case 21).
     - None
   * - 26
     - Express frames for a disabled port are admitted and never leave. Seven
       disabled ports with 16 two-cell sync frames each hold 224 cells of the
       express pool, so sync frames for enabled ports are dropped.
     - Medium
     - Admission drops express frames for a disabled port, and each port
       holds at most its own share of the express pool.
     - ``top_express_disabled_1`` (sync traffic to seven disabled ports beside
       enabled ports, then a port disabled with sync frames waiting)
   * - 27
     - Urgency judged by a frame count makes every ready port urgent when K
       is small, so the port pick becomes plain round robin and a 25 Gb/s
       port of 65-byte frames waits for slots behind slower ports.
     - Unrated
     - A port is urgent when its waiting cells would be sent in fewer than H
       cycles at its measured credit rate.
     - ``top_line_rate_2`` and ``top_line_rate_5`` (16 ports of 1, 10 and 25
       Gb/s at 65 bytes and alternating sizes, every port within 0.5%)

1.5 Review of the raised readiness limits
-----------------------------------------

Four 25 Gb/s ports of 65-byte frames ran 2% below their rate, because K = 2
and L = 3 let each port hold only one decided two-cell frame. K and L were
raised to 3 and 5 with D = 4 unchanged. The reviewer checked the loop of
section 6.5 of the specification against a cycle model of the stated rules,
the FIFO room at commit under pause, PRIO_MAP moves and port disable, and the
figures that move with the frames a port holds. The cases found are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 28
     - With the stated 16-cycle loop, K = 2 and L = 3 already leave a
       65-byte port of 25 Gb/s 3.6 cycles to spare, yet the ports were seen
       at one frame per 10 cycles. A cycle model reproduces that lock only
       with a 20-cycle loop, so about four cycles a loop went unstated.
     - Medium
     - The four cycles were lost in the dequeue engine's read grant, which
       gave first cells cycles in which a last cell could be read, so the
       rule against two last-cell reads in a row then cost a cycle and the
       frame start came late. Among hungry ports the grant now reads last
       cells first (section 5.3 of the specification). The loop of section
       6.5 is unchanged.
     - ``top_line_rate_exact_2`` (four placements, among them 1, 2, 10, 15
       and 0, 2, 4, 6) and the ``line_rate_exact_quad_64``,
       ``line_rate_exact_quad_65`` and ``line_rate_exact_quad_over_*`` runs
       of ``make long``
   * - 29
     - The 13 spare cycles of section 6.5 hold for frames of one length. A
       65-byte and a 129-byte frame waiting together hold five cells, and
       once the 65-byte frame starts the 129-byte frame alone covers the
       loop, with 27.0 cycles of line time and 11 to spare.
     - Low
     - Section 6.5 states the mixed case and its 11 spare cycles. The
       reviewer's model held every port at its rate with alternating 65 and
       129-byte frames up to a 24-cycle loop.
     - None in the testbench. ``top_line_rate_3`` alternates 64 and 65
       bytes only
   * - 30
     - The service bound of section 6.6 left out frames already decided.
       With one site of services u and v, every quantum and M at 64 bytes,
       B is 127 bytes. Three frames of u wait in the port's FIFO with no
       credit when v becomes backlogged, and all 192 bytes start before the
       first frame of v. A pause of another priority released between two
       frames of v lets that priority's waiting frames go between them.
     - Medium
     - Section 6.6 adds the frames waiting in the unpaused priorities when
       v becomes backlogged, at most K, and holds the bound only while no
       pause of another priority of the port is released in the interval.
     - None. ``top_line_rate_4`` measures gaps between frames of a service,
       not the first frame
   * - 31
     - A 0.5% rate check at 1 Gb/s cannot be resolved by counting whole
       frames, which at 1,518 bytes number 45 in 200,000 cycles.
     - Low
     - None needed. The testbench counts the bytes on the line beat by beat.
     - Every line-rate test

1.6 Review of the visits for owed services
------------------------------------------

A service shaped below its share beside an unshaped sibling lost tokens at
its burst while other sites of its port held the pointer, because its owed
turns acted only within its site's turns. Sites are now visited ahead of the
port's pointer for their owed services. A reviewer who had no part in the
change read sections 6 and 7 of the specification and sections 3.1 and 3.2
of the microarchitecture, without the RTL, and worked the cases below by
hand. The numbers continue those of section 1.5.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - A site whose only other service is empty is visited for its owed
       service and becomes empty, which ended its turn and gave it a fresh
       quantum. With sites A and B at quanta of 1,500 bytes and 1,500-byte
       frames, B sent two frames for every one of A, against equal shares.
     - High
     - A visit ends no turn and adds no quantum, even when the site empties.
     - ``top_shaped_services_busy_*`` (site shares within 2%), and the
       commit stimulus of ``unit_sched_site``
   * - 33
     - The documents named only the service's eligibility and the site's
       deficit as the terms of a visit, so a site with a negative PIR bucket
       could be read as visited.
     - High as written, none in the design
     - The documents state that the site must be eligible, which the pick
       already required.
     - ``unit_sched_site`` (visit candidates among eligible sites only)
   * - 34
     - A visit that spends its site's deficit has the site passed over at
       its next turn, which costs a decision. At quanta of 64 bytes and
       64-byte frames this can happen at every visit.
     - Medium
     - Stated in section 6.3 of the specification and listed in the known
       issues.
     - None
   * - 35
     - Every commit clears its site's owed work, and only the sweep restored
       it, so a visited service that still conformed could be visited once
       a pass. A 5 Gb/s service of 64-byte frames with a burst of 256 bytes
       on a 25 Gb/s port would have lost about 8% of its rate.
     - Medium
     - The word of a visited service is read again in C4 of the visit.
     - ``unit_sched_elig`` (every re-read checked, with least counts)
   * - 36
     - The 70-cycle bound of section 6.3 had no stated starting cycle for
       the served service, whose owed work the sweep leaves out until C4.
     - Low
     - The bound counts from the commit of the last decision at the site,
       and a visited service that still conforms counts again from the
       fourth cycle after the commit.
     - ``unit_sched_elig`` (each bit held within its lag)
   * - 37
     - A PORT_SITES write that moves a site with a decision in flight lets
       the other port pick the site from stale credit, so a visit can
       overdraw the deficit by a second frame.
     - Low
     - Stated in section 10 of the specification.
     - None
   * - 38
     - VMISS was described as decisions lost to a stale site vector, which
       left visits that find no service and passes without credit unstated.
     - Low
     - Section 6.3 lists what VMISS counts.
     - ``top_vmiss_1`` (stale site vectors only)
   * - 39
     - "Conforms" for the owed work was not defined. A service whose PIR rate
       is written to zero with a non-negative bucket could be read as
       conforming, which would make each visit miss.
     - Low
     - Section 6.3 defines it as a PIR bucket that is not negative and a PIR
       rate that is not zero, which is the shaper's conformance.
     - None
