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
   * - Synthesis slack under the 100 ps aim
     - The latest ``make synth`` gives the scheduler -54 ps, on 15 endpoint
       bits from the read register of its site configuration RAM to the group
       registers of the service pick, and admission +74 ps (ingress SOP to
       the XOFF flops). Every other unit has 152 ps or more, and the layout
       estimate of the whole design meets the clock with 20 ps to spare. The
       run before the shaper's bank change, on the same scheduler RTL, gave
       the scheduler +157 ps, admission +133 ps and the allocator +93 ps, the
       best figures so far. Synthesis trades spare time for area, so the
       figures move by up to about 250 ps when any unit changes.
   * - Service pick drives its requests combinationally
     - The 1,024-way select of stage V is split into groups of 32 whose queue
       vectors are registered, and the pick chooses among the groups. The
       head-length request and the service table address still leave from
       that pick, with +1,169 ps to the table address in ``make synth
       SYNTH_TOP=bqt_sched``. Registering them would make the commit either
       pass the head response into the shaper's bucket adders within one
       cycle or start a cycle later, after the port's next pick.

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

   * - Slow translation of the coverage testbench
     - Verilator takes about 200 s of CPU to turn the top-level testbench into
       C++ for ``make coverage``, up from 37 s before the configuration and
       quantum race tests were added. The cause has not been found. Each test's
       call in the testbench's case list is wrapped in ``fork`` and ``join``,
       so that Verilator gives its code a C++ function of its own, and a new
       test must be added in the same form.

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

   * - CI time above its 30-minute aim
     - ``.ci/run`` on a clean clone passed in 53 minutes on 8 cores that
       were also running a layout and an equivalence check. It has not been
       timed on an idle machine. The Verilator build of the top-level
       coverage testbench shares the job slots with the proofs, the mutants
       and the tests, so the coverage runs start late.
   * - Layout unit by unit
     - ``make pnr`` lays out each unit alone at a small configuration (2
       ports, 4 sites, 8 services, 2 banks of 64 cells), because the top
       synthesizes to about 240,000 cells even there. Each unit has 30% of
       the period outside it at every boundary port, so paths between units
       are not timed as joined. The layout configuration uses other macro
       types than the full design and a descriptor depth of 2. The shaper's stage 2 registers now load every cycle to save
       area, which adds data toggling at full size, and no power figure was
       measured. Sameness of the full-size shaper before and after its bank
       and lane change rests on the tests, because an equivalence check of
       the two gave no answer within 1,800 s.

   * - Equivalence of routed units
     - The routed allocator, cell buffer, queue manager and registers are
       proven equal to their RTL. For the scheduler, admission, dequeue and
       the shaper the routed netlist is proven equal to its synthesized netlist
       register by register, but the check of the synthesized netlist against
       the RTL gave no answer within 3,600 s, so ``make pnr`` fails. The
       register unit's clock-crossing rule is checked only between the
       synthesized and routed netlists, because from the RTL the bridge's
       held request registers find no partner. The layout of the
       scheduler's previous RTL had been proven.

   * - Full-size netlist simulation
     - The full-size synthesized netlist passes ``top_smoke_1`` in place of
       the RTL from unknown state (``make gate``), and ``top_resets_1``,
       ``top_admission_1``, ``top_line_rate_1``, ``top_express_1`` and
       ``top_random_1`` passed on it before the latest scheduler change. The
       model does not check the ingress port of the netlist's decision
       reports, because synthesis removes that field, which no unit reads.
       The cell models run without timing.
