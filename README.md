# Lunette-PRACH

Lunette-PRACH is a 5G NR PRACH receiver subsystem with interference rejection
combining, written in SystemVerilog. It takes the frequency-domain samples of
one occasion on AXI4-Stream, estimates the spatial disturbance covariance,
factors it by Cholesky, whitens every subcarrier vector by forward
substitution, correlates the result against host-programmed Zadoff-Chu roots
through a 256- or 1024-point inverse FFT, detects preambles per cyclic-shift
zone and writes one report per occasion into a ring in system memory over
AXI4. The host queues descriptors and reads status over APB4. Between
occasions the processing units have their clocks gated.

```
 AXI4-Stream ─► ingress ─► occasion buffer (2 halves) ◄─ sequencer ◄─ registers, descriptor queue ◄─ APB4
                               │        │        │
                          covariance  combiner  correlator ◄─ Zadoff-Chu generator
                               │      whitener      │
                           Cholesky ──► factor    inverse FFT ─► detector ─► report writer ─► AXI4
```

## Features

- One RTL, two builds: 16 receive streams (`NUM_STREAMS=16`) or 4 (`NUM_STREAMS=4`).
- LRA 139 and LRA 839 preambles, up to 12 symbols, coherent combining of `NCOH` symbols per group.
- 16-bit IQ input with a 4-bit block exponent per resource block, rows aligned to resource blocks.
- Covariance over every sequence subcarrier, Cholesky factor with a reciprocal square root per pivot, one retry with heavier loading and a fallback to unwhitened combining.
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

Targets outside CI are `make detection` (the full detection set),
`make synth` (`synth-large` and `synth-small`), `make pnr` (unit by unit on the
small build), `make gls` (`gls-smoke` and `gls-reset` on the netlist of
`make synth-small`) and `make power-ffs`.

Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys with
Yices, Python 3.11 with NumPy and SciPy, and for the release targets Icarus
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
| Whitened output EVM against SciPy float64, loaded condition number up to 10^4, RTL | below -45 dB | -54.8 dB worst (one direction, 9.75e3) | `make test` (`white_accuracy`) |
| Whitened output EVM of the bit-accurate model over its sweep (up to a condition number of 1.1e5) | below -45 dB | -47.3 dB worst, -52.1 dB up to 10^4 | `make test` (`model_accuracy`) |
| Factor L handed to the whitener, EVM | below -45 dB | -75.0 dB worst | `make test` (`model_accuracy`) |
| Detection decisions equal to the floating-point model, 2,000 occasions (20,138 decisions) | 99% | 99.945% (11 differ), no timing off by more than one sample | `make detection` (211 s on 3 jobs) |
| Flip-flops behind a disabled clock enable while idle, small / large build | 95% | 96.7% / 99.1% | `make test` (`top_power_*`) with `make power-ffs` |
| Covariance, 12 symbols, LRA 139, 16 streams | 14,400 cycles | 14,351 | `make test` (`cov_large`) |
| Cholesky attempt, 16 streams | 1,500 cycles | 1,110 | `make test` (`chol_large`) |
| Combining and whitening, 12 groups, LRA 139, 16 streams | 16,200 cycles | 15,541 | `make test` (`white_large`) |
| Correlation, 4 roots x 16 streams x 12 groups | 24,600 cycles | 24,602 | `make test` (`corr_large`) |
| Inverse FFT latency, N = 256 / 1024 | | 129 / 469 cycles | `make test` (`ifft_latency_small`) |
| Mutants killed (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 rows, at most 2 waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Line / branch coverage of every RTL file | 90% | 99.4% / 98.0% overall, lowest file 96.0% of lines (`lnt_chol`) and 90.0% of branches (`lnt_white_lane`), 52 of 52 cover points, 7 exclusions with reasons | `make coverage` (760 s on 8 jobs) |
| Synthesis of the small build, ASAP7, WC corner, before placement | no negative setup slack | 701,298 cells, 120,278 um2, 56 macros, 57,944 flip-flops. Worst setup -38,409 ps on the 4 outputs qualified by the synchronized reset (see known issues), every other path +379.8 ps or more (`paddr_i` to the read data register) | `make synth-small` (47 min, 1.9 GB) |
| Synthesis of the large build | no negative setup slack | not finished | `make synth-large` |
| Netlist of `make synth-small` started from unknown state in Icarus, control outputs after reset | every one known | all known from the second edge in reset and for 64 cycles after release | `make gls-reset` |
| Layout of the small build unit by unit, ASAP7, 425 MHz, WC and BC | no violations | 3 of 14 units pass, see the layout table | `make pnr-<unit>` |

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
| ingress | 148/150 (98.7%) | 98/100 (98.0%) | 8/8 |
| occ_buf | 21/21 (100.0%) | 16/16 (100.0%) | 1/1 |
| regs | 152/152 (100.0%) | 44/44 (100.0%) | 3/3 |
| desc_q | 112/112 (100.0%) | 56/58 (96.6%) | 3/3 |
| seq | 81/81 (100.0%) | 107/108 (99.1%) | 14/14 |
| cov | 205/209 (98.1%) | 83/88 (94.3%) | 1/1 |
| chol | 323/331 (97.6%) | 103/106 (97.2%) | 3/3 |
| comb | 179/179 (100.0%) | 49/52 (94.2%) | 1/1 |
| white | 297/297 (100.0%) | 112/116 (96.6%) | 3/3 |
| zc | 64/64 (100.0%) | 40/40 (100.0%) | 0/0 |
| corr | 147/147 (100.0%) | 76/80 (95.0%) | 1/1 |
| ifft | 98/98 (100.0%) | 72/72 (100.0%) | 3/3 |
| det | 356/356 (100.0%) | 188/188 (100.0%) | 9/9 |
| rpt | 66/66 (100.0%) | 78/78 (100.0%) | 2/2 |
| pwr | 5/5 (100.0%) | 4/4 (100.0%) | 0/0 |
| top | 24/24 (100.0%) | 0/0 (100.0%) | 0/0 |
| common | 19/19 (100.0%) | 42/42 (100.0%) | 0/0 |

Verilator counts lines inside procedural blocks only, so continuous
assignments are not part of the line figure. The cover points are the
`LNT_COVER` points of the RTL. The top-level reset test also fails unless it
reaches a reset during the factorization with the next occasion queued. The coverage exclusions and
their reasons are in `dv/coverage_exclusions.txt`.

The detection set is a documented mix (`dv/tests/cases/detection.json`). Of
the 2,000 occasions, 54% run at the full stream count of their build, with
rank-one, rank-two and comb-2 interferers 0 to 20 dB above the strongest
preamble, up to four fading UEs, B4 occasions, and LRA 839 both at full stream
count and on one stream. `make detection` prints agreement separately for the
occasions with interferers (99.936%) and without (99.967%), and for the
decisions where the float model detects (99.789%) and where it does not
(99.971%). On the occasions with interferers, the float model detects 72.9% of
the preambles with whitening and 60.7% with the IRC bypass, at a false-alarm
rate of 1.3% against 37.0%. `make test` runs one shard of 12 occasions per
build.

`make pnr` lays out each unit of the small build alone through the stock
OpenROAD flow, from `syn/config.mk` and `syn/constraint.sdc`, at 425 MHz with
minimum and maximum delays on every port. The units below were run. Slack is
in picoseconds, and the run times were taken on a shared machine.

| Unit | Cells | Cell area (um2) | Setup WC / BC | Hold WC / BC | Router violations, unrouted nets | Result |
|---|---|---|---|---|---|---|
| `lnt_regs` | 3,781 | 416.9 | +274.9 / +644.2 | +79.6 / +36.4 | 0, 0 | pass (22 min) |
| `lnt_rpt` | 8,750 | 1,699.2 | +268.1 / +613.8 | +68.0 / +27.2 | 0, 0 | pass (27 min) |
| `lnt_pwr` | 2,594 | 316.5 | +514.4 / +742.7 | +90.8 / +40.8 | 0, 0 | pass (17 min) |
| `lnt_desc_q` | 25,950 | 3,623.5 | +98.0 / +442.5 | +41.1 / -8.0 | 0, 0 | fail, hold at BC |


`make formal` runs the proofs in the following table. Each property is also a
concurrent assertion that runs in a Verilator simulation of the same harness
at full size.

| Proof | Property | Engine | Result |
|---|---|---|---|
| `fifo_d2`, `fifo_d3` | FIFO order and count at depth 2 and 3 | abc pdr | unbounded |
| `occ_buf` | A buffer half has at most one owner | abc pdr | unbounded |
| `desc_q` | At queue depth 2, each root slot is owned at most once and the staging slot never, pointers in order | abc pdr | unbounded |
| `rpt_ring` | Every burst stays inside the ring and below the consumer index | smtbmc (Yices) | bounded, depth 16 |
| `rpt_commit` | The producer index moves only with no response outstanding and no error in the attempt, by exactly the report length | smtbmc (Yices) | bounded, depth 16 |
| `rpt_order` | Reports commit in push order, none lost or duplicated, in the report writer | smtbmc (Yices) | bounded, depth 16 |
| `rpt_progress` | A queued report of up to 4 records commits within 40 cycles when the ring has room and memory answers at once | smtbmc (Yices) | bounded, depth 48 |

## Known Issues

Each line is a check that is unmet, not run or not yet built, with its
reason.

- `make synth-large` did not finish. Flat synthesis was stopped after 55 minutes in the coarse stage, and hierarchical synthesis with equal instance bodies merged was stopped after 102 minutes, in ABC mapping of `lnt_white`, so there is no cell count, area or timing of the large build.
- `make synth-small` misses setup on 4 paths. `s_axis_tready_o`, `m_axi_awvalid_o`, `m_axi_wvalid_o` and `m_axi_bready_o` are ANDed with the synchronized reset, whose net also drives the asynchronous reset of every flop and is not buffered before placement, so these paths show -38,409 ps at WC. Every other setup path meets 425 MHz with at least +379.8 ps, and no output has a combinational path from an input other than the reset qualifiers. This is the second attempt at the figure (the first, before the registered ports, failed by -725 ps on `s_axis_tuser_i` to `s_axis_tready_o`). Driving the qualifiers from a register of their own is the next step. Hold at BC is -2.3 ps on 183 macro data pins before placement and is left to the layout repair.
- `make pnr` has laid out 3 of the 14 units of the small build (`lnt_regs`, `lnt_rpt`, `lnt_pwr`, all passing). `lnt_desc_q` routes clean and meets setup but misses hold at the BC corner by 8.0 ps on 9 write pins of its root-list macros in its one complete run (a larger hold margin for this unit is the next step). `lnt_ifft` was stopped three times in synthesis because the machine's memory was needed by the other runs, and the other nine units were not run.
- `make gls-smoke` did not complete. A 68 MB netlist of the small build (before the last RTL changes) was still in Verilator elaboration after 23 minutes (5.9 GB) and was stopped, and the netlist of the released RTL was not tried, so no netlist has passed a top-level test. `make gls-reset` (Icarus, from unknown state) passes on the netlist of the released RTL.
- The report writer proofs `rpt_ring`, `rpt_commit` and `rpt_order` are bounded at depth 16, where the ring does not wrap (that needs 66 records). Unbounded runs with abc pdr and with k-induction over 18 harness invariants did not finish within five minutes at the 20-bit ring index. Ring wrap is covered only by the full-size simulation of the same properties.
- Report order and progress are proved for the report writer alone. A proof through the sequencer (`lnt_seq`) and the report writer together is not written.
- The cover point `RootWait_C` of `lnt_corr` cannot be reached: the generator prepares the next root in at most about 222 cycles, shorter than one transform. It is excluded from the coverage goal with that reason, and the wait state stays as an interlock.
- `lnt_seq` keeps combinational paths from its inputs to `det_flush_o` and `det_flush_tag_o`, because the collision rule for an abort racing a report start is decided in the same cycle, and to the unit starts and the transform handshake. In `make synth-small` these paths have more than half a period of slack, and the paths between units with less are listed in `doc/design.rst`.
- The `lnt_ifft` delay lines hold 1,788 words per lane (1,020 in the feedback lines and 768 in the output reorder lines), not the 1,024 planned, because each output beat carries four adjacent bins.
- The correlation of the budget case takes 24,602 cycles against the 24,600 planned for that phase (`corr_large`). The occasion latency targets, which include it, are met with a wide margin.
- With fewer streams than the build, the covariance accumulator uses half of its lanes per vector pair, so its time scales with the stream count rather than staying fixed.
- `top_power_*` looks inside the design for the domain enables, since the enables are not visible at the ports.
