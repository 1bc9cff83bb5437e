# Bequia-TM

Bequia-TM is an egress traffic manager for a 100 Gb/s mobile backhaul router
with up to 16 Ethernet ports of 1, 10 or 25 Gb/s. It is written in
SystemVerilog for one core clock of 360 MHz on ASAP7. The behaviour at its
ports and registers is specified in the Bequia-TM Interface Specification in
`doc/`.

This is release 1.5, which the revision field of the ID register reports as
major 1, minor 5. It has every feature of the requirements. The figures it
misses and the checks it leaves out are listed in the Bequia-TM Known Issues.

The units of `bqt_top` and their connections are shown below. Not drawn are
the two reset synchronizers, the register that samples `pfc_pause` once for
both `bqt_sched` and `bqt_deq`, `credit_return` into `bqt_sched` (for its port
rates), `free_cells` from `bqt_calloc` to `bqt_regs`, `enq_ready` from
`bqt_qm` to `bqt_adm`, the units' `init_done` flags and the `core_ready`
register that gates `bqt_adm` and `bqt_regs`.

```
                   +-------------------- xdesc -----------------------------+
                   |  +--- xfree, release_out, port_enable -----------------|---+
                   |  v                                                     v   |
             +------------+                                              +------------+
  s_axis --->|            |-- alloc_req -->+------------+<-- read_bank, -|            |---> m_axis
             |            |<-- alloc_rsp --| bqt_calloc |    free_out    |            |
  pfc_xoff <-|            |                +------------+                |            |<--- credit_return
             |  bqt_adm   |                                              |            |<--- pfc_pause
             |            |-- cell_wr ---->+------------+<-- rd_req -----|            |
             |            |                |  bqt_cbuf  |--- rd_rsp ---->|            |
             |            |                +------------+                |            |
             |            |-- enq_req, --->+------------+<-- link_rd_req |  bqt_deq   |
             |            |   link_wr      |   bqt_qm   |--- link_rd_rsp>|            |
             +------------+                |            |--- desc ------>|            |
                |      ^                   +------------+                |            |
                |      |         head_req,   ^      |  nonempty,         |            |
        in_stat |      | csr     pop_req     |      v  enq_note,         |            |
                v      |                   +------------+  head_rsp      |            |
             +------------+                |            |<-- desc_pop, --|            |
  APB4 ----->|            |--- csr ------->| bqt_sched  |    port_enable |            |
             |            |                +------------+                |            |
             |            |         charge   |      ^  conformance       |            |
             |  bqt_regs  |                  v      |                    |            |
             |            |                +------------+                |            |
             |            |--- csr ------->|  bqt_shp   |<-- xcharge ----|            |
             |            |                |            |--- xcap_ok --->|            |
             |            |                +------------+                |            |
             |            |<------------- out_stat, csr ---------------->|            |
             +------------+                                              +------------+
```

## Features

- One 512-bit AXI4-Stream in and one out, 180 M decisions a second, one cell
  write and one cell read a cycle.
- A 1 MiB shared buffer of 16,384 cells in eight single-port banks behind
  registered crossbars. The banked shared memory behind a crossbar follows the
  idea of the GRVI Phalanx FPGA accelerator framework.
- Admission with per-queue dynamic thresholds, color-aware WRED, two lossless
  classes with per-pair XOFF, XON and headroom, and express reservations with
  a share of the express pool per port.
- 8,192 queues under 16 ports, 256 sites and 1,024 services. Strict priority
  and DWRR per service, committed round robin then excess DWRR per site and
  service, all masked by received PFC pause. A port is scheduled only while
  it holds fewer than three waiting frames and five waiting cells, ports
  about to run dry are served first, and ports that start more frames a
  window go ahead of slower ones, so that a 25 Gb/s port keeps its rate
  beside ten 1 Gb/s and four 10 Gb/s ports. The dequeue engine reads the last
  cells of hungry ports first, so that four 25 Gb/s ports of 64 or 65-byte
  frames keep their rates in every placement tested.
- 1,296 dual-rate shapers with 26 fraction bits and 16 express rate caps.
- A per-port PTP express queue that carries the ingress timestamp bit-exact.
- An APB4 slave on its own clock. The registers and statistics it reaches are
  in the core clock domain.

## Use

```
make lint         # Verilator -Wall and slang on both top levels, the classifier in both configurations
make elab         # synthesis reads both designs: no latch, loop or bad driver
make test         # unit and top-level tests of both blocks in the simulator
make formal       # proofs of the allocator, the queue lists, and the classifier's buffer, egress and policer
make mutants      # the planted faults of dv/mutants/mutants.tsv
make mutants-cls  # the classifier's planted faults of dv/cls/mutants/mutants.tsv
make model-cls-test  # self-test of the classifier's reference model
make synth-cls    # full-size synthesis of the classifier at the slow corner
make coverage     # line, branch and cover-point coverage with Verilator
make ci           # lint, elab, frame checks, model self-test, then formal, mutants, coverage and test side by side (.ci/run)
make long         # full-length line-rate, shaping, lossless, pause and topology runs
make synth        # full-size synthesis at the slow corner
make pnr          # synthesis, layout and equivalence of each unit at a small size
make pnr-cls      # the same for each classifier unit at full size
make gate-reset   # the full-size synthesized top leaves reset from unknown state
make gate         # the full-size synthesized netlist in place of the RTL on one test (GATE_TEST)
```

`make test` counts the tests listed as known failures apart and does not fail
on them.

`.ci/run` installs the system and Python packages the targets use and runs
`make ci`. The commands of the simulator, synthesis, the router and the
equivalence check are in `tools/`, with their versions in `tools/README.rst`.

`make pnr` lays the design out unit by unit. The size of the whole design is
given in the "Whole design" row of the Results table, and even the smallest
configuration of the top (2 ports, 4 sites, 8 services, 2 banks of 64 cells) is
far past the 40,000 cells up to which a block is laid out whole. Each unit is
therefore synthesized at that configuration, passed as a parameter of the unit,
and laid out under the stock OpenROAD flow at the slow and fast corners from
one configuration file and one set of constraints in `syn/pnr/`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | The design, one folder per unit, with the file list `rtl/bqt_top.f`, and the classifier in `rtl/cls/` with `rtl/bqt_cls_top.f` |
| `dv/` | C reference model, top-level testbench, tests, unit testbenches, gate-level testbenches, macro models and mutant table, and the classifier's in `dv/cls/` |
| `formal/` | Proofs at small sizes |
| `doc/` | Interface specification, microarchitecture, test plan, design review, known issues |
| `sw/` | Register header for software |
| `mk/` | Make include of the coverage, proof and mutant targets |
| `syn/` | Timing constraints and the layout configuration |
| `tools/` | Tool commands and versions |

## Results

The figures below were measured by the make target named with them. `make
long` runs the full-length tests, which `make test` runs in shortened form.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Four 25 Gb/s ports, 64-byte frames, 50,000-cycle window | every port within 0.5%, 148.8 Mpps | 148.810 Mpps | `test` (`top_line_rate_1`) |
| Ingress acceptance, four 25 Gb/s ports of 64-byte frames | 148.8 Mpps | 148.794 Mpps, no beat waits more than one cycle | `test` (`top_ingress_rate_1`) |
| 16 ports of 1, 10 and 25 Gb/s, 65-byte frames | every port within 0.5% | 25 Gb/s ports within 0.01%, every port within 0.13%, 147.056 Mpps | `test` (`top_line_rate_2`) |
| 16 ports offered exactly their line rates at 65 bytes after a backlog, four placements of the two 25 Gb/s ports | every port within 0.5%, its MAC not idle while its frames wait | every port within 0.07%, 25 Gb/s ports within 0.05%, no idle cycle while a frame waited | `test` (`top_line_rate_exact_1`) |
| Four 25 Gb/s ports offered exactly their line rate at 65 bytes after a burst a port, four placements among them 1, 2, 10, 15 and 0, 2, 4, 6, 200,000-cycle window | every port within 0.5%, its MAC not idle while its frames wait | every port at 25.000 Gb/s, no idle cycle while a frame waited | `test` (`top_line_rate_exact_2`) |
| Four 25 Gb/s ports, alternating 64 and 65 bytes, and 9,216 bytes | every port within 0.5% | 147.924 Mpps at 64 and 65 bytes, 9,216 bytes within 0.01% | `test` (`top_line_rate_3`) |
| 16 ports, 64-byte frames, all 1,024 services backlogged | every port within 0.5%, 148.8 Mpps | within 0.16%, 148.813 Mpps | `test` (`top_line_rate_4`) |
| 16 ports, alternating 64 and 65 bytes, all services backlogged | every port within 0.5% | within 0.02%, 147.935 Mpps | `test` (`top_line_rate_5`) |
| 16 ports at 64 and 65 bytes and alternating, 200,000-cycle window | every port within 0.5% | within 0.09% at 64 and 65 bytes (148.811 and 147.058 Mpps), within 0.10% alternating (147.929 and 147.928 Mpps) | `long` (`line_rate_mix16`, `line_rate_mix16_alternate`) |
| Four 25 Gb/s ports at 1,518, 9,216 and mixed sizes, 200,000-cycle window | every port within 0.5% | within 0.002% | `long` (`line_rate_large`, `line_rate_large_mixed`) |
| Four 25 Gb/s ports offered exactly their line rate at 64 and 65 bytes over 12 placements, and 10% above it over eight, 200,000-cycle window (100,000 at 65 bytes above line rate) | every port within 0.5%, its MAC not idle while its frames wait | every port at 25.000 Gb/s in every placement, no idle cycle while a frame waited | `long` (`line_rate_exact_quad_64`, `line_rate_exact_quad_65`, `line_rate_exact_quad_over_64`, `line_rate_exact_quad_over_65`) |
| Service bound of the specification, 16 ports at 64 bytes | 13,716 bytes | longest gap 4,032 bytes | `test` (`top_line_rate_4`) |
| DWRR shares against the fluid model | within 2% | queues within 1.60%, services 1.59%, sites 0.67% | `test` (`top_shaping_1`) |
| Shaped nodes over every 100 us window | within 1% or one frame | 1 of 1,932 windows missed across a rate rewrite (known issue), site 0 1,567 bytes over against 1,538, worst 1,440 bytes elsewhere | `test` (`top_shaping_1`) |
| Shaped services beside unshaped siblings, quanta of 9,216 bytes | within 1% or one frame per window, siblings within 2% | 2.004, 0.511 and 2.977 Gb/s against 2, 0.5 and 3, none of 300 windows missed (worst 1,430 bytes), siblings within 1.43%; other seeds miss (known issue) | `test` (`top_shaped_siblings_1`) |
| Services shaped at 3.0, 2.0, 0.5 and 7.917 Gb/s and at random rates beside unshaped siblings, quanta of 9,216 bytes, every queue offered its port's line rate, IMIX and 64 to 1,518-byte lengths | within 1% or one frame per window | none of 366 windows beyond one frame (worst 1,526 bytes), each span within one frame, ports at line rate | `test` (`top_shaped_services_18`, `top_shaped_services_2`, `top_shaped_services_6`) |
| Services shaped at 89% of their share beside one unshaped sibling, with two other busy sites on a 10 Gb/s port (IMIX and 64 to 1,518 bytes) and a 25 Gb/s port, and at 50% to 95% of their share beside one or two siblings at random, quanta of 9,216 bytes | within 1% or one frame per window, siblings and sites within 2% of the fluid computation | every shaped service within 0.18% of its PIR (the 10 Gb/s case at 1.482 and 1.481 Gb/s against 1.4833), 7 of 4,584 windows beyond one frame (3 of them of the 10 Gb/s case, worst 1,746 bytes short, all inside the wait that section 7.3 allows, known issue), siblings within 1.21%, sites within 0.54%, ports at line rate | `test` (`top_shaped_services_busy_1`, `_busy_2`, `_busy_fast_1`, `_busy_random_3`, `_busy_random_4`) |
| Sites shaped at 3.0, 2.0 and 7.2 Gb/s and at random rates beside unshaped sibling sites, as above | within 1% or one frame per window | 1 of 366 windows beyond one frame (1,690 bytes, inside the wait that section 7.3 allows, known issue), each span within one frame | `test` (`top_shaped_sites_1`, `top_shaped_sites_2`) |
| Sites shaped over services shaped at the same rate (3.0 and 5.0 Gb/s) and a 2.0 Gb/s site over two 1.5 Gb/s services, beside unshaped sites, as above | within 1% or one frame per window | 2 of 366 windows beyond one frame (2,214 bytes short, inside the wait that section 7.3 allows, known issue), each span within 0.32% | `test` (`top_shaped_nested_1`, `top_shaped_nested_2`) |
| Preloaded backlogs draining with no arrivals, one peak-shaped service of 0.1 to 2 Gb/s beside unshaped siblings on each of 1, 10 and 25 Gb/s ports, 64 to 256-byte frames | every port within 0.5%, shaped services within one frame per window | every port at line rate (0.000%) with no idle cycle over 10 rounds, no shaped window beyond its allowance. Unshaped siblings, held to 2% or one DWRR turn in their window, were within 2.51% (a 1 Gb/s port's service over 400 us, limit 4.64%) | `test` (`top_drain_1`, `top_drain_2`) |
| Strict queue beside DWRR queues | all of its service's rate | 0.500 of 0.5 Gb/s, DWRR queues 0 bytes | `test` (`top_shaping_1`) |
| DWRR priorities under pause, 72,000-cycle intervals | within 2% of the fluid model | within 1.35% | `test` (`top_pause_1`) |
| Quanta rewritten under traffic | no loss or reorder, shares within 2% after | within 0.41% | `test` (`top_quantum_race_1`) |
| Configuration writes racing admission decisions | old or new value inside the window of the specification, exact outside | 2,029 decisions in windows, 890 of them value-dependent, no mismatch | `test` (`top_config_race_1`) |
| Class, WRED field, port enable and length limit writes racing decisions | old or new value inside the window, exact outside | 78, 104 and 156 value-dependent decisions, 12 cut frames inside a limit write, no mismatch | `test` (`top_adm_race_1`) |
| OVERHEAD rewritten under traffic | each charge uses the old or the new value | 600 frames, 37 inside a write, charges exact | `test` (`top_overhead_race_1`) |
| PRIO_MAP moving a queue into a paused priority | no loss, and the queue stops within the frames already decided | no frame after the write in 8 moves (test bound 6) | `test` (`top_prio_map_race_1`) |
| Credit returns 1 to 8 cycles after each beat | counts at the limit at rest, no overrun, no CREDIT_ERR | none seen | `test` (`top_credit_read_1`) |
| Express decisions with the port at zero credits | exact | 0 of 272 and 0 of 58 checked as a range, 5 racing decisions within range | `test` (`top_admission_1`, `top_express_full_1`) |
| Pause toggled around a decision, port without credit | no frame lost, commit never finds its FIFO full | 240 runs, none | `test` (`top_pause_toggle_1`) |
| Sync beside seven disabled ports | no sync drop on enabled ports | none | `test` (`top_express_disabled_1`) |
| Lossless incast at 25, 10 and 1 Gb/s with a 4 us upstream response, lossy classes overflowing | no lossless drop | none, headroom high-water at most 300 of 442 cells | `test` (`top_lossless_1`) |
| Sync frame wait beyond the frame in progress | at most 120 cycles | every sync frame inside the bound, least slack 155 cycles | `test` (`top_express_1`) |
| Post-reset sweep | at most 8,400 cycles | `s_axis_tready` high after 8,196 cycles, STATUS.ready read set by 8,210 | `test` (`top_reset_sweep_1`) |
| Whole design | none, size reported | 611,810 cells, 731 macros, 0.63 mm2 | `synth` |
| Setup at 2.777 ns, ideal wires, every unit | 0 ps or more (project aim +100 ps) | +18 ps (shaper, in its port bucket refresh, below the aim, known issue), +95 ps (scheduler, in its service search, below the aim), +158 ps (admission), +365 ps or more elsewhere | `synth` |
| Setup at 2.777 ns, layout estimate with clock tree | 0 ps or more | +27 ps, in the shaper's bucket refresh | `synth` |
| Proofs | every task passes | 7 of 7, allocator, link table, list order and head views (one and two services) unbounded, at four cells and four queues | `formal` |
| Drawn one-line faults (deliberate test bugs in copies of the RTL) | each killed, proved equivalent or waived, at most two waived | 76 rows, all run together: 65 killed, 11 proved equivalent, none waived, none open. m19, m73, m74, m75 and m79, open rows of release 1.4, are killed by `top_drain_1`, `unit_sched_elig` and `unit_sched_site`. m11 and m13, waived since release 1.0, are proved equivalent, as is m80 (m11, m13 and m80 at 2 ports only, known issue). m80 and m81 return m29 and m30 of release 1.0, which left the table with their lines while their logic stayed. m81 is killed | `mutants` |
| Routing of the eight units at the layout configuration | every net routed, no router DRC violation | none unrouted, no violation (the dequeue engine from the release 1.3 run and five units from the release 1.2 run, not repeated) | `pnr` |
| Setup and hold at 2.777 ns and the APB clock, WC and BC corners | 0 ps or more | setup +493 ps (shaper, WC), hold +8 ps (cell buffer, BC) at worst, both from the release 1.2 run, not repeated | `pnr` |
| Shaper cells at the layout configuration | under 40,000 | 37,264 entering the floorplan, 39,679 after layout (release 1.2 run, not repeated) | `pnr` |
| Routed netlist equal to its RTL, with every unknown value held to the RTL | proven for every unit | 8 of 8 (one from the release 1.3 run and five from the release 1.2 run, not repeated) | `pnr` |
| Full-size synthesized netlist in the top-level testbench, from unknown state | passes one top-level test | `top_smoke_1` passes (52 s with other runs loading the machine, peak 1.8 GB) | `gate` (`GATE_TEST`) |
| Full-size synthesized top leaves reset from unknown state | every control output known | every output but `m_axis_tdata` at its reset value while its reset is asserted (83 core and 9 APB edges), and known on every edge after the reset synchronizers (8,299 core and 2,249 APB edges), 10 of 10 output groups | `gate-reset` |
| RTL lines and branches under Verilator | 90% each | 99.2% and 98.3% | `coverage` |
| Cover points of the test plan | every point hit | 84 of 84 in the same run | `coverage` |

`make pnr` laid out the scheduler and the register unit from the release 1.5
RTL. The other six units were not laid out again, because their RTL is that
of the release they were laid out for (the dequeue engine 1.3, the others
1.2) apart from the ID constant of the shared package, which only the
register unit reads. No layout of this release needs an ECO or a metal
change. Every unit was routed with no router DRC violation, no
setup or hold slack was negative at either corner, and every routed unit was
proven equal to its RTL with every unknown value held to the RTL. The
following table gives each unit's figures, those of bqt_deq from the release
1.3 run and those of bqt_calloc, bqt_cbuf, bqt_adm, bqt_qm and bqt_shp from
the release 1.2 run.

| Unit | Setup WC / BC (ps) | Hold WC / BC (ps) | Cells (netlist / after layout) |
|---|---|---|---|
| bqt_calloc | +801 / +975 | +40 / +34 | 3,739 / 3,861 |
| bqt_cbuf | +1,577 / +1,774 | +34 / +8 | 3,178 / 7,458 |
| bqt_sched | +749 / +949 | +36 / +21 | 21,285 / 23,019 |
| bqt_regs | +1,200 / +1,700, pclk +3,450 / +3,742 | +67 / +17, pclk +60 / +31 | 21,018 / 23,166 |
| bqt_adm | +722 / +926 | +51 / +11 | 32,466 / 40,963 |
| bqt_deq | +954 / +1,488 | +55 / +31 | 35,029 / 42,475 |
| bqt_qm | +1,050 / +1,494 | +57 / +24 | 38,490 / 41,727 |
| bqt_shp | +493 / +1,261 | +52 / +20 | 37,264 / 39,679 |

The following table gives the cells, macros and worst slack per unit of the
release 1.5 RTL from one `make synth` run, with ideal clocks and wires by
fan-out. Synthesis trades spare time for area, so a unit's slack can move by
200 ps or more when any unit changes. A run of the same RTL repeats its
figures.

| Unit | Cells | Macros | Area (um2, with macros) | Worst slack (ps) |
|---|---|---|---|---|
| bqt_adm | 54,193 | 38 | 40,980 | +158 |
| bqt_calloc | 5,152 | 24 | 7,397 | +500 |
| bqt_cbuf | 19,422 | 128 | 355,067 | +1,423 |
| bqt_qm | 40,560 | 124 | 89,695 | +853 |
| bqt_sched | 259,286 | 44 | 46,155 | +95 |
| bqt_shp | 116,438 | 222 | 35,791 | +18 |
| bqt_deq | 98,473 | 7 | 16,280 | +365 |
| bqt_regs | 17,913 | 144 | 42,478 | +478 |

A unit owns the paths that end in it. The layout estimate's latest path runs
inside the shaper's bucket refresh.

## Known issues

See the Bequia-TM Known Issues in `doc/`.

## Classifier

The classifier (`bqt_cls_top`, file list `rtl/bqt_cls_top.f`) is the first
companion block. It sits between the router's ingress MACs and Bequia-TM's
ingress, finds each frame's service, class and queue ID, detects PTP event
messages, polices the frame through a class and a service two-rate
three-color marker, and sends it unchanged with Bequia-TM's ingress `tuser`,
or drops it. It is used alone, with its own specification (Classifier
Interface Specification), register map (`sw/bqt_cls_regs.h`),
microarchitecture, test plan, design review and known issues in `doc/`. It is
not instantiated in `bqt_top`.

The classifier is not yet released. Its ID register reports major 0, minor 1.

```
             +-----------+  hdr   +-------------+ parsed +--------------+ classified
  s_axis --->|           |------->|bqt_cls_parse|------->|bqt_cls_lookup|-----------+
             |bqt_cls_buf|        +-------------+        +--------------+           |
             |           |                                  ^  csr                  v
             |  frame    |<-- rd_req, frame_free --+        |                +--------------+
             |  buffer   |--- rd_rsp ------------+ |        |                |bqt_cls_police|
             +-----------+                       v |        |                +--------------+
                  | now                       +--------------+  decision      |  ^   |  stats
                  +-------------------------->|bqt_cls_egress|<---------------+  |   v
                  (to bqt_cls_police)         +--------------+                +-------------+
                                                     |                 APB -->|bqt_cls_regs |
                                                     v                        +-------------+
                                                  m_axis
```

Features:

- One 512-bit AXI4-Stream in and one out, one beat each a cycle, one decision
  a slot of two cycles, store and forward through a 256-beat frame buffer
  with 128 frame records.
- Parsing of the first 128 bytes: two tags of three TPIDs, IPv4 with options
  and fragments, IPv6, MPLS, UDP and PTP over Ethernet, IPv4 and IPv6.
- A 4,096-entry four-way flow table hashed by CRC-10 on port and VLAN keys,
  1,024 services with trust modes and fallbacks, 16 CoS maps, per-port PFC
  priority by PCP or DSCP.
- 8,192 class and 1,024 service trTCMs with 256 profiles, exact elapsed-time
  fills with 26 fraction bits, a one-slot update loop with a same-policer
  bypass, and a sweep of one slot in 16.
- Express queue IDs for PTP event types, per-port and per-service counters,
  an APB4 slave on its own clock.

The classifier's figures were measured by the make target named with each.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 64-byte frames, one class and one service policer, and random policers, 200,000 cycles | 148.8 Mpps, no loss beyond the model's drops, `s_axis_tready` never holding back | 148.80 Mpps, no beat held back | `long` (`long_cls_rate_64`, `long_cls_rate_64_random`) |
| 65, 1,518, 9,216 bytes and mixed sizes, 200,000 cycles | 100 Gb/s, never held back | 147.05 Mpps at 65 bytes, 100.00 Gb/s at 1,518, 100.05 Gb/s at 9,216, 99.99 Gb/s mixed; only the one-cycle pacing of a one-beat frame after a last beat (6 and 14 beats) | `long` (`long_cls_rate_65`, `long_cls_rate_1518`, `long_cls_rate_9216`, `long_cls_rate_mixed`, `long_cls_rate_mixed_random`) |
| 9,216-byte frames among 64-byte frames at 100 Gb/s, 200,000 cycles | never held back | none held back | `long` (`long_cls_mixed_rate`) |
| Last beat to SOP with egress ready | at most 32 cycles | 29 cycles over 353 frames with a clear path | `test` (`top_cls_latency_1`) |
| First beat offered to SOP, egress ready | at most D = 305 cycles (specification) | 256 cycles | `test` (`top_cls_latency_1`) |
| Green bytes over every 100 us window, policers of 100 Mb/s or more | at most CBS + CIR x T, and green plus yellow at most PBS + PIR x T, at each level | every window within its bound (closest 144,862 of 145,000 bytes) | `long` (`long_cls_policer_bounds`) |
| Flow above PIR, 1 ms windows | CIR as green and PIR as green plus yellow within 1% | within 0.06% | `long` (`long_cls_policer_bounds`) |
| Every kept frame's bytes, order and `tuser`, every drop and its reason, every counter | equal to the model | equal in every classifier test | `test` |
| Combined run into Bequia-TM with a 4 us upstream response plus the classifier's delay | no lossless drop | none, headroom high-water at most 137 of 452 cells | `test` (`top_cls_combined_1`) |
| Planted faults (deliberate test bugs in copies of the RTL) | each killed, proved equivalent or waived, at most two waived | 31 rows, run three at a time on the RTL with narrowed index fields: 27 killed, 2 proved equivalent, 2 waived | `mutants-cls` |
| Proofs of the frame buffer with egress, and of a policer level, at small sizes | every task passes | 6 of 6: ownership, order and data unbounded, the waits to depth 22, the policer's loop entry to depth 34 and its update to depth 18 (known issue) | `formal` |
| Lines and branches of `rtl/cls/` under Verilator | 90% each, in every unit and over the whole | 99.1% and 98.6%, every unit at least 96.7% of lines and 97.5% of branches | `coverage` |
| Cover points of the Classifier Test Plan | every point hit | 41 of 43, two no longer hit (known issue) | `coverage` |

Cells, macros and worst slack per unit of the full-size classifier with its
narrowed index fields, from one `make synth-cls` run at the slow corner with
ideal clocks and wires by fan-out. The layout estimate of the same run meets
2.777 ns with 1 ps to spare, on a path of the register unit's service
counters (Classifier Known Issues).

| Unit | Cells | Macros | Area (um2, with macros) | Worst slack (ps) |
|---|---|---|---|---|
| bqt_cls_buf | 2,683 | 16 | 4,781 | +634 |
| bqt_cls_parse | 3,005 | 0 | 443 | +1,454 |
| bqt_cls_lookup | 22,728 | 27 | 11,024 | +1,206 |
| bqt_cls_police | 27,178 | 151 | 45,789 | +385 |
| bqt_cls_egress | 8,023 | 2 | 1,758 | +550 |
| bqt_cls_regs | 26,021 | 30 | 12,468 | +34 |

`make pnr-cls` lays the classifier out unit by unit in `build/pnr_cls`. The
whole classifier is about 90,000 cells (`make synth-cls`), past the 40,000
cells up to which a block is laid out whole, but each of its six units stays
under 40,000 cells at full size. Every unit is therefore synthesized and laid
out at full size (`BQT_CLS_CFG_FULL`), none at `BQT_CLS_CFG_SMALL`. The flow,
corners and constraints are those of `make pnr`, with the constraint file
`syn/pnr/constraint.sdc` and the settings file `syn/pnr/cls_config.mk`. That
file reads the traffic manager's settings and changes the sources, moves
each macro so that its pin column lies off the vertical routing tracks, and
gives the frame buffer and the policer a 5 um macro halo in a core at 30%
utilization. A unit is laid out again only when its flat reference or its
settings change.

The following table gives each unit's figures from `make pnr-cls` on the
current RTL, with slack at the slow (WC) and fast (BC) corners. Three units
meet every check. The frame buffer misses hold, and three units are left with
router DRC violations, so the target fails (Classifier Known Issues).

| Unit | Cells (netlist / after layout) | Unrouted nets | Router DRC violations | Setup WC / BC (ps) | Hold WC / BC (ps) | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|
| bqt_cls_buf | 4,775 / 14,029 | 0 | 0 | +715 / +1,321 | -130 / -65 | proven |
| bqt_cls_parse | 3,010 / 4,350 | 0 | 0 | +1,352 / +1,676 | +19 / +24 | proven |
| bqt_cls_lookup | 22,978 / not reported | 0 | 713 | not timed | not timed | proven by hand |
| bqt_cls_police | 28,208 / not reported | 0 | 2,484 | not timed | not timed | proven by hand |
| bqt_cls_egress | 7,997 / 13,846 | 0 | 0 | +1,277 / +1,609 | +33 / +20 | proven |
| bqt_cls_regs | 26,884 / not reported | 0 | 431 | not timed | not timed | proven by hand |

No timed unit has negative setup slack, so setup TNS is zero at both
corners. The frame buffer's hold misses sum to -12,281 ps over 187 endpoints
in the flow's final report. The three units with violations are not timed,
because their wires hold shorts, from which no parasitics are extracted. The
target proves only units whose layout finished, so the routed netlists of
these units were checked by its equivalence step run by hand.
