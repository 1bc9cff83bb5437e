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
   * - Shaped nodes miss three 100 us windows across their rate rewrites
     - ``top_shaping_1`` fails (known failure). Site 0, whose PIR is
       rewritten from 1.0 to 0.4 Gb/s under traffic with a burst of one
       1,538-byte frame, sent 10,766 bytes in one window, 1,567 bytes above
       the most that section 10 of the specification allows for any change
       point, against 1,538 allowed by the requirement and 1,560 by section
       7.3 at the higher rate. Between frames the site's lag behind its rate
       varies by about 600 bytes, so it waits with tokens in hand while other
       frames of its port go first, which section 7.3 allows. Service 64,
       whose PIR is rewritten from 0.5 to 1.5 Gb/s, sent 1,676 and 1,673
       bytes less than allowed for in two windows across its rewrite. These
       two misses came with the raised readiness limits of section 6.3, and
       their cause was not traced. Before that change its worst window across
       the rewrite was 1,536 bytes short.
       Every other window of the six shaped nodes meets the requirement
       (worst 1,440 bytes away from a rewrite), and every DWRR share is within
       2% of the fluid computation (queues 1.00%, services 1.59%). Two
       attempts were made at the site 0 figure, the owed DWRR turns of section
       6.3 and the change window of the test.
   * - Shaper misses the clock by 8 ps in full-size synthesis
     - ``make synth`` of the release 1.3 RTL meets the clock at the slow
       corner with ideal wires in every unit but the shaper, which misses it
       by 8 ps at two endpoint bits, on the path from the port bucket
       refresh's select register through the 16-port select of the settings
       and levels and the refresh adders into ``b_room``. The layout estimate
       of the same run, which counts the clock tree, meets the clock with
       39 ps to spare. The shaper's RTL is that of release 1.1, whose runs
       gave it -125, +140 and +153 ps, and release 1.2 gave it +54 ps,
       because synthesis trades spare time for area, so a unit's worst slack
       moves by about 200 ps when any unit changes. One attempt was made at
       the path (copies of the select register and the port's rate and burst
       selected a cycle ahead). It reached +63 ps but moved a rate write's
       effect one cycle past the window of section 8 of the specification,
       which ``unit_shp`` caught, so it was not kept. The shaper's
       layout at the layout configuration meets the clock with +493 ps
       (``make pnr``).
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
   * - Owed DWRR turns checked through rates only
     - No test checks owed turns decision by decision. They are checked
       through the rates and shares of ``top_shaping_1``,
       ``top_shaped_siblings_1`` and ``top_sched_work_1``. Owed turns are
       marked from the work and PIR state one cycle after the commit, not at
       the pick, and a child is owed at most two turns, so a child whose rate
       is close to its DWRR share can still wait for the pointer.
       ``top_sched_work_1`` uses quanta of 256 bytes. With quanta of 9,216 its
       sites were 4.48% from their fluid shares in a 36,000-cycle window,
       before and after the owed turns, which was run only in a copy of the
       test.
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
   * - Shaped siblings depend on the seed
     - ``top_shaped_siblings_1`` fails (known failure). Its two unshaped
       sibling services of the 10 Gb/s port carry 3.417 and 3.558 Gb/s
       against a fluid share of 3.500 each (-2.38%, limit 2%). At quanta of
       9,216 bytes a 72,000-cycle window holds about nine turns of each, so
       where the window cuts a turn moves a share by several percent. The
       test passed at seed 1 on the release 1.2 RTL, but across seeds 1 to 30
       it failed 9 times on that RTL and 13 times on this one, on sibling
       shares (up to 2.9% off) and on 100 us windows of the 3 Gb/s service
       (up to 2,365 bytes short against 1,538 allowed). The windows of
       shaped services at full quanta therefore miss the shaping requirement
       on some seeds, on both releases. The raised readiness limits of
       section 6.3 moved the phases, and the dequeue read grant's last-cell
       order, applied to the hungry ports only, leaves every seed as it was.
       No cause beyond the window's cut of the turns was traced. The same
       test passed under Verilator in ``make coverage``, whose report
       therefore takes either verdict for it and counts any other outcome as
       a failure.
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

   * - Two planted faults in the owed DWRR turns survive
     - Rows m50 to m57 were drawn from the lines changed after the previous
       draw (owed turns, bounded reads, the registered port charge and the
       register crossing). Run one by one against their tests, m50, m52 and
       m57 are killed by their drawn test, m51 by ``top_lossless_1`` (catch
       row), and m53 and m54 are proved equivalent. m55 and m56, in
       ``bqt_sched_owed``, survive ``top_random_1``, ``top_sched_work_1`` and
       ``top_dwrr_overdraft_1`` (and m55 ``top_shaped_siblings_1``), because
       no test checks owed turns decision by decision (see the item on owed
       turns). They stand in the table as open rows, which ``make mutants``
       counts apart and which do not fail it. The release 1.0 rows keep their
       outcomes: 36 killed, 6 proved equivalent and 2 waived (m11, m13).
       Rows m58 to m65 were drawn from the port pick's rank by frame rate,
       four in control logic, and run three at a time. Each is killed by its
       drawn test, ``unit_sched_port``, and m43 and m44 are still killed by
       it. m58 to m60, which corrupt the windows of frame starts and credit
       returns, pass ``top_line_rate_1`` and ``top_line_rate_2``, so only the
       unit test sees them. ``top_line_rate_exact_1`` fails without a fault
       (known failure), so it kills nothing. The whole table of 60 rows has
       not been run in one ``make mutants`` on this RTL outside CI.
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
   * - CI time close to its aim
     - ``.ci/run`` on a clean clone of the release 1.3 RTL took 29 minutes on
       8 cores, against an aim of 30, with full-length simulations running
       beside it for part of the run. A run alone was not timed.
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
       routed netlists.
   * - Full-size netlist simulation
     - The full-size synthesized netlist of the release 1.3 RTL passes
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
