# Lunette-PRACH

Lunette-PRACH is a 5G NR PRACH receiver subsystem with interference rejection
combining, written in SystemVerilog. It takes the frequency-domain samples of
one occasion on AXI4-Stream, estimates the spatial covariance of the
disturbance, factors it by Cholesky and whitens every subcarrier vector by
forward substitution. The result is correlated against host-programmed
Zadoff-Chu roots through a 256- or 1024-point inverse FFT, preambles are
detected per cyclic-shift zone, and one report per occasion is written into a
ring in system memory over AXI4. The host queues descriptors and reads status
over APB4, in up to four cell contexts that share the block in time. Each
descriptor selects the covariance source, the cyclic-shift set and, in beam
mode, the antenna ports and weight set from which up to `NUM_STREAMS` beams
are formed. Between occasions the processing units have their clocks gated.

```
 AXI4-Stream ─► ingress ─► occasion buffer (2 halves) ◄─ sequencer ◄─ registers, descriptor queue ◄─ APB4
                  │            ▲                                        │
                  └─► beam former (weight sets) ◄── weight registers ◄──┘
                               │        │        │
                          covariance  combiner  correlator ◄─ Zadoff-Chu generator
                               │      whitener      │
                           Cholesky ──► factor    inverse FFT ─► detector ─► report writer ─► AXI4
```

## Features

- One RTL, two builds: 16 receive streams (`NUM_STREAMS=16`) or 4 (`NUM_STREAMS=4`).
- LRA 139 and LRA 839 preambles of up to 12 symbols, with coherent combining of `NCOH` symbols per group.
- 16-bit IQ input with a 4-bit block exponent per resource block, rows aligned to resource blocks.
- Cholesky factor with a reciprocal square root per pivot, one retry with heavier loading and a fallback to unwhitened combining.
- Covariance from every sequence subcarrier or from the preamble-free subcarriers at the edges of the allocation, chosen per descriptor (`DESC0.COV_SRC`).
- Restricted cyclic-shift sets of type A and B for LRA 839 and users at high speed (`DESC0.CS_SET`), with the ghost position of each detection reported as a coarse frequency offset.
- Beam mode (`DESC2.PORTS_LOG2`, `DESC2.WSET`): up to 64 antenna ports formed into beams by host-written weight sets, with port rows in any order.
- Radix-2^2 inverse FFT in block floating point, four samples per cycle per lane, with multipliers only in every other stage.
- Up to 64 roots and 64 preambles per occasion, peak search per zone with a noise floor outside the peak windows.
- Two occasions in processing at once, a buffer half freed at the last correlator read, a 16-entry descriptor pool with 16 + `NUM_CONTEXTS` root-list slots, duplicate tags refused at push, abort by tag, and malformed-stream detection with error reports in order.
- Four cell contexts (`NUM_CONTEXTS` 1, 2 or 4) sharing the datapath in time, each with its own register page, queue quota, report ring, weight sets and context reset.
- Report ring per context with producer and consumer indices, halt on bus error and resume, ring sizes below 66 records refused, and one level interrupt with a summary of the pages.
- Every output of `lnt_prach_top` driven by a flop, except `prdata_o`, the OR of two read data flops, and the handshake outputs and the interrupt ANDed only with `rst_ni`. TREADY comes from behind an input register, and APB4 responses are decoded in the setup phase.
- One clock gate per unit through `lnt_clk_gate`, mapped to `ICGx1_ASAP7_75t_R` in synthesis, and operand isolation on every multiplier array.

The ports, registers, report format and exact arithmetic are specified in
`doc/interface.rst`. `doc/design.rst` describes the architecture, the operand
isolation and the timing between units, `doc/design_review.rst` lists the cases
found in review of the plan with the tests that cover them, and
`doc/results.rst` holds every measured figure with its caveats. Software uses
`sw/include/lnt_prach_regs.h`.

## Running

The folders of the repository are listed in the following table.

| Folder        | Contents |
|---------------|----------|
| `rtl/`        | RTL, file lists `lnt_prach_large.f` and `lnt_prach_small.f`, generated constant tables with their generators in `rtl/gen/` |
| `dv/`         | Unit testbenches (`dv/unit/`), top-level testbench (`dv/tb/`), bit-accurate and floating-point models (`dv/model/`), stimulus generators (`dv/stim/`), test list, case files (`dv/tests/cases/`), formal harnesses (`dv/formal/`), gate-level testbench (`dv/gls/`), mutation scripts |
| `doc/`        | Interface specification, design description, design review, results |
| `syn/`        | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/include/` | Register header |

The CI command is the following. `.ci/run` installs what it needs, runs it and
ends with a table of the wall and processor seconds of each target and the disk
left. The regression deletes each Verilator build's sources and objects once
it is built (`--keep-builds` keeps them).

```
make lint elab coverage mutants formal
```

The CI targets are described in the following table.

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. |
| `make elab` | Reads both builds into Yosys and fails on a latch outside the clock gate, a combinational loop, or a net that `check -assert` reports as undriven or multiply driven. A variable that is never assigned gets a constant x driver from `read_slang`, so it is caught by the UNDRIVEN warning of `make lint` instead. |
| `make coverage` | `make test COVERAGE=1`: every test of `dv/tests.list` with random initial state, assertions on, and line and cover-point coverage, so CI runs every test once. It prints the test table and the coverage of every RTL file, and fails on a failed test, a file below 90% of lines or branches, or an unhit cover point. |
| `make mutants` | Runs every row of `dv/mutants/mutants.tsv` against its catching test on a copy of the tree. A row whose test is `eqy` is proved equal to the RTL by eqy instead. |
| `make formal` | Runs the SymbiYosys proofs of `dv/formal/` except `seq_rpt_reset_*`, `seq_rpt_abort_d3` and `seq_rpt_order_d3`, and simulates their properties at full size. |

The targets outside CI are listed in the following table.

| Target | Function |
|---|---|
| `make test TESTS='pattern' JOBS=2` | The tests of `dv/tests.list` that match the pattern, without coverage (`dv/run_tests.py`). |
| `make detection` | The full detection set of 2,000 occasions. |
| `make gain` | Float-model study of the two covariance sources. |
| `make doppler` | Float-model study of the restricted sets against frequency offset, with the THRESHOLD table. |
| `make beam` | Float-model study of the beam domain against interference. |
| `make synth` | `synth-large` and `synth-small`. |
| `make synth-unit-<build>-<unit>` | One unit of the by-unit synthesis, linked with its blocks and timed alone. |
| `make budget` | Port budgets in `syn/budget/` from the timing of `make synth-small`. |
| `make pnr`, `make pnr-<unit>` | Layout unit by unit on the small build. |
| `make pnr-synth-<unit>` | One unit synthesized alone and timed with its port budget, without layout. |
| `make hold-units` | Hold between units on the netlist of `make synth-small`, with clock latencies estimated from the unit layouts. |
| `make gls` | `gls-smoke` and `gls-reset` on the netlist of `make synth-small`. |
| `make formal-resets` | The sequencer proofs with context resets and drops. |
| `make formal-deep` | The sequencer proofs at queue depth 3 without resets. |
| `make power-ffs` | Count of the flip-flops behind each clock enable. |

Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys with Yices
and Bitwuzla, eqy, and Python 3.11 with NumPy and SciPy are expected on the
machine. The release targets also need Icarus Verilog 13 and the OpenROAD flow
scripts with the ASAP7 platform.

## Targets and Measured Figures

The targets of the requirements and the figures measured against them are
given in the following table. Latency is counted from an occasion's last beat
to its committed report. A commit is named where the measurement recorded it,
and `doc/results.rst` gives every figure in full.

| Figure | Target | Measured | Measured on | Make target |
|---|---|---|---|---|
| Latency of a back-to-back B4 pair every 212,500 cycles, sequence source, large build (first / second) | 106,000 cycles | 56,146 / 73,833 worst over three pairs | commit 8c0ec2f (CI run) | `make test` (`top_pair_latency_large`) |
| Same, small build | 106,000 cycles | 22,851 / 33,432 worst over three pairs | commit 8c0ec2f (CI run) | `make test` (`top_pair_latency_small`) |
| Same, preamble-free source, large build | 106,000 cycles | 42,498 / 60,173 worst over three pairs | commit 8c0ec2f (CI run) | `make test` (`top_pair_latency_free_large`) |
| Same, preamble-free source, small build | 106,000 cycles | 18,834 / 29,413 worst over three pairs | commit 8c0ec2f (CI run) | `make test` (`top_pair_latency_free_small`) |
| Four contexts in rotation with different configurations, one B4 pair per slot over eight slots, large / small build | 106,000 cycles | 73,832 / 33,440 worst | commit 8c0ec2f (CI run) | `make test` (`top_ctx_rotation_*`) |
| Two direct-mode contexts sharing a slot over four slots, first pair from its last beat, large / small build (first / second) | 106,000 cycles | 56,150 / 73,835 and 22,853 / 33,437 | commit 8c0ec2f (CI run) | `make test` (`top_ctx_shared_*`) |
| Same, second pair from its line-rate last beat, every report committed within its slot | stated, about 123,000 for the fourth occasion (large) | 104,830 / 122,518 and 44,018 / 54,600, every slot met | commit 8c0ec2f (CI run) | `make test` (`top_ctx_shared_*`) |
| EVM of the factor L handed to the whitener | below -45 dB | -75.0 dB worst, -74.7 dB with the free-bin covariances | bit-accurate model, not recorded | `make test` (`model_accuracy`) |
| Whitened output EVM against SciPy float64, condition number up to 10^4 | below -45 dB | -54.8 dB worst, -58.1 dB with the preamble-free covariance | RTL, not recorded | `make test` (`white_accuracy`) |
| Whitened output EVM of the bit-accurate model | below -45 dB | -47.3 dB worst up to a condition number of 1.1e5, -52.1 dB up to 10^4 | bit-accurate model, not recorded | `make test` (`model_accuracy`) |
| Detection decisions equal to the floating-point model, 2,000 occasions spread over four contexts | 99%, timing within one sample | 99.933% of 22,329 decisions, timing within one sample for 3,290 of 3,291 (one beam-mode miss, known issue), every shard equal to the bit-accurate model | RTL of commit 2cc4487, the current logic (1,656 s on 4 jobs beside a layout), the same figures as on commits 9456de5, 256dc26, c9d21e0, bd1a18d and fef560d | `make detection` |
| Flip-flops behind a disabled clock enable while idle with every context and ring enabled, small / large build | 95% | 96.63% / 98.88% (95.13% / 97.58% in the worst cycle of a weight rewrite) | flip-flop counts on the RTL of commit 2cc4487 (the current logic) | `make test` (`top_power_ctx_*`, `top_power_*`) with `make power-ffs` |
| Line / branch coverage of every RTL file | 90% | 99.4% / 98.9% overall over 365 tests (no known failures), 183 of 183 cover points (2 excluded with reasons) | commit 0523ab3 (CI run) | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 100 rows: 97 run and killed, 1 proved equivalent by eqy, 2 waived | commit 0523ab3 (CI run) | `make mutants` |
| Formal proofs | | 16 proofs, 4 unbounded and 12 bounded at depths 16 to 48, and 9 simulations of their properties, all passing; outside CI the depth-2 pair with resets passes (1,375 s, 2,263 s), the queue-depth-3 pair without resets passes (1,326 s, 2,066 s), and of the depth-3 pair with resets the order proof passes (5,791 s) and the abort proof is undecided after two attempts | commit 0523ab3 (CI run), 9456de5 and 84f9362 (the current sequencer and writer) outside CI | `make formal`, `make formal-deep`, `make formal-resets` |
| CI time | well inside 120 min | 52 min 55 s on eight cores beside a layout on commit 0523ab3 (coverage 1,128 s, mutants 609 s, formal 1,390 s, 14,407 CPU seconds, 3.1 GB in `build/`); earlier 102 min on two cores for 11,849 CPU seconds (commit d549e56), so about two hours on two cores now, not measured | commits 0523ab3 and d549e56 | `.ci/run` |
| Synthesis of the small build, ASAP7, before placement | no negative setup slack | +231.8 ps at WC and +606.1 ps at BC, hold -2.0 ps at BC on 72 macro data pins left to the layout | RTL of commit 2cc4487 (the current logic) | `make synth-small` |
| Synthesis of the large build unit by unit, linked | no negative setup slack | +312.7 ps at WC and +643.0 ps at BC, hold -2.0 ps at BC on 288 macro data pins left to the layout | RTL of commit 2cc4487 (the current logic) | `make synth-large` (`make synth-unit-large-lnt_prach_top` after every unit) |
| Gate-level simulation of the small build netlist | passes, outputs known after reset | `top_smoke_small` passes, every control output known after reset | netlist of commit 2cc4487 (the current logic) | `make gls` |
| Layout of the small build unit by unit, 425 MHz, WC and BC | no violations | 8 of 10 whole units and all 11 blocks pass, `lnt_comb` and `lnt_occ_buf` missed. With their port budgets `lnt_desc_q` passes at +69.1 / +279.0 ps setup and +72.2 / +4.4 ps hold, `lnt_ingress` at +445.3 / +674.5 and +81.9 / +37.1, `lnt_seq` at +141.2 / +610.5 and +82.9 / +37.2, and `lnt_rpt` at +296.0 / +517.6 and +65.6 / +25.2 | commit e4dd778 (the current logic and its port budgets) for `lnt_desc_q` and `lnt_ingress`, 19314b8 (the current logic) for `lnt_seq`, bd1a18d for `lnt_rpt`, ca84d48 for the `lnt_ifft` stages, fef560d for 5 blocks, ac3a6a1 for `lnt_chol`, earlier RTL for the rest | `make pnr-<unit>` |

## Known Issues

Each line gives an unmet check or a limit with its reason, and the section of
`doc/results.rst`, or of `doc/design.rst` where named, that holds the detail.

- The large build is timed before placement only, with -2.0 ps of hold at BC on 288 macro pins left to layout repair, because no unit was laid out at its size, and no netlist of it was simulated (11.1).
- The timing run of the linked large build needs 10.3 GB and its link 5.7 GB, so it is run where 11 GB are free (11.1).
- The `lnt_white` lane meets the flat budget after synthesis since commit 4f36141 but was not laid out again with it, so its layout figures are those of commit 73296dc with a port budget (11.1).
- `lnt_beam_lane` missed the flat port budget up to commit 729b057, because its sample operands came from a register in `lnt_beam`, and the per-lane registers that fix it add 1,400 flip-flops to the large build (11.1).
- `lnt_seq` keeps combinational paths to `det_flush_o` and `det_flush_entry_o`, because an abort racing a report start is decided in the same cycle (11.1).
- `.ci/run` used 14,407 processor seconds on eight cores, which is about two hours on two cores, at the 120-minute limit and not well inside it, because the collision and exact-cycle tests replay whole top-level runs and every mutant row builds its test again. The build cache and the quick builds were estimated from samples to bring two cores to 62 to 67 minutes, which the eight-core processor seconds do not confirm, and no two-core run was made (2).
- `lnt_comb` and `lnt_occ_buf` miss layout, because the kernel stopped their detailed routing for memory beside other jobs, at about 17 GB for `lnt_occ_buf` on the scripted macro floorplan that removes its 1,663 hold buffers (11.2).
- `lnt_occ_buf`, `lnt_seq`, `lnt_desc_q`, `lnt_ingress`, `lnt_rpt`, `lnt_white_out`, the `lnt_ifft` stages, the `lnt_det` scans and `lnt_beam_weights` need port budgets, because input-to-output paths do not fit the flat 40% budget (11.2).
- Units laid out alone with port budgets are not checked against their neighbours, because each side gets the whole slack of a boundary path, and the budgets must be generated again after an RTL change (11.2).
- Hold between units misses under the clock latencies that `make hold-units` estimates from the unit layouts (-202.1 ps at WC and -214.2 ps at BC, 15,069 and 26,408 of 28,336 boundary endpoints), because each unit is laid out against a 20% minimum port delay and no layout of the linked design adds hold buffers at the boundaries (11.2).
- `lnt_white`, `lnt_ifft`, `lnt_det`, `lnt_corr` and `lnt_beam` are laid out as their blocks, because they are past 40,000 cells with no smaller legal size, so the logic of these units outside the laid-out blocks, including stages 0 to 5 of `lnt_ifft`, is only synthesized (8, 11.2).
- The report writer proofs are bounded at depths 16 to 48 and the sequencer proofs at 24 and 29, because unbounded runs of the writer proof did not finish in five minutes and none was tried on the sequencer harness (11.3).
- The PLAN_ZONE items and the 20-cycle drain bound are checked in simulation only, because depths 27 and 17 do not reach them, and the transform rule of `lnt_det` is in no proof (11.3).
- `make detection` places one of 439 detections of the 64-port beam occasions outside the timing rule, because its two largest peaks lie within 0.12% and the rounding of the beam accumulation decides between them (11.4).
- The report does not carry the port count of a beam-mode occasion, because the one free header bit holds the weight set (11.5).
- A beam whose stream exponent reaches 24 wraps modulo 32 with the IRC bypass or in fallback and loses the words that wrap, because the specification wraps the word exponent (11.5).
- `beam_step` covers exponent differences of -15 to +23 only, because legal traffic gives none below -15 (11.5).
- The beam-mode TIMEOUT is tested with gaps outside a band only, because the specification does not fix the TREADY pattern of beam mode (11.5).
- A dropped beam-mode packet is discarded at one beat per two cycles, because the rest of the packet runs at the beam-mode rate (11.5).
- The unit tests check the weight lock in parts (`desc_q_*` in the pool, `regs_lock_*` the refusal with the lock driven by the testbench), so the release cycles are checked at the top level only (11.6).
- With `NUM_CONTEXTS` = 4 every value of the TUSER context field names a context, so the discard of an unknown context is tested only in builds with 2 contexts (`top_ctx_unknown_small`, `ingress_small`) (11.10).
- Only `top_ctx_edge_*` access a context exactly in the first cycle after its reset ends, because the other reset tests poll STATUS with two-cycle APB transfers and land in the first or the second cycle (11.10).
- Where rings wait, the writer's service rule is judged only outside two cycles of a consumer index write, and the resets aimed at a processing phase land at times estimated from the phase times (11.10).
- `lnt_seq` keeps the port budget of commit 9456de5 and the units not laid out again keep those of commit bd1a18d, which the timing of the current logic makes at most 93.1 ps tighter on a port, less than the worst setup slack of each of their passing layouts (8).
- The ports show when a held result of a reset context leaves the ingress only through a first beat that waits for it, so `top_ctx_stale_held_*` count a new abort or push as meeting the held result when it is set up at least three cycles before the AWVALID rise of the lead report, the margin that `top_ctx_stale_skip_*` measures (3.3).
- `seq_rpt_reset_abort_d3` is undecided on the current logic after two attempts (stopped at step 22 of 24 after 2 h 10 min, and timed out at its 10,800 s limit in step 21 beside layouts). It passed on commit 2fbcb26 in 6,797 s, before the entries of a reset context were freed at once (11.3).
- The weight-lock release after a drop is given as a range measured by a sweep of 20,579 drops kept outside the tree (11.6).
- The weight-lock release ranges of a drop hold only while the drop's result can leave the ingress at once, because results queue toward the detector behind the occasions in processing. A fifth drop behind an occasion in processing kept its lock about 30,000 cycles past its range, and interface 4.3 states the bound that holds then (11.6).
- The `lnt_desc_q` proof ties the held set of the ingress to zero, so the rule that a held entry is given out last is checked in simulation only (`top_ctx_reuse_other_*`, `top_ctx_stale_*`), and the `lnt_det_plan` proofs model aborts without context resets, so the stale slots and the drop of a plan's rest at a reset kill are checked in simulation only (`top_ctx_plan_reuse_*`, `det_reset_plan_rest`) (11.3).
- A plan item of a reused queue entry that reaches the detector in the cycle in which its job is pushed would be dropped as the rest of a killed plan, which by reasoning the block never does, and `PushedItemNotDropped_A` of `lnt_det_plan` checks it in every simulation, but no proof covers it and no top-level test presents an item in the push cycle of its job (3.3).
- `top_ctx_reset_kill_*` place the reset every 13 cycles over the detector phase, with every cycle inside windows around the offsets that failed, so a one-cycle hazard elsewhere can be missed, and `top_ctx_reset_pool_large` places its resets at waits chosen for the present processing time (3.3).
- The sequencer proofs with context resets and the detector's drop strobe take up to two hours each, so they run outside CI (`make formal-resets`) with the queue-depth-3 proofs without resets (`make formal-deep`), and the CI proofs run the depth-2 harness with resets off, which has one context and takes entries in pointer order, so a reset never meets another context's job there (9, 11.3).
- `lnt_seq_job` keeps its release of held jobs by stamp order and by an idle detector, which the block no longer needs because `lnt_det` strobes every job that leaves, so their two cover points are excluded from `make coverage` and `seq_rpt_reset_abort_d2` proves to depth 24 that neither fires (9, 11.3).
- The proofs of the report writer with two contexts are bounded at depths 20, 24 and 44 and the order proof reaches only the first commit, because deeper runs had not finished after 20 minutes, and the proofs through the sequencer and the writer run with one context (9, 11.3).
- `make gls-smoke` uses project models of two flip-flop cells, because Verilator builds the platform primitive as a blocking assignment that races behind a clock gate (11.7).
- `make gls-reset` needs about 9.3 GB in the Icarus elaboration, so it is run alone or where 10 GB are free (11.7).
- The `lnt_ifft` delay lines hold 1,788 words per lane instead of 1,024, because each output beat carries four adjacent bins (11.8).
- The correlation of the budget case takes 24,602 cycles against 24,600 planned, which the margin of the latency targets absorbs (11.8).
- With fewer streams than the build the covariance time scales with the stream count, because the accumulator uses half of its lanes per vector pair (11.8).
- Skipped roots at the end of a restricted root list delay the buffer release by up to 274 cycles each, because the half is freed only when the walk ends (11.8).
- `lnt_prach_top` (about 900 lines, mostly unit instances) and `lnt_desc_q`, `lnt_seq`, `lnt_det`, `lnt_ingress` and `lnt_regs` (610 to 780 lines, grown by the cell contexts and the repairs) are past the split limit of 600 lines, and the splits made were checked for equivalence outside the targets with no script or log kept (11.8).
- The preamble-free source is blind to foreign-root preambles and interior-only interference, because it sees only the edge subcarriers (11.9).
- The restricted sets cost detection at small offsets with few streams, lose users beyond about 1.25 (type A) and 2.25 (type B) spacings and need a THRESHOLD per set and shape, because the combined metric sums 3 or 5 bins (11.9).
- Exact ties of the restricted scan are reached only by crafted profiles and ten crafted occasions, whose stimulus is refused unless the bit-accurate model reports every planned kind of tie (11.9).
- The retry window of `top_retry_overlap_*` is taken from the model's phase times rather than observed in the design, and 9 of 17 offsets fall inside it (11.10).
- `top_power_*` reads the domain enables inside the design, because they are not visible at the ports (11.10).
- The expected values of `ingress_*` and of the push checks of `desc_q_*` are not independent of the RTL, because they were written with it, so the top-level tests check the same rules against the bit-accurate model (11.10).
- The draw over the lines changed after commit f3c227c gave 8 rows instead of 10, because those lines held no further datapath candidate, and rows m114 and m115 are caught by assertions inside the mutated module rather than by a check against the model (10.1).
- The draw over the lines changed after commit 84f9362 gave 3 rows instead of 6, because those lines held no datapath candidate, and none of the three was killed by the test it first named (10.1).
- Rows m038 to m046 and m051 to m056 of the mutant table were placed by hand, because the draw script could not then restrict a draw to given lines, and m046 is waived as equivalent (10.1).
- The restricted occasions of the detection set stand at positions drawn by a generator of their own, so unrestricted occasions also follow restricted ones (4.3).
