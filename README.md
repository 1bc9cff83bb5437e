# Bequia-TM

Bequia-TM is an egress traffic manager for a 100 Gb/s mobile backhaul router
with up to 16 Ethernet ports of 1, 10 or 25 Gb/s. It is written in
SystemVerilog for one core clock of 360 MHz on ASAP7. The behaviour at its
ports and registers is specified in `doc/interface.rst`.

```
               +-------------------------------------------------------------+
 s_axis ------>| bqt_adm ------ cell writes -----> bqt_cbuf (8 x 2,048 x 512) |
               |   |   ^                               |                     |
 pfc_xoff <----|   |   | releases                      | cell reads          |
               |   |   |                               v                     |
               |   |   +------------------------- bqt_deq -------------------+--> m_axis
               |   |         bqt_calloc               ^   ^  express frames  |<-- credit_return
               |   | enqueue (free lists)             |   |                  |<-- pfc_pause
               |   v                                  |   |                  |
               | bqt_qm -------- descriptors ---------+   |                  |
               |   ^ pop                                  |                  |
               | bqt_sched <-----------> bqt_shp ---------+ express caps     |
               |                                                             |
 APB4 -------->| bqt_regs: registers, statistics, clock crossing             |
               +-------------------------------------------------------------+
```

## Features

- One 512-bit AXI4-Stream in and one out, 180 M decisions a second, one cell
  write and one cell read a cycle.
- A 1 MiB shared buffer of 16,384 cells in eight single-port banks behind
  registered crossbars. The banked shared memory behind a crossbar follows the
  idea of the GRVI Phalanx FPGA accelerator framework.
- Admission with per-queue dynamic thresholds, color-aware WRED, two lossless
  classes with per-pair XOFF, XON and headroom, and express reservations.
- 8,192 queues under 16 ports, 256 sites and 1,024 services. Strict priority
  and DWRR per service, committed round robin then excess DWRR per site and
  service, all masked by received PFC pause.
- 1,296 dual-rate shapers with 26 fraction bits and 16 express rate caps.
- A per-port PTP express queue that carries the ingress timestamp bit-exact.
- APB4 registers and statistics on their own clock.

## Use

```
make lint         # Verilator -Wall and slang on the top level
make elab         # synthesis reads the design: no latch, loop or bad driver
make test         # unit and top-level tests in the simulator
make ci           # all of the above, as CI runs them (.ci/run)
make long         # full-length rate, shaping, lossless, pause and topology runs
make formal       # proofs of the allocator and the queue lists
make mutants      # the planted faults of dv/mutants/mutants.tsv
make coverage     # line and branch coverage with Verilator
make synth        # full-size synthesis at the slow corner
```

`make test` counts the tests listed as known failures apart and does not fail
on them.

`.ci/run` installs the Python packages the tests use and runs `make ci`. The
commands of the simulator and the synthesis tool are in `tools/`, with their
versions in `tools/README.rst`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | The design, one folder per unit, with the file list `rtl/bqt_top.f` |
| `dv/` | C reference model, top-level testbench, tests, unit testbenches and macro models |
| `formal/` | Proofs at small sizes |
| `doc/` | Interface specification, microarchitecture, design review, known issues |
| `sw/` | Register header for software |
| `syn/` | Timing constraints |
| `tools/` | Tool commands and versions |

## Results

The figures below were measured by the make target named with them. `make
long` runs the full-length tests, which `make test` runs in shortened form.
Timing is the synthesis estimate at the slow corner, before any layout.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Four 25 Gb/s ports, 64 and 65-byte frames, 200,000-cycle window | every port within 0.5% | within 0.003%, 148.810 Mpps at 64 bytes, 147.06 Mpps at 65 bytes | `long` (`line_rate`) |
| 16 ports of 1, 10 and 25 Gb/s, 64, 1,518 and mixed sizes | every port within 0.5% | within 0.1%, 148.81 Mpps at 64 bytes, with 11 of 1,024 services unserved in the window (known issue) | `long` (`line_rate`) |
| 16 ports of 1, 10 and 25 Gb/s, 65-byte frames | every port within 0.5% | 25 Gb/s ports at 92% (known issue) | `test` (`top_line_rate_2`) |
| Lossless incast at 25, 10 and 1 Gb/s with a 4 us response | no lossless drop | no lossless drop, headroom high-water at most 304 of 442 cells from a 25 Gb/s port | `test` (`top_lossless_1`) |
| Shaped ports and sites over every 100 us window | within 1% or one frame | within one frame (1,400 bytes worst) | `long` (`shaping`) |
| DWRR shares against the fluid model | within 2% | sites within 0.15%, queue quanta not followed (known issue) | `long` (`shaping`) |
| Sync frame wait beyond the frame in progress | at most 120 cycles | at most 26 cycles | `test` (`top_express_1`) |
| Sync behind a credit-starved jumbo at 1 Gb/s | one frame plus 120 cycles | 182 cycles, against 26,720 | `test` (`top_sync_credit_1`) |
| Express cap at 1 and 2.5 Gb/s | the cap | 1.004 and 2.488 Gb/s | `test` (`top_express_cap_1`) |
| Whole design | | 466,193 cells, 730 macros, 0.61 mm2 | `synth` |
| Setup at 2.777 ns, layout estimate with clock tree | 0 ps or more | +11 ps | `synth` |

Cells, macros and worst slack per unit from the same `make synth` run, with
ideal clocks and wires by fan-out. Synthesis trades spare time for area, so
these slacks move by up to about 250 ps from one run to the next.

| Unit | Cells | Macros | Area (um2, with macros) | Worst slack (ps) |
|---|---|---|---|---|
| bqt_adm | 50,295 | 38 | 40,530 | -103 |
| bqt_calloc | 5,246 | 24 | 7,396 | +378 |
| bqt_cbuf | 18,456 | 128 | 355,009 | +1,678 |
| bqt_qm | 41,348 | 124 | 89,736 | +858 |
| bqt_sched | 136,713 | 44 | 28,737 | +125 |
| bqt_shp | 125,009 | 222 | 36,278 | -249 |
| bqt_deq | 71,492 | 6 | 12,202 | +765 |
| bqt_regs | 17,262 | 144 | 42,379 | -29 |

## Known issues

See `doc/known_issues.rst`.
