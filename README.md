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
```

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

The figures below were measured by the make target named with them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Top-level tests | pass | see `make test` | `test` |

## Known issues

See `doc/known_issues.rst`.
