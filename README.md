# Lockhart-HBMC

Lockhart-HBMC is an HBM3-class memory controller for eight pseudo-channels behind eight 512-bit AXI4
ports, with an inline orthogonal-Latin-square (OLS) ECC whose check rows are chosen per region. It runs
on one 480 MHz clock, including the command-level PHY interface and the APB4 register port.

```
  AXI4 x8 --> lk_axi_port --> lk_xbar --> lk_pc x8 --> PHY slots (one row + one column per PC)
  (512 b)     map, WDB, ROB   VOQ+iSLIP   lk_sched, lk_timing, lk_refresh, lk_power,
                                          lk_phy_if, lk_ols_codec, WDS, merge buffer, return pool
  APB4 -----> lk_csr -------> lk_ras (error log, counters, patrol scrub), lk_defect (profiles, regions)
```

## Features

- Eight AXI4 slave ports with 8-bit IDs, 64 reads and 32 writes outstanding, every burst type and
  size, W ahead of AW, narrow-write merging, per-ID ordering, DECERR above the capacity and SLVERR per
  beat for uncorrectable or poisoned data.
- Programmable interleave across pseudo-channels, bank groups and banks, with optional XOR swizzle.
- A switch with 8-deep virtual output queues and two iSLIP iterations per cycle in both directions.
- Per pseudo-channel, a 64-entry queue with same-line hazard resolution, forwarding from full-line
  writes and retry of uncorrectable reads from the same entry. The pick is a two-level FR-FCFS with
  auto-precharge, age cap and write watermarks. Every timing counter of the parameter set is kept,
  refresh is per bank or all bank with temperature scaling, and power-down, self-refresh and the PHY
  init and update handshakes are handled.
- An OLS codec of t = 4 on 256-bit words with profile-selected check rows, adjustable-threshold
  voters and residual-syndrome detection. Every access uses profile 0 (rows 0 to 31 in the sideband)
  until the check-column cache is built.
- Register port with shadowed timing applied at safe points, an error log, CE and UE counters, an
  interrupt, and software-installed profiles.

The specification is in `doc/` (reStructuredText). `interface.rst` covers the ports, AXI rules, PHY
interface, timing rules and parameter set. The other chapters are `architecture.rst`, `ecc.rst`,
`registers.rst`, `ordering.rst` and `design_review.rst`. Software sees the block through
`sw/lk_hbmc_regs.h`.

## Builds

| Build | Ports x PCs | File list |
| --- | --- | --- |
| Full | 8 x 8 | `rtl/lk_hbmc_full.f` |
| Reduced | 2 x 2 | `rtl/lk_hbmc_reduced.f` |

## Running the checks

The test command is:

```
make lint elab mutants test
```

`make test` runs every unit and top-level test and ends with `N passed, N failed`. Tests listed in
`dv/known_failures.txt` are reported as known and do not fail the run, and they are listed below.
`make model` runs the Murphi ordering models and installs the Debian package `rumur` if it is missing.
`make synth` runs the OpenROAD flow on ASAP7 (see `syn/`). CI runs `.ci/run`, which installs the
Python package `galois` and runs the four checks above, lint, elab and mutants beside the tests.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Column slots used, streaming 64-byte reads, 8 ports, 64 reads outstanding each, refresh on | at least 85% | 87.3% (worst PC), 87.4% mean | `make test` (`tb-full-perf-stream-s1`) |
| Column slots used, uniform random reads over all banks, same load | at least 65% | 85.0% (worst PC), 85.8% mean | `make test` (`tb-full-perf-random-s1`) |
| Idle read to a closed bank, AR to first R beat, PHY latency excluded | at most 30 cycles | 28 | `make test` (`tb-full-latency-s1`) |
| Idle row-conflict read, same measure | at most 30 cycles | 31 full build, 30 reduced build | `make test` (`tb-full-latency-s1`) |
| Switch throughput per PC, uniform random saturation, 8 x 8 | at least 90% | 90.8% requests, 94.3% responses | `make test` (`test-front-xbar`) |
| Ordering models, states explored | pass within 5 minutes each | 3,067,723 (75 s) and 574,295 (38 s) | `make model` |

The latency figures leave out samples whose SID was refreshing, which the test prints separately.
The re-profiling target and degraded-region bandwidth need the check-column cache and online
migration, which are not built.

## Known issues

| Item | Reason |
| --- | --- |
| Idle row-conflict read takes 31 cycles on the full build (30 on the reduced build), target 30 | The scheduler's timing status looks one cycle ahead, so ACT and RD each issue one cycle after tRP and tRCD allow. Best figure 31 on the full build. |
| `tb-reduced-dr9-clean-scrub-then-read-s1` fails | Patrol scrub requests programmed through the RAS registers never reach the PHY, so design review row 9 is covered only by the ordering model. |
| `lk_timing` spaces a WR after a RD by tRTW only, not by RL + 1 + tRTW - WL as the timing rules require | A WR 6 cycles after a RD puts both data bursts on the bus in one cycle. The top-level checker counts these cycles and prints them but does not fail on them yet. |
| A scrub whose read is uncorrectable twice is written back poisoned | The microarchitecture chapter says such a scrub completes without writing. The scheduler does not follow it yet. |
| The scheduler testbench (`test-sched`) reports failures | A write that a read waits on is not always turned to promptly under read pressure, and some rows are opened and closed without a column command under same-line hazards. The bench also still expects maintenance writes to wait for `buf_ready` and a forward when the write was picked in the read's enqueue cycle, which the specification now settles the other way. |
| CI takes well over its ten-minute aim | Verilator spends about 14 CPU-minutes converting the full build for lint, the full-build testbench takes 25 minutes or more to compile, and the full-build elaboration needs about 8 GB, so the CI steps run one after another. |
| Outputs are random in simulation before the first clock edge when `rst_ni` starts low | The asynchronous reset of the synchronizer needs an edge in simulation. The interface chapter states when outputs become defined. |
| `lk_sched` is about 206,000 generic cells per PC and the codec about 80,000 | Area for the full build is large. Timing and area of the full build come from `make synth`. |
| Not built: the check-column cache and carve-out translation, so every region uses profile 0 | Review rows 1, 5, 10 and 16 and six of the seven ordering-model counterexamples need it. |
| Not built: the march engine, erasure lists, greedy row selection and slot pools in `lk_defect` | Review rows 13 and 17. Profiles 1 to 6 are installed by software. |
| Not built: persistent-error detection, targeted scrubs and online migration in `lk_ras` | Review row 7 and the re-profiling target. |
| Not built: the zero fill of data and check columns before the AXI map opens | Review row 14. Tests use unwritten columns that read as valid profile-0 codewords. |
| Not run: coverage and formal targets | They join CI once every unit runs at the top level. |
| The pseudo-channel and scheduler mutant rows (M17 to M30) are drawn but not yet run | The PC bench passes, but its seven rows have not been run once, so they join CI after a first run. The scheduler rows wait for `test-sched` to pass. |
| A word with three or more errors can be miscorrected at a bit-error rate of 10^-3 | This is a property of profile 0 (t = 1). The reference model treats such a line as unknown until rewritten. |
