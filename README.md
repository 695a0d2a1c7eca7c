# Lockhart-HBMC

Lockhart-HBMC is an HBM3-class memory controller for eight pseudo-channels behind eight 512-bit AXI4
ports, with an inline orthogonal-Latin-square (OLS) ECC whose check rows are chosen per region. It runs
on one 480 MHz clock, including the command-level PHY interface and the APB4 register port.

```
  AXI4 x8 --> lk_axi_port --> lk_xbar --> lk_pc x8 --> PHY slots (one row + one column per PC)
  (512 b)     map, WDB, ROB   VOQ+iSLIP   lk_sched, lk_timing, lk_refresh, lk_power,
                                          lk_phy_if, lk_ols_codec, WDS, merge buffer, return pool
  APB4 -----> lk_csr -------> lk_ras (error log, counters, patrol scrub)
                              lk_defect (profiles, erasure list, row selection, march engine)
              lk_cbcache (check-column cache, unit level, not yet in lk_pc)
```

## Features

- Eight AXI4 slave ports with 8-bit IDs, 64 reads and 32 writes outstanding, every burst type and
  size, W ahead of AW, narrow-write merging, per-ID ordering, DECERR above the capacity and SLVERR per
  beat for uncorrectable or poisoned data.
- Programmable interleave across pseudo-channels, bank groups and banks, with optional XOR swizzle.
- A switch with 8-deep virtual output queues and two iSLIP iterations per cycle in both directions.
- Per pseudo-channel, a 64-entry queue with same-line hazard resolution, forwarding from full-line
  writes and retry of uncorrectable reads from the same entry. The pick is a two-level FR-FCFS with
  auto-precharge, age cap, write watermarks and a bounded forced turn to writes that reads wait on.
  Every timing counter of the parameter set is kept, including the read-to-write spacing on the data
  bus. Refresh is per bank or all bank with temperature scaling, and power-down, self-refresh and the
  PHY init and update handshakes are handled.
- An OLS codec of t = 4 on 256-bit words with profile-selected check rows, adjustable-threshold
  voters and residual-syndrome detection. Every access at the top level still uses profile 0 (rows 0 to
  31 in the sideband), because the check-column cache is not yet wired into the pseudo-channel.
- Patrol scrub that writes back only corrected lines, and completes without a write when its read is
  uncorrectable twice.
- The check-column cache (`lk_cbcache`): 64 lines, 4-way, write-back, array accesses at read-latency
  depth, reclaim of lines awaiting writeback, per-slot poison. It is built and tested at unit level.
- Row selection in hardware (`lk_defect`): an erasure-list store, the greedy good-row and bad-row
  selection of the specification with its fold loop, and the profile choice with reference counts,
  run through the defect window. A march engine with an erasure scan is built and tested at unit level.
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
Most top-level tests run on the reduced build. The full build runs the measured targets, random
traffic, reset in mid-traffic and one error test. Each `lk_pc` is one hierarchical Verilator block, so
the eight copies are converted and compiled once. `make model` runs the Murphi ordering models and
installs the Debian package `rumur` if it is missing. `make synth-<unit>` and `make synth` run the
OpenROAD flow on ASAP7 (see `syn/`). CI runs `.ci/run`, which installs the Python package `galois` and
runs the four checks above one after another.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Column slots used, streaming 64-byte reads, 8 ports, 64 reads outstanding each, refresh on | at least 85% | 87.8% (worst PC), 87.8% mean | `make test` (`tb-full-perf-stream-s1`) |
| Column slots used, uniform random reads over all banks, same load | at least 65% | 85.7% (worst PC), 86.5% mean | `make test` (`tb-full-perf-random-s1`) |
| Idle read to a closed bank, AR to first R beat, PHY latency excluded | at most 30 cycles | 27 (both builds) | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Idle row-conflict read, same measure | at most 30 cycles | 29 full build, 30 reduced build | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Switch throughput per PC, uniform random saturation, 8 x 8 | at least 90% | 90.8% requests, 94.3% responses | `make test` (`test-front-xbar`) |
| Ordering models, states explored | pass within 5 minutes each | 3,067,723 (75 s) and 574,295 (38 s) | `make model` |
| Hardware row selection against the C++ selector, outcome, mask and folded count | bit for bit | 73 of 73 regions | `make test` (`test-defect`) |
| Worst-case selection time of one region (256 records, 16 folded words) | none stated | 10,011 cycles (20.9 us) | `make test` (`test-defect`, cycle count per region) |
| March C- and erasure scan of one 1 MiB region, port always ready | none stated | 229,412 cycles (478 us) | `make test` (`test-march`) |
| CI wall time, clean clone, eight cores | at most 30 minutes | not shown; 3,875 s on a loaded machine before the new unit tests were added | `.ci/run` |

The latency figures leave out samples whose SID was refreshing, which the test prints separately.

Check bits per region chosen by the selector (`make test`, `test-select`), eight 1 MiB regions per
bit-error rate, e = 1, starting from profile 0, against the full code's 128 rows:

| Bit-error rate | List limit | Outcome | Enabled rows, mean / max |
| --- | --- | --- | --- |
| 10^-5 | 256 | 8 of 8 solved | 99.2 / 122 |
| 10^-4 | 256 | list overflows, profile 7 | 128 / 128 |
| 10^-4 | 4,096 | 8 of 8 solved | 128 / 128 |
| 10^-3 | 256 or 4,096 | list overflows, profile 7 | 128 / 128 |

At 10^-4 about 930 words fail per region and at 10^-3 about 8,200, so the default list of 256 records
overflows at both rates. With e = 0 the 10^-5 regions need 65.0 rows on average (72 at most).

Unit synthesis on ASAP7 at 480 MHz (`make synth-<unit>`, ABC area script, timed after synthesis unless
noted, slow corner):

| Unit | Cells | Worst setup slack | Notes |
| --- | --- | --- | --- |
| `lk_timing` | 22,771 | +459 ps | timed after floorplan |
| `lk_sched` | 175,393 | -1,149 ps | the pick loop fails, see known issues |
| `lk_ols_codec` | 94,734 | +45 ps | |
| `lk_xbar` (8 x 8) | 188,750 | -854 ps | input to output path through both iSLIP iterations |
| `lk_axi_port` | 76,470 | -41 ps | 19 register-file macros |
| `lk_csr` (8 x 8) | 4,184 | +574 ps | |
| `lk_cbcache` | 120,086 | +52 ps | |
| `lk_defect_select` | 86,332 | +970 ps | |
| `lk_defect_march` | 76,800 | +166 ps | timed after floorplan, 45 register-file macros |

## Known issues

| Item | Reason |
| --- | --- |
| `tb-reduced-dr9-clean-scrub-then-read-s1` fails | The pseudo-channel now answers every scrub and the two new scrub tests pass, but a later patrol scrub is presented and not accepted, so fewer than 20 scrubs return. Design review row 9 is covered by the ordering model. |
| `tb-reduced-register-walk-s1` fails | `ASSIGN` keeps its reserved bits on write. Several header constants have no access type or reset value in the register chapter. |
| `tb-reduced-interrupts-s1` fails | `LOG_HEAD0.LINE` holds row, bank and column packed, and the register chapter does not say whether it holds that or the PC-local line address. |
| `test-pc-smoke` fails in `tb_pc` (8 of 19 checks) | The bench still expects no response to a patrol scrub, and the pseudo-channel now answers every scrub as the RAS unit needs. The bench's scrub checks have not been updated, so the pseudo-channel mutant rows (M17 to M23) are drawn but not yet counted in CI. |
| The scheduler mutant rows are not yet counted in CI | `test-sched` now passes. M25 to M28 are killed and M24 is proved equivalent, but M29 (the reset value of `col_write_q`) survives and has neither a test nor a proof yet, and M30 has not finished a run. |
| The row-selection and march engine mutant rows (M35 to M40) are drawn but not yet run | Their testbenches first passed in this state. A first run filled the disk with copies of local build folders and was stopped, and the runner now leaves those folders out. |
| CI takes longer than its 30-minute aim | Each pseudo-channel is now converted once, which cut the full-build lint from 642 s to 94 s and the testbench builds from about 39 to about 16 minutes, but the unit tests and the mutant builds still take most of the run. One attempt so far. |
| Not built into the pseudo-channel: the check-column cache, carve-out translation and the inline slots, so every region at the top level uses profile 0 | The cache passes its own testbench. Review rows 1, 5, 10 and 16 and six of the seven ordering-model counterexamples need it wired in. Degraded-region bandwidth and the one-million-read codec run are therefore not measured. |
| Not built: slot pools, the zero fill before the AXI map opens, and the boot flow at the top level | Review rows 5 and 14. The march engine is not yet driven from the defect window, and a selection assigns the slot written in `ASSIGN_SLOT`. |
| Not built: persistent-error detection, targeted scrubs and online migration in `lk_ras` | Review row 7 and the re-profiling target. |
| A region that ends on profile 7 after a failed selection can be selected again through the registers | The specification says it is not solved again while it has profile 7. The engine does not check it. |
| The completion bound of a request that wakes a pseudo-channel from power-down is not stated | A read after a power-down exit can wait behind refreshes owed to its bank (61 cycles seen). Pulling refreshes in before power-down entry bounded it but raised idle-read latency above 30 cycles, so that change was not kept. |
| `lk_sched` misses 480 MHz by 1,149 ps and `lk_xbar` by 854 ps (unit synthesis) | The scheduler's one-cycle pick still muxes winner fields with priority chains and yields the row pick to the column winner in the same cycle. The switch path runs from `req_i` through both iSLIP iterations to the write-data read outputs. RTL fixes are identified (one-hot muxes and registered group candidates in the pick, registered switch outputs) but not made. One attempt so far. |
| `make synth` of the full build has not finished | Flat synthesis of `lk_pc` ran past 34 minutes in ABC. `make synth` now synthesizes `lk_pc` once and the top with `lk_pc` as a black box, and this flow has not run to the end. |
| Outputs are random in simulation before the first clock edge when `rst_ni` starts low | The asynchronous reset of the synchronizer needs an edge in simulation. The interface chapter states when outputs become defined. |
| Not run: coverage and formal targets | They join CI once every unit runs at the top level. |
| A word with three or more errors can be miscorrected at a bit-error rate of 10^-3 | This is a property of profile 0 (t = 1). The reference model treats such a line as unknown until rewritten. |
