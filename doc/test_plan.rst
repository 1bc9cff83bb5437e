=====================
Bequia-TM Test Plan
=====================

1. Environment
==============

Every top-level test runs the full-size block in one self-checking testbench.
Scapy-built frames enter through an ingress driver with upstream port models,
and MAC transmit FIFO models return credits at each port's rate, one cycle or,
where a test asks for it, 1 to 4 cycles after each beat leaves. A C reference
model, written from the specification and reached over DPI, predicts every
frame's egress bytes and order within its queue, every admission decision from
the occupancy at decision time, the ``pfc_xoff`` levels, the statistics and the
long-run shares. The testbench also checks the AXI4-Stream rules at both
streams, the credit limit at every MAC FIFO and, after each test drains, that
every pool is at zero with 16,384 free cells. The design's own concurrent
assertions run in every test.

The hardest units also have a testbench of their own, and the allocator and the
queue manager's lists are proved at small sizes. The following table gives the
make targets that run them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Make target
     - Content
   * - ``test``
     - Unit tests (``unit_*``) and top-level tests (``top_*``) in the
       simulator, from a random start state of the design
   * - ``long``
     - Full-length line-rate, shaping, lossless, pause and topology runs
   * - ``formal``
     - Proofs of the allocator and the queue lists
   * - ``mutants``
     - Planted one-line faults, each run against its drawn test or the test
       of its last catch row (section 5)
   * - ``coverage``
     - Every unit and top-level test of ``make test`` under Verilator, with
       line, branch and cover-point counts
   * - ``gate``
     - The full-size synthesized netlist in place of the RTL, from unknown
       state, on one top-level test (``top_smoke_1`` by default). The
       reference model checks it as it checks the RTL, except for the ingress
       port of each decision report, which synthesis removes because no unit
       reads it
   * - ``gate-reset``
     - The full-size synthesized netlist leaves reset from unknown state with
       every control output known, and its registers answer

``make ci`` runs the lint, the structural check and the frame library check,
and then the proofs, mutants, coverage runs and tests side by side in the
jobs of make, the longest first. The coverage build and runs take a make of
their own, because the runs wait for the build. Each target's summary is
printed once every job has ended, in the order proofs, planted faults,
coverage and tests, with the classifier's planted faults last. A mutant's
baseline is the result of its test in the same run.

Each top-level test in the Makefile names a testbench test, a seed and its
arguments. Most are named ``top_<name>_<seed>``, but ``top_line_rate_6`` runs
``line_rate`` with seed 2, ``top_random_<n>`` runs ``random_traffic`` and
``top_disable_1`` runs ``disable_mid_frame``.

2. Features and tests
=====================

2.1 Use cases
-------------

The use cases of the requirements are exercised as given in the following
table. Section 3 lists the cover points by name, and the runs of ``make long``
are named by their Makefile entry.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Use case
     - Tests
     - Cover points
   * - 1. Line rate with all 16 ports backlogged and 1,024 services active,
       every port within 0.5% at any size from 64 to 9,216 bytes, 148.8 Mpps
       at 64 bytes
     - ``top_line_rate_1`` and ``top_line_rate_6`` (four 25 Gb/s ports, 64
       bytes, two seeds), ``top_ingress_rate_1`` (``s_axis_tready`` slot by
       slot at 148.8 Mpps), ``top_line_rate_2`` (16 ports, 65 bytes),
       ``top_line_rate_3`` (four 25 Gb/s ports, alternating 64 and 65 bytes
       and 9,216 bytes), ``top_line_rate_4`` (16 ports, 64 bytes, every
       service backlogged, service bound), ``top_line_rate_5`` (16 ports,
       alternating 64 and 65 bytes), ``top_line_rate_exact_1`` (16 ports
       offered exactly their line rates in 65-byte frames after a backlog of
       48 frames a port, four placements of the 25 and 10 Gb/s ports, rate,
       MAC idle time while a frame waits and backlog growth per port, credits
       returned 1 to 4 cycles after each beat leaves), ``top_line_rate_exact_2``
       (the same checks on four 25 Gb/s ports with the other 12 disabled,
       each port's 48 frames sent as one burst, four placements of
       200,000-cycle windows, among them ports 1, 2, 10 and 15 and four
       adjacent ports). In ``make long``, 200,000-cycle windows:
       ``line_rate`` and ``line_rate_mix16`` (64, 65 and alternating sizes on
       four and on 16 ports), ``line_rate_large`` and
       ``line_rate_mix16_large`` (1,518, 9,216 and mixed sizes on four and on
       16 ports), ``line_rate_exact_quad_64`` and ``line_rate_exact_quad_65``
       (the four-port exact case over 12 placements),
       ``line_rate_exact_quad_over_64`` and ``line_rate_exact_quad_over_65``
       (each port offered 10% above its line rate, rate and idle checks
       only, over eight placements). The 65-byte run above line rate has a
       100,000-cycle window, because over 200,000 cycles its backlogs would
       outgrow the shared pool and frames would be dropped
     - DWRR turn ends, bank conflicts, shaper conformance changes
   * - 2. Sync that never waits: SOP to SOP within 120 cycles plus the frame
       in progress, timestamp unchanged, order kept
     - ``top_express_1``, ``top_sync_jumbo_1`` and ``top_sync_credit_1``
       check the latency bound on every sync frame. The reference model
       checks the timestamp and the order of every express frame in every
       test. ``top_express_cap_1``, ``top_express_disabled_1``
     - Express against scheduled at frame start, express cap changes
   * - 3. No lossless drop with a 4 us upstream response while lossy classes
       overflow
     - ``top_lossless_1`` (incast at 25, 10 and 1 Gb/s), ``top_admission_1``,
       ``top_stats_1``, ``lossless`` in ``make long``
     - Admission outcomes, pool and headroom states, XOFF transitions
   * - 4. Shaped nodes within 1% or one frame over every 100 us window, DWRR
       shares within 2% of the fluid computation
     - ``top_shaping_1`` (windows, and shares at the queue, service and site
       levels), ``top_dwrr_overdraft_1`` (quanta below the frame length),
       ``top_sched_work_1`` (excess turns at 3:1), ``top_shaped_siblings_1``
       (services shaped to 0.5, 2 and 3 Gb/s beside unshaped siblings at
       quanta of 9,216 bytes, frames of 64 to 1,518 bytes),
       ``top_shaped_services_busy_*`` (a shaped service beside other busy
       sites of its port), ``unit_shp``, ``shaping`` in
       ``make long``
     - Shaper conformance changes, DWRR turn ends

2.2 Boundaries and units
------------------------

The block boundaries and the units of the requirements are exercised as given
in the following table. The testbench checks the AXI4-Stream rules at both
streams and the credit limit at every MAC FIFO in every top-level test, so
those checks are not repeated per row.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover points
   * - Ingress fields in ``tuser`` (queue ID, port, priority, color, 80-bit
       timestamp), with random values in the bits of non-SOP beats
     - Every top-level test, ``top_random_1`` and ``top_random_2`` (``tuser``
       noise)
     - Admission outcomes per color
   * - Egress with ``tdest``, per-port credits and any ``m_axis_tready``
       pattern
     - Every top-level test, ``top_random_1``, ``top_random_2`` (20% of
       cycles without ``m_axis_tready``), ``top_credits_1`` (limits 1, 2, 32
       and 255, return bursts)
     - None
   * - Received PFC pause, 8 bits per port
     - ``top_pause_1``, ``top_pause_queued_1``, ``top_pause_toggle_1``
     - Pause transitions
   * - Outgoing XOFF, 8 bits per ingress port
     - ``top_lossless_1``, ``top_admission_1``
     - XOFF transitions
   * - APB4 registers and statistics
     - ``top_table_edges_1`` (first and last entry of every table and the
       words beside it), ``top_stats_1``, ``top_errors_1``
     - None
   * - Admission: dynamic thresholds, color-aware WRED
     - ``top_admission_1`` (three alpha codes, WRED per color, the LFSR),
       ``top_stats_1``
     - Admission outcomes, admission outcomes per color
   * - Admission: lossless accounting, headroom, XOFF
     - ``top_lossless_1``, ``top_admission_1``. The reference model checks
       the pool of every admitted regular frame against the pool of its
       enqueue request
     - Enqueue pool, pool and headroom states, XOFF transitions
   * - Cell allocator: per-bank free lists, each write to a bank not being
       read
     - ``unit_calloc``, ``unit_calloc_small``, ``formal``, every top-level
       test
     - Bank conflicts
   * - Cell buffer: eight banks of 2,048 by 512 bits with crossbars
     - Every top-level test, ``unit_ram``
     - Bank conflicts
   * - Queue manager: packet and cell lists, head, tail and length of 8,192
       queues
     - ``unit_qm``, ``unit_qm_full``, ``formal``, every top-level test
     - None
   * - Scheduler: per-level pipeline, eligibility bitmaps, strict priority,
       DWRR, pause masking
     - ``top_shaping_1``, ``top_dwrr_overdraft_1``, ``top_sched_work_1``,
       ``top_vmiss_1``, ``top_topology_1``, ``top_pause_1``,
       ``top_pause_toggle_1``, ``top_line_rate_4``, ``top_shaped_siblings_1``
     - DWRR turn ends
   * - Shaper: 1,296 dual-rate buckets from 64 kb/s to 100 Gb/s refreshed
       round robin, express rate caps
     - ``unit_shp`` (rates from 64 kb/s, same-word refresh and charge),
       ``top_shaping_1``, ``top_express_cap_1``, ``top_shaped_siblings_1``
     - Shaper conformance changes
   * - Dequeue: reassembly, 16 express queues, port credits, port enable
     - Every top-level test, ``top_credits_1``, ``top_disable_1``,
       ``top_express_full_1``, ``top_release_burst_1``
     - Express against scheduled at frame start

2.3 Invariants
--------------

The invariants of the requirements are checked as given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Invariant
     - Check
     - Tests
   * - Free plus used cells equal 16,384, no cell allocated twice
     - Allocator assertions on every cycle (``bqt_calloc_conservation``,
       ``bqt_calloc_free_allocated``), FREE_CELLS and pool registers after
       every drain, the allocator proof
     - Every test, ``formal``
   * - Every admitted frame leaves exactly once, in queue order
     - The model matches each egress frame to its queue and position and
       reports any frame left over after the drain. The queue manager's unit
       testbench and list proofs check enqueue and pop at every offset
     - Every top-level test, ``unit_qm``, ``unit_qm_full``, ``formal``
   * - No lossless drop while headroom remains
     - The model counts lossless drops, DROP_COUNT[6] is read, and the
       headroom high-water is compared with R
     - ``top_lossless_1``, ``top_admission_1``

2.4 Corner cases
----------------

The corner cases of the requirements are exercised as given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Corner case
     - Tests
     - Cover points
   * - A full buffer with lossless headroom in use during a lossy burst
     - ``top_lossless_1`` (full-buffer phase)
     - ``bqt_tb_cov_lossy_drop_in_headroom``,
       ``bqt_adm_cov_headroom_beside_shared``
   * - A shaper rate rewritten while its node is backlogged
     - ``top_shaping_1`` (second interval), ``top_topology_1``
     - Shaper conformance changes
   * - A sync frame arriving mid-jumbo on a 10 Gb/s port
     - ``top_sync_jumbo_1``
     - ``bqt_deq_cov_express_over_scheduled``
   * - Alternating 64- and 65-byte frames
     - ``top_line_rate_3``, ``top_line_rate_5``, ``line_rate`` and
       ``line_rate_mix16`` in ``make long``
     - Bank conflicts
   * - PFC pause on a port with every queue under it backlogged
     - ``top_pause_1``, ``top_pause_queued_1``, ``top_pause_toggle_1``
     - Pause transitions

2.5 Resets
----------

Each reset is applied alone, under traffic, with an access in the first cycle
after it ends, as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Tests
     - Cover points
   * - Power-on from a random start state, sweep, STATUS.ready
     - Every top-level test. ``top_reset_sweep_1`` times the sweep against
       its 8,400-cycle bound after power-on and three core resets
     - None
   * - Core reset alone in mid-traffic, APB access in flight, first access
       after it
     - ``top_resets_1``, ``top_reset_domains_1``
     - ``bqt_tb_cov_core_reset_ingress_frame``,
       ``bqt_tb_cov_core_reset_egress_frame``,
       ``bqt_tb_cov_core_reset_apb_access``
   * - APB reset alone in mid-traffic, access cut off, first access after it
     - ``top_resets_1``, ``top_reset_domains_1``
     - ``bqt_tb_cov_apb_reset_apb_access``,
       ``bqt_tb_cov_apb_reset_egress_frame``
   * - Ports disabled after reset, credits loaded at enable
     - ``top_resets_1``, ``top_credits_1``, ``top_reset_domains_1``
     - None

2.6 Errors
----------

The errors of the specification are provoked as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Error
     - Tests
     - Cover points
   * - Invalid queue ID, disabled queue
     - ``top_errors_1``, ``top_stats_1``
     - Admission outcomes
   * - Shared pool, threshold, WRED, headroom, express FIFO and express pool
       drops
     - ``top_admission_1``, ``top_stats_1``, ``top_express_full_1``,
       ``top_random_1``
     - Admission outcomes, admission outcomes per color
   * - Express port disabled (reason 9) and express share (reason 10)
     - ``top_express_disabled_1``, ``top_express_full_1``, ``top_stats_1``
       (reason 9)
     - None (section 3.1)
   * - Oversize frames, bad ``tkeep``, null last beat, one-beat null frame
     - ``top_errors_1``, ``top_cut_rule_1``
     - None
   * - Credit return beyond the limit
     - ``top_credits_1``
     - None
   * - Unmapped and read-only addresses, core access during reset or sweep
     - ``top_errors_1``, ``top_table_edges_1``, ``top_reset_domains_1``
     - None
   * - Inconsistent site or service ranges during a move
     - ``top_topology_1``
     - DWRR turn ends

2.7 Concurrent operations
-------------------------

The concurrent cases of the specification's section 10 are exercised as given
in the following table. A case whose row names no test is a gap.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests and checks
   * - Enqueue and pop of one queue in adjacent slots
     - ``unit_qm``, ``unit_qm_full`` (every offset from 0 to 8 cycles), the
       list proofs of ``formal``
   * - Release and admission decision, release and charge in one cycle
     - ``top_admission_1``, ``top_lossless_1``. The model accepts either
       outcome of a release in the window. Cover point
       ``bqt_adm_cov_charge_and_release``
   * - Two express decisions for a port's last entry
     - ``top_express_full_1``. Cover point ``bqt_adm_cov_express_entries_full``
   * - Express frame start and express decision of one port
     - ``top_express_full_1``. Its decisions are exact while the port has no
       credit, and a final burst arrives while the port sends its 16 waiting
       frames. The model accepts either outcome of a start that may fall in
       the decision window, and the test fails if no decision raced one
   * - Express entry reserved and freed on one port in one cycle
     - ``top_express_full_1`` runs express traffic at the entry limit, but no
       cover point counts the same-cycle case, so it is a gap
   * - Cell write and cell read of one bank
     - ``unit_calloc``, every top-level test with the assertions
       ``bqt_calloc_offer_not_read_bank`` and ``bqt_cbuf_bank_conflict``.
       Bank conflicts cover points
   * - APB access to a RAM-held table under traffic
     - ``top_stats_1`` (per-queue counters), ``top_topology_1`` (service
       table). The access bound is checked by
       the assertions ``bqt_bridge_bound``, ``bqt_sched_csr_bounded`` and
       ``bqt_shp_csr_bound`` in every test
   * - Shaper refresh and charge of one bucket
     - ``unit_shp`` (all 64 offsets), ``top_shaping_1``, and the assertion
       ``bqt_shp_bank_no_lost_update``
   * - Scheduled and express charge of one port PIR bucket in one cycle
     - ``unit_shp`` drives both kinds of charge at random. No cover point
       counts the same-cycle case, so it is a gap
   * - Rate or burst write under traffic
     - ``top_shaping_1``, ``top_topology_1``. A 100 us window that the new
       rate can fall in is checked against the fluid bytes for every change
       point from the start of the write's access to one refresh period of
       the node after its completion, with the same 1% or one frame
   * - OVERHEAD write and a charge
     - None. Gap
   * - Hardware update and APB read of one read-only register
     - ``top_stats_1`` (statistics read low then high while counting). The
       other read-only registers are read under traffic by their tests
       without a same-cycle check
   * - LFSR write and a decision, HEADROOM_HWM write and a headroom change,
       CREDIT_ERR write and a credit error in one cycle
     - ``top_reg_races_1`` (each write swept across its event, outcomes of
       section 10 of the specification for every offset)
   * - Configuration write and a decision
     - ``top_config_race_1`` (QCFG, SHARED_LIMIT, XOFF_THRESH, HEADROOM and a
       WRED maximum), ``top_express_share_1`` (EXPRESS_LIMIT and
       EXPRESS_MAX_LEN)
   * - XOFF_THRESH or XON_THRESH write and the pair's state
     - ``top_config_race_1`` writes XOFF_THRESH under traffic, but the
       model's ``pfc_xoff`` check is blind for 1,000 cycles after each
       threshold write, so it is a gap
   * - Length limit write during a frame
     - None. Gap
   * - Topology, quantum or PRIO_MAP write under traffic
     - ``top_topology_1`` (topology), ``top_quantum_race_1`` (queue and
       service quanta). PRIO_MAP writes under traffic are a gap
   * - ``pfc_pause`` change and frame start, and a scheduling decision
     - ``top_pause_queued_1``, ``top_pause_toggle_1`` (every offset from 0
       to 39 cycles, 0 to 95 in ``make long``) with the assertions
       ``bqt_sched_commit_fifo_room`` and ``bqt_sched_pop_not_paused``
   * - Express and scheduled frame at one port's frame start
     - ``top_sync_jumbo_1``, ``top_express_cap_1``. Cover points
       ``bqt_deq_cov_express_over_scheduled`` and
       ``_scheduled_beside_capped_express``
   * - ``credit_return`` and a beat read in one cycle, enable write and
       returns, lower limit on an enabled port
     - ``top_credits_1`` (traffic with returns, returns to a disabled port
       before its enable), ``top_reg_races_1`` (lower limit on an enabled
       port, at rest and under traffic). Nothing counts a return and a read
       in one cycle
   * - PORT_CTRL write that clears enable and a frame start on its port
     - ``top_disable_1`` and ``top_express_share_1`` disable ports under
       traffic, but no test aims the write at a frame start, so it is a gap

2.8 Further features
--------------------

The features below are exercised by the tests given in the following table.
The cases of the design review name their tests in the Bequia-TM Design
Review.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Tests
   * - Pause applied again at frame start to descriptors already waiting
     - ``top_pause_queued_1``
   * - Pause released or pulsed at every offset around a decision of a port
       without credit, with the assertion that a commit never finds its FIFO
       full
     - ``top_pause_toggle_1``, ``pause_toggle`` in ``make long``
   * - Releases at most one a slot, under a burst of 16 ports
     - ``top_release_burst_1``
   * - Frame start only at the grant of its first cell read
     - ``top_sync_credit_1``
   * - Express entries, pool and port share under back-to-back one-beat
       frames
     - ``top_express_full_1``
   * - Express frames for disabled ports dropped, and a port disabled with
       sync frames waiting, beside enabled ports without sync drops
     - ``top_express_disabled_1``, ``top_express_share_1`` (a port disabled
       between a frame's decision and its last beat, EXPRESS_LIMIT and
       EXPRESS_MAX_LEN written under express traffic, limits at their
       edges)
   * - Statistics read while counting, low then high word
     - ``top_stats_1``
   * - A port disabled in the middle of a frame
     - ``top_disable_1``
   * - No decision lost beside a shaped service (VMISS)
     - ``top_vmiss_1``
   * - Services and sites moved between parents and ports under traffic
     - ``top_topology_1``
   * - Site work after shaped commits, sweep lanes and excess turns
     - ``top_sched_work_1``
   * - Shaped sites beside unshaped sites at quanta of 9,216 bytes, with
       every queue offered its port's line rate. One site has a single
       service shaped to the site's own rate, and another holds its two
       shaped services below their rates. Every 100 us window of each shaped
       site and of each service whose own rate binds is checked against the
       rate plus the wait behind the port's descriptor FIFOs, and the rate
       over 400 us to 1%
     - ``top_shaped_nested_1`` (IMIX lengths), ``top_shaped_nested_2``
       (lengths of 64 to 1,518 bytes), ``shaped_nested_imix_3``,
       ``shaped_nested_imix_4``, ``shaped_nested_uniform_3`` and
       ``shaped_nested_uniform_4`` in ``make long``
   * - Services peak-shaped at 15% to 95% of their equal share beside
       unshaped siblings at quanta of 9,216 bytes, with every queue offered
       its port's line rate and the excess dropped by its threshold. Each
       100 us window, with bytes counted at each frame's first egress beat,
       is held to 1% or one maximum frame of the rate, plus the rate times
       the line time of the 28 beats that can hold back the port's next
       decision. Ports at line rate, unshaped services against the fluid
       computation
     - ``top_shaped_services_18`` (3.0 Gb/s on a 10 Gb/s port, 2.0 and
       0.5 Gb/s on a 25 Gb/s port, IMIX lengths), ``top_shaped_services_2``
       (7.917 Gb/s beside an equal share of 8.33 Gb/s, lengths of 64 to
       1,518 bytes), ``top_shaped_services_6`` (random placement),
       ``shaped_services_fixed``, ``_near`` and ``_random_1`` to ``_4`` in
       ``make long``
   * - Peak-shaped services beside one or two unshaped siblings in a site
       whose port has one or two other busy sites, at quanta of 9,216 bytes
       and a PORT_MAX_LEN of 1,518 bytes. The shaped service runs at 50% to
       95% of its equal share of its site, with a PIR burst of one maximum
       frame, and every other site holds two unshaped services. Every queue
       is offered its port's line rate, scaled down where the offers together
       would pass 130 Gb/s, and setup fails if an offer is below 1.5 times
       the queue's fluid rate. The shaped service's windows and span are
       checked as in the row above. Each unshaped service and each site is
       checked against the fluid computation over a span long enough that
       one DWRR turn and one more frame are 2% of the least of those shares
     - ``top_shaped_services_busy_1`` (10 Gb/s port, three sites of two
       services, service 573 at 89% of its 1.667 Gb/s share, IMIX lengths),
       ``top_shaped_services_busy_2`` (the same with lengths of 64 to 1,518
       bytes), ``top_shaped_services_busy_fast_1`` (25 Gb/s port, three sites
       of two services, the shaped service at 89% of its 4.167 Gb/s share),
       ``top_shaped_services_busy_random_3`` and ``_4`` (ports, sites and
       rates drawn by seed)
   * - Ports at line rate while preloaded backlogs drain with no arrivals.
       Every priority is paused while each queue is loaded with its fluid
       share of the time it is measured after the release, plus two DWRR
       turns and K + 2 frames, and all pauses are released in one cycle.
       Each port has one site whose services share a priority. One service
       is peak-shaped at 0.1 to 2 Gb/s with a burst of one maximum frame
       (256 bytes plus OVERHEAD), and its PIR level must equal that burst
       before the release. The others are unshaped. Quanta are at least
       256 bytes, a quarter of the drawn quantum on 10 Gb/s ports and
       256 bytes on 1 Gb/s ports. Every port must be within 0.5% of its line
       rate over a 100 us window, with every queue holding at least K + 2
       frames at its end. Each shaped service is checked over 100 us windows
       stepped by 500 cycles against one maximum frame plus 2 x r x P, plus
       r times the line time of the wait behind its port's descriptor FIFOs.
       Unshaped services are checked against the fluid computation within
       one turn and one frame, or 2% if that is larger, over the window on
       faster ports and over 400 us on 1 Gb/s ports. Setup fails if any such
       limit exceeds 5%
     - ``top_drain_1`` (25, 10, 10, 1 and 1 Gb/s ports at 64, 256, random
       64 to 256, 128 and random 64 to 256 bytes, then three drawn rounds),
       ``top_drain_2`` (six drawn rounds of ports, lengths and quanta)
   * - First and last entries of every register table
     - ``top_table_edges_1``
   * - DWRR quanta below the frame length at the site, service and queue
       levels, shares against the fluid computation scaled to the port's
       measured rate
     - ``top_dwrr_overdraft_1``
   * - Peak-shaped sites beside unshaped sibling sites of one port at quanta
       of 9,216 bytes, every queue offered its port's line rate, a 10 Gb/s
       port of three sites and a 25 Gb/s port of four, each shaped site over
       every 100 us window within the requirement plus the wait behind its
       port's descriptor FIFOs (section 7.3 of the specification)
     - ``top_shaped_sites_1`` (IMIX lengths, sites at 3.0, 2.0 and 7.2 Gb/s),
       ``top_shaped_sites_2`` (uniform lengths, placements and rates drawn by
       seed), ``shaped_sites_uniform``, ``shaped_sites_imix_3`` to ``_6`` and
       ``shaped_sites_uniform_3`` to ``_6`` in ``make long``
   * - Random traffic on 16 ports with egress backpressure and tuser noise
     - ``top_random_1``, ``top_random_2``, ``top_smoke_1``, ``top_smoke_2``
   * - Allocator bank choice against the read bank, at full and small sizes
     - ``unit_calloc``, ``unit_calloc_small``
   * - RAM wrappers against a reference array
     - ``unit_ram``
   * - Same-word refresh and charge of a shaper bucket at all 64 offsets
     - ``unit_shp``
   * - Port readiness, the urgency bound, the rank by frame rate and the two
       round-robin groups of section 6.3 of the specification, against the
       testbench's own model, with credit rates at, below and above the bound
       and frame rates that change at window ends
     - ``unit_sched_port``
   * - Site pick and owed site turns of section 6.3 of the specification,
       against the testbench's own model, with port ranges rewritten while a
       decision is in flight, the first decision of every port after reset
       and the port's next decision in the first cycle that sees its marks.
       Visits of sites for their owed services are checked decision by
       decision, with credit that visits spend and later commits restore,
       owed work whose priorities the decision's pause masks, and no marks
       left by a visit.
     - ``unit_sched_site``, ``unit_sched_site_2``
   * - Site work, frame and owed-work bitmaps and port work vectors of the
       scheduler against the testbench's own model in every cycle, with
       enqueues to idle sites, shaped-out sites and services in decision, the
       parent sweep with stalls and parent moves, commits that empty their
       site and the conformance correction, owed turns that change in C2 and
       C3 of a decision, sweep reads of the served service in its C3, the
       re-read of a visited service's word in C4, and each bit held within
       its lag over whole sweep passes
     - ``unit_sched_elig``, ``unit_sched_elig_2``

3. Cover points
===============

3.1 Points
----------

Cover points are cover properties and covergroup bins. They live in the
testbench (``dv/tb/bqt_tb_cover.svh``) and in the assertion sections at the
end of RTL modules. Every cover property is a single-cycle expression over
sampled values, because Verilator counts no hit of a property that spans
cycles. The points are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Group
     - Points
     - Event
   * - Admission outcomes
     - ``bqt_cov_admission`` bins ``admitted``, ``admitted_express`` and one
       per drop reason 1 to 10
     - One sample per admission decision
   * - Admission outcomes per color
     - ``bqt_cov_admission_color``, cross of the four colors with admitted
       and WRED drop
     - Decisions for regular queues that are admitted or dropped by WRED
   * - Enqueue pool
     - ``bqt_cov_enqueue_pool`` bins ``shared`` and ``headroom``
     - One sample per accepted enqueue
   * - Pool and headroom states
     - ``bqt_adm_cov_headroom_taken``, ``_headroom_emptied``,
       ``_headroom_beside_shared``, ``_express_emptied``,
       ``_express_entries_full``, ``_charge_and_release``,
       ``bqt_tb_cov_lossy_drop_in_headroom``
     - The headroom pool leaving and reaching zero, shared charges while
       headroom is in use, a port holding all 16 express entries, a charge
       and a release in one cycle, a shared-pool drop while the model's
       headroom pool is in use
   * - XOFF transitions
     - ``bqt_adm_cov_pair_xoff_set``, ``_pair_xoff_cleared``,
       ``bqt_tb_cov_xoff_rise``, ``_xoff_fall``, ``_xoff_frame_arrives``
     - A pair's XOFF state and the ``pfc_xoff`` output changing, and a frame
       of a pair in XOFF arriving within the upstream response time
   * - Pause transitions
     - ``bqt_tb_cov_pause_rise_mid_frame``, ``_pause_rise_between_frames``,
       ``_pause_fall``, ``_pause_short``
     - Pause raised on a port with and without a frame on its egress, pause
       released, and released within eight cycles of its rise
   * - Express against scheduled at frame start
     - ``bqt_deq_cov_express_over_scheduled``, ``_express_alone``,
       ``_scheduled_beside_capped_express``, ``_last_held_back``,
       ``_last_before_other``
     - An express frame starting while a scheduled frame was ready, or with
       none ready, a scheduled frame starting while an express frame waited
       for its cap, a last-cell read held back one cycle, and a last-cell
       read of a hungry port granted ahead of another cell
   * - DWRR turn ends
     - ``bqt_sched_cov_<level>_turn_<cause>`` for the queue, service and site
       levels and the causes ``skipped``, ``spent`` and ``emptied``
     - A turn passed over without credit, ended by the deficit reaching zero
       or below, or ended by the child becoming empty in its excess state
   * - Owed turns and visits
     - ``bqt_sched_site_cov_out_of_turn``, ``bqt_sched_service_cov_out_of_turn``,
       ``bqt_sched_owed_cov_spare``, ``bqt_sched_site_cov_owed_visit``
     - A site or service served ahead of its parent's pointer, a child owed
       a second turn, and a site visited for its owed services
   * - Shaper conformance changes
     - ``bqt_tb_cov_<node>_<rate>_<edge>`` for the port, site and service
       CIR and PIR states, and ``bqt_tb_cov_express_cap_rise`` and
       ``_fall``
     - Any node's state changing in either direction
   * - Bank conflicts
     - ``bqt_calloc_cov_write_diverted``, ``_no_offer_read_bank``,
       ``bqt_cbuf_cov_write_beside_read``
     - A write moved off the bank that the allocator would have chosen
       because that bank is being read, no offer because only the read bank
       holds cells, and a cell write beside a cell read
   * - Reset in each domain under traffic
     - ``bqt_tb_cov_core_reset_ingress_frame``, ``_core_reset_egress_frame``,
       ``_core_reset_apb_access``, ``bqt_tb_cov_apb_reset_apb_access``,
       ``_apb_reset_egress_frame``
     - A core reset asserted with an ingress frame in progress, an egress
       frame in progress or an APB access open, and an APB reset asserted
       with an access open or an egress frame in progress

3.2 Measurement
---------------

``make coverage`` merges the data of every run and prints each cover point
with its hit count (``build/verif/coverage/cover.txt``). It fails when a point
is never hit, when a cover property of the sources is missing from the data,
or when a line of the data cannot be parsed. A point in a module with several
instances counts the hits of all of them. The simulator runs the same cover
points in ``make test`` but does not report them.

4. Line and branch coverage
===========================

``make coverage`` runs every test of ``make test`` under Verilator with the
same seeds and arguments and measures the lines and branches of ``rtl/``. The
goal is 90% of each, over the whole design.

A test gives one verdict in both simulators. Under Verilator an error does not
stop the run, as in the simulator, so a failing test still prints its verdict,
ends with ``$finish`` and writes its coverage data. A run passes when it exits
cleanly with no ``%Error`` or ``%Fatal`` line in its log, and a top-level run
must also print its ``PASSED`` line. The target fails on a run that fails, on
a known failure of ``make test`` that passes here or writes no data, on a
missing run, on a run past its time limit and on a missing summary. The data of
a known failure is merged with the rest.

Verilator draws its random numbers from another generator than the simulator,
so a test under Verilator sees other frame choices and orders than the same
test and seed in ``make test``. The assertion sections of the RTL are
compiled and measured with the rest of ``rtl/``. The following table lists
the exclusions from the measured code.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exclusion
     - Reason
   * - Functions returning ``int``, ``integer`` or ``longint`` in ``rtl/``
     - They are constant functions, run at elaboration to size the design and
       pick RAM macros. Verilator still gives them coverage points for every
       parameter set, and none can be hit at run time
   * - The testbench, the unit testbenches and the RAM macro models
     - Only ``rtl/`` is measured. Their cover points are still counted

5. Planted faults
=================

The planted faults are one-line faults put on purpose into copies of the RTL.
``dv/mutants/mutants.tsv`` lists each with its unit, file, line, class,
operator, drawn test and old and new text. ``make mutants`` copies ``rtl/``,
plants one fault, builds the copy and runs the drawn test, or the test of the
fault's last catch row where one follows the draw. A fault is killed when that
test fails with an error from the testbench, an assertion or the cycle
watchdog, while the same test passes on the clean RTL in the same run. A
build error, a crash and a time-out are no kill. A fault that survives and has
a proof row is then shown equivalent by its Yosys script or eqy file in
``dv/mutants/equiv/``. At most two rows may be waived with a reason, and an
open row lists a survivor that is a known issue. The target prints a line per
row and the counts, and fails on any other outcome.

The first 30 lines were drawn with shuf across the units, half in control
logic, and the table was committed before any run. Later draws take only the
lines that a change added or altered, and each adds rows. A row leaves the
table only when it does not build or its line is gone. The changes made to
the table after runs are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Rows
     - Change
   * - m04, m18, m22
     - Removed after their lines left the RTL. Each had been killed by a
       catch test before. The same logic is still in the design under other
       text (the registered express limit, the drop range that ends at
       DROP_EXPRESS_SHARE, and the pointer compare of the pick), and no row
       covers it now
   * - m29, m30
     - Removed after their lines left the shaper's port buckets. m29 had
       survived, with an equivalence script that left with it, and m30 had
       no recorded outcome. Both came back as m80 and m81, with the same
       operator on the lines that now do their jobs (the refresh's floor
       test and its sum above the burst limit). m81 is killed by
       ``unit_shp`` and m80 is proved equivalent
   * - m31, m32
     - Drawn with seed 2 to replace m29 and m30, and run once before they
       were committed
   * - m33
     - Drawn with seed 3 from the statistics block only, to replace m18
   * - m19 to m24
     - Moved once to the new line numbers of the same text. No row's file,
       old or new text, operator or drawn test has been changed
   * - m11, m13
     - Waivers written after the first run. Both are now proved equivalent
       (m11 at the dequeue engine, m13 at the top level, each at 2 ports), so
       no row of the table counts as waived
   * - m34 to m41
     - The seed 4 draw came out at five control rows and three datapath rows
   * - m72 to m79
     - Drawn with seed 9 from the owed-turn change, run, and committed
       together with their outcomes
   * - m19, m73, m74, m75, m79
     - Open rows of release 1.4. m73, m74 and m75 are now killed by
       ``unit_sched_elig``, m79 by ``unit_sched_site`` and m19 by
       ``top_drain_1``, and their open rows were taken out

The classifier's planted faults follow the same rules in a table of their
own (Classifier Test Plan, section 1.11).

6. Gaps
=======

The following cases of the requirements, the specification and the design
review have no test that runs today, or a check weaker than the case needs.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Status
   * - LOSSLESS written against decisions
     - ``top_adm_race_1`` enables a class while frames of its priority are
       decided. Disabling or moving a class is done at rest only, because
       section 4.6 of the specification forbids it while lossless frames
       are buffered
   * - PORT_MAX_LEN written during a frame
     - ``top_adm_race_1`` toggles between 1,000 and 1,010 bytes, two limits
       of 16 cells, so that a frame inside the write differs only in its
       last byte count. Limits of different cell counts are not raced
   * - OVERHEAD written under traffic
     - ``top_overhead_race_1`` checks the bytes charged to a service PIR
       bucket and an express cap bucket after each write. A frame presented
       before the access starts must be charged the old value and a frame
       accepted after it completes the new one, which the specification
       implies but does not state
   * - PRIO_MAP written under traffic
     - ``top_prio_map_race_1`` moves one backlogged queue between a paused
       and an open priority. At most six of its frames may start after a
       move into the paused priority (a full descriptor FIFO, the decision
       in flight and a frame already started), a bound that the testbench
       derives and the specification does not give
   * - Register writes aimed at one core cycle
     - ``top_reg_races_1`` sweeps each write over a range of cycles, but from
       the ports it cannot tell an error in the cycle of a clear from one in
       the cycle after it
   * - A credit return beside a beat read in one cycle
     - ``top_credit_read_1`` returns each beat's credit a fixed 1 to 8 cycles
       after the beat, one port at a time, so that returns fall in every
       phase against reads at most one every four cycles, and checks the
       counts at rest, CREDIT_ERR and the MAC FIFO limit. The read cycle
       cannot be seen from the ports and no cover point counts the
       same-cycle case
   * - An express entry reserved and freed on one port in one cycle, and a
       PORT_CTRL disable aimed at a frame start
     - Not provoked (section 2.7)
   * - Scheduled and express charge of one port PIR bucket in one cycle
     - ``unit_shp`` drives both at random, but no cover point shows that the
       same-cycle case was hit
   * - Ingress ``s_axis_tready`` on the 16-port mix
     - ``top_ingress_rate_1`` checks it slot by slot on four 25 Gb/s ports at
       64 bytes only
   * - Service bound above 65 bytes
     - Checked at 64 and 65 bytes only, because at 1,518 bytes and above the
       buffer cannot hold a frame for every service at once
   * - Full-length line rate at every size on both port mixes
     - ``line_rate_mix16_large`` (1,518, 9,216 and mixed sizes on 16 ports)
       has no recorded result. The alternating point of ``line_rate_mix16``
       and the mixed point of ``line_rate_large`` run alone as
       ``line_rate_mix16_alternate`` and ``line_rate_large_mixed``
   * - PRIO_MAP written while frames of a changed queue wait
     - ``top_prio_map_race_1`` moves a queue with waiting descriptors into a
       paused priority, where no reorder can occur. The reorder case itself
       has no test. The specification asks software to avoid it
