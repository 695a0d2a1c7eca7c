# Lockhart-HBMC

Lockhart-HBMC is an HBM3-class memory controller for eight pseudo-channels behind eight 512-bit AXI4
ports, with an inline orthogonal-Latin-square (OLS) ECC whose check rows are chosen per region. It runs
on one 480 MHz clock, including the command-level PHY interface and the APB4 register port.

```
  AXI4 x8 ──► lk_axi_port ──► lk_xbar ──► lk_pc x8 ──► PHY slots (row + column per PC)
  (512 b)     map, WDB, ROB   VOQ+iSLIP   lk_sched, lk_timing, lk_refresh, lk_power,
                                          lk_phy_if, lk_ols_codec, WDS, return pool
  APB4 ──► lk_csr ──► lk_ras (error log, scrub), lk_defect (profiles, region table)
```

## Features

- Eight AXI4 slave ports: 8-bit IDs, 64 reads and 32 writes outstanding, all burst types and sizes,
  W ahead of AW, narrow-write merging, per-ID ordering, DECERR above the capacity, SLVERR per beat for
  uncorrectable or poisoned data.
- Programmable address interleave across pseudo-channels, bank groups and banks.
- Per pseudo-channel: a 64-entry queue with same-line hazard resolution and forwarding, two-level
  FR-FCFS pick with auto-precharge, age cap and write watermarks, every timing counter of the parameter
  set, per-bank and all-bank refresh with temperature scaling, power-down and self-refresh, the PHY init
  and update handshakes.
- OLS codec of t = 4 on 256-bit words, with profile-selected check rows, adjustable-threshold voters and
  residual-syndrome detection.

The specification is in `doc/` (reStructuredText): `interface.rst` (ports, AXI rules, PHY interface,
timing rules, parameter set), `architecture.rst`, `ecc.rst`, `registers.rst`, `ordering.rst` and
`design_review.rst`. Software sees the block through `sw/lk_hbmc_regs.h`.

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

`make test` runs every unit and top-level test and ends with `N passed, N failed`. `make model` runs the
Murphi ordering models (needs the `rumur` package). CI runs `.ci/run`, which installs the Python package
`galois` and then runs the command above.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |

## Known issues

| Item | Reason |
| --- | --- |
