======================
Bequia-TM Known Issues
======================

1. Open issues
==============

The block carries the open issues below. Each has a line and a reason, and
none of them corrupts data in the tests that ran. A test listed here as a
known failure still runs in ``make test``, which counts it apart.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and status
   * - A shaped site misses one 100 us window across its rate rewrite
     - ``top_shaping_1`` fails (known failure). Site 0, rewritten from 1.0 to
       0.4 Gb/s under traffic with a burst of one frame, sent 10,766 bytes
       in the window from cycle 77,400, 1,567 above the test's highest
       figure for any change point, against the requirement's one maximum
       frame (1,538 bytes). The cause was traced decision by decision. An
       express frame had taken its port's PIR bucket negative, and the port
       was not ready for about 430 cycles while site 0 conformed with its
       FIFOs empty. That wait holds 144 bytes at the old rate and 48 at the
       new, and the window across the drop keeps the difference. Section 7.3
       of the specification allows r times the wait, about 150 bytes, above
       its 1,560. Meeting the requirement here would take a port PIR bucket
       that never holds back a conforming site, which is not in this
       release. Every other window of the six shaped nodes meets the
       requirement (worst 1,440 bytes, service 64 away from its rewrite),
       and every DWRR share is within 2% of the fluid computation (queues
       1.60%, services 1.59%, sites 0.67%).
   * - Shaper's port bucket refresh has little margin in full-size synthesis
     - ``make synth`` of the release 1.5 RTL meets the clock at the slow
       corner with ideal wires in every unit, the shaper with only 18 ps to
       spare, on the path from the port bucket refresh's select register
       through the 16-port select of the settings and levels and the refresh
       adders. The layout estimate of the same run, which counts the clock
       tree, meets it with 27 ps to spare on the same path. A run of an
       earlier state of this release's scheduler gave the shaper +148 ps and
       the estimate +5 ps. The shaper's RTL is
       that of release 1.1. Its worst slack was -125, +140 and +153 ps in the
       runs of that release, +54 ps in release 1.2, -8 ps in release 1.3 and
       -57 ps in release 1.4, because synthesis trades spare time for area
       and a unit's worst slack moves by 200 ps or more when any unit
       changes. One attempt was made at the path (copies of the select
       register and the port's rate and burst selected a cycle ahead). It
       reached +63 ps but moved a rate write's effect one cycle past the
       window of section 8 of the specification, which ``unit_shp`` caught,
       so it was not kept. The shaper's layout at the layout configuration
       meets the clock with +493 ps (``make pnr``).
   * - Ranks by rate, reasoned rather than proven fair
     - The port pick ranks ready ports by frame rate (section 6.3 of the
       specification) and the dequeue engine ranks hungry ports by read rate
       (section 5.3). A port whose rate in the latest window was zero is
       outranked by every port of its group with a rate of one or more, and
       a port held below about four fifths of a peer's rate stays outranked
       by it. That a lower-ranked port is held back only until the
       higher-ranked ports fill their MAC FIFOs rests on the line rates
       adding up to no more than the block's 100 Gb/s. Where a MAC drains
       faster than its port's rate (the testbench's 46 Gb/s drain), a
       lower-ranked port can wait until the higher-ranked queues empty. No
       test provokes such a wait. Ranking the dequeue engine's ports that are
       not hungry as well made ``top_shaped_siblings_1`` fail (a 3 Gb/s
       service at 2.923 Gb/s, 34 windows missed), so that group keeps plain
       round robin. The cause was not traced. The read grant's order of last
       cells ahead of other cells among hungry ports is bounded by an
       assertion (a port passed over by fewer grants of its own round robin
       than there are ports), not by a proof. The same order applied to the
       ports that are not hungry cost the 3 Gb/s service of
       ``top_shaped_siblings_1`` peak-rate windows on 5 of 12 seeds against
       2 of 12, so it applies to hungry ports only.
   * - Exact line-rate test limits
     - ``top_line_rate_exact_1`` and ``top_line_rate_exact_2`` fail a port
       whose MAC is idle for more than 0.5% of the window while one of its
       frames has
       waited more than 172 cycles, and a port whose backlog grows by more
       than four frames. Both limits are the testbench's, not the
       specification's, which gives no latency for scheduled frames. Every
       port offer starts in the same cycle, because with random start phases
       the fault that the test was written for showed on fewer placements
       (seed 2 passed every placement on the release 1.1 RTL). On that RTL
       the test failed every placement, with 25 Gb/s ports 0.31% to 2.34%
       short. On the release 1.3 RTL every port of its four placements is
       within 0.09%, with no idle cycle while a frame waits.
       ``top_line_rate_exact_2`` fails on the release 1.2 RTL, with every
       port of its four placements 1.90% to 2.05% short, but only when each
       port's backlog arrives as one burst, port after port. With the backlog
       interleaved over the four ports, that RTL carried every port at its
       rate, so the test sends the bursts port after port. On the release
       1.3 RTL every port of its four placements carries 25.000 Gb/s, with no
       idle cycle while a frame waits.
   * - Port charge reaches the readiness test with no spare cycle
     - The shaper registers each scheduled charge, as the length plus the
       charged port's OVERHEAD, before its port bucket adders, so the port's
       PIR and CIR conformance shows the charge two cycles after it is
       presented. The port's next pick, at the earliest
       one cycle after the decision commits, still sees it, as section 6.3
       of the specification requires, but with no cycle to spare. A later
       commit in the scheduler would break this, and no test checks it
       directly. A probe of ``top_random_1`` and ``top_line_rate_1`` found
       the closest pick two cycles after its port's charge.
   * - Service pick drives its requests combinationally
     - The 1,024-way select of stage V is split into groups of 32 whose queue
       vectors are registered, and the pick chooses among the groups. The
       head-length request and the service table address still leave from
       that pick. Registering them would make the commit either pass the head
       response into the shaper's bucket adders within one cycle or start a
       cycle later, after the port's next pick.
   * - Owed DWRR turns of services checked through rates only
     - ``unit_sched_site`` checks the site pick and the owed turns of sites
       decision by decision against its own model. No test does so for the
       owed turns of services, which are checked at the top level only. At
       the top level owed turns are checked through the rates, shares and
       100 us windows of ``top_shaping_1``,
       ``top_shaped_siblings_1``, ``top_shaped_services_*``,
       ``top_shaped_sites_*``, ``top_shaped_nested_*`` and
       ``top_sched_work_1``, and by an assertion that every child marked was
       searched by the decision that marks it and by no search since. A
       child is owed at most two turns, so a child whose rate is close to its
       DWRR share can still wait for the pointer. The visits of a site for
       its owed services are checked decision by decision at the site stage
       by ``unit_sched_site``, and the service stage's part of them (only
       owed services picked, in their excess state) only through the rates
       of ``top_shaped_services_busy_*``.
       ``top_sched_work_1`` uses quanta of 256 bytes. With quanta of 9,216 its
       sites were 4.48% from their fluid shares in a 36,000-cycle window,
       before and after the owed turns, which was run only in a copy of the
       test.
   * - Visits can cost decisions at small quanta
     - A visit takes its frame from its site's deficit without adding a
       quantum, so a site whose deficit visits spend is passed over at its
       next turn, which costs its port a decision (section 6.3 of the
       specification). With quanta of 9,216 bytes this needs a shaped
       service above its share of its site. With quanta near the frame
       length, such as 64-byte quanta and frames, it can happen at every
       visit, and a 25 Gb/s port of 64-byte frames has only about 1.4 spare
       decisions in 64 cycles, so two such sites on the port could hold it
       below line rate. This was found by a review of the visits and was not
       measured. No line-rate test runs shaped services that are owed turns.
   * - Configuration writes racing decisions, partly checked
     - ``top_config_race_1`` races QCFG, SHARED_LIMIT, a pair's XOFF_THRESH and
       HEADROOM and a WRED maximum, and ``top_adm_race_1`` races WRED_MIN,
       WRED_SLOPE, WRED_WEIGHT, PORT_CTRL enable, the enabling of a lossless
       class and PORT_MAX_LEN against admission decisions, accepting either
       value for frames inside the window of section 10 of the specification.
       Classes are disabled or moved only at rest, and PORT_MAX_LEN is raced
       only between limits of equal cell count. EXPRESS_LIMIT and
       EXPRESS_MAX_LEN are not raced. The model's ``pfc_xoff`` check is blind
       from the start of a threshold or class write until one cycle after its
       access completes. ``top_quantum_race_1`` checks quantum writes under
       traffic for loss, order and the shares after them, not decision by
       decision.
   * - Concurrent cases without a test
     - Section 5 of the test plan lists the cases of section 10 of the
       specification that no test provokes. An express entry reserved and
       freed on one port in one cycle and a PORT_CTRL disable aimed at a frame
       start are not provoked. ``top_credit_read_1`` places credit returns in
       every phase against beat reads, but no cover point shows a return and a
       read in one cycle. ``top_prio_map_race_1`` leaves out the reorder of a
       queue whose frames wait in a descriptor FIFO while PRIO_MAP changes.
       ``top_reg_races_1`` sweeps each register write over a range of cycles,
       but from the ports it cannot tell an event in the cycle of a clear from
       one in the cycle after it.
   * - Express decisions racing a frame start are checked as a range
     - ``top_express_full_1`` ends with a burst to a port that is sending its
       16 waiting frames. The testbench sees a frame start only when its first
       beat is presented, so the model accepts either outcome while the
       port's head frame may have been read, which is wider than the decision
       window of section 4.1. Every other express decision of
       ``top_admission_1`` and ``top_express_full_1`` is exact.
   * - Shaped windows beyond one frame by the wait behind the FIFOs
     - The requirement holds a shaped node to one maximum frame (1,538
       bytes) of its rate in every 100 us window. Section 7.3 of the
       specification adds r times the node's wait behind its port's
       descriptor FIFOs, which the readiness limits of section 6.3 make up to
       one maximum frame and a few cells of line time, about 700 to 1,000
       bytes at 3 Gb/s on a 10 Gb/s port. The shaped-node tests added in
       this release hold each window to that sum, and some windows pass the
       requirement's figure: 1 of 366 in ``top_shaped_sites_1`` and ``_2``
       (1,690 bytes over), 2 of 366 in ``top_shaped_nested_1`` and ``_2``
       (2,214 bytes short), none in the three CI runs of
       ``top_shaped_services``, 6 and 8 of 781 in the two long runs of that
       test (worst 1,892 bytes short), and 7 of 4,584 in the five runs of
       ``top_shaped_services_busy_*`` (worst 1,746 bytes short, 3 of them of
       service 573 on the 10 Gb/s port, whose allowance is 1,887 bytes). These windows were not traced
       one by one. Each is inside the allowance of section 7.3.
       ``top_shaped_siblings_1`` holds every window to 1,538 bytes. It passes
       at its seed, but across seeds 1 to 20 on this release it fails 9
       times: 8 on one window of a shaped service (worst 1,750 bytes short
       and 1,635 over, inside the 2,550 that section 7.3 allows) and seed 14
       on its sibling shares (3.398 and 3.631 Gb/s against 3.5). A
       72,000-cycle span holds about nine 9,216-byte turns of each sibling,
       so where it cuts a turn moves a share by several percent. Over
       442,800 cycles the shares were within 0.66% at seeds 1 to 6 on an
       intermediate state of this release. Before the owed-turn change the
       same 20 seeds failed 9 times, four of them on windows up to 2,993
       bytes short. Which seeds fail moves with changes that mark no site in
       the run (seed 2 passes and fails on two states of this release that
       both mark no site there), so the windows near 1,538 bytes follow the
       run's phase rather than the owed turns. The test passes under
       Verilator in ``make coverage`` as well.
   * - Service bound checked at small frames only
     - The service bound of section 6.6 is checked at 64 and 65 bytes only,
       because at 1,518 bytes and above the buffer cannot hold a frame for
       every service at once. ``top_pause_1`` gives each queue one frame
       length, and DWRR with mixed lengths is checked by ``top_shaping_1``.
       The pause test leaves out services whose turn spans a pause change.
       No test measures the interval before a service's first frame, which
       includes the frames already waiting (at most K), or an interval across
       the release of another priority's pause.
   * - Packed register files assume old data on masked bits
     - RAM wrappers pack narrow one-read one-write arrays several entries to a
       register-file word. A read of a word while another entry of it is
       written must return the old value in the bits whose write mask is
       clear. The macro models behave this way, but no datasheet of the
       macros states it. The proofs read the RAM models with the synthesis
       macro set, where a read that meets a write returns the old word, so
       only simulation would catch a design that relies on such a read.
   * - Queue manager list proofs at a small size
     - The order, head-view and two-service head-view proofs are unbounded,
       by induction of length one, but only at four cells and four queues
       with narrow lengths and attributes. Their invariants name the queue
       manager's pipeline registers and RAM arrays, so a renamed register or
       a changed queue-state layout fails the proof until the invariants
       follow. The invariants run only in the proof. The order, head-view,
       non-empty and link checks they support run as concurrent assertions in
       the queue manager's unit testbench.

   * - Coverage testbench translated without Verilator's gate pass
     - Verilator's gate pass took about 320 of the 390 s of CPU that the
       top-level testbench needed to translate for ``make coverage``. It
       slows on the forked wait for ``psel`` in the racing writes of the
       tests, because Verilator copies every call of those tasks into the one
       initial process of the tests. With the tests up to ``config_race`` the
       pass took 144 s, and 1 s with that fork taken out. ``make coverage``
       leaves the pass out (``-fno-gate``), and translation takes about 70 s.
       A run's coverage data came out the same byte for byte, at 1% more run
       time. Each test's call in the testbench's case list is wrapped in
       ``fork`` and ``join``, so that Verilator gives its code a C++ function
       of its own, and a new test must be added in the same form.

   * - Logic of three removed planted faults has no row
     - m04, m18 and m22 left the table when their lines left the RTL, after
       catch tests had killed them. The same logic is still in the design
       under other text (the registered express limit of the decision stage,
       the drop range of the statistics that ends at DROP_EXPRESS_SHARE, and
       the pointer compare of the scheduler's pick), and no row covers it.
       The rule for returning rows covers survivors only, so they were not
       brought back.
   * - Three planted-fault proofs at 2 ports only
     - The proofs of m11 (at the dequeue engine), m13 (at the top level) and
       m80 (at the shaper's port buckets) run at a configuration of 2 ports,
       4 sites and 16 services, to keep them within minutes. m11 was also
       proven once at full size by hand. The m80 proof connects the two
       copies through a wrapper whose port widths are written for that
       configuration, and stops with an error if a width differs.
   * - Planted faults of two draws run before their rows were committed
     - The seed 2 rows (m31, m32) and the seed 9 rows (m72 to m79) were run
       before the table held them, against the rule that a draw is committed
       before any run. Their faults were not changed after the run.
   * - Drain test sees a lost work bit at 64-byte frames only
     - ``top_drain_1`` kills m19, which clears a site's work bit while a
       sibling service still holds frames at that priority, through the
       rate of its 25 Gb/s port of 64-byte frames (3.0% slow). Its other
       ports and every round of ``top_drain_2`` stay at line rate with m19
       planted, because ports of longer frames hold enough waiting
       descriptors to cover the sweep's repair.
   * - Port pick unit test holds its inputs still
     - ``unit_sched_port`` changes waiting counts, pause, work and credit
       rates only while every port is disabled, so it checks readiness,
       urgency, the rank and the two round-robin groups, but not the cycle in
       which such a change reaches the pick. Its frame starts run on a
       priority of each port that stays paused through the phase, so frame
       rates and the rank change at window ends while ports are picked, but
       no frame start moves a count that the readiness test reads.
   * - Slang reports no narrowing by default
     - ``make lint`` runs slang with every warning an error, but slang's
       default warnings leave out narrowing conversions, which Verilator's
       -Wall reports in the same target.
   * - CI time beyond its aim
     - ``.ci/run`` on a clean clone took 35.6 minutes on 8 cores, against an
       aim of 30 and a limit of 120, while a synthesis, a layout and the two
       netlist simulations of another checkout shared the machine for about
       its first 30 minutes. It passed with 115 tests, 1 known failure, 13
       of 13 proofs, and 76 and 31 planted-fault rows with no survivor. The
       five busy-site runs of ``top_shaped_services`` added in this release
       each take 2 to 10 minutes in the simulator and up to 8 minutes in the
       coverage build, because their spans are long enough to check shares
       to 2%.
   * - Layout unit by unit
     - ``make pnr`` lays out each unit alone at a small configuration (2
       ports, 4 sites, 8 services, 2 banks of 64 cells), because even there
       the top is far past the 40,000 cells up to which a block is laid out
       whole. Each unit has 30% of the period outside it at every boundary
       port, so paths between units are not timed as joined. The layout
       configuration uses other macro types than the full design and a
       descriptor depth of 2. No power figure was measured. A unit is laid
       out again when its flattened RTL, the layout configuration, the
       constraints, the sign-off script or its synthesis settings change. The
       flow's own scripts, the router and the platform files are not in that
       key, so a change there needs the unit's stamps removed by hand.
   * - Equivalence assumptions of the layout proofs
     - ``make pnr`` proves every routed unit equal to its RTL in two steps.
       The routed netlist is compared with the synthesized one register by
       register, and the synthesized netlist with the RTL after a four-clock
       reset, with registers free and word-level cells read coarsely. Every
       unknown value of the reference is held to the RTL, since no unit reads
       past the end of an array. The dequeue and scheduler proofs take paired
       registers without a reset (flop table rows and read data) to power up
       alike in both designs, and their layout netlists keep every register
       whose power-up value outlasts the reset. The register unit's
       clock-crossing rule is checked only between the synthesized and
       routed netlists, and its proof against the RTL, which has two clocks,
       starts from both resets asserted together with no clock edge counted
       in reset, where the other units' proofs count four.
   * - Full-size netlist simulation
     - The full-size synthesized netlist of the release 1.4 RTL passes
       ``top_smoke_1`` in place of the RTL from unknown state (``make
       gate``), and holds every output but ``m_axis_tdata`` at its reset value
       while its reset is asserted and known after it (``make gate-reset``).
       The other tests were not run on it. The reset check starts at the first
       clock edge, so a reset that took effect only on an edge would pass it.
       It drives no APB access or ingress beat while a reset is asserted, and
       checks ``s_axis_tready`` high after the sweep but not low during it. The model does not
       check the ingress port of the netlist's decision reports, because
       synthesis removes that field, which no unit reads. The cell models run
       without timing.
