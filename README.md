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
hold interference and noise alone. For LRA 839 a descriptor can also ask for
the restricted cyclic-shift sets of type A or B of 3GPP TS 38.211, section
6.3.3.1, for users at high speed: the block plans the shifts of every root,
combines the profile at every position that a frequency offset of up to one or
two subcarrier spacings moves a preamble to, and reports the position that
held most of its energy. In beam mode a descriptor names up to 64 antenna
ports and a weight set, and the block forms up to `NUM_STREAMS` beams from the
port rows as they arrive, accumulating them in place in the occasion buffer,
so that the rest of the block processes beams as its streams. Between
occasions the processing units have their clocks gated.

```
 AXI4-Stream ─► ingress ─► occasion buffer (2 halves) ◄─ sequencer ◄─ registers, descriptor queue ◄─ APB4
                  │            ▲                                        │
                  └─► beam former (weight sets) ◄── weight registers ◄──┘
                               │        │        │
                          covariance  combiner  correlator ◄─ Zadoff-Chu generator
                               │      whitener      │
                           Cholesky ──► factor    inverse FFT ─► detector ─► report writer ─► AXI4
```

## Release

Release 1.0 of Lunette-PRACH has every feature listed below except the
preamble-free covariance source, the restricted cyclic-shift sets and the
beam-domain front end, which were added after it. Its known issues
hold no missing feature, no known data corruption and no hang. Release 1.0 was
checked with the CI targets, with `make synth-small` and `make gls` on the
netlist of the small build, and with `make pnr` unit by unit. The preamble-free
source, the restricted sets and the beam front end are built through the whole
block, each with its specification, models, RTL and tests in CI. The measured results, the layout table, the known issues and
the checks that were not run are given in the sections below.

## Features

- One RTL, two builds: 16 receive streams (`NUM_STREAMS=16`) or 4 (`NUM_STREAMS=4`).
- LRA 139 and LRA 839 preambles, up to 12 symbols, coherent combining of `NCOH` symbols per group.
- 16-bit IQ input with a 4-bit block exponent per resource block, rows aligned to resource blocks.
- Covariance over every sequence subcarrier, Cholesky factor with a reciprocal square root per pivot, one retry with heavier loading and a fallback to unwhitened combining.
- Covariance source per descriptor (`DESC0.COV_SRC`): the sequence subcarriers, or the preamble-free subcarriers of every raw symbol (5 per row for LRA 139 and 25 for LRA 839) with faithful storage of the guard subcarriers, a push check on the free vector count (reason 12, `FREE_COUNT`) and an occasion noise figure with the source in every report header.
- Cyclic-shift set per descriptor (`DESC0.CS_SET`) for LRA 839: unrestricted, or the restricted sets of type A and B, whose shifts are planned per root from its shift distance by the formulas of the standard. Roots without a shift are skipped, the preambles are numbered over the walked roots, and the detector sums the profile at the 3 or 5 positions a preamble can move to, keeps their windows out of the noise floor and reports the ghost position as a coarse frequency offset. Push check reason 13 (`CS_SET`) refuses a restricted set with LRA 139, NCS below 15 or NCOH above 1.
- Beam mode per descriptor (`DESC2.PORTS_LOG2`, `DESC2.WSET`): 2 to 64 antenna ports, formed into the `2^STREAMS_LOG2` beams by one of two host weight sets (Q1.15 complex weights, written through `WADDR` and `WDATA` with auto-increment, a written flag per port and a ready bit per set). Port rows arrive in any order and are accumulated in place in the buffer half in block floating point, one beat per two cycles. A set is locked from the push that names it until its occasion is reported, dropped or aborted, and a weight write to a locked set gets PSLVERR. Push check reason 14 (`BEAM`) refuses more than 64 ports, fewer ports than beams and a set that is not ready.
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
combinational loop, or a net that `check -assert` reports as undriven or
multiply driven. A variable that is never assigned gets a constant x driver
from `read_slang`, so it is caught by the UNDRIVEN warning of `make lint`
instead. `make test` runs
every test of `dv/tests.list` with random initial state and assertions on.
`make coverage` is the same regression built with line and cover-point
coverage (it is `make test COVERAGE=1`), so CI runs every test once. It prints
the test table and then the coverage of every RTL file, and fails on a failed
test, a file below 90% of lines or branches, or an unhit cover point.
`make mutants` runs every row of the mutant table against its catching test on
a copy of the tree (a row whose test is `eqy` is instead proved equal to the
RTL by eqy), and `make formal` runs the SymbiYosys proofs of
`dv/formal/` and simulates their properties at full size. `.ci/run` installs
what these need and runs them.

`.ci/run` ends with a table of the seconds of each target. At commit
0f99ac3, whose RTL and scripts are those of this README, `.ci/run` on
a clean clone with an empty HOME passed in 19 min 13 s on eight cores (JOBS
unset: lint 14 s, elab 38 s, coverage 491 s, mutants 476 s, formal 130 s) on
an otherwise idle machine. On two cores (`taskset -c 0,1` with `JOBS=2`, with
layouts kept to the other six cores) commit 257ee04, which differs from it
only in the README, a layout setting and a simplification of the test of
the exponent wrap and of the lock sweep names, passed in
66 min 13 s (coverage 1,687 s, mutants 1,696 s, formal 537 s). The commit
after 0f99ac3 that drives every transfer of the register-file testbench
through one APB process was checked with the seven `regs_*` tests, their
instrumented run and the eleven mutant rows that those tests catch, all
passing, and not with a whole `.ci/run`.

Targets outside CI are `make detection` (the full detection set),
`make gain` (the float-model study of the two covariance sources),
`make doppler` (the float-model study of the restricted sets against frequency
offset, with the THRESHOLD table),
`make beam` (the float-model study of the beam domain against interference),
`make synth` (`synth-large` and `synth-small`), `make synth-unit-<build>-<unit>`
(one unit of the by-unit synthesis, linked with its blocks and timed alone),
`make pnr` (unit by unit on the
small build), `make gls` (`gls-smoke` and `gls-reset` on the netlist of
`make synth-small`) and `make power-ffs`.

Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys with
Yices and Bitwuzla, eqy, Python 3.11 with NumPy and SciPy, and for the release targets Icarus
Verilog 13 and the OpenROAD flow scripts with the ASAP7 platform are expected
on the machine.

## Measured Results

The figures below were measured with the make target named beside each. The
cycle figures come from simulation at the cycle level, and latency is counted
from an occasion's last beat to its committed report. The cycle figures of
`cov_large`, `cov_free_large`, `chol_large`, `white_large` and `corr_large`
are printed by those tests and are not judged against their targets.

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
| Detection decisions equal to the floating-point model, 2,000 occasions, per covariance source, cyclic-shift set and mode | 99%, timing within one sample | 99.933% of 22,329 decisions: direct mode 99.981%, beam mode 99.826% (64 ports 99.700%), sequence source 99.935%, preamble-free source 99.926%, unrestricted set 99.924%, type A 100% (1,752), type B 100% (793). Timing within one sample for 3,290 of 3,291 decisions that both detect (the other is a beam-mode occasion of 64 ports, a miss), every shard equal to the bit-accurate model word for word | `make detection` (739 s on 2 jobs beside a layout, RTL of commit fef560d, the same figures as the run on the RTL of commit f92df7c) |
| Flip-flops behind a disabled clock enable while idle, small / large build | 95% | 97.1% / 99.1% | `make test` (`top_power_*`) with `make power-ffs` |
| Covariance, 12 symbols, LRA 139, 16 streams | 14,400 cycles | 14,351 | `make test` (`cov_large`) |
| Covariance with the preamble-free source, 12 symbols, LRA 139, 16 streams / 2 symbols, LRA 839, 16 streams | 686 / 601 cycles (estimate of the interface specification, section 8) | 683 / 597 | `make test` (`cov_free_large`) |
| Cholesky attempt, 16 streams | 1,500 cycles | 1,110 | `make test` (`chol_large`) |
| Combining and whitening, 12 groups, LRA 139, 16 streams | 16,200 cycles | 15,541 | `make test` (`white_large`) |
| Correlation, 4 roots x 16 streams x 12 groups | 24,600 cycles | 24,602 | `make test` (`corr_large`) |
| Inverse FFT latency, N = 256 / 1024 | | 129 / 469 cycles | `make test` (`ifft_latency_small`) |
| Restricted-set occasion from its last beat to its report, one stream and one symbol, large / small build (two occasions each) | the sum of the phase times of `doc/interface.rst` section 8 (6,022 and 4,914 / 5,979 and 4,867) | 5,738 and 4,681 / 5,667 and 4,590 cycles, the bound 1.05 / 1.06 times the measured time | `make test` (`top_rs_time_one_*`) |
| Restricted-set occasion from its last beat to its report, full stream count and two symbols, large / small build | same rule (44,619 and 40,599 / 17,343 and 15,371) | 44,264 and 40,260 / 17,214 and 15,248 cycles, the bound 1.01 times the measured time | `make test` (`top_rs_time_full_*`) |
| Scan of a restricted root with 18 zones (type A, NCS 15) | 874 cycles (`Scan_r` of section 8) | 834 cycles | `make test` (`det_rs_time`) |
| Shift plan of one root, from its shift distance to its zone count | a few tens of cycles | 11 mean, 38 worst over 49,729 plans | `make test` (`plan_exhaustive`) |
| Beam-mode B4 pair at 64 ports into 16 beams every 212,500 cycles, large build, from a source that never pauses: pair accepted from the first offer of its first beat, each pair inside its slot / each report after its own last sample | 120,000 / 106,000 cycles, over at least four slots | 113,677 cycles for each of four pairs (113,675 from the first beat) / 56,146 to 56,157 cycles | `make test` (`top_beam_pair_large`) |
| Beam-mode B4 occasion at 64 ports (12 symbols, LRA 139) into 16 beams (large) and 4 beams (small), from its last beat to its report | 106,000 cycles | 56,150 / 22,863 cycles | `make test` (`top_beam_b4_*`) |
| Beam-mode LRA 839 occasion at 64 ports with 2 symbols, large / small build, from its last beat to its report | | 36,958 / 13,993 cycles | `make test` (`top_beam_lra839_*`) |
| Beam accumulation in `lnt_beam`, rows in random order | one beat per two cycles, `2 x beats + 6 x rows + 50` cycles per packet, drain within 64 cycles (`doc/interface.rst` section 2.4) | 1,728 beats in 48 rows in 3,575 cycles and 6,912 beats in 32 rows in 13,893 cycles from a source without gaps (bounds 3,794 and 14,066), drain of 7 to 8 cycles. The packet with source gaps takes 20,361 cycles for 6,912 beats in 192 rows and is not judged against the bound | `make test` (`beam_order`) |
| Flip-flops behind a disabled clock enable while the host rewrites a weight set, worst cycle, small / large build | 95% | 96.57% / 98.59% (96.73% / 98.72% on average over the rewrite) | `make test` (`top_power_beam_*`) with `make power-ffs` |
| Mutants killed (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 rows, at most 2 waived | 77 rows, 74 killed, 1 proved equivalent by eqy (m082), 2 waived as equivalent (m017 and m046). The 14 rows of the beam front end (m072 to m085) were drawn by `shuf` over the lines changed since commit 80c52e6, 7 in control, m086 to m089 over the lines changed since commit 729b057, and m090 and m091 were placed by hand on the ghost-term comparison of `lnt_det_rscan` | `make mutants` (476 s in `.ci/run` at commit 0f99ac3) |
| Line / branch coverage of every RTL file | 90% | 99.3% / 98.6% overall, lowest file 93.9% of lines (`lnt_ingress_store`) and 92.3% of branches (`lnt_white_lane`), 131 of 131 cover points, 6 exclusions with reasons | `make coverage` (227 tests, 491 s on 8 jobs in `.ci/run` at commit 0f99ac3) |
| Synthesis of the small build, ASAP7, before placement, RTL of commit fef560d (the final RTL) | no negative setup slack | 846,160 cells, 139,462.3 um2, 58 macros, 72,264 flip-flops. Worst setup +344.1 ps at WC (`s_axis_tvalid_i` to the owner registers of the ingress queue) and +658.2 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 72 macro data pins (left to the layout repair) | `make synth-small` (84 min of synthesis beside a layout and the large build, 2.3 GB) |
| Synthesis of the small build, ASAP7, before placement, RTL of commit 4f36141 (restricted sets, blocks of `lnt_det` and `lnt_corr`, lane controls of `lnt_white` registered) | no negative setup slack | 764,447 cells, 128,899.0 um2, 56 macros, 67,177 flip-flops. Worst setup +422.2 ps at WC (`paddr_i` to the read data register) and +697.6 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 72 macro data pins (left to the layout repair) | `make synth-small` (97 min of synthesis and 100 min in all beside other jobs, 2.1 GB in synthesis and 3.5 GB in timing) |
| Synthesis of the small build, ASAP7, before placement, RTL of commit 5b39b32 (restricted sets, before the split of `lnt_det` and `lnt_corr` into blocks) | no negative setup slack | 760,720 cells, 128,552.8 um2, 56 macros, 66,822 flip-flops. Worst setup +422.2 ps at WC (`paddr_i` to the read data register) and +697.6 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 72 macro data pins (left to the layout repair) | `make synth-small` (47 min on a shared machine, 2.1 GB) |
| Synthesis of the small build, ASAP7, before placement, RTL of commit 73296dc (preamble-free source, without the restricted sets) | no negative setup slack | 701,305 cells, 120,386.6 um2, 56 macros, 58,333 flip-flops. Worst setup +395.6 ps at WC (`paddr_i` to the read data register) and +678.9 ps at BC, hold +47.3 ps at WC and -2.3 ps at BC on 183 macro data pins (left to the layout repair) | `make synth-small` (69 min on a shared machine, 1.9 GB) |
| Units changed by the preamble-free source, small build, each linked with its blocks and timed from register to register, ASAP7, before placement, RTL of commit 6e48edc | no negative setup slack | setup at WC: `lnt_cov` +458.7 ps (28,488 cells), `lnt_det` +1,009.8 ps (71,777 cells), `lnt_ingress` +1,375.7 ps, `lnt_desc_q` +1,468.1 ps, `lnt_regs` +1,687.8 ps. Hold positive at both corners except -2.3 ps at BC on macro data pins of `lnt_det`, as in the whole small build | `make synth-unit-small-<unit>` (each under 4 min, under 600 MB) |
| Units changed by the restricted sets, each linked with its blocks and timed from register to register, ASAP7, before placement | no negative setup slack | setup at WC / BC, RTL of commit e80dfe8: large build `lnt_det` +761.1 / +1,582.7 ps (137,905 cells, with the restricted scan), `lnt_corr` +763.1 / +1,589.8 ps (99,308 cells, with the shift planner), `lnt_desc_q` +1,534.1 / +1,930.9 ps, `lnt_regs` +1,599.3 / +2,011.1 ps; small build `lnt_det` +705.4 ps (124,304 cells, worst inside the restricted scan) and `lnt_corr` +853.6 ps. Hold positive at both corners, at least +7.8 ps at BC | `make synth-unit-<build>-<unit>` |
| Synthesis of the large build unit by unit, ASAP7, before placement, RTL of commit fef560d (the final RTL, with the beam front end), every unit netlist linked under `lnt_prach_top` | no negative setup slack | 2,372,037 cells, 405,794.5 um2, 132 macros, 218,905 flip-flops. Worst setup +402.8 ps at WC (`paddr_i` to the read data register) and +684.2 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 288 macro data pins (left to the layout repair). Worst unit from register to register `lnt_cov` +423.5 ps at WC | `make synth-large` (unit synthesis 186 min summed, 2 or 3 at a time beside a layout and the small build, 1 h 50 min of wall time, at most 733 MB each, link 110 s and 5.6 GB, timing 337 s and 10.1 GB) |
| `lnt_white` of the large build linked with its lanes and output block and timed from register to register, ASAP7, before placement, RTL of commit 4f36141 (accumulator controls registered in the lane) | no negative setup slack | 1,026,809 cells, 134,784.0 um2, 122,650 flip-flops. Worst setup +568.6 ps at WC (the L x X products of a lane) and +1,489.4 ps at BC, hold +71.5 ps at WC and +32.6 ps at BC | `make synth-unit-large-lnt_white` (unit synthesis 93 min summed, 3 at a time beside a whole synthesis and other jobs, at most 704 MB each, link 98 s and 2.5 GB, timing 286 s and 4.4 GB) |
| `lnt_white_lane` of the small build alone under the flat port budget of 40% of the period, ASAP7, before placement, RTL of commit 4f36141 | no negative setup slack | 32,827 cells, 4,093.6 um2, 1,952 flip-flops. Worst setup +546.3 ps at WC (`z_vector_i` to the input read register) and +753.9 ps at BC, hold +72.5 ps at WC and +34.9 ps at BC | `make pnr-synth-lnt_white_lane` (417 s, 356 MB) |
| Synthesis of the large build unit by unit, ASAP7, before placement, RTL of commit 006c55b (restricted sets, before the registered lane controls of `lnt_white` and the beam front end), every unit netlist linked under `lnt_prach_top` | no negative setup slack | 2,074,910 cells, 367,487.2 um2, 124 macros, 203,473 flip-flops. Worst setup +41.0 ps at WC (`op_acc` of `lnt_white` to the accumulators of its 16 lanes) and +681.4 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 288 macro data pins | `make synth-large` (unit synthesis 315 min summed, 3 at a time beside eight other jobs, 2 h 26 min of wall time, at most 738 MB each, link 123 s and 4.9 GB, timing 556 s and 8.8 GB) |
| Units of the beam front end, each linked with its blocks and timed from register to register, ASAP7, before placement | no negative setup slack | setup at WC / BC: `lnt_beam` large +719.3 / +1,573.3 ps (272,680 cells, 13,977 flip-flops, 8 macros, RTL of commit fef560d), small +783.9 / +1,607.1 ps (67,699 cells, RTL before the sample operands moved into the lanes); `lnt_ingress` large +1,428.2 / +1,915.3 ps (15,397 cells), small +1,473.2 / +1,934.2 ps; `lnt_occ_buf` large +1,871.9 / +2,081.0 ps (64,836 cells, 64 macros), small +1,878.8 / +2,081.0 ps; `lnt_regs` small +1,606.7 / +1,999.9 ps; `lnt_desc_q` small +1,474.0 / +1,907.8 ps. Hold positive at both corners, at least +2.8 ps at BC (`lnt_beam`). The large figures of `lnt_ingress` and `lnt_occ_buf` are those of `make synth-large` on the RTL of commit fef560d, and equal to those of commit 6139e00 | `make synth-unit-<build>-<unit>` |
| `lnt_beam_lane` of the small build alone under the flat port budget of 40% of the period, ASAP7, before placement, RTL of commit fef560d (accumulation rounded half to even) | no negative setup slack | 31,384 cells, 3,922.5 um2, 1,566 flip-flops. Worst setup +661.8 ps at WC (`issue_high_i` to `weight_sum_q`) and +808.3 ps at BC, hold +67.2 ps at WC and +30.8 ps at BC. From register to register at WC the product rounding keeps +801.6 ps, the alignment +1,310.1 ps and the fit rounding +1,262.5 ps. With half-up rounding the lane had 30,428 cells, 3,820.8 um2 and +642.5 ps at WC, and before the sample operands were registered in the lane -474.9 ps at WC on 172 endpoints, from `sample_re_i` through the multipliers to `term_sum_q` | `make pnr-synth-lnt_beam_lane` (255 s, 425 MB) |
| Netlist of `make synth-small` started from unknown state in Icarus, control outputs after reset | every one known | all known from the second edge in reset and for 64 cycles after release, on the netlists of commits 73296dc, 5b39b32 (with the restricted sets), 4f36141, bccb9e6 (with the beam front end) and fef560d (the final RTL) | `make gls-reset` (7 min, 7.2 GB, and 148 s and 8.7 GB on the netlist of commit fef560d) |
| `top_smoke_small` on the netlist of `make synth-small` | passes | passes on the netlist of commit 73296dc, its report equal word for word to the model's, register reads and port assertions checked over 6,208 cycles, and passes on the netlists of commits 5b39b32 (with the restricted sets), bccb9e6 (with the beam front end) and fef560d (the final RTL) | `make gls-smoke` (about 17 min with 2 jobs, 1.3 GB, and 18 min 48 s and 2.3 GB on the netlist of commit fef560d) |
| Layout of the small build unit by unit, ASAP7, 425 MHz, WC and BC | no violations | 7 of the 10 units laid out whole pass (`lnt_pwr`, `lnt_regs`, `lnt_desc_q`, `lnt_ingress`, `lnt_rpt`, `lnt_cov`, and `lnt_seq` with its port budget), and all 11 blocks laid out for larger units pass (`lnt_det_acc`, `lnt_det_thresh`, `lnt_zc`, `lnt_beam_lane`, and with their port budgets `lnt_white_lane`, `lnt_white_out`, `lnt_ifft_sdf`, `lnt_ifft_sdf_even`, `lnt_det_scan`, `lnt_det_rscan` and `lnt_beam_weights`). `lnt_comb`, `lnt_chol` and `lnt_occ_buf` are misses with their best figures after global routing, listed under known issues | `make pnr-<unit>` |

The power figure combines two measurements. `top_power_*` checks in
simulation that every domain enable is off once the block is idle, and
`make power-ffs` counts the flip-flops behind each enable (2,120 of 73,481 are
always on in the small build, 2,120 of 233,965 in the large build, on the RTL
of commit f92df7c). The beam front end adds 142 always-on flip-flops, among
them the registered weight request of the register file and the lock bits of
the queue, and the sequence number of the transform metadata adds 16.

`make coverage` reports every RTL file and judges each against the goal. The
files are grouped by unit in the following table (common holds the FIFO, RAM,
clock gate and reset wrappers). The lowest files are `lnt_ingress_store` at
93.9% of lines and `lnt_white_lane` at 92.3% of branches.

| Unit | Lines | Branches | Cover points |
|---|---|---|---|
| ingress | 172/174 (98.9%) | 128/130 (98.5%) | 14/14 |
| beam | 189/189 (100.0%) | 102/102 (100.0%) | 17/17 |
| occ_buf | 21/21 (100.0%) | 16/16 (100.0%) | 1/1 |
| regs | 171/171 (100.0%) | 56/56 (100.0%) | 6/6 |
| desc_q | 142/142 (100.0%) | 68/70 (97.1%) | 15/15 |
| seq | 81/81 (100.0%) | 107/108 (99.1%) | 14/14 |
| cov | 245/249 (98.4%) | 94/98 (95.9%) | 6/6 |
| chol | 322/330 (97.6%) | 103/106 (97.2%) | 3/3 |
| comb | 179/179 (100.0%) | 49/52 (94.2%) | 1/1 |
| white | 300/300 (100.0%) | 118/122 (96.7%) | 3/3 |
| zc | 72/72 (100.0%) | 46/46 (100.0%) | 0/0 |
| corr (with the shift planner) | 359/367 (97.8%) | 171/174 (98.3%) | 19/19 |
| ifft | 100/100 (100.0%) | 76/76 (100.0%) | 3/3 |
| det | 617/618 (99.8%) | 353/354 (99.7%) | 23/23 |
| rpt | 66/66 (100.0%) | 78/78 (100.0%) | 2/2 |
| pwr | 5/5 (100.0%) | 4/4 (100.0%) | 0/0 |
| top | 26/26 (100.0%) | 0/0 (100.0%) | 4/4 |
| common | 19/19 (100.0%) | 42/42 (100.0%) | 0/0 |

Verilator counts lines inside procedural blocks only, so continuous
assignments are not part of the line figure. The cover points are the
`LNT_COVER` points of the RTL. The top-level reset test also fails unless it
reaches a reset during the factorization with the next occasion queued. The
coverage exclusions and their reasons are in `dv/coverage_exclusions.txt`.

The detection set is a documented mix (`dv/tests/cases/detection.json`), and
the figures of this paragraph and the next table are those of the set before
the beam-mode occasions were added (section Beam Domain Against Interference
gives the set with them, whose direct part is the first 60 occasions of every
shard of this one). Of
the 2,000 occasions, 1,440 use the sequence source and 560 the preamble-free
source, 1,600 the unrestricted set and 400 a restricted set, and 52% run at
the full stream count of their build. The sequence-source occasions have
rank-one, rank-two and comb-2 interferers 0 to 20 dB above the strongest
preamble, up to four fading UEs, B4 occasions, and LRA 839 both at full stream
count and on one stream. The preamble-free occasions carry noise and
interferers over the whole row, and every preamble has the frequency error of
the covariance source study below. The restricted-set occasions are 100 of
each type at full stream count and 100 of each on fewer streams, with
high-speed users at offsets of up to 2 spacings of either sign, 40% with an
interferer and one in five with the preamble-free source where its vector
count allows. Every shard compares each RTL report word for word with the
bit-accurate model, and all 20 shards passed. `make detection` prints the
agreement with the float model per covariance source and per cyclic-shift
set, as given in the following table.

| Figure | Sequence source | Preamble-free source | Unrestricted set | Type A | Type B |
|---|---|---|---|---|---|
| Occasions, at full stream count | 1,440, 764 | 560, 284 | 1,600, 848 | 200, 100 | 200, 100 |
| Decisions equal to the float model | 99.971% (13,719 of 13,723) | 99.949% (5,925 of 5,928) | 99.959% (17,099 of 17,106) | 100% (1,752) | 100% (793) |
| Occasions with interferers | 99.967% | 99.915% | 99.948% | 100% | 100% |
| Decisions where the float model detects | 100% | 100% | 100% | 100% | 100% |
| Decisions where it does not | 99.966% | 99.935% | 99.951% | 100% | 100% |
| Timing within one sample | 100% (1,938) | 100% (1,277) | 100% (2,915) | 100% (179) | 100% (121) |
| Ghost position equal to the float model | 100% (239) | 100% (61) | | 100% (179) | 100% (121) |

In each of the 7 differences the RTL detects and the float model does not,
at the same timing, in unrestricted occasions with and without interferers,
which looks like decisions at the margin of the threshold. The run was made on the RTL of commit 8a0c27a, the final
RTL of the block, and took 383 s on 3 jobs on a shared machine. The set has
10 shards of 100 occasions in each build, whose first 80 are those of the set
before the restricted sets were added, and `make test` runs the first 12
occasions of one shard in each build.

`make synth-large` synthesizes each unit of the large build flat on its own,
at the parameters of its instance, and the top level with the units as black
boxes, then links every netlist under `lnt_prach_top` for one timing run at
WC and BC. The largest units are split into the blocks they instantiate:
`lnt_white` into its lanes (one netlist for all 16) and `lnt_white_out`,
`lnt_cov` into its lanes, `lnt_det` into `lnt_det_acc` and `lnt_det_scan`,
`lnt_corr` into `lnt_zc`, and `lnt_ifft` into its eight stages, each
synthesized at its own `Stage` value. Each unit is also linked with its blocks
and timed alone from register to register, with its port delays removed. The
units are listed in the following table, on the RTL of commit 73296dc, which
has the preamble-free source and not the restricted sets. Slack is in
picoseconds before placement, the hold column is the worst at WC inside the
unit, and the run time is the sum of the synthesis runs of the unit on a
shared machine.

| Unit | Cells | Cell area (um2) | Flip-flops | Macros | Setup WC / BC | Hold WC | Synthesis time, peak memory |
|---|---|---|---|---|---|---|---|
| `lnt_white` (lane, output block) | 1,022,262 | 134,346.7 | 122,467 | 0 | +41.0 / +1,279.3 | +71.5 | 15 min, 709 MB |
| `lnt_ifft` (8 stages) | 391,113 | 54,629.8 | 17,453 | 36 | +509.7 / +1,442.6 | +47.7 | 35 min, 458 MB |
| `lnt_comb` | 156,082 | 18,859.7 | 13,051 | 0 | +1,153.7 / +1,778.2 | +89.3 | 32 min, 733 MB |
| `lnt_corr` (`lnt_zc`) | 95,412 | 11,053.9 | 3,357 | 0 | +759.5 / +1,591.3 | +73.2 | 19 min, 364 MB |
| `lnt_det` (accumulator, scan) | 84,992 | 15,544.2 | 12,323 | 14 | +1,009.8 / +1,648.1 | +47.3 | 17 min, 280 MB |
| `lnt_cov` (lane) | 83,623 | 10,584.2 | 7,280 | 0 | +379.5 / +1,411.3 | +71.5 | 5 min, 253 MB |
| `lnt_occ_buf` | 55,954 | 96,711.8 | 6,118 | 64 | +1,865.1 / +2,073.1 | +91.7 | 1 min, 254 MB |
| `lnt_chol` | 50,311 | 7,441.7 | 5,178 | 6 | +621.3 / +1,520.9 | +58.3 | 8 min, 285 MB |
| `lnt_desc_q` | 19,784 | 3,209.9 | 3,390 | 2 | +1,477.5 / +1,906.7 | +79.5 | 1 min, 188 MB |
| `lnt_seq` | 14,713 | 1,648.0 | 1,312 | 0 | +1,574.6 / +1,980.9 | +78.7 | 1 min, 171 MB |
| `lnt_ingress` | 8,179 | 1,111.6 | 1,120 | 0 | +1,477.7 / +1,937.4 | +77.7 | 48 s, 174 MB |
| `lnt_rpt` | 7,137 | 1,588.2 | 1,316 | 2 | +1,202.3 / +1,816.5 | +70.1 | 24 s, 168 MB |
| `lnt_regs` | 2,587 | 342.9 | 352 | 0 | +1,605.9 / +2,015.0 | +76.2 | 12 s, 163 MB |
| `lnt_pwr` | 1,601 | 258.1 | 363 | 0 | +1,844.2 / +2,120.2 | +86.5 | 12 s, 162 MB |

The top-level glue took 140 s to synthesize. Linking a unit with its blocks
takes up to 2.4 GB (`lnt_white`) and its timing up to 4.4 GB. On that RTL the
worst path inside `lnt_white` ran from the accumulator shift of `op_acc` to
the accumulators of all 16 lanes. From commit 4f36141 the lane registers the
shift at its input and aligns each term in the stage before the accumulator,
and `lnt_white` linked with its blocks has +568.6 ps at WC and +1,489.4 ps at
BC (`make synth-unit-large-lnt_white`), with the L x X products of a lane as
its worst path.

`make pnr` lays out each unit of the small build alone through the stock
OpenROAD flow, from `syn/config.mk` and `syn/constraint.sdc`, at 425 MHz with
minimum and maximum delays on every port. `lnt_white`, `lnt_ifft`, `lnt_det`,
`lnt_corr` and `lnt_beam` are past 40,000 cells alone and have no smaller legal stream or
lane count, so they are laid out as the blocks they instantiate, with the
parameters of their instance in the small build: `lnt_white_lane` and
`lnt_white_out` for `lnt_white`, the last two stages for `lnt_ifft`
(`lnt_ifft_sdf` is stage 7 with the twiddle multiplier, `lnt_ifft_sdf_even`
stage 6 without), `lnt_det_acc`, `lnt_det_thresh`, `lnt_det_scan` and
`lnt_det_rscan` for `lnt_det`, `lnt_zc` for `lnt_corr`, and one MAC lane
(`lnt_beam_lane`) and the weight memory block (`lnt_beam_weights`) for
`lnt_beam`. Units with RAM
macros are repaired for hold to 20 ps. `lnt_ingress` is placed at 20% utilization and `lnt_seq` at
16%, so that their port bits (2,900 and 4,163) fit on the die edge.

`lnt_occ_buf`, `lnt_seq`, the output block of `lnt_white`, the stages of
`lnt_ifft`, the scans of `lnt_det` and the weight memory block of `lnt_beam`
have port paths that do not fit the flat budget of 40% of the period. They take one input and output delay per port from the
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
| `lnt_beam_lane` (block of `lnt_beam`, RTL of commit fef560d) | 32,493 | 3,995.4 | +450.7 / +753.4 | +67.1 / +30.4 | 0, 0 | pass (66 min beside unit synthesis and tests, 10.5 GB in detailed routing) |
| `lnt_beam_weights` (block of `lnt_beam`, port budget, RTL of commit fef560d) | 3,861 | 989.1 | +756.0 / +853.6 | +80.2 / +19.0 | 0, 0 | pass (7 min, 3.7 GB). The first attempt under the flat budget missed setup, -554.3 ps at WC on `req_i` to `load_grant_o` |
| `lnt_comb` | 41,043 after global routing | 5,091.7 after global routing | +14.8 after global routing | +41.8 after global routing | | not finished. The second attempt, with 3 router threads, ended in the third optimization pass of detailed routing (931 violations left, 11.6 GB) when the process that ran it stopped. The first was stopped by the kernel at 12.1 GB with 8 threads |
| `lnt_cov` (with the preamble-free source) | 30,629 | 3,694.8 | +130.6 / +540.1 | +67.4 / +30.0 | 0, 0 | pass (RTL of commit 31d63ac, flat port budget; detailed routing resumed after a stop, 39 min for that part, 8.8 GB) |
| `lnt_chol` | 42,280 after global routing | 5,312.5 after global routing | +169.5 after global routing | +15.2 after global routing | | miss after three attempts. The third detailed routing was stopped by the kernel at 10.5 GB, at 80% of the first pass with 3,491 violations, beside other layouts. The first two were stopped to keep the layouts within 14 GB beside `lnt_comb` |
| `lnt_seq` (port budget, RTL of commit fef560d) | 20,573 | 2,037.5 | +317.7 / +661.3 | +81.0 / +36.7 | 0, 0 | pass (25 min after synthesis, 9.4 GB in detailed routing). Its worst path, `report_start_i` to `det_flush_tag_o`, is an input-to-output path of its port budget. It is floorplanned at 16% so that its 4,163 port bits fit on the die edge, after the first attempt at 18% stopped in pin placement. On earlier RTL and budget it passed with +68.0 / +521.2 ps of setup |
| `lnt_occ_buf` (port budget) | 31,076 after global routing | 25,985.7 after global routing | +313.7 after global routing | +45.5 after global routing | 32 maximum-slew violations after global routing | miss after two attempts with its budget. The first stopped in clock tree synthesis at its buffer limit with -350 ps of hold at the macro pins, after which the minimum port delays keep the flat budget. The second passed clock tree synthesis and global routing, and its detailed routing was stopped by the kernel twice, at 11.4 GB and at 14.9 GB, beside other jobs. Under the flat budget an earlier layout stopped in clock tree synthesis at -377.2 ps of setup. On the RTL of commit fef560d with its new budget two more attempts stopped in detailed placement, in clock tree synthesis at 40% utilization (9 of 1,663 hold buffers at the macro write pins not placed) and after global placement at 30% (27 wire buffers not placed) |
| `lnt_white_lane` (block of `lnt_white`, port budget) | 33,410 | 4,107.2 | +82.6 / +879.4 | +84.7 / +38.6 | 0, 0 | pass (about 1 h 40 min beside other layouts, up to 9 GB) |
| `lnt_white_lane` (block of `lnt_white`, flat budget, RTL of commit 4f36141) | 32,827 after synthesis | 4,093.6 after synthesis | +546.3 / +753.9 after synthesis | +72.5 / +34.9 after synthesis | | not laid out with the flat budget |
| `lnt_white_out` (block of `lnt_white`, port budget, RTL of commit fef560d) | 24,952 | 3,519.6 | +443.5 / +931.6 | +83.9 / +38.0 | 0, 0 | pass (25 min after synthesis, 10.0 GB in detailed routing). The first attempt, on the RTL of commit 73296dc, was still in detailed routing when its figures were last read, and no result of it was kept |
| `lnt_ifft_sdf` (stage 7 of `lnt_ifft`, port budget, RTL of commit fef560d) | 29,103 | 3,450.7 | +390.3 / +994.9 | +85.3 / +37.9 | 0, 0 | pass (35 min beside `.ci/run`, 9.9 GB) |
| `lnt_ifft_sdf_even` (stage 6 of `lnt_ifft`, port budget, RTL of commit fef560d) | 6,157 | 734.2 | +852.0 / +986.2 | +100.1 / +46.0 | 0, 0 | pass (19 min beside `.ci/run`, 4.7 GB) |
| `lnt_det_scan` (block of `lnt_det`, port budget, RTL of commit fef560d) | 46,541 | 6,414.6 | +300.7 / +495.5 | +54.9 / +22.8 | 0, 0 | pass (61 min beside `make detection`, 15.1 GB in detailed routing). Its worst path, `kill_i` to `done_o`, is an input-to-output path of its port budget |
| `lnt_det_rscan` (block of `lnt_det`, port budget, RTL of commit fef560d) | 51,932 | 7,124.4 | +185.0 / +486.5 | +54.0 / +21.7 | 0, 0 | pass (61 min after synthesis beside `.ci/run`, 17.4 GB in detailed routing) |

`lnt_pwr` was laid out in an earlier run, and its RTL has not changed since.
The rows of `lnt_white_lane`, `lnt_occ_buf` and `lnt_chol` are runs on the
RTL of commit 73296dc, and a row that names a commit is a run on the RTL of
that commit. The other rows are runs on earlier RTL of the same units.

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
| `shift_plan_items` | Plan item protocol of `lnt_shift_plan`: tag and order of the items, no gap from the last root plan to the PLAN_END, stalled item held, flush clears, first item no earlier than the fifth cycle | abc bmc3 | bounded, depth 27 |
| `plan_chan_drain` | Through `lnt_det_plan` with 2 job slots, every item of an aborted occasion is dropped in each cycle after the abort without a flush, and the planner leaves it within 20 cycles | abc bmc3 | bounded, depth 17 |
| `plan_chan_owner` | Through `lnt_det_plan`, every item taken belongs to the occasion of the accumulating job and that occasion is not aborted | abc bmc3 | bounded, depth 17 |
| `plan_chan_drop` | Through `lnt_det_plan`, only items of aborted occasions are dropped, also when a later occasion reuses an aborted tag | abc bmc3 | bounded, depth 17 |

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

## Restricted Sets Against Frequency Offset

`make doppler` studies the restricted sets in the float model, which plans
the shifts from the standard's case tables independently of the bit-accurate
model and agrees with it for every shift distance and every NCS from 15 to
839. Each occasion holds one Rayleigh user with 8 paths at LRA 839 and
1.25 kHz, with a Doppler spread of 0.05 spacing across symbols, at
-15 - 5 log10(streams x symbols) dB per subcarrier and stream, NCS 46, WINDOW
2 and LOAD 64. "Main" is the model's switch for the unrestricted zone rule on
the restricted shifts (no combining, one term, no ghost windows), which exists
in the model only. The THRESHOLD of every set and shape was first chosen for a
false-alarm rate of 1e-3 per zone on 1,500 noise-only occasions (at least
63,146 zones per entry), as given in the following table in unsigned Q8.8
with its ratio in parentheses.

| Set | 16 streams, 1 symbol | 16 streams, 2 symbols | 4 streams, 1 symbol | 4 streams, 2 symbols | 4 streams, 4 symbols |
|---|---|---|---|---|---|
| Unrestricted | 614 (2.40) | 489 (1.91) | 1191 (4.65) | 823 (3.21) | 618 (2.41) |
| Type A, main window | 605 (2.36) | 488 (1.91) | 1166 (4.55) | 816 (3.19) | 612 (2.39) |
| Type B, main window | 602 (2.35) | 491 (1.92) | 1144 (4.47) | 813 (3.18) | 615 (2.40) |
| Type A, combined | 436 (1.70) | 379 (1.48) | 689 (2.69) | 539 (2.11) | 442 (1.73) |
| Type B, combined | 392 (1.53) | 349 (1.36) | 564 (2.20) | 460 (1.80) | 395 (1.54) |

At 5 kHz (`--spacing 5k`, NCS 38 and 36) every entry lies within 4% of these.
A host sets THRESHOLD from this table for its set, stream count and symbol
count. The detection and false-alarm rates in percent at that THRESHOLD,
without interferer and over 300 occasions per cell, are given in the following
table against the uplink frequency offset in subcarrier spacings. The
false-alarm rate is per zone. From half a spacing on, the false alarms of the
unrestricted set rise to 3% to 9% while those of the restricted sets without
combining stay near zero, because the restricted shifts keep the positions a
user moves to clear of the other zones of its root.

| Streams x symbols | Set | 0 | 0.5 | 1 | 1.5 | 2 | 2.5 |
|---|---|---|---|---|---|---|---|
| 16 x 1 | Unrestricted | 99.7 / 0.08 | 79.0 / 4.59 | 4.3 / 5.69 | 5.0 / 8.96 | 4.7 / 5.61 | 6.0 / 8.69 |
| 16 x 1 | Type A, main window | 100.0 / 0.00 | 76.7 / 0.11 | 0.3 / 0.00 | 0.0 / 0.00 | 0.0 / 0.00 | 3.7 / 9.45 |
| 16 x 1 | Type B, main window | 100.0 / 0.00 | 80.0 / 0.00 | 0.0 / 0.00 | 0.3 / 0.00 | 0.0 / 0.00 | 0.0 / 0.26 |
| 16 x 1 | Type A, combined | 99.3 / 0.00 | 95.7 / 0.00 | 98.7 / 0.00 | 55.3 / 5.58 | 5.3 / 10.29 | 6.3 / 13.45 |
| 16 x 1 | Type B, combined | 94.0 / 0.00 | 91.0 / 0.25 | 93.0 / 0.25 | 86.3 / 0.25 | 94.3 / 0.00 | 31.7 / 4.35 |
| 16 x 2 | Type A, combined | 99.7 / 0.11 | 95.3 / 0.00 | 99.0 / 0.10 | 62.3 / 6.89 | 4.0 / 10.86 | 8.3 / 14.59 |
| 16 x 2 | Type B, combined | 96.3 / 0.26 | 92.0 / 0.24 | 96.0 / 0.00 | 89.3 / 0.00 | 96.7 / 0.00 | 41.7 / 5.28 |
| 4 x 1 | Unrestricted | 91.3 / 0.08 | 61.7 / 3.22 | 4.3 / 5.27 | 3.3 / 6.31 | 7.3 / 5.16 | 5.3 / 5.78 |
| 4 x 1 | Type A, combined | 85.3 / 0.00 | 80.3 / 0.21 | 83.3 / 0.00 | 38.0 / 4.33 | 6.3 / 8.62 | 4.0 / 10.71 |
| 4 x 1 | Type B, combined | 74.0 / 0.00 | 71.3 / 0.00 | 79.7 / 0.00 | 68.7 / 0.26 | 75.0 / 0.25 | 27.7 / 3.72 |

Type A with combining keeps the user up to 1.25 spacings and type B up to 2.25,
with no timing error above one sample inside those ranges. Without combining
the restricted sets lose the user from 0.75 spacing on, like the unrestricted
set. The price is the one of section 10 of `doc/interface.rst`: summing 3 or 5
bins admits their noise, so at zero offset a user at 4 streams and one symbol
is found in 85% (type A) and 74% (type B) of occasions against 91% with the
unrestricted set. `make doppler` prints the full tables, also for 4 streams at
2 and 4 symbols and with a rank-one interferer 20 dB above the noise. The run
took 759 s on 3 jobs, and 554 s for 5 kHz.

The occasions with the interferer take their LOAD per stream and symbol count
by the following rule. Of the list 64, 16 and 4, the heaviest LOAD is taken
whose false-alarm rate per zone on 200 interferer-only occasions, at the
THRESHOLD of the table above, is at most 0.1% in every set, the rate for which
the table was set. Where no LOAD of the list meets it, the lightest is taken.
Heavier loading follows the estimated covariance less, so it is preferred
whenever it suffices. The rates in percent per zone, lowest to highest over
the five rows of the THRESHOLD table, are given in the following table.

| LOAD | 16 x 1 | 16 x 2 | 4 x 1 | 4 x 2 | 4 x 4 |
|---|---|---|---|---|---|
| 64 | 1.17 to 2.25 | 1.09 to 1.69 | 0.95 to 1.19 | 0.65 to 1.22 | 0.60 to 1.00 |
| 16 | 0.10 to 0.18 | 0.10 to 0.20 | 0.09 to 0.21 | 0.07 to 0.19 | 0.07 to 0.17 |
| 4 | 0.07 to 0.13 | 0.08 to 0.15 | 0.05 to 0.15 | 0.07 to 0.12 | 0.05 to 0.11 |

No LOAD of the list keeps every set at or below 0.1%, so the rule takes LOAD 4
for every shape. It keeps every set at or below 0.15%, against 0.60% to 2.25%
at LOAD 64. The detection and false-alarm rates in percent with the interferer at
LOAD 4 are given in the following table.

| Streams x symbols | Set | 0 | 0.5 | 1 | 1.5 | 2 | 2.5 |
|---|---|---|---|---|---|---|---|
| 16 x 1 | Unrestricted | 100.0 / 0.12 | 73.0 / 4.29 | 7.0 / 5.35 | 6.0 / 8.47 | 2.0 / 5.65 | 7.0 / 8.29 |
| 16 x 1 | Type A, combined | 96.0 / 0.00 | 98.0 / 0.00 | 96.0 / 0.64 | 54.0 / 4.02 | 6.0 / 10.70 | 7.0 / 11.50 |
| 16 x 1 | Type B, combined | 95.0 / 0.00 | 81.0 / 0.00 | 92.0 / 0.00 | 82.0 / 0.00 | 94.0 / 0.00 | 20.0 / 1.39 |
| 16 x 2 | Type A, combined | 98.0 / 0.00 | 96.0 / 0.31 | 98.0 / 0.31 | 50.0 / 5.25 | 4.0 / 9.23 | 4.0 / 14.70 |
| 16 x 2 | Type B, combined | 94.0 / 0.00 | 90.0 / 0.00 | 91.0 / 0.00 | 79.0 / 0.00 | 92.0 / 0.00 | 35.0 / 7.35 |
| 4 x 1 | Unrestricted | 86.0 / 0.00 | 42.0 / 2.71 | 2.0 / 4.88 | 5.0 / 3.12 | 4.0 / 4.53 | 1.0 / 4.35 |
| 4 x 1 | Type A, combined | 66.0 / 0.31 | 61.0 / 0.31 | 68.0 / 0.00 | 26.0 / 1.61 | 5.0 / 7.67 | 3.0 / 7.69 |
| 4 x 1 | Type B, combined | 50.0 / 0.00 | 62.0 / 0.00 | 49.0 / 0.00 | 49.0 / 0.00 | 53.0 / 0.00 | 18.0 / 2.24 |

Each set keeps the user up to the same offsets as without interferer. At 4
streams, one symbol and zero offset the user is found in 66% (type A), 50%
(type B) and 86% (unrestricted) of occasions, against 85%, 74% and 91%
without interferer. The interferer part was run
alone with 100 occasions per cell instead of 300, as
`python3 -m dv.stim.doppler_study --interferer-only --table-from-case
--trials 100 --skip-plan-check`, which takes the THRESHOLD table above from the
case file. It took 1,002 s on 3 jobs on a machine shared with other work. The
whole `make doppler`, which also runs the LOAD rule, was not run again.

## Beam Domain Against Interference

`make beam` (`dv/stim/beam_study.py`, parameters in
`dv/tests/cases/beam_study.json`) studies the beam-domain front end in the
float model, outside CI. An 8 x 8 array of 64 ports at half-wavelength
spacing is reduced to a grid of 4 x 4 orthogonal DFT beams around broadside,
of unit norm per beam in Q1.15, as the host would write them. Three receivers
are compared on the same port samples: the 16 beams with IRC, as the block
forms them, the 16 ports of a 4 x 4 corner sub-array as direct streams with
IRC, and IRC over all 64 ports, which the block does not offer and which serves
as the bound. The 16 beams with the IRC bypass are shown beside them. Every
occasion is LRA 139 with 4 symbols, NCOH 1 and one root of 8 shifts at NCS 13,
quantized to 16-bit block floating point, with one user without fading at
-22 dB per subcarrier and port and at most one Gaussian interferer. The user
lies anywhere inside the box of the beam grid, or one to two beam spacings
beyond the outermost beam. The interferer lies at a beam direction, midway
between two neighbouring beams, or outside every beam, at its level above the
user per port, and it is rank one unless an angular spread over 8 rays is
given. A user counts as detected only within two samples of its delay, and
the false-alarm rate is per zone over the other seven zones of the root.

THRESHOLD was chosen per receiver and LOAD as the smallest Q8.8 value with at
most 0.1% of the zones of 1,500 interferer-free occasions (12,000 zones)
above it. LOAD was chosen per receiver from 16, 64, 256 and 1,024 as the value
with the highest detection averaged over the cells with the user inside the
grid, each at its own THRESHOLD. The values are given in the following table
with that average.

| Receiver | LOAD 16 | LOAD 64 | LOAD 256 | LOAD 1024 |
|---|---|---|---|---|
| 16 beams of 64 ports, IRC | 406 (1.59), 99.0, chosen | 406 (1.59), 98.5 | 406 (1.59), 97.7 | 406 (1.59), 96.9 |
| 16 ports (4 x 4 sub-array), IRC | 408 (1.59), 70.9, chosen | 408 (1.59), 69.4 | 408 (1.59), 66.9 | 407 (1.59), 65.3 |
| 64 ports, IRC (bound) | 322 (1.26), 98.8 | 322 (1.26), 98.9, chosen | 322 (1.26), 98.5 | 321 (1.25), 94.2 |

The beams with the IRC bypass take THRESHOLD 414 (1.62). The detection and
false-alarm rates in percent, over 400 occasions per row, are given in the
following table with the level of the interferer in dB above the user.

| User | Interferer | Level | 16 beams, IRC (LOAD 16) | 4 x 4 sub-array, IRC (LOAD 16) | 64 ports, IRC, bound (LOAD 64) | 16 beams, IRC bypass |
|---|---|---|---|---|---|---|
| inside the grid | none | | 100.0 / 0.50 | 77.5 / 0.29 | 100.0 / 0.39 | 100.0 / 0.57 |
| inside the grid | at a beam | 0 | 100.0 / 0.50 | 79.2 / 0.14 | 99.8 / 0.36 | 100.0 / 0.43 |
| inside the grid | at a beam | 10 | 99.0 / 0.39 | 68.2 / 0.07 | 98.2 / 0.25 | 99.8 / 4.14 |
| inside the grid | at a beam | 20 | 97.0 / 0.50 | 56.5 / 0.29 | 95.8 / 0.39 | 59.5 / 81.18 |
| inside the grid | at a beam | 30 | 96.5 / 0.82 | 62.5 / 0.43 | 95.0 / 0.75 | 33.2 / 93.36 |
| inside the grid | between beams | 0 | 99.8 / 0.54 | 76.8 / 0.29 | 100.0 / 0.32 | 99.8 / 0.50 |
| inside the grid | between beams | 10 | 100.0 / 0.75 | 71.8 / 0.07 | 98.8 / 0.36 | 100.0 / 3.50 |
| inside the grid | between beams | 20 | 98.5 / 0.50 | 58.5 / 0.18 | 97.5 / 0.39 | 57.5 / 78.25 |
| inside the grid | between beams | 30 | 97.0 / 0.57 | 58.2 / 0.29 | 95.8 / 0.32 | 28.2 / 93.54 |
| inside the grid | outside every beam | 0 | 99.8 / 0.43 | 83.2 / 0.21 | 100.0 / 0.36 | 99.8 / 0.43 |
| inside the grid | outside every beam | 10 | 100.0 / 0.46 | 80.5 / 0.18 | 99.5 / 0.39 | 100.0 / 0.54 |
| inside the grid | outside every beam | 20 | 100.0 / 0.68 | 75.5 / 0.25 | 100.0 / 0.50 | 100.0 / 1.57 |
| inside the grid | outside every beam | 30 | 99.8 / 0.54 | 72.8 / 0.29 | 100.0 / 0.61 | 81.2 / 51.79 |
| inside the grid | outside every beam | 40 | 99.2 / 0.43 | 75.0 / 0.14 | 100.0 / 0.46 | 43.0 / 78.82 |
| inside the grid | outside every beam | 50 | 99.2 / 0.46 | 72.8 / 0.68 | 100.0 / 7.61 | 32.5 / 89.43 |
| inside the grid | outside every beam, 10 degree spread | 30 | 99.5 / 0.50 | 74.5 / 0.32 | 100.0 / 0.43 | 74.0 / 60.29 |
| inside the grid | outside every beam, 10 degree spread | 50 | 96.8 / 0.36 | 70.2 / 0.64 | 100.0 / 7.11 | 28.2 / 93.54 |
| inside the grid | at a beam, 10 degree spread | 30 | 99.5 / 0.29 | 62.8 / 0.11 | 99.2 / 0.18 | 30.2 / 92.43 |
| outside every beam | none | | 2.5 / 0.00 | 82.0 / 0.18 | 100.0 / 0.39 | 2.5 / 0.00 |
| outside every beam | at a beam | 20 | 1.5 / 0.11 | 77.8 / 0.21 | 100.0 / 0.54 | 25.2 / 81.68 |
| outside every beam | outside every beam | 20 | 1.0 / 0.11 | 67.8 / 0.18 | 97.5 / 0.36 | 1.0 / 1.36 |

The figures bear on the limits of section 11 of `doc/interface.rst` as
follows.

- A user outside every beam is lost: the beams find it in 1% to 2.5% of occasions, where the sub-array finds it in 68% to 82% and IRC over all ports in 97.5% to 100%.
- An interferer outside every beam is attenuated by the sidelobes, which alone (IRC bypass) keep the user up to 20 dB and lose it from 30 dB on. It is not left to the sidelobes, however. The whitening of the beams rejects it up to 50 dB, rank one or spread over 10 degrees, with 96.8% or more detection and below 0.7% false alarms, because its residue in the beams still spans few directions. Section 11 of the specification states this limit in that form: a rank-one interferer stays rank one in the beams, and only an interferer whose residue spans more directions than the beams can remove is left to the sidelobes.
- Inside the grid, at a beam or between beams, the beams with IRC match the bound within 1.5 points at every level, and lie slightly above it at 20 and 30 dB. The 16 DFT beams span the sector with the resolution of the whole aperture, and the bound estimates a 64 x 64 covariance from 556 vectors.
- The 4 x 4 sub-array has 6 dB less array gain, so it finds the user in 78% of occasions without interferer and in 56% to 63% under an interferer of 20 to 30 dB inside the grid.
- The false alarms of 0.1% to 0.8% per zone with a user present, against 0.1% on interferer-free noise, come from the user's correlation sidelobes in the other zones of its root. At 50 dB IRC over all ports at LOAD 64 reaches 7% of false alarms.

The run of 9,900 occasions took 333 s on 3 jobs on the shared machine.

The detection set (`make detection`) holds 400 beam-mode occasions of the
2,000: 200 of 64 ports into the 16 beams of the large build and 200 of 16 or 32
ports into the 4 beams of the small build, each with a weight set of its own
and random row orders, with up to two interferers 0 to 20 dB above the
strongest user inside and outside the chosen beams
(`dv/tests/cases/detection.json`). They are placed at random among the first 80
occasions of each shard, whose direct occasions of the mix fell from 80 to 60,
the first 60 of the earlier set. All 20 shards matched the bit-accurate model
word for word. The float model forms the beams in float64 and scales each beam
by the stream exponent rule of section 2.5 of `doc/interface.rst`, as it
scales direct streams by the rule of section 2.2, because the loading is added
after every stream is aligned to its own exponent. The agreement with the
float model per mode is given in the following table.

| Figure | Direct mode | Beam mode | 64 ports into 16 beams | 16 or 32 ports into 4 beams |
|---|---|---|---|---|
| Occasions | 1,600 | 400 | 200 | 200 |
| Decisions equal to the float model | 99.981% (15,434 of 15,437) | 99.826% (6,880 of 6,892) | 99.700% (3,656 of 3,667) | 99.969% (3,224 of 3,225) |
| Timing within one sample | 100% (2,529) | 99.869% (761 of 762) | 99.772% (438 of 439) | 100% (323) |
| Decisions equal to the float model with each beam at the smallest exponent that holds it (information) | | 98.984% | 98.173% | 99.907% |

Direct mode and the 16 and 32 port occasions meet the 99% target and the
timing rule. The 64-port occasions meet the 99% agreement but not the timing
rule: one of 439 detections that both models make (shard 16_03, occasion 73,
preamble 54) is placed at sample 612 by the block and at 1,168 by the float
model. Its two largest peaks lie within 0.12% of each other, and the rounding
of the accumulation decides between them. Rounding half up at every step,
as the first run of the set did on the RTL of commit 16d29e0, biased each beam
word by up to a quarter of its last place per port row whose exponent lies
below the word's, and left 3 of 744 detections out of timing and the 64-port
occasions at 98.9% agreement. The accumulation rounds half to even from
commit fef560d, and the set was run again on the RTL of commit f92df7c with
the restricted occasions at drawn positions of their shards. It was run again on
the RTL of commit fef560d, the final RTL, with the same figures, and that run
is the one in the table. With each beam at the smallest exponent that holds it, the
loading weighs the beams differently from the block and the agreement drops
to 99.0%, as the last row shows. The run on the final RTL took 739 s on 2 jobs
beside a layout.

## Known Issues

Each line is a check that is unmet or a limit of the release, with its
reason.

- The linked large build is timed before placement only. Its hold at BC is -2.0 ps on 288 macro data pins, left to the hold repair of the layout, and no netlist of the large build was simulated.
- In `make synth-large` of commits 73296dc and 006c55b the worst path of the whole large build was inside `lnt_white`, +41.0 ps at WC from the accumulator shift of `op_acc` to the accumulators of the 16 lanes. From commit 4f36141 the lane registers its accumulator controls at its ports (the shift two stages ahead, applied in the term stage), with no change of behaviour or cycle count. In `make synth-large` of commit fef560d `lnt_white` linked with its blocks has +568.6 ps at WC, and the worst path of the whole build is the APB read decode at +402.8 ps. The lane alone meets the flat budget with +546.3 ps at WC and +753.9 ps at BC after synthesis (`make pnr-synth-lnt_white_lane`), and it was not laid out again with the flat budget.
- The timing run of the linked large build needs 10.1 GB and its link 5.6 GB, so it is run where 11 GB are free.
- `make pnr` passes for 7 of the 10 units laid out whole (`lnt_pwr`, `lnt_regs`, `lnt_desc_q`, `lnt_ingress`, `lnt_rpt`, `lnt_cov`, and `lnt_seq` with its port budget) and for all 11 blocks (`lnt_det_acc`, `lnt_det_thresh`, `lnt_zc`, `lnt_beam_lane`, and with port budgets `lnt_white_lane`, `lnt_white_out`, `lnt_ifft_sdf`, `lnt_ifft_sdf_even`, `lnt_det_scan`, `lnt_det_rscan` and `lnt_beam_weights`). Three units are misses after two attempts or more, each with its best figure after global routing at WC: `lnt_comb` +14.8 ps of setup and +41.8 ps of hold (second detailed routing ended at 931 violations), `lnt_chol` +169.5 ps and +15.2 ps (third detailed routing stopped by the kernel at 10.5 GB, at 80% with 3,491 violations), and `lnt_occ_buf` with its port budget +313.7 ps and +45.5 ps with 32 maximum-slew violations (RTL of commit 73296dc, its detailed routing stopped by the kernel twice, at 11.4 GB and 14.9 GB, beside other jobs). `lnt_comb` and `lnt_chol` each need a layout slot of about 15 GB of their own. On the final RTL and its budget `lnt_occ_buf` did not reach routing in two more attempts: at 40% utilization the detailed placement in clock tree synthesis could not place 9 of the 1,663 hold buffers that the hold repair to 20 ps put on the write pins of its 16 macros, and at 30% the detailed placement after global placement could not place 27 of its wire buffers. The first layout of `lnt_occ_buf` with its port budget stopped in clock tree synthesis at its buffer limit with -350 ps of hold at the macro pins, because the budget's minimum delays leave out the clock tree of the launching flop, so the minimum delays of every budget now keep the flat 20% (`doc/design.rst` section 7.1).
- Under the flat budget of 40% of the period, `lnt_seq`, the output block of `lnt_white`, the stages of `lnt_ifft`, the scan of `lnt_det` and the weight memory block of `lnt_beam` cannot meet timing alone, because paths run straight from an input to an output or through long logic after an input. The worst at synthesis were `lnt_seq` -1,117.7 ps (`report_start_i` to `det_flush_tag_o`), `lnt_white_out` -764.1 ps (`streams_log2_i` to `rexp_wr_o`), `lnt_det_scan` -682.2 ps (`kill_i` to `done_o`) and `lnt_ifft_sdf` -227.1 ps (from `in_data_i`). These units take one budget per port from the full-design timing of `make synth-small`. With the budgets of commit 39c59de each met setup after synthesis alone, so no port had to be registered. `lnt_seq` was laid out with its budget and passes. `lnt_white_lane` had -797.7 ps from `acc_shift_i` under the flat budget and passed its layout with its budget on the RTL of commit 73296dc, and since commit 4f36141 it meets the flat budget alone. On the RTL of commit fef560d and its budgets `lnt_white_out`, `lnt_ifft_sdf`, `lnt_ifft_sdf_even`, `lnt_det_scan` and `lnt_det_rscan` pass their layouts. A port budget gives each side of a boundary the whole slack of the path, so two neighbours laid out alone are not checked against each other, and the budgets must be generated again after an RTL change (`doc/design.rst` section 7.1). The budgets in `syn/budget/` come from `make synth-small` of commit fef560d, the final RTL. The logic of `lnt_corr` around `lnt_zc` has no smaller legal size and was not laid out.
- The report writer proofs from reset (`rpt_ring`, `rpt_commit`, `rpt_order`) are bounded at depth 16, where a ring does not wrap. The `_wrap` proofs start idle near the end of a 66-record ring and reach a wrap within 20 cycles, at that ring size and base and with reports of up to 4 records. Unbounded runs (abc pdr, k-induction over the harness invariants) did not finish in five minutes.
- Report order and the abort outcome through `lnt_seq` and `lnt_rpt` are bounded at depth 29 and 24, with the other units as free environments. The order proof reaches the header of the second report but not its commit, ring-full stalls are not in it, and abc pdr did not finish in five minutes. The plan items from the correlator to the detector are proved in two parts. `shift_plan_items` proves the item protocol of `lnt_shift_plan` to depth 27 (one occasion at a time, its tag, the order of the items, no gap from the hand-over of the last root plan to the PLAN_END, a stalled item held, a flush clearing the items, no item before the fifth cycle after a start). Depth 27 only reaches the first PLAN_ROOT of a root with zones, so the PLAN_ZONE items of a full plan are checked in simulation only. `plan_chan_drain`, `plan_chan_owner` and `plan_chan_drop` prove `lnt_det_plan` against a planner that keeps that protocol, with 2 job slots, 2 tag bits and the correlator, sequencer and detector jobs as free environments under the assumptions written out in `dv/formal/fv_lnt_plan_chan.sv`, to depth 17, and all three pass. Every item of an aborted occasion is dropped in each cycle after the abort that has no flush, so the planner leaves the rest of an aborted plan (at most 20 items) within 20 cycles plus one per later flush, no item is taken by a job other than that of its own occasion, and only items of aborted occasions are dropped. The 20-cycle counter itself is only reached in simulation, because depth 17 is shorter than the bound. `plan_chan_drop` found a defect at step 12, which is fixed. The plan store kept the last aborted tag until it took an item and dropped every item of that tag while no job accumulated, so with the detector queue full of jobs past accumulation (a full report ring, for instance) the plan of a restricted occasion that reused the tag was dropped before its job entered, and the job then waited for a PLAN_END that never came. The detector dropped transforms by the same rule. The plan store now forgets the tag once a later job enters the slot of the aborted job. `det_rs_flush_reuse` (plan items) and `det_flush_reuse` (transforms) reproduce the two cases in the detector unit test, with the expected reports from the model, and hang on the RTL before the fix. The detector later held the transforms of that tag while a job waited at its input, and so an occasion that reused the tag behind four occasions without transforms and a full ring took the leftovers of the aborted occasion into its profile. Transforms now carry the sequence number of their occasion, and while no job accumulates the detector drops every beat of a job that has already entered (`doc/design.rst` section 3.4). `det_flush_held` builds that case, and `det_flush_enter` the case in which the leftovers come out after the later occasion has entered. Both failed on the RTL before this change, the first with a wrong report and the second on the exponent assertion of the accumulator input, and both now also check that no leftover waits at the detector input. The transform rule of `lnt_det` is checked by these tests and its assertions only and is in no proof.
- `make detection` misses its timing rule in beam mode after two attempts. On the RTL of commits f92df7c and fef560d one of 439 detections of the 64-port occasions (shard 16_03, occasion 73, preamble 54) is placed at sample 612 by the block and at 1,168 by the float model, because its two largest peaks lie within 0.12% of each other and the rounding of the beam accumulation decides between them. Beam mode agrees on 99.826% of decisions and times 761 of 762 detections within one sample, and the block equals the bit-accurate model word for word (section Beam Domain Against Interference). The first attempt, with half-up rounding in `doc/interface.rst` section 2.5, missed 3 of 744. Rounding to odd was tried in the model alone and made the agreement worse on further seeds, so it was not taken.
- Up to commit 729b057 `lnt_beam_lane` missed the flat port budget alone (-474.9 ps at WC from `sample_re_i`), because the sample operands reached the multipliers from a register in `lnt_beam`. From commit 2dabdc9 every lane registers its own sample operands, and the first flag and exponent of the beat for its align stage, with no change of behaviour or cycle count. The sample registers add 1,400 flip-flops to the large build and 200 to the small build (200 in each lane, less the 200 of the former shared register). On the RTL of commit fef560d `make synth-unit-small-lnt_beam` passes with +719.3 ps of setup at WC and +1,573.3 ps at BC and +59.6 / +3.0 ps of hold, 68,306 cells (inside the unit, register to register).
- `lnt_beam` is laid out as its two blocks, one MAC lane (`lnt_beam_lane`, the lane count of the small build is 2) and the weight memory block (`lnt_beam_weights`), not whole, and its control and read-modify-write pipeline outside the blocks is only synthesized. The first layout of `lnt_beam_weights` under the flat budget missed setup by -554.3 ps at WC on one path from `req_i` to `load_grant_o`, an input-to-output path of one gate that the flat budget leaves 20% of the period for. It takes a port budget from `make budget` since, and passes with it.
- The port budgets of `syn/budget/` were generated again by `make budget` from `make synth-small` of commit fef560d, the final RTL (156 s, 4.3 GB), for eight blocks with `lnt_det_rscan` and `lnt_beam_weights`. Each block whose budget changed was synthesized alone with it (`make pnr-synth-<unit>`) and meets setup and hold at both corners, at WC `lnt_occ_buf` +1,289.8 ps, `lnt_seq` +598.2 ps, `lnt_white_out` +1,161.6 ps and `lnt_det_rscan` +427.2 ps of setup. Every block with a budget except `lnt_occ_buf` was laid out with it on that RTL and passes. `lnt_beam_lane` meets the flat budget and needs none.
- The report header has one free bit, which holds the weight set of a beam-mode occasion, so the port count is not repeated in the report (`doc/interface.rst` section 6). Software takes it from its own descriptor through the sequence number.
- With IRC bypass or in fallback, the whitened word exponent of a beam whose stream exponent is 24 wraps modulo 32 (`doc/interface.rst` section 2.5), and such a beam loses the words that wrap. Only 64 ports at TUSER exponent 15, at full scale and in phase under full-scale weights reach 24. `top_beam_exp_wrap_*` sends such occasions with the bypass, in fallback (equal beams, LOAD and RETRY_LOAD of zero) and with IRC on, and every report equals the bit-accurate model. The test found that the model wrapped only the exponent field of the report header and not the word exponents, so the correlator input differed from the RTL, and the model was corrected to the specification.
- The weight lock, the refusal of a write to a locked set and a weight write straight after a push are checked at the top level (`top_beam_rewrite_*`, `top_beam_lock_release_*`) and in the unit test of the register file (`regs_lock_large`, `regs_lock_small`), which connects `lnt_regs` and `lnt_desc_q` to `lnt_beam_weights` with its row load port idle. The unit test drives the commit, drop and abort inputs of `lnt_desc_q` directly, so it checks the release cycle at those inputs but not the delay from the last write response, an APB abort or a TLAST beat to them, which only the top-level sweep covers. It gives an abort of a waiting occasion as an ingress result with status ABORTED and raises `aborted_i` only for occasions in processing, so the abort flag on a waiting occasion, which the top level drives from `lnt_seq`, is exercised at the top level only. The unit test of `lnt_beam` does not check the lock.
- Item 15 of `doc/design_review.rst` (a second occasion's start overwriting the retry loading that the first still needs) is exercised by `top_corner_*` only in passing. Its retry and fallback occasions are pushed back to back with different RETRY_LOAD values and their reports must equal the model's, but nothing forces the second push to land while the first occasion is in its retry.
- `beam_step` drives the accumulate step at exponent differences from -15 to +23 and reaches a word exponent of 24, not -24 to +24, because a TUSER exponent is at most 15 and a word exponent at least 0, so no legal traffic gives a difference below -15.
- The TIMEOUT rule of beam mode counts the cycles with TREADY high and TVALID low, and the specification does not fix the TREADY pattern of beam mode cycle by cycle. The bit-accurate model bounds the gap that never times out and the gap that always does (`beam_gap_bounds`), and `top_beam_timeout_*` uses gaps outside the band between them.
- After a beam-mode occasion is dropped, the rest of its packet is discarded at the beam-mode rate of one beat per two cycles, not at one beat per cycle.
- `doc/interface.rst` fixes the cycle of a lock release only for a refused push (the write set up two cycles after the push is refused, the next one is accepted) and, through section 5.6, says that a write decoded in the release cycle is refused. It does not say in which cycle after the last write response a report is committed, nor how many cycles after an abort or after the beat that drops an occasion the lock is released. `top_beam_lock_release_*` sweeps a write to the locked set over every cycle around each release and judges it against the release cycle taken from the ports: the last cycle in which RING_PROD still reads the old index for a commit, PUSH_RESULT for a refused push, and WSTATUS.LOCK, which must agree with both, for an abort or a drop. Both builds release the lock at a commit in the second cycle after the report's last write response, in the third cycle after the setup phase of an abort of a waiting occasion, and in the thirteenth cycle after the TLAST beat of a beam packet dropped with ROWS_MISSING, and every write up to those cycles gets PSLVERR. No write can be decoded before the release of a refused push, because the only locked cycle before it is the push's own access phase. The same test sweeps an abort of an occasion in processing, issued 100 to 1,000 cycles after its last beat, an abort of an open packet with the source held inside a row, and every other drop status that a beam-mode occasion can get: MISSING_DATA, ROW_RANGE, ROW_LENGTH (a row change inside a row and TLAST inside a row), ROW_DUP, OVERRUN, TRUNCATED and TIMEOUT. A drop is timed from the accepted beat that decides it, which is the first beat of the next packet for MISSING_DATA and TRUNCATED, and a timeout from the cycle in which the count of cycles with TREADY high and TVALID low reaches TIMEOUT at the ports. Both builds release the lock in the third cycle after the setup phase of either abort, in the second cycle after the deciding beat for MISSING_DATA, in the thirteenth cycle after it for the malformed-stream statuses and TRUNCATED, and in the sixth cycle after the expiry for TIMEOUT (the fifteenth after the last beat at a TIMEOUT of 8), and every write up to those cycles gets PSLVERR. These release cycles are measured at the ports and judged for consistency, because the specification does not fix them. ROW_RANGE is swept by port index only and TIMEOUT at a value of 8 only.
- `make gls-smoke` uses the project's nonblocking models of the two flip-flop cells of the netlist (`DFFHQx4_ASAP7_75t_R`, `DFFASRHQNx1_ASAP7_75t_R`, in `dv/gls/`) and the platform models of every other cell. Verilator builds the platform's sequential primitive as a blocking assignment, which races between a flop on `clk_i` and a flop behind a clock gate. `make gls-reset` uses the platform models throughout.
- `make gls-reset` needs about 8.7 GB, all in the Icarus elaboration of the netlist, so it is run alone or where 9 GB are free.
- `lnt_seq` keeps combinational paths from its inputs to `det_flush_o` and `det_flush_tag_o`, because the collision rule for an abort racing a report start is decided in the same cycle, and to the unit starts and the transform handshake. In `make synth-small` these paths have more than half a period of slack, and the paths between units with less are listed in `doc/design.rst`.
- The `lnt_ifft` delay lines hold 1,788 words per lane (1,020 in the feedback lines and 768 in the output reorder lines), not the 1,024 planned, because each output beat carries four adjacent bins.
- The correlation of the budget case takes 24,602 cycles against the 24,600 planned for that phase (`corr_large`). The occasion latency targets, which include it, are met with a wide margin.
- With fewer streams than the build, the covariance accumulator uses half of its lanes per vector pair, so its time scales with the stream count rather than staying fixed.
- `top_power_*` looks inside the design for the domain enables, since the enables are not visible at the ports.
- The preamble-free covariance source has the limits stated in section 9 of the interface specification, and `make gain` shows their size. It is blind to a neighbour-cell preamble of another root and to interference on interior resource blocks only (cases c and d, where its false alarm of 55 to 92% is close to the IRC bypass), and with a strong user 20 to 30 dB above a weak one it finds the weak user far more often than the sequence source but has no LOAD with at most 10% false alarm, because the strong user's correlation sidelobes and its frequency-error ghosts pass the whitening. The study covers 16 streams only.
- The restricted sets have the limits stated in section 10 of the interface specification, and `make doppler` shows their size: summing 3 or 5 bins costs detection at small offsets with few streams and symbols (85% and 74% at 4 streams and one symbol against 91% for the unrestricted set), detection drops beyond about 1.25 spacings for type A and 2.25 for type B, and a THRESHOLD must be chosen per set, stream count and symbol count from the table of the README. With a rank-one interferer 20 dB above the noise, LOAD 64 gives 0.60% to 2.25% of false alarms per zone on interferer-only occasions. The study now takes its LOAD by the rule of the README, which gives LOAD 4 for every shape with 0.05% to 0.15% (`make doppler`, interferer part run alone with 100 occasions per cell), so even the lightest LOAD of the list leaves some sets up to 0.15% against the 0.1% of the THRESHOLD table. 16 streams with 4 symbols is not in the study, because the FIT rule refuses it.
- A restricted-set occasion releases its buffer half only when its walk has ended, so skipped roots at the end of the list delay the release by their preparation, up to 274 cycles each (`doc/interface.rst` sections 7.11.4 and 8), and the correlator starts the next occasion only once the detector has taken every plan item of the current one.
- Exact ties of the restricted scan are stimulated at a detected peak, with the bit-accurate model reporting each tie (`Tie` records of `detect_root_restricted`) and the stimulus refused unless every planned kind was met. `det_rs_tie` and `det_small_rs_tie` feed crafted profiles: combined-metric ties at distances 1, 2 and 3 inside one group of four zone bins, counted from the zone start and by transform word, and across groups, in both sets, and ghost-term ties of every pair of 0, -1, +1, -2 and +2, two triples, one set of four and all five. `top_rs_tie_large` and `top_rs_tie_small` send ten one-stream occasions whose only samples, of a few units, sit at sequence subcarriers 0, 256, 512 and 768, so the profile has period 4 and few values. They meet 25 kinds of tie, every metric tie inside a group of four and every pair of ghost terms of both sets, and print each tie. Row m071 of the mutant table turns the within-group comparison of `lnt_det_metric` from `>` into `>=`, and `det_rs_tie` kills it. Rows m090 and m091, placed by hand on the ghost-term comparison of `lnt_det_rscan` as m071 was, change the ghost-term order. Row m090 turns the comparison from `>` into `>=`, so the last of equal terms wins, and row m091 keeps term 0 first but lets the later of two equal side terms win (order 0, +2, -2, +1, -1). `det_rs_tie` kills m090 and `det_small_rs_tie` kills m091, and in a run outside the table each of `det_rs_tie`, `det_small_rs_tie` and `top_rs_tie_small` killed both.
- The restricted occasions of the detection set stand at positions of their shard drawn by a generator of their own, so unrestricted occasions also follow restricted ones. The occasions themselves and the mix are unchanged. After this change shard 0 of each build was run by `python3 -m dv.stim.detection_run --shards 1` (200 occasions, 40 of them restricted at drawn positions, 808 s on 2 jobs beside other work): every report matched the bit-accurate model and all 1,994 decisions agreed with the float model. `top_detection_*` (12 occasions of shard 0, 2 restricted) passes too. The full set of `make detection` was run with the drawn positions on the RTL of commits f92df7c and fef560d, and its figures in Measured Results come from those runs.
- The mutant rows for the preamble-free source (m038 to m046, m051 to m056) were placed on the new lines with the fault that `dv/mutants/draw.py` lists for each line, not drawn by `shuf`, because the script could not then restrict a draw to given lines. It can now (`--changed REV`), and the rows of the restricted sets (m057 to m070) were drawn with it by `shuf` over the lines changed since commit 73296dc. Row m062 survived the test recorded by the draw, `det_rs_type_a`, which aborts no occasion, and is caught by `det_rs_flush_late`, which the table now names. Row m046 survives and is waived as equivalent with its reason in the table, the second and last waiver the table allows. Rows m033, m035 and m013 left the table because their lines were removed or rewritten.
- The expected values of the ingress unit test (`ingress_*`) come from the testbench's own model, and those of the push-check sweep in `regs_*` from the rule of the specification coded in the testbench, both written and extended for the preamble-free source together with the RTL, so they are not independent of it. The same storage and push rules are checked against the bit-accurate model, written apart from the RTL, in `top_free_guard_*`, `top_sweep_free_*` and `top_errors_*`, and the push checks of the restricted sets in `regs_cs_set_*` take their expected reasons from the bit-accurate model.
- `lnt_prach_top` has about 850 lines (mostly unit instances), past the 600 at which a module is split. `lnt_det`, `lnt_corr`, `lnt_cov`, `lnt_ingress`, `lnt_regs`, `lnt_seq` and `lnt_chol` were split into blocks (`lnt_det_noise`, `lnt_det_report`, `lnt_det_zone`, `lnt_det_metric`, `lnt_corr_walk`, `lnt_cov_read`, `lnt_ingress_slice`, `lnt_ingress_queue`, `lnt_ingress_store`, `lnt_ingress_row`, `lnt_ingress_beam`, `lnt_regs_cmd`, `lnt_regs_irq`, `lnt_regs_weight`, `lnt_seq_pair`, `lnt_seq_job`, `lnt_chol_column`, `lnt_chol_stream`), and the zone table and threshold pass of both detector scans are one block, `lnt_det_zone`. After the split `lnt_regs` has about 525 lines of logic, `lnt_seq` about 530 and `lnt_chol` about 400. The splits of `lnt_ingress`, `lnt_regs`, `lnt_seq` and `lnt_chol` were compared with the unsplit modules by Yosys (`equiv_simple` and `equiv_induct` after flattening, at 4 and 16 streams) outside the project's targets, and no script or log of that check is kept in the repository.

## Not Run

The following checks were not run on the final RTL, or not run at all.

- No netlist of the large build was simulated.
- `make pnr` was not run whole. On the final RTL the blocks `lnt_beam_lane`, `lnt_beam_weights`, `lnt_ifft_sdf`, `lnt_ifft_sdf_even`, `lnt_white_out`, `lnt_det_scan` and `lnt_det_rscan` and the unit `lnt_seq` were laid out, and `lnt_occ_buf` was attempted twice without reaching routing. The other rows of the layout table are runs on earlier RTL, and of their units `lnt_regs`, `lnt_desc_q`, `lnt_ingress`, `lnt_cov`, `lnt_chol`, `lnt_det_thresh`, `lnt_zc` and `lnt_white_lane` have changed since commit 73296dc and were not laid out again. No unit was laid out at the size of the large build.
- `make gain`, `make doppler` and `make beam` use the float model only and were not run again on the final RTL. `make doppler` was run again for its interferer part only, with 100 occasions per cell.
