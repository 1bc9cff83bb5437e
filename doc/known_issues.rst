======================
Bequia-TM Known Issues
======================

1. Open issues
==============

The block carries the open issues below. Each has a line and a reason, and
none of them corrupts data in the tests that ran.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and status
   * - DWRR shares follow descriptor room instead of quanta
     - ``top_shaping_1`` fails (known failure in ``make test``). A queue,
       service or site is eligible only while its priority's descriptor FIFO
       has room, and the scheduler fills those FIFOs faster than a port
       drains them, so picks follow FIFO age and the DWRR pointer moves to
       whichever child has room. Queue quanta then have no effect (six queues
       of quanta 2 to 7 get equal shares) and a sibling can starve (site 0 at
       0 Gb/s beside a site with two backlogged queues). A change that holds a
       port back while any unpaused DWRR priority is full restores the shares
       within 1% but starves priorities 3 to 7 behind strict priority within
       the pause test's window, so it is not applied. The specification must
       settle how room and DWRR interact before the fix.
   * - 25 Gb/s ports at 92% with 16 ports of 65-byte frames
     - ``top_line_rate_2`` fails (known failure in ``make test``). With two
       25, four 10 and ten 1 Gb/s ports and every service backlogged, the
       25 Gb/s ports carry 23.0 Gb/s. No decision is wasted, so the loss is
       thought to come from port round robin among 16 ports against the 25
       Gb/s ports' need of 82% of their decision rate. The same ports pass at
       64, 1,518 and mixed sizes, and four 25 Gb/s ports pass at 64 and 65
       bytes.
   * - Services served late
     - With 64 sites per port, a few services sent no frame in a 50,000-cycle
       window on seeds 2 and 3 (seed 1, which ``make test`` runs, passes). In
       the full 16-port run at 64 bytes, 11 of 1,024 services sent nothing in
       200,000 cycles. This is thought to be the room effect above.
   * - Timing at the synthesis estimate
     - The layout estimate of ``make synth`` meets 2.777 ns with 11 ps to
       spare. With ideal clocks and wires, the same run reports -249 ps in the
       shaper's site banks (conformance bits after the bucket update), -103 ps
       from the admission input register to ``pfc_xoff`` and -29 ps in the
       statistics counters. These figures move by up to about 250 ps between
       runs, because synthesis trades spare time for area. Two changes were
       made (the shaper port stage and the admission register read), and the
       remaining paths are listed here as the best figures so far.
   * - Configuration writes racing decisions
     - The specification lets a decision use the old or the new value of a
       configuration write. The reference model applies a write when its APB
       access ends, so a test keeps ingress idle around such a write, and the
       race is not checked.
   * - Scheduler service pick
     - The service pick of stage V drives the head-length request, the
       service table address and a 1,024-way select of the non-empty bits. It
       passes only because synthesis builds buffer trees on that fan-out.
   * - No layout, equivalence check or gate-level run
     - ``make pnr``, the equivalence check of the routed netlist and the
       netlist simulation from unknown state have not been run.
   * - Clock-crossing data paths are not bounded
     - The constraints declare the two clocks asynchronous. The held request
       and response data of the register bridge get no maximum delay, so
       their skew is not checked.
   * - Packed register files assume old data on masked bits
     - RAM wrappers pack narrow one-read one-write arrays several entries to a
       register-file word. A read of a word while another entry of it is
       written must return the old value in the bits whose write mask is
       clear. The macro models behave this way, but no datasheet of the
       macros states it.
   * - Queue manager proofs are bounded
     - The link-table proof is unbounded. The order and head-view proofs hold
       to depths of 23, 21 and 28 steps (10 to 13 cycles of traffic after the
       sweep). Their properties are checked in the unit testbench
       procedurally, not as concurrent assertions.
   * - Allocator proof reads the design without its own assertions
     - The proof defines the synthesis macro, so only the harness properties
       are proven. The RTL assertions run in simulation.
   * - Mutants survive
     - ``make mutants`` plants the 30 drawn faults, each in a copy of the RTL,
       and runs its named test. The latest run killed 11, and 14 survived. Two
       survivors are waived as having no effect and three were proved
       equivalent, with reasons and proofs in the table and under
       ``dv/mutants/equiv``. Seven survivors are killed by another existing
       test, and four (m02, m19, m21, m22) need a new test. Rows m29 and m30
       left the table because a timing change removed their lines. Rows m31
       and m32 were drawn to replace them, and were run before the table
       that holds them was committed.
   * - Formal, coverage and mutants are not in CI
     - ``make formal`` passes all seven proofs. ``make coverage`` measured
       98.8% of lines and 97.3% of branches of the RTL. It exits non-zero
       because ``top_line_rate_1`` fails under Verilator: only 1,020 of 1,024
       services sent in the window. The same test passes in the simulator.
       It also needs lcov, which ``.ci/run`` does not install yet. CI runs
       lint, the structural check, the frame-library check and ``make test``.
