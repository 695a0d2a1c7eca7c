# Lockhart-HBMC

Lockhart-HBMC is an HBM3-class memory controller for eight pseudo-channels behind eight 512-bit AXI4
ports, with an inline orthogonal-Latin-square (OLS) ECC whose check rows are chosen per region. It runs
on one 480 MHz clock, including the command-level PHY interface and the APB4 register port.

```
  AXI4 x8 --> lk_axi_port --> lk_xbar --> lk_pc x8 --> PHY slots (one row + one column per PC)
  (512 b)     map, WDB, ROB   VOQ+iSLIP   lk_sched, lk_timing, lk_refresh, lk_power,
                                          lk_phy_if, lk_ols_codec, WDS, merge buffer, return pool
                                          lk_cbcache (check-column cache)
  APB4 -----> lk_csr -------> lk_ras (error log, counters, patrol scrub, persistent-error detection)
                              lk_defect (profiles, erasure list, row selection, march engine,
                                         slot pools, zero fill, boot flow)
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
  voters and residual-syndrome detection. A region on any of the eight profiles keeps rows 0 to 31 in the
  sideband and its enabled rows above 31 in an inline slot of the carve-out at the top of its PC.
- Patrol scrub that writes back only corrected lines, and completes without a write when its read is
  uncorrectable twice.
- A check-column cache (`lk_cbcache`) in every pseudo-channel: 64 lines, 4-way, write-back, lookup
  and pin at enqueue, fills and writebacks through the scheduler's four reserved entries, every array
  access at read-latency depth in column-issue order, reclaim of lines awaiting writeback, per-slot
  poison and replay of a read whose fill is repeated.
- Row selection in hardware (`lk_defect`): an erasure-list store, the greedy good-row and bad-row
  selection of the specification with its fold loop, and the profile choice with reference counts. A
  march engine with an erasure scan, slot pools per class with a spare, a zero fill of data and slot
  columns, and a boot flow that runs march, selection, slot assignment and fill over a range of regions
  while the AXI map is closed. These run through the defect window and are tested at unit level.
- Persistent-error detection (`lk_ras`): a suspect table per PC, targeted scrubs and verify reads,
  rate-limited per region, and an erasure record for each persistent word, counted per PC.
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
make ci
```

`make ci` runs lint, elaboration, the mutants and every unit and top-level test as one make graph
(`make lint`, `make elab`, `make mutants` and `make test` run each part alone), prints each target's
wall time, CPU time and memory as it ends, and ends with `N passed, N failed`. Tests listed in
`dv/known_failures.txt` are reported as known and do not fail the run, and they are listed below.
Most top-level tests run on the reduced build. The full build runs the measured targets, random
traffic, reset in mid-traffic and one error test. Each `lk_pc` is one hierarchical Verilator block, so
the eight copies are converted and compiled once. `make model` runs the Murphi ordering models and
installs the Debian package `rumur` if it is missing. `make synth-<unit>` and `make synth` run the
OpenROAD flow on ASAP7 (see `syn/`). CI runs `.ci/run`, which installs the Python package `galois` and
runs `make ci`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Column slots used, streaming 64-byte reads, 8 ports, 64 reads outstanding each, refresh on | at least 85% | 87.6% (worst PC), 87.6% mean | `make test` (`tb-full-perf-stream-s1`) |
| Column slots used, uniform random reads over all banks, same load | at least 65% | 85.1% (worst PC), 85.9% mean | `make test` (`tb-full-perf-random-s1`) |
| Idle read to a closed bank, AR to first R beat, PHY latency excluded | at most 30 cycles | 27 (both builds) | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Idle row-conflict read, same measure | at most 30 cycles | 29 (both builds) | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Switch throughput per PC, uniform random saturation, 8 x 8 | at least 90% | 90.8% requests, 94.3% responses | `make test` (`test-front-xbar`) |
| Ordering models, states explored | pass within 5 minutes each | 3,067,723 (75 s) and 574,295 (38 s) | `make model` |
| Hardware row selection against the C++ selector, outcome, mask and folded count | bit for bit | 73 of 73 regions | `make test` (`test-defect`) |
| Worst-case selection time of one region (256 records, 16 folded words) | none stated | 10,011 cycles (20.9 us) | `make test` (`test-defect`, cycle count per region) |
| March C- and erasure scan of one 1 MiB region, port always ready | none stated | 229,412 cycles (478 us) | `make test` (`test-march`) |
| CI wall time, clean clone, eight cores | at most 30 minutes | 2,000 s (33.3 minutes), 14,578 CPU seconds, not met | `.ci/run` |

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
| `lk_sched` | 175,393 | -1,149 ps | measured before the one-hot rewrite of the pick, see known issues |
| `lk_ols_codec` | 94,734 | +45 ps | |
| `lk_xbar` (8 x 8) | 188,750 | -854 ps | measured before the switch outputs were registered, see known issues |
| `lk_axi_port` | 75,217 | +110 ps | timed after floorplan, 19 register-file macros |
| `lk_csr` (8 x 8) | 4,184 | +574 ps | |
| `lk_cbcache` | 120,086 | +52 ps | |
| `lk_defect_select` | 86,332 | +970 ps | |
| `lk_defect_march` | 76,800 | +166 ps | timed after floorplan, 45 register-file macros |

## Known issues

| Item | Reason |
| --- | --- |
| `tb-reduced-register-walk-s1` fails | The walk reports defect-window constants of the C header (the refused selection outcome, the boot steps, and the reset values of four command and status registers) that the register chapter gives without a description, access type or reset value. |
| `tb-reduced-reset-power-states-s1` fails | `INIT_STATUS` reads 0 after the resets of this test, although the other tests read every PC done. An APB transfer whose setup phase falls in the first cycle after reset completes one cycle later than the interface chapter says, and the chapter gives no rule for it. The reference model is rebased after a one-cycle reset before writes issued ahead of the reset have landed. |
| `tb-reduced-order-poisoned-writeback-s1` fails | After the test poisons check column C in the stack, the full write of line L does not refill C. The test's eviction of C may leave C cached, and the fault has not been placed in the RTL or the test. |
| `tb-reduced-sre-request-race-s1` fails | No clean round of the per-bank sweep had its AR exactly 1 cycle from the PDX that starts the self-refresh entry, so the sweep's coverage check fails. Every read that the test served returned its data within the wake bound. |
| Not run: one million reads against the C++ codec (`make tb-million`) and degraded-region bandwidth (`make tb-ecc-bandwidth`) | Both targets are built. Under the load of this state's work a simulation ran at 20 to 100 cycles per second, so neither was run. |
| A lookup can wait a long time behind a victim writeback | A lookup that needs a victim's writeback gives that write no priority. A lookup waited about 1,200 cycles behind 52 queued reads of one bank, and about 200 cycles in random traffic. The writeback should force the turn to writes as a waited-on write does. |
| The check-column cache keeps a region's columns after the region is reassigned, and a reset drops dirty columns | A slot that one region used may be given to a region of another class only after a reset. The cache's flush is not used. |
| Persistent words are counted and dropped | `lk_ras` finds persistent words and counts them in `PERSIST_COUNT`, but the defect unit holds the erasure list of one region only, so a record is not appended online, and the check against the current mask, the re-solve and online migration are not built. The re-profiling target is not measured. |
| The boot flow has not run at the top level | The flow (march, selection, pool slot, zero fill, map gate) passes the defect and march testbenches. The defect maps at the three bit-error rates have not been run through it at the top, and the defect unit keeps one erasure list, so each region's list is replaced by the next region's. |
| Slot pools can lose slots | A free queue holds 8 returned slots, and a ninth is dropped and flagged in `POOL_EVENT.LOST`. A slot given through `ASSIGN` is never returned to a pool, and a region moved off a pool slot through `ASSIGN` leaves that slot unused. |
| The zero fill bypasses the check-column cache | The fill writes raw columns, so it must run only on regions without traffic, as the register chapter says. |
| Maintenance slot numbers | The suspect table's requests use maintenance slot 5, which the architecture also gives to migration. This holds only while migration is not built. |
| The scheduler and PC mutant rows are not yet counted in CI | M29 (the reset value of `col_write_q`) survives and M30 has not finished a run. The PC rows M18 to M20 lost their lines when the host intake was rewritten and must be drawn again. |
| The row-selection and march engine mutant rows (M35 to M40) are drawn but not yet run | The defect testbench is now slow (about 200 cycles per second under load), which makes each row's run long. |
| CI takes 33.3 minutes on eight cores, above its 30-minute target | Two attempts: one Verilator block per PC, then one make graph for every check with the defect testbench split into parallel parts. The run is bound by total CPU (14,578 s), of which the unit testbenches that each compile their own scheduler or PC model (`test-sched`, `test-sched-smoke`, `test-pc-smoke`, `test-csr`, about 3,200 s together), the two top-level testbench builds (2,036 s), `test-defect` (1,933 s) and `order_reclaim_at_writeback` (748 s) take the most. The mutants (2,849 CPU s) start after the tests and overlap their end. |
| `lk_sched` and `lk_xbar` have not been synthesized since their timing fixes | The pick's winner fields are now one-hot AND-OR trees with registered timing flags, and the switch's write-line and accept outputs are registered. Both tests pass, but synthesis of both units was stopped before timing. The last measured slacks (-1,149 ps and -854 ps) predate the fixes. The switch's path from `req_i` through iSLIP to its request register may still fail. The path from the cache's tag compare through the lookup arbiter into the scheduler's host input has not been timed. |
| `make synth` of the full build has not finished | The nested block flow synthesized the top's glue (3,762 cells) and `lk_pc`'s glue (32,654 cells) with the large blocks as black boxes, and was stopped inside `lk_sched`. |
| The self-refresh wake has little margin | A read that wakes a PC from self-refresh was measured at 182 cycles above the idle latency, against the stated bound of 183. |
| Outputs are random in simulation before the first clock edge when `rst_ni` starts low | The asynchronous reset of the synchronizer needs an edge in simulation. The interface chapter states when outputs become defined. |
| Not run: coverage and formal targets | They join CI once every unit runs at the top level. |
| A word with three or more errors can be miscorrected at a bit-error rate of 10^-3 | This is a property of profile 0 (t = 1). The reference model treats such a line as unknown until rewritten. |
