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
   * - Shaped node misses 100 us windows behind DWRR turns
     - ``top_shaping_1`` fails (known failure). Every DWRR share is within
       2% of the fluid computation (queues within 0.81%, services 1.59%,
       sites 0.67%). Service 64, whose PIR is rewritten from 0.5 to 1.5 Gb/s
       under traffic with a burst of one 1,518-byte frame, misses the
       requirement's 1% or one frame in 5 of 322 windows of 100 us (worst
       1,759 bytes short against 1,548 allowed), which is also beyond the
       bound of section 7.3 of the specification. Site 0 misses one window
       that straddles its rate change by 30 bytes. The node loses its DWRR
       turn while its PIR bucket is negative and its bucket then reaches its
       burst while it waits, so tokens are lost. ``top_sched_work_1`` shows
       the same effect: a service shaped to 2 Gb/s with a 1,538-byte burst
       beside an unshaped sibling reached 1.44 Gb/s with quanta of 9,216
       bytes and 2.00 Gb/s with quanta of 256, and the test uses 256.
   * - Scheduler timing at the synthesis estimate
     - In ``make synth`` every unit has 100 ps or more of slack with ideal
       clocks and wires except the scheduler, with -105 ps from the commit's
       site rewrite (``u_elig.rewrite_c3``) to the port pick (``port_dec``)
       and +95 ps to the in-flight flags. The layout estimate of the whole
       design meets 2.777 ns with 50 ps to spare. The figures move by up to
       about 250 ps between runs, because synthesis trades spare time for
       area.
   * - Service pick drives its requests combinationally
     - The 1,024-way select of stage V is split into groups of 32 whose queue
       vectors are registered, and the pick chooses among the groups. The
       head-length request and the service table address still leave from
       the combinational pick.
   * - Configuration writes racing decisions, partly checked
     - ``top_config_race_1`` races QCFG, SHARED_LIMIT, a pair's XOFF_THRESH and
       HEADROOM and a WRED maximum against admission decisions, and accepts
       either value for frames inside the window of section 10 of the
       specification. LOSSLESS, PORT_MAX_LEN, the other WRED fields and
       PORT_CTRL enable are not raced against decisions. The model's
       ``pfc_xoff`` check is blind for 1,000 cycles after each threshold
       write. ``top_quantum_race_1`` checks quantum writes under traffic for
       loss, order and the shares after them, not decision by decision.
   * - Concurrent cases without a test
     - Section 5 of the test plan lists the cases of section 10 of the
       specification that no test provokes, among them OVERHEAD and PRIO_MAP
       writes under traffic and a credit return beside a beat read in one
       cycle. ``top_reg_races_1`` sweeps each register write over a range of
       cycles, but from the ports it cannot tell an event in the cycle of a
       clear from one in the cycle after it, and it assumes that a core write
       has landed when its access completes.
   * - Express decisions of the admission test are checked as a range
     - The express ports of ``top_admission_1`` are held with one credit, and
       the reference model counts the head frame of such a port as possibly
       read. Its express decisions are checked against the range of possible
       outcomes, and only the other decisions must match exactly.
       ``top_express_full_1`` has the same limit.
   * - Service bound checked at small frames only
     - The service bound of section 6.6 is checked at 64 and 65 bytes only,
       because at 1,518 bytes and above the buffer cannot hold a frame for
       every service at once. ``top_pause_1`` gives each queue one frame
       length, and DWRR with mixed lengths is checked by ``top_shaping_1``.
       The specification does not say what happens to a paused queue's
       deficit, and the pause test leaves out services whose turn spans a
       pause change.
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

   * - Coverage is not in CI
     - ``make coverage`` has not completed a full run. From 20 of its runs it
       measured 97.7% of the RTL's lines and 96.2% of its branches, with 68
       of 78 cover points hit, and the newer tests have not been measured.
       A test that ends in a failure writes no coverage data. CI runs lint,
       the structural check, the frame-library check, ``make formal``,
       ``make mutants`` and ``make test``.
   * - Mutant draws leave out the scheduler and shaper
     - Row m33 was drawn in place of m18, from the statistics file that held
       it. Rows m34 to m41 were drawn from lines changed after the previous
       draw, with the package functions included and the scheduler and
       shaper files left out, because those files were being changed while
       the draw was made. ``make mutants`` kills 30 of 38 rows, proves 6
       equivalent (m23, m24, m28, m31, m32, m37) and waives 2 (m11, m13) with
       reasons in the table. The proofs of m23, m32 and m37 are whole-module
       equivalence scripts at a small configuration, because a proof cut at
       every register cannot follow the state those mutants change.

   * - Layout unit by unit
     - ``make pnr`` lays out each unit alone at a small configuration (2
       ports, 4 sites, 8 services, 2 banks of 64 cells), because the top
       synthesizes to about 240,000 cells even there. The shaper's banks do
       not shrink with the configuration, so it is laid out whole at 74,328
       cells, past the 40,000-cell limit. Each unit has 30% of the period
       outside it at every boundary port, so paths between units are not
       timed as joined. The layout configuration uses other macro types than
       the full design and a descriptor depth of 2. Only the scheduler has
       been laid out again after the latest RTL changes. The layout
       constraints declare the clocks asynchronous without the crossing
       bound of the synthesis constraints.
   * - Equivalence of routed units
     - The routed allocator, cell buffer, registers and admission were proven
       equal to their RTL, on the RTL before the latest changes. The
       scheduler and dequeue checks ended without an answer within their
       budget, and the queue manager and shaper were not checked. The
       register check runs without its crossing rule, so the crossings are
       not checked there.
   * - Full-size netlist simulation
     - The smoke test with the full-size synthesized netlist beside the RTL
       (``make gate``) needed more than 14 GB and was stopped for memory. Only
       the reset exit of the netlist at the layout configuration
       (``make gate-reset``) has passed.
