# Lockhart-HBMC

Lockhart-HBMC is an HBM3-class memory controller for eight pseudo-channels behind eight 512-bit AXI4
ports, with an inline orthogonal-Latin-square (OLS) ECC whose check rows are chosen per region. It runs
on one 480 MHz clock, including the command-level PHY interface and the APB4 register port.

```
  AXI4 x8 --> lk_axi_port --> lk_xbar --> lk_pc x8 --> PHY slots (one row + one column per PC)
  (512 b)     map, WDB, ROB   VOQ+iSLIP   lk_sched, lk_timing, lk_refresh, lk_power,
                                          lk_phy_if, lk_ols_codec, WDS, merge buffer, return pool
                                          lk_cbcache (check-column cache)
  APB4 -----> lk_csr -------> lk_ras (error log, counters, patrol scrub, persistent-error detection,
                                      online migration)
                              lk_defect (profiles, erasure lists, row selection, march engine,
                                         slot pools, zero fill, boot flow, record intake)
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
- Row selection in hardware (`lk_defect`): the greedy good-row and bad-row selection of the
  specification with its fold loop, and the profile choice with reference counts. Every region's erasure
  list is kept in the carve-out in the check-column format, with one region's list on chip as the
  working copy. A march engine with an erasure scan, slot pools per class with a spare and RAM-backed
  free queues, a zero fill of data and slot columns, and a boot flow that runs march, selection, slot
  assignment and fill over a range of regions while the AXI map is closed.
- Persistent-error detection and online re-profiling (`lk_ras`, `lk_defect`): a suspect table per PC,
  targeted scrubs and verify reads, rate-limited per region, and an erasure record for each persistent
  word. The record joins the region's list, and only a word that fails the current mask starts a
  re-solve and a migration. The migrator walks the region with up to six lines in flight under traffic,
  requests bind to the old or new profile at enqueue, and the old slot's cached columns are invalidated
  before the slot returns to its pool. Software can also order a migration.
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
| Column slots used, streaming 64-byte reads, 8 ports, 64 reads outstanding each, refresh on | at least 85% | 88.3% (worst PC), 88.3% mean | `make test` (`tb-full-perf-stream-s1`) |
| Column slots used, uniform random reads over all banks, same load | at least 65% | 85.1% (worst PC), 85.9% mean | `make test` (`tb-full-perf-random-s1`) |
| Idle read to a closed bank, AR to first R beat, PHY latency excluded | at most 30 cycles | 26 (both builds) | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Idle row-conflict read, same measure | at most 30 cycles | 29 (both builds) | `make test` (`tb-full-latency-s1`, `tb-reduced-latency-s1`) |
| Switch throughput per PC, uniform random saturation, 8 x 8 | at least 90% | 90.8% requests, 94.3% responses | `make test` (`test-front-xbar`) |
| One million reads with injected errors against the C++ codec, profiles 0 to 7 | every response and word as the codec gives | 1,000,000 reads, 0 mismatches (600,370 with erasures and at most e random bits, all read back exactly; 138,182 SLVERR) | `make tb-million-parts` |
| Re-profiling a 1 MiB region under full random traffic on two ports | within 960,000 cycles, at most 10% bandwidth | not finished after 1,160,061 cycles (not met); 3.4% bandwidth | `make tb-reprofile` |
| Ordering models, states explored | pass within 5 minutes each | 3,067,723 (75 s) and 574,295 (38 s) | `make model` |
| Hardware row selection against the C++ selector, outcome, mask and folded count | bit for bit | 73 of 73 regions | `make test` (`test-defect`) |
| Worst-case selection time of one region (256 records, 16 folded words) | none stated | 10,011 cycles (20.9 us) | `make test` (`test-defect`, cycle count per region) |
| March C- and erasure scan of one 1 MiB region, port always ready | none stated | 229,412 cycles (478 us) | `make test` (`test-march`) |
| CI wall time, clean clone, eight cores | at most 30 minutes | 1,420 s (23.7 minutes), 9,217 CPU seconds, with a synthesis run beside it; 4,614 s estimated on two cores | `.ci/run` |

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

The boot flow at the top (`make tb-boot-rates`, reduced build, one region of PC 0 per rate, e = 1, list
limit 256) installs the same profile and mask as the C++ selector at every rate, and traffic on the
booted region reads back as written. The march at the top is the erasure scan alone, because a whole
March C- region takes too long in simulation there; the full march runs in `test-march`.

| Bit-error rate | Failing cells | Outcome | Profile | Check bits (full code 128) |
| --- | --- | --- | --- | --- |
| 10^-5 | 83 | solved | 1 | 96 |
| 10^-4 | 958 | list overflows, unprotectable | 7 | 128 |
| 10^-3 | 9,284 | list overflows, unprotectable | 7 | 128 |

The flow took 293,826 to 309,071 cycles per region.

Slot use on degraded regions beside profile 0 (`make tb-ecc-bandwidth`, reduced build, 64 reads
outstanding per port, min and mean over 10,000 cycles; no figure is stated for degraded regions):

| Profile | Class | Streaming | Random | Check-column reads per 1,000 cycles, streaming / random |
| --- | --- | --- | --- | --- |
| 0 | 0 | 100.0% / 100.0% | 90.4% / 91.0% | 0 / 0 |
| 1 | 1 | 47.1% / 47.1% | 49.4% / 49.7% | 91.9 / 0 |
| 2 | 2 | 32.1% / 32.2% | 32.6% / 33.0% | 214.9 / 223.4 |
| 3 | 3 | 22.0% / 22.3% | 26.6% / 26.7% | 222.5 / 229.2 |

Unit synthesis on ASAP7 at 480 MHz (`make synth-<unit>`, ABC area script, timed after synthesis unless
noted, slow corner):

| Unit | Cells | Worst setup slack | Notes |
| --- | --- | --- | --- |
| `lk_timing` | 25,906 | +654 ps | block of `make synth`, timed after floorplan |
| `lk_sched` | 215,524 | -140 ps | block of `make synth`, timed after floorplan; the worst paths start at `aux_i`, register to register +315 ps |
| `lk_ols_codec` | 94,727 | +65 ps | block of `make synth`, timed after floorplan |
| `lk_pc` glue (blocks as timing models) | 181,931 | -553 ps | block of `make synth`, timed after floorplan, 65 register-file macros; `refresh_cfg_i` and the scheduler's `empty_o` through the refresh and power logic into the scheduler's `aux_i` and `hold_i` |
| `lk_xbar` (8 x 8) | 173,718 | -245 ps | `pc_rsp_avail_i` to `pc_rsp_pop_port_o`, input to output; request path +227 ps |
| `lk_axi_port` | 75,217 | +110 ps | timed after floorplan, 19 register-file macros |
| `lk_csr` (8 x 8) | 4,184 | +574 ps | |
| `lk_cbcache` | 120,086 | +52 ps | |
| `lk_defect_select` | 86,332 | +970 ps | |
| `lk_defect_march` | 76,800 | +166 ps | timed after floorplan, 45 register-file macros |

## Known issues

| Item | Reason |
| --- | --- |
| Degraded-region lookups run at half rate | The check-column lookup now reports an accepted lookup one cycle later, so that the tag compare ends in a flop, and masks its source in that cycle. A source therefore gets one lookup every two cycles. `make tb-ecc-bandwidth` measured 47.1% streaming and 49.7% random slot use on a class-1 region, where the state before the change measured 88.1% and 90.7%. The source should present its next request in the cycle after the acceptance. |
| Slot use on class-2 and class-3 regions is low | `make tb-ecc-bandwidth` measured 32.2% and 22.3% streaming, 33.0% and 26.7% random, because their check columns do not fit in the 64-line cache and every miss costs a fill. No figure is stated for degraded regions. |
| The re-profiling target is not met | In its first measurement (`make tb-reprofile`) the migration of a class-2 region under full random traffic had not released after 1,160,061 cycles, against 960,000, while the host lost 3.4% of its bandwidth. Migration lines enter through the maintenance port, which takes a queue entry under full host traffic only through its age cap. That is the likely limit, but it has not been traced. |
| `migrate_stuck_bit` fails (`make tb-migrate`, outside CI) | The test draws a random 64-row mask for the tolerant region and then finds no data bit whose erasure that mask passes, so it stops before any stuck bit is placed. It also hit an assertion of `lk_ras` (a list load's raw read without the defect unit's merge-buffer index), which is fixed and not yet rerun. |
| No bound on a queued writeback on an idle PC | A check-column writeback that no lookup waits on is bounded only by the completion bound of the interface chapter, so tests wait a fixed 2,000 cycles for one. |
| The zero fill bypasses the check-column cache | The fill writes raw columns, so it must run only on regions without traffic, as the register chapter says. |
| A slot moved with the pools off is not invalidated | The defect unit invalidates a slot's cached columns when a selection, an `ASSIGN` with the pools on or a migration returns it. With the pools off, or with traffic still using the old slot at an `ASSIGN` or `SELECT`, a stale column can stay cached. The register chapter does not yet say that traffic must stop first. |
| Maintenance requesters exceed the slot numbers | Retry, patrol scrub, targeted scrub and verify, the defect unit and six migration lines are nine requesters for eight maintenance entries and slot numbers. Patrol and targeted scrubs share slot 7, and the PC holds a ninth request at its port until an entry frees. |
| The defect unit carries its own check-column encoder and decoder | The maintenance path has no check-column mode, so `lk_defect_xfer` encodes and decodes the erasure lists itself. A check-column mode in the PC would save that area. |
| Mutant rows not yet counted in CI | M29 (reset value of `col_write_q`) is argued equivalent, but the Yosys proof left the register itself unproven. M30 survives `test-sched`. M36, M37, M39 and M40 survive `test-defect` and `test-march` (reset values overwritten before use, an out-of-range loop pass, a register that feeds only an assertion) and need an equivalence proof or a test. M35 and M36 moved lines. M41 to M43, which replace M18 to M20, have not been run. |
| Files past the split size | `lk_defect.sv` (900 lines, mostly register decode), `lk_defect_core.sv` (890) and `lk_pc.sv` (857, mostly wiring) are past the 600-line guideline. |
| Closed-bank latency moved from 27 to 26 cycles | `tb-reduced-latency-s1` and `tb-full-latency-s1` measure 26 since the power, refresh and switch changes of this state. The cause has not been traced. |
| The response switch misses its block budget | `lk_xbar` meets 480 MHz on its request path (+227 ps) but its path from `pc_rsp_avail_i` through both iSLIP iterations to `pc_rsp_pop_port_o` is -245 ps against the 30% input and output budgets of `syn/constraint.sdc`. Both ends are registers in `lk_pc`, so the path needs a top-level timing or an `avail` asserted one cycle early. |
| `lk_sched` misses 480 MHz by 140 ps after floorplan | All the worst paths start at `aux_i` (the power, refresh and timing-apply mux of `lk_pc`), which the block's input budget assumes late. Register to register the block has +315 ps. |
| `make synth` of the full build has not finished | The nested block flow synthesized the top's glue (3,762 cells), `lk_pc` with `lk_sched`, `lk_ols_codec` and `lk_timing` as blocks (figures above), and was inside `lk_xbar` when this state was recorded. `lk_sched`'s floorplan repair took 45 minutes and its timing abstract 40. |
| `lk_pc` misses 480 MHz by 553 ps into the scheduler's auxiliary input | The refresh and power logic (including the highest-debt search over 64 banks that aligns all-bank refresh) feeds the scheduler's `aux_i` and `hold_i` in the same cycle, from `refresh_cfg_i` and from the scheduler's own `empty_o`. The auxiliary request should be registered before the scheduler. |
| The lookup, invalidate and migration binding paths have not been synthesized | The registered lookup acceptance, the invalidate search of the cache, the pointer compare and slot calculation at the exit of `lk_pc_host_in`, the defect unit's assignment stage and the suspect table's oldest-entry searches are untimed. |
| The self-refresh wake has little margin | A read that wakes a PC from self-refresh was measured at 182 cycles above the idle latency, against the stated bound of 183. |
| Outputs can be random in simulation before the first rising clock edge | The asynchronous reset of the synchronizer needs an edge in simulation, and with random initial values the synchronized reset may start low and give none. The interface chapter says that outputs are defined from the first falling edge of `rst_ni`, so the testbench fails a run whose outputs are high at cycle 0. Part 8 of `make tb-million-parts` (seed 8) fails this way with 4 failures at cycle 0, while its 125,000 reads agree with the codec. |
| Not run: coverage and formal targets | They join CI once every unit runs at the top level. |
| A word with three or more errors can be miscorrected at a bit-error rate of 10^-3 | This is a property of profile 0 (t = 1). The reference model treats such a line as unknown until rewritten. |
