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
- Up to 64 roots and 64 preambles per occasion, per-zone peak search with a noise floor outside the peak windows.
- Two occasions in processing at once, a 16-entry descriptor queue with 17 root-list slots, abort by tag, malformed-stream detection with error reports in order.
- Report ring with producer and consumer indices, bus-error halt and resume, one level interrupt.
- One clock gate per unit through `lnt_clk_gate`, mapped to `ICGx1_ASAP7_75t_R` in synthesis.

The ports, registers, report format and exact arithmetic are specified in
`doc/interface.rst`. `doc/design.rst` describes the architecture and
`doc/design_review.rst` lists the cases found in review of the plan and the
tests that cover them. Software uses `sw/include/lnt_prach_regs.h`.

## Layout

| Folder        | Contents |
|---------------|----------|
| `rtl/`        | RTL, file lists `lnt_prach_large.f` and `lnt_prach_small.f`, generated constant tables with their generators in `rtl/gen/` |
| `dv/`         | Unit testbenches (`dv/unit/`), top-level testbench (`dv/tb/`), bit-accurate and floating-point models (`dv/model/`), stimulus generators (`dv/stim/`), test list, case files (`dv/tests/cases/`), mutation scripts |
| `doc/`        | Interface specification, design description, design review |
| `syn/`        | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/include/` | Register header |

## Running

The CI command is

```
make lint elab test mutants formal
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` reads
both builds into Yosys and fails on a latch outside the clock gate, a
combinational loop, or an undriven or multiply driven net, and `make test`
runs every test of `dv/tests.list` with random initial state and assertions
on, and `make mutants` runs every row of the mutant table against its catching
test on a copy of the tree, and `make formal` runs the SymbiYosys proofs of
`dv/formal/`. `.ci/run` installs what these need and runs them. Other targets
are `make coverage`, `make detection` (the full detection set), `make synth`,
`make pnr` (unit by unit on the small build) and `make power-ffs`.

Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, Python 3.11 with
NumPy and SciPy, and for the release targets the OpenROAD flow scripts with
the ASAP7 platform are expected on the machine.

## Measured Results

Every figure below was measured in simulation at the cycle level, with the
make target named beside it. Latency is counted from an occasion's last beat to
its committed report.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency of a back-to-back B4 pair every 212,500 cycles, large build (first / second) | 106,000 cycles | 56,342 / 74,033 worst over three pairs | `make test` (`top_pair_latency_large`) |
| Latency of the same pair, small build (first / second) | 106,000 cycles | 23,054 / 33,635 worst over three pairs | `make test` (`top_pair_latency_small`) |
| Whitened output EVM against SciPy float64, loaded condition number up to 10^4, RTL | below -45 dB | -54.8 dB worst (one direction, 9.75e3) | `make test` (`white_accuracy`) |
| Whitened output EVM of the bit-accurate model over its sweep (up to a condition number of 1.1e5) | below -45 dB | -47.3 dB worst, -52.1 dB up to 10^4 | `make test` (`model_accuracy`) |
| Factor L handed to the whitener, EVM | below -45 dB | -75.0 dB worst | `make test` (`model_accuracy`) |
| Detection decisions equal to the floating-point model, 2,000 occasions (21,600 decisions) | 99% | 99.954% (10 differ), no timing off by more than one sample | `make detection` (141 s on 4 jobs) |
| Flip-flops behind a disabled clock enable while idle, small / large build | 95% | 97.3% / 99.3% | `make test` (`top_power_*`) with `make power-ffs` |
| Covariance, 12 symbols, LRA 139, 16 streams | 14,400 cycles | 14,351 | `make test` (`cov_large`) |
| Cholesky attempt, 16 streams | 1,500 cycles | 1,113 | `make test` (`chol_large`) |
| Combining and whitening, 12 groups, LRA 139, 16 streams | 16,200 cycles | 15,541 | `make test` (`white_large`) |
| Correlation, 4 roots x 16 streams x 12 groups | 24,600 cycles | 24,623 | `make test` (`corr_large`) |
| Mutants killed (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 rows, at most 2 waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Formal proofs: FIFO order and count (depth 2 and 3), buffer-half ownership, descriptor pointer order | proved | 4 of 4 unbounded (abc pdr) | `make formal` |
| Line / branch coverage of the RTL, with 6 exclusions and their reasons | 90% | 99.3% / 97.5% (19 of 25 cover points hit) | `make coverage` |
| Layout of `lnt_rpt`, small build, ASAP7 | no violations | routed, setup +158 ps (WC), hold +18 ps (BC), 0 router violations | `make pnr-lnt_rpt` |

The power figure combines two measurements. `top_power_*` checks in
simulation that every domain enable is off once the block is idle, and
`make power-ffs` counts the flip-flops behind each enable (1,574 of 58,756 are
always on in the small build, 1,574 of 211,903 in the large build).

The detection set is a documented mix (`dv/tests/cases/detection.json`) of
B4 occasions in both builds, occasions with rank-one and comb-2 interferers up
to 20 dB, LRA 839 on one stream and short formats. `make test` runs one shard
of 12 occasions per build and prints its disagreements.


## Known Issues

Each line is a check that is unmet, not run or not yet built, with its
reason.

- `make synth` of the large build did not finish: Yosys was stopped after 55 minutes in its coarse stage, so there is no full-size cell count, area or timing.
- The twiddle table of `lnt_ifft` is inferred as a 512 x 35 ROM (17,920 bits), over the flow's 4,096-bit memory limit, so synthesis of the whole design is refused until the table is folded.
- `make pnr` runs unit by unit on the small build (the units add up to over 320,000 cells). Only `lnt_rpt` was laid out. `lnt_pwr` stops on an OpenROAD error (ODB-0445) while repairing a -1,418 ps path, and the other twelve units were not run.
- Unit synthesis at the 60% port budget fails on combinational input-to-output paths in nine units (for example `lnt_pwr` gated_sel to gated_count, `lnt_ingress` TUSER tag to TREADY, `lnt_seq` report_start to det_flush_tag). Register-to-register paths met 425 MHz in every unit synthesized.
- `make coverage` fails and is not in CI: 6 of the 25 `LNT_COVER` points are never hit (`lnt_corr` RootWait_C, `lnt_ifft` TransformPadded_C and InputGap_C, `lnt_occ_buf` StaleRelease_C, `lnt_rpt` ErrorWhileIssuing_C, `lnt_white_out` WbStall_C). The zc, correlator and FFT unit runners build with their own flags, so their runs are not instrumented, and Verilator counts lines inside procedural blocks only, so continuous assignments are not in the line figure.
- The formal proof of root-slot ownership in `lnt_desc_q` (each slot owned once, staging slot never owned) did not close with abc pdr, k-induction or BMC in the time given. The property runs as a concurrent assertion in every simulation.
- The abort case of the design review with a full ring at the same time is not yet run.
- An aborted occasion can hold its buffer half for longer than 64 cycles while its detector job waits behind a stalled detector.
- A buffer half is released when the correlator finishes the occasion, not at its last buffer read, so under backpressure it is held longer than needed.
- `RING_SIZE` can be rewritten below 66 while the writer is halted. A resume then waits for room that never comes (an assertion fires in simulation).
- Duplicate tags among queued descriptors are not rejected at push. The specification makes distinct tags a rule for the host.
- The profile saturation flag cannot be reached with legal inputs, so no test sets it.
- The `lnt_ifft` delay lines hold about 1,750 words per lane, not the 1,024 planned, because each output beat carries four adjacent bins.
- With fewer streams than the build, the covariance accumulator uses half of its lanes per vector pair, so its time scales with the stream count rather than staying fixed.
- `top_power_*` looks inside the design for the domain enables, since the enables are not visible at the ports.

