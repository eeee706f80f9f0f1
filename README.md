# Lunette-PRACH

Lunette-PRACH is a 5G NR PRACH receiver subsystem with interference rejection
combining, written in SystemVerilog. It takes the frequency-domain samples of
one occasion on AXI4-Stream, estimates the spatial disturbance covariance,
factors it by Cholesky, whitens every subcarrier vector by forward
substitution, correlates the result against host-programmed Zadoff-Chu roots
through a 256- or 1024-point inverse FFT, detects preambles per cyclic-shift
zone and writes one report per occasion into a ring in system memory over
AXI4. The host queues descriptors and reads status over APB4. Each
descriptor chooses the covariance source: every sequence subcarrier, as in the
thesis, or the preamble-free subcarriers at the edges of the allocation, which
hold interference and noise alone. Between occasions the processing units have
their clocks gated.

```
 AXI4-Stream ─► ingress ─► occasion buffer (2 halves) ◄─ sequencer ◄─ registers, descriptor queue ◄─ APB4
                               │        │        │
                          covariance  combiner  correlator ◄─ Zadoff-Chu generator
                               │      whitener      │
                           Cholesky ──► factor    inverse FFT ─► detector ─► report writer ─► AXI4
```

## Release

Release 1.0 of Lunette-PRACH has every feature listed below except the
preamble-free covariance source, which was added after it. Its known issues
hold no missing feature, no known data corruption and no hang. Release 1.0 was
checked with the CI targets, with `make synth-small` and `make gls` on the
netlist of the small build, and with `make pnr` unit by unit. The preamble-free
source is built through the whole block, with its specification, models, RTL
and tests in CI. The measured results, the layout table, the known issues and
the checks that were not run are given in the sections below.

## Features

- One RTL, two builds: 16 receive streams (`NUM_STREAMS=16`) or 4 (`NUM_STREAMS=4`).
- LRA 139 and LRA 839 preambles, up to 12 symbols, coherent combining of `NCOH` symbols per group.
- 16-bit IQ input with a 4-bit block exponent per resource block, rows aligned to resource blocks.
- Covariance over every sequence subcarrier, Cholesky factor with a reciprocal square root per pivot, one retry with heavier loading and a fallback to unwhitened combining.
- Covariance source per descriptor (`DESC0.COV_SRC`): the sequence subcarriers, or the preamble-free subcarriers of every raw symbol (5 per row for LRA 139 and 25 for LRA 839) with faithful storage of the guard subcarriers, a push check on the free vector count (reason 12, `FREE_COUNT`) and an occasion noise figure with the source in every report header.
- Radix-2^2 inverse FFT in block floating point, four samples per cycle per lane, multipliers only in every other stage.
- Up to 64 roots and 64 preambles per occasion, per-zone peak search with a noise floor outside the peak windows.
- Two occasions in processing at once, a buffer half freed at the last correlator read, a 16-entry descriptor queue with 17 root-list slots, duplicate tags refused at push, abort by tag, malformed-stream detection with error reports in order.
- Report ring with producer and consumer indices, bus-error halt and resume, ring sizes below 66 records refused, one level interrupt.
- Every output of `lnt_prach_top` driven by a flop, the handshake outputs and the interrupt ANDed only with `rst_ni`: TREADY behind an input register, APB4 responses decoded in the setup phase.
- One clock gate per unit through `lnt_clk_gate`, mapped to `ICGx1_ASAP7_75t_R` in synthesis, and operand isolation on every multiplier array.

The ports, registers, report format and exact arithmetic are specified in
`doc/interface.rst`. `doc/design.rst` describes the architecture, the operand
isolation and the timing between units, and `doc/design_review.rst` lists the
cases found in review of the plan and the tests that cover them. Software uses
`sw/include/lnt_prach_regs.h`.

## Layout

| Folder        | Contents |
|---------------|----------|
| `rtl/`        | RTL, file lists `lnt_prach_large.f` and `lnt_prach_small.f`, generated constant tables with their generators in `rtl/gen/` |
| `dv/`         | Unit testbenches (`dv/unit/`), top-level testbench (`dv/tb/`), bit-accurate and floating-point models (`dv/model/`), stimulus generators (`dv/stim/`), test list, case files (`dv/tests/cases/`), formal harnesses (`dv/formal/`), gate-level testbench (`dv/gls/`), mutation scripts |
| `doc/`        | Interface specification, design description, design review |
| `syn/`        | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/include/` | Register header |

## Running

The CI command is

```
make lint elab coverage mutants formal
```

`make lint` runs Verilator `-Wall` and slang on both builds, and `make elab`
reads both builds into Yosys and fails on a latch outside the clock gate, a
combinational loop, or an undriven or multiply driven net. `make test` runs
every test of `dv/tests.list` with random initial state and assertions on.
`make coverage` is the same regression built with line and cover-point
coverage (it is `make test COVERAGE=1`), so CI runs every test once. It prints
the test table and then the coverage of every RTL unit, and fails on a failed
test, a unit below 90% of lines or branches, or an unhit cover point.
`make mutants` runs every row of the mutant table against its catching test on
a copy of the tree, and `make formal` runs the SymbiYosys proofs of
`dv/formal/` and simulates their properties at full size. `.ci/run` installs
what these need and runs them.

`.ci/run` ends with a table of the seconds of each target. Restricted to two
cores (`taskset -c 0,1` with `JOBS=2`) on a machine shared with other jobs, it
took 74 min 30 s at commit 6e36f93 and 42 min 46 s at commit 243e013, and the
load of the machine fell during the second run. Run side by side on two
cores each, so under the same load, `make coverage` took 28 min 6 s at
6e36f93 and 17 min 54 s at 243e013, and `make mutants` 11 min 27 s and
7 min 55 s. At commit ebb04e5, whose RTL, tests and scripts are those of this
README, `.ci/run` passed in 47 min 10 s on two cores (lint 10 s, elab 29 s,
coverage 1,233 s, mutants 951 s, formal 607 s) and in 19 min 36 s on six cores
(`taskset -c 2-7`, JOBS unset), both at the same time on one machine with two
layouts running beside them. The eight-core time was not measured.

Targets outside CI are `make detection` (the full detection set),
`make gain` (the float-model study of the two covariance sources),
`make synth` (`synth-large` and `synth-small`), `make synth-unit-<build>-<unit>`
(one unit of the by-unit synthesis, linked with its blocks and timed alone),
`make pnr` (unit by unit on the
small build), `make gls` (`gls-smoke` and `gls-reset` on the netlist of
`make synth-small`) and `make power-ffs`.

Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys with
Yices and Bitwuzla, Python 3.11 with NumPy and SciPy, and for the release targets Icarus
Verilog 13 and the OpenROAD flow scripts with the ASAP7 platform are expected
on the machine.

## Measured Results

The figures below were measured with the make target named beside each. The
cycle figures come from simulation at the cycle level, and latency is counted
from an occasion's last beat to its committed report.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency of a back-to-back B4 pair every 212,500 cycles, large build (first / second) | 106,000 cycles | 56,146 / 73,833 worst over three pairs | `make test` (`top_pair_latency_large`) |
| Latency of the same pair, small build (first / second) | 106,000 cycles | 22,856 / 33,432 worst over three pairs | `make test` (`top_pair_latency_small`) |
| Latency of the same pair with the preamble-free source, large build (first / second) | 106,000 cycles | 42,498 / 60,168 worst over three pairs | `make test` (`top_pair_latency_free_large`) |
| Latency of the same pair with the preamble-free source, small build (first / second) | 106,000 cycles | 18,831 / 29,413 worst over three pairs | `make test` (`top_pair_latency_free_small`) |
| Whitened output EVM against SciPy float64, loaded condition number up to 10^4, RTL | below -45 dB | -54.8 dB worst (one direction, 9.75e3) | `make test` (`white_accuracy`) |
| Whitened output EVM against SciPy float64, covariance of the preamble-free subcarriers (60 vectors of a B4 occasion of LRA 139, 25 x 2 of LRA 839, 16 streams), RTL | below -45 dB up to 10^4 | -58.1 dB worst up to 10^4 (9.8e3), -52.2 dB at 3.5e4 (not judged) | `make test` (`white_accuracy`) |
| Whitened output EVM of the bit-accurate model over its sweep (up to a condition number of 1.1e5) | below -45 dB | -47.3 dB worst, -52.1 dB up to 10^4 | `make test` (`model_accuracy`) |
| Whitened output EVM of the bit-accurate model, covariances from 60 and 50 free-bin vectors at 16 streams and 10 and 25 at 4 streams | below -45 dB up to 10^4 | -57.7 dB worst up to 10^4, -46.3 dB worst above it (1.6e6, not judged) | `make test` (`model_accuracy`) |
| Factor L handed to the whitener, EVM | below -45 dB | -75.0 dB worst, -74.7 dB with the free-bin covariances | `make test` (`model_accuracy`) |
| Detection decisions equal to the floating-point model, 2,000 occasions (21,404 decisions), for each covariance source | 99% | sequence source 99.966% (5 of 14,620 differ), preamble-free source 99.956% (3 of 6,784 differ), no timing off by more than one sample | `make detection` (802 s on 3 jobs, shared machine) |
| Flip-flops behind a disabled clock enable while idle, small / large build | 95% | 96.7% / 99.1% | `make test` (`top_power_*`) with `make power-ffs` |
| Covariance, 12 symbols, LRA 139, 16 streams | 14,400 cycles | 14,351 | `make test` (`cov_large`) |
| Covariance with the preamble-free source, 12 symbols, LRA 139, 16 streams / 2 symbols, LRA 839, 16 streams | about 710 / 625 cycles (estimate of the interface specification, section 8) | 683 / 597 | `make test` (`cov_free_large`) |
| Cholesky attempt, 16 streams | 1,500 cycles | 1,110 | `make test` (`chol_large`) |
| Combining and whitening, 12 groups, LRA 139, 16 streams | 16,200 cycles | 15,541 | `make test` (`white_large`) |
| Correlation, 4 roots x 16 streams x 12 groups | 24,600 cycles | 24,602 | `make test` (`corr_large`) |
| Inverse FFT latency, N = 256 / 1024 | | 129 / 469 cycles | `make test` (`ifft_latency_small`) |
| Mutants killed (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 rows, at most 2 waived | 44 rows, 42 killed, 2 waived as equivalent (one of release 1.0 and m046) | `make mutants` (389 s on 6 cores) |
| Line / branch coverage of every RTL file | 90% | 99.4% / 98.1% overall, lowest file 96.0% of lines (`lnt_chol`) and 90.0% of branches (`lnt_white_lane`), 65 of 65 cover points, 7 exclusions with reasons | `make coverage` (126 tests, 467 s on 6 cores beside a two-core CI run and two layouts) |
| Synthesis of the small build, ASAP7, before placement, RTL of commit 39c59de | no negative setup slack | 701,864 cells, 120,355 um2, 56 macros, 57,963 flip-flops. Worst setup +289.1 ps at WC (`streams_log2_q` to `largest_q` in `lnt_cov`) and +701.5 ps at BC (`paddr_i` to the read data register), hold +47.3 ps at WC and -2.3 ps at BC on 183 macro data pins (left to the layout repair) | `make synth-small` (105 min on a loaded machine, 1.9 GB) |
| Units changed by the preamble-free source, small build, each linked with its blocks and timed from register to register, ASAP7, before placement, RTL of commit 6e48edc | no negative setup slack | setup at WC: `lnt_cov` +458.7 ps (28,488 cells), `lnt_det` +1,009.8 ps (71,777 cells), `lnt_ingress` +1,375.7 ps, `lnt_desc_q` +1,468.1 ps, `lnt_regs` +1,687.8 ps. Hold positive at both corners except -2.3 ps at BC on macro data pins of `lnt_det`, as in the whole small build | `make synth-unit-small-<unit>` (each under 4 min, under 600 MB) |
| Synthesis of the large build unit by unit, ASAP7, before placement, RTL of commit 39c59de, every unit netlist linked under `lnt_prach_top` | no negative setup slack | 2,012,191 cells, 359,062 um2, 124 macros, 194,568 flip-flops. Worst setup -557.2 ps at WC on 869 endpoints (`slot_idx_q` of `lnt_seq` through the transform step to the stage 1 twiddle registers of `lnt_ifft`) and +682.8 ps at BC (`paddr_i` to the read data register), hold +47.3 ps at WC and -2.3 ps at BC on 399 macro data pins | `make synth-large` (29 synthesis runs of 3 h 40 min in all, 3 at a time on a loaded machine, at most 734 MB each, link 84 s and 4.8 GB, timing 299 s and 8.4 GB) |
| Synthesis of `lnt_ifft` of the large build after its stages step from a flop of their own (commit 18ce7b1), linked with its stages, register to register | no negative setup slack | 391,113 cells, 17,453 flip-flops. Worst setup +509.7 ps at WC (`long_q` to the delay line macro of stage 1), was -155.7 ps from `open_q` before the change | `make synth-unit-large-lnt_ifft` |
| Netlist of `make synth-small` started from unknown state in Icarus, control outputs after reset | every one known | all known from the second edge in reset and for 64 cycles after release | `make gls-reset` (7 min, 7.2 GB) |
| `top_smoke_small` on the netlist of `make synth-small` | passes | passes on the netlist of commit 75707cf, its report equal word for word to the model's, register reads and port assertions checked over 6,208 cycles, and passes again on the netlist of commit 39c59de | `make gls-smoke` (12 min from an empty build folder, 2.3 GB; 17 min and 1.3 GB with 2 jobs for 39c59de) |
| Layout of the small build unit by unit, ASAP7, 425 MHz, WC and BC | no violations | 7 of 14 units pass whole (`lnt_pwr`, `lnt_regs`, `lnt_desc_q`, `lnt_ingress`, `lnt_rpt`, `lnt_cov`, and `lnt_seq` with its port budget) and 3 blocks of larger units pass, the others are listed under known issues | `make pnr-<unit>` |

The power figure combines two measurements. `top_power_*` checks in
simulation that every domain enable is off once the block is idle, and
`make power-ffs` counts the flip-flops behind each enable (1,951 of 59,316 are
always on in the small build, 1,951 of 209,362 in the large build).

`make coverage` reports every RTL file and judges each against the goal. The
files are grouped by unit in the following table (common holds the FIFO, RAM,
clock gate and reset wrappers). The lowest files are `lnt_chol` at 96.0% of
lines and `lnt_white_lane` at 90.0% of branches.

| Unit | Lines | Branches | Cover points |
|---|---|---|---|
| ingress | 148/150 (98.7%) | 100/102 (98.0%) | 10/10 |
| occ_buf | 21/21 (100.0%) | 16/16 (100.0%) | 1/1 |
| regs | 153/153 (100.0%) | 46/46 (100.0%) | 5/5 |
| desc_q | 115/115 (100.0%) | 60/62 (96.8%) | 5/5 |
| seq | 81/81 (100.0%) | 107/108 (99.1%) | 14/14 |
| cov | 245/249 (98.4%) | 94/98 (95.9%) | 6/6 |
| chol | 323/331 (97.6%) | 103/106 (97.2%) | 3/3 |
| comb | 179/179 (100.0%) | 49/52 (94.2%) | 1/1 |
| white | 297/297 (100.0%) | 112/116 (96.6%) | 3/3 |
| zc | 64/64 (100.0%) | 40/40 (100.0%) | 0/0 |
| corr | 147/147 (100.0%) | 76/80 (95.0%) | 1/1 |
| ifft | 100/100 (100.0%) | 76/76 (100.0%) | 3/3 |
| det | 376/376 (100.0%) | 194/194 (100.0%) | 10/10 |
| rpt | 66/66 (100.0%) | 78/78 (100.0%) | 2/2 |
| pwr | 5/5 (100.0%) | 4/4 (100.0%) | 0/0 |
| top | 24/24 (100.0%) | 0/0 (100.0%) | 1/1 |
| common | 19/19 (100.0%) | 42/42 (100.0%) | 0/0 |

Verilator counts lines inside procedural blocks only, so continuous
assignments are not part of the line figure. The cover points are the
`LNT_COVER` points of the RTL. The top-level reset test also fails unless it
reaches a reset during the factorization with the next occasion queued. The
coverage exclusions and their reasons are in `dv/coverage_exclusions.txt`.

The detection set is a documented mix (`dv/tests/cases/detection.json`). Of
the 2,000 occasions, 1,400 use the sequence source and 600 the preamble-free
source, and 53% run at the full stream count of their build. The
sequence-source occasions have rank-one, rank-two and comb-2 interferers 0 to
20 dB above the strongest preamble, up to four fading UEs, B4 occasions, and
LRA 839 both at full stream count and on one stream. The preamble-free
occasions carry noise and interferers over the whole row, and every preamble
has the frequency error of the covariance source study below. Half of them run
at full stream count and cover the cases of that study. Every shard compares
each RTL report word for word with the bit-accurate model, and all 20 shards
passed. `make detection` prints the agreement with the float model for each
source, as given in the following table.

| Figure | Sequence source | Preamble-free source |
|---|---|---|
| Occasions, at full stream count | 1,400, 760 | 600, 300 |
| Decisions equal to the float model | 99.966% (14,615 of 14,620) | 99.956% (6,781 of 6,784) |
| Occasions with interferers | 99.961% | 99.927% |
| Occasions without interferers | 99.977% | 100.000% |
| Decisions where the float model detects | 99.952% | 100.000% |
| Decisions where it does not | 99.968% | 99.943% |
| Timing within one sample | 100% (2,083) | 100% (1,528) |
| Float detection with interferers, whitened and IRC bypass | 74.0%, 61.8% | 73.3%, 68.7% |
| Float false alarm with interferers, whitened and IRC bypass | 1.2%, 36.6% | 16.7%, 28.6% |

The run was made on the RTL of the preamble-free source before the glue modules and the stage step flops of `lnt_ifft` were merged, and `make test` runs one shard of each build on the final RTL. It took 802 s, against 283 s for the set of release 1.0, because the
machine was shared (load average about 30 on 8 cores) and the preamble-free
occasions at 16 streams have up to 12 symbols. A shard holds 12 occasions.

`make synth-large` synthesizes each unit of the large build flat on its own,
at the parameters of its instance, and the top level with the units as black
boxes, then links every netlist under `lnt_prach_top` for one timing run at
WC and BC. The largest units are split into the blocks they instantiate:
`lnt_white` into its lanes (one netlist for all 16) and `lnt_white_out`,
`lnt_cov` into its lanes, `lnt_det` into `lnt_det_acc` and `lnt_det_scan`,
`lnt_corr` into `lnt_zc`, and `lnt_ifft` into its eight stages, each
synthesized at its own `Stage` value. Each unit is also linked with its blocks
and timed alone from register to register, with its port delays removed. The
units are listed in the following table, on the RTL of commit 39c59de except
`lnt_ifft`, which is given after the change of commit 18ce7b1. Slack is in
picoseconds before placement, and the run time is the sum of the synthesis
runs of the unit on a shared machine.

| Unit | Cells | Cell area (um2) | Flip-flops | Macros | Setup WC / BC | Hold WC / BC | Synthesis time, peak memory |
|---|---|---|---|---|---|---|---|
| `lnt_white` (lane, output block) | 1,022,262 | 134,346.7 | 122,467 | 0 | +41.0 / +1,279.3 | +71.5 / +32.6 | 57 min, 711 MB |
| `lnt_ifft` (8 stages) | 391,113 | 54,629.8 | 17,453 | 36 | +509.7 / +1,442.6 | +47.7 / -2.0 | 44 min, 463 MB |
| `lnt_comb` | 156,082 | 18,859.7 | 13,051 | 0 | +1,153.7 / +1,778.2 | +89.3 / +41.9 | 27 min, 734 MB |
| `lnt_corr` (`lnt_zc`) | 95,412 | 11,053.9 | 3,357 | 0 | +759.5 / +1,591.3 | +73.2 / +34.1 | 24 min, 364 MB |
| `lnt_det` (accumulator, scan) | 83,189 | 15,332.3 | 12,143 | 14 | +1,016.1 / +1,648.1 | +47.3 / -2.3 | 10 min, 281 MB |
| `lnt_cov` (lane) | 82,961 | 10,499.3 | 7,258 | 0 | +405.8 / +1,424.2 | +71.5 / +32.6 | 12 min, 243 MB |
| `lnt_occ_buf` | 55,954 | 96,711.8 | 6,118 | 64 | +1,865.1 / +2,073.1 | +91.7 / +43.1 | 50 s, 264 MB |
| `lnt_chol` | 50,311 | 7,441.7 | 5,178 | 6 | +621.3 / +1,520.9 | +58.3 / +2.3 | 14 min, 279 MB |
| `lnt_desc_q` | 19,339 | 3,165.8 | 3,389 | 2 | +1,512.6 / +1,929.8 | +79.5 / +20.4 | 30 s, 189 MB |
| `lnt_seq` | 14,713 | 1,648.0 | 1,312 | 0 | +1,574.6 / +1,980.9 | +78.7 / +36.4 | 20 s, 172 MB |
| `lnt_ingress` | 8,341 | 1,119.9 | 1,119 | 0 | +1,397.3 / +1,898.1 | +79.6 / +37.2 | 25 s, 175 MB |
| `lnt_rpt` | 7,137 | 1,588.2 | 1,316 | 2 | +1,202.3 / +1,816.5 | +70.1 / +17.4 | 14 s, 168 MB |
| `lnt_regs` | 2,656 | 346.7 | 351 | 0 | +1,731.0 / +2,061.9 | +75.0 / +35.3 | 8 s, 163 MB |
| `lnt_pwr` | 1,601 | 258.1 | 363 | 0 | +1,844.2 / +2,120.2 | +86.5 / +40.0 | 50 s, 162 MB |

The top-level glue took 53 s to synthesize. Linking a unit with its blocks
takes up to 2.4 GB (`lnt_white`) and its timing up to 4.4 GB. The worst path
inside `lnt_white` runs from the accumulator shift of `op_acc` to the
accumulators of all 16 lanes.

`make pnr` lays out each unit of the small build alone through the stock
OpenROAD flow, from `syn/config.mk` and `syn/constraint.sdc`, at 425 MHz with
minimum and maximum delays on every port. `lnt_white`, `lnt_ifft`, `lnt_det`
and `lnt_corr` are past 40,000 cells alone and have no smaller legal stream or
lane count, so they are laid out as the blocks they instantiate, with the
parameters of their instance in the small build: `lnt_white_lane` and
`lnt_white_out` for `lnt_white`, the last two stages for `lnt_ifft`
(`lnt_ifft_sdf` is stage 7 with the twiddle multiplier, `lnt_ifft_sdf_even`
stage 6 without), `lnt_det_acc`, `lnt_det_thresh` and `lnt_det_scan` for
`lnt_det`, and `lnt_zc` for `lnt_corr`. Units with RAM macros are repaired for
hold to 20 ps. `lnt_ingress` is placed at 20% utilization and `lnt_seq` at
18%, so that their port bits (2,900 and 4,007) fit on the die edge.

`lnt_occ_buf`, `lnt_seq` and the blocks of `lnt_white`, `lnt_ifft` and the
scan of `lnt_det` have port paths that do not fit the flat budget of 40% of
the period. They take one input and output delay per port from the
full-design timing of `make synth-small`, which `make budget` writes to
`syn/budget/` (`doc/design.rst` section 7.1). `make pnr-synth-<unit>`
synthesizes a unit alone and times it with its budget, without layout.

The runs below were made. Rows marked after synthesis come from
`make pnr-synth-<unit>` and the others from `make pnr-<unit>`. Slack is in
picoseconds, and the run times were taken on a shared machine.

| Unit or block | Cells | Cell area (um2) | Setup WC / BC | Hold WC / BC | Router violations, unrouted nets | Result |
|---|---|---|---|---|---|---|
| `lnt_pwr` | 2,594 | 316.5 | +514.4 / +742.7 | +90.8 / +40.8 | 0, 0 | pass (17 min) |
| `lnt_regs` | 3,816 | 420.9 | +239.8 / +639.3 | +77.1 / +35.8 | 0, 0 | pass (22 min, 3.0 GB) |
| `lnt_desc_q` | 26,002 | 3,627.3 | +106.5 / +443.2 | +81.9 / +12.1 | 0, 0 | pass (1 h 58 min, 8.2 GB) |
| `lnt_ingress` | 10,379 | 1,249.4 | +184.1 / +590.3 | +82.4 / +36.9 | 0, 0 | pass (1 h 13 min, 5.0 GB) |
| `lnt_rpt` | 8,655 | 1,688.7 | +358.8 / +661.8 | +68.9 / +22.9 | 0, 0 | pass (29 min, 3.9 GB) |
| `lnt_det_acc` (block of `lnt_det`) | 17,531 | 2,492.0 | +181.6 / +607.5 | +51.3 / +24.3 | 0, 0 | pass (37 min, 6.1 GB) |
| `lnt_det_thresh` (block of `lnt_det`) | 11,419 | 1,557.9 | +546.9 / +743.8 | +57.8 / +24.6 | 0, 0 | pass (23 min, 4.3 GB) |
| `lnt_zc` (block of `lnt_corr`) | 15,849 | 1,739.8 | +494.4 / +712.7 | +101.3 / +48.1 | 0, 0 | pass (1 h 11 min, 13.9 GB) |
| `lnt_comb` | 41,043 after global routing | 5,091.7 after global routing | +14.8 after global routing | +41.8 after global routing | | not finished. The second attempt, with 3 router threads, ended in the third optimization pass of detailed routing (931 violations left, 11.6 GB) when the process that ran it stopped. The first was stopped by the kernel at 12.1 GB with 8 threads |
| `lnt_cov` (with the preamble-free source) | 30,629 | 3,694.8 | +130.6 / +540.1 | +67.4 / +30.0 | 0, 0 | pass (RTL of commit 31d63ac, flat port budget; detailed routing resumed after a stop, 39 min for that part, 8.8 GB) |
| `lnt_chol` | 42,280 after global routing | 5,312.5 after global routing | +169.5 after global routing | +15.2 after global routing | | not finished, detailed routing stopped to keep the layouts within 14 GB beside `lnt_comb` (71 min to global routing, 1.1 GB) |
| `lnt_seq` (port budget) | 23,530 | 2,252.4 | +68.0 / +521.2 | +45.1 / +21.6 | 0, 0 | pass (detailed routing resumed after a stop, 37 min for that part, 8.4 GB). Its worst path, `slot_idx_q` to `ifft_valid_o`, carries the clock insertion delay of the unit against a port budget taken with an ideal clock |
| `lnt_occ_buf` | 21,607 after synthesis | 25,245.8 after synthesis | +1,323.2 / +1,495.6 after synthesis | +55.9 / +40.8 after synthesis | | not laid out with its port budget. The layout under the flat budget was stopped in clock tree synthesis at -377.2 ps of setup (1,024 endpoints, worst `proc_rdata_o[126]`) |
| `lnt_white_lane` (block of `lnt_white`) | 32,391 after synthesis | 4,032.7 after synthesis | +471.3 / +1,385.1 after synthesis | +54.7 / +34.6 after synthesis | | not laid out, no free slot |
| `lnt_white_out` (block of `lnt_white`) | 24,184 after synthesis | 3,407.3 after synthesis | +1,161.6 / +1,453.8 after synthesis | +54.6 / +37.6 after synthesis | | not laid out, no free slot |
| `lnt_ifft_sdf` (stage 7 of `lnt_ifft`) | 28,840 after synthesis | 3,446.2 after synthesis | +807.2 / +1,017.7 after synthesis | +55.6 / +39.5 after synthesis | | not laid out, no free slot |
| `lnt_ifft_sdf_even` (stage 6 of `lnt_ifft`) | 5,691 after synthesis | 709.3 after synthesis | +873.6 / +1,029.6 after synthesis | +62.1 / +38.0 after synthesis | | not laid out, no free slot |
| `lnt_det_scan` (block of `lnt_det`) | 44,971 after synthesis | 6,207.0 after synthesis | +429.1 / +644.8 after synthesis | +37.7 / -6.9 after synthesis (111 endpoints, before hold repair) | | not laid out, no free slot |

`lnt_pwr` was laid out in an earlier run, and its RTL has not changed since.
The other rows are runs on the released RTL.

`make formal` runs the proofs in the following table. Each property is also a
concurrent assertion that runs in a Verilator simulation of the same harness
at full size. In the proofs through the sequencer and the writer, the other
units are free environments that keep to their handshakes, and the
assumptions are written out in `dv/formal/fv_lnt_seq_rpt.sv`.

| Proof | Property | Engine | Result |
|---|---|---|---|
| `fifo_d2`, `fifo_d3` | FIFO order and count at depth 2 and 3 | abc pdr | unbounded |
| `occ_buf` | A buffer half has at most one owner | abc pdr | unbounded |
| `desc_q` | At queue depth 2, each root slot is owned at most once and the staging slot never, pointers in order | abc pdr | unbounded |
| `rpt_ring` | Every burst stays inside the ring and below the consumer index | smtbmc (Yices) | bounded, depth 16 |
| `rpt_commit` | The producer index moves only with no response outstanding and no error in the attempt, by exactly the report length | smtbmc (Yices) | bounded, depth 16 |
| `rpt_order` | Reports commit in push order, none lost or duplicated, in the report writer | smtbmc (Yices) | bounded, depth 16 |
| `rpt_progress` | A queued report of up to 4 records commits within 40 cycles when the ring has room and memory answers at once | smtbmc (Yices) | bounded, depth 48 |
| `rpt_ring_wrap`, `rpt_commit_wrap`, `rpt_order_wrap` | The three properties above and 18 harness invariants across the ring end, from an idle writer whose producer index is within 4 records of the end of a 66-record ring | smtbmc (Bitwuzla) | bounded, depth 20 |
| `seq_rpt_order_d2`, `seq_rpt_order_d3` | Through `lnt_seq` and `lnt_rpt` at queue depth 2 and 3, every write attempt starts with the header of the oldest queued descriptor, and every commit has a queued descriptor, with aborts, dropped occasions, bus errors and resumes | smtbmc (Bitwuzla) | bounded, depth 29 |
| `seq_rpt_abort_d2`, `seq_rpt_abort_d3` | Through `lnt_seq` and `lnt_rpt`, a report says ABORTED exactly when an abort hit its descriptor, and ABORT_MISS is raised exactly for the aborts that miss | smtbmc (Bitwuzla) | bounded, depth 24 |

### Covariance Source Study

`make gain` (`dv/stim/gain_study.py`) compares the two covariance sources in
the float model, outside CI. Every occasion has 16 streams, LRA 139 with 12
symbols and two roots or LRA 839 with 2 symbols and one root, and is evaluated
with the IRC bypass and with each source at a LOAD of 64, 512, 4,096 and
16,384. Each PRACH symbol window is synthesized in the time domain at four
times the row width. Every preamble has an oscillator error of 0.1 ppm at
2 GHz (200 Hz of either sign) plus a Doppler shift drawn up to 185 Hz (100
km/h at 2 GHz). The OFDM interferers have a normal cyclic prefix, and their
symbol boundaries fall at a random offset inside the PRACH windows, so their
energy leaks across the row. PUSCH has the PRACH spacing for LRA 139 and
15 kHz for LRA 839. One or two target preambles with flat Rayleigh fading lie
20 to 30 dB below the noise per subcarrier and stream. The cases are listed in
the following table, with levels in dB above the strongest target preamble per
subcarrier.

| Case | Disturbance | Level |
|---|---|---|
| none | Noise only | |
| a | Wideband rank-one interferer | 20 to 40 dB |
| b | Own-cell PUSCH of two users, on the two resource blocks either side of the allocation | 0 to 20 dB |
| b+ | As b | 20 to 40 dB |
| c | Neighbour-cell preamble of a root outside the root list, with its own frequency error | 10 to 30 dB |
| d | Neighbour-cell PUSCH on the interior resource blocks only (3 to 8 of 12, or 1 to 4 of 6) | 20 to 40 dB |
| e | Weak user 20 to 30 dB below a strong user, signatures correlated by 0.95 | |
| e+ | As e, with THRESHOLD four times the study value | |

A target counts as detected within two samples of its delay. The false-alarm
rate covers the other preambles searched, leaving out the strong user of case
e. THRESHOLD follows the noise-only rule of the detection set. The best point
of a source is its LOAD with the highest detection among those with at most
10% false alarm, and a source wins a case when it leads by more than 3 points.
The results of 200 occasions per row are given in the following table as
detection and false alarm in percent. The run of 4,800 occasions took 372 s on
3 jobs on the shared machine.

| Format | Case | IRC bypass | Sequence, best LOAD | Preamble-free, best LOAD | Winner |
|---|---|---|---|---|---|
| LRA 139, 15 kHz | none | 74.0 / 0.9  | 73.0 / 0.8 (16384) | 75.0 / 1.6 (4096)  | tie |
| LRA 139, 15 kHz | a    | 33.6 / 78.6 | 62.9 / 1.0 (64)    | 64.0 / 2.7 (64)    | tie |
| LRA 139, 15 kHz | b    | 71.0 / 0.8  | 70.4 / 0.7 (16384) | 71.0 / 1.1 (16384) | tie |
| LRA 139, 15 kHz | b+   | 70.6 / 1.6  | 70.3 / 0.9 (16384) | 71.0 / 6.2 (64)    | tie |
| LRA 139, 15 kHz | c    | 52.9 / 55.4 | 64.0 / 1.7 (64)    | none               | sequence |
| LRA 139, 15 kHz | d    | 35.5 / 63.5 | 63.8 / 1.9 (512)   | none               | sequence |
| LRA 139, 15 kHz | e    | 47.0 / 51.7 | 5.5 / 3.8 (512)    | none               | sequence |
| LRA 139, 15 kHz | e+   | 0.5 / 0.9   | 0.0 / 0.2 (64)     | 0.5 / 0.9 (64)     | tie |
| LRA 139, 30 kHz | none | 73.6 / 1.0  | 72.6 / 0.9 (16384) | 73.3 / 4.6 (64)    | tie |
| LRA 139, 30 kHz | a    | 33.7 / 82.3 | 65.3 / 0.8 (64)    | 65.7 / 3.0 (64)    | tie |
| LRA 139, 30 kHz | b    | 68.7 / 1.1  | 68.1 / 1.1 (16384) | 69.0 / 4.9 (64)    | tie |
| LRA 139, 30 kHz | b+   | 64.1 / 2.0  | 63.4 / 0.8 (64)    | 67.2 / 5.2 (64)    | free |
| LRA 139, 30 kHz | c    | 46.2 / 61.7 | 63.5 / 3.2 (512)   | none               | sequence |
| LRA 139, 30 kHz | d    | 41.5 / 60.7 | 65.0 / 1.3 (64)    | none               | sequence |
| LRA 139, 30 kHz | e    | 52.0 / 50.8 | 3.0 / 3.4 (512)    | none               | sequence |
| LRA 139, 30 kHz | e+   | 0.0 / 0.9   | 0.0 / 0.1 (64)     | 0.0 / 0.8 (64)     | tie |
| LRA 839, 1.25 kHz | none | 88.6 / 2.0  | 88.2 / 1.7 (16384) | 89.9 / 6.4 (4096)  | tie |
| LRA 839, 1.25 kHz | a    | 18.4 / 93.8 | 88.1 / 1.9 (64)    | none               | sequence |
| LRA 839, 1.25 kHz | b    | 86.0 / 2.2  | 85.6 / 1.9 (4096)  | 86.3 / 5.2 (4096)  | tie |
| LRA 839, 1.25 kHz | b+   | 87.4 / 5.2  | 86.4 / 2.0 (64)    | 86.7 / 3.0 (16384) | tie |
| LRA 839, 1.25 kHz | c    | 60.8 / 55.0 | 81.7 / 2.4 (64)    | none               | sequence |
| LRA 839, 1.25 kHz | d    | 27.1 / 90.2 | 83.7 / 2.3 (64)    | none               | sequence |
| LRA 839, 1.25 kHz | e    | 58.5 / 45.8 | none               | none               | neither |
| LRA 839, 1.25 kHz | e+   | 0.5 / 17.8  | 0.0 / 0.3 (64)     | none               | sequence |

The figures bear on the limits of section 9 of `doc/interface.rst` as
follows.

- Edge bins only: confirmed. A foreign-root preamble (c) and interior PUSCH (d) pass the preamble-free whitening, whose false alarms (55% to 92%) stay within a few points of the IRC bypass at every LOAD, while the sequence source keeps them below 4% with 63% to 84% detection.
- Over-weighted leakage from the adjacent resource blocks: not seen at 16 streams. With own-cell PUSCH up to 40 dB above the preamble (b, b+) the preamble-free source detects as well as the sequence source or better (67.2% against 63.4% at 30 kHz), with false alarms of 1% to 6% against 2% or less.
- Frequency error leaking the preamble into the free bins: confirmed, but small. In case e the strong user's median peak over the noise floor is 26.9 dB with the preamble-free source at LOAD 64 and 27.4 dB with the IRC bypass at LRA 839, and 20.1 dB against 20.2 dB at 15 kHz. The sequence source takes it down to 16.2 dB and 9.5 dB.
- Few vectors need more loading: confirmed. Without disturbance the preamble-free source raises false alarms at LOAD 64 to 4.2% and 4.6% (60 vectors) and 21.4% (50 vectors of LRA 839), against below 2% for the sequence source, and LOAD 4,096 or more brings them back to 6.4% or less. Under a wideband interferer at LRA 839 no LOAD stays within 10% false alarm, because low loading follows the noise of the estimate and high loading leaves the interferer.

The claim that a strong user no longer whitens away a weaker user of similar
signature holds for the weak user alone: the preamble-free source finds it in
46% to 61% of occasions (e) against 2% to 14% with the sequence source at LOAD 64 and 512. The
strong user's correlation sidelobes then give 45% to 53% false alarms, as with
the IRC bypass, on the other root at LRA 139 and at the shifts of the
frequency-error ghost at LRA 839. Four times the threshold (e+) removes them
and the weak user with them, so neither source serves case e at these levels.

## Known Issues

Each line is a check that is unmet or a limit of the release, with its
reason.

- `make synth-large` fails at WC on the RTL of commit 39c59de, with -557.2 ps on 869 endpoints. Every one of them runs from `slot_idx_q` of `lnt_seq` through the transform handshake and the stage step of `lnt_ifft` into the stage registers, which the step reached straight from the handshake. Commits d641a36 and 18ce7b1 step the stages from a flop inside each stage, after which `lnt_ifft` alone has +509.7 ps at WC. The linked large build was not timed after the change (see Not Run), so the paths from `lnt_seq` into `lnt_ifft` are not measured whole.
- Before placement `lnt_white` has +41.0 ps inside at WC, from the accumulator shift of `op_acc` to the accumulators of the 16 lanes. This is the path from `acc_shift_i` that fails in `lnt_white_lane` alone, so wire delay after placement can take the margin.
- The timing run of the linked large build needs 8.4 GB and its link 4.8 GB, so it is run where 9 GB are free.
- `make pnr` passes for 7 of the 14 units laid out whole (`lnt_pwr`, `lnt_regs`, `lnt_desc_q`, `lnt_ingress`, `lnt_rpt`, `lnt_cov`, and `lnt_seq` with its port budget) and for the blocks `lnt_det_acc`, `lnt_det_thresh` and `lnt_zc`. `lnt_comb` and `lnt_chol` reached global routing with positive setup and hold slack but did not finish. The detailed routing of `lnt_comb` takes about 12 GB with 3 threads as with 8, so `lnt_chol` cannot be routed beside it within 14 GB and was stopped. The second detailed routing of `lnt_comb` ended with its session runner at the third optimization pass (931 violations left), so its best figures are those after global routing, +14.8 ps of setup and +41.8 ps of hold at WC. `lnt_occ_buf` was not laid out with its port budget.
- Under the flat budget of 40% of the period, `lnt_seq` and the blocks that stand for `lnt_white`, `lnt_ifft` and the scan of `lnt_det` cannot meet timing alone, because paths run straight from an input to an output or through long logic after an input. The worst at synthesis were `lnt_seq` -1,117.7 ps (`report_start_i` to `det_flush_tag_o`), `lnt_white_lane` -797.7 ps (from `acc_shift_i`), `lnt_white_out` -764.1 ps (`streams_log2_i` to `rexp_wr_o`), `lnt_det_scan` -682.2 ps (`kill_i` to `done_o`) and `lnt_ifft_sdf` -227.1 ps (from `in_data_i`). `lnt_occ_buf` fails the flat budget in layout, from `in_bank_i` through the bank decode to the macro write data. These units now take one budget per port from the full-design timing of `make synth-small`, and with it each meets setup after synthesis alone by at least +404.3 ps (`lnt_seq`), so no port had to be registered. `lnt_seq` was laid out with its budget and passes at both corners (+68.0 ps of setup at WC). The other budgeted units were synthesized alone but not laid out, for lack of time and of a free layout slot. A port budget gives each side of a boundary the whole slack of the path, so two neighbours laid out alone are not checked against each other, and the budgets must be generated again after an RTL change (`doc/design.rst` section 7.1). The logic of `lnt_corr` around `lnt_zc` has no smaller legal size and was not laid out.
- The report writer proofs from reset (`rpt_ring`, `rpt_commit`, `rpt_order`) are bounded at depth 16, where a ring does not wrap. The `_wrap` proofs start idle near the end of a 66-record ring and reach a wrap within 20 cycles, at that ring size and base and with reports of up to 4 records. Unbounded runs (abc pdr, k-induction over the harness invariants) did not finish in five minutes.
- Report order and the abort outcome through `lnt_seq` and `lnt_rpt` are bounded at depth 29 and 24, with the other units as free environments. The order proof reaches the header of the second report but not its commit, ring-full stalls are not in it, and abc pdr did not finish in five minutes.
- `make gls-smoke` uses the project's nonblocking models of the two flip-flop cells of the netlist (`DFFHQx4_ASAP7_75t_R`, `DFFASRHQNx1_ASAP7_75t_R`, in `dv/gls/`) and the platform models of every other cell. Verilator builds the platform's sequential primitive as a blocking assignment, which races between a flop on `clk_i` and a flop behind a clock gate. `make gls-reset` uses the platform models throughout.
- `make gls-reset` needs about 7.2 GB, all in the Icarus elaboration of the 700,000 cell instances, so it is run alone or where 8 GB are free.
- The cover point `RootWait_C` of `lnt_corr` cannot be reached: the generator prepares the next root in at most about 222 cycles, shorter than one transform. It is excluded from the coverage goal with that reason, and the wait state stays as an interlock.
- `lnt_seq` keeps combinational paths from its inputs to `det_flush_o` and `det_flush_tag_o`, because the collision rule for an abort racing a report start is decided in the same cycle, and to the unit starts and the transform handshake. In `make synth-small` these paths have more than half a period of slack, and the paths between units with less are listed in `doc/design.rst`.
- The `lnt_ifft` delay lines hold 1,788 words per lane (1,020 in the feedback lines and 768 in the output reorder lines), not the 1,024 planned, because each output beat carries four adjacent bins.
- The correlation of the budget case takes 24,602 cycles against the 24,600 planned for that phase (`corr_large`). The occasion latency targets, which include it, are met with a wide margin.
- With fewer streams than the build, the covariance accumulator uses half of its lanes per vector pair, so its time scales with the stream count rather than staying fixed.
- `top_power_*` looks inside the design for the domain enables, since the enables are not visible at the ports.
- The preamble-free covariance source has the limits stated in section 9 of the interface specification, and `make gain` shows their size. It is blind to a neighbour-cell preamble of another root and to interference on interior resource blocks only (cases c and d, where its false alarm of 55 to 92% is close to the IRC bypass), and with a strong user 20 to 30 dB above a weak one it finds the weak user far more often than the sequence source but has no LOAD with at most 10% false alarm, because the strong user's correlation sidelobes and its frequency-error ghosts pass the whitening. The study covers 16 streams only.
- The mutant rows for the preamble-free source (m038 to m046, m051 to m056) were placed on the new lines with the fault that `dv/mutants/draw.py` lists for each line, not drawn by `shuf`, because the script cannot restrict a draw to given lines. Row m046 (the hold of the header until the occasion noise figure is normalized) survives and is waived as equivalent with its reason in the table: the threshold pass of the last root always outlasts the four-cycle normalization. It is the second and last waiver the table allows. Row m033 left the table because its line was removed.
- The expected values of the ingress unit test (`ingress_*`) come from the testbench's own model, and those of the push-check sweep in `regs_*` from the rule of the specification coded in the testbench, both extended for the preamble-free source by the designer of the RTL. The same storage and push rules are checked against the bit-accurate model, written apart from the RTL, in `top_free_guard_*`, `top_sweep_free_*` and `top_errors_*`.
- `lnt_cov` has about 620 lines of logic, a little past the 600 at which a module is split.

## Not Run

The following checks were not run on the released RTL, or not run at all.

- `make synth-large` was not run as one command. Its steps were run through their own targets (`synth-net-large-<module>` and `synth-unit-large-<unit>`) on the RTL of commit 39c59de, three at a time, with the transform stages added to the split after a flat run of `lnt_ifft` was stopped in ABC mapping. After commits d641a36 and 18ce7b1 only the netlists of `lnt_ifft` and its stages were synthesized again and linked (`make synth-unit-large-lnt_ifft`). The linked build was not timed again, because the machine had less than 1 GB free against the 8.4 GB of the timing step, so the whole-build figures in Measured Results are those of commit 39c59de.
- No netlist of the large build was simulated.
- `make gls-reset` ran on the netlist of commit 75707cf only. `make gls-smoke` ran on that netlist and on the netlist of commit 39c59de, which adds three changes that `make gls-reset` has not seen: `lnt_rpt` issues no write address in the cycle of an error response, `lnt_rpt` gives the register bank two flags so that `lnt_regs` reads a clearing producer index as zero, and the top-level assertion on the report record allows a flush. Nothing since 39c59de was simulated at gate level: the preamble-free covariance source, the glue modules `lnt_buf_mux` and `lnt_apb_clk_req`, and the stage step flops of `lnt_ifft`.
- `make synth-small` was not run on the RTL with the preamble-free source. Only the units that the feature changed were synthesized and timed alone, from register to register (`make synth-unit-small-<unit>`, Measured Results), so their port paths and the paths between units are not timed with it.
- `make pnr` was not run to the end for `lnt_occ_buf`, `lnt_chol` and `lnt_comb`, and no layout was run on the RTL with the glue modules or the stage step flops of `lnt_ifft`. The blocks `lnt_white_lane`, `lnt_white_out`, `lnt_ifft_sdf`, `lnt_ifft_sdf_even` and `lnt_det_scan` were synthesized alone with their port budgets (`make pnr-synth-<unit>`) but not laid out. No unit was laid out at the size of the large build.
