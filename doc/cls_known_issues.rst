=========================
Classifier Known Issues
=========================

1. Open issues
==============

The classifier carries the open issues below, each with a line and a reason.
No classifier test is listed as a known failure.

1.1 Release and sign-off
------------------------

The state of the classifier's release and sign-off steps is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and status
   * - Not released
     - ID reads revision 0.1, and section 5.2 of the Classifier Interface
       Specification states that the block has not been released.
   * - Layout of three units not clean
     - ``make pnr-cls`` wires every net of every unit, but leaves router DRC
       violations in the lookup (713, of which 135 are shorts), the policer
       (2,484, 445 shorts) and the register unit (431, 84 shorts). Nearly
       all lie on the horizontal pin layer at the pin columns of the
       register-file macros, where a column faces another macro's pins or
       the ports at the die's edge. No parasitics are extracted from wires
       with shorts, so these units are not timed at sign-off and the target
       fails. The estimate after global routing met both corners in each,
       with worst setup slack of +1,100 ps, +709 ps and +1,057 ps and worst
       hold slack of +17 ps, +19 ps and +27 ps. A unit whose layout stops
       is laid out again at every run of the target. No RTL was changed.
   * - Layout settings tried
     - With the traffic manager's settings alone the router left between
       370 and 19,557 violations in each unit with macros, and unrouted
       nets in the lookup, the policer and the register unit. Moving each
       macro so that its pin column lies off the vertical tracks cleared
       the egress unit and left 319, 410, 2,501 and 431 violations in the
       frame buffer, lookup, policer and register unit. A 5 um halo in a
       core at 30% utilization then cleared the frame buffer and brought the
       policer to 1,895, but raised the lookup to 847 and the register unit
       to 640, so only the frame buffer and the policer keep it. The lookup
       and the policer were last synthesized again with every register kept,
       for the equivalence proof, and routed with 713 and 2,484 violations.
   * - Frame buffer misses hold at its inputs
     - The frame buffer routes clean, but its hold slack is -130 ps at the
       slow corner and -65 ps at the fast one, on 187 endpoints. Each
       failing path runs from an input port (such as ``frame_free`` or
       ``s_axis_tdata``) through a few gates into a register. The clock
       tree reaches these registers about 310 ps after ``clk``, the inputs'
       minimum delay is 2% of the period (56 ps), and hold repair stopped at
       its limit on added buffers. The wider halo and larger core that clear
       the routing also lengthen the tree. Hold on such a path is mended in
       layout, so no RTL fix is indicated.
   * - Units laid out alone
     - Each unit is laid out alone, with 30% of the core period outside it
       at every port between units, as in the traffic manager, so the units
       are not proven to meet the clock once joined. Device ports keep the
       budgets of the classifier's top-level constraints.
   * - Routed netlists of three units checked by hand
     - The target proves only units whose layout finished. The routed
       netlists of the lookup, the policer and the register unit were proven
       equal to their RTL by the target's equivalence step run by hand.
   * - Two planted faults waived
     - The classifier's 31 planted faults run in CI (``make mutants-cls``):
       27 are killed, 2 proved equivalent and 2 waived with reasons in the
       table (m10, m11).
   * - Proofs bounded, small and narrowed
     - The proofs of ``make formal`` (Classifier Test Plan, section 8) run at
       8 beats, 4 records and frames of 3 written beats, and at 2 policers
       and 2 profiles. Only the frame buffer and egress's ownership, order
       and data are proven unbounded. The waits are proven from reset to
       depth 22, the policer's loop entry to depth 34, and its color and
       levels to depth 18 with rates below 256 and elapsed times below 64
       cycles, so the products of the upper three rate bytes and long
       elapsed times are checked only in simulation. Data and ``tuser`` are
       compared on 2 bits, and ``tkeep`` takes only masks contiguous from
       byte 0 and those masks with byte 0 cleared. The parser, lookup and
       register unit have no proof.

1.2 Design
----------

The design issues are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and status
   * - Small buffer has three beats of margin
     - Section 4.10 of the Classifier Interface Specification bounds the
       buffer at M + T + 1 beats while ``m_axis_tready`` is high, which is
       61 of the 64 beats of the reduced configuration. A policer that falls
       a few cycles behind could therefore fill it and hold back ``s_axis``.
       The reduced rate tests of section 1.3 run 100 Gb/s with
       ``m_axis_tready`` high and fail on a held-back beat, on an offer
       delay above D = 96 cycles and on more than 61 beats written and not
       yet sent or dropped, beyond the three that egress may read ahead. No
       beat was held back, the offer delay peaked at 60 cycles and the ports
       showed at most 33 beats (``top_cls_small_rate_2048_1``). The
       testbench cannot see the buffer, so it takes a dropped frame's beats
       as freed at its decision and bounds the buffer only from below. No
       test slows the policer, so the margin itself is not reached. The long
       waits seen in ``top_cls_small_random_1`` follow backpressure. The
       first beat that waits 304 cycles belongs to the capacity check,
       where egress is held stopped, and it is taken 3 cycles after
       ``m_axis_tready`` rises. The cycles of ``s_axis_tready`` held back
       with ``m_axis_tready`` high (358) are a sum over the run. Their
       longest unbroken stretch was 7 cycles, a first beat waiting for a
       record right after ``m_axis_tready`` had been low.
   * - Header cleared by ``tkeep``, not by length
     - The buffer clears the header bytes beyond a frame's end by its
       ``tkeep`` rather than by the length L. The two differ only for a frame
       that breaks the ``tkeep`` rule, which is dropped. The decision of such
       a frame can carry a ``last_bytes`` of zero, which egress never uses.
   * - Flow table sizes
     - The number of flow table sets must be a power of two up to 1,024,
       which elaboration checks.
   * - Unknown values reaching operators
     - The structural check (``make elab-cls``) warns 17 times that an
       unknown value written in the RTL may reach an operator, where
       simulation reads 0 and a netlist may take any value: 13 lines of the
       parser, 2 of the frame buffer and 2 of the register-file macro model.
       They have not been analysed.
   * - Nets over the design-rule limits
     - Full-size synthesis (``make synth-cls``) lists 939 nets over the slew
       limit and 35 over the capacitance limit. Of the slew nets, 419 are in
       the register unit, 335 in the policer and 180 in the lookup. In the
       policer they are the unbuffered reset, wide select nets and nets into
       macros. They are left to layout.
   * - Policer macros
     - The policer takes 151 of the classifier's 226 register-file macros in
       ``make synth-cls``, most of them for the class policer state, as the
       RAM wrapper chose them.
   * - Register unit's synthesis margin is thin
     - ``make synth-cls`` of the RTL with narrowed index fields gives the
       register unit +34 ps at the slow corner with ideal wires, and its
       layout estimate meets the clock with 1 ps to spare, on the path from
       the service counters' update stage (``apply_q``) to their fetch
       register (``fetched_q``). Runs before the narrowing met the estimate
       with 304 ps (a path inside the class policer) and 80 ps (the same
       register-unit path), because synthesis trades spare time for area.
       The path has not been reworked.
   * - Policer levels read late
     - A read of SPOLICER or CPOLICER captures LEVEL_C and LEVEL_P as the
       policer's state stood up to about 10 cycles earlier, so it can miss
       the charge of a frame decided in that time. A sweep fill can also
       raise a level above what the frames left. The tests therefore check
       levels as a range.
   * - Profile-0 policers keep their stamp moving
     - Frames and sweep fills on a policer with profile 0 still update its
       stamp. No output shows it, because a write of the policer stamps it
       again when its profile changes.
   * - Idle cycle before a queued decision
     - Found by a cover point added for a probe to the frame buffer proof's
       harness, and kept in neither the proof nor a test. Section 4.9 of the specification promises that, with the next
       frame's decision present and ``m_axis_tready`` high, its first beat
       follows the last beat of the frame before it with no idle cycle. At 8
       beats and 4 records, with decisions one a slot, ``m_axis_tready`` low
       while one-beat frames are decided and then high for 4 cycles, egress
       sends one of them a cycle. A decision that arrives while the front
       holds one entry, a queue RAM read is landing and the RAM is empty can
       neither bypass nor be read that cycle. The frame decided 4 cycles
       before the last beat ahead of it leaves, with no dropped frame
       between, is expected in the next cycle, and ``m_axis_tvalid`` is low
       for one cycle instead. Not yet reproduced at full size. The proofs do
       not check this gap, and the testbench checks gaps only on late frames
       (section 1.3).
   * - Register answers with an error
     - The register unit returns zero for a lookup or police answer that
       carries an error, whatever data came with it.
   * - One hold register for byte counters
     - One hold register serves the high word of every byte counter, as
       section 5.6 of the specification allows. A high word read after the
       low word of another counter returns that counter's high word.

1.3 Verification
----------------

The verification issues are given in the following table. The Classifier
Test Plan gives the tests named here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and status
   * - Two cover points no longer hit
     - ``bqt_cls_tb_cov_service_write_in_window`` (a SERVICE write inside
       the window of a frame that uses the entry) and
       ``bqt_cls_tb_cov_spolicer_write_beside_frame`` (an SPOLICER write
       beside a frame of its policer) were hit in the coverage run that
       brought them in, and are not hit in ``make coverage`` after the
       reduced-configuration tests moved their services and profiles into
       the reduced tables and the proof checkers were bound into the
       testbench. The cause has not been analysed. Both are listed in
       ``COV_CLS_KNOWN_MISS``, so the report counts them apart, and it fails
       if either is hit again while listed.
   * - Profile rewrites under traffic checked at one end
     - After a rate or burst change the first frame's color depends on when
       the sweep last filled its policer. The model fills from the policer's
       previous frame, one end of the range of section 7 of the
       specification. Only ``top_cls_table_writes_1`` and
       ``top_cls_table_writes_2`` rewrite a profile under its policer,
       between all fields zero and 100 Gb/s with 1 MB bursts, where the first
       frame after an opening is green unless the policer was filled a few
       cycles before it. Every other profile write is followed by a write of
       each policer that uses it. Profile write races are thus not checked
       decision by decision.
   * - Model branches for policer and profile writes
     - The branches of a raced write are told apart by the frames' results.
       This is exact for the lookup tables. For policer and profile writes it
       relies on writes whose effect shows in the colors, which the tests
       choose.
   * - Sweep race placed blind
     - ``top_cls_sweep_race_1`` assumes that the sweep starts at policer 0 in
       the first sweep slot after ``s_axis_tready`` first rises, which the
       testbench cannot observe. A sweep that started elsewhere would pass
       without the races the test aims at.
   * - Sweep fill and a policer write met by chance only
     - No test aims a SPOLICER or CPOLICER write at the sweep slot of its
       policer. The cover point ``bqt_cls_tb_cov_sweep_beside_policer_write``
       is hit once in each of nine tests under ``make coverage``, where a
       write of the set-up lands within five slots of its policer's sweep
       fill, and later frames on the policer check the outcome. The same
       holds for ``bqt_cls_tb_cov_profile_write_then_sweep_fill``, hit once
       in ``top_cls_table_writes_1``.
   * - Level reads bounded below only at the top level
     - The model has no sweep, so the top-level tests require a LEVEL_C or
       LEVEL_P read to be at least the model's value, with no upper bound.
       The policer unit testbench checks both ends.
   * - Latency bound checked on clear paths only
     - The 32-cycle bound from a last beat to its SOP is checked only on
       frames whose path was clear, 334 of the 610 frames sent in
       ``top_cls_latency_1`` and 273 of 491 in ``top_cls_small_latency_1``.
       The rate tests check it too, but at 64 and 65 bytes the frame ahead
       is still owed when the next one ends, so at most one frame a run
       qualifies and ``top_cls_small_rate_64_2`` checks none.
   * - Combined test headroom and checks
     - ``top_cls_combined_1`` sizes Bequia-TM's headroom for 1,200 cycles of
       the testbench's own 16-port merge on top of the classifier's
       worst-case delay. The headroom peaked at 119 of 452 cells. Bequia-TM
       is checked through counters and frame IDs, not through its reference
       model.
   * - One-cycle pacing not reached at 64 bytes
     - The 64-byte rate tests pace frames at 100 Gb/s and never offer a
       one-beat frame right after a last beat. The one-cycle pacing is
       exercised in ``top_cls_errors_1``, ``top_cls_latency_1``,
       ``top_cls_backpressure_1``, ``top_cls_smoke_1`` and
       ``top_cls_rate_mix_4``.
   * - Hold-back after backpressure
     - ``top_cls_backpressure_1``, ``top_cls_small_backpressure_1``,
       ``top_cls_small_random_1`` and ``top_cls_small_random_2`` fail when a
       beat other than a first beat waits more than 3 cycles after
       ``m_axis_tready`` rises (section 4.10 of the specification), or a
       first beat more than D. A first beat can also wait for a record while
       the oldest frame drains, and the specification bounds that wait only
       through D. Every test saw 3 cycles for a later beat. First beats
       waited up to 3 cycles in the backpressure tests, 7 in
       ``top_cls_small_random_1`` and 11 in ``top_cls_small_random_2``. A
       beat that waited while ``m_axis_tready`` was low is still left out of
       the hold-back figures.
   * - Read-ahead checked as exactly three beats
     - The specification lets egress read at most three beats ahead, and the
       capacity check requires exactly three.
   * - Egress gaps checked on late frames only
     - The gap check takes a decision as present only when the frame's last
       beat was accepted more than 32 cycles before the frame ahead left,
       because the testbench cannot see the decision queue. At one steady
       size and 100 Gb/s the next frame arrives as the one ahead leaves, so
       ``top_cls_rate_64_1``, ``top_cls_rate_64_2``, ``top_cls_rate_mix_1``,
       ``top_cls_rate_mix_2`` and ``top_cls_rate_mix_3`` check no gap, and a
       frame decided early but held back for up to 32 cycles would go
       unseen. A frame of 2,048 bytes leaves within the 32 cycles, so the
       reduced rate tests hardly ever see a frame old enough and do not
       require one. They checked none, and ``top_cls_small_backpressure_1``
       checked 896. The check runs only in the rate and backpressure tests.
   * - Counters under traffic checked as a range
     - Only ``top_cls_counter_races_1`` reads and clears counters under
       traffic, on one port and one service. The testbench cannot see when
       a frame is decided, so each read is checked against a range of the
       model's counts that leaves out the frames of the last 337 cycles
       before the access (the worst-case delay plus 32 cycles), between about
       50 and 85 frames at its rate. A clear met an increment of its counter once for
       the port and six times for the service in ``make coverage``. No test
       brings a byte counter's high word above zero or a counter to its
       wrap, so the capture of a non-zero high word is checked only in the
       model's self-test.
   * - Reduced configuration at the top level
     - The top-level testbench builds the reduced configuration for 15
       tests, with the model sized to match. They are
       ``top_cls_small_smoke_1``, ``top_cls_small_port_index_1``,
       ``top_cls_small_entry_fields_1``, ``top_cls_small_registers_1``,
       ``top_cls_small_random_1``, ``top_cls_small_random_2``, the rate
       tests ``top_cls_small_rate_64_1``, ``top_cls_small_rate_64_2``,
       ``top_cls_small_rate_65_1``, ``top_cls_small_rate_2048_1``,
       ``top_cls_small_rate_mixed_1``, ``top_cls_small_rate_mixed_2`` and
       ``top_cls_small_mixed_rate_1``, ``top_cls_small_latency_1`` and
       ``top_cls_small_backpressure_1``. The rate, latency and
       backpressure tests place their services and profiles inside the
       reduced tables and cut the mixed sizes to 2,048 bytes, and their
       bounds follow from the configuration (D = 96 cycles, 61 beats). All of
       them pass. The other tests run only at full size, most of them
       because they name services, ports or profiles past the reduced tables
       (``top_cls_lookup_1`` uses services 500 to 531 and ports 4 and 5).
   * - APB corners
     - ``pclk`` is drawn between 25 and 100 MHz, far from the two-thirds
       limit of the register bridge, and each seed runs one frequency.
       Random ``pstrb`` is driven only in ``top_cls_smoke_1``,
       ``top_cls_lookup_1``, ``top_cls_resets_1``, ``top_cls_small_smoke_1``
       and ``top_cls_small_registers_1``. The sweep bound is
       still measured from the first rise of ``s_axis_tready``.
   * - Access at a core reset release placed from outside
     - ``top_cls_resets_1`` releases ``rst_n`` as the access phase of a core
       read is sampled, or places the setup phase in the first ``pclk``
       cycle after the release. When the request reaches the core depends
       on the crossing's synchronizers, which the testbench cannot see, so
       the first core cycle after the release is aimed at, not proven hit.
   * - Core access right after an APB reset
     - STATUS resets to zero with the APB domain, and section 5.1 of the
       specification gives ``pslverr`` while STATUS.ready is clear, yet
       section 6 says that an APB reset leaves the core untouched. The
       testbench therefore accepts either ``pslverr`` with zero data or the
       model's value for a core access between an APB reset and the next
       STATUS read that shows ready.
   * - Policer unit register spacing
     - The policer unit testbench leaves one idle cycle between register
       accesses, so back-to-back requests are not driven there.
   * - Model self-test outside ``make test``
     - ``make model-cls-test`` (439,229 checks) runs in CI before the tests,
       but ``make test`` does not run it.
   * - Joined test outside coverage
     - ``make coverage`` leaves out ``top_cls_combined_1``, because its
       testbench holds the full-size Bequia-TM, whose coverage build alone
       takes longer than every classifier build and run together. What only
       that test reaches in the classifier is not measured.
   * - Cover points read internal nets
     - The cover points of the classifier read the nets between its units
       and the ports of its lookup tables and policer levels by hierarchical
       name, so a renamed net or instance stops the testbench from building.
       Their windows (13 cycles for the tables, 16 for policer and profile
       writes, five slots for the sweep) are the testbench's choice and
       count a write near a frame even where the frame is not in the write's
       window of section 7 of the specification.
   * - Lines counted as not reached
     - Of the 1,284 lines of ``rtl/cls/`` that ``make coverage`` measures, 12
       are not counted and none of them is excluded: 8 case items that
       return from inside a function (``after_tags`` of the parser and
       ``decode`` of the register unit), which Verilator does not count
       although the functions run, the 2 lines of the lookup's
       ``fits_field``, a constant function that returns ``bit`` and so falls
       outside the exclusion of constant functions, and the unreachable
       default of the service counter unit's access state.
   * - Chained APB setup 1 ps late
     - Within one time step of a task, Verilator keeps only the first of two
       non-blocking writes to a variable, which left ``psel`` low on a setup
       phase chained to the access before it. The testbench therefore drives
       a chained setup 1 ps after that access completes, in every simulator.
       It is still sampled at the next ``pclk`` edge.
   * - Coverage jobs in the CI time
     - ``make ci`` now runs the classifier's coverage builds and runs beside
       its other jobs. Measured with ``make coverage-cls`` three jobs at a
       time, each build on one thread, on a machine shared with other work
       (load 15 to 30): each top-level testbench took 11 to 13 s to
       translate and about 6 minutes to compile (3 minutes 12 s on an idle
       machine), the three policer unit builds about 1.5 minutes each and
       the two parser unit builds under a minute each. The 42 runs took 170 s
       of CPU together, the longest 26 s (``unit_cls_police``). The whole
       part took 5 minutes 34 s and 15.6 minutes of CPU with its builds in
       the jobs of make. CI's last run took 37 minutes against its aim of
       30, and ``make ci`` has not been timed with these jobs.
   * - Proof properties sample the traffic in simulation
     - The bound frame checker follows one frame at a time, picked at random
       at a SOP, and compares one of its beats, and each policer level's
       checker follows one policer at a time, taken at a policer write. A run
       checks only part of its frames and operations this way and prints the
       numbers at its end. Over the 41 classifier runs of ``make test`` they
       tracked 9,246 frames, compared 2,627 tracked beats and checked
       120,917 policer operations, but only 3 frames and 33 operations in
       ``top_cls_smoke_1``. The wait checks stop for the rest of a run once
       a decision comes more than 28 cycles after its last beat.
   * - Profile-0 stamps follow the design
     - The policer reference stamps every operation with its time, as the
       level does for profile 0 (section 1.2), so no check would see a
       change of that behaviour.
   * - Delay figures differ between the documents
     - The Classifier Interface Specification (section 4.10) gives T = 28
       cycles, D = 305 and at most 173 beats held, the Classifier
       Microarchitecture (sections 2.5 and 2.6) T = 27, D = 304 and 172. The
       bound wait checks take T = 28.
